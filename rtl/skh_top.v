// Skomer-HTM top level
// Wires the per-core L1 TLBs and transaction units to the shared L2 TLB, the
// walker pool, the shootdown and token units, the register block and the
// memory port. The memory port's A/D group is tied off until A/D updating is
// built.
module skh_top #(
    parameter CORES = 8,
    parameter L2TLB_ENTRIES = 2048,
    parameter WALKERS = 6
) (
    clk,
    rst_n,
    itlb_req_valid_i,
    itlb_req_ready_o,
    itlb_req_vaddr_i,
    itlb_req_tx_i,
    itlb_req_tag_i,
    itlb_rsp_valid_o,
    itlb_rsp_tag_o,
    itlb_rsp_paddr_o,
    itlb_rsp_fault_o,
    itlb_rsp_gpa_o,
    itlb_rsp_aborted_o,
    dtlb_req_valid_i,
    dtlb_req_ready_o,
    dtlb_req_vaddr_i,
    dtlb_req_store_i,
    dtlb_req_tx_i,
    dtlb_req_tag_i,
    dtlb_rsp_valid_o,
    dtlb_rsp_tag_o,
    dtlb_rsp_paddr_o,
    dtlb_rsp_fault_o,
    dtlb_rsp_gpa_o,
    dtlb_rsp_aborted_o,
    ctx_i,
    txop_valid_i,
    txop_ready_o,
    txop_op_i,
    txop_code_i,
    txop_rsp_valid_o,
    txop_rsp_status_o,
    txop_rsp_depth_o,
    txab_valid_o,
    txab_reason_o,
    txab_code_o,
    txab_retry_o,
    txab_token_o,
    txa_req_valid_i,
    txa_req_ready_o,
    txa_req_store_i,
    txa_req_addr_i,
    txa_req_size_i,
    txa_req_wdata_i,
    txa_req_mask_i,
    txa_req_tag_i,
    txa_rsp_valid_o,
    txa_rsp_tag_o,
    txa_rsp_status_o,
    txa_rsp_rdata_o,
    sd_req_valid_i,
    sd_req_ready_o,
    sd_req_type_i,
    sd_req_virt_i,
    sd_req_vmid_i,
    sd_req_asid_i,
    sd_req_addr_i,
    sd_ack_valid_o,
    sd_ack_err_o,
    req_valid_o,
    req_credit_i,
    req_op_o,
    req_addr_o,
    req_src_o,
    req_txid_o,
    wdat_valid_o,
    wdat_credit_i,
    wdat_data_o,
    wdat_be_o,
    wdat_last_o,
    rsp_valid_i,
    rsp_op_i,
    rsp_txid_i,
    rsp_data_i,
    rsp_beat_i,
    rsp_err_i,
    snp_valid_i,
    snp_credit_o,
    snp_op_i,
    snp_line_i,
    snp_src_i,
    snp_id_i,
    srsp_valid_o,
    srsp_id_o,
    srsp_resp_o,
    srsp_data_o,
    srsp_beat_o,
    link_active_o,
    psel_i,
    penable_i,
    pwrite_i,
    paddr_i,
    pwdata_i,
    pstrb_i,
    pprot_i,
    prdata_o,
    pready_o,
    pslverr_o,
    irq_o
);

  `include "skh_defs.vh"

  input wire clk;
  input wire rst_n;

  // ITLB lookups, one lane per core
  input wire [CORES-1:0] itlb_req_valid_i;
  output wire [CORES-1:0] itlb_req_ready_o;
  input wire [CORES*VA_W-1:0] itlb_req_vaddr_i;
  input wire [CORES-1:0] itlb_req_tx_i;
  input wire [CORES*TAG_W-1:0] itlb_req_tag_i;
  output wire [CORES-1:0] itlb_rsp_valid_o;
  output wire [CORES*TAG_W-1:0] itlb_rsp_tag_o;
  output wire [CORES*PA_W-1:0] itlb_rsp_paddr_o;
  output wire [CORES*FLT_W-1:0] itlb_rsp_fault_o;
  output wire [CORES*GPA_W-1:0] itlb_rsp_gpa_o;
  output wire [CORES-1:0] itlb_rsp_aborted_o;

  // DTLB lookups, two lanes per core, lane l of core c at index 2*c+l
  input wire [2*CORES-1:0] dtlb_req_valid_i;
  output wire [2*CORES-1:0] dtlb_req_ready_o;
  input wire [2*CORES*VA_W-1:0] dtlb_req_vaddr_i;
  input wire [2*CORES-1:0] dtlb_req_store_i;
  input wire [2*CORES-1:0] dtlb_req_tx_i;
  input wire [2*CORES*TAG_W-1:0] dtlb_req_tag_i;
  output wire [2*CORES-1:0] dtlb_rsp_valid_o;
  output wire [2*CORES*TAG_W-1:0] dtlb_rsp_tag_o;
  output wire [2*CORES*PA_W-1:0] dtlb_rsp_paddr_o;
  output wire [2*CORES*FLT_W-1:0] dtlb_rsp_fault_o;
  output wire [2*CORES*GPA_W-1:0] dtlb_rsp_gpa_o;
  output wire [2*CORES-1:0] dtlb_rsp_aborted_o;

  // Translation context
  input wire [CORES*CTX_W-1:0] ctx_i;

  // Transaction operations
  input wire [CORES-1:0] txop_valid_i;
  output wire [CORES-1:0] txop_ready_o;
  input wire [CORES*TXOP_W-1:0] txop_op_i;
  input wire [CORES*CODE_W-1:0] txop_code_i;
  output wire [CORES-1:0] txop_rsp_valid_o;
  output wire [CORES*TXST_W-1:0] txop_rsp_status_o;
  output wire [CORES*DEPTH_W-1:0] txop_rsp_depth_o;

  // Transaction abort events
  output wire [CORES-1:0] txab_valid_o;
  output wire [CORES*ABR_W-1:0] txab_reason_o;
  output wire [CORES*CODE_W-1:0] txab_code_o;
  output wire [CORES-1:0] txab_retry_o;
  output wire [CORES-1:0] txab_token_o;

  // Transactional accesses, two lanes per core
  input wire [2*CORES-1:0] txa_req_valid_i;
  output wire [2*CORES-1:0] txa_req_ready_o;
  input wire [2*CORES-1:0] txa_req_store_i;
  input wire [2*CORES*PA_W-1:0] txa_req_addr_i;
  input wire [2*CORES*TXA_SIZE_W-1:0] txa_req_size_i;
  input wire [2*CORES*TXA_DATA_W-1:0] txa_req_wdata_i;
  input wire [2*CORES*TXA_MASK_W-1:0] txa_req_mask_i;
  input wire [2*CORES*TXA_TAG_W-1:0] txa_req_tag_i;
  output wire [2*CORES-1:0] txa_rsp_valid_o;
  output wire [2*CORES*TXA_TAG_W-1:0] txa_rsp_tag_o;
  output wire [2*CORES*TXR_W-1:0] txa_rsp_status_o;
  output wire [2*CORES*TXA_DATA_W-1:0] txa_rsp_rdata_o;

  // Shootdown commands
  input wire [CORES-1:0] sd_req_valid_i;
  output wire [CORES-1:0] sd_req_ready_o;
  input wire [CORES*SDT_W-1:0] sd_req_type_i;
  input wire [CORES-1:0] sd_req_virt_i;
  input wire [CORES*VMID_W-1:0] sd_req_vmid_i;
  input wire [CORES*ASID_W-1:0] sd_req_asid_i;
  input wire [CORES*VA_W-1:0] sd_req_addr_i;
  output wire [CORES-1:0] sd_ack_valid_o;
  output wire [CORES-1:0] sd_ack_err_o;

  // Cluster REQ
  output wire req_valid_o;
  input wire req_credit_i;
  output wire [REQOP_W-1:0] req_op_o;
  output wire [PA_W-1:0] req_addr_o;
  output wire [AGENT_W-1:0] req_src_o;
  output wire [REQ_ID_W-1:0] req_txid_o;

  // Cluster WDAT
  output wire wdat_valid_o;
  input wire wdat_credit_i;
  output wire [BEAT_W-1:0] wdat_data_o;
  output wire [BE_W-1:0] wdat_be_o;
  output wire wdat_last_o;

  // Cluster RSP
  input wire rsp_valid_i;
  input wire [RSPOP_W-1:0] rsp_op_i;
  input wire [REQ_ID_W-1:0] rsp_txid_i;
  input wire [BEAT_W-1:0] rsp_data_i;
  input wire rsp_beat_i;
  input wire rsp_err_i;

  // Cluster SNP
  input wire snp_valid_i;
  output wire snp_credit_o;
  input wire [SNPOP_W-1:0] snp_op_i;
  input wire [LINE_W-1:0] snp_line_i;
  input wire [AGENT_W-1:0] snp_src_i;
  input wire [SNP_ID_W-1:0] snp_id_i;

  // Cluster SRSP
  output wire srsp_valid_o;
  output wire [SNP_ID_W-1:0] srsp_id_o;
  output wire [SRSP_W-1:0] srsp_resp_o;
  output wire [BEAT_W-1:0] srsp_data_o;
  output wire srsp_beat_o;

  output wire link_active_o;

  // APB
  input wire psel_i;
  input wire penable_i;
  input wire pwrite_i;
  input wire [APB_ADDR_W-1:0] paddr_i;
  input wire [APB_DATA_W-1:0] pwdata_i;
  input wire [APB_STRB_W-1:0] pstrb_i;
  input wire [APB_PROT_W-1:0] pprot_i;
  output wire [APB_DATA_W-1:0] prdata_o;
  output wire pready_o;
  output wire pslverr_o;

  output wire irq_o;

  genvar core;

  // Reset
  wire top_rst_n;

  skh_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_i(rst_n),
      .rst_n_o(top_rst_n)
  );

  // Configuration from the register block, and its error and walker inputs
  wire [CFG_W-1:0] cfg_bundle;
  wire mp_err_valid;
  wire [ERRK_W-1:0] mp_err_kind;
  wire [CORE_W-1:0] mp_err_core;
  wire [PA_W-1:0] mp_err_addr;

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
  wire [CORES*ADF_W-1:0] l1_rsp_ad_fault;
  wire [CORES*GPA_W-1:0] l1_rsp_ad_gpa;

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
  wire mq_rd_dead;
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
  wire [ADF_W-1:0] walk_done_ad_fault;
  wire [GPA_W-1:0] walk_done_ad_gpa;
  wire [WALKERS-1:0] walk_busy;
  wire [WALKERS*CORE_W-1:0] walk_core;

  // Walker reads through the memory port
  wire wk_req_valid;
  wire wk_req_ready;
  wire [PA_W-1:0] wk_req_addr;
  wire [CORE_W-1:0] wk_req_core;
  wire [PORT_ID_W-1:0] wk_req_id;
  wire wk_rsp_valid;
  wire [PORT_ID_W-1:0] wk_rsp_id;
  wire [BEAT_W-1:0] wk_rsp_data;
  wire wk_rsp_beat;
  wire wk_rsp_err;

  // A/D updates: walker pool, memory port, controllers and sets
  wire ad_req_valid;
  wire ad_req_ready;
  wire ad_req_log;
  wire [WK_W-1:0] ad_req_walker;
  wire [CORE_W-1:0] ad_req_core;
  wire [PA_W-1:0] ad_req_addr;
  wire [PTE_VALUE_W-1:0] ad_req_old;
  wire [PTE_VALUE_W-1:0] ad_req_new;
  wire ad_rsp_valid;
  wire [WK_W-1:0] ad_rsp_walker;
  wire [ADS_W-1:0] ad_rsp_status;
  wire [WALKERS-1:0] ad_walk_drop;
  wire [WALKERS-1:0] ad_walk_start;
  wire ad_mp_req_valid;
  wire ad_mp_req_ready;
  wire [PA_W-1:0] ad_mp_req_addr;
  wire [CORE_W-1:0] ad_mp_req_core;
  wire [PORT_ID_W-1:0] ad_mp_req_id;
  wire [PTE_VALUE_W-1:0] ad_mp_req_cmp;
  wire [PTE_VALUE_W-1:0] ad_mp_req_new;
  wire ad_mp_rsp_valid;
  wire [PORT_ID_W-1:0] ad_mp_rsp_id;
  wire [PTE_VALUE_W-1:0] ad_mp_rsp_old;
  wire ad_mp_rsp_err;
  wire [CORES-1:0] ad_apply;
  wire [CORES-1:0] ad_applied;
  wire [CORES-1:0] ad_abort_req;
  wire [CORES*ABR_W-1:0] ad_abort_reason;
  wire [CORES-1:0] ad_ts_valid;
  wire [CORES-1:0] ad_ts_ready;
  wire [CORES*PA_W-1:0] ad_ts_addr;
  wire [CORES*PTE_VALUE_W-1:0] ad_ts_cmp;
  wire [CORES*PTE_VALUE_W-1:0] ad_ts_new;
  wire [CORES-1:0] ad_set_hold;

  // Shootdown broadcast
  wire inv_valid;
  wire [SDC_W-1:0] inv_cmd;
  wire [SD_TAG_W-1:0] inv_tag;
  wire [CORES-1:0] l1_inv_done;
  wire [CORES*SD_TAG_W-1:0] l1_inv_done_tag;
  wire l2_inv_done;
  wire [SD_TAG_W-1:0] l2_inv_done_tag;
  wire walk_inv_done;
  wire [SD_TAG_W-1:0] walk_inv_done_tag;

  // Transaction control toward the TLBs
  wire [CORES-1:0] tx_active;
  wire [CORES-1:0] tx_susp;
  wire [CORES-1:0] tx_hold;
  wire [CORES-1:0] tx_commit;
  wire [CORES-1:0] tx_abort;
  wire [CORES-1:0] l1_abort_req;
  wire [CORES*ABR_W-1:0] l1_abort_reason;

  // Transaction controller to transaction set
  wire [CORES-1:0] ts_active;
  wire [CORES-1:0] ts_susp;
  wire [CORES-1:0] ts_abort;
  wire [CORES-1:0] ts_hold;
  wire [CORES-1:0] ts_commit;
  wire [CORES-1:0] ts_holder;
  wire [CORES-1:0] ts_owned;
  wire [CORES-1:0] ts_vrd_pending;
  wire [CORES-1:0] ts_abort_req;
  wire [CORES*ABR_W-1:0] ts_abort_reason;
  wire [CORES-1:0] ts_clear_done;

  // Transaction sets to the memory port
  wire [CORES-1:0] ts_req_valid;
  wire [CORES-1:0] ts_req_ready;
  wire [CORES*REQOP_W-1:0] ts_req_op;
  wire [CORES*LINE_W-1:0] ts_req_line;
  wire [CORES*PORT_ID_W-1:0] ts_req_id;
  wire [CORES-1:0] ts_wdat_valid;
  wire [CORES-1:0] ts_wdat_ready;
  wire [CORES*BEAT_W-1:0] ts_wdat_data;
  wire [CORES-1:0] ts_rsp_valid;
  wire [CORES*RSPOP_W-1:0] ts_rsp_op;
  wire [CORES*PORT_ID_W-1:0] ts_rsp_id;
  wire [CORES*BEAT_W-1:0] ts_rsp_data;
  wire [CORES-1:0] ts_rsp_beat;
  wire [CORES-1:0] ts_rsp_err;

  // Snoop fan-out and verdicts
  wire snp_fan_valid;
  wire [SNPOP_W-1:0] snp_fan_op;
  wire [LINE_W-1:0] snp_fan_line;
  wire [AGENT_W-1:0] snp_fan_src;
  wire [CORES-1:0] snp_vrd_valid;
  wire [CORES*VRD_W-1:0] snp_vrd;
  wire snp_res_valid;
  wire snp_res_retry;
  wire [LINE_W-1:0] snp_res_line;
  wire [AGENT_W-1:0] snp_res_src;
  wire [CORES-1:0] snp_data_valid;
  wire [CORES*BEAT_W-1:0] snp_data;

  // Serialization token
  wire [CORES-1:0] tok_req;
  wire [CORES-1:0] tok_release;
  wire [CORES-1:0] tok_grant;
  wire [CORES-1:0] tok_withdraw;
  wire [CORES-1:0] tok_retry_ok;
  wire [CORES-1:0] tok_retry_take;
  wire [CORES*LINE_W-1:0] tok_snp_line;
  wire [CORES*AGENT_W-1:0] tok_snp_src;
  wire tok_held;
  wire [CORE_W-1:0] tok_holder;
  wire [CFG_TOK_THR_W-1:0] tok_threshold = cfg_bundle[CFG_TOK_THR_LSB+:CFG_TOK_THR_W];
  wire [CFG_SNP_LIM_W-1:0] tok_snoop_limit = cfg_bundle[CFG_SNP_LIM_LSB+:CFG_SNP_LIM_W];
  wire [CFG_GRANT_TO_W-1:0] tok_grant_timeout = cfg_bundle[CFG_GRANT_TO_LSB+:CFG_GRANT_TO_W];

  skh_fair #(
      .CORES(CORES)
  ) u_fair (
      .clk(clk),
      .rst_n(top_rst_n),
      .tok_req_i(tok_req),
      .tok_release_i(tok_release),
      .tok_holder_i(ts_holder),
      .tok_grant_o(tok_grant),
      .tok_withdraw_o(tok_withdraw),
      .snp_line_i(tok_snp_line),
      .snp_src_i(tok_snp_src),
      .snp_retry_take_i(tok_retry_take),
      .snp_retry_ok_o(tok_retry_ok),
      .snp_res_valid_i(snp_res_valid),
      .snp_res_retry_i(snp_res_retry),
      .snp_res_line_i(snp_res_line),
      .snp_res_src_i(snp_res_src),
      .cfg_snp_lim_i(tok_snoop_limit),
      .cfg_grant_to_i(tok_grant_timeout),
      .tok_held_o(tok_held),
      .tok_holder_o(tok_holder)
  );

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
          .l2_rsp_ad_fault_i(l1_rsp_ad_fault[core*ADF_W+:ADF_W]),
          .l2_rsp_ad_gpa_i(l1_rsp_ad_gpa[core*GPA_W+:GPA_W]),
          .inv_valid_i(inv_valid),
          .inv_cmd_i(inv_cmd),
          .inv_tag_i(inv_tag),
          .inv_done_o(l1_inv_done[core]),
          .inv_done_tag_o(l1_inv_done_tag[core*SD_TAG_W+:SD_TAG_W]),
          .tx_active_i(tx_active[core]),
          .tx_susp_i(tx_susp[core]),
          .tx_hold_i(tx_hold[core]),
          .tx_commit_i(tx_commit[core]),
          .tx_abort_i(tx_abort[core]),
          .tx_abort_req_o(l1_abort_req[core]),
          .tx_abort_reason_o(l1_abort_reason[core*ABR_W+:ABR_W]),
          .cfg_gpf_susp_i(cfg_bundle[CFG_GPF_SUSP])
      );

      skh_txctl #(
          .CORE_ID(core)
      ) u_txctl (
          .clk(clk),
          .rst_n(top_rst_n),
          .txop_valid_i(txop_valid_i[core]),
          .txop_ready_o(txop_ready_o[core]),
          .txop_op_i(txop_op_i[core*TXOP_W+:TXOP_W]),
          .txop_code_i(txop_code_i[core*CODE_W+:CODE_W]),
          .txop_rsp_valid_o(txop_rsp_valid_o[core]),
          .txop_rsp_status_o(txop_rsp_status_o[core*TXST_W+:TXST_W]),
          .txop_rsp_depth_o(txop_rsp_depth_o[core*DEPTH_W+:DEPTH_W]),
          .ctx_v_i(ctx_i[core*CTX_W+CTX_VIRT]),
          .ctx_vmid_i(ctx_i[core*CTX_W+CTX_HGATP_LSB+ATP_VMID_LSB+:VMID_W]),
          .txab_valid_o(txab_valid_o[core]),
          .txab_reason_o(txab_reason_o[core*ABR_W+:ABR_W]),
          .txab_code_o(txab_code_o[core*CODE_W+:CODE_W]),
          .txab_retry_o(txab_retry_o[core]),
          .txab_token_o(txab_token_o[core]),
          .l1_active_o(tx_active[core]),
          .l1_susp_o(tx_susp[core]),
          .l1_hold_o(tx_hold[core]),
          .l1_commit_o(tx_commit[core]),
          .l1_abort_o(tx_abort[core]),
          .l1_abort_req_i(l1_abort_req[core]),
          .l1_abort_reason_i(l1_abort_reason[core*ABR_W+:ABR_W]),
          .ts_active_o(ts_active[core]),
          .ts_susp_o(ts_susp[core]),
          .ts_abort_o(ts_abort[core]),
          .ts_hold_o(ts_hold[core]),
          .ts_commit_o(ts_commit[core]),
          .ts_holder_o(ts_holder[core]),
          .ts_owned_i(ts_owned[core]),
          .ts_vrd_pending_i(ts_vrd_pending[core]),
          .ts_abort_req_i(ts_abort_req[core]),
          .ts_abort_reason_i(ts_abort_reason[core*ABR_W+:ABR_W]),
          .ts_clear_done_i(ts_clear_done[core]),
          .ad_apply_o(ad_apply[core]),
          .ad_applied_i(ad_applied[core]),
          .ad_abort_req_i(ad_abort_req[core]),
          .ad_abort_reason_i(ad_abort_reason[core*ABR_W+:ABR_W]),
          .tok_req_o(tok_req[core]),
          .tok_grant_i(tok_grant[core]),
          .tok_withdraw_i(tok_withdraw[core]),
          .tok_release_o(tok_release[core]),
          .cfg_tok_thr_i(tok_threshold)
      );

      skh_txset #(
          .CORE_ID(core)
      ) u_txset (
          .clk(clk),
          .rst_n(top_rst_n),
          .txa_req_valid_i(txa_req_valid_i[core*2+:2]),
          .txa_req_ready_o(txa_req_ready_o[core*2+:2]),
          .txa_req_store_i(txa_req_store_i[core*2+:2]),
          .txa_req_addr_i(txa_req_addr_i[core*2*PA_W+:2*PA_W]),
          .txa_req_size_i(txa_req_size_i[core*2*TXA_SIZE_W+:2*TXA_SIZE_W]),
          .txa_req_wdata_i(txa_req_wdata_i[core*2*TXA_DATA_W+:2*TXA_DATA_W]),
          .txa_req_mask_i(txa_req_mask_i[core*2*TXA_MASK_W+:2*TXA_MASK_W]),
          .txa_req_tag_i(txa_req_tag_i[core*2*TXA_TAG_W+:2*TXA_TAG_W]),
          .txa_rsp_valid_o(txa_rsp_valid_o[core*2+:2]),
          .txa_rsp_tag_o(txa_rsp_tag_o[core*2*TXA_TAG_W+:2*TXA_TAG_W]),
          .txa_rsp_status_o(txa_rsp_status_o[core*2*TXR_W+:2*TXR_W]),
          .txa_rsp_rdata_o(txa_rsp_rdata_o[core*2*TXA_DATA_W+:2*TXA_DATA_W]),
          .ctl_active_i(ts_active[core]),
          .ctl_susp_i(ts_susp[core]),
          .ctl_abort_i(ts_abort[core]),
          .ctl_hold_i(ts_hold[core]),
          .ctl_commit_i(ts_commit[core]),
          .ctl_holder_i(ts_holder[core]),
          .ctl_retry_ok_i(tok_retry_ok[core]),
          .ctl_owned_o(ts_owned[core]),
          .ctl_vrd_pending_o(ts_vrd_pending[core]),
          .ctl_abort_req_o(ts_abort_req[core]),
          .ctl_abort_reason_o(ts_abort_reason[core*ABR_W+:ABR_W]),
          .ctl_clear_done_o(ts_clear_done[core]),
          .ad_valid_i(ad_ts_valid[core]),
          .ad_ready_o(ad_ts_ready[core]),
          .ad_addr_i(ad_ts_addr[core*PA_W+:PA_W]),
          .ad_cmp_i(ad_ts_cmp[core*PTE_VALUE_W+:PTE_VALUE_W]),
          .ad_new_i(ad_ts_new[core*PTE_VALUE_W+:PTE_VALUE_W]),
          .mp_req_valid_o(ts_req_valid[core]),
          .mp_req_ready_i(ts_req_ready[core]),
          .mp_req_op_o(ts_req_op[core*REQOP_W+:REQOP_W]),
          .mp_req_line_o(ts_req_line[core*LINE_W+:LINE_W]),
          .mp_req_id_o(ts_req_id[core*PORT_ID_W+:PORT_ID_W]),
          .mp_wdat_valid_o(ts_wdat_valid[core]),
          .mp_wdat_ready_i(ts_wdat_ready[core]),
          .mp_wdat_data_o(ts_wdat_data[core*BEAT_W+:BEAT_W]),
          .mp_rsp_valid_i(ts_rsp_valid[core]),
          .mp_rsp_op_i(ts_rsp_op[core*RSPOP_W+:RSPOP_W]),
          .mp_rsp_id_i(ts_rsp_id[core*PORT_ID_W+:PORT_ID_W]),
          .mp_rsp_data_i(ts_rsp_data[core*BEAT_W+:BEAT_W]),
          .mp_rsp_beat_i(ts_rsp_beat[core]),
          .mp_rsp_err_i(ts_rsp_err[core]),
          .snp_valid_i(snp_fan_valid),
          .snp_op_i(snp_fan_op),
          .snp_line_i(snp_fan_line),
          .snp_src_i(snp_fan_src),
          .snp_vrd_valid_o(snp_vrd_valid[core]),
          .snp_vrd_o(snp_vrd[core*VRD_W+:VRD_W]),
          .snp_res_valid_i(snp_res_valid),
          .snp_res_retry_i(snp_res_retry),
          .snp_chk_line_o(tok_snp_line[core*LINE_W+:LINE_W]),
          .snp_chk_src_o(tok_snp_src[core*AGENT_W+:AGENT_W]),
          .snp_retry_take_o(tok_retry_take[core]),
          .snp_data_valid_o(snp_data_valid[core]),
          .snp_data_o(snp_data[core*BEAT_W+:BEAT_W])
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
      .inv_done_o(l2_inv_done),
      .inv_done_tag_o(l2_inv_done_tag),
      .tx_abort_i(tx_abort),
      .tok_holder_i(ts_holder),
      .cfg_i(cfg_bundle)
  );

  // Walker pool
  skh_walk #(
      .CORES  (CORES),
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
      .mq_rd_dead_i(mq_rd_dead),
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
      .walk_done_ad_fault_o(walk_done_ad_fault),
      .walk_done_ad_gpa_o(walk_done_ad_gpa),
      .walk_busy_o(walk_busy),
      .walk_core_o(walk_core),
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
      .ad_req_valid_o(ad_req_valid),
      .ad_req_ready_i(ad_req_ready),
      .ad_req_log_o(ad_req_log),
      .ad_req_walker_o(ad_req_walker),
      .ad_req_core_o(ad_req_core),
      .ad_req_addr_o(ad_req_addr),
      .ad_req_old_o(ad_req_old),
      .ad_req_new_o(ad_req_new),
      .ad_rsp_valid_i(ad_rsp_valid),
      .ad_rsp_walker_i(ad_rsp_walker),
      .ad_rsp_status_i(ad_rsp_status),
      .ad_drop_o(ad_walk_drop),
      .ad_start_o(ad_walk_start),
      .inv_valid_i(inv_valid),
      .inv_cmd_i(inv_cmd),
      .inv_tag_i(inv_tag),
      .inv_done_o(walk_inv_done),
      .inv_done_tag_o(walk_inv_done_tag),
      .tx_abort_i(tx_abort),
      .cfg_i(cfg_bundle)
  );

  // Memory port and snoop fan-out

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
      .ad_req_valid_i(ad_mp_req_valid),
      .ad_req_ready_o(ad_mp_req_ready),
      .ad_req_addr_i(ad_mp_req_addr),
      .ad_req_core_i(ad_mp_req_core),
      .ad_req_id_i(ad_mp_req_id),
      .ad_req_cmp_i(ad_mp_req_cmp),
      .ad_req_new_i(ad_mp_req_new),
      .ad_rsp_valid_o(ad_mp_rsp_valid),
      .ad_rsp_id_o(ad_mp_rsp_id),
      .ad_rsp_old_o(ad_mp_rsp_old),
      .ad_rsp_err_o(ad_mp_rsp_err),
      .tx_req_valid_i(ts_req_valid & ~ad_set_hold),
      .tx_req_ready_o(ts_req_ready),
      .tx_req_op_i(ts_req_op),
      .tx_req_line_i(ts_req_line),
      .tx_req_id_i(ts_req_id),
      .tx_wdat_valid_i(ts_wdat_valid),
      .tx_wdat_ready_o(ts_wdat_ready),
      .tx_wdat_data_i(ts_wdat_data),
      .tx_rsp_valid_o(ts_rsp_valid),
      .tx_rsp_op_o(ts_rsp_op),
      .tx_rsp_id_o(ts_rsp_id),
      .tx_rsp_data_o(ts_rsp_data),
      .tx_rsp_beat_o(ts_rsp_beat),
      .tx_rsp_err_o(ts_rsp_err),
      .snp_fan_valid_o(snp_fan_valid),
      .snp_fan_op_o(snp_fan_op),
      .snp_fan_line_o(snp_fan_line),
      .snp_fan_src_o(snp_fan_src),
      .snp_vrd_valid_i(snp_vrd_valid),
      .snp_vrd_i(snp_vrd),
      .snp_res_valid_o(snp_res_valid),
      .snp_res_retry_o(snp_res_retry),
      .snp_res_line_o(snp_res_line),
      .snp_res_src_o(snp_res_src),
      .snp_data_valid_i(snp_data_valid),
      .snp_data_i(snp_data),
      .err_valid_o(mp_err_valid),
      .err_kind_o(mp_err_kind),
      .err_core_o(mp_err_core),
      .err_addr_o(mp_err_addr),
      .cfg_i(cfg_bundle)
  );


  // A/D updates
  skh_adupd #(
      .CORES  (CORES),
      .WALKERS(WALKERS)
  ) u_adupd (
      .clk(clk),
      .rst_n(top_rst_n),
      .wk_req_valid_i(ad_req_valid),
      .wk_req_ready_o(ad_req_ready),
      .wk_req_log_i(ad_req_log),
      .wk_req_walker_i(ad_req_walker),
      .wk_req_core_i(ad_req_core),
      .wk_req_addr_i(ad_req_addr),
      .wk_req_old_i(ad_req_old),
      .wk_req_new_i(ad_req_new),
      .wk_rsp_valid_o(ad_rsp_valid),
      .wk_rsp_walker_o(ad_rsp_walker),
      .wk_rsp_status_o(ad_rsp_status),
      .wk_drop_i(ad_walk_drop),
      .wk_start_i(ad_walk_start),
      .mp_req_valid_o(ad_mp_req_valid),
      .mp_req_ready_i(ad_mp_req_ready),
      .mp_req_addr_o(ad_mp_req_addr),
      .mp_req_core_o(ad_mp_req_core),
      .mp_req_id_o(ad_mp_req_id),
      .mp_req_cmp_o(ad_mp_req_cmp),
      .mp_req_new_o(ad_mp_req_new),
      .mp_rsp_valid_i(ad_mp_rsp_valid),
      .mp_rsp_id_i(ad_mp_rsp_id),
      .mp_rsp_old_i(ad_mp_rsp_old),
      .mp_rsp_err_i(ad_mp_rsp_err),
      .tx_active_i(tx_active),
      .tx_apply_i(ad_apply),
      .tx_applied_o(ad_applied),
      .tx_abort_i(tx_abort),
      .tx_abort_req_o(ad_abort_req),
      .tx_abort_reason_o(ad_abort_reason),
      .ts_valid_o(ad_ts_valid),
      .ts_ready_i(ad_ts_ready),
      .ts_addr_o(ad_ts_addr),
      .ts_cmp_o(ad_ts_cmp),
      .ts_new_o(ad_ts_new),
      .set_req_valid_i(ts_req_valid),
      .set_req_ready_i(ts_req_ready),
      .set_req_op_i(ts_req_op),
      .set_rsp_valid_i(ts_rsp_valid),
      .set_rsp_op_i(ts_rsp_op),
      .set_req_hold_o(ad_set_hold)
  );

  // Shootdown unit
  skh_shoot #(
      .CORES(CORES)
  ) u_shoot (
      .clk(clk),
      .rst_n(top_rst_n),
      .sd_req_valid_i(sd_req_valid_i),
      .sd_req_ready_o(sd_req_ready_o),
      .sd_req_type_i(sd_req_type_i),
      .sd_req_virt_i(sd_req_virt_i),
      .sd_req_vmid_i(sd_req_vmid_i),
      .sd_req_asid_i(sd_req_asid_i),
      .sd_req_addr_i(sd_req_addr_i),
      .sd_ack_valid_o(sd_ack_valid_o),
      .sd_ack_err_o(sd_ack_err_o),
      .inv_valid_o(inv_valid),
      .inv_cmd_o(inv_cmd),
      .inv_tag_o(inv_tag),
      .l1_inv_done_i(l1_inv_done),
      .l1_inv_done_tag_i(l1_inv_done_tag),
      .l2_inv_done_i(l2_inv_done),
      .l2_inv_done_tag_i(l2_inv_done_tag),
      .walk_inv_done_i(walk_inv_done),
      .walk_inv_done_tag_i(walk_inv_done_tag)
  );

  // Register block
  skh_csr #(
      .CORES(CORES),
      .L2TLB_ENTRIES(L2TLB_ENTRIES),
      .WALKERS(WALKERS)
  ) u_csr (
      .clk(clk),
      .rst_n(top_rst_n),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .irq_o(irq_o),
      .cfg_o(cfg_bundle),
      .tok_held_i(tok_held),
      .tok_holder_i(tok_holder),
      .ev_commit_i(tx_commit),
      .ev_abort_i(txab_valid_o),
      .ev_abort_reason_i(txab_reason_o),
      .ev_walk_i(walk_start_valid),
      .ev_walk_core_i(mq_rd_core),
      .ev_read_i(wk_req_valid & wk_req_ready),
      .ev_read_core_i(wk_req_core),
      .ev_shoot_i(sd_req_valid_i & sd_req_ready_o),
      .walk_busy_i(walk_busy),
      .walk_core_i(walk_core),
      .err_valid_i(mp_err_valid),
      .err_kind_i(mp_err_kind),
      .err_core_i(mp_err_core),
      .err_addr_i(mp_err_addr)
  );

endmodule
