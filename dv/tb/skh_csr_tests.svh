// Register tests, included in tb_top

import "DPI-C" function int skh_regs_count();
import "DPI-C" function string skh_regs_name(int i);
import "DPI-C" function int skh_regs_index(int i);
import "DPI-C" function int skh_regs_offset(int i);
import "DPI-C" function int unsigned skh_regs_id_value();
import "DPI-C" function int skh_regs_build_cores(int unsigned value);
import "DPI-C" function int skh_regs_build_walkers(int unsigned value);
import "DPI-C" function int skh_regs_build_l2tlb(int unsigned value);
import "DPI-C" function int skh_regs_token_held(int unsigned value);
import "DPI-C" function int skh_regs_token_holder(int unsigned value);
import "DPI-C" function int unsigned skh_regs_part_map(int vmid, int partition);
import "DPI-C" function int unsigned skh_regs_part_mask(int unsigned way, int unsigned superpage,
                                                         int unsigned context_group,
                                                         int unsigned walk_cache);
import "DPI-C" function int unsigned skh_regs_part_quota(int unsigned quota, int unsigned maximum);
import "DPI-C" function int skh_regs_part_quota_max(int unsigned value);
import "DPI-C" function int skh_regs_part_quota_quota(int unsigned value);
import "DPI-C" function int skh_regs_count_commits();
import "DPI-C" function int skh_regs_count_aborts(int reason);
import "DPI-C" function int skh_regs_count_walks();
import "DPI-C" function int skh_regs_count_walk_reads();
import "DPI-C" function int skh_regs_count_shootdowns();
import "DPI-C" function int skh_regs_abort_reason(int row);
import "DPI-C" function int skh_regs_count_walk_cycles();
import "DPI-C" function int unsigned skh_regs_err_bit(int what);
import "DPI-C" function int skh_regs_err_kind(int unsigned info);
import "DPI-C" function int skh_regs_err_core(int unsigned info);
import "DPI-C" function int skh_regs_snoop_limit_max();

// A write to a counter clears the bytes whose strobe is set
typedef enum int {
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_CLEAR
} skh_reg_access_e;

// One register of the register map
class skh_reg_spec;
  string name;
  int index;
  bit [11:0] offset;
  skh_reg_access_e access;
  bit [31:0] reset_value;
  bit reset_known;
  bit [31:0] writable;

  function string describe();
    return index < 0 ? $sformatf("%s at %h", name, offset) :
        $sformatf("%s[%0d] at %h", name, index, offset);
  endfunction
endclass

localparam int REG_PART_MAP_ENTRIES = 8;
localparam int REG_PARTITIONS = 4;
localparam int REG_COUNTERS = 16;

localparam int COUNT_COMMITS = 0;
localparam int COUNT_WALKS = 12;
localparam int COUNT_WALK_READS = 13;
localparam int COUNT_SHOOTDOWNS = 14;
localparam int COUNT_WALK_CYCLES = 15;

localparam bit [31:0] ERR_WRITEBACK = 32'h01;
localparam bit [31:0] ERR_OVERFLOW = 32'h02;
localparam bit [31:0] ERR_PTE_READ = 32'h04;
localparam bit [31:0] ERR_READ_UNIQUE = 32'h10;
localparam int ERR_KIND_PTE_READ = 0;
localparam int ERR_KIND_READ_UNIQUE = 2;

skh_reg_spec reg_table[$];
skh_reg_spec reg_at[int];

// Offsets of the register map, for any core, partition or table index
function automatic int reg_spec_offset(string name, int index);
  case (name)
    "ID": return 'h000;
    "BUILD": return 'h004;
    "TOKEN_THRESHOLD": return 'h008;
    "SNOOP_LIMIT": return 'h00C;
    "GRANT_TIMEOUT": return 'h010;
    "TOKEN_STATUS": return 'h014;
    "ERR_STATUS": return 'h018;
    "ERR_ADDR_LO": return 'h01C;
    "ERR_ADDR_HI": return 'h020;
    "IRQ_ENABLE": return 'h024;
    "ERR_INFO": return 'h028;
    "CTRL": return 'h02C;
    "CORE_QUOTA": return 'h040 + 4 * index;
    "CORE_WEIGHT": return 'h060 + 4 * index;
    "PART_MAP": return 'h080 + 4 * index;
    "COUNT_SUSPEND": return 'h0A0 + 4 * index;
    "PART_MASK": return 'h0C0 + 8 * index;
    "PART_QUOTA": return 'h0C4 + 8 * index;
    "COUNT": return 'h400 + 'h40 * (index / REG_COUNTERS) + 4 * (index % REG_COUNTERS);
    default: return -1;
  endcase
endfunction

