// Reference-model side of the instruction-set cross-check
module tb_isa;
  import skh_tb_pkg::*;

  // Physical layout shared with the bare-metal program (link.ld)
  localparam bit [47:0] RAM_END = 48'h0001_0000_0000;
  localparam bit [47:0] POOL_BASE = 48'h0000_8010_0000;
  localparam bit [47:0] POOL_BYTES = 48'h0000_0010_0000;
  localparam bit [47:0] FREE_BASE = POOL_BASE + POOL_BYTES;
  localparam bit [47:0] PROBE_PA = 48'h0000_8000_1000;

  // Probe pages, one for each mode, in a gigabyte that cases must leave free
  localparam bit [63:0] PROBE_VA_S = 64'h0000_003f_c000_0000;
  localparam bit [63:0] PROBE_VA_U = 64'h0000_003f_c000_1000;
  localparam bit [63:0] PROBE_GIGABYTE = 64'h0000_003f_c000_0000;

  // A fetch target holds a stub of five instructions
  localparam int STUB_BYTES = 20;

  typedef struct {
    skh_acc_e  acc;
    bit [1:0]  priv;
    bit        sum;
    bit        mxr;
    bit [63:0] va;
  } access_t;

  typedef struct {
    bit [47:0] pa;
    bit [47:0] bytes;
  } leaf_t;

  // One parsed case with its own tables
  class isa_case;
    string path;
    skh_mem mem;
    skh_pt_builder builder;
    bit [3:0] mode;
    bit [15:0] asid;
    int levels;
    bit [43:0] root;
    bit mode_seen;
    access_t accesses[$];
    leaf_t leaves[$];

    function new(string file_path);
      path = file_path;
      mem = new();
      builder = new(mem, POOL_BASE, POOL_BYTES);
      asid = 0;
      mode_seen = 0;
    endfunction

    function void fail(int line_number, string what);
      $fatal(1, "%s:%0d: %s", path, line_number, what);
    endfunction

    function bit [7:0] parse_flags(int line_number, string text);
      bit [7:0] flags;
      flags = 0;
      for (int i = 0; i < text.len(); i++) begin
        case (text[i])
          "v": flags[PTE_V] = 1'b1;
          "r": flags[PTE_R] = 1'b1;
          "w": flags[PTE_W] = 1'b1;
          "x": flags[PTE_X] = 1'b1;
          "u": flags[PTE_U] = 1'b1;
          "g": flags[PTE_G] = 1'b1;
          "a": flags[PTE_A] = 1'b1;
          "d": flags[PTE_D] = 1'b1;
          "-": ;
          default: fail(line_number, $sformatf("unknown flag '%s' in %s", text.substr(i, i), text));
        endcase
      end
      return flags;
    endfunction

    function int parse_size(int line_number, string text);
      case (text)
        "4k": return 12;
        "2m": return 21;
        "1g": return 30;
        default: fail(line_number, $sformatf("unknown page size %s", text));
      endcase
      return 0;
    endfunction

    function bit [1:0] parse_priv(int line_number, string text);
      case (text)
        "s": return PRIV_S;
        "u": return PRIV_U;
        default: fail(line_number, $sformatf("unknown mode %s", text));
      endcase
      return 0;
    endfunction

    // Cases never map over the probe gigabyte or touch its tables
    function void check_va(int line_number, bit [63:0] va, int size_log2);
      bit [63:0] last;
      last = va + (64'd1 << size_log2) - 1;
      if (!(last < PROBE_GIGABYTE || va >= PROBE_GIGABYTE + 64'h4000_0000)) begin
        fail(line_number, $sformatf("va %h overlaps the probe pages", va));
      end
    endfunction

    function void need_mode(int line_number);
      if (!mode_seen) fail(line_number, "the mode line must come first");
    endfunction

    function void read_file();
      int file;
      int line_number;
      string line;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open case %s", path);
      line_number = 0;
      while ($fgets(
          line, file
      ) != 0) begin
        string word;
        string text;
        string other;
        bit [63:0] va;
        bit [63:0] value;
        int level;
        int fields;
        line_number++;
        fields = $sscanf(line, "%s", word);
        if (fields < 1 || word[0] == "#") continue;

        case (word)
          "mode": begin
            void'($sscanf(line, "%s %s", word, text));
            if (text == "sv39") mode = ATP_SV39;
            else if (text == "sv48") mode = ATP_SV48;
            else fail(line_number, $sformatf("unknown mode %s", text));
            levels = skh_ref_model::s1_levels(mode);
            root = builder.new_root(1'b0);
            mode_seen = 1;
            builder.map(root, levels, 1'b0, PROBE_VA_S, 44'(PROBE_PA >> 12), 12, 8'h49);
            builder.map(root, levels, 1'b0, PROBE_VA_U, 44'(PROBE_PA >> 12), 12, 8'h59);
          end

          "asid": begin
            if ($sscanf(line, "%s %h", word, value) != 2) fail(line_number, "asid needs a value");
            asid = value[15:0];
          end

          "map": begin
            bit [63:0] pa;
            int size_log2;
            need_mode(line_number);
            if ($sscanf(line, "%s %h %h %s %s", word, va, pa, text, other) != 5) begin
              fail(line_number, "map needs va, pa, size and flags");
            end
            size_log2 = parse_size(line_number, text);
            check_va(line_number, va, size_log2);
            builder.map(root, levels, 1'b0, va, 44'(pa >> 12), size_log2, parse_flags(
                        line_number, other));
            leaves.push_back('{pa: pa[47:0], bytes: 48'd1 << size_log2});
          end

          "pte": begin
            bit [63:0] pte;
            need_mode(line_number);
            if ($sscanf(line, "%s %h %d %h", word, va, level, pte) != 4) begin
              fail(line_number, "pte needs va, level and value");
            end
            check_va(line_number, va, 12 + 9 * level);
            builder.set_pte(root, levels, 1'b0, va, level, pte);
            if (pte[PTE_V] && (pte[PTE_R] || pte[PTE_X]) && level <= 2) begin
              leaves.push_back('{pa: {pte[PTE_PPN_LSB+:36], 12'b0},
                               bytes: 48'd1 << (12 + 9 * level)});
            end
          end

          "load", "store", "fetch": begin
            access_t access;
            int sum;
            int mxr;
            need_mode(line_number);
            if ($sscanf(line, "%s %s %d %d %h", word, text, sum, mxr, va) != 5) begin
              fail(line_number, "an access needs mode, SUM, MXR and va");
            end
            access.acc = word == "load" ? SKH_ACC_LOAD : word == "store" ? SKH_ACC_STORE : SKH_ACC_FETCH;
            access.priv = parse_priv(line_number, text);
            access.sum = sum != 0;
            access.mxr = mxr != 0;
            access.va = va;
            if (va[2:0] != 0) fail(line_number, "accesses must be 8-byte aligned");
            if (access.acc == SKH_ACC_FETCH && va[11:0] > 12'(4096 - STUB_BYTES)) begin
              fail(line_number, "a fetch stub must fit in its page");
            end
            accesses.push_back(access);
          end

          default: fail(line_number, $sformatf("unknown record %s", word));
        endcase
      end
      $fclose(file);
      if (!mode_seen) $fatal(1, "%s: no mode line", path);
    endfunction

    function bit [63:0] satp();
      return skh_atp(mode, asid, root);
    endfunction

    function skh_ctx_t context_of(access_t access);
      skh_ctx_t ctx;
      ctx = '0;
      ctx.priv = access.priv;
      ctx.sum = access.sum;
      ctx.mxr = access.mxr;
      ctx.satp = satp();
      return ctx;
    endfunction

    // Words that the program writes for access i in leaf j
    function bit [47:0] first_byte(int i, int j);
      return leaves[j].pa + (accesses[i].va[47:0] & (leaves[j].bytes - 1));
    endfunction

    function bit [47:0] last_byte(int i, int j);
      return first_byte(i, j) + (accesses[i].acc == SKH_ACC_FETCH ? 48'(STUB_BYTES - 1) : 48'd7);
    endfunction

    // Every candidate lies in free RAM, and no stub overlaps a data word
    function void check_candidates();
      foreach (accesses[i]) begin
        foreach (leaves[j]) begin
          if (first_byte(i, j) < FREE_BASE || last_byte(i, j) >= RAM_END) begin
            $fatal(1, "%s: access %0d lands at %h in leaf %0d, outside free RAM", path, i,
                   first_byte(i, j), j);
          end
          foreach (accesses[k]) begin
            if (accesses[k].acc == SKH_ACC_FETCH || accesses[i].acc != SKH_ACC_FETCH) continue;
            foreach (leaves[l]) begin
              if (first_byte(k, l) <= last_byte(i, j) && first_byte(i, j) <= last_byte(k, l)) begin
                $fatal(1, "%s: the stub of access %0d in leaf %0d covers access %0d in leaf %0d",
                       path, i, j, k, l);
              end
            end
          end
        end
      end
    endfunction
  endclass

  function automatic int cause_of(skh_acc_e acc, bit [1:0] fault);
    case (acc)
      SKH_ACC_LOAD: return fault == FLT_PAGE ? 13 : 5;
      SKH_ACC_STORE: return fault == FLT_PAGE ? 15 : 7;
      default: return fault == FLT_PAGE ? 12 : 1;
    endcase
  endfunction

  // Predictions, one line an access, in the program's own format
  function automatic int write_expected(isa_case model_case, string path);
    skh_ref_model model;
    int file;
    int faults;
    model = new(model_case.mem);
    file  = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot write %s", path);
    faults = 0;
    foreach (model_case.accesses[i]) begin
      skh_xlate_t answer;
      answer = model.translate(
          model_case.context_of(
              model_case.accesses[i]
          ),
          model_case.accesses[i].va,
          model_case.accesses[i].acc
      );
      if (answer.fault == FLT_NONE) begin
        $fwrite(file, "%0d pa %h\n", i, answer.pa);
      end else begin
        $fwrite(file, "%0d fault %0d\n", i, cause_of(model_case.accesses[i].acc, answer.fault));
        faults++;
      end
    end
    $fclose(file);
    return faults;
  endfunction

  // Tables, leaves and accesses for the program
  function automatic void write_program_data(isa_case program_case, string path);
    int file;
    int words;
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot write %s", path);
    $fwrite(file, "#define CASE_SATP 0x%hull\n", program_case.satp());

    words = 0;
    $fwrite(file, "static const uint64_t table_words[][2] = {\n");
    foreach (program_case.mem.words[address]) begin
      if (program_case.mem.words[address] != 0) begin
        $fwrite(file, "  {0x%hull, 0x%hull},\n", {address, 3'b000},
                program_case.mem.words[address]);
        words++;
      end
    end
    $fwrite(file, "};\n#define TABLE_WORDS %0d\n", words);

    $fwrite(file, "static const uint64_t leaves[][2] = {\n");
    foreach (program_case.leaves[j]) begin
      $fwrite(file, "  {0x%hull, 0x%hull},\n", program_case.leaves[j].pa,
              program_case.leaves[j].bytes);
    end
    $fwrite(file, "};\n#define LEAVES %0d\n", program_case.leaves.size());

    $fwrite(file, "static const struct access accesses[] = {\n");
    foreach (program_case.accesses[i]) begin
      $fwrite(file, "  {%0d, %0d, %0d, %0d, 0x%hull},\n", int'(program_case.accesses[i].acc),
              program_case.accesses[i].priv, program_case.accesses[i].sum,
              program_case.accesses[i].mxr, program_case.accesses[i].va);
    end
    $fwrite(file, "};\n#define ACCESSES %0d\n", program_case.accesses.size());
    $fclose(file);
  endfunction

  initial begin
    string model_path;
    string program_path;
    string out_dir;
    isa_case model_case;
    isa_case program_case;
    int faults;

    if (!$value$plusargs("MODEL_CASE=%s", model_path)) $fatal(1, "+MODEL_CASE is not given");
    if (!$value$plusargs("PROGRAM_CASE=%s", program_path)) program_path = model_path;
    if (!$value$plusargs("OUT=%s", out_dir)) $fatal(1, "+OUT is not given");

    model_case = new(model_path);
    model_case.read_file();
    program_case = new(program_path);
    program_case.read_file();
    program_case.check_candidates();
    if (model_case.accesses.size() != program_case.accesses.size()) begin
      $fatal(1, "the two cases list different numbers of accesses");
    end
    if (model_case.accesses.size() == 0) $fatal(1, "%s lists no access", model_path);

    faults = write_expected(model_case, {out_dir, "/expected.txt"});
    write_program_data(program_case, {out_dir, "/case.h"});
    $display("PASS tb_isa: %0d accesses predicted, %0d of them faulting",
             model_case.accesses.size(), faults);
    $finish;
  end
endmodule
