// Walker pool
// WALKERS page walkers are shared by every core, together with the two walk
// caches. The allocator judges the waiting misses in one cycle and picks one
// in the next, so it starts at most one every two cycles, and its choice
// reaches the walker one cycle later from a register. Every port that
// the walkers share is registered on both sides: PTE reads queue in a small
// FIFO per walker ahead of the read register, responses are registered before
// any walker looks at them, A/D grants and the done port's choice come from
// registers, so no path runs from one walker's state into another's.
module skh_walk (
    clk,
    rst_n,
    mq_wait_i,
    mq_core_i,
    mq_part_i,
    walk_start_valid_o,
    walk_start_mq_o,
    mq_rd_vpn_i,
    mq_rd_ctx_i,
    mq_rd_accmask_i,
    mq_rd_tx_i,
    mq_rd_dead_i,
    mq_rd_core_i,
    walk_requeue_o,
    walk_done_valid_o,
    walk_done_ready_i,
    walk_done_mq_o,
    walk_done_entry_o,
    walk_done_fault_o,
    walk_done_gpa_o,
    walk_done_gpa_imp_o,
    walk_done_ad_fault_o,
    walk_done_ad_gpa_o,
    walk_done_fill_o,
    walk_done_deferred_o,
    walk_done_aborted_o,
    walk_busy_o,
    walk_core_o,
    mem_req_valid_o,
    mem_req_ready_i,
    mem_req_addr_o,
    mem_req_core_o,
    mem_req_id_o,
    mem_rsp_valid_i,
    mem_rsp_id_i,
    mem_rsp_data_i,
    mem_rsp_beat_i,
    mem_rsp_err_i,
    ad_req_valid_o,
    ad_req_ready_i,
    ad_req_log_o,
    ad_req_walker_o,
    ad_req_core_o,
    ad_req_addr_o,
    ad_req_old_o,
    ad_req_new_o,
    ad_rsp_valid_i,
    ad_rsp_walker_i,
    ad_rsp_status_i,
    ad_drop_o,
    ad_start_o,
    inv_valid_i,
    inv_cmd_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o,
    tx_abort_i,
    cfg_i
);

  parameter CORES = 8;
  parameter WALKERS = 6;

  `include "skh_defs.vh"

  // Read id, the slot above a three-bit walker index
  localparam ID_WK_W = 3;
  localparam SLOT_W = PORT_ID_W - ID_WK_W;
  localparam ACCMASK_W = ACC_FETCH + 1;
  localparam LVL_W = 2;
  localparam PERM_W = 5;
  localparam COUNT_W = 4;

  input wire clk;
  input wire rst_n;

  // Miss queue
  input wire [MQ_ENTRIES-1:0] mq_wait_i;
  input wire [MQ_ENTRIES*CORE_W-1:0] mq_core_i;
  input wire [MQ_ENTRIES*PART_W-1:0] mq_part_i;
  output wire walk_start_valid_o;
  output wire [MQ_W-1:0] walk_start_mq_o;
  input wire [VPN_W-1:0] mq_rd_vpn_i;
  input wire [CTX_W-1:0] mq_rd_ctx_i;
  input wire [ACCMASK_W-1:0] mq_rd_accmask_i;
  input wire mq_rd_tx_i;
  input wire mq_rd_dead_i;
  input wire [CORE_W-1:0] mq_rd_core_i;
  output wire [MQ_ENTRIES-1:0] walk_requeue_o;
  output wire walk_done_valid_o;
  input wire walk_done_ready_i;
  output wire [MQ_W-1:0] walk_done_mq_o;
  output wire [L1E_W-1:0] walk_done_entry_o;
  output wire [FLT_W-1:0] walk_done_fault_o;
  output wire [GPA_W-1:0] walk_done_gpa_o;
  output wire walk_done_gpa_imp_o;
  output wire [ADF_W-1:0] walk_done_ad_fault_o;
  output wire [GPA_W-1:0] walk_done_ad_gpa_o;
  output wire walk_done_fill_o;
  output wire walk_done_deferred_o;
  output wire walk_done_aborted_o;

  // Walker occupancy for the counters
  output wire [WALKERS-1:0] walk_busy_o;
  output wire [WALKERS*CORE_W-1:0] walk_core_o;

  // PTE reads
  output wire mem_req_valid_o;
  input wire mem_req_ready_i;
  output wire [PA_W-1:0] mem_req_addr_o;
  output wire [CORE_W-1:0] mem_req_core_o;
  output wire [PORT_ID_W-1:0] mem_req_id_o;
  input wire mem_rsp_valid_i;
  input wire [PORT_ID_W-1:0] mem_rsp_id_i;
  input wire [BEAT_W-1:0] mem_rsp_data_i;
  input wire mem_rsp_beat_i;
  input wire mem_rsp_err_i;

  // A/D updates
  output wire ad_req_valid_o;
  input wire ad_req_ready_i;
  output wire ad_req_log_o;
  output wire [WK_W-1:0] ad_req_walker_o;
  output wire [CORE_W-1:0] ad_req_core_o;
  output wire [PA_W-1:0] ad_req_addr_o;
  output wire [PTE_VALUE_W-1:0] ad_req_old_o;
  output wire [PTE_VALUE_W-1:0] ad_req_new_o;
  input wire ad_rsp_valid_i;
  input wire [WK_W-1:0] ad_rsp_walker_i;
  input wire [ADS_W-1:0] ad_rsp_status_i;
  output wire [WALKERS-1:0] ad_drop_o;
  output wire [WALKERS-1:0] ad_start_o;

  // Shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire [SD_TAG_W-1:0] inv_tag_i;
  output wire inv_done_o;
  output wire [SD_TAG_W-1:0] inv_done_tag_o;

  input wire [CORES-1:0] tx_abort_i;

  // verilator lint_off UNUSEDSIGNAL
  // Only the quotas and the walk-cache group masks are used here.
  input wire [CFG_W-1:0] cfg_i;
  // verilator lint_on UNUSEDSIGNAL

  integer w;
  genvar walker;
  genvar part;

  // Quotas
  wire [CORES*QUOTA_W-1:0] core_quota = cfg_i[CFG_CQ_LSB+:CORES*QUOTA_W];
  wire [PARTS*QUOTA_W-1:0] part_quota;
  wire [PARTS*QUOTA_W-1:0] part_max;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part_quota
      assign part_quota[part*QUOTA_W+:QUOTA_W] = cfg_i[CFG_PM_LSB+part*PM_W+PM_QUOTA_LSB+:QUOTA_W];
      assign part_max[part*QUOTA_W+:QUOTA_W]   = cfg_i[CFG_PM_LSB+part*PM_W+PM_MAX_LSB+:QUOTA_W];
    end
  endgenerate

  // Per-walker signals
  wire [WALKERS-1:0] wk_busy;
  wire [WALKERS-1:0] wk_cancel_ok;
  wire [WALKERS-1:0] wk_stale;
  wire [WALKERS-1:0] wk_over;
  wire [WALKERS*MQ_W-1:0] wk_mq;
  wire [WALKERS*CORE_W-1:0] wk_core;
  wire [WALKERS-1:0] wk_requeue;
  wire [WALKERS-1:0] wk_req_valid;
  wire [WALKERS-1:0] wk_req_ready;
  wire [WALKERS*PA_W-1:0] wk_req_addr;
  wire [WALKERS*CORE_W-1:0] wk_req_core;
  wire [WALKERS*SLOT_W-1:0] wk_req_slot;
  wire [WALKERS-1:0] wk_rsp_valid;
  wire [WALKERS-1:0] wk_done_valid;
  wire [WALKERS-1:0] wk_present;
  wire [WALKERS-1:0] wk_done;
  wire [WALKERS*L1E_W-1:0] wk_done_entry;
  wire [WALKERS*FLT_W-1:0] wk_done_fault;
  wire [WALKERS*GPA_W-1:0] wk_done_gpa;
  wire [WALKERS-1:0] wk_done_gpa_imp;
  wire [WALKERS*ADF_W-1:0] wk_done_ad_fault;
  wire [WALKERS*GPA_W-1:0] wk_done_ad_gpa;
  wire [WALKERS-1:0] wk_done_fill;
  wire [WALKERS-1:0] wk_done_deferred;
  wire [WALKERS-1:0] wk_done_aborted;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  wire [WALKERS-1:0] wk_tx;
  wire [WALKERS-1:0] wk_dead;
  // verilator lint_on UNUSEDSIGNAL

  // A/D requests per walker
  wire [WALKERS-1:0] wk_ad_valid;
  wire [WALKERS-1:0] wk_ad_grant;
  wire [WALKERS-1:0] wk_ad_log;
  wire [WALKERS*PA_W-1:0] wk_ad_addr;
  wire [WALKERS*PTE_VALUE_W-1:0] wk_ad_old;
  wire [WALKERS*PTE_VALUE_W-1:0] wk_ad_new;
  wire [WALKERS-1:0] wk_ad_rsp_valid;

  // Walk-cache traffic per walker
  wire [WALKERS-1:0] wk_lk_valid;
  wire [WALKERS-1:0] wk_lk_gstage;
  wire [WALKERS-1:0] wk_lk_virt;
  wire [WALKERS*VMID_W-1:0] wk_lk_vmid;
  wire [WALKERS*ASID_W-1:0] wk_lk_asid;
  wire [WALKERS-1:0] wk_lk_sv48;
  wire [WALKERS*VPN_W-1:0] wk_lk_key;
  wire [WALKERS-1:0] wk_lk_grant;
  wire [WALKERS-1:0] wk_fl_valid;
  wire [WALKERS-1:0] wk_fl_gstage;
  wire [WALKERS-1:0] wk_fl_sv48;
  wire [WALKERS*VPN_W-1:0] wk_fl_key;
  wire [WALKERS*LVL_W-1:0] wk_fl_level;
  wire [WALKERS-1:0] wk_fl_leaf;
  wire [WALKERS*GPPN_W-1:0] wk_fl_ppn;
  wire [WALKERS-1:0] wk_fl_global;
  wire [WALKERS*PERM_W-1:0] wk_fl_perm;
  wire [WALKERS*PART_W-1:0] wk_fl_part;
  wire [WALKERS-1:0] wk_fl_grant;

  wire [WALKERS-1:0] s1_rsp_valid;
  wire s1_rsp_hit;
  wire [LVL_W-1:0] s1_rsp_level;
  wire [GPPN_W-1:0] s1_rsp_ppn;
  wire s1_rsp_global;
  wire [WALKERS-1:0] g_rsp_valid;
  wire g_rsp_hit;
  wire [LVL_W-1:0] g_rsp_level;
  wire g_rsp_leaf;
  wire [PPN_W-1:0] g_rsp_ppn;
  wire [PERM_W-1:0] g_rsp_perm;

  // Allocation
  wire alloc_valid;
  wire [WALKERS-1:0] alloc_walker;
  wire [MQ_W-1:0] alloc_mq;
  wire [CORE_W-1:0] alloc_core;
  wire [PART_W-1:0] alloc_part;
  wire alloc_cancel;

  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  wire [WALKERS-1:0] alloc_start;
  wire [WALKERS-1:0] wk_charged;
  wire [WALKERS*CORE_W-1:0] wk_charge_core;
  wire [WALKERS*PART_W-1:0] wk_charge_part;
  wire [WALKERS*MQ_W-1:0] wk_charge_mq;
  wire [WALKERS-1:0] wk_release;
  wire [CORES*COUNT_W-1:0] core_count;
  wire [PARTS*COUNT_W-1:0] part_count;
  // verilator lint_on UNUSEDSIGNAL

  skh_walk_alloc #(
      .CORES  (CORES),
      .WALKERS(WALKERS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .mq_wait_i(mq_wait_i),
      .mq_core_i(mq_core_i),
      .mq_part_i(mq_part_i),
      .wk_busy_i(wk_busy),
      .wk_cancel_ok_i(wk_cancel_ok),
      .wk_stale_i(wk_stale),
      .core_quota_i(core_quota),
      .part_quota_i(part_quota),
      .part_max_i(part_max),
      .alloc_valid_o(alloc_valid),
      .alloc_walker_o(alloc_walker),
      .alloc_mq_o(alloc_mq),
      .alloc_core_o(alloc_core),
      .alloc_part_o(alloc_part),
      .alloc_cancel_o(alloc_cancel),
      .start_o(alloc_start),
      .wk_over_o(wk_over),
      .wk_charged_o(wk_charged),
      .wk_charge_core_o(wk_charge_core),
      .wk_charge_part_o(wk_charge_part),
      .wk_charge_mq_o(wk_charge_mq),
      .wk_release_o(wk_release),
      .core_count_o(core_count),
      .part_count_o(part_count)
  );

  // Shootdown broadcast
  // We register the broadcast at the edge, so the walkers and the walk caches
  // apply a command one cycle after the L2 does. The command's compare with
  // every walk and every walk-cache entry then starts from a register. The L2
  // watches a result from the cycle of its first offer, which keeps the two
  // apply cycles seamless as long as no walker offers a covered result for
  // the first time in our apply cycle.
  reg inv_valid_q;
  reg [SDC_W-1:0] inv_cmd_q;
  reg [SD_TAG_W-1:0] inv_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid_q <= 1'b0;
      inv_cmd_q <= {SDC_W{1'b0}};
      inv_tag_q <= {SD_TAG_W{1'b0}};
    end else begin
      inv_valid_q <= inv_valid_i;
      inv_cmd_q <= inv_cmd_i;
      inv_tag_q <= inv_tag_i;
    end
  end

  // Each walker reads a copy of its own, because one register read by every
  // walker is too heavily loaded. The walkers compare the command with their
  // context a cycle ahead, from inv_cmd_i.
  reg [WALKERS-1:0] wk_inv_valid_q;
  reg [WALKERS*SDC_W-1:0] wk_inv_cmd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_inv_valid_q <= {WALKERS{1'b0}};
      wk_inv_cmd_q <= {(WALKERS * SDC_W) {1'b0}};
    end else begin
      wk_inv_valid_q <= {WALKERS{inv_valid_i}};
      wk_inv_cmd_q <= {WALKERS{inv_cmd_i}};
    end
  end

  // A walk loaded now was chosen two cycles ago, so an abort seen since then
  // kills it too. A miss that waited for a walker across an abort is dead already.
  reg [CORES-1:0] tx_abort_q;
  reg [CORES-1:0] tx_abort_qq;
  wire [ CORES-1:0] ld_dead = mq_rd_dead_i ? ({{(CORES - 1) {1'b0}}, 1'b1} << mq_rd_core_i) : {CORES{1'b0}};
  wire [CORES-1:0] ld_abort = tx_abort_i | tx_abort_q | tx_abort_qq | ld_dead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_abort_q  <= {CORES{1'b0}};
      tx_abort_qq <= {CORES{1'b0}};
    end else begin
      tx_abort_q  <= tx_abort_i;
      tx_abort_qq <= tx_abort_q;
    end
  end

  // Response register
  reg [WALKERS-1:0] rsp_hit_q;
  reg [SLOT_W-1:0] rsp_slot_q;
  reg [BEAT_W-1:0] rsp_data_q;
  reg rsp_beat_q;
  reg rsp_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_hit_q  <= {WALKERS{1'b0}};
      rsp_slot_q <= {SLOT_W{1'b0}};
      rsp_beat_q <= 1'b0;
      rsp_err_q  <= 1'b0;
    end else begin
      for (w = 0; w < WALKERS; w = w + 1) begin
        rsp_hit_q[w] <= mem_rsp_valid_i && (mem_rsp_id_i[ID_WK_W-1:0] == w[ID_WK_W-1:0]);
      end
      if (mem_rsp_valid_i) begin
        rsp_slot_q <= mem_rsp_id_i[PORT_ID_W-1:ID_WK_W];
        rsp_beat_q <= mem_rsp_beat_i;
        rsp_err_q  <= mem_rsp_err_i;
      end
    end
  end

  // Response data is read only under its valid
  always @(posedge clk) begin
    if (mem_rsp_valid_i) begin
      rsp_data_q <= mem_rsp_data_i;
    end
  end

  // Walkers
  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_walker
      assign wk_rsp_valid[walker] = rsp_hit_q[walker];
      assign wk_ad_rsp_valid[walker] = ad_rsp_valid_i && (ad_rsp_walker_i == walker);

      skh_walk_engine #(
          .CORES(CORES)
      ) u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .alloc_i(alloc_valid && alloc_walker[walker]),
          .alloc_mq_i(alloc_mq),
          .alloc_core_i(alloc_core),
          .alloc_part_i(alloc_part),
          .ld_vpn_i(mq_rd_vpn_i),
          .ld_ctx_i(mq_rd_ctx_i),
          .ld_tx_i(mq_rd_tx_i),
          .ld_core_i(mq_rd_core_i),
          .ld_accmask_i(mq_rd_accmask_i),
          .busy_o(wk_busy[walker]),
          .cancel_ok_o(wk_cancel_ok[walker]),
          .mq_o(wk_mq[walker*MQ_W+:MQ_W]),
          .core_o(wk_core[walker*CORE_W+:CORE_W]),
          .tx_o(wk_tx[walker]),
          .dead_o(wk_dead[walker]),
          .stale_o(wk_stale[walker]),
          .over_i(wk_over[walker]),
          .requeue_o(wk_requeue[walker]),
          .req_valid_o(wk_req_valid[walker]),
          .req_ready_i(wk_req_ready[walker]),
          .req_addr_o(wk_req_addr[walker*PA_W+:PA_W]),
          .req_core_o(wk_req_core[walker*CORE_W+:CORE_W]),
          .req_slot_o(wk_req_slot[walker*SLOT_W+:SLOT_W]),
          .rsp_valid_i(wk_rsp_valid[walker]),
          .rsp_slot_i(rsp_slot_q),
          .rsp_data_i(rsp_data_q),
          .rsp_beat_i(rsp_beat_q),
          .rsp_err_i(rsp_err_q),
          .lk_valid_o(wk_lk_valid[walker]),
          .lk_gstage_o(wk_lk_gstage[walker]),
          .lk_virt_o(wk_lk_virt[walker]),
          .lk_vmid_o(wk_lk_vmid[walker*VMID_W+:VMID_W]),
          .lk_asid_o(wk_lk_asid[walker*ASID_W+:ASID_W]),
          .lk_sv48_o(wk_lk_sv48[walker]),
          .lk_key_o(wk_lk_key[walker*VPN_W+:VPN_W]),
          .lk_grant_i(wk_lk_grant[walker]),
          .s1_rsp_valid_i(s1_rsp_valid[walker]),
          .s1_rsp_hit_i(s1_rsp_hit),
          .s1_rsp_level_i(s1_rsp_level),
          .s1_rsp_ppn_i(s1_rsp_ppn),
          .s1_rsp_global_i(s1_rsp_global),
          .g_rsp_valid_i(g_rsp_valid[walker]),
          .g_rsp_hit_i(g_rsp_hit),
          .g_rsp_level_i(g_rsp_level),
          .g_rsp_leaf_i(g_rsp_leaf),
          .g_rsp_ppn_i(g_rsp_ppn),
          .g_rsp_perm_i(g_rsp_perm),
          .fl_valid_o(wk_fl_valid[walker]),
          .fl_gstage_o(wk_fl_gstage[walker]),
          .fl_sv48_o(wk_fl_sv48[walker]),
          .fl_key_o(wk_fl_key[walker*VPN_W+:VPN_W]),
          .fl_level_o(wk_fl_level[walker*LVL_W+:LVL_W]),
          .fl_leaf_o(wk_fl_leaf[walker]),
          .fl_ppn_o(wk_fl_ppn[walker*GPPN_W+:GPPN_W]),
          .fl_global_o(wk_fl_global[walker]),
          .fl_perm_o(wk_fl_perm[walker*PERM_W+:PERM_W]),
          .fl_part_o(wk_fl_part[walker*PART_W+:PART_W]),
          .fl_grant_i(wk_fl_grant[walker]),
          .ad_valid_o(wk_ad_valid[walker]),
          .ad_grant_i(wk_ad_grant[walker]),
          .ad_log_o(wk_ad_log[walker]),
          .ad_addr_o(wk_ad_addr[walker*PA_W+:PA_W]),
          .ad_old_o(wk_ad_old[walker*PTE_VALUE_W+:PTE_VALUE_W]),
          .ad_new_o(wk_ad_new[walker*PTE_VALUE_W+:PTE_VALUE_W]),
          .ad_rsp_valid_i(wk_ad_rsp_valid[walker]),
          .ad_rsp_status_i(ad_rsp_status_i),
          .ad_drop_o(ad_drop_o[walker]),
          .done_valid_o(wk_done_valid[walker]),
          .present_i(wk_present[walker]),
          .done_i(wk_done[walker]),
          .done_entry_o(wk_done_entry[walker*L1E_W+:L1E_W]),
          .done_fault_o(wk_done_fault[walker*FLT_W+:FLT_W]),
          .done_gpa_o(wk_done_gpa[walker*GPA_W+:GPA_W]),
          .done_gpa_imp_o(wk_done_gpa_imp[walker]),
          .done_ad_fault_o(wk_done_ad_fault[walker*ADF_W+:ADF_W]),
          .done_ad_gpa_o(wk_done_ad_gpa[walker*GPA_W+:GPA_W]),
          .done_fill_o(wk_done_fill[walker]),
          .done_deferred_o(wk_done_deferred[walker]),
          .done_aborted_o(wk_done_aborted[walker]),
          .inv_valid_i(wk_inv_valid_q[walker]),
          .inv_cmd_i(wk_inv_cmd_q[walker*SDC_W+:SDC_W]),
          .inv_next_cmd_i(inv_cmd_i),
          .tx_abort_i(tx_abort_i),
          .ld_abort_i(ld_abort)
      );
    end
  endgenerate

  // Walk caches
  wire wc_inv_done;
  wire [SD_TAG_W-1:0] wc_inv_done_tag;

  skh_wcache #(
      .WALKERS(WALKERS)
  ) u_wcache (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid_i(wk_lk_valid),
      .lk_gstage_i(wk_lk_gstage),
      .lk_virt_i(wk_lk_virt),
      .lk_vmid_i(wk_lk_vmid),
      .lk_asid_i(wk_lk_asid),
      .lk_sv48_i(wk_lk_sv48),
      .lk_key_i(wk_lk_key),
      .lk_grant_o(wk_lk_grant),
      .s1_rsp_valid_o(s1_rsp_valid),
      .s1_rsp_hit_o(s1_rsp_hit),
      .s1_rsp_level_o(s1_rsp_level),
      .s1_rsp_ppn_o(s1_rsp_ppn),
      .s1_rsp_global_o(s1_rsp_global),
      .g_rsp_valid_o(g_rsp_valid),
      .g_rsp_hit_o(g_rsp_hit),
      .g_rsp_level_o(g_rsp_level),
      .g_rsp_leaf_o(g_rsp_leaf),
      .g_rsp_ppn_o(g_rsp_ppn),
      .g_rsp_perm_o(g_rsp_perm),
      .fl_valid_i(wk_fl_valid),
      .fl_gstage_i(wk_fl_gstage),
      .fl_virt_i(wk_lk_virt),
      .fl_vmid_i(wk_lk_vmid),
      .fl_asid_i(wk_lk_asid),
      .fl_sv48_i(wk_fl_sv48),
      .fl_key_i(wk_fl_key),
      .fl_level_i(wk_fl_level),
      .fl_leaf_i(wk_fl_leaf),
      .fl_ppn_i(wk_fl_ppn),
      .fl_global_i(wk_fl_global),
      .fl_perm_i(wk_fl_perm),
      .fl_part_i(wk_fl_part),
      .fl_grant_o(wk_fl_grant),
      .cfg_i(cfg_i),
      .inv_valid_i(inv_valid_q),
      .inv_cmd_i(inv_cmd_q),
      .inv_tag_i(inv_tag_q),
      .inv_done_o(wc_inv_done),
      .inv_done_tag_o(wc_inv_done_tag)
  );

  // Start and requeue
  // A walker given up to a new walk returns its old entry, unless it has
  // already freed itself since the choice.
  reg start_valid_q;
  reg [MQ_W-1:0] start_mq_q;
  reg [MQ_ENTRIES-1:0] requeue_q;
  reg [MQ_ENTRIES-1:0] requeue_next;

  always @(*) begin
    requeue_next = {MQ_ENTRIES{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (wk_requeue[w] || (alloc_valid && alloc_cancel && alloc_walker[w] && wk_busy[w])) begin
        requeue_next[wk_mq[w*MQ_W+:MQ_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
      start_mq_q <= {MQ_W{1'b0}};
      requeue_q <= {MQ_ENTRIES{1'b0}};
    end else begin
      start_valid_q <= alloc_valid;
      start_mq_q <= alloc_mq;
      requeue_q <= requeue_next;
    end
  end

  assign walk_start_valid_o = start_valid_q;
  assign walk_start_mq_o = start_mq_q;
  assign walk_requeue_o = requeue_q;
  assign walk_busy_o = wk_busy;
  assign walk_core_o = wk_core;

  // Read queues
  // Two places a walker keep one read a cycle going, because a walker sees
  // the place freed by a pop only one cycle later.
  localparam READ_W = PA_W + CORE_W + SLOT_W;
  localparam READ_DEPTH = 2;

  wire [WALKERS-1:0] rq_valid;
  wire [WALKERS-1:0] rq_pop;
  wire [WALKERS*READ_W-1:0] rq_head;

  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_read_queue
      // verilator lint_off UNUSEDSIGNAL
      // The fill level is not needed, the walker pushes by the ready output.
      wire [1:0] rq_count;
      // verilator lint_on UNUSEDSIGNAL

      skh_fifo #(
          .WIDTH(READ_W),
          .DEPTH(READ_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid_i(wk_req_valid[walker]),
          .in_ready_o(wk_req_ready[walker]),
          .in_data_i({
            wk_req_slot[walker*SLOT_W+:SLOT_W],
            wk_req_core[walker*CORE_W+:CORE_W],
            wk_req_addr[walker*PA_W+:PA_W]
          }),
          .out_valid_o(rq_valid[walker]),
          .out_ready_i(rq_pop[walker]),
          .out_data_o(rq_head[walker*READ_W+:READ_W]),
          .count_o(rq_count)
      );
    end
  endgenerate

  // Read request register
  wire [WALKERS-1:0] req_gnt;
  wire req_slot_free = !mem_req_valid_o || mem_req_ready_i;
  wire req_load = req_slot_free && (|rq_valid);
  reg req_valid_q;
  reg [PA_W-1:0] req_addr_q;
  reg [CORE_W-1:0] req_core_q;
  reg [PORT_ID_W-1:0] req_id_q;
  reg [PA_W-1:0] req_addr_next;
  reg [CORE_W-1:0] req_core_next;
  reg [PORT_ID_W-1:0] req_id_next;

  skh_rr_arb #(
      .N(WALKERS)
  ) u_req_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(rq_valid),
      .advance_i(req_load),
      .gnt_o(req_gnt)
  );

  assign rq_pop = req_gnt & {WALKERS{req_load}};

  always @(*) begin
    req_addr_next = {PA_W{1'b0}};
    req_core_next = {CORE_W{1'b0}};
    req_id_next   = {PORT_ID_W{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (req_gnt[w]) begin
        req_addr_next = rq_head[w*READ_W+:PA_W];
        req_core_next = rq_head[w*READ_W+PA_W+:CORE_W];
        req_id_next   = {rq_head[w*READ_W+PA_W+CORE_W+:SLOT_W], w[ID_WK_W-1:0]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q <= {PA_W{1'b0}};
      req_core_q <= {CORE_W{1'b0}};
      req_id_q <= {PORT_ID_W{1'b0}};
    end else if (req_slot_free) begin
      req_valid_q <= req_load;
      if (req_load) begin
        req_addr_q <= req_addr_next;
        req_core_q <= req_core_next;
        req_id_q   <= req_id_next;
      end
    end
  end

  assign mem_req_valid_o = req_valid_q;
  assign mem_req_addr_o = req_addr_q;
  assign mem_req_core_o = req_core_q;
  assign mem_req_id_o = req_id_q;

  // A/D request register
  // The grant reaches the walker one cycle after its request was taken, and
  // the walker is passed over in that cycle.
  wire [WALKERS-1:0] ad_gnt;
  wire [WALKERS-1:0] ad_req;
  wire [WALKERS-1:0] ad_take;
  wire ad_slot_free = !ad_req_valid_o || ad_req_ready_i;
  wire ad_load;
  reg [WALKERS-1:0] ad_grant_q;
  reg ad_valid_q;
  reg ad_log_q;
  reg [WK_W-1:0] ad_walker_q;
  reg [CORE_W-1:0] ad_core_q;
  reg [PA_W-1:0] ad_addr_q;
  reg [PTE_VALUE_W-1:0] ad_old_q;
  reg [PTE_VALUE_W-1:0] ad_new_q;
  reg ad_log_next;
  reg [WK_W-1:0] ad_walker_next;
  reg [CORE_W-1:0] ad_core_next;
  reg [PA_W-1:0] ad_addr_next;
  reg [PTE_VALUE_W-1:0] ad_old_next;
  reg [PTE_VALUE_W-1:0] ad_new_next;

  assign ad_req  = wk_ad_valid & ~ad_grant_q;
  assign ad_load = ad_slot_free && (|ad_req);

  skh_rr_arb #(
      .N(WALKERS)
  ) u_ad_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(ad_req),
      .advance_i(ad_load),
      .gnt_o(ad_gnt)
  );

  assign ad_take = ad_gnt & ad_req & {WALKERS{ad_load}};
  assign wk_ad_grant = ad_grant_q;

  always @(*) begin
    ad_log_next = 1'b0;
    ad_walker_next = {WK_W{1'b0}};
    ad_core_next = {CORE_W{1'b0}};
    ad_addr_next = {PA_W{1'b0}};
    ad_old_next = {PTE_VALUE_W{1'b0}};
    ad_new_next = {PTE_VALUE_W{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (ad_gnt[w]) begin
        ad_log_next = wk_ad_log[w];
        ad_walker_next = w[WK_W-1:0];
        ad_core_next = wk_core[w*CORE_W+:CORE_W];
        ad_addr_next = wk_ad_addr[w*PA_W+:PA_W];
        ad_old_next = wk_ad_old[w*PTE_VALUE_W+:PTE_VALUE_W];
        ad_new_next = wk_ad_new[w*PTE_VALUE_W+:PTE_VALUE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_grant_q <= {WALKERS{1'b0}};
      ad_valid_q <= 1'b0;
      ad_log_q <= 1'b0;
      ad_walker_q <= {WK_W{1'b0}};
      ad_core_q <= {CORE_W{1'b0}};
      ad_addr_q <= {PA_W{1'b0}};
      ad_old_q <= {PTE_VALUE_W{1'b0}};
      ad_new_q <= {PTE_VALUE_W{1'b0}};
    end else begin
      ad_grant_q <= ad_take;
      if (ad_slot_free) begin
        ad_valid_q <= ad_load;
        if (ad_load) begin
          ad_log_q <= ad_log_next;
          ad_walker_q <= ad_walker_next;
          ad_core_q <= ad_core_next;
          ad_addr_q <= ad_addr_next;
          ad_old_q <= ad_old_next;
          ad_new_q <= ad_new_next;
        end
      end
    end
  end

  assign ad_req_valid_o = ad_valid_q;
  assign ad_req_log_o = ad_log_q;
  assign ad_req_walker_o = ad_walker_q;
  assign ad_req_core_o = ad_core_q;
  assign ad_req_addr_o = ad_addr_q;
  assign ad_req_old_o = ad_old_q;
  assign ad_req_new_o = ad_new_q;

  // The A/D start pulse comes from the allocator's start register, in the
  // cycle the walker is given its walk, to keep the pick out of the A/D log's
  // paths. The log's entries of the walker's last walk stay its own until
  // then, and the new walk can log nothing before it.
  assign ad_start_o = alloc_valid ? alloc_walker : {WALKERS{1'b0}};

  // Done port
  // The walker to offer is chosen one cycle ahead into a register, and a
  // walker offered stays in its done state until the transfer. Fill can drop
  // and aborted can rise while a result waits, because a shootdown or an
  // abort that reaches the offered walk must still reach the L2.
  wire [WALKERS-1:0] done_gnt;
  reg [WALKERS-1:0] done_sel_q;
  wire [WALKERS-1:0] done_offer = done_sel_q & wk_done_valid;
  wire done_any = |done_offer;
  wire done_xfer = done_any && walk_done_ready_i;
  wire done_hold = done_any && !walk_done_ready_i;
  wire [WALKERS-1:0] done_req = wk_done_valid & ~(done_xfer ? done_sel_q : {WALKERS{1'b0}});

  skh_rr_arb #(
      .N(WALKERS)
  ) u_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(done_req),
      .advance_i(!done_hold),
      .gnt_o(done_gnt)
  );

  assign wk_present = done_offer;
  assign wk_done = done_offer & {WALKERS{walk_done_ready_i}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_sel_q <= {WALKERS{1'b0}};
    end else if (!done_hold) begin
      done_sel_q <= done_gnt & done_req;
    end
  end

  reg [MQ_W-1:0] done_mq;
  reg [L1E_W-1:0] done_entry;
  reg [FLT_W-1:0] done_fault;
  reg [GPA_W-1:0] done_gpa;
  reg done_gpa_imp;
  reg [ADF_W-1:0] done_ad_fault;
  reg [GPA_W-1:0] done_ad_gpa;
  reg done_fill;
  reg done_deferred;
  reg done_aborted;

  always @(*) begin
    done_mq = {MQ_W{1'b0}};
    done_entry = {L1E_W{1'b0}};
    done_fault = {FLT_W{1'b0}};
    done_gpa = {GPA_W{1'b0}};
    done_gpa_imp = 1'b0;
    done_ad_fault = {ADF_W{1'b0}};
    done_ad_gpa = {GPA_W{1'b0}};
    done_fill = 1'b0;
    done_deferred = 1'b0;
    done_aborted = 1'b0;
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (done_sel_q[w]) begin
        done_mq = wk_mq[w*MQ_W+:MQ_W];
        done_entry = wk_done_entry[w*L1E_W+:L1E_W];
        done_fault = wk_done_fault[w*FLT_W+:FLT_W];
        done_gpa = wk_done_gpa[w*GPA_W+:GPA_W];
        done_gpa_imp = wk_done_gpa_imp[w];
        done_ad_fault = wk_done_ad_fault[w*ADF_W+:ADF_W];
        done_ad_gpa = wk_done_ad_gpa[w*GPA_W+:GPA_W];
        done_fill = wk_done_fill[w];
        done_deferred = wk_done_deferred[w];
        done_aborted = wk_done_aborted[w];
      end
    end
  end

  assign walk_done_valid_o = done_any;
  assign walk_done_mq_o = done_mq;
  assign walk_done_entry_o = done_entry;
  assign walk_done_fault_o = done_fault;
  assign walk_done_gpa_o = done_gpa;
  assign walk_done_gpa_imp_o = done_gpa_imp;
  assign walk_done_ad_fault_o = done_ad_fault;
  assign walk_done_ad_gpa_o = done_ad_gpa;
  assign walk_done_fill_o = done_fill;
  assign walk_done_deferred_o = done_deferred;
  assign walk_done_aborted_o = done_aborted;

  // Shootdown answer
  // Walks are marked in our apply cycle itself, so the walk caches' answer
  // one cycle later, two after the broadcast, stands for the whole pool.
  assign inv_done_o = wc_inv_done;
  assign inv_done_tag_o = wc_inv_done_tag;

endmodule
