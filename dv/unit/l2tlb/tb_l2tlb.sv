// Unit testbench of skh_l2tlb
`ifndef TB_CORES
`define TB_CORES 8
`endif
`ifndef TB_L2TLB_ENTRIES
`define TB_L2TLB_ENTRIES 2048
`endif

module tb_l2tlb;
  import skh_tb_pkg::*;

  localparam int CORES = `TB_CORES;
  localparam int ENTRIES = `TB_L2TLB_ENTRIES;
  localparam int CAP = MQ_ENTRIES / CORES;
  localparam int WALKERS = 6;
  localparam int HIT_LATENCY = 5;
  localparam int MAX_AGE = 6000;
  localparam int WATCHDOG = 600000;

  // Page set of every context
  localparam int HOT = 16;
  localparam int GLOBAL_FIRST = 16;
  localparam int SUPER_FIRST = 20;
  localparam int GIGA_FIRST = 24;
  localparam int COLD_FIRST = 28;
  localparam int COLD = 1024;
  localparam int SPCOLD_FIRST = COLD_FIRST + COLD;
  localparam int SPCOLD = 64;
  localparam int PAGES = SPCOLD_FIRST + SPCOLD;
  localparam int CONTEXTS = 8;
  localparam int VMS = 4;

  // Hot page flags: 12 A clear, 13 D clear, 14 invalid, 15 reserved bit
  localparam bit [7:0] HOT_FLAGS[HOT] = '{
      8'hCF,
      8'hC7,
      8'hC3,
      8'hC9,
      8'hD7,
      8'hDB,
      8'hC7,
      8'hCF,
      8'hD7,
      8'hC7,
      8'hC7,
      8'hC7,
      8'h07,
      8'h47,
      8'hC6,
      8'hC7
  };

  // DUT ports
  logic clk = 1'b0;
  logic bench_rst_n = 1'b1;
  logic power_on_rst_n = 1'b1;
  wire rst_n = bench_rst_n & power_on_rst_n;
  logic [CORES-1:0] l1_req_valid;
  wire [CORES-1:0] l1_req_ready;
  logic [CORES*VPN_W-1:0] l1_req_vpn;
  logic [CORES*MISS_ID_W-1:0] l1_req_id;
  logic [CORES*ACC_W-1:0] l1_req_acc;
  logic [CORES-1:0] l1_req_tx;
  logic [CORES*CTX_W-1:0] l1_req_ctx;
  wire [CORES-1:0] l1_rsp_valid;
  wire [CORES*MISS_IDS-1:0] l1_rsp_ids;
  wire [CORES*L1E_W-1:0] l1_rsp_entry;
  wire [CORES*FLT_W-1:0] l1_rsp_fault;
  wire [CORES*GPA_W-1:0] l1_rsp_gpa;
  wire [CORES-1:0] l1_rsp_gpa_imp;
  wire [CORES-1:0] l1_rsp_deferred;
  wire [CORES-1:0] l1_rsp_aborted;
  wire [CORES*ADF_W-1:0] l1_rsp_ad_fault;
  wire [CORES*GPA_W-1:0] l1_rsp_ad_gpa;
  wire [MQ_ENTRIES-1:0] mq_wait;
  wire [MQ_ENTRIES*CORE_W-1:0] mq_core;
  wire [MQ_ENTRIES*PART_W-1:0] mq_part;
  logic walk_start_valid;
  logic [MQ_W-1:0] walk_start_mq;
  wire [VPN_W-1:0] mq_rd_vpn;
  wire [CTX_W-1:0] mq_rd_ctx;
  wire [2:0] mq_rd_accmask;
  wire mq_rd_tx;
  wire mq_rd_dead;
  wire [CORE_W-1:0] mq_rd_core;
  logic [MQ_ENTRIES-1:0] walk_requeue;
  logic walk_done_valid;
  wire walk_done_ready;
  logic [MQ_W-1:0] walk_done_mq;
  logic [L1E_W-1:0] walk_done_entry;
  logic [FLT_W-1:0] walk_done_fault;
  logic [GPA_W-1:0] walk_done_gpa;
  logic walk_done_gpa_imp;
  logic walk_done_fill;
  logic walk_done_deferred;
  logic walk_done_aborted;
  logic [ADF_W-1:0] walk_done_ad_fault;
  logic [GPA_W-1:0] walk_done_ad_gpa;
  logic inv_valid;
  logic [SDC_W-1:0] inv_cmd;
  logic [SD_TAG_W-1:0] inv_tag;
  wire inv_done;
  wire [SD_TAG_W-1:0] inv_done_tag;
  logic [CORES-1:0] tx_abort;
  logic [CORES-1:0] tok_holder;
  logic [CFG_W-1:0] cfg_bits;

  skh_l2tlb #(
      .CORES(CORES),
      .L2TLB_ENTRIES(ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .l1_req_valid_i(l1_req_valid),
      .l1_req_ready_o(l1_req_ready),
      .l1_req_vpn_i(l1_req_vpn),
      .l1_req_id_i(l1_req_id),
      .l1_req_acc_i(l1_req_acc),
      .l1_req_tx_i(l1_req_tx),
      .l1_req_ctx_i(l1_req_ctx),
      .l1_rsp_valid_o(l1_rsp_valid),
      .l1_rsp_ids_o(l1_rsp_ids),
      .l1_rsp_entry_o(l1_rsp_entry),
      .l1_rsp_fault_o(l1_rsp_fault),
      .l1_rsp_gpa_o(l1_rsp_gpa),
      .l1_rsp_gpa_imp_o(l1_rsp_gpa_imp),
      .l1_rsp_deferred_o(l1_rsp_deferred),
      .l1_rsp_aborted_o(l1_rsp_aborted),
      .l1_rsp_ad_fault_o(l1_rsp_ad_fault),
      .l1_rsp_ad_gpa_o(l1_rsp_ad_gpa),
      .mq_wait_o(mq_wait),
      .mq_core_o(mq_core),
      .mq_part_o(mq_part),
      .walk_start_valid_i(walk_start_valid),
      .walk_start_mq_i(walk_start_mq),
      .mq_rd_vpn_o(mq_rd_vpn),
      .mq_rd_ctx_o(mq_rd_ctx),
      .mq_rd_accmask_o(mq_rd_accmask),
      .mq_rd_tx_o(mq_rd_tx),
      .mq_rd_dead_o(mq_rd_dead),
      .mq_rd_core_o(mq_rd_core),
      .walk_requeue_i(walk_requeue),
      .walk_done_valid_i(walk_done_valid),
      .walk_done_ready_o(walk_done_ready),
      .walk_done_mq_i(walk_done_mq),
      .walk_done_entry_i(walk_done_entry),
      .walk_done_fault_i(walk_done_fault),
      .walk_done_gpa_i(walk_done_gpa),
      .walk_done_gpa_imp_i(walk_done_gpa_imp),
      .walk_done_fill_i(walk_done_fill),
      .walk_done_deferred_i(walk_done_deferred),
      .walk_done_aborted_i(walk_done_aborted),
      .walk_done_ad_fault_i(walk_done_ad_fault),
      .walk_done_ad_gpa_i(walk_done_ad_gpa),
      .inv_valid_i(inv_valid),
      .inv_cmd_i(inv_cmd),
      .inv_tag_i(inv_tag),
      .inv_done_o(inv_done),
      .inv_done_tag_o(inv_done_tag),
      .tx_abort_i(tx_abort),
      .tok_holder_i(tok_holder),
      .cfg_i(cfg_bits)
  );

  always #5 clk = ~clk;

  // Requests toward the L2 and walks of the walker model
  class tb_request;
    int core;
    int id;
    int ctx_index;
    int page;
    bit [37:0] vpn;
    bit [1:0] acc;
    bit tx;
    skh_ctx_t ctx;
    longint accepted;
    longint answered;
    bit answered_aborted;
    skh_walk_t allowed[$];
  endclass

  class tb_walk;
    int mq;
    bit [37:0] vpn;
    skh_ctx_t ctx;
    bit [2:0] accmask;
    bit tx;
    int core;
    longint started;
    longint finish_at;
    bit dead;
    bit presented;
    skh_walk_t result;
    bit deferred;
    bit [ADF_W-1:0] ad_fault;
    bit [GPA_W-1:0] ad_gpa;
  endclass

  // A/D update faults of the walk results the L2 took, by ad_gpa. Every
  // result gets an ad_gpa of its own, so an answer with a code names the
  // result it came from.
  typedef struct {
    bit [ADF_W-1:0] codes;
    string key;
    longint taken;
    bit stale;
    bit seen;
  } tb_ad_sent_t;
  tb_ad_sent_t ad_sent[bit [GPA_W-1:0]];
  longint aborted_key_at[string];
  int unsigned ad_tags_made;
  int unsigned ad_coded_answers;
  int unsigned ad_plain_answers;

  // Translation environment
  skh_mem mem;
  skh_pt_builder host;
  skh_pt_builder guest[VMS];
  skh_ref_model model;
  skh_cfg_t cfg;

  skh_ctx_t contexts[CONTEXTS];
  int context_vm[CONTEXTS];
  int context_group[CONTEXTS];
  int context_slot[CONTEXTS];
  int context_levels[CONTEXTS];
  bit [43:0] context_root[CONTEXTS];
  bit [43:0] vm_root[VMS];
  int vm_levels[VMS];
  bit [13:0] vm_vmid[VMS];
  int page_gen[CONTEXTS][PAGES];
  int global_gen[CONTEXTS][GLOBAL_FIRST+4];
  int vm_gen[VMS];

  // Bench state
  longint cycle;
  int errors;
  tb_request presenting[CORES];

  // The L1 shows the context of its lookups while it has no request, and the
  // L2 resolves its context number from that two cycles ahead. So a request
  // of a context key that its core has not shown waits two cycles, as after
  // the lookup that missed, and is then presented.
  logic [CTX_W-1:0] shown_ctx[CORES];
  int lead[CORES];
  bit showing[CORES];
  tb_request outstanding[CORES][MISS_IDS];
  tb_request directed[CORES][$];
  tb_walk walking[MQ_ENTRIES];
  int done_queue[$];
  bit started_last[MQ_ENTRIES];
  longint requeued_at[MQ_ENTRIES];
  longint last_abort[CORES];
  longint fault_done_at[string];
  skh_entry_t deferred_sent[string];
  int walk_count[string];
  tb_walk walk_results[string][$];
  bit [2:0] walk_masks[string][$];
  int total_walks;
  int total_responses;
  int total_aborted;
  int total_deferred;
  int total_requeues;
  int total_shootdowns;
  int shootdown_changes;
  int cap_max[CORES];
  bit [SD_TAG_W-1:0] inv_pending[$];
  longint inv_sent_at[$];
  bit [(1<<SD_TAG_W)-1:0] inv_tag_busy;
  string case_file;
  int case_count;
  int walkers_busy;
  bit mq_rd_tx_seen[MQ_ENTRIES];
  int mq_core_seen[MQ_ENTRIES];
  bit pending_change;
  skh_sdcmd_t stale_cmd;
  bit stale_pending;
  skh_sdcmd_t directed_cmd;
  bit directed_cmd_pending;
  int directed_abort;
  int reset_request;
  int reset_left;
  int done_stalls;
  int request_stalls;
  int queue_full_cycles;
  int total_parks;
  int total_replays;
  int burst_left;
  int burst_kind;
  int burst_sent;
  bit [CORES-1:0] start_cores;
  int stale_taken;
  int port_mq;
  bit debug;

  // Stimulus knobs
  int p_request;
  int p_tx;
  int p_cold;
  int p_shootdown;
  int p_change;
  int p_abort;
  int p_cancel;
  int p_start;
  int latency_min;
  int latency_max;
  bit hold_done;
  bit random_traffic;
  int mix_contexts[$];

  // Reporting
  function automatic void fail(string what);
    int file;
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (case_file != "" && case_count < 50) begin
      file = $fopen(case_file, "a");
      if (file != 0) begin
        $fdisplay(file, "[%0d] %s", cycle, what);
        $fclose(file);
      end
    end
    case_count++;
  endfunction

  // Address of a page of a context
  function automatic bit [63:0] page_va(int k, int p);
    if (p < GLOBAL_FIRST) return 64'h1000_0000 + 64'(p) * 64'h1000;
    if (p < SUPER_FIRST) return 64'h2000_0000 + 64'(p - GLOBAL_FIRST) * 64'h1000;
    if (p < GIGA_FIRST) return 64'h4000_0000 + 64'(p - SUPER_FIRST) * 64'h3000;
    if (p < COLD_FIRST) return 64'h8000_0000 + 64'(p - GIGA_FIRST) * 64'h0040_1000;
    if (p < SPCOLD_FIRST) return 64'h3000_0000 + 64'(p - COLD_FIRST) * 64'h1000;
    return 64'h6000_0000 + 64'(p - SPCOLD_FIRST) * 64'h20_0000;
  endfunction

  function automatic bit is_global_page(int p);
    return p >= GLOBAL_FIRST && p < SUPER_FIRST;
  endfunction

  // Leaf of a page: superpage pages share the leaf of their first page
  function automatic int leaf_page(int p);
    if (p >= SUPER_FIRST && p < GIGA_FIRST) return SUPER_FIRST;
    if (p >= GIGA_FIRST && p < COLD_FIRST) return GIGA_FIRST;
    return p;
  endfunction

  function automatic int leaf_size(int p);
    if (p >= SUPER_FIRST && p < GIGA_FIRST) return 21;
    if (p >= GIGA_FIRST && p < COLD_FIRST) return 30;
    if (p >= SPCOLD_FIRST) return 21;
    return 12;
  endfunction

  function automatic bit [7:0] leaf_flags(int p);
    if (p < HOT) return HOT_FLAGS[p];
    if (is_global_page(p)) return 8'hE7;

    // The replay tests park fetches that must be able to hit
    if (p >= COLD_FIRST + 700 && p < COLD_FIRST + 900) return 8'hCF;
    return 8'hC7;
  endfunction

  function automatic int gen_of(int k, int p);
    if (is_global_page(p)) return global_gen[context_group[k]][p];
    return page_gen[k][leaf_page(p)];
  endfunction

  // Output page of a stage-1 leaf, a host PPN or a guest PPN by context kind
  function automatic bit [43:0] s1_target(int k, int p);
    int gen;
    int owner;
    int lp;
    bit [43:0] unit;
    lp = leaf_page(p);
    gen = gen_of(k, p);
    owner = is_global_page(p) ? 16 + context_group[k] : k;
    if (context_vm[k] >= 0 && ctx_has_gstage(k)) begin
      // Guest pages alternate between two guest physical pages
      case (leaf_size(
          p
      ))
        30: return 44'h40000 * 44'(4 + context_slot[k] * 2 + (gen & 1));
        21: begin
          if (lp >= SPCOLD_FIRST) begin
            unit = 44'h0c0000 + 44'(context_slot[k]) * 44'h10000;
            return unit + 44'((lp - SPCOLD_FIRST) * 2 + (gen & 1)) * 44'h200;
          end
          return 44'h60000 + 44'(context_slot[k]) * 44'h1000 + 44'(gen & 1) * 44'h200;
        end
        default: begin
          if (is_global_page(p)) return 44'h50000 + 44'(p * 2 + (gen & 1));
          if (lp >= COLD_FIRST) begin
            return 44'h80000 + 44'(context_slot[k]) * 44'h10000 + 44'((lp - COLD_FIRST) * 2 +
                                                                      (gen & 1));
          end
          return 44'h40000 + 44'(context_slot[k]) * 44'h1000 + 44'(p * 2 + (gen & 1));
        end
      endcase
    end
    case (leaf_size(
        p
    ))
      30: return 44'((owner + 1) << 28) | 44'((gen & 32'h3ff) << 18);
      21: return 44'((owner + 1) << 28) | 44'((lp & 32'hfff) << 16) | 44'((gen & 32'h7f) << 9);
      default: return 44'((owner + 1) << 28) | 44'((lp & 32'hfff) << 12) | 44'(gen & 32'hfff);
    endcase
  endfunction

  function automatic bit ctx_has_gstage(int k);
    return contexts[k].virt && contexts[k].hgatp[63:60] != ATP_BARE;
  endfunction

  function automatic bit ctx_paged(int k);
    return !contexts[k].virt || contexts[k].vsatp[63:60] != ATP_BARE;
  endfunction

  // Host page of a guest physical page
  function automatic bit [43:0] g_target(int vm, bit [43:0] gppn, int size_log2);
    if (size_log2 == 21) begin
      return 44'((vm + 8) << 28) | 44'((gppn >> 9) & 44'h3ff) << 18 | 44'((vm_gen[vm] & 32'h1ff) << 9);
    end
    return 44'((vm + 8) << 28) | (gppn & 44'h1fffff) << 7 | 44'(vm_gen[vm] & 32'h7f);
  endfunction

  // G-stage leaves: 2 MiB over stage-1 superpages of Sv39x4 guests and over
  // every 2 MiB region of the Bare guest, 4 KiB elsewhere. The hot page 11 of
  // every guest lacks U, page 10 lacks A
  // and page 9 lacks W.
  function automatic void map_gstage(int k, int p, bit [63:0] gpa);
    int vm;
    int size_log2;
    bit [7:0] flags;
    bit [63:0] base;
    vm = context_vm[k];
    size_log2 = 12;
    if (leaf_size(p) > 12) size_log2 = 21;
    if (leaf_size(p) > 12 && vm_levels[vm] == 4 && ctx_paged(k)) size_log2 = 12;
    flags = 8'hDF;
    if (p == 11) flags = 8'hCF;
    if (p == 10) flags = 8'h9F;
    if (p == 9) flags = 8'hDB;
    base = size_log2 == 21 ? (gpa & ~64'h1f_ffff) : (gpa & ~64'hfff);
    host.map(vm_root[vm], vm_levels[vm], 1'b1, base, g_target(vm, 44'(base >> 12), size_log2),
             size_log2, flags);
  endfunction

  function automatic void map_page(int k, int p);
    bit [63:0] va;
    bit [43:0] target;
    int lp;
    int size_log2;
    bit [63:0] pte;
    lp = leaf_page(p);
    size_log2 = leaf_size(p);
    va = page_va(k, lp);

    // Stage 1
    if (ctx_paged(k)) begin
      target = s1_target(k, p);
      if (p == 14) begin
        pte = {10'b0, target, 2'b00, HOT_FLAGS[14]};
      end else if (p == 15) begin
        pte = 64'h0040_0000_0000_0000 | {10'b0, target, 2'b00, HOT_FLAGS[15]};
      end else begin
        pte = {10'b0, target, 2'b00, leaf_flags(p)};
      end
      if (contexts[k].virt && ctx_has_gstage(k)) begin
        guest[context_vm[k]].set_pte(context_root[k], context_levels[k], 1'b0, va,
                                     (size_log2 - 12) / 9, pte);
      end else begin
        host.set_pte(context_root[k], context_levels[k], 1'b0, va, (size_log2 - 12) / 9, pte);
      end
    end

    // G-stage of the page that the access reaches
    if (ctx_has_gstage(k)) begin
      bit [63:0] gpa;
      gpa = ctx_paged(k) ? {target, 12'b0} : va;
      if (size_log2 > 12 && ctx_paged(k)) begin
        for (int q = lp; q < lp + 4 && q < PAGES && leaf_page(q) == lp; q++) begin
          bit [63:0] offset;
          offset = page_va(k, q) & ((64'd1 << size_log2) - 1);
          for (int step = 0; step < 4; step++)
          map_gstage(k, p, (gpa | offset) + 64'(step) * 64'h1000);
        end
      end else if (size_log2 > 12) begin
        for (int q = lp; q < lp + 4 && q < PAGES && leaf_page(q) == lp; q++) begin
          map_gstage(k, p, page_va(k, q));
        end
      end else begin
        map_gstage(k, p, gpa);
      end
    end
  endfunction

  function automatic void map_context(int k);
    for (int p = 0; p < PAGES; p++) begin
      if (p == leaf_page(p)) map_page(k, p);
    end
  endfunction

  function automatic void build_environment();
    mem = new();
    model = new(mem);
    host = new(mem, 48'h0010_0000, 48'h0400_0000);
    cfg = skh_cfg_reset();

    // Guests: VMID, G-stage levels
    vm_vmid = '{14'h005, 14'h3a7, 14'h044, 14'h055};
    vm_levels = '{3, 4, 3, 0};
    for (int vm = 0; vm < VMS; vm++) begin
      vm_gen[vm] = 0;
      if (vm_levels[vm] != 0) begin
        bit [47:0] pool;
        pool = 48'h0800_0000 + 48'(vm) * 48'h0100_0000;
        vm_root[vm] = host.new_root(1'b1);
        guest[vm] = new(mem, pool, 48'h0080_0000);
        host.map_range(vm_root[vm], vm_levels[vm], 1'b1, 64'(pool), pool, 48'h0080_0000, 8'hD7);
      end
    end

    // Contexts
    define_context(0, 1'b0, ATP_SV39, 16'h011, -1, 0, 0);
    define_context(1, 1'b0, ATP_SV39, 16'h012, -1, 0, 1);
    define_context(2, 1'b0, ATP_SV48, 16'h013, -1, 0, 2);
    define_context(3, 1'b1, ATP_SV39, 16'h021, 0, 1, 0);
    define_context(4, 1'b1, ATP_SV39, 16'h022, 0, 1, 1);
    define_context(5, 1'b1, ATP_SV48, 16'h021, 1, 2, 0);
    define_context(6, 1'b1, ATP_BARE, 16'h000, 2, 3, 0);
    define_context(7, 1'b1, ATP_SV39, 16'h011, 3, 4, 0);
    for (int k = 0; k < CONTEXTS; k++) map_context(k);
  endfunction

  function automatic void define_context(int k, bit virt, bit [3:0] mode, bit [15:0] asid, int vm,
                                         int group, int slot);
    skh_ctx_t ctx;
    ctx = '0;
    ctx.priv = PRIV_S;
    ctx.virt = virt;
    context_vm[k] = vm;
    context_group[k] = group;
    context_slot[k] = slot;
    context_levels[k] = mode == ATP_SV48 ? 4 : 3;
    for (int p = 0; p < PAGES; p++) page_gen[k][p] = 0;
    for (int p = 0; p < GLOBAL_FIRST + 4; p++) global_gen[k][p] = 0;
    if (vm >= 0 && vm_levels[vm] != 0) begin
      ctx.hgatp = skh_atp(vm_levels[vm] == 4 ? ATP_SV48 : ATP_SV39, 16'(vm_vmid[vm]), vm_root[vm]);
      if (mode != ATP_BARE) begin
        context_root[k] = guest[vm].new_root(1'b0);
        ctx.vsatp = skh_atp(mode, asid, context_root[k]);
      end
    end else if (vm >= 0) begin
      ctx.hgatp = skh_atp(ATP_BARE, 16'(vm_vmid[vm]), 44'h0);
      context_root[k] = host.new_root(1'b0);
      ctx.vsatp = skh_atp(mode, asid, context_root[k]);
    end else begin
      context_root[k] = host.new_root(1'b0);
      ctx.satp = skh_atp(mode, asid, context_root[k]);
    end
    contexts[k] = ctx;
  endfunction

  // What the walker reports for a context and page
  function automatic bit [63:0] vpn_va(skh_ctx_t ctx, bit [37:0] vpn);
    if (ctx.virt && ctx.vsatp[63:60] == ATP_BARE) return {14'b0, vpn, 12'b0};
    return {{14{vpn[37]}}, vpn, 12'b0};
  endfunction

  function automatic skh_walk_t expected_walk(skh_ctx_t ctx, bit [37:0] vpn);
    return model.walk(ctx, vpn_va(ctx, vpn));
  endfunction

  function automatic string walk_key(skh_ctx_t ctx, bit [37:0] vpn);
    skh_ctx_t bare;
    bare = ctx;
    bare.priv = '0;
    bare.sum = 0;
    bare.mxr = 0;
    bare.vsum = 0;
    bare.vmxr = 0;
    bare.adue = 0;
    bare.hadue = 0;
    return $sformatf("%h:%h", skh_pack_ctx(bare), vpn);
  endfunction

  // Entry a transactional walk returns with its deferred A/D update applied
  function automatic skh_entry_t deferred_entry(skh_entry_t entry, bit [2:0] accmask);
    if (entry.s1en) entry.s1a = 1'b1;
    if (entry.s1en && accmask[ACC_STORE]) entry.s1d = 1'b1;
    entry.ga = 1'b1;
    if (accmask[ACC_STORE]) entry.gd = 1'b1;
    return entry;
  endfunction

  function automatic bit needs_update(skh_entry_t entry, bit [2:0] accmask);
    return deferred_entry(entry, accmask) != entry;
  endfunction

  // Response checks against the model
  function automatic bit same_result(skh_walk_t expected, skh_entry_t entry, bit [1:0] fault,
                                     bit [49:0] gpa, bit gpa_imp, skh_ctx_t ctx);
    if (fault != expected.fault) return 1'b0;
    if (fault == FLT_GUEST_PAGE) return gpa == expected.gpa && gpa_imp == expected.gpa_imp;
    if (fault != FLT_NONE) return 1'b1;
    if (entry != expected.entry) return 1'b0;

    // The L1 uses the page's guest physical address only for its own G-stage checks
    if (ctx.virt && ctx.hgatp[63:60] != ATP_BARE &&
        !(entry.gr && entry.gw && entry.gx && entry.ga && entry.gd)) begin
      return gpa[49:12] == expected.gpa[49:12];
    end
    return 1'b1;
  endfunction

  // A/D update faults of one answer. ad_gpa is free on an L2 hit, so an
  // answer without a code may be a hit or a result without one. A code must
  // come from a result of the request's page with that ad_gpa, and every
  // result with a code must reach some core with it.
  function automatic void check_ad_fault(int core, int id, tb_request request, bit aborted);
    bit [ADF_W-1:0] codes;
    bit [GPA_W-1:0] ad_gpa;
    string key;
    codes = l1_rsp_ad_fault[core*ADF_W+:ADF_W];
    ad_gpa = l1_rsp_ad_gpa[core*GPA_W+:GPA_W];
    key = walk_key(request.ctx, request.vpn);
    if (aborted) begin
      aborted_key_at[key] = cycle;
      return;
    end
    if (codes == '0) begin
      ad_plain_answers++;
      return;
    end
    if (!ad_sent.exists(ad_gpa) || ad_sent[ad_gpa].key != key) begin
      fail($sformatf("core %0d id %0d vpn %h: A/D faults %b with ad_gpa %h, which no walk result of the page carried",
                     core, id, request.vpn, codes, ad_gpa));
    end else if (codes != ad_sent[ad_gpa].codes) begin
      fail($sformatf("core %0d id %0d vpn %h: A/D faults %b, the walk gave %b (ad_gpa %h)", core, id,
                     request.vpn, codes, ad_sent[ad_gpa].codes, ad_gpa));
    end else begin
      ad_sent[ad_gpa].seen = 1'b1;
      ad_coded_answers++;
    end
  endfunction

  // Every result taken with a code must reach a core with it. The L2 drops a
  // result that a shootdown made stale and walks the entry again, which the
  // bench sees only as a later result of the page, and an aborted answer
  // leaves no one to answer.
  function automatic void check_ad_delivered();
    longint last_taken[string];
    int missing;
    missing = 0;
    foreach (ad_sent[ad_gpa]) begin
      string key;
      key = ad_sent[ad_gpa].key;
      if (!last_taken.exists(key) || last_taken[key] < ad_sent[ad_gpa].taken)
        last_taken[key] = ad_sent[ad_gpa].taken;
    end
    foreach (ad_sent[ad_gpa]) begin
      tb_ad_sent_t sent;
      sent = ad_sent[ad_gpa];
      if (sent.codes == '0 || sent.seen || sent.stale) continue;
      if (last_taken[sent.key] > sent.taken) continue;
      if (aborted_key_at.exists(sent.key) && aborted_key_at[sent.key] >= sent.taken) continue;
      missing++;
      if (missing <= 5) begin
        fail($sformatf("walk result of %s taken at %0d with A/D faults %b and ad_gpa %h reached no core",
                       sent.key, sent.taken, sent.codes, ad_gpa));
      end
    end
    if (missing > 5) fail($sformatf("%0d walk results in all reached no core", missing));
  endfunction

  function automatic void check_response(int core);
    bit [MISS_IDS-1:0] ids;
    skh_entry_t entry;
    bit [1:0] fault;
    bit [49:0] gpa;
    bit gpa_imp;
    bit deferred;
    bit aborted;
    ids = l1_rsp_ids[core*MISS_IDS+:MISS_IDS];
    entry = skh_unpack_entry(l1_rsp_entry[core*L1E_W+:L1E_W]);
    fault = l1_rsp_fault[core*FLT_W+:FLT_W];
    gpa = l1_rsp_gpa[core*GPA_W+:GPA_W];
    gpa_imp = l1_rsp_gpa_imp[core];
    deferred = l1_rsp_deferred[core];
    aborted = l1_rsp_aborted[core];
    if (ids == '0) fail($sformatf("core %0d: answer names no id", core));
    for (int id = 0; id < MISS_IDS; id++) begin
      tb_request request;
      bit matched;
      if (!ids[id]) continue;
      request = outstanding[core][id];
      if (request == null) begin
        fail($sformatf("core %0d: answer for id %0d, which has no outstanding request", core, id));
        continue;
      end
      outstanding[core][id] = null;
      request.answered = cycle;
      check_ad_fault(core, id, request, aborted);
      if (debug) begin
        $display("[%0d] answer core %0d id %0d fault %0d aborted %0d deferred %0d", cycle, core,
                 id, fault, aborted, deferred);
      end
      total_responses++;

      // Aborted answers only for transactional requests of an aborted transaction
      if (aborted) begin
        total_aborted++;
        request.answered_aborted = 1'b1;
        if (!request.tx || last_abort[core] < request.accepted) begin
          fail($sformatf(
               "core %0d id %0d: answered aborted, but the request (tx=%0d, accepted %0d) saw no abort of its transaction (last abort %0d)",
               core,
               id,
               request.tx,
               request.accepted,
               last_abort[core]
               ));
        end
        continue;
      end

      // Deferred answers only to the transactional requesters of that core
      if (deferred) begin
        string key;
        total_deferred++;
        key = $sformatf("%0d/%s", core, walk_key(request.ctx, request.vpn));
        if (!request.tx) begin
          fail($sformatf("core %0d id %0d: plain request answered with a deferred entry", core, id
               ));
        end else if (!deferred_sent.exists(key)) begin
          fail($sformatf(
               "core %0d id %0d vpn %h: deferred answer, but no deferred walk of this core for the page",
               core,
               id,
               request.vpn
               ));
        end else if (deferred_sent[key] != entry) begin
          fail($sformatf(
               "core %0d id %0d vpn %h: deferred entry\n  got      %s\n  expected %s",
               core,
               id,
               request.vpn,
               skh_entry_str(
                   entry
               ),
               skh_entry_str(
                   deferred_sent[key]
               )
               ));
        end
        continue;
      end

      // Faults are never cached, so a fault comes from a walk that ended after the request
      if (fault != FLT_NONE) begin
        string key;
        key = walk_key(request.ctx, request.vpn);
        if (!fault_done_at.exists(key) || fault_done_at[key] < request.accepted - 2) begin
          fail($sformatf(
               "core %0d id %0d vpn %h: fault %s answered without a faulting walk after the request (cached fault)",
               core,
               id,
               request.vpn,
               skh_fault_name(
                   fault
               )
               ));
        end
      end

      matched = 1'b0;
      foreach (request.allowed[i]) begin
        if (same_result(request.allowed[i], entry, fault, gpa, gpa_imp, request.ctx)) matched = 1;
      end
      if (!matched) begin
        skh_walk_t expected;
        expected = request.allowed[request.allowed.size()-1];
        fail($sformatf(
             "core %0d id %0d ctx %0d page %0d vpn %h tx %0d (accepted %0d): wrong answer\n  got      fault %s gpa %h imp %0d %s\n  expected fault %s gpa %h imp %0d %s",
             core,
             id,
             request.ctx_index,
             request.page,
             request.vpn,
             request.tx,
             request.accepted,
             skh_fault_name(
                 fault
             ),
             gpa,
             gpa_imp,
             skh_entry_str(
                 entry
             ),
             skh_fault_name(
                 expected.fault
             ),
             expected.gpa,
             expected.gpa_imp,
             skh_entry_str(
                 expected.entry
             )
             ));
      end
    end
  endfunction

  // Shootdown commands and the page-table changes they cover
  function automatic void change_page(int k, int p);
    if (is_global_page(p)) begin
      global_gen[context_group[k]][p]++;
      for (int other = 0; other < CONTEXTS; other++) begin
        if (context_group[other] == context_group[k]) map_page(other, p);
      end
    end else begin
      page_gen[k][leaf_page(p)]++;
      map_page(k, p);
    end
  endfunction

  function automatic void change_context(int k, bit with_global);
    for (int p = 0; p < PAGES; p++) begin
      if (p != leaf_page(p)) continue;
      if (is_global_page(p)) begin
        if (with_global) change_page(k, p);
      end else begin
        page_gen[k][p]++;
        map_page(k, p);
      end
    end
  endfunction

  function automatic void change_vm(int vm);
    vm_gen[vm]++;
    for (int k = 0; k < CONTEXTS; k++) begin
      if (context_vm[k] == vm) map_context(k);
    end
  endfunction

  function automatic int random_page(bit allow_cold);
    int pick;
    pick = $urandom_range(0, 99);
    if (allow_cold && pick < p_cold) begin
      if ($urandom_range(0, 7) == 0) return SPCOLD_FIRST + $urandom_range(0, SPCOLD - 1);
      return COLD_FIRST + $urandom_range(0, COLD - 1);
    end
    if (pick < 70) return $urandom_range(0, HOT - 1);
    if (pick < 80) return $urandom_range(GLOBAL_FIRST, SUPER_FIRST - 1);
    if (pick < 90) return $urandom_range(SUPER_FIRST, GIGA_FIRST - 1);
    return $urandom_range(GIGA_FIRST, COLD_FIRST - 1);
  endfunction

  // Builds a command and, when asked, changes the tables it covers. The
  // change is made later, at the apply cycle.
  skh_sdcmd_t change_cmd;
  int change_kind;
  int change_k;
  int change_p;
  int change_vm_index;

  function automatic skh_sdcmd_t make_shootdown(bit with_change, int kind = -1);
    skh_sdcmd_t cmd;
    int k;
    int p;
    int pick;
    cmd = '0;
    k = $urandom_range(0, CONTEXTS - 1);
    p = random_page(1'b1);
    cmd.virt = contexts[k].virt;
    cmd.vmid = contexts[k].virt ? contexts[k].hgatp[57:44] : 14'd0;
    cmd.asid = contexts[k].virt ? contexts[k].vsatp[59:44] : contexts[k].satp[59:44];
    cmd.addr = page_va(k, p);
    change_kind = -1;
    change_k = k;
    change_p = p;
    change_vm_index = context_vm[k];
    pick = $urandom_range(0, 99);
    case (kind)
      SDT_ADDR_ASID: pick = 0;
      SDT_ADDR: pick = 30;
      SDT_ASID: pick = 50;
      SDT_VMID: pick = 65;
      SDT_GPA: pick = 78;
      SDT_GLOBAL: pick = 90;
      6, 7: pick = 95;
      default: ;
    endcase
    if (pick < 30) begin
      cmd.kind = SDT_ADDR_ASID;
      if (with_change && ctx_paged(k) && !is_global_page(p)) change_kind = SDT_ADDR_ASID;
    end else if (pick < 50) begin
      cmd.kind = SDT_ADDR;
      if (with_change && ctx_paged(k)) change_kind = SDT_ADDR;
    end else if (pick < 65) begin
      cmd.kind = SDT_ASID;
      if (with_change && ctx_paged(k)) change_kind = SDT_ASID;
    end else if (pick < 78) begin
      cmd.kind = SDT_VMID;
      if (with_change) change_kind = SDT_VMID;
    end else if (pick < 90) begin
      cmd.kind = SDT_GPA;
      if (!cmd.virt) begin
        cmd.virt = 1'b1;
        cmd.vmid = vm_vmid[$urandom_range(0, VMS-1)];
      end
      change_vm_index = -1;
      for (int vm = 0; vm < VMS; vm++) if (vm_vmid[vm] == cmd.vmid) change_vm_index = vm;
      if (with_change && change_vm_index >= 0 && vm_levels[change_vm_index] != 0) begin
        change_kind = SDT_GPA;
      end
      cmd.addr = $urandom_range(0, 1) ? {s1_target(k, p), 12'b0} : page_va(k, p);
    end else if (pick < 95) begin
      cmd.kind = SDT_GLOBAL;
      if (with_change) change_kind = SDT_GLOBAL;
    end else begin
      cmd.kind = 3'($urandom_range(6, 7));
    end
    return cmd;
  endfunction

  function automatic void apply_change(skh_sdcmd_t cmd);
    case (change_kind)
      SDT_ADDR_ASID: change_page(change_k, change_p);
      SDT_ADDR: begin
        // Every ASID of the context that maps the address
        for (int k = 0; k < CONTEXTS; k++) begin
          if (context_group[k] == context_group[change_k] && ctx_paged(k)) begin
            if (is_global_page(change_p)) begin
              if (k == change_k) change_page(k, change_p);
            end else begin
              page_gen[k][leaf_page(change_p)]++;
              map_page(k, change_p);
            end
          end
        end
      end
      SDT_ASID: change_context(change_k, 1'b0);
      SDT_VMID: begin
        for (int k = 0; k < CONTEXTS; k++) begin
          if (context_group[k] == context_group[change_k]) change_context(k, 1'b1);
        end
        if (change_vm_index >= 0 && vm_levels[change_vm_index] != 0) change_vm(change_vm_index);
      end
      SDT_GPA: change_vm(change_vm_index);
      SDT_GLOBAL: begin
        for (int k = 0; k < CONTEXTS; k++) change_context(k, 1'b1);
        for (int vm = 0; vm < VMS; vm++) if (vm_levels[vm] != 0) change_vm(vm);
      end
      default: ;
    endcase
    if (change_kind >= 0) shootdown_changes++;
  endfunction

  // The expectations of every outstanding request after a table change. A
  // request accepted in the apply cycle may still see the old translation.
  function automatic void refresh_expectations();
    for (int core = 0; core < CORES; core++) begin
      for (int id = 0; id < MISS_IDS; id++) begin
        tb_request request;
        skh_walk_t fresh;
        request = outstanding[core][id];
        if (request == null) continue;
        fresh = expected_walk(request.ctx, request.vpn);
        if (request.accepted != cycle) request.allowed.delete();
        request.allowed.push_back(fresh);
      end
    end
  endfunction

  // Request generation
  function automatic tb_request new_request(int core, int k, int p, bit tx, int kind);
    tb_request request;
    bit [63:0] va;
    request = new();
    request.core = core;
    request.ctx_index = k;
    request.page = p;
    request.ctx = contexts[k];
    request.ctx.priv = $urandom_range(0, 1) ? PRIV_S : PRIV_U;
    request.ctx.sum = 1'($urandom_range(0, 1));
    request.ctx.mxr = 1'($urandom_range(0, 1));
    request.ctx.vsum = 1'($urandom_range(0, 1));
    va = page_va(k, p);
    if (p >= SUPER_FIRST && p < COLD_FIRST) va = va + 64'($urandom_range(0, 3)) * 64'h1000;
    request.vpn = va[49:12];
    request.tx  = tx;
    request.id  = -1;
    case (kind)
      0: request.acc = ACC_LOAD;
      1: request.acc = ACC_STORE;
      default: request.acc = ACC_FETCH;
    endcase

    // Directed tests count walks, and the L2 walks an access that its entry
    // denies, so they take a setting that permits the access where one
    // exists. Random traffic keeps its own draw.
    if (!random_traffic) void'(permit(request));

    return request;
  endfunction

  function automatic int free_id(int core, bit fetch);
    int first;
    int last;
    first = fetch ? DTLB_MISS_BUFS : 0;
    last  = fetch ? MISS_IDS - 1 : DTLB_MISS_BUFS - 1;
    for (int id = first; id <= last; id++) begin
      bit busy;
      busy = outstanding[core][id] != null;
      if (presenting[core] != null && presenting[core].id == id) busy = 1;
      if (!busy) return id;
    end
    return -1;
  endfunction

  // Drive helpers
  task automatic drive_request(int core, tb_request request);
    l1_req_valid[core] <= 1'b1;
    l1_req_vpn[core*VPN_W+:VPN_W] <= request.vpn;
    l1_req_id[core*MISS_ID_W+:MISS_ID_W] <= MISS_ID_W'(request.id);
    l1_req_acc[core*ACC_W+:ACC_W] <= request.acc;
    l1_req_tx[core] <= request.tx;
    l1_req_ctx[core*CTX_W+:CTX_W] <= skh_pack_ctx(request.ctx);
  endtask

  function automatic void clear_bench();
    for (int core = 0; core < CORES; core++) begin
      presenting[core] = null;
      shown_ctx[core] = '0;
      lead[core] = 0;
      showing[core] = 1'b0;
      for (int id = 0; id < MISS_IDS; id++) outstanding[core][id] = null;
      directed[core].delete();
      last_abort[core] = -1;
    end
    for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
      walking[mq] = null;
      started_last[mq] = 1'b0;
      requeued_at[mq] = -1;
    end
    done_queue.delete();
    inv_pending.delete();
    inv_sent_at.delete();
    inv_tag_busy = '0;
    fault_done_at.delete();
    deferred_sent.delete();
    pending_change = 1'b0;

    // Results taken before a reset are never answered
    ad_sent.delete();
    aborted_key_at.delete();
  endfunction

  task automatic drive_idle();
    l1_req_valid <= '0;
    l1_req_vpn <= '0;
    l1_req_id <= '0;
    l1_req_acc <= '0;
    l1_req_tx <= '0;
    l1_req_ctx <= '0;
    walk_start_valid <= 1'b0;
    walk_start_mq <= '0;
    walk_requeue <= '0;
    walk_done_valid <= 1'b0;
    walk_done_mq <= '0;
    walk_done_entry <= '0;
    walk_done_fault <= '0;
    walk_done_gpa <= '0;
    walk_done_gpa_imp <= 1'b0;
    walk_done_fill <= 1'b0;
    walk_done_deferred <= 1'b0;
    walk_done_aborted <= 1'b0;
    walk_done_ad_fault <= '0;
    walk_done_ad_gpa <= '0;
    inv_valid <= 1'b0;
    inv_cmd <= '0;
    inv_tag <= '0;
    tx_abort <= '0;
  endtask

  // One clock edge: check what the DUT did in the cycle that ends, then
  // drive the next cycle

  task automatic sample_and_drive();
    skh_sdcmd_t applied;
    bit applied_valid;
    int waiting_count[CORES];
    tb_walk taken;

    cycle++;
    taken = null;

    // Reset goes low right after this edge, with every input idle
    if (reset_request > 0) begin
      bench_rst_n <= 1'b0;
      reset_left = reset_request;
      reset_request = 0;
      clear_bench();
      walkers_busy = 0;
      drive_idle();
      return;
    end

    // Quiet while in reset; the first cycle after it may carry requests
    if (!rst_n) begin
      if (l1_req_ready != '0 || l1_rsp_valid != '0 || mq_wait != '0 || walk_done_ready ||
          inv_done) begin
        fail($sformatf(
             "outputs active in reset: ready %b rsp %b mq_wait %h walk_done_ready %b inv_done %b",
             l1_req_ready,
             l1_rsp_valid,
             mq_wait,
             walk_done_ready,
             inv_done
             ));
      end
      reset_left--;
      if (reset_left <= 0) begin
        bench_rst_n <= 1'b1;
        drive_next();
      end else begin
        drive_idle();
      end
      return;
    end


    // Accepted requests
    for (int core = 0; core < CORES; core++) begin
      if (l1_req_valid[core] && l1_req_ready[core]) begin
        tb_request request;
        request = presenting[core];
        request.accepted = cycle;
        if (debug) begin
          $display("[%0d] accept core %0d id %0d ctx %0d page %0d vpn %h tx %0d acc %0d", cycle,
                   core, request.id, request.ctx_index, request.page, request.vpn, request.tx,
                   request.acc);
        end
        request.allowed.delete();
        request.allowed.push_back(expected_walk(request.ctx, request.vpn));
        outstanding[core][request.id] = request;
        presenting[core] = null;
        showing[core] = 1'b0;
      end
    end

    // Walk starts: the entry's fields and its registered state
    for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
      if (started_last[mq] && mq_wait[mq]) begin
        fail($sformatf("miss queue entry %0d still waiting the cycle after its walk started", mq));
      end
      started_last[mq] = 1'b0;
      if (requeued_at[mq] == cycle - 2 && !mq_wait[mq] && walking[mq] == null) begin
        // A dead transactional entry may be dropped instead of waiting again
        if (!(mq_rd_tx_seen[mq] && last_abort[mq_core_seen[mq]] >= 0)) begin
          fail($sformatf("miss queue entry %0d not waiting the cycle after its requeue", mq));
        end
      end
    end
    if (walk_start_valid) begin
      tb_walk walk;
      skh_ctx_t ctx;
      int mq;
      mq = int'(walk_start_mq);
      ctx = skh_unpack_ctx(mq_rd_ctx);
      walk = new();
      walk.mq = mq;
      walk.vpn = mq_rd_vpn;
      walk.ctx = ctx;
      walk.accmask = mq_rd_accmask;
      walk.tx = mq_rd_tx;
      walk.core = int'(mq_rd_core);
      walk.started = cycle;
      walk.finish_at = cycle + longint'($urandom_range(latency_min, latency_max));
      walking[mq] = walk;
      started_last[mq] = 1'b1;
      mq_rd_tx_seen[mq] = mq_rd_tx;
      mq_core_seen[mq] = int'(mq_rd_core);
      walkers_busy++;
      total_walks++;
      if (!walk_count.exists(walk_key(ctx, walk.vpn))) walk_count[walk_key(ctx, walk.vpn)] = 0;
      walk_count[walk_key(ctx, walk.vpn)]++;
      walk_masks[walk_key(ctx, walk.vpn)].push_back(walk.accmask);
      check_walk_fields(walk);
      if (debug) begin
        $display("[%0d] walk start mq %0d core %0d vpn %h tx %0d accmask %b", cycle, mq, walk.core,
                 walk.vpn, walk.tx, walk.accmask);
      end
    end

    // Parked misses and replays sent, for the replay tests
    total_parks += $countones(dut.mq_park);
    total_replays += $countones(dut.rp_issue);

    // Backpressure seen
    if (walk_done_valid && !walk_done_ready) done_stalls++;
    for (int core = 0; core < CORES; core++) begin
      if (l1_req_valid[core] && !l1_req_ready[core]) request_stalls++;
    end

    // Walk results taken by the L2
    port_mq = walk_done_valid ? int'(walk_done_mq) : -1;
    if (walk_done_valid && walk_done_ready) begin
      int mq;
      tb_walk walk;
      mq = done_queue.pop_front();
      walk = walking[mq];
      taken = walk;
      if (debug) $display("[%0d] walk done taken mq %0d vpn %h", cycle, mq, walk.vpn);
      walking[mq] = null;
      walkers_busy--;
      if (walk.result.fault != FLT_NONE && !walk.dead) begin
        fault_done_at[walk_key(walk.ctx, walk.vpn)] = cycle;
      end
      if (!walk.dead) begin
        ad_sent[walk.ad_gpa] = '{walk.ad_fault, walk_key(walk.ctx, walk.vpn), cycle, 1'b0, 1'b0};
      end
      if (walk.deferred && !walk.dead) begin
        deferred_sent[$sformatf("%0d/%s", walk.core, walk_key(walk.ctx, walk.vpn))] =
            deferred_entry(walk.result.entry, walk.accmask);
      end
    end

    // Answers
    for (int core = 0; core < CORES; core++) begin
      if (l1_rsp_valid[core]) check_response(core);
    end

    // Miss-queue occupancy per core: waiting entries plus our walks
    foreach (waiting_count[core]) waiting_count[core] = 0;
    for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
      int owner;
      owner = -1;
      if (walking[mq] != null) owner = walking[mq].core;
      else if (mq_wait[mq]) owner = int'(mq_core[mq*CORE_W+:CORE_W]);
      if (owner >= CORES) begin
        fail($sformatf("miss queue entry %0d names core %0d", mq, owner));
      end else if (owner >= 0) begin
        waiting_count[owner]++;
      end
      if (mq_wait[mq] && walking[mq] != null && !started_last[mq]) begin
        fail($sformatf("miss queue entry %0d waiting while its walk is in progress", mq));
      end
    end
    begin
      int busy_entries;
      busy_entries = 0;
      foreach (waiting_count[core]) busy_entries += waiting_count[core];
      if (busy_entries == MQ_ENTRIES) queue_full_cycles++;
    end
    for (int core = 0; core < CORES; core++) begin
      if (waiting_count[core] > cap_max[core]) cap_max[core] = waiting_count[core];
      if (waiting_count[core] > CAP) begin
        fail($sformatf(
             "core %0d holds %0d miss-queue entries, cap %0d", core, waiting_count[core], CAP));
      end
    end

    // Shootdown completions, in command order
    if (inv_done) begin
      if (inv_pending.size() == 0) begin
        fail("inv_done without a command in flight");
      end else begin
        bit [SD_TAG_W-1:0] tag;
        tag = inv_pending.pop_front();
        void'(inv_sent_at.pop_front());
        inv_tag_busy[tag] = 1'b0;
        if (inv_done_tag != tag)
          fail($sformatf("inv_done tag %0d, expected %0d", inv_done_tag, tag));
      end
    end
    if (inv_sent_at.size() != 0 && cycle - inv_sent_at[0] > 200) begin
      fail($sformatf("shootdown with tag %0d not done after 200 cycles", inv_pending[0]));
      void'(inv_pending.pop_front());
      void'(inv_sent_at.pop_front());
    end

    // Apply cycle: tables change with the command
    applied_valid = inv_valid;
    applied = inv_cmd;
    if (applied_valid && debug) begin
      $display("[%0d] apply kind %0d virt %0d vmid %h asid %h addr %h change %0d", cycle, applied.kind,
               applied.virt, applied.vmid, applied.asid, applied.addr, pending_change);
    end
    if (applied_valid) begin
      total_shootdowns++;
      if (pending_change) begin
        apply_change(applied);
        pending_change = 1'b0;
        refresh_expectations();
      end
      for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
        tb_walk walk;
        walk = walking[mq];
        if (walk == null || !skh_ref_model::walk_matches(applied, walk.ctx, walk.vpn)) continue;
        if (!walk.presented) begin
          if ($urandom_range(0, 1)) walk.finish_at = -1;
        end else if (mq != port_mq && !walk.dead) begin
          // A result still queued behind the port is read again, as the
          // walker re-reads a finished walk that has not been offered yet
          read_result(walk);
        end
      end
    end

    // A result taken in or after the apply cycle of a change to its page is stale
    if (taken != null && !taken.dead) begin
      skh_walk_t now;
      now = expected_walk(taken.ctx, taken.vpn);
      if (now.fault != taken.result.fault || now.entry != taken.result.entry) begin
        stale_taken++;
        if (ad_sent.exists(taken.ad_gpa)) ad_sent[taken.ad_gpa].stale = 1'b1;
      end
    end

    // Transaction aborts
    for (int core = 0; core < CORES; core++) begin
      if (tx_abort[core]) begin
        last_abort[core] = cycle;
        for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
          if (walking[mq] != null && walking[mq].tx && walking[mq].core == core &&
              !walking[mq].presented) begin
            walking[mq].dead = 1'b1;
          end
        end
      end
    end

    // Ages
    for (int core = 0; core < CORES; core++) begin
      for (int id = 0; id < MISS_IDS; id++) begin
        if (outstanding[core][id] != null && cycle - outstanding[core][id].accepted > MAX_AGE) begin
          fail($sformatf(
               "core %0d id %0d vpn %h (ctx %0d page %0d) not answered after %0d cycles",
               core,
               id,
               outstanding[core][id].vpn,
               outstanding[core][id].ctx_index,
               outstanding[core][id].page,
               MAX_AGE
               ));
          outstanding[core][id] = null;
        end
      end
    end

    drive_next();
  endtask

  // The entry a walk starts on must belong to an outstanding request
  function automatic void check_walk_fields(tb_walk walk);
    bit found;
    bit [2:0] union_mask;
    bit [2:0] first_mask;
    found = 1'b0;
    union_mask = '0;
    first_mask = '0;
    if (walk.core >= CORES) begin
      fail($sformatf("walk start of entry %0d names core %0d", walk.mq, walk.core));
      return;
    end
    if (int'(mq_core[walk.mq*CORE_W+:CORE_W]) != walk.core) begin
      fail($sformatf(
           "entry %0d: mq_core %0d, mq_rd_core %0d",
           walk.mq,
           mq_core[walk.mq*CORE_W+:CORE_W],
           walk.core
           ));
    end
    if (mq_part[walk.mq*PART_W+:PART_W] != skh_partition_of(cfg, walk.ctx)) begin
      fail($sformatf(
           "entry %0d: partition %0d, expected %0d for VMID %h",
           walk.mq,
           mq_part[walk.mq*PART_W+:PART_W],
           skh_partition_of(
               cfg, walk.ctx
           ),
           walk.ctx.hgatp[57:44]
           ));
    end
    for (int core = 0; core < CORES; core++) begin
      for (int id = 0; id < MISS_IDS; id++) begin
        tb_request request;
        request = outstanding[core][id];
        if (request == null || request.vpn != walk.vpn || request.tx != walk.tx) continue;
        if (walk_key(request.ctx, request.vpn) != walk_key(walk.ctx, walk.vpn)) continue;
        union_mask[request.acc] = 1'b1;
        if (core == walk.core && skh_pack_ctx(request.ctx) == skh_pack_ctx(walk.ctx)) begin
          found = 1'b1;
          first_mask[request.acc] = 1'b1;
        end
      end
    end
    if (walk.tx && last_abort[walk.core] >= 0) return;
    if (!found) begin
      fail($sformatf(
           "walk start of entry %0d (core %0d vpn %h tx %0d) matches no outstanding request of that core",
           walk.mq,
           walk.core,
           walk.vpn,
           walk.tx
           ));
    end else if (walk.accmask == '0 || (walk.accmask & ~union_mask) != '0 ||
                 (walk.accmask & first_mask) == '0) begin
      fail($sformatf(
           "walk start of entry %0d: accmask %b, requesters have %b",
           walk.mq,
           walk.accmask,
           union_mask
           ));
    end
  endfunction

  function automatic void read_result(tb_walk walk);
    walk.result = expected_walk(walk.ctx, walk.vpn);
    walk.deferred = walk.tx && walk.result.fault == FLT_NONE &&
        needs_update(walk.result.entry, walk.accmask);

    // A/D update faults: none in most results, else a random code per kind
    walk.ad_fault = '0;
    if ($urandom_range(0, 99) < 30) begin
      for (int kind = 0; kind < 3; kind++) begin
        bit [1:0] codes[3] = '{FLT_NONE, FLT_GUEST_PAGE, FLT_ACCESS};
        walk.ad_fault[kind*FLT_W+:FLT_W] = FLT_W'(codes[$urandom_range(0, 2)]);
      end
    end
    ad_tags_made++;
    walk.ad_gpa = {GPA_W'($urandom()) << 24} | GPA_W'(ad_tags_made);
  endfunction

  // Next cycle's stimulus
  task automatic drive_next();
    int candidates[$];

    drive_idle();

    // L1 requests: hold the presented one, else maybe start another
    for (int core = 0; core < CORES; core++) begin
      if (presenting[core] == null) begin
        tb_request request;
        request = null;
        if (directed[core].size() != 0) begin
          int id;
          id = directed[core][0].id;
          if (id < 0) id = free_id(core, directed[core][0].acc == ACC_FETCH);
          if (id >= 0 && outstanding[core][id] == null) begin
            request = directed[core].pop_front();
            request.id = id;
          end
        end else if (random_traffic && $urandom_range(0, 99) < p_request) begin
          int kind;
          int id;
          kind = $urandom_range(0, 2);
          id   = free_id(core, kind == 2);
          if (id >= 0) begin
            request = new_request(
                core,
                mix_contexts[$urandom_range(
                    0, mix_contexts.size()-1
                )],
                random_page(
                    1'b1
                ),
                $urandom_range(
                    0, 99
                ) < p_tx,
                kind
            );
            request.id = id;
          end
        end
        presenting[core] = request;
      end
      if (presenting[core] != null && !showing[core]) begin
        if (l2_key(skh_pack_ctx(presenting[core].ctx)) != l2_key(shown_ctx[core])) begin
          lead[core] = 2;
        end
        shown_ctx[core] = skh_pack_ctx(presenting[core].ctx);
        if (lead[core] == 0) showing[core] = 1'b1;
        else lead[core]--;
      end
      if (showing[core]) drive_request(core, presenting[core]);
      else l1_req_ctx[core*CTX_W+:CTX_W] <= shown_ctx[core];
    end

    // Walker pool: one start a cycle on a waiting entry
    for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
      if (mq_wait[mq] && walking[mq] == null && requeued_at[mq] != cycle &&
          start_cores[mq_core[mq*CORE_W+:CORE_W]]) begin
        candidates.push_back(mq);
      end
    end
    if (candidates.size() != 0 && walkers_busy < WALKERS && $urandom_range(0, 99) < p_start) begin
      walk_start_valid <= 1'b1;
      walk_start_mq <= MQ_W'(candidates[$urandom_range(0, candidates.size()-1)]);
    end

    // Cancels and stale walks go back to waiting
    for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
      tb_walk walk;
      walk = walking[mq];
      if (walk == null || walk.presented || walk.started == cycle) continue;
      if (walk.finish_at == -1 || $urandom_range(0, 999) < p_cancel) begin
        walk_requeue[mq] <= 1'b1;
        requeued_at[mq] = cycle;
        walking[mq] = null;
        walkers_busy--;
        total_requeues++;
      end
    end

    // Finished walks line up for walk_done; the result is read now
    for (int mq = 0; mq < MQ_ENTRIES; mq++) begin
      tb_walk walk;
      walk = walking[mq];
      if (walk == null || walk.presented || walk_requeue[mq] || hold_done) continue;
      if (walk.finish_at >= 0 && cycle >= walk.finish_at) begin
        walk.presented = 1'b1;
        read_result(walk);
        walk_results[walk_key(walk.ctx, walk.vpn)].push_back(walk);
        done_queue.push_back(mq);
      end
    end
    if (done_queue.size() != 0) begin
      tb_walk walk;
      walk = walking[done_queue[0]];
      walk_done_valid <= 1'b1;
      walk_done_mq <= MQ_W'(walk.mq);
      walk_done_fault <= walk.result.fault;
      walk_done_gpa <= walk.result.gpa;
      walk_done_gpa_imp <= walk.result.gpa_imp;
      walk_done_aborted <= walk.dead;
      walk_done_ad_fault <= walk.ad_fault;
      walk_done_ad_gpa <= walk.ad_gpa;
      walk_done_deferred <= walk.deferred && !walk.dead;
      walk_done_fill <= walk.result.fault == FLT_NONE && !walk.deferred && !walk.dead;
      walk_done_entry <= walk.deferred ? skh_pack_entry(
          deferred_entry(walk.result.entry, walk.accmask)
      ) : skh_pack_entry(
          walk.result.entry
      );
    end

    // Command bursts, one command a cycle over every type
    if (burst_left > 0) begin
      int tag;
      tag = burst_tag();
      if (tag >= 0) begin
        issue_shootdown(tag, make_shootdown(1'b1, burst_kind));
        burst_kind = (burst_kind + 1) % 8;
        burst_left--;
        burst_sent++;
      end
    end else if (random_traffic && $urandom_range(0, 999) < p_shootdown) begin
      int tag;
      tag = $urandom_range(0, CORES - 1);
      if (!inv_tag_busy[tag])
        issue_shootdown(tag, make_shootdown($urandom_range(0, 99) < p_change));
    end

    // Directed commands; the stale case sends its command with the first walk_done
    if (stale_pending && done_queue.size() != 0 && walking[done_queue[0]].started != cycle) begin
      int tag;
      tag = free_tag();
      if (tag >= 0) begin
        stale_pending = 1'b0;
        change_kind   = SDT_ADDR_ASID;
        issue_shootdown(tag, stale_cmd);
      end
    end else if (directed_cmd_pending) begin
      int tag;
      tag = free_tag();
      if (tag >= 0) begin
        directed_cmd_pending = 1'b0;
        issue_shootdown(tag, directed_cmd);
      end
    end
    if (directed_abort >= 0) begin
      tx_abort[directed_abort] <= 1'b1;
      directed_abort = -1;
    end

    // Transaction aborts
    if (random_traffic) begin
      for (int core = 0; core < CORES; core++) begin
        if ($urandom_range(0, 999) < p_abort) tx_abort[core] <= 1'b1;
      end
    end
  endtask

  // Tags are only echoed, so a burst may use every tag value
  function automatic int burst_tag();
    for (int tag = 0; tag < (1 << SD_TAG_W); tag++) if (!inv_tag_busy[tag]) return tag;
    return -1;
  endfunction

  function automatic int free_tag();
    for (int tag = 0; tag < CORES; tag++) if (!inv_tag_busy[tag]) return tag;
    return -1;
  endfunction

  task automatic issue_shootdown(int tag, skh_sdcmd_t cmd);
    inv_valid <= 1'b1;
    inv_cmd   <= cmd;
    inv_tag   <= SD_TAG_W'(tag);
    inv_tag_busy[tag] = 1'b1;
    inv_pending.push_back(SD_TAG_W'(tag));
    inv_sent_at.push_back(cycle + 1);
    pending_change = change_kind >= 0;
  endtask

  always @(posedge clk) sample_and_drive();

  // The token moves now and then in random traffic
  bit random_holder = 1'b0;

  initial tok_holder = '0;

  always @(negedge clk) begin
    if (random_holder && $urandom_range(0, 299) == 0) begin
      tok_holder = '0;
      if ($urandom_range(0, 1)) tok_holder[$urandom_range(0, CORES - 1)] = 1'b1;
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // Directed helpers, called between edges
  task automatic settle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic bit bench_idle();
    if (done_queue.size() != 0 || walkers_busy != 0 || inv_pending.size() != 0) return 0;
    for (int core = 0; core < CORES; core++) begin
      if (presenting[core] != null || directed[core].size() != 0) return 0;
      for (int id = 0; id < MISS_IDS; id++) if (outstanding[core][id] != null) return 0;
    end
    return 1;
  endfunction

  task automatic wait_idle(string phase, int limit = 20000);
    int waited;
    waited = 0;
    while (!bench_idle() || mq_wait != '0) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: bench not idle after %0d cycles (mq_wait %h)", phase, limit, mq_wait));
        return;
      end
    end
  endtask

  // Context key as the L2 resolves it: V, VMID and ASID
  function automatic logic [30:0] l2_key(logic [CTX_W-1:0] ctx);
    logic virt;
    virt = ctx[CTX_VIRT];
    return {virt, virt ? ctx[CTX_HGATP_LSB+ATP_VMID_LSB+:VMID_W] : VMID_W'(0),
            virt ? ctx[CTX_VSATP_LSB+ATP_ASID_LSB+:ASID_W] : ctx[CTX_SATP_LSB+ATP_ASID_LSB+:ASID_W]};
  endfunction

  // Cores whose lookups run in context k from now, as the L1 shows them
  task automatic show_context(int core, int k);
    shown_ctx[core] = skh_pack_ctx(contexts[k]);
  endtask

  function automatic tb_request issue(int core, int k, int p, bit tx, int kind, int id = -1);
    tb_request request;
    request = new_request(core, k, p, tx, kind);
    request.id = id;
    directed[core].push_back(request);
    return request;
  endfunction

  task automatic wait_answer(tb_request request, string phase, int limit = 3000);
    int waited;
    waited = 0;
    while (request.answered == 0) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "%s: request of core %0d page %0d not answered", phase, request.core, request.page));
        return;
      end
    end
  endtask

  // Whether an entry fails the request's permission check in either stage,
  // so that the L2 walks instead of hitting
  function automatic bit denied(tb_request request, skh_entry_t entry);
    skh_acc_e acc;
    acc = skh_acc_e'(request.acc);
    if (entry.s1en && !skh_ref_model::s1_allows(request.ctx, acc, entry.s1r, entry.s1w, entry.s1x,
                                                entry.s1u)) begin
      return 1'b1;
    end
    return !skh_ref_model::g_allows(request.ctx, acc, 1'b0, entry.gr, entry.gw, entry.gx);
  endfunction

  function automatic int walks_of(int k, int p);
    string key;
    bit [37:0] vpn;
    vpn = page_va(k, p) >> 12;
    key = walk_key(contexts[k], vpn);
    return walk_count.exists(key) ? walk_count[key] : 0;
  endfunction

  function automatic int results_of(int k, int p);
    string key;
    key = walk_key(contexts[k], page_va(k, p) >> 12);
    return walk_results.exists(key) ? walk_results[key].size() : 0;
  endfunction

  // Whether the result of a page's walk, once filled into the L2, serves a
  // following entry's lookup: the walk filled the L2, and the lookup finds A,
  // and D for a store, wherever the following context's ADUE asks for them
  function automatic bit fill_serves(int k, int p, int index, skh_ctx_t ctx, bit store);
    string key;
    tb_walk walk;
    skh_entry_t entry;
    key = walk_key(contexts[k], page_va(k, p) >> 12);
    if (!walk_results.exists(key) || index >= walk_results[key].size()) return 1'b0;
    walk = walk_results[key][index];
    if (walk.result.fault != FLT_NONE || walk.deferred || walk.dead) return 1'b0;
    entry = walk.result.entry;
    if (entry.s1en && !skh_ref_model::s1_allows(ctx, store ? SKH_ACC_STORE : SKH_ACC_LOAD, entry.s1r,
                                                entry.s1w, entry.s1x, entry.s1u)) begin
      return 1'b0;
    end
    if (!skh_ref_model::g_allows(ctx, store ? SKH_ACC_STORE : SKH_ACC_LOAD, 1'b0, entry.gr, entry.gw,
                                 entry.gx)) begin
      return 1'b0;
    end
    if (!entry.s1a || (store && !entry.s1d)) return 1'b0;
    if (!entry.ga || (store && !entry.gd)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void quiet_knobs();
    random_traffic = 1'b0;
    p_cancel = 0;
    p_start = 100;
    latency_min = 3;
    latency_max = 8;
    hold_done = 1'b0;
    start_cores = '1;
    burst_left = 0;
  endfunction

  // Reset in mid-traffic. Every translation changes while reset is low, so
  // an entry that survived it would be caught, and requests queued then go
  // out in the first cycle after it.
  task automatic reset_dut(int cycles, bit renew);
    reset_request = cycles;
    while (reset_request != 0 || rst_n) @(negedge clk);
    power_on_rst_n = 1'b1;
    if (renew) begin
      for (int k = 0; k < CONTEXTS; k++) change_context(k, 1'b1);
      for (int vm = 0; vm < VMS; vm++) if (vm_levels[vm] != 0) change_vm(vm);
      for (int core = 0; core < CORES; core++) void'(issue(core, core % CONTEXTS, 0, 1'b0, 0));
    end
    while (!rst_n) @(negedge clk);
  endtask

  // Fill a page, then look it up again from another core: an uncontended hit
  task automatic test_hit_latency();
    tb_request first;
    tb_request again;
    int pages[$];
    quiet_knobs();
    pages = '{0, 1, 4, GLOBAL_FIRST, SUPER_FIRST, GIGA_FIRST + 1, 7};
    for (int k = 0; k < CONTEXTS; k++) begin
      foreach (pages[i]) begin
        int walks;
        first = issue(0, k, pages[i], 1'b0, 0);
        wait_answer(first, "hit latency fill");
        wait_idle("hit latency fill");
        if (expected_walk(first.ctx, first.vpn).fault != FLT_NONE) begin
          fail($sformatf("hit latency: ctx %0d page %0d faults in the model", k, pages[i]));
          continue;
        end
        settle(4);
        walks = total_walks;
        again = issue(CORES - 1, k, pages[i], 1'b0, 1);
        again.vpn = first.vpn;
        wait_answer(again, "hit latency");
        if (denied(again, expected_walk(again.ctx, again.vpn).entry)) begin
          if (total_walks == walks) begin
            fail($sformatf("hit latency: ctx %0d page %0d hit an entry that denies the access",
                           k, pages[i]));
          end
        end else if (total_walks != walks) begin
          fail($sformatf("hit latency: ctx %0d page %0d missed after its fill", k, pages[i]));
        end else if (again.answered - again.accepted > HIT_LATENCY) begin
          fail($sformatf(
               "hit latency: ctx %0d page %0d answered %0d cycles after acceptance, limit %0d",
               k,
               pages[i],
               again.answered - again.accepted,
               HIT_LATENCY
               ));
        end
        wait_idle("hit latency");
      end
    end
  endtask

  // Plain misses merge across cores; transactional ones only within a core
  task automatic test_merging();
    tb_request requests[$];
    int walks_before;
    int results_before;
    int expected;
    quiet_knobs();
    hold_done = 1'b1;

    // Plain misses of several cores, each once the first has its entry
    walks_before = walks_of(0, 5);
    requests.push_back(issue(0, 0, 5, 1'b0, 0));
    while (mq_wait == '0 && walkers_busy == 0) @(negedge clk);
    for (int core = 1; core < CORES && core < 4; core++) begin
      requests.push_back(issue(core, 0, 5, 1'b0, (core % 2) * 2));
      settle(2);
    end
    settle(20);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "plain merge");
    wait_idle("plain merge");
    if (walks_of(0, 5) - walks_before != 1) begin
      fail($sformatf(
           "plain misses of %0d cores to one page took %0d walks, expected 1",
           requests.size(),
           walks_of(
               0, 5
           ) - walks_before
           ));
    end

    // Plain misses of two cores a few cycles apart
    for (int gap = 1; gap <= 4; gap++) begin
      requests.delete();
      hold_done = 1'b1;
      walks_before = walks_of(1, COLD_FIRST + 300 + gap);
      requests.push_back(issue(0, 1, COLD_FIRST + 300 + gap, 1'b0, 0));
      settle(gap);
      requests.push_back(issue(1, 1, COLD_FIRST + 300 + gap, 1'b0, 0));
      settle(20);
      hold_done = 1'b0;
      foreach (requests[i]) wait_answer(requests[i], "plain merge close");
      wait_idle("plain merge close");
      if (walks_of(1, COLD_FIRST + 300 + gap) - walks_before != 1) begin
        fail($sformatf(
             "plain misses of two cores to one page %0d cycles apart took %0d walks, expected 1",
             gap,
             walks_of(
                 1, COLD_FIRST + 300 + gap
             ) - walks_before
             ));
      end
    end

    // Transactional misses of two cores: the second follows the first's
    // walk, and is walked itself only if that walk's fill does not serve it
    requests.delete();
    hold_done = 1'b1;
    walks_before = walks_of(3, 6);
    results_before = results_of(3, 6);
    requests.push_back(issue(0, 3, 6, 1'b1, 0));
    settle(3);
    requests.push_back(issue(1, 3, 6, 1'b1, 0));
    settle(20);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "transactional merge");
    wait_idle("transactional merge");
    expected = fill_serves(3, 6, results_before, requests[1].ctx, 1'b0) ? 1 : 2;
    if (walks_of(3, 6) - walks_before != expected) begin
      fail($sformatf(
           "transactional misses of two cores to one page took %0d walks, expected %0d",
           walks_of(
               3, 6
           ) - walks_before,
           expected
           ));
    end

    // Plain and transactional of one core, and plain then transactional of
    // two cores: both transactional misses follow the plain walk
    requests.delete();
    hold_done = 1'b1;
    walks_before = walks_of(1, 12);
    results_before = results_of(1, 12);
    requests.push_back(issue(0, 1, 12, 1'b0, 1));
    settle(3);
    requests.push_back(issue(0, 1, 12, 1'b1, 1));
    settle(3);
    requests.push_back(issue(1, 1, 12, 1'b1, 0));
    settle(20);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "mixed merge");
    wait_idle("mixed merge");
    expected = 1 + (fill_serves(1, 12, results_before, requests[1].ctx, 1'b1) ? 0 : 1) +
        (fill_serves(1, 12, results_before, requests[2].ctx, 1'b0) ? 0 : 1);
    if (walks_of(1, 12) - walks_before != expected) begin
      fail($sformatf(
           "plain, transactional and other-core transactional misses took %0d walks, expected %0d",
           walks_of(
               1, 12
           ) - walks_before,
           expected
           ));
    end
  endtask

  // Access kinds of the walks of a page since a count of its walks
  function automatic string masks_since(int k, int p, int first);
    string key;
    string text;
    key = walk_key(contexts[k], page_va(k, p) >> 12);
    text = "";
    if (!walk_masks.exists(key)) return text;
    for (int i = first; i < walk_masks[key].size(); i++) begin
      text = {text, $sformatf(" %b", walk_masks[key][i])};
    end
    return text;
  endfunction

  function automatic bit [2:0] mask_of_walk(int k, int p, int index);
    string key;
    key = walk_key(contexts[k], page_va(k, p) >> 12);
    if (!walk_masks.exists(key) || index >= walk_masks[key].size()) return '0;
    return walk_masks[key][index];
  endfunction

  task automatic wait_walks(int k, int p, int count, string phase);
    int waited;
    waited = 0;
    while (walks_of(k, p) < count && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (walks_of(k, p) < count) fail($sformatf("%s: walk %0d of the page never started", phase, count));
  endtask

  // A store never joins a walk started for loads or fetches only. It takes an
  // entry of its own, and a later load may join either walk.
  task automatic test_store_merge();
    tb_request requests[$];
    int first;
    int first_result;
    int expected;
    int page;
    quiet_knobs();

    // Store after a load's walk has started: two walks
    page = COLD_FIRST + 400;
    hold_done = 1'b1;
    first = walks_of(0, page);
    requests.push_back(issue(0, 0, page, 1'b0, 0));
    wait_walks(0, page, first + 1, "store after load walk");
    settle(2);
    requests.push_back(issue(1, 0, page, 1'b0, 1));
    settle(20);
    requests.push_back(issue(2 % CORES, 0, page, 1'b0, 0));
    settle(20);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "store after load walk");
    wait_idle("store after load walk");
    if (walks_of(0, page) - first != 2) begin
      fail($sformatf(
           "store after a started load walk: %0d walks, expected 2 (access kinds%s)",
           walks_of(0, page) - first, masks_since(0, page, first)));
    end else if (mask_of_walk(0, page, first)[ACC_STORE] ||
                 !mask_of_walk(0, page, first + 1)[ACC_STORE]) begin
      fail($sformatf("store after a started load walk: access kinds%s, expected the store in the second only",
                     masks_since(0, page, first)));
    end

    // Fetch walk, then a store: two walks again
    requests.delete();
    page = COLD_FIRST + 401;
    hold_done = 1'b1;
    first = walks_of(1, page);
    requests.push_back(issue(0, 1, page, 1'b0, 2));
    wait_walks(1, page, first + 1, "store after fetch walk");
    requests.push_back(issue(3 % CORES, 1, page, 1'b0, 1));
    settle(20);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "store after fetch walk");
    wait_idle("store after fetch walk");
    if (walks_of(1, page) - first != 2) begin
      fail($sformatf("store after a started fetch walk: %0d walks, expected 2 (access kinds%s)",
                     walks_of(1, page) - first, masks_since(1, page, first)));
    end

    // Store before the walk starts: it joins, and the walk is for both
    requests.delete();
    page = COLD_FIRST + 402;
    p_start = 0;
    first = walks_of(0, page);
    requests.push_back(issue(0, 0, page, 1'b0, 0));
    settle(15);
    requests.push_back(issue(1, 0, page, 1'b0, 1));
    settle(15);
    p_start = 100;
    foreach (requests[i]) wait_answer(requests[i], "store before walk");
    wait_idle("store before walk");
    if (walks_of(0, page) - first != 1) begin
      fail($sformatf("store joining a waiting load entry: %0d walks, expected 1 (access kinds%s)",
                     walks_of(0, page) - first, masks_since(0, page, first)));
    end else if (mask_of_walk(0, page, first) != 3'b011) begin
      fail($sformatf("store joining a waiting load entry: access kinds%s, expected 011",
                     masks_since(0, page, first)));
    end

    // Store walk started: a later store and a later load join it
    requests.delete();
    page = COLD_FIRST + 403;
    hold_done = 1'b1;
    first = walks_of(2, page);
    requests.push_back(issue(0, 2, page, 1'b0, 1));
    wait_walks(2, page, first + 1, "store walk");
    requests.push_back(issue(1, 2, page, 1'b0, 1));
    settle(3);
    requests.push_back(issue(2 % CORES, 2, page, 1'b0, 0));
    settle(20);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "store walk");
    wait_idle("store walk");
    if (walks_of(2, page) - first != 1) begin
      fail($sformatf("store and load joining a started store walk: %0d walks, expected 1",
                     walks_of(2, page) - first));
    end

    // With ADUE set a load does not join a started store walk either, and
    // misses of the same kind but another privilege never share a walk. Both
    // follow the first walk and are walked only if its fill does not serve
    // them.
    contexts[0].adue = 1'b1;
    requests.delete();
    page = COLD_FIRST + 404;
    hold_done = 1'b1;
    first = walks_of(0, page);
    first_result = results_of(0, page);
    requests.push_back(issue(0, 0, page, 1'b0, 1));
    requests[0].ctx.priv = PRIV_S;
    wait_walks(0, page, first + 1, "load after store walk, ADUE");
    requests.push_back(issue(1, 0, page, 1'b0, 0));
    requests[1].ctx.priv = PRIV_S;
    requests[1].ctx.sum = requests[0].ctx.sum;
    requests[1].ctx.mxr = requests[0].ctx.mxr;
    settle(20);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "load after store walk, ADUE");
    wait_idle("load after store walk, ADUE");
    expected = fill_serves(0, page, first_result, requests[1].ctx, 1'b0) ? 1 : 2;
    if (walks_of(0, page) - first != expected) begin
      fail($sformatf("ADUE set, load after a started store walk: %0d walks, expected %0d",
                     walks_of(0, page) - first, expected));
    end

    requests.delete();
    page = COLD_FIRST + 405;
    p_start = 0;
    first = walks_of(0, page);
    first_result = results_of(0, page);
    requests.push_back(issue(0, 0, page, 1'b0, 0));
    requests[0].ctx.priv = PRIV_S;
    settle(15);
    requests.push_back(issue(1, 0, page, 1'b0, 0));
    requests[1].ctx.priv = PRIV_U;
    requests[1].ctx.sum = requests[0].ctx.sum;
    requests[1].ctx.mxr = requests[0].ctx.mxr;
    settle(15);
    p_start = 100;
    foreach (requests[i]) wait_answer(requests[i], "privilege, ADUE");
    wait_idle("privilege, ADUE");
    contexts[0].adue = 1'b0;
    expected = fill_serves(0, page, first_result, requests[1].ctx, 1'b0) ? 1 : 2;
    if (walks_of(0, page) - first != expected) begin
      fail($sformatf("ADUE set, S and U loads of one page: %0d walks, expected %0d",
                     walks_of(0, page) - first, expected));
    end
  endtask

  // With ADUE set, an L2 entry that still needs A, or D for a store, is
  // walked again instead of hit
  // A hit that lacks A, or D for a store, walks whatever ADUE says
  task automatic adue_expect(int core, int k, int page, int kind, bit walk, string what);
    tb_request request;
    int walks_before;
    walks_before = total_walks;
    request = issue(core, k, page, 1'b0, kind);
    wait_answer(request, what);
    wait_idle(what);
    if (walk && total_walks == walks_before) fail($sformatf("%s: hit an entry it must walk past", what));
    if (!walk && total_walks != walks_before) fail($sformatf("%s: walked on an entry that serves it", what));
  endtask

  task automatic test_adue_hits();
    tb_request request;
    int a_clear;
    int d_clear;
    quiet_knobs();
    a_clear = 12;
    d_clear = 13;

    // Fill both pages with ADUE clear
    for (int i = 0; i < 2; i++) begin
      request = issue(0, 0, i == 0 ? a_clear : d_clear, 1'b0, 0);
      wait_answer(request, "adue fill");
      wait_idle("adue fill");
    end

    // A clear walks for any access, D clear only for a store, with ADUE clear or set
    for (int adue = 0; adue < 2; adue++) begin
      string name = $sformatf("ADUE %0d", adue);
      contexts[0].adue = adue[0];
      adue_expect(1, 0, a_clear, 0, 1'b1, {name, " load, A clear"});
      adue_expect(2 % CORES, 0, d_clear, 0, 1'b0, {name, " load, A set and D clear"});
      adue_expect(3 % CORES, 0, d_clear, 1, 1'b1, {name, " store, D clear"});
    end
    contexts[0].adue = 1'b0;

    // A guest's VS-stage A clear walks under either ADUE, or neither
    request = issue(0, 3, a_clear, 1'b0, 0);
    wait_answer(request, "hadue fill");
    wait_idle("hadue fill");
    for (int bits = 0; bits < 4; bits++) begin
      contexts[3].adue = bits[0];
      contexts[3].hadue = bits[1];
      adue_expect(1, 3, a_clear, 0, 1'b1, $sformatf("guest load, VS-stage A clear, ADUE %0d HADUE %0d",
                                                      bits[0], bits[1]));
    end
    contexts[3].adue = 1'b0;
    contexts[3].hadue = 1'b0;
  endtask

  // An L2 lookup whose entry denies the access in either stage walks
  task automatic lookup_denied(int k, int p, int kind, bit user, bit sum, bit mxr, bit walk,
                               string what);
    tb_request request;
    int walks;

    // Fill with a load or fetch that the entry permits
    request = issue(0, k, p, 1'b0, kind == 2 ? 2 : 0);
    wait_answer(request, {what, " fill"});
    wait_idle({what, " fill"});

    walks = total_walks;
    request = issue(1, k, p, 1'b0, kind);
    request.ctx.priv = user ? PRIV_U : PRIV_S;
    request.ctx.sum  = sum;
    request.ctx.vsum = sum;
    request.ctx.mxr  = mxr;
    wait_answer(request, what);
    wait_idle(what);
    if (walk && total_walks == walks) fail($sformatf("%s: hit an entry that denies it", what));
    if (!walk && total_walks != walks) fail($sformatf("%s: walked on a permitted entry", what));
  endtask

  task automatic test_denied_hits();
    int ctxs[2] = '{0, 3};
    quiet_knobs();

    // Page 1 is RW without U, page 4 RW with U, page 3 X alone
    foreach (ctxs[i]) begin
      int k = ctxs[i];
      string name = $sformatf("denied hit, ctx %0d", k);
      lookup_denied(k, 1, 2, 0, 0, 0, 1'b1, {name, " fetch without X"});
      lookup_denied(k, 1, 0, 1, 0, 0, 1'b1, {name, " U load of an S page"});
      lookup_denied(k, 1, 1, 0, 0, 0, 1'b0, {name, " S store"});
      lookup_denied(k, 4, 0, 0, 0, 0, 1'b1, {name, " S load of a U page without SUM"});
      lookup_denied(k, 4, 0, 0, 1, 0, 1'b0, {name, " S load of a U page with SUM"});
      lookup_denied(k, 4, 2, 1, 0, 0, 1'b1, {name, " U fetch without X"});
    end

    // Context 0 keeps page 3 out of the L2 for the stale walk test
    lookup_denied(3, 3, 0, 0, 0, 0, 1'b1, "denied hit, ctx 3 load of X without MXR");
    lookup_denied(3, 3, 0, 0, 0, 1, 1'b0, "denied hit, ctx 3 load of X with MXR");

    // The guest's page 9 lacks W in the G-stage
    lookup_denied(3, 9, 1, 0, 0, 0, 1'b1, "denied hit, G-stage store without W");
    lookup_denied(3, 9, 0, 0, 0, 0, 1'b0, "denied hit, G-stage load");
  endtask

  // One core fills its share of the miss queue; the others still get entries
  task automatic test_cap();
    tb_request requests[$];
    tb_request other;
    quiet_knobs();
    p_start = 0;
    for (int i = 0; i < MISS_IDS; i++) begin
      requests.push_back(issue(0, 2, COLD_FIRST + 100 + i, 1'b0, i < 4 ? 0 : 2));
    end
    settle(40);
    other = issue(1, 2, COLD_FIRST + 200, 1'b0, 0);
    settle(40);
    if (other.accepted == 0) fail("cap: another core's miss not accepted while core 0 is capped");
    p_start = 30;
    foreach (requests[i]) wait_answer(requests[i], "cap");
    wait_answer(other, "cap");
    wait_idle("cap");
    if (cap_max[0] < CAP && CAP < MISS_IDS) begin
      fail($sformatf("cap: core 0 reached only %0d entries, cap %0d", cap_max[0], CAP));
    end
  endtask

  // Cancelled walks go back to waiting and are answered once
  task automatic test_requeue();
    tb_request requests[$];
    quiet_knobs();
    p_cancel = 100;
    latency_min = 10;
    latency_max = 20;
    for (int i = 0; i < 8; i++) begin
      requests.push_back(issue(i % CORES, i % CONTEXTS, i, i % 3 == 0, i % 3));
    end
    foreach (requests[i]) wait_answer(requests[i], "requeue");
    p_cancel = 0;
    wait_idle("requeue");
    if (total_requeues == 0) fail("requeue: no walk was cancelled");
  endtask

  // A walk result delivered in the apply cycle of a shootdown that changed
  // its page must be neither filled nor returned
  task automatic test_stale_walk();
    tb_request request;
    tb_request later;
    int k;
    quiet_knobs();
    hold_done = 1'b1;
    k = 0;
    request = issue(0, k, 3, 1'b0, 0);
    settle(30);
    if (walkers_busy != 1) fail("stale walk: walk did not start");

    // Present the old result so that it is taken no earlier than the apply cycle
    @(negedge clk);
    change_kind = SDT_ADDR_ASID;
    change_k = k;
    change_p = 3;
    begin
      skh_sdcmd_t cmd;
      cmd = '0;
      cmd.kind = SDT_ADDR_ASID;
      cmd.asid = contexts[k].satp[59:44];
      cmd.addr = page_va(k, 3);
      stale_cmd = cmd;
      stale_pending = 1'b1;
      hold_done = 1'b0;
    end
    wait_answer(request, "stale walk");
    wait_idle("stale walk");
    if (stale_taken == 0)
      fail("stale walk: the old result was not taken in or after the apply cycle");
    later = issue(1, k, 3, 1'b0, 0);
    wait_answer(later, "stale walk refill");
    wait_idle("stale walk refill");
  endtask


  // Shootdowns that retire contexts: the next lookup must not hit the old entry
  task automatic test_retire();
    tb_request request;
    int kinds[$];
    quiet_knobs();
    kinds = '{SDT_ASID, SDT_VMID, SDT_GPA, SDT_ADDR_ASID, SDT_ADDR, SDT_GLOBAL};
    foreach (kinds[i]) begin
      for (int k = 0; k < CONTEXTS; k++) begin
        skh_sdcmd_t cmd;
        bit changes;
        for (int p = 0; p < 8; p++) begin
          request = issue(p % CORES, k, p, 1'b0, 0);
          wait_answer(request, "retire fill");
        end
        wait_idle("retire fill");
        cmd = '0;
        cmd.kind = 3'(kinds[i]);
        cmd.virt = contexts[k].virt;
        cmd.vmid = contexts[k].virt ? contexts[k].hgatp[57:44] : 14'd0;
        cmd.asid = contexts[k].virt ? contexts[k].vsatp[59:44] : contexts[k].satp[59:44];
        cmd.addr = page_va(k, 2);
        change_k = k;
        change_p = 2;
        change_vm_index = context_vm[k];
        change_kind = kinds[i];
        changes = 1'b1;
        if ((kinds[i] == SDT_ASID || kinds[i] == SDT_ADDR_ASID || kinds[i] == SDT_ADDR) &&
            !ctx_paged(
                k
            ))
          changes = 0;
        if (kinds[i] == SDT_GPA && (!contexts[k].virt || vm_levels[context_vm[k]] == 0))
          changes = 0;
        if (!changes) continue;
        @(negedge clk);
        directed_cmd = cmd;
        directed_cmd_pending = 1'b1;
        settle(1);

        // Lookups from the cycle after the apply cycle on
        for (int p = 0; p < 8; p++) begin
          request = issue(p % CORES, k, p, 1'b0, 0);
        end
        wait_idle("retire lookups");
      end
    end
  endtask

  // Shootdowns leave other contexts alone
  task automatic test_isolation();
    tb_request request;
    int walks;
    quiet_knobs();
    request = issue(0, 5, 1, 1'b0, 0);
    wait_answer(request, "isolation fill");
    request = issue(0, 6, 1, 1'b0, 0);
    wait_answer(request, "isolation fill");
    wait_idle("isolation fill");
    begin
      skh_sdcmd_t cmd;
      cmd = '0;
      cmd.kind = SDT_VMID;
      cmd.virt = 1'b1;
      cmd.vmid = vm_vmid[context_vm[3]];
      change_kind = -1;
      @(negedge clk);
      directed_cmd = cmd;
      directed_cmd_pending = 1'b1;
      settle(2);
      cmd.kind = SDT_ASID;
      cmd.virt = 1'b0;
      cmd.vmid = 0;
      cmd.asid = 16'h021;
      directed_cmd = cmd;
      directed_cmd_pending = 1'b1;
    end
    wait_idle("isolation shootdowns");
    walks   = total_walks;
    request = issue(1, 5, 1, 1'b0, 0);
    wait_answer(request, "isolation");
    request = issue(1, 6, 1, 1'b0, 0);
    wait_answer(request, "isolation");
    wait_idle("isolation");
    if (total_walks != walks) begin
      fail("isolation: shootdowns of other contexts removed entries of VMIDs 3a7 and 044");
    end
  endtask

  // Transactional misses of an aborted transaction
  // Following entries
  localparam int FOLLOW_PAGES = COLD_FIRST + 500;
  localparam bit [2:0] MQ_FOLLOW = 3'd3;
  localparam bit [2:0] MQ_LOOK = 3'd4;

  int follow_page_next = FOLLOW_PAGES;
  int lookups_sent;
  int follow_seen;

  // Progress: every miss-queue entry, following or not, is answered and
  // freed within MAX_AGE cycles of its allocation
  longint entry_since[MQ_ENTRIES];

  always @(posedge clk) begin
    if (rst_n) begin
      lookups_sent += dut.fq_issue;
      for (int e = 0; e < MQ_ENTRIES; e++) begin
        if (dut.u_mq.state_q[e] == MQ_FOLLOW && entry_since[e] == cycle - 1) follow_seen++;
        if (dut.u_mq.state_q[e] == 3'd0) begin
          entry_since[e] = cycle;
        end else if (cycle - entry_since[e] == MAX_AGE) begin
          fail($sformatf("miss-queue entry %0d held for %0d cycles (state %0d)", e, MAX_AGE,
                         dut.u_mq.state_q[e]));
        end
      end
    end else begin
      foreach (entry_since[e]) entry_since[e] = cycle;
    end
  end

  function automatic int following_now();
    int count = 0;
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (dut.u_mq.state_q[e] == MQ_FOLLOW) count++;
    end
    return count;
  endfunction

  // A fresh cold page of context k whose walk needs no A or D update, or a
  // hot page whose walk faults, since faults are never filled
  function automatic int fresh_page(int k, bit faulting);
    if (faulting) begin
      for (int p = 0; p < HOT; p++) begin
        if (expected_walk(contexts[k], page_va(k, p) >> 12).fault != FLT_NONE) return p;
      end
    end else begin
      for (int p = follow_page_next; p < SPCOLD_FIRST; p++) begin
        skh_walk_t result;
        result = expected_walk(contexts[k], page_va(k, p) >> 12);
        if (result.fault == FLT_NONE && !needs_update(result.entry, 3'b111)) begin
          follow_page_next = p + 1;
          return p;
        end
      end
    end
    fail("no fresh page left for the following cases");
    return COLD_FIRST;
  endfunction

  function automatic int mq_wait_count();
    int count = 0;
    for (int e = 0; e < MQ_ENTRIES; e++) count += int'(mq_wait[e]);
    return count;
  endfunction

  task automatic wait_following(int count, string phase);
    int waited = 0;
    while (following_now() < count && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (following_now() != count) begin
      fail($sformatf("%s: %0d entries follow, expected %0d", phase, following_now(), count));
    end
  endtask

  task automatic test_follow();
    tb_request requests[$];
    int page;
    int first;
    int lookups;
    int k;
    quiet_knobs();
    k = 1;

    // Transactional misses of three other cores follow a plain walk and are
    // answered by one lookup each, so the page is walked once
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    first = walks_of(k, page);
    lookups = lookups_sent;
    requests.push_back(issue(0, k, page, 1'b0, 0));
    wait_walks(k, page, first + 1, "follow, leader answers");
    for (int core = 1; core < CORES && core < 4; core++) begin
      requests.push_back(issue(core, k, page, 1'b1, 0));
    end
    wait_following(requests.size() - 1, "follow, leader answers");
    settle(10);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "follow, leader answers");
    wait_idle("follow, leader answers");
    if (walks_of(k, page) - first != 1) begin
      fail($sformatf("follow, leader answers: %0d walks, expected 1", walks_of(k, page) - first));
    end
    if (lookups_sent - lookups != requests.size() - 1) begin
      fail($sformatf("follow, leader answers: %0d lookups of following entries, expected %0d",
                     lookups_sent - lookups, requests.size() - 1));
    end

    // A faulting leader sends its follower to wait for a walker of its own
    requests.delete();
    page = fresh_page(k, 1'b1);
    hold_done = 1'b1;
    first = walks_of(k, page);
    lookups = lookups_sent;
    requests.push_back(issue(0, k, page, 1'b0, 0));
    wait_walks(k, page, first + 1, "follow, leader faults");
    requests.push_back(issue(1, k, page, 1'b1, 0));
    wait_following(1, "follow, leader faults");
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "follow, leader faults");
    wait_idle("follow, leader faults");
    if (walks_of(k, page) - first != 2 || lookups_sent != lookups) begin
      fail($sformatf("follow, leader faults: %0d walks and %0d lookups, expected 2 and 0",
                     walks_of(k, page) - first, lookups_sent - lookups));
    end

    // A cancelled leader keeps its transactional follower of another core,
    // which is answered by a lookup once the leader's second walk fills
    requests.delete();
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    latency_min = 30;
    latency_max = 40;
    first = walks_of(k, page);
    lookups = lookups_sent;
    requests.push_back(issue(2 % CORES, k, page, 1'b0, 0));
    wait_walks(k, page, first + 1, "follow, leader cancelled");
    requests.push_back(issue(3 % CORES, k, page, 1'b1, 0));
    wait_following(1, "follow, leader cancelled");
    start_cores[2 % CORES] = 1'b0;
    p_cancel = 1000;
    while (walk_requeue == '0) @(negedge clk);
    p_cancel = 0;
    settle(5);
    if (following_now() != 1) fail("follow, leader cancelled: the transactional follower stopped following");
    if (mq_wait_count() != 1) fail("follow, leader cancelled: expected only the leader waiting");
    start_cores = '1;
    hold_done = 1'b0;
    latency_min = 3;
    latency_max = 8;
    foreach (requests[i]) wait_answer(requests[i], "follow, leader cancelled");
    wait_idle("follow, leader cancelled");
    if (walks_of(k, page) - first != 2 || lookups_sent - lookups != 1) begin
      fail($sformatf("follow, leader cancelled: %0d walks and %0d lookups, expected 2 and 1",
                     walks_of(k, page) - first, lookups_sent - lookups));
    end

    // A cancelled leader sends a plain follower (a store behind a load walk)
    // back to waiting in the same edge
    requests.delete();
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    latency_min = 30;
    latency_max = 40;
    requests.push_back(issue(2 % CORES, k, page, 1'b0, 0));
    wait_walks(k, page, walks_of(k, page) + 1, "follow, plain leader cancelled");
    requests.push_back(issue(3 % CORES, k, page, 1'b0, 1));
    wait_following(1, "follow, plain leader cancelled");
    p_cancel = 1000;
    while (walk_requeue == '0) @(negedge clk);
    p_cancel = 0;
    @(negedge clk);
    if (following_now() != 0) fail("follow, plain leader cancelled: entry still follows after the cancel");
    hold_done = 1'b0;
    latency_min = 3;
    latency_max = 8;
    foreach (requests[i]) wait_answer(requests[i], "follow, plain leader cancelled");
    wait_idle("follow, plain leader cancelled");

    // A leader that gives its walker up at a matching command keeps its
    // transactional follower of another core
    requests.delete();
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    latency_min = 30;
    latency_max = 40;
    first = walks_of(k, page);
    lookups = lookups_sent;
    requests.push_back(issue(0, k, page, 1'b0, 0));
    wait_walks(k, page, first + 1, "follow, leader gives up");
    requests.push_back(issue(1, k, page, 1'b1, 0));
    wait_following(1, "follow, leader gives up");
    start_cores[0] = 1'b0;
    begin
      skh_sdcmd_t cmd;
      int shootdowns;
      int requeues;
      int leader;
      cmd = '0;
      cmd.kind = SDT_ADDR_ASID;
      cmd.asid = contexts[k].satp[59:44];
      cmd.addr = page_va(k, page);
      leader = -1;
      for (int e = 0; e < MQ_ENTRIES; e++) if (dut.u_mq.state_q[e] == 3'd2) leader = e;
      shootdowns = total_shootdowns;
      requeues = total_requeues;
      directed_cmd = cmd;
      directed_cmd_pending = 1'b1;
      while (total_shootdowns == shootdowns) @(negedge clk);
      if (leader < 0) begin
        fail("follow, leader gives up: the leader's walk is not in flight at the command");
      end else if (walking[leader] != null) begin
        walking[leader].finish_at = -1;
      end
      while (total_requeues == requeues) @(negedge clk);
    end
    settle(5);
    if (following_now() != 1) fail("follow, leader gives up: the transactional follower stopped following");
    if (mq_wait_count() != 1) fail("follow, leader gives up: expected only the leader waiting");
    start_cores = '1;
    hold_done = 1'b0;
    latency_min = 3;
    latency_max = 8;
    foreach (requests[i]) wait_answer(requests[i], "follow, leader gives up");
    wait_idle("follow, leader gives up");
    if (walks_of(k, page) - first != 2 || lookups_sent - lookups != 1) begin
      fail($sformatf("follow, leader gives up: %0d walks and %0d lookups, expected 2 and 1",
                     walks_of(k, page) - first, lookups_sent - lookups));
    end

    // A leader whose result meets a shootdown of its page goes back to
    // waiting, and its transactional follower of another core keeps
    // following it
    requests.delete();
    k = 0;
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    first = stale_taken;
    requests.push_back(issue(0, k, page, 1'b0, 0));
    wait_walks(k, page, walks_of(k, page) + 1, "follow, leader stale");
    requests.push_back(issue(1, k, page, 1'b1, 0));
    wait_following(1, "follow, leader stale");
    @(negedge clk);
    change_kind = SDT_ADDR_ASID;
    change_k = k;
    change_p = page;
    begin
      skh_sdcmd_t cmd;
      cmd = '0;
      cmd.kind = SDT_ADDR_ASID;
      cmd.asid = contexts[k].satp[59:44];
      cmd.addr = page_va(k, page);
      stale_cmd = cmd;
      stale_pending = 1'b1;
      hold_done = 1'b0;
    end
    while (stale_taken == first && requests[0].answered == 0) @(negedge clk);
    if (requests[0].answered == 0 && following_now() != 1) begin
      fail("follow, leader stale: the transactional follower stopped following");
    end
    foreach (requests[i]) wait_answer(requests[i], "follow, leader stale");
    wait_idle("follow, leader stale");
    if (stale_taken == first) fail("follow, leader stale: the old result was not taken stale");
    k = 1;

    // An aborted transactional leader is answered dead and its plain
    // follower is walked
    requests.delete();
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    first = walks_of(k, page);
    requests.push_back(issue(2 % CORES, k, page, 1'b1, 0));
    wait_walks(k, page, first + 1, "follow, leader aborted");
    requests.push_back(issue(1, k, page, 1'b0, 0));
    wait_following(1, "follow, leader aborted");
    directed_abort = 2 % CORES;
    settle(3);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "follow, leader aborted");
    wait_idle("follow, leader aborted");
    if (walks_of(k, page) - first != 2) begin
      fail($sformatf("follow, leader aborted: %0d walks, expected 2", walks_of(k, page) - first));
    end

    // With ADUE set a store follows a started load walk, and once the load
    // walk answers it waits for a walker without a lookup
    contexts[k].adue = 1'b1;
    requests.delete();
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    first = walks_of(k, page);
    lookups = lookups_sent;
    requests.push_back(issue(0, k, page, 1'b0, 0));
    wait_walks(k, page, first + 1, "follow, store after load");
    requests.push_back(issue(1, k, page, 1'b0, 1));
    wait_following(1, "follow, store after load");
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "follow, store after load");
    wait_idle("follow, store after load");
    contexts[k].adue = 1'b0;
    if (walks_of(k, page) - first != 2 || lookups_sent != lookups) begin
      fail($sformatf("follow, store after load: %0d walks and %0d lookups, expected 2 and 0",
                     walks_of(k, page) - first, lookups_sent - lookups));
    end else if (!mask_of_walk(k, page, first + 1)[ACC_STORE]) begin
      fail($sformatf("follow, store after load: access kinds%s, expected the store in the second",
                     masks_since(k, page, first)));
    end

    // The token holder's transactional miss never follows
    requests.delete();
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    first = walks_of(k, page);
    tok_holder = '0;
    tok_holder[1] = 1'b1;
    requests.push_back(issue(0, k, page, 1'b0, 0));
    wait_walks(k, page, first + 1, "follow, token holder");
    requests.push_back(issue(1, k, page, 1'b1, 0));
    wait_walks(k, page, first + 2, "follow, token holder");
    if (following_now() != 0) fail("follow, token holder: the holder's miss follows");
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "follow, token holder");
    wait_idle("follow, token holder");
    tok_holder = '0;
    if (walks_of(k, page) - first != 2) begin
      fail($sformatf("follow, token holder: %0d walks, expected 2", walks_of(k, page) - first));
    end

    // A follower whose core takes the token stops following
    requests.delete();
    page = fresh_page(k, 1'b0);
    hold_done = 1'b1;
    first = walks_of(k, page);
    requests.push_back(issue(0, k, page, 1'b0, 0));
    wait_walks(k, page, first + 1, "follow, token taken");
    requests.push_back(issue(1, k, page, 1'b1, 0));
    wait_following(1, "follow, token taken");
    tok_holder[1] = 1'b1;
    wait_walks(k, page, first + 2, "follow, token taken");
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "follow, token taken");
    wait_idle("follow, token taken");
    tok_holder = '0;
  endtask

  // Miss intake in two cycles. A request accepted in cycle a is at S4 in
  // cycle a+4, where the miss queue compares it, and is merged, allocated or
  // parked in cycle a+5.
  localparam int INTAKE_FIRST = 4;
  localparam int INTAKE_SECOND = 5;

  // Returns in the cycle before target, so that an input set now (an abort
  // or a command) is seen by the design in cycle target
  task automatic before_cycle(longint target);
    while (cycle < target - 2) @(negedge clk);
  endtask

  task automatic wait_accepted(tb_request request, string phase);
    int waited = 0;
    while (request.accepted == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (request.accepted == 0) fail($sformatf("%s: request not accepted", phase));
  endtask

  function automatic int lane_of(tb_request request);
    return int'(request.vpn[1:0]);
  endfunction

  // Whether the design holds this request's miss in its second intake cycle
  // now, so that a directed event can be checked to have met it there
  function automatic bit in_second_cycle(tb_request request);
    int lane;
    lane = lane_of(request);
    return dut.s5_miss_q[lane] && int'(dut.s5_core_q[lane*CORE_W+:CORE_W]) == request.core &&
        int'(dut.s5_id_q[lane*MISS_ID_W+:MISS_ID_W]) == request.id;
  endfunction

  // Two misses of one page whose intakes are 1 to 3 cycles apart. At one
  // cycle the second meets the entry that the first allocated in the cycle
  // between. No walk starts until both are in, so every pair that may share
  // a walk shares one, and a transactional miss of another core follows.
  task automatic test_intake_pairs();
    tb_request requests[$];
    int page;
    int first;
    int results_before;
    int expected;
    int later;
    int k;
    string name;
    quiet_knobs();
    for (int kind = 0; kind < 5; kind++) begin
      for (int apart = 1; apart <= 3; apart++) begin
        int second_core;
        bit second_tx;
        int second_acc;
        k = (kind == 3) ? 1 : 0;
        second_core = (kind == 2 || kind == 4) ? 0 : 1;
        second_tx = (kind == 1 || kind == 2);
        second_acc = (kind == 3 || kind == 4) ? 1 : 0;
        case (kind)
          0: name = "plain pair";
          1: name = "plain then transactional of another core";
          2: name = "transactional pair of one core";
          3: name = "load then store with ADUE";
          default: name = "load then store of one core";
        endcase
        if (kind == 3) contexts[k].adue = 1'b1;
        show_context(0, k);
        show_context(1, k);
        settle(2);
        requests.delete();
        page = fresh_page(k, 1'b0);
        first = walks_of(k, page);
        results_before = results_of(k, page);
        p_start = 0;
        requests.push_back(issue(0, k, page, kind == 2, 0));
        if (apart == 1) begin
          if (second_core == 0) begin
            // One core can present its next miss in the cycle after the first
            requests.push_back(issue(0, k, page, second_tx, second_acc));
          end else begin
            requests.push_back(issue(second_core, k, page, second_tx, second_acc));
          end
        end else begin
          wait_accepted(requests[0], name);
          while (cycle < requests[0].accepted + apart - 2) @(negedge clk);
          requests.push_back(issue(second_core, k, page, second_tx, second_acc));
        end
        // Same privilege, SUM and MXR, so that one walk key covers both
        requests[1].ctx = requests[0].ctx;
        wait_accepted(requests[0], name);
        wait_accepted(requests[1], name);
        settle(INTAKE_SECOND + 2);
        p_start = 100;
        foreach (requests[i]) wait_answer(requests[i], name);
        wait_idle(name);
        contexts[k].adue = 1'b0;

        // Two cores shown together are taken in either order
        later = (requests[1].accepted > requests[0].accepted) ? 1 : 0;
        if (requests[later].accepted - requests[1-later].accepted != apart) begin
          fail($sformatf("intake, %s: accepted %0d cycles apart, meant %0d", name,
                         requests[later].accepted - requests[1-later].accepted, apart));
        end
        expected = 1;
        if (kind == 1 && !fill_serves(k, page, results_before, requests[later].ctx, 1'b0)) begin
          expected = 2;
        end
        if (walks_of(k, page) - first != expected) begin
          fail($sformatf("intake, %s, %0d cycles apart: %0d walks, expected %0d", name, apart,
                         walks_of(k, page) - first, expected));
        end
        if ((kind == 3 || kind == 4) && !mask_of_walk(k, page, first)[ACC_STORE]) begin
          fail($sformatf("intake, %s, %0d cycles apart: access kinds%s, expected a store", name,
                         apart, masks_since(k, page, first)));
        end
      end
    end
  endtask

  // A transactional miss whose transaction aborts in any cycle from S3 to
  // two cycles after its intake is answered aborted, whether it takes an
  // entry or parks behind its core's full share
  task automatic test_intake_abort();
    tb_request requests[$];
    tb_request miss;
    int core;
    int k;
    int met;
    quiet_knobs();
    core = 2 % CORES;
    k = 1;
    met = 0;
    for (int parked = 0; parked < 2; parked++) begin
      if (parked && CAP >= MISS_IDS) continue;
      for (int offset = INTAKE_FIRST - 1; offset <= INTAKE_SECOND + 2; offset++) begin
        string phase;
        phase = $sformatf("intake abort, %s, abort at a+%0d", parked ? "parked" : "entry", offset);
        requests.delete();
        hold_done = 1'b1;
        if (parked) begin
          for (int id = 0; id < CAP; id++) begin
            requests.push_back(issue(core, k, fresh_page(k, 1'b0), 1'b1, kind_of(id), id));
          end
          foreach (requests[i]) wait_accepted(requests[i], phase);
          settle(INTAKE_SECOND + 2);
        end
        if (parked) miss = issue(core, k, fresh_page(k, 1'b0), 1'b1, kind_of(CAP), CAP);
        else miss = issue(core, k, fresh_page(k, 1'b0), 1'b1, 0, 0);
        requests.push_back(miss);
        wait_accepted(miss, phase);
        before_cycle(miss.accepted + offset);
        directed_abort = core;
        @(negedge clk);
        if (offset == INTAKE_SECOND) met += in_second_cycle(miss);
        settle(10);
        hold_done = 1'b0;
        foreach (requests[i]) wait_answer(requests[i], phase);
        wait_idle(phase);
        foreach (requests[i]) begin
          if (!requests[i].answered_aborted) begin
            fail($sformatf("%s: request id %0d accepted at %0d not answered aborted", phase,
                           requests[i].id, requests[i].accepted));
          end
        end
      end
    end
    if (met != ((CAP >= MISS_IDS) ? 1 : 2)) begin
      fail($sformatf("intake abort: %0d aborts met a miss in its second cycle", met));
    end
  endtask

  // A transactional miss of another core whose second intake cycle meets
  // the cancel of the walk it follows, one cycle either side included. It
  // follows the leader as it waits again, and is answered by a lookup after
  // the leader's second walk.
  task automatic test_intake_cancel();
    tb_request requests[$];
    int page;
    int first;
    int lookups;
    int leader;
    int met;
    int k;
    quiet_knobs();
    k = 1;
    met = 0;
    for (int offset = INTAKE_SECOND - 1; offset <= INTAKE_SECOND + 1; offset++) begin
      string phase;
      phase = $sformatf("intake, leader cancelled at a+%0d", offset);
      requests.delete();
      page = fresh_page(k, 1'b0);
      hold_done = 1'b1;
      latency_min = 30;
      latency_max = 40;
      first = walks_of(k, page);
      lookups = lookups_sent;
      requests.push_back(issue(0, k, page, 1'b0, 0));
      wait_walks(k, page, first + 1, phase);
      leader = -1;
      for (int e = 0; e < MQ_ENTRIES; e++) if (dut.u_mq.state_q[e] == 3'd2) leader = e;
      requests.push_back(issue(1, k, page, 1'b1, 0));
      wait_accepted(requests[1], phase);
      before_cycle(requests[1].accepted + offset);
      start_cores[0] = 1'b0;
      p_cancel = 1000;
      @(negedge clk);
      p_cancel = 0;
      if (offset == INTAKE_SECOND && leader >= 0) begin
        met += int'(in_second_cycle(requests[1]) && walk_requeue[leader]);
      end
      settle(3);
      if (following_now() != 1 || mq_wait_count() != 1) begin
        fail($sformatf("%s: %0d entries follow and %0d wait, expected 1 and 1", phase,
                       following_now(), mq_wait_count()));
      end
      start_cores = '1;
      hold_done = 1'b0;
      latency_min = 3;
      latency_max = 8;
      foreach (requests[i]) wait_answer(requests[i], phase);
      wait_idle(phase);
      if (walks_of(k, page) - first != 2 || lookups_sent - lookups != 1) begin
        fail($sformatf("%s: %0d walks and %0d lookups, expected 2 and 1", phase,
                       walks_of(k, page) - first, lookups_sent - lookups));
      end
    end
    if (met != 1) fail($sformatf("intake, leader cancelled: %0d cancels met the miss's second cycle", met));
  endtask

  // A miss whose intake meets the answer of the walk it would follow, or a
  // shootdown of its page. The second miss is sent at a sweep of cycles
  // around the event. Every answer is checked against the model, and some
  // sweep must put the event between the miss's two cycles.
  task automatic test_intake_events();
    tb_request requests[$];
    int page;
    int k;
    int leader;
    int shift;
    int met_answer;
    int met_command;
    quiet_knobs();
    k = 1;
    met_answer = 0;
    met_command = 0;

    // The leader's answer: a transactional miss of another core that
    // compared as a follower must not follow an entry that has gone. The
    // miss is sent against the release of the leader's result. The first try
    // moves it by the distance between its S4 and the leader's answer, and
    // later ones by a cycle toward it, since both move a little from try to
    // try.
    shift = 0;
    for (int attempt = 0; attempt < 16; attempt++) begin
      string phase;
      longint answered_at;
      longint s4_at;
      bit missed;
      phase = $sformatf("intake, leader answers, try %0d", attempt);
      requests.delete();
      page = fresh_page(k, 1'b0);
      hold_done = 1'b1;
      requests.push_back(issue(0, k, page, 1'b0, 0));
      wait_walks(k, page, walks_of(k, page) + 1, phase);
      leader = -1;
      for (int e = 0; e < MQ_ENTRIES; e++) if (dut.u_mq.state_q[e] == 3'd2) leader = e;
      answered_at = -1;
      fork
        begin
          int waited = 0;
          while (!(dut.dn_accept && int'(dut.dn_mq) == leader) && waited < 400) begin
            @(negedge clk);
            waited++;
          end
          if (waited < 400) answered_at = cycle + 1;
        end
      join_none
      if (shift < 0) begin
        requests.push_back(issue(1, k, page, 1'b1, 0));
        settle(-shift);
        hold_done = 1'b0;
      end else begin
        hold_done = 1'b0;
        settle(shift);
        requests.push_back(issue(1, k, page, 1'b1, 0));
      end
      wait_accepted(requests[1], phase);
      s4_at = requests[1].accepted + INTAKE_FIRST;
      before_cycle(s4_at + 1);
      missed = dut.s4_miss[lane_of(requests[1])];
      foreach (requests[i]) wait_answer(requests[i], phase);
      wait_idle(phase);
      if (debug) begin
        $display("[%0d] %s: S4 in %0d, leader answered in %0d, missed %0d", cycle, phase, s4_at,
                 answered_at, missed);
      end
      if (answered_at == s4_at && missed) met_answer++;
      if (answered_at >= 0 && answered_at - s4_at > -20 && answered_at - s4_at < 20) begin
        if (attempt == 0) shift = shift + int'(answered_at - s4_at);
        else if (answered_at > s4_at) shift++;
        else if (answered_at < s4_at) shift--;
      end
    end

    // A command that changes the page of a walk that the miss merges into
    for (int offset = INTAKE_FIRST - 1; offset <= INTAKE_SECOND + 2; offset++) begin
      string phase;
      skh_sdcmd_t cmd;
      phase = $sformatf("intake, shootdown at a+%0d", offset);
      requests.delete();
      page = fresh_page(k, 1'b0);
      hold_done = 1'b1;
      requests.push_back(issue(0, k, page, 1'b0, 0));
      wait_walks(k, page, walks_of(k, page) + 1, phase);
      requests.push_back(issue(1, k, page, 1'b0, 0));
      wait_accepted(requests[1], phase);
      before_cycle(requests[1].accepted + offset);
      cmd = '0;
      cmd.kind = SDT_ADDR_ASID;
      cmd.asid = contexts[k].satp[59:44];
      cmd.addr = page_va(k, page);
      change_kind = SDT_ADDR_ASID;
      change_k = k;
      change_p = page;
      directed_cmd = cmd;
      directed_cmd_pending = 1'b1;
      @(negedge clk);
      if (offset == INTAKE_SECOND && inv_valid) met_command += in_second_cycle(requests[1]);
      settle(10);
      hold_done = 1'b0;
      foreach (requests[i]) wait_answer(requests[i], phase);
      wait_idle(phase);
    end
    if (met_answer == 0) fail("intake: no leader answer fell between a miss's two cycles");
    if (met_command != 1) fail("intake: the shootdown did not meet the miss in its second cycle");
  endtask

  task automatic test_abort();
    tb_request requests[$];
    tb_request after;
    quiet_knobs();
    hold_done = 1'b1;
    requests.push_back(issue(2 % CORES, 3, 4, 1'b1, 0));
    requests.push_back(issue(2 % CORES, 3, 13, 1'b1, 1));
    requests.push_back(issue(2 % CORES, 3, 6, 1'b1, 2));
    settle(20);
    directed_abort = 2 % CORES;
    settle(3);
    after = issue(2 % CORES, 3, 4, 1'b1, 0);
    settle(10);
    hold_done = 1'b0;
    foreach (requests[i]) wait_answer(requests[i], "abort");
    wait_answer(after, "abort");
    wait_idle("abort");
  endtask

  // A partition with its own ways keeps its entries through another's flood
  task automatic test_partitions();
    tb_request request;
    tb_request kept[$];
    int walks;
    quiet_knobs();
    cfg.valid[0] = 1'b1;
    cfg.vmid[0] = vm_vmid[1];
    cfg.part[0] = 2'd1;
    cfg.valid[1] = 1'b1;
    cfg.vmid[1] = vm_vmid[2];
    cfg.part[1] = 2'd2;
    cfg.way_mask[1] = 8'h01;
    cfg.sp_mask[1] = 8'h01;
    cfg.ctx_mask[1] = 8'h01;
    cfg.way_mask[2] = 8'hfe;
    cfg.sp_mask[2] = 8'hfe;
    cfg.ctx_mask[2] = 8'hfe;
    cfg.way_mask[0] = 8'hfe;
    cfg.sp_mask[0] = 8'hfe;
    cfg.ctx_mask[0] = 8'hfe;
    @(negedge clk);
    cfg_bits = skh_pack_cfg(cfg);
    settle(2);

    // Retire the VM's old context entries so that they are made again inside its groups
    begin
      skh_sdcmd_t cmd;
      cmd = '0;
      cmd.kind = SDT_VMID;
      cmd.virt = 1'b1;
      cmd.vmid = vm_vmid[1];
      change_kind = -1;
      directed_cmd = cmd;
      directed_cmd_pending = 1'b1;
    end
    wait_idle("partition retire");

    kept.push_back(issue(0, 5, 1, 1'b0, 0));
    kept.push_back(issue(0, 5, SUPER_FIRST, 1'b0, 0));
    foreach (kept[i]) wait_answer(kept[i], "partition fill");
    wait_idle("partition fill");
    walks = total_walks;
    request = issue(1, 5, 1, 1'b0, 0);
    request.vpn = kept[0].vpn;
    wait_answer(request, "partition hit");
    request = issue(1, 5, SUPER_FIRST, 1'b0, 0);
    request.vpn = kept[1].vpn;
    wait_answer(request, "partition hit");
    wait_idle("partition hit");
    if (total_walks != walks)
      fail("partition: entries of partition 1 missed right after their fill");

    // Flood from the other partitions with more pages than the array holds
    latency_min = 1;
    latency_max = 3;
    for (int i = 0; i < ENTRIES + ENTRIES / 2; i++) begin
      int k;
      int p;
      k = (i % 2 == 0) ? 6 : (i % 3 == 0 ? 0 : 3);
      p = (i % 16 == 0) ? SPCOLD_FIRST + (i / 16) % SPCOLD : COLD_FIRST + (i / 2) % COLD;
      void'(issue(i % CORES, k, p, 1'b0, 0));
      if (i % 64 == 63) wait_idle("partition flood", 40000);
    end
    wait_idle("partition flood", 40000);

    foreach (kept[i]) begin
      walks = total_walks;
      request = issue(1, 5, kept[i].page, 1'b0, 0);
      request.vpn = kept[i].vpn;
      wait_answer(request, "partition kept");
      wait_idle("partition kept");
      if (total_walks != walks) begin
        fail($sformatf(
             "partition: the entry of partition 1 for page %0d (way, superpage and context masks 01) was replaced during fills of partitions 0 and 2 (masks fe)",
             kept[i].page
             ));
      end
    end
    cfg = skh_cfg_reset();
    cfg.valid[0] = 1'b1;
    cfg.vmid[0] = vm_vmid[1];
    cfg.part[0] = 2'd1;
    @(negedge clk);
    cfg_bits = skh_pack_cfg(cfg);
  endtask

  // Heavy load: every core misses on cold pages with slow walks
  task automatic test_storm(int cycles);
    quiet_knobs();
    random_traffic = 1'b1;
    p_request = 95;
    p_tx = 10;
    p_cold = 80;
    p_shootdown = 4;
    p_change = 50;
    p_abort = 1;
    p_cancel = 5;
    p_start = 100;
    latency_min = 20;
    latency_max = 60;
    settle(cycles);
    random_traffic = 1'b0;
    wait_idle("storm drain", 40000);
  endtask

  // Random partition masks; every mask keeps at least one way and group
  task automatic random_partitions();
    cfg = skh_cfg_reset();
    for (int e = 0; e < 3; e++) begin
      cfg.valid[e] = 1'b1;
      cfg.vmid[e]  = vm_vmid[e];
      cfg.part[e]  = 2'($urandom_range(0, PARTS - 1));
    end
    for (int p = 0; p < PARTS; p++) begin
      cfg.way_mask[p] = 8'($urandom_range(1, 255));
      cfg.sp_mask[p]  = 8'($urandom_range(1, 255));
      cfg.ctx_mask[p] = 8'($urandom_range(1, 255));
      cfg.wc_mask[p]  = 8'($urandom_range(1, 255));
    end
    @(negedge clk);
    cfg_bits = skh_pack_cfg(cfg);
  endtask

  // Random traffic with shootdowns, aborts, cancels and backpressure
  task automatic test_random(int cycles, bit with_reset);
    quiet_knobs();
    random_traffic = 1'b1;
    random_holder = 1'b1;
    p_request = 35;
    p_tx = 20;
    p_cold = 15;
    p_shootdown = 8;
    p_change = 70;
    p_abort = 3;
    p_cancel = 10;
    p_start = 70;
    latency_min = 2;
    latency_max = 40;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (with_reset && i == cycles / 2) begin
        random_traffic = 1'b0;
        settle($urandom_range(0, 3));
        reset_dut(3, 1'b1);
        random_traffic = 1'b1;
      end
    end
    random_traffic = 1'b0;
    random_holder = 1'b0;
    tok_holder = '0;
    wait_idle("random drain", 40000);
  endtask


  // Access kind that suits a miss id: DTLB loads and stores, ITLB fetches
  function automatic int kind_of(int id);
    return id >= DTLB_MISS_BUFS ? 2 : id % 2;
  endfunction

  // Pages of context 0 whose walk does not fault, for hit tests
  function automatic void good_pages(int k, int count, ref int pages[$]);
    pages.delete();
    for (int p = 0; p < HOT && pages.size() < count; p++) begin
      tb_request probe;
      probe = new_request(0, k, p, 1'b0, 0);
      if (expected_walk(probe.ctx, probe.vpn).fault == FLT_NONE) pages.push_back(p);
    end
  endfunction

  // Give a request a privilege, SUM and MXR under which its page's entry
  // permits it, if any setting does
  function automatic bit permit(tb_request request);
    skh_walk_t result;
    int first;
    result = expected_walk(request.ctx, request.vpn);
    if (result.fault != FLT_NONE) return 1'b0;
    first = $urandom_range(0, 15);
    for (int i = 0; i < 16; i++) begin
      bit [3:0] pick;
      pick = 4'((first + i) % 16);
      request.ctx.priv = pick[0] ? PRIV_U : PRIV_S;
      request.ctx.sum  = pick[1];
      request.ctx.mxr  = pick[2];
      request.ctx.vsum = pick[3];
      if (!denied(request, result.entry)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every miss buffer of one core misses the L1 and hits the L2. Each request
  // must be taken in the cycle it is shown and answered HIT_LATENCY cycles
  // later, first with the core alone and then with the miss queue full of
  // waiting entries, the core's own up to its cap among them.
  task automatic test_six_hits();
    int pages[$];
    bit used[int];
    tb_request hits[];
    tb_request waiting[$];
    int held;
    int walks;
    quiet_knobs();
    good_pages(0, HOT, pages);
    if (pages.size() < MISS_IDS) begin
      fail("six hits: not enough pages without a fault");
      return;
    end
    foreach (pages[i]) begin
      tb_request fill;
      fill = issue(i % CORES, 0, pages[i], 1'b0, 0);
      wait_answer(fill, "six hits fill");
    end
    wait_idle("six hits fill");

    for (int round = 0; round < 2; round++) begin
      waiting.delete();
      held = 0;
      if (round == 1) begin
        // Every core parks its cap's worth of misses in the queue, unwalked
        p_start = 0;
        held = (CAP < MISS_IDS) ? CAP : 2;
        for (int core = 0; core < CORES; core++) begin
          int count;
          count = (core == 0) ? held : ((CAP < MISS_IDS) ? CAP : 2);
          for (int i = 0; i < count; i++) begin
            waiting.push_back(issue(core, 1, COLD_FIRST + 600 + core * 8 + i, 1'b0, kind_of(i), i));
          end
        end
        settle(30);
        foreach (waiting[i]) begin
          if (waiting[i].accepted == 0) fail("six hits: a miss that fills the queue was not taken");
        end
      end
      settle(2);
      walks = total_walks;
      // An entry that denies an access is walked, so every hit gets a page
      // and a setting that permit its kind, fetches first because few pages
      // have X
      used.delete();
      hits = new[MISS_IDS - held];
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < MISS_IDS - held; i++) begin
          if ((kind_of(held + i) == 2) != (pass == 0)) continue;
          foreach (pages[j]) begin
            if (used.exists(j)) continue;
            hits[i] = new_request(0, 0, pages[j], 1'b0, kind_of(held + i));
            if (permit(hits[i])) begin
              used[j] = 1'b1;
              break;
            end
            hits[i] = null;
          end
          if (hits[i] == null) begin
            fail($sformatf("six hits: no filled page permits the kind of miss id %0d", held + i));
            return;
          end
          hits[i].id = held + i;
        end
      end
      foreach (hits[i]) directed[0].push_back(hits[i]);
      foreach (hits[i]) wait_answer(hits[i], "six hits");
      foreach (hits[i]) begin
        if (hits[i].accepted != hits[0].accepted + i) begin
          fail($sformatf(
               "six hits (round %0d): request %0d taken in cycle %0d, %0d cycles after the first",
               round,
               i,
               hits[i].accepted,
               hits[i].accepted - hits[0].accepted
               ));
        end
        if (hits[i].answered - hits[i].accepted != HIT_LATENCY) begin
          fail($sformatf(
               "six hits (round %0d): request %0d answered %0d cycles after it was taken, expected %0d",
               round,
               i,
               hits[i].answered - hits[i].accepted,
               HIT_LATENCY
               ));
        end
      end
      if (total_walks != walks)
        fail($sformatf("six hits (round %0d): a hit started a walk", round));
      p_start = 100;
      foreach (waiting[i]) wait_answer(waiting[i], "six hits drain");
      wait_idle("six hits drain");
    end
  endtask

  // Every core misses with all its miss ids on its own pages while no walk
  // starts. Every miss must be taken at once, a core holds at most its cap,
  // and the rest are parked. After the walks, every miss is answered once
  // and every page walked once.
  task automatic test_replay_full();
    tb_request requests[$];
    tb_request late;
    int parks;
    int replays;
    if (CAP >= MISS_IDS) begin
      $display("replay: skipped, a core cannot reach its cap of %0d with %0d miss ids", CAP,
               MISS_IDS);
      return;
    end
    quiet_knobs();
    p_start = 0;
    parks   = total_parks;
    replays = total_replays;
    for (int core = 0; core < CORES; core++) show_context(core, 2);
    settle(2);
    for (int core = 0; core < CORES; core++) begin
      for (int i = 0; i < MISS_IDS; i++) begin
        if (core == 1 && i == MISS_IDS - 1) continue;
        requests.push_back(issue(
                           core, 2, COLD_FIRST + 700 + core * MISS_IDS + i, 1'b0, kind_of(i), i));
      end
    end
    settle(40);
    foreach (requests[i]) begin
      if (requests[i].accepted == 0) begin
        fail($sformatf(
             "replay: miss %0d of core %0d not taken while the queue is full",
             i % MISS_IDS,
             requests[i].core
             ));
      end
    end
    if (total_parks - parks < CORES * (MISS_IDS - CAP) - 1) begin
      fail($sformatf(
           "replay: %0d misses parked, expected at least %0d",
           total_parks - parks,
           CORES * (MISS_IDS - CAP) - 1
           ));
    end

    // Core 1 also misses on a page that core 0 has parked: one walk serves both
    late = issue(1, 2, COLD_FIRST + 700 + MISS_IDS - 1, 1'b0, kind_of(MISS_IDS - 1), MISS_IDS - 1);
    latency_min = 1;
    latency_max = 12;
    p_start = 100;
    foreach (requests[i]) wait_answer(requests[i], "replay");
    wait_answer(late, "replay");
    wait_idle("replay");
    for (int core = 0; core < CORES; core++) begin
      for (int i = 0; i < MISS_IDS; i++) begin
        if (core == 1 && i == MISS_IDS - 1) continue;
        if (walks_of(2, COLD_FIRST + 700 + core * MISS_IDS + i) != 1) begin
          fail($sformatf(
               "replay: page of core %0d miss %0d walked %0d times",
               core,
               i,
               walks_of(
                   2, COLD_FIRST + 700 + core * MISS_IDS + i
               )
               ));
        end
      end
    end
    if (total_replays - replays < CORES * (MISS_IDS - CAP) - 1) begin
      fail($sformatf(
           "replay: %0d replays sent, expected at least %0d",
           total_replays - replays,
           CORES * (MISS_IDS - CAP) - 1
           ));
    end
  endtask

  // A parked miss while the L2 holds the old translation of its page, and a
  // shootdown that changes the page applied at a sweep of cycles around the
  // replay. An answer after the apply cycle must carry the new translation.
  task automatic test_replay_race();
    int before_apply;
    int after_apply;
    int held;
    if (CAP >= MISS_IDS) begin
      $display("replay race: skipped, a core cannot reach its cap of %0d", CAP);
      return;
    end
    held = CAP;
    before_apply = 0;
    after_apply = 0;
    for (int offset = 0; offset < 28; offset++) begin
      tb_request blockers[$];
      tb_request parked;
      tb_request filler;
      skh_sdcmd_t cmd;
      int page;
      longint released;
      quiet_knobs();
      latency_min = 6;
      latency_max = 6;
      page = COLD_FIRST + 800 + offset;

      // Core 0 fills its share of the queue with entries that wait
      start_cores = '0;
      for (int i = 0; i < held; i++) begin
        blockers.push_back(issue(0, 0, COLD_FIRST + 880 + offset * 5 + i, 1'b0, kind_of(i), i));
      end
      settle(12);
      parked = issue(0, 0, page, 1'b0, kind_of(held), held);
      settle(12);

      // Core 1 walks the same page and fills the old translation
      start_cores[1%CORES] = 1'b1;
      filler = issue(1 % CORES, 0, page, 1'b0, 0);
      filler.vpn = parked.vpn;
      wait_answer(filler, "replay race fill");
      if (parked.answered != 0) begin
        fail("replay race: the parked miss was answered before its core had room");
      end
      settle(4);

      // Release core 0's walks, then change the page in a swept cycle
      start_cores = '1;
      released = cycle;
      settle(offset);
      change_kind = SDT_ADDR_ASID;
      change_k = 0;
      change_p = page;
      cmd = '0;
      cmd.kind = SDT_ADDR_ASID;
      cmd.asid = contexts[0].satp[59:44];
      cmd.addr = page_va(0, page);
      directed_cmd = cmd;
      directed_cmd_pending = 1'b1;
      wait_answer(parked, "replay race");
      foreach (blockers[i]) wait_answer(blockers[i], "replay race");
      wait_idle("replay race");
      if (parked.answered > released + offset + 1) after_apply++;
      else before_apply++;
    end
    if (after_apply == 0 || before_apply == 0) begin
      fail($sformatf(
           "replay race: the sweep put %0d answers before the apply cycle and %0d after",
           before_apply,
           after_apply
           ));
    end
  endtask

  // Parked transactional misses of a transaction that aborts are answered
  // aborted and never walked
  task automatic test_replay_abort();
    tb_request blockers[$];
    tb_request parked[$];
    int held;
    int core;
    if (CAP >= MISS_IDS - 1) begin
      $display("replay abort: skipped, a core cannot park two misses under its cap of %0d", CAP);
      return;
    end
    core = 3 % CORES;
    held = CAP;
    quiet_knobs();
    p_start = 0;
    for (int i = 0; i < held; i++) begin
      blockers.push_back(issue(core, 1, COLD_FIRST + 960 + i, 1'b0, kind_of(i), i));
    end
    settle(12);
    for (int i = 0; i < 2; i++) begin
      parked.push_back(issue(core, 1, COLD_FIRST + 970 + i, 1'b1, kind_of(held + i), held + i));
    end
    settle(12);
    directed_abort = core;
    settle(4);
    p_start = 100;
    foreach (parked[i]) wait_answer(parked[i], "replay abort");
    foreach (blockers[i]) wait_answer(blockers[i], "replay abort");
    wait_idle("replay abort");
    foreach (parked[i]) begin
      if (walks_of(1, COLD_FIRST + 970 + i) != 0) begin
        fail($sformatf("replay abort: parked transactional miss %0d was walked after its abort", i
             ));
      end
    end
  endtask

  // One shootdown a cycle, cycling through every type with table changes,
  // while lookups hit, miss, park and replay and walks fill
  task automatic test_back_to_back(int bursts);
    int sent;
    quiet_knobs();
    random_traffic = 1'b1;
    p_request = 70;
    p_tx = 15;
    p_cold = 40;
    p_shootdown = 0;
    p_change = 100;
    p_abort = 2;
    p_cancel = 5;
    p_start = 100;
    latency_min = 1;
    latency_max = 10;
    sent = burst_sent;
    for (int i = 0; i < bursts; i++) begin
      settle($urandom_range(20, 80));
      burst_kind = $urandom_range(0, 7);
      burst_left = $urandom_range(8, 24);
      while (burst_left != 0) @(negedge clk);
    end
    random_traffic = 1'b0;
    wait_idle("back-to-back drain", 40000);
    if (burst_sent - sent < bursts * 8) fail("back-to-back: bursts sent fewer commands than asked");
  endtask

  initial begin
    string phases;
    if (!$value$plusargs("cases=%s", case_file)) case_file = "";
    if (!$value$plusargs("phases=%s", phases)) phases = "all";
    debug = $test$plusargs("debug");
    cycle = 0;
    errors = 0;
    walkers_busy = 0;
    stale_taken = 0;
    pending_change = 1'b0;
    stale_pending = 1'b0;
    directed_cmd_pending = 1'b0;
    directed_abort = -1;
    foreach (cap_max[core]) cap_max[core] = 0;
    build_environment();
    mix_contexts = '{0, 1, 2, 3, 4, 5, 6, 7};
    cfg.valid[0] = 1'b1;
    cfg.vmid[0] = vm_vmid[1];
    cfg.part[0] = 2'd1;
    cfg_bits = skh_pack_cfg(cfg);
    clear_bench();
    quiet_knobs();
    reset_left = 0;

    // Power-on reset falls before the first edge, and the bench's own reset
    // holds it from that edge on
    #1 power_on_rst_n = 1'b0;
    reset_dut(4, 1'b0);

    if (phases == "all" || phases == "directed") begin
      test_hit_latency();
      test_merging();
      test_store_merge();
      test_adue_hits();
      test_denied_hits();
      test_cap();
      test_requeue();
      test_stale_walk();
      test_retire();
      test_isolation();
      test_abort();
      test_follow();
      test_intake_pairs();
      test_intake_abort();
      test_intake_events();
      test_intake_cancel();
    end
    if (phases == "all" || phases == "replay") begin
      test_six_hits();
      test_replay_full();
      test_replay_race();
      test_replay_abort();
      test_back_to_back(40);
    end
    if (phases == "all" || phases == "partition") test_partitions();
    if (phases == "all" || phases == "random") begin
      test_random(30000, 1'b1);
      test_storm(8000);
      random_partitions();
      test_random(20000, 1'b0);
    end

    $display("tb_l2tlb: %0d misses parked, %0d replays sent, %0d back-to-back commands",
             total_parks, total_replays, burst_sent);
    $display(
        "tb_l2tlb: %0d walk_done stall cycles, %0d request stall cycles, %0d cycles with every miss-queue entry busy",
        done_stalls, request_stalls, queue_full_cycles);
    $display(
        "tb_l2tlb: %0d answers checked, %0d walks, %0d requeues, %0d shootdowns (%0d with table changes), %0d stale results taken, %0d aborted answers, %0d deferred answers",
        total_responses, total_walks, total_requeues, total_shootdowns, shootdown_changes,
        stale_taken, total_aborted, total_deferred);
    $display("tb_l2tlb: %0d entries followed another, %0d lookups of following entries",
             follow_seen, lookups_sent);
    check_ad_delivered();
    $display("tb_l2tlb: %0d walk results with an ad_gpa of their own, %0d answers with A/D faults, %0d without",
             ad_tags_made, ad_coded_answers, ad_plain_answers);
    if (ad_coded_answers == 0) fail("no answer carried an A/D fault");
    if (total_responses == 0) fail("no answer was checked");
    if (lookups_sent == 0) fail("no following entry looked up the L2");
    if (errors == 0) $display("PASS tb_l2tlb CORES=%0d L2TLB_ENTRIES=%0d", CORES, ENTRIES);
    else $fatal(1, "FAIL tb_l2tlb: %0d errors", errors);
    $finish;
  end
endmodule
