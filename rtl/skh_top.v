// Skomer-HTM top level
// Wires the per-core L1 TLBs to the shared L2 TLB, the walker pool and the
// memory port. Units that are not built yet have their port groups held idle
// here: their ready outputs stay low and their event outputs stay quiet.
module skh_top #(
    parameter CORES = 8,
    parameter L2TLB_ENTRIES = 2048,
    parameter WALKERS = 6
) (
    input wire clk,
    input wire rst_n,

    // ITLB lookups, one lane per core
    input wire [CORES-1:0] itlb_req_valid_i,
    output wire [CORES-1:0] itlb_req_ready_o,
    input wire [CORES*64-1:0] itlb_req_vaddr_i,
    input wire [CORES-1:0] itlb_req_tx_i,
    input wire [CORES*6-1:0] itlb_req_tag_i,
    output wire [CORES-1:0] itlb_rsp_valid_o,
    output wire [CORES*6-1:0] itlb_rsp_tag_o,
    output wire [CORES*48-1:0] itlb_rsp_paddr_o,
    output wire [CORES*2-1:0] itlb_rsp_fault_o,
    output wire [CORES*50-1:0] itlb_rsp_gpa_o,
    output wire [CORES-1:0] itlb_rsp_aborted_o,

    // DTLB lookups, two lanes per core, lane l of core c at index 2*c+l
    input wire [2*CORES-1:0] dtlb_req_valid_i,
    output wire [2*CORES-1:0] dtlb_req_ready_o,
    input wire [2*CORES*64-1:0] dtlb_req_vaddr_i,
    input wire [2*CORES-1:0] dtlb_req_store_i,
    input wire [2*CORES-1:0] dtlb_req_tx_i,
    input wire [2*CORES*6-1:0] dtlb_req_tag_i,
    output wire [2*CORES-1:0] dtlb_rsp_valid_o,
    output wire [2*CORES*6-1:0] dtlb_rsp_tag_o,
    output wire [2*CORES*48-1:0] dtlb_rsp_paddr_o,
    output wire [2*CORES*2-1:0] dtlb_rsp_fault_o,
    output wire [2*CORES*50-1:0] dtlb_rsp_gpa_o,
    output wire [2*CORES-1:0] dtlb_rsp_aborted_o,

    // Translation context
    input wire [CORES*201-1:0] ctx_i,

    // Transaction operations
    input wire [CORES-1:0] txop_valid_i,
    output wire [CORES-1:0] txop_ready_o,
    input wire [CORES*2-1:0] txop_op_i,
    input wire [CORES*8-1:0] txop_code_i,
    output wire [CORES-1:0] txop_rsp_valid_o,
    output wire [CORES*2-1:0] txop_rsp_status_o,
    output wire [CORES*3-1:0] txop_rsp_depth_o,

    // Transaction abort events
    output wire [CORES-1:0] txab_valid_o,
    output wire [CORES*4-1:0] txab_reason_o,
    output wire [CORES*8-1:0] txab_code_o,
    output wire [CORES-1:0] txab_retry_o,
    output wire [CORES-1:0] txab_token_o,

    // Transactional accesses, two lanes per core
    input wire [2*CORES-1:0] txa_req_valid_i,
    output wire [2*CORES-1:0] txa_req_ready_o,
    input wire [2*CORES-1:0] txa_req_store_i,
    input wire [2*CORES*48-1:0] txa_req_addr_i,
    input wire [2*CORES*2-1:0] txa_req_size_i,
    input wire [2*CORES*64-1:0] txa_req_wdata_i,
    input wire [2*CORES*8-1:0] txa_req_mask_i,
    input wire [2*CORES*4-1:0] txa_req_tag_i,
    output wire [2*CORES-1:0] txa_rsp_valid_o,
    output wire [2*CORES*4-1:0] txa_rsp_tag_o,
    output wire [2*CORES*2-1:0] txa_rsp_status_o,
    output wire [2*CORES*64-1:0] txa_rsp_rdata_o,

    // Shootdown commands
    input wire [CORES-1:0] sd_req_valid_i,
    output wire [CORES-1:0] sd_req_ready_o,
    input wire [CORES*3-1:0] sd_req_type_i,
    input wire [CORES-1:0] sd_req_virt_i,
    input wire [CORES*14-1:0] sd_req_vmid_i,
    input wire [CORES*16-1:0] sd_req_asid_i,
    input wire [CORES*64-1:0] sd_req_addr_i,
    output wire [CORES-1:0] sd_ack_valid_o,
    output wire [CORES-1:0] sd_ack_err_o,

    // Cluster REQ
    output wire req_valid_o,
    input wire req_credit_i,
    output wire [2:0] req_op_o,
    output wire [47:0] req_addr_o,
    output wire [4:0] req_src_o,
    output wire [9:0] req_txid_o,

    // Cluster WDAT
    output wire wdat_valid_o,
    input wire wdat_credit_i,
    output wire [255:0] wdat_data_o,
    output wire [31:0] wdat_be_o,
    output wire wdat_last_o,

    // Cluster RSP
    input wire rsp_valid_i,
    input wire [1:0] rsp_op_i,
    input wire [9:0] rsp_txid_i,
    input wire [255:0] rsp_data_i,
    input wire rsp_beat_i,
    input wire rsp_err_i,

    // Cluster SNP
    input wire snp_valid_i,
    output wire snp_credit_o,
    input wire [1:0] snp_op_i,
    input wire [41:0] snp_line_i,
    input wire [4:0] snp_src_i,
    input wire [5:0] snp_id_i,

    // Cluster SRSP
    output wire srsp_valid_o,
    output wire [5:0] srsp_id_o,
    output wire [1:0] srsp_resp_o,
    output wire [255:0] srsp_data_o,
    output wire srsp_beat_o,

    output wire link_active_o,

    // APB
    input wire psel_i,
    input wire penable_i,
    input wire pwrite_i,
    input wire [11:0] paddr_i,
    input wire [31:0] pwdata_i,
    input wire [3:0] pstrb_i,
    input wire [2:0] pprot_i,
    output wire [31:0] prdata_o,
    output wire pready_o,
    output wire pslverr_o,

    output wire irq_o
);

  `include "skh_defs.vh"

  genvar core;

  // Reset
  wire top_rst_n;

  skh_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_i(rst_n),
      .rst_n_o(top_rst_n)
  );

  // Configuration defaults until the register block exists
  wire [CFG_W-1:0] cfg_bundle;

  skh_cfg_default #(
      .CORES(CORES)
  ) u_cfg_default (
      .cfg_o(cfg_bundle)
  );

  // L1 to L2
  wire [CORES-1:0] l1_req_valid;
  wire [CORES-1:0] l1_req_ready;
  wire [CORES*VPN_W-1:0] l1_req_vpn;
  wire [CORES*MISS_ID_W-1:0] l1_req_id;
  wire [CORES*ACC_W-1:0] l1_req_acc;
  wire [CORES-1:0] l1_req_tx;
  wire [CORES*CTX_W-1:0] l1_req_ctx;
  wire [CORES-1:0] l1_rsp_valid;
  wire [CORES*MISS_IDS-1:0] l1_rsp_ids;
  wire [CORES*L1E_W-1:0] l1_rsp_entry;
  wire [CORES*FLT_W-1:0] l1_rsp_fault;
  wire [CORES*GPA_W-1:0] l1_rsp_gpa;
  wire [CORES-1:0] l1_rsp_gpa_imp;
  wire [CORES-1:0] l1_rsp_deferred;
  wire [CORES-1:0] l1_rsp_aborted;

  // Miss queue and walker pool
  wire [MQ_ENTRIES-1:0] mq_wait;
  wire [MQ_ENTRIES*CORE_W-1:0] mq_core;
  wire [MQ_ENTRIES*PART_W-1:0] mq_part;
  wire walk_start_valid;
  wire [MQ_W-1:0] walk_start_mq;
  wire [VPN_W-1:0] mq_rd_vpn;
  wire [CTX_W-1:0] mq_rd_ctx;
  wire [2:0] mq_rd_accmask;
  wire mq_rd_tx;
  wire [CORE_W-1:0] mq_rd_core;
  wire [MQ_ENTRIES-1:0] walk_requeue;
  wire walk_done_valid;
  wire walk_done_ready;
  wire [MQ_W-1:0] walk_done_mq;
  wire [L1E_W-1:0] walk_done_entry;
  wire [FLT_W-1:0] walk_done_fault;
  wire [GPA_W-1:0] walk_done_gpa;
  wire walk_done_gpa_imp;
  wire walk_done_fill;
  wire walk_done_deferred;
  wire walk_done_aborted;

  // Walker reads through the memory port
  wire wk_req_valid;
  wire wk_req_ready;
  wire [PA_W-1:0] wk_req_addr;
  wire [CORE_W-1:0] wk_req_core;
  wire [7:0] wk_req_id;
  wire wk_rsp_valid;
  wire [7:0] wk_rsp_id;
  wire [BEAT_W-1:0] wk_rsp_data;
  wire wk_rsp_beat;
  wire wk_rsp_err;

  // Shootdown broadcast, idle until the shootdown unit exists
  wire inv_valid = 1'b0;
  wire [SDC_W-1:0] inv_cmd = {SDC_W{1'b0}};
  wire [SD_TAG_W-1:0] inv_tag = {SD_TAG_W{1'b0}};
  wire [CORES-1:0] l1_inv_done;
  wire [CORES*SD_TAG_W-1:0] l1_inv_done_tag;
  wire l2_inv_done;
  wire [SD_TAG_W-1:0] l2_inv_done_tag;
  wire walk_inv_done;
  wire [SD_TAG_W-1:0] walk_inv_done_tag;

  // Transaction control toward the TLBs, idle until the transaction units exist
  wire [CORES-1:0] tx_active = {CORES{1'b0}};
  wire [CORES-1:0] tx_hold = {CORES{1'b0}};
  wire [CORES-1:0] tx_commit = {CORES{1'b0}};
  wire [CORES-1:0] tx_abort = {CORES{1'b0}};
  wire [CORES-1:0] l1_abort_req;
  wire [CORES*ABR_W-1:0] l1_abort_reason;

  // Per-core L1 TLBs
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      skh_l1tlb #(
          .CORE_ID(core)
      ) u_l1tlb (
          .clk(clk),
          .rst_n(top_rst_n),
          .itlb_req_valid_i(itlb_req_valid_i[core]),
          .itlb_req_ready_o(itlb_req_ready_o[core]),
          .itlb_req_vaddr_i(itlb_req_vaddr_i[core*VA_W+:VA_W]),
          .itlb_req_tx_i(itlb_req_tx_i[core]),
          .itlb_req_tag_i(itlb_req_tag_i[core*TAG_W+:TAG_W]),
          .itlb_rsp_valid_o(itlb_rsp_valid_o[core]),
          .itlb_rsp_tag_o(itlb_rsp_tag_o[core*TAG_W+:TAG_W]),
          .itlb_rsp_paddr_o(itlb_rsp_paddr_o[core*PA_W+:PA_W]),
          .itlb_rsp_fault_o(itlb_rsp_fault_o[core*FLT_W+:FLT_W]),
          .itlb_rsp_gpa_o(itlb_rsp_gpa_o[core*GPA_W+:GPA_W]),
          .itlb_rsp_aborted_o(itlb_rsp_aborted_o[core]),
          .dtlb_req_valid_i(dtlb_req_valid_i[core*2+:2]),
          .dtlb_req_ready_o(dtlb_req_ready_o[core*2+:2]),
          .dtlb_req_vaddr_i(dtlb_req_vaddr_i[core*2*VA_W+:2*VA_W]),
          .dtlb_req_store_i(dtlb_req_store_i[core*2+:2]),
          .dtlb_req_tx_i(dtlb_req_tx_i[core*2+:2]),
          .dtlb_req_tag_i(dtlb_req_tag_i[core*2*TAG_W+:2*TAG_W]),
          .dtlb_rsp_valid_o(dtlb_rsp_valid_o[core*2+:2]),
          .dtlb_rsp_tag_o(dtlb_rsp_tag_o[core*2*TAG_W+:2*TAG_W]),
          .dtlb_rsp_paddr_o(dtlb_rsp_paddr_o[core*2*PA_W+:2*PA_W]),
          .dtlb_rsp_fault_o(dtlb_rsp_fault_o[core*2*FLT_W+:2*FLT_W]),
          .dtlb_rsp_gpa_o(dtlb_rsp_gpa_o[core*2*GPA_W+:2*GPA_W]),
          .dtlb_rsp_aborted_o(dtlb_rsp_aborted_o[core*2+:2]),
          .ctx_i(ctx_i[core*CTX_W+:CTX_W]),
          .l2_req_valid_o(l1_req_valid[core]),
          .l2_req_ready_i(l1_req_ready[core]),
          .l2_req_vpn_o(l1_req_vpn[core*VPN_W+:VPN_W]),
          .l2_req_id_o(l1_req_id[core*MISS_ID_W+:MISS_ID_W]),
          .l2_req_acc_o(l1_req_acc[core*ACC_W+:ACC_W]),
          .l2_req_tx_o(l1_req_tx[core]),
          .l2_req_ctx_o(l1_req_ctx[core*CTX_W+:CTX_W]),
          .l2_rsp_valid_i(l1_rsp_valid[core]),
          .l2_rsp_ids_i(l1_rsp_ids[core*MISS_IDS+:MISS_IDS]),
          .l2_rsp_entry_i(l1_rsp_entry[core*L1E_W+:L1E_W]),
          .l2_rsp_fault_i(l1_rsp_fault[core*FLT_W+:FLT_W]),
          .l2_rsp_gpa_i(l1_rsp_gpa[core*GPA_W+:GPA_W]),
          .l2_rsp_gpa_imp_i(l1_rsp_gpa_imp[core]),
          .l2_rsp_deferred_i(l1_rsp_deferred[core]),
          .l2_rsp_aborted_i(l1_rsp_aborted[core]),
          .inv_valid_i(inv_valid),
          .inv_cmd_i(inv_cmd),
          .inv_tag_i(inv_tag),
          .inv_done_o(l1_inv_done[core]),
          .inv_done_tag_o(l1_inv_done_tag[core*SD_TAG_W+:SD_TAG_W]),
          .tx_active_i(tx_active[core]),
          .tx_hold_i(tx_hold[core]),
          .tx_commit_i(tx_commit[core]),
          .tx_abort_i(tx_abort[core]),
          .tx_abort_req_o(l1_abort_req[core]),
          .tx_abort_reason_o(l1_abort_reason[core*ABR_W+:ABR_W])
      );
    end
  endgenerate

  // Shared L2 TLB and miss queue
  skh_l2tlb #(
      .CORES(CORES),
      .L2TLB_ENTRIES(L2TLB_ENTRIES)
  ) u_l2tlb (
      .clk(clk),
      .rst_n(top_rst_n),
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
      .mq_wait_o(mq_wait),
      .mq_core_o(mq_core),
      .mq_part_o(mq_part),
      .walk_start_valid_i(walk_start_valid),
      .walk_start_mq_i(walk_start_mq),
      .mq_rd_vpn_o(mq_rd_vpn),
      .mq_rd_ctx_o(mq_rd_ctx),
      .mq_rd_accmask_o(mq_rd_accmask),
      .mq_rd_tx_o(mq_rd_tx),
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
      .inv_valid_i(inv_valid),
      .inv_cmd_i(inv_cmd),
      .inv_tag_i(inv_tag),
      .inv_done_o(l2_inv_done),
      .inv_done_tag_o(l2_inv_done_tag),
      .tx_abort_i(tx_abort),
      .cfg_i(cfg_bundle)
  );

  // Walker pool
  skh_walk #(
      .CORES(CORES),
      .WALKERS(WALKERS)
  ) u_walk (
      .clk(clk),
      .rst_n(top_rst_n),
      .mq_wait_i(mq_wait),
      .mq_core_i(mq_core),
      .mq_part_i(mq_part),
      .walk_start_valid_o(walk_start_valid),
      .walk_start_mq_o(walk_start_mq),
      .mq_rd_vpn_i(mq_rd_vpn),
      .mq_rd_ctx_i(mq_rd_ctx),
      .mq_rd_accmask_i(mq_rd_accmask),
      .mq_rd_tx_i(mq_rd_tx),
      .mq_rd_core_i(mq_rd_core),
      .walk_requeue_o(walk_requeue),
      .walk_done_valid_o(walk_done_valid),
      .walk_done_ready_i(walk_done_ready),
      .walk_done_mq_o(walk_done_mq),
      .walk_done_entry_o(walk_done_entry),
      .walk_done_fault_o(walk_done_fault),
      .walk_done_gpa_o(walk_done_gpa),
      .walk_done_gpa_imp_o(walk_done_gpa_imp),
      .walk_done_fill_o(walk_done_fill),
      .walk_done_deferred_o(walk_done_deferred),
      .walk_done_aborted_o(walk_done_aborted),
      .mem_req_valid_o(wk_req_valid),
      .mem_req_ready_i(wk_req_ready),
      .mem_req_addr_o(wk_req_addr),
      .mem_req_core_o(wk_req_core),
      .mem_req_id_o(wk_req_id),
      .mem_rsp_valid_i(wk_rsp_valid),
      .mem_rsp_id_i(wk_rsp_id),
      .mem_rsp_data_i(wk_rsp_data),
      .mem_rsp_beat_i(wk_rsp_beat),
      .mem_rsp_err_i(wk_rsp_err),
      .inv_valid_i(inv_valid),
      .inv_cmd_i(inv_cmd),
      .inv_tag_i(inv_tag),
      .inv_done_o(walk_inv_done),
      .inv_done_tag_o(walk_inv_done_tag),
      .tx_abort_i(tx_abort),
      .cfg_i(cfg_bundle)
  );

  // Memory port and snoop fan-out
  wire snp_fan_valid;
  wire [SNPOP_W-1:0] snp_fan_op;
  wire [LINE_W-1:0] snp_fan_line;
  wire [AGENT_W-1:0] snp_fan_src;
  wire snp_res_valid;
  wire snp_res_retry;

  skh_mport #(
      .CORES(CORES)
  ) u_mport (
      .clk(clk),
      .rst_n(top_rst_n),
      .req_valid_o(req_valid_o),
      .req_credit_i(req_credit_i),
      .req_op_o(req_op_o),
      .req_addr_o(req_addr_o),
      .req_src_o(req_src_o),
      .req_txid_o(req_txid_o),
      .wdat_valid_o(wdat_valid_o),
      .wdat_credit_i(wdat_credit_i),
      .wdat_data_o(wdat_data_o),
      .wdat_be_o(wdat_be_o),
      .wdat_last_o(wdat_last_o),
      .rsp_valid_i(rsp_valid_i),
      .rsp_op_i(rsp_op_i),
      .rsp_txid_i(rsp_txid_i),
      .rsp_data_i(rsp_data_i),
      .rsp_beat_i(rsp_beat_i),
      .rsp_err_i(rsp_err_i),
      .snp_valid_i(snp_valid_i),
      .snp_credit_o(snp_credit_o),
      .snp_op_i(snp_op_i),
      .snp_line_i(snp_line_i),
      .snp_src_i(snp_src_i),
      .snp_id_i(snp_id_i),
      .srsp_valid_o(srsp_valid_o),
      .srsp_id_o(srsp_id_o),
      .srsp_resp_o(srsp_resp_o),
      .srsp_data_o(srsp_data_o),
      .srsp_beat_o(srsp_beat_o),
      .link_active_o(link_active_o),
      .wk_req_valid_i(wk_req_valid),
      .wk_req_ready_o(wk_req_ready),
      .wk_req_addr_i(wk_req_addr),
      .wk_req_core_i(wk_req_core),
      .wk_req_id_i(wk_req_id),
      .wk_rsp_valid_o(wk_rsp_valid),
      .wk_rsp_id_o(wk_rsp_id),
      .wk_rsp_data_o(wk_rsp_data),
      .wk_rsp_beat_o(wk_rsp_beat),
      .wk_rsp_err_o(wk_rsp_err),
      .ad_req_valid_i(1'b0),
      .ad_req_ready_o(),
      .ad_req_addr_i({PA_W{1'b0}}),
      .ad_req_core_i({CORE_W{1'b0}}),
      .ad_req_id_i(8'd0),
      .ad_req_cmp_i(64'd0),
      .ad_req_new_i(64'd0),
      .ad_rsp_valid_o(),
      .ad_rsp_id_o(),
      .ad_rsp_old_o(),
      .ad_rsp_err_o(),
      .tx_req_valid_i({CORES{1'b0}}),
      .tx_req_ready_o(),
      .tx_req_op_i({CORES*REQOP_W{1'b0}}),
      .tx_req_line_i({CORES*LINE_W{1'b0}}),
      .tx_req_id_i({CORES*8{1'b0}}),
      .tx_wdat_valid_i({CORES{1'b0}}),
      .tx_wdat_ready_o(),
      .tx_wdat_data_i({CORES*BEAT_W{1'b0}}),
      .tx_rsp_valid_o(),
      .tx_rsp_op_o(),
      .tx_rsp_id_o(),
      .tx_rsp_data_o(),
      .tx_rsp_beat_o(),
      .tx_rsp_err_o(),
      .snp_fan_valid_o(snp_fan_valid),
      .snp_fan_ready_i({CORES{1'b1}}),
      .snp_fan_op_o(snp_fan_op),
      .snp_fan_line_o(snp_fan_line),
      .snp_fan_src_o(snp_fan_src),
      .snp_vrd_valid_i({CORES{snp_fan_valid}}),
      .snp_vrd_i({CORES*VRD_W{1'b0}}),
      .snp_res_valid_o(snp_res_valid),
      .snp_res_retry_o(snp_res_retry),
      .snp_data_valid_i({CORES{1'b0}}),
      .snp_data_i({CORES*BEAT_W{1'b0}}),
      .cfg_i(cfg_bundle)
  );

  // Port groups of units not built yet
  assign txop_ready_o = {CORES{1'b0}};
  assign txop_rsp_valid_o = {CORES{1'b0}};
  assign txop_rsp_status_o = {CORES*TXST_W{1'b0}};
  assign txop_rsp_depth_o = {CORES*DEPTH_W{1'b0}};
  assign txab_valid_o = {CORES{1'b0}};
  assign txab_reason_o = {CORES*ABR_W{1'b0}};
  assign txab_code_o = {CORES*CODE_W{1'b0}};
  assign txab_retry_o = {CORES{1'b0}};
  assign txab_token_o = {CORES{1'b0}};
  assign txa_req_ready_o = {2 * CORES{1'b0}};
  assign txa_rsp_valid_o = {2 * CORES{1'b0}};
  assign txa_rsp_tag_o = {2 * CORES * TXA_TAG_W{1'b0}};
  assign txa_rsp_status_o = {2 * CORES * TXR_W{1'b0}};
  assign txa_rsp_rdata_o = {2 * CORES * 64{1'b0}};
  assign sd_req_ready_o = {CORES{1'b0}};
  assign sd_ack_valid_o = {CORES{1'b0}};
  assign sd_ack_err_o = {CORES{1'b0}};

  // Register block not built yet: every access ends with an error
  assign prdata_o = {APB_DATA_W{1'b0}};
  assign pready_o = top_rst_n;
  assign pslverr_o = psel_i & penable_i & top_rst_n;
  assign irq_o = 1'b0;

endmodule