function automatic void reg_add(string name, int index, skh_reg_access_e access,
                                bit [31:0] reset_value, bit [31:0] writable,
                                bit reset_known = 1'b1);
  skh_reg_spec reg_spec;
  reg_spec = new();
  reg_spec.name = name;
  reg_spec.index = index;
  reg_spec.offset = 12'(reg_spec_offset(name, index));
  reg_spec.access = access;
  reg_spec.reset_value = reset_value;
  reg_spec.reset_known = reset_known;
  reg_spec.writable = writable;
  reg_table.push_back(reg_spec);
  reg_at[int'(reg_spec.offset)] = reg_spec;
endfunction

// The register map at this build's CORES
function automatic void build_reg_table();
  bit [31:0] build;
  if (reg_table.size() != 0) return;
  build = 32'(CORES) | 32'(WALKERS) << 4 | 32'(L2TLB_ENTRIES) << 8;
  reg_add("ID", -1, REG_RO, 32'h534B_4801, '0);
  reg_add("BUILD", -1, REG_RO, build, '0);
  reg_add("TOKEN_THRESHOLD", -1, REG_RW, 32'(DEF_TOK_THR), 32'h0000_00FF);
  reg_add("SNOOP_LIMIT", -1, REG_RW, 32'(DEF_SNP_LIM), 32'h0000_03FF);
  reg_add("GRANT_TIMEOUT", -1, REG_RW, 32'(DEF_GRANT_TO), 32'h0000_FFFF);
  reg_add("TOKEN_STATUS", -1, REG_RO, '0, '0);
  reg_add("ERR_STATUS", -1, REG_W1C, '0, 32'h0000_001F);

  // The log is meaningful only while an error bit is set
  reg_add("ERR_ADDR_LO", -1, REG_RO, '0, '0, 1'b0);
  reg_add("ERR_ADDR_HI", -1, REG_RO, '0, '0, 1'b0);
  reg_add("IRQ_ENABLE", -1, REG_RW, '0, 32'h0000_001F);
  reg_add("ERR_INFO", -1, REG_RO, '0, '0, 1'b0);
  reg_add("CTRL", -1, REG_RW, '0, 32'h0000_0001);
  for (int c = 0; c < CORES; c++) reg_add("CORE_QUOTA", c, REG_RW, 32'(DEF_CORE_QUOTA), 32'hF);
  for (int c = 0; c < CORES; c++) reg_add("CORE_WEIGHT", c, REG_RW, 32'(DEF_WEIGHT), 32'hF);
  for (int e = 0; e < REG_PART_MAP_ENTRIES; e++) reg_add("PART_MAP", e, REG_RW, '0, 32'h0001_FFFF);
  for (int c = 0; c < CORES; c++) reg_add("COUNT_SUSPEND", c, REG_CLEAR, '0, '0);
  for (int p = 0; p < REG_PARTITIONS; p++) begin
    reg_add("PART_MASK", p, REG_RW, '1, '1);
    reg_add("PART_QUOTA", p, REG_RW, 32'(DEF_PART_QUOTA) | 32'(WALKERS) << 8, 32'h0000_0F0F);
  end
  for (int c = 0; c < CORES; c++) begin
    for (int k = 0; k < REG_COUNTERS; k++) reg_add("COUNT", c * REG_COUNTERS + k, REG_CLEAR, '0, '0);
  end
endfunction

function automatic skh_reg_spec reg_find(string name, int index = -1);
  foreach (reg_table[i]) if (reg_table[i].name == name && reg_table[i].index == index) return reg_table[i];
  $fatal(1, "register %s[%0d] is not in the bench's register table", name, index);
  return null;
endfunction

function automatic bit [11:0] reg_offset(string name, int index = -1);
  return reg_find(name, index).offset;
endfunction

function automatic bit [11:0] count_offset(int core, int k);
  return 12'(reg_spec_offset("COUNT", core * REG_COUNTERS + k));
endfunction

// What a write leaves in a register
function automatic bit [31:0] reg_stored(skh_reg_spec reg_spec, bit [31:0] old, bit [31:0] data,
                                         bit [3:0] strobe);
  bit [31:0] value;
  value = old;
  for (int b = 0; b < 4; b++) if (strobe[b]) value[b*8+:8] = data[b*8+:8];
  value &= reg_spec.writable;
  if (reg_spec.name == "SNOOP_LIMIT" && value > 32'(DEF_SNP_LIM)) value = 32'(DEF_SNP_LIM);
  if (reg_spec.name == "PART_QUOTA") begin
    if (value[3:0] == 4'd0) value[3:0] = 4'd1;
    if (value[11:8] == 4'd0) value[11:8] = 4'd1;
    if (value[11:8] > 4'(WALKERS)) value[11:8] = 4'(WALKERS);
  end
  return value;
endfunction

// Field writes used by the other tests
task automatic set_token_threshold(int threshold);
  bit error;
  apb_write(reg_offset("TOKEN_THRESHOLD"), 32'(threshold), error);
  if (error) fail($sformatf("TOKEN_THRESHOLD write of %0d ended with an error", threshold));
  else tx_model.token_threshold = threshold;
endtask

task automatic run_csr_test(string name);
  build_reg_table();
  case (name)
    "reg_map": test_reg_map();
    "reg_access": test_reg_access();
    "reg_counters": test_reg_counters();
    "reg_errors": test_reg_errors();
    "reg_walk_max": test_reg_walk_max();
    default: hand_test_to(TESTS_FAIR);
  endcase
endtask

// The header's offsets against the register map, then every register's
// reset value and access type, and every other address unmapped
task automatic test_reg_map();
  int count;
  int found[string];
  bit [31:0] value;
  bit [31:0] other;
  bit error;
  min_checks = 0;

  // Header against the map
  count = skh_regs_count();
  if (count <= 0) fail($sformatf("the register header table gave %0d entries", count));
  for (int i = 0; i < count; i++) begin
    string name;
    int index;
    int offset;
    int want;
    name = skh_regs_name(i);
    index = skh_regs_index(i);
    offset = skh_regs_offset(i);
    want = reg_spec_offset(name, index);
    if (want < 0) fail($sformatf("the header names %s, which the register map lacks", name));
    else if (offset != want) begin
      fail($sformatf("the header puts %s[%0d] at %h, the register map at %h", name, index, offset,
                     want));
    end
    found[$sformatf("%s/%0d", name, index)] = 1;
  end
  foreach (reg_table[i]) begin
    if (!found.exists($sformatf("%s/%0d", reg_table[i].name, reg_table[i].index))) begin
      fail($sformatf("%s is missing from the header", reg_table[i].describe()));
    end
  end
  if (skh_regs_id_value() != 32'h534B_4801) begin
    fail($sformatf("the header's ID value is %h", skh_regs_id_value()));
  end
  for (int r = 1; r < ABR_COUNT; r++) begin
    if (skh_regs_abort_reason(r) != r) begin
      fail($sformatf("the header's abort reason in row %0d is %0d", r, skh_regs_abort_reason(r)));
    end
    if (skh_regs_count_aborts(r) != r) fail($sformatf("the header's counter of reason %0d is %0d", r, skh_regs_count_aborts(r)));
  end
  if (skh_regs_count_commits() != COUNT_COMMITS || skh_regs_count_walks() != COUNT_WALKS ||
      skh_regs_count_walk_reads() != COUNT_WALK_READS ||
      skh_regs_count_shootdowns() != COUNT_SHOOTDOWNS ||
      skh_regs_count_walk_cycles() != COUNT_WALK_CYCLES) begin
    fail("the header's counter indices differ from the register map");
  end
  for (int bit_index = 0; bit_index < 5; bit_index++) begin
    if (skh_regs_err_bit(bit_index) != 32'd1 << bit_index) begin
      fail($sformatf("the header's ERR_STATUS bit %0d is %h", bit_index, skh_regs_err_bit(bit_index)));
    end
  end
  if (skh_regs_err_kind(32'h0000_0052) != ERR_KIND_READ_UNIQUE || skh_regs_err_core(32'h0000_0052) != 5) begin
    fail("the header's ERR_INFO fields differ from the register map");
  end
  if (skh_regs_snoop_limit_max() != int'(DEF_SNP_LIM)) fail("the header's SNOOP_LIMIT maximum is not 512");
  if (skh_regs_part_map(32'h2a5, 3) != (32'h1 | 32'h2a5 << 1 | 32'h3 << 15)) begin
    fail($sformatf("the header's PART_MAP fields give %h", skh_regs_part_map(32'h2a5, 3)));
  end
  if (skh_regs_part_mask(32'h01, 32'h02, 32'h04, 32'h08) != 32'h0804_0201) begin
    fail($sformatf("the header's PART_MASK fields give %h", skh_regs_part_mask(1, 2, 4, 8)));
  end
  if (skh_regs_part_quota(32'h3, 32'h5) != 32'h0000_0503 || skh_regs_part_quota_max(32'h0000_0A07) != 10 ||
      skh_regs_part_quota_quota(32'h0000_0A07) != 7) begin
    fail($sformatf("the header's PART_QUOTA fields give %h", skh_regs_part_quota(3, 5)));
  end

  // Reset values
  foreach (reg_table[i]) begin
    skh_reg_spec reg_spec;
    reg_spec = reg_table[i];
    apb_read(reg_spec.offset, value, error);
    if (error) fail($sformatf("read of %s ended with an error", reg_spec.describe()));
    else if (reg_spec.reset_known && value != reg_spec.reset_value) begin
      fail($sformatf("%s reads %h after reset, the map gives %h", reg_spec.describe(), value,
                     reg_spec.reset_value));
    end
  end
  reg_read(reg_offset("BUILD"), value);
  if (skh_regs_build_cores(value) != CORES || skh_regs_build_walkers(value) != WALKERS ||
      skh_regs_build_l2tlb(value) != L2TLB_ENTRIES) begin
    fail($sformatf("BUILD %h decodes through the header to %0d cores, %0d walkers, %0d entries",
                   value, skh_regs_build_cores(value), skh_regs_build_walkers(value),
                   skh_regs_build_l2tlb(value)));
  end
  reg_read(reg_offset("TOKEN_STATUS"), value);
  if (skh_regs_token_held(value) != 0) fail("TOKEN_STATUS shows a holder after reset");

  // Access types
  foreach (reg_table[i]) begin
    skh_reg_spec reg_spec;
    bit [31:0] previous;
    bit [31:0] data;
    reg_spec = reg_table[i];
    reg_read(reg_spec.offset, previous, reg_spec.describe());
    case (reg_spec.access)
      REG_RO: begin
        apb_write(reg_spec.offset, ~previous, error);
        if (!error) fail($sformatf("write to read-only %s ended without an error", reg_spec.describe()));
        reg_read(reg_spec.offset, value, reg_spec.describe());
        if (value != previous) begin
          fail($sformatf("refused write changed %s from %h to %h", reg_spec.describe(), previous,
                         value));
        end
      end
      REG_RW: begin
        for (int round = 0; round < 3; round++) begin
          data = round == 0 ? '1 : round == 1 ? '0 : $urandom;
          apb_write(reg_spec.offset, data, error);
          if (error) fail($sformatf("write of %h to %s ended with an error", data, reg_spec.describe()));
          reg_read(reg_spec.offset, value, reg_spec.describe());
          if (value != reg_stored(reg_spec, previous, data, 4'hf)) begin
            fail($sformatf("%s reads %h after a write of %h, expected %h", reg_spec.describe(),
                           value, data, reg_stored(reg_spec, previous, data, 4'hf)));
          end
          previous = value;
        end
        reg_write(reg_spec.offset, reg_spec.reset_value, reg_spec.describe());
      end
      default: begin
        apb_write(reg_spec.offset, '1, error);
        if (error) fail($sformatf("write of ones to %s ended with an error", reg_spec.describe()));
        reg_read(reg_spec.offset, value, reg_spec.describe());
        if (value != '0) begin
          fail($sformatf("%s reads %h after a write of ones with nothing to count or log",
                         reg_spec.describe(), value));
        end
      end
    endcase
  end

  // Every other word address, core slots beyond CORES among them
  count = 0;
  for (int address = 0; address < 4096; address += 4) begin
    if (reg_at.exists(address)) continue;
    count++;
    apb_read(12'(address), value, error);
    if (!error) fail($sformatf("read of unmapped address %h answered %h without an error", address, value));
    apb_write(12'(address), $urandom, error);
    if (!error) fail($sformatf("write to unmapped address %h ended without an error", address));
  end

  // Nothing changed under the refused writes
  foreach (reg_table[i]) begin
    if (reg_table[i].access != REG_RW) continue;
    reg_read(reg_table[i].offset, other, reg_table[i].describe());
    if (other != reg_table[i].reset_value) begin
      fail($sformatf("%s reads %h after the unmapped sweep, expected %h", reg_table[i].describe(),
                     other, reg_table[i].reset_value));
    end
  end
  if (apb_waits_min != 1 || apb_waits_max != 1) begin
    fail($sformatf("transfers took %0d to %0d wait states, the register block takes exactly one",
                   apb_waits_min, apb_waits_max));
  end
  $display("registers: %0d in the header, %0d mapped at %0d cores, %0d unmapped words refused, %0d to %0d wait states",
           skh_regs_count(), reg_table.size(), CORES, count, apb_waits_min, apb_waits_max);
endtask

// Write strobes, reset during a transfer and a transfer right after reset
task automatic test_reg_access();
  bit [31:0] value;
  bit [31:0] expected;
  bit error;
  bit answered;
  skh_reg_spec targets[$];
  min_checks = 0;
  targets.push_back(reg_find("PART_MASK", 1));
  targets.push_back(reg_find("PART_MAP", REG_PART_MAP_ENTRIES - 1));
  targets.push_back(reg_find("GRANT_TIMEOUT"));
  targets.push_back(reg_find("TOKEN_THRESHOLD"));

  // Every strobe pattern over a known value
  foreach (targets[t]) begin
    skh_reg_spec reg_spec;
    reg_spec = targets[t];
    for (int strobe = 0; strobe < 16; strobe++) begin
      bit [31:0] data;
      data = $urandom;
      reg_write(reg_spec.offset, 32'h5A5A_5A5A & reg_spec.writable, reg_spec.describe());
      apb_write(reg_spec.offset, data, error, 4'(strobe));
      if (error) fail($sformatf("strobed write to %s ended with an error", reg_spec.describe()));
      expected = reg_stored(reg_spec, 32'h5A5A_5A5A & reg_spec.writable, data, 4'(strobe));
      reg_read(reg_spec.offset, value, reg_spec.describe());
      if (value != expected) begin
        fail($sformatf("%s reads %h after %h with strobes %b, expected %h", reg_spec.describe(),
                       value, data, 4'(strobe), expected));
      end
    end
    reg_write(reg_spec.offset, reg_spec.reset_value, reg_spec.describe());
  end

  // Address bits 1:0 are ignored
  for (int low = 1; low < 4; low++) begin
    reg_write(reg_offset("GRANT_TIMEOUT") | 12'(low), 32'h0000_0100 + 32'(low));
    reg_read(reg_offset("GRANT_TIMEOUT") | 12'(4 - low), value);
    if (value != 32'h0000_0100 + 32'(low)) begin
      fail($sformatf("GRANT_TIMEOUT written at offset +%0d and read at +%0d gives %h", low, 4 - low,
                     value));
    end
    reg_read(reg_offset("ID") | 12'(low), value);
    if (value != 32'h534B_4801) fail($sformatf("ID read at offset +%0d gives %h", low, value));
  end
  reg_write(reg_offset("GRANT_TIMEOUT"), 32'(DEF_GRANT_TO));

  // Reset in the setup phase and in the access phase of a write
  for (int phase = 0; phase < 2; phase++) begin
    reg_write(reg_offset("GRANT_TIMEOUT"), 32'h0000_0777);
    fork
      apb_transfer(1'b1, reg_offset("TOKEN_THRESHOLD"), 32'h0000_0033, 4'hf, value, error,
                   answered);
      begin
        if (phase == 0) @(posedge psel);
        else @(posedge penable);
        #1 rst_n = 1'b0;
      end
    join
    if (answered) fail($sformatf("APB write answered although reset came in phase %0d", phase));
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    // The next transfer starts in the first cycle after the reset
    if (phase == 0) begin
      apb_transfer(1'b0, reg_offset("ID"), '0, 4'h0, value, error, answered);
      if (!answered || error || value != 32'h534B_4801) begin
        fail($sformatf("ID read right after reset: answered %0d error %0d value %h", answered,
                       error, value));
      end
    end else begin
      apb_transfer(1'b1, reg_offset("PART_QUOTA", 2), 32'h0000_0005, 4'hf, value, error, answered);
      if (!answered || error) fail("PART_QUOTA write right after reset was not taken");
      reg_read(reg_offset("PART_QUOTA", 2), value);
      if (value != 32'h105) fail($sformatf("PART_QUOTA[2] reads %h after a write right after reset", value));
      reg_write(reg_offset("PART_QUOTA", 2), reg_find("PART_QUOTA", 2).reset_value);
    end
    reg_read(reg_offset("TOKEN_THRESHOLD"), value);
    if (value != 32'(DEF_TOK_THR)) fail($sformatf("TOKEN_THRESHOLD reads %h after reset in mid-write", value));
    reg_read(reg_offset("GRANT_TIMEOUT"), value);
    if (value != 32'(DEF_GRANT_TO)) fail($sformatf("GRANT_TIMEOUT reads %h after reset", value));
  end
  $display("registers: strobes and resets checked on %0d registers, %0d transfers abandoned at reset, %0d to %0d wait states",
           targets.size(), apb_abandoned, apb_waits_min, apb_waits_max);
  if (apb_waits_min != 1 || apb_waits_max != 1) begin
    fail($sformatf("transfers took %0d to %0d wait states, the register block takes exactly one",
                   apb_waits_min, apb_waits_max));
  end
  if (apb_abandoned != 2) fail($sformatf("%0d transfers were cut by reset, the test made 2", apb_abandoned));
endtask

// A transaction of one kind on one core, for the counter run
task automatic counter_transaction(int core, int kind, bit [47:0] own_lines, bit [47:0] shared);
  bit [1:0] status;
  bit [2:0] depth;
  bit [63:0] value;
  case (kind)
    0: begin
      tx_cores[core].begin_tx();
      for (int i = 0; i < 3; i++) begin
        bit [47:0] pa;
        pa = own_lines + 48'($urandom_range(3) * 64 + $urandom_range(7) * 8);
        if (chance(50)) void'(tx_cores[core].post(1'b1, pa, 3, random_word()));
        else void'(tx_cores[core].post(1'b0, pa, 3));
      end
      tx_cores[core].end_tx(status);
    end
    1: begin
      tx_cores[core].begin_tx();
      void'(tx_cores[core].post(1'b0, own_lines, 3));
      tx_cores[core].abort_tx(8'($urandom));
    end
    2: begin
      bit [47:0] pa;
      skh_tx_access access;
      pa = shared + 48'($urandom_range(1) * 64);
      tx_cores[core].begin_tx();
      access = tx_cores[core].post(1'b0, pa, 3);
      tx_cores[core].access_wait(access);
      if (access.status != TXR_ABORTED) begin
        wait_cycles($urandom_range(0, 40));
        void'(tx_cores[core].post(1'b1, pa, 3, skh_tx_core::loaded(access) + 1));
      end
      tx_cores[core].end_tx(status);
    end
    3: begin
      // Lines 1 MiB apart share a read-set set
      tx_cores[core].begin_tx();
      for (int i = 0; i < RSET_WAYS + 1; i++) begin
        void'(tx_cores[core].post(1'b0, own_lines + 48'(i + 1) * 48'h10_0000, 3));
      end
      tx_cores[core].end_tx(status);
    end
    default: begin
      for (int d = 0; d <= MAX_DEPTH; d++) tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
      tx_cores[core].txop(TXOP_TEST, 8'h00, status, depth);
    end
  endcase
endtask

// Cycles each core's ReadOnce requests spend at the home
longint unsigned read_cycles[MAX_CORES];
longint unsigned read_sent[int];
int read_core[int];

task automatic read_time_monitor();
  fork
    forever begin
      @(posedge clk);
      if (cluster.req_valid === 1'b1 && cluster.req_op == REQ_READ_ONCE) begin
        read_sent[int'(cluster.req_txid)] = cycle;
        read_core[int'(cluster.req_txid)] = int'(cluster.req_src);
      end
      if (cluster.rsp_valid === 1'b1 && cluster.rsp_beat === 1'b1 &&
          read_sent.exists(int'(cluster.rsp_txid))) begin
        int core;
        core = read_core[int'(cluster.rsp_txid)];
        if (core < CORES) read_cycles[core] += cycle - read_sent[int'(cluster.rsp_txid)];
        read_sent.delete(int'(cluster.rsp_txid));
      end
    end
  join_none
endtask

// Counters after a short run of translations and transactions on every core.
// Every lookup goes to a page not seen before, at most two outstanding a
// core, so each one is exactly one walk and no walk is cancelled.
task automatic test_reg_counters();
  skh_space spaces[MAX_CORES];
  bit [63:0] vas[MAX_CORES][$];
  int walk_reads[MAX_CORES];
  int pages;
  int mismatches;
  bit [47:0] shared;
  bit [47:0] own_lines[MAX_CORES];
  int finished;
  longint unsigned lookup_cycles[MAX_CORES];
  if (!$value$plusargs("PAGES=%d", pages)) pages = 24;
  tx_model.strict = 1'b0;
  home.start_log();
  read_time_monitor();
  shared = tx_area(2);
  for (int c = 0; c < CORES; c++) begin
    spaces[c] = new_space(c % 2 == 0 ? ATP_SV39 : ATP_SV48);
    own_lines[c] = tx_area(4);
    for (int i = 0; i < pages; i++) begin
      bit [63:0] va;
      va = 64'h0000_0000_4000_0000 + 64'(i) * 64'h1_0000 + 64'(c) * 64'h1000;
      spaces[c].map(va, data_ppn(12), 12, i % 7 == 3 ? PF_RWXAD & ~PF_V : PF_RWXAD);
      vas[c].push_back(va);
    end
  end

  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        skh_lookup items[$];
        for (int i = 0; i < pages; i++) begin
          if (i >= 2) while (!items[i-2].answered) @(posedge clk);
          items.push_back(cores[core].lookup(i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1,
                                             spaces[core].ctx(), vas[core][i] + 64'h18,
                                             SKH_ACC_LOAD));
        end
        foreach (items[i]) while (!items[i].answered) @(posedge clk);
        lookup_cycles[core] = 0;
        foreach (items[i]) lookup_cycles[core] += longint'(items[i].latency);
        finished++;
      end
      begin
        for (int n = 0; n < 14; n++) begin
          int kind;
          kind = n == 5 ? 3 : n == 9 ? 4 : n % 3 == 1 ? 1 : n % 3 == 2 ? 2 : 0;
          counter_transaction(core, kind, own_lines[core], shared);
          wait_cycles($urandom_range(0, 20));
        end
        finished++;
      end
    join_none
  end
  while (finished < 2 * CORES) @(posedge clk);
  wait_all_idle();
  wait_cycles(100);

  // Walk reads are the ReadOnces sent for each core
  foreach (walk_reads[c]) walk_reads[c] = 0;
  foreach (home.req_log[i]) begin
    if (home.req_log[i].op == REQ_READ_ONCE && int'(home.req_log[i].src) < CORES) begin
      walk_reads[int'(home.req_log[i].src)]++;
    end
  end

  mismatches = 0;
  for (int c = 0; c < CORES; c++) begin
    int expected[REG_COUNTERS];
    string text;
    foreach (expected[k]) expected[k] = 0;
    expected[COUNT_COMMITS] = int'(tx_cores[c].commits);
    for (int r = 1; r < ABR_SUSPEND; r++) expected[r] = int'(tx_cores[c].abort_by_reason[r]);
    expected[COUNT_WALKS] = pages;
    expected[COUNT_WALK_READS] = walk_reads[c];
    expected[COUNT_SHOOTDOWNS] = 0;
    if (tx_model.commits[c] != tx_cores[c].commits) begin
      fail($sformatf("core %0d: the model counts %0d commits, the core %0d", c, tx_model.commits[c],
                     tx_cores[c].commits));
    end
    text = "";
    for (int k = 0; k < REG_COUNTERS; k++) begin
      bit [31:0] value;
      reg_read(count_offset(c, k), value, $sformatf("COUNT[%0d][%0d]", c, k));
      text = {text, $sformatf(" %0d", value)};
      if (k == COUNT_WALK_CYCLES) begin
        // Each walker is busy at least while its read is out, and each walk
        // ends before the answer of the one lookup it serves
        if (longint'(value) < read_cycles[c] || longint'(value) > lookup_cycles[c]) begin
          mismatches++;
          fail($sformatf("COUNT[%0d][%0d] reads %0d walk cycles, outside %0d (reads out) to %0d (lookup latency)",
                         c, k, value, read_cycles[c], lookup_cycles[c]));
        end
      end else if (value != 32'(expected[k])) begin
        mismatches++;
        fail($sformatf("COUNT[%0d][%0d] reads %0d, the models count %0d", c, k, value, expected[k]));
      end
    end
    $display("counters: core %0d:%s", c, text);
  end

  // A write clears the bytes whose strobe is set
  for (int c = 0; c < CORES; c++) begin
    bit [31:0] old_value;
    bit [31:0] value;
    bit error;
    reg_read(count_offset(c, COUNT_WALK_CYCLES), old_value);
    apb_write(count_offset(c, COUNT_WALK_CYCLES), $urandom, error, 4'b0010);
    if (error) fail($sformatf("write to COUNT[%0d][%0d] ended with an error", c, COUNT_WALK_CYCLES));
    reg_read(count_offset(c, COUNT_WALK_CYCLES), value);
    if (value != (old_value & 32'hFFFF_00FF)) begin
      fail($sformatf("COUNT[%0d][%0d] reads %h after clearing byte 1 of %h", c, COUNT_WALK_CYCLES,
                     value, old_value));
    end
    for (int k = 0; k < REG_COUNTERS; k++) begin
      reg_write(count_offset(c, k), $urandom);
      reg_read(count_offset(c, k), value);
      if (value != 0) fail($sformatf("COUNT[%0d][%0d] reads %0d after a clear", c, k, value));
    end
  end
  for (int c = 0; c < CORES; c++) begin
    if (tx_cores[c].commits == 0 || tx_cores[c].abort_by_reason[ABR_EXPLICIT] == 0 ||
        tx_cores[c].abort_by_reason[ABR_READ_CAP] == 0 || tx_cores[c].abort_by_reason[ABR_NESTING] == 0) begin
      fail($sformatf("core %0d did not make every kind of event the test needs", c));
    end
  end
  $display("counters: %0d cores, %0d walks a core, %0d counters differ", CORES, pages, mismatches);
  min_checks = CORES * pages;
  drain_and_compare();
endtask

// Error log: a PTE read error, a ReadUnique error behind it, W1C and the interrupt
task automatic expect_irq(bit level, string what);
  wait_cycles(2);
  if (irq !== level) fail($sformatf("irq_o is %b %s", irq, what));
endtask

task automatic expect_error_log(bit [31:0] status, bit [47:0] address, int kind, int core,
                                string what);
  bit [31:0] value;
  bit [31:0] high;
  bit [31:0] info;
  reg_read(reg_offset("ERR_STATUS"), value);
  if (value != status) fail($sformatf("ERR_STATUS reads %h %s, expected %h", value, what, status));
  reg_read(reg_offset("ERR_ADDR_LO"), value);
  reg_read(reg_offset("ERR_ADDR_HI"), high);
  reg_read(reg_offset("ERR_INFO"), info);
  if (value != address[31:0] || high != 32'(address[47:32]) || info != 32'(kind | core << 4)) begin
    fail($sformatf("error log reads address %h_%h info %h %s, expected %h info %h", high[15:0],
                   value, info, what, address, kind | core << 4));
  end
endtask

task automatic test_reg_errors();
  skh_space space;
  skh_lookup item;
  bit [63:0] va;
  bit [47:0] pte_line;
  bit [47:0] x;
  bit [1:0] status;
  int walker_core;
  int tx_core;
  walker_core = CORES - 1;
  tx_core = 0;
  irq_checked_by_test = 1'b1;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_1234_5000;
  space.map(va, data_ppn(12), 12, PF_RWXAD);
  pte_line = space.pte_addr(va, 0) & ~48'h3F;
  x = tx_area(1);

  // PTE read error of a walk: access fault and the first log entry
  home.set_error_line(pte_line, 1'b1);
  item = expect_fault(walker_core, LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD, FLT_ACCESS,
                      "PTE read error");
  while (!item.answered) @(posedge clk);
  home.set_error_line(pte_line, 1'b0);
  wait_cycles(4);
  expect_error_log(ERR_PTE_READ, pte_line, ERR_KIND_PTE_READ, walker_core, "after a PTE read error");
  expect_irq(1'b0, "with every enable clear");
  reg_write(reg_offset("IRQ_ENABLE"), ERR_READ_UNIQUE);
  expect_irq(1'b0, "with only another bit enabled");
  reg_write(reg_offset("IRQ_ENABLE"), ERR_PTE_READ);
  expect_irq(1'b1, "with the PTE read error enabled");

  // A ReadUnique error while the log is full sets its bit and the overflow
  home.set_error_line(x, 1'b1);
  tx_cores[tx_core].begin_tx();
  tx_cores[tx_core].store(x, 3, random_word());
  tx_cores[tx_core].end_tx(status);
  expect_status(tx_core, status, TXST_ABORTED, "END after a ReadUnique error");
  home.set_error_line(x, 1'b0);
  expect_error_log(ERR_PTE_READ | ERR_READ_UNIQUE | ERR_OVERFLOW, pte_line, ERR_KIND_PTE_READ,
                   walker_core, "after a second error");

  // W1C one bit at a time, then a fresh error once every error bit is clear
  reg_write(reg_offset("ERR_STATUS"), ERR_PTE_READ | ERR_OVERFLOW);
  expect_irq(1'b0, "once the enabled bit is cleared");
  expect_error_log(ERR_READ_UNIQUE, pte_line, ERR_KIND_PTE_READ, walker_core,
                   "after clearing the PTE read and overflow bits");
  reg_write(reg_offset("IRQ_ENABLE"), ERR_READ_UNIQUE | ERR_PTE_READ);
  expect_irq(1'b1, "with the ReadUnique error enabled");
  reg_write(reg_offset("ERR_STATUS"), '1);
  expect_irq(1'b0, "with ERR_STATUS clear");

  home.set_error_line(x + 64, 1'b1);
  tx_cores[tx_core].begin_tx();
  tx_cores[tx_core].store(x + 64, 3, random_word());
  tx_cores[tx_core].end_tx(status);
  home.set_error_line(x + 64, 1'b0);
  expect_error_log(ERR_READ_UNIQUE, x + 64, ERR_KIND_READ_UNIQUE, tx_core, "after a fresh error");
  expect_irq(1'b1, "for the fresh ReadUnique error");
  reg_write(reg_offset("ERR_STATUS"), ERR_READ_UNIQUE);
  expect_irq(1'b0, "after the last clear");
  reg_write(reg_offset("IRQ_ENABLE"), '0);
  min_checks = 1;
  drain_and_compare();
endtask

// The walker maximum in PART_QUOTA bits 11:8: its reset value, every value
// written, and byte strobes that keep the quota and the maximum apart. A
// quota written as 0 reads back as 1.
task automatic test_reg_walk_max();
  bit [31:0] value;
  bit error;
  int checks;
  min_checks = 0;
  checks = 0;
  for (int p = 0; p < REG_PARTITIONS; p++) begin
    skh_reg_spec reg_spec;
    reg_spec = reg_find("PART_QUOTA", p);
    reg_read(reg_spec.offset, value, reg_spec.describe());
    if (value != (32'(DEF_PART_QUOTA) | 32'(WALKERS) << 8)) begin
      fail($sformatf("%s reads %h after reset, quota %0d and maximum %0d wanted", reg_spec.describe(), value,
                     DEF_PART_QUOTA, WALKERS));
    end

    // Every maximum with a quota beside it
    for (int maximum = 0; maximum < 16; maximum++) begin
      int quota;
      int want;
      quota = (maximum + p) % 16;
      want = maximum == 0 ? 1 : maximum > WALKERS ? WALKERS : maximum;
      reg_write(reg_spec.offset, skh_regs_part_quota(32'(quota), 32'(maximum)), reg_spec.describe());
      reg_read(reg_spec.offset, value, reg_spec.describe());
      checks++;
      if (skh_regs_part_quota_max(value) != want ||
          skh_regs_part_quota_quota(value) != (quota == 0 ? 1 : quota) ||
          value[31:12] != 0 || value[7:4] != 0) begin
        fail($sformatf("%s reads %h after a write of quota %0d and maximum %0d, maximum %0d wanted",
                       reg_spec.describe(), value, quota, maximum, want));
      end
    end

    // Byte 1 alone writes the maximum, byte 0 alone the quota
    reg_write(reg_spec.offset, skh_regs_part_quota(32'd5, 32'd2), reg_spec.describe());
    apb_write(reg_spec.offset, 32'h0000_0000, error, 4'b0010);
    reg_read(reg_spec.offset, value, reg_spec.describe());
    if (error || value != 32'h0000_0105) begin
      fail($sformatf("%s reads %h after a byte-1 write of 0 over 0x205, 0x105 wanted", reg_spec.describe(), value));
    end
    apb_write(reg_spec.offset, 32'h0000_0F09, error, 4'b0001);
    reg_read(reg_spec.offset, value, reg_spec.describe());
    if (error || value != 32'h0000_0109) begin
      fail($sformatf("%s reads %h after a byte-0 write of 0xF09 over 0x105, 0x109 wanted", reg_spec.describe(), value));
    end
    reg_write(reg_spec.offset, reg_spec.reset_value, reg_spec.describe());
    checks += 2;
  end
  $display("walker maximum: %0d PART_QUOTA writes checked at %0d walkers", checks, WALKERS);
endtask
