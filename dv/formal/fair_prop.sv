// Token exclusivity at two cores, the token unit with two real controllers,
// SUSPEND and RESUME included
module fair_prop (
    clk,
    rst_n,
    txop_valid,
    txop_op,
    txop_code,
    ctx_v,
    ctx_vmid,
    l1_abort_req,
    l1_abort_reason,
    ts_owned,
    ts_vrd_pending,
    ts_abort_req,
    ts_abort_reason,
    ts_clear_done,
    ad_applied,
    ad_abort_req,
    ad_abort_reason,
    cfg_tok_thr,
    snp_line,
    snp_src,
    snp_retry_take,
    snp_res_valid,
    snp_res_retry,
    snp_res_line,
    snp_res_src,
    cfg_snp_lim,
    cfg_grant_to
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] txop_valid;
  input logic [2*TXOP_W-1:0] txop_op;
  input logic [2*CODE_W-1:0] txop_code;
  input logic [1:0] ctx_v;
  input logic [2*VMID_W-1:0] ctx_vmid;
  input logic [1:0] l1_abort_req;
  input logic [2*ABR_W-1:0] l1_abort_reason;
  input logic [1:0] ts_owned;
  input logic [1:0] ts_vrd_pending;
  input logic [1:0] ts_abort_req;
  input logic [2*ABR_W-1:0] ts_abort_reason;
  input logic [1:0] ts_clear_done;
  input logic [1:0] ad_applied;
  input logic [1:0] ad_abort_req;
  input logic [2*ABR_W-1:0] ad_abort_reason;
  input logic [CFG_TOK_THR_W-1:0] cfg_tok_thr;
  input logic [2*LINE_W-1:0] snp_line;
  input logic [2*AGENT_W-1:0] snp_src;
  input logic [1:0] snp_retry_take;
  input logic snp_res_valid;
  input logic snp_res_retry;
  input logic [LINE_W-1:0] snp_res_line;
  input logic [AGENT_W-1:0] snp_res_src;
  input logic [CFG_SNP_LIM_W-1:0] cfg_snp_lim;
  input logic [CFG_GRANT_TO_W-1:0] cfg_grant_to;

  localparam CORES = 2;

  logic [CORES-1:0] tok_req;
  logic [CORES-1:0] tok_grant;
  logic [CORES-1:0] tok_withdraw;
  logic [CORES-1:0] abort;
  logic [CORES-1:0] token_asked;
  logic [CORES-1:0] tok_release;
  logic [CORES-1:0] holder;
  logic [CORES-1:0] retry_ok;
  logic [CORES-1:0] susp;
  logic tok_held;
  logic [CORE_W-1:0] tok_holder;

  skh_fair #(
      .CORES(CORES)
  ) u_fair (
      .clk(clk),
      .rst_n(rst_n),
      .tok_req_i(tok_req),
      .tok_release_i(tok_release),
      .tok_holder_i(holder),
      .tok_grant_o(tok_grant),
      .tok_withdraw_o(tok_withdraw),
      .snp_line_i(snp_line),
      .snp_src_i(snp_src),
      .snp_retry_take_i(snp_retry_take & retry_ok & holder),
      .snp_retry_ok_o(retry_ok),
      .snp_res_valid_i(snp_res_valid),
      .snp_res_retry_i(snp_res_retry),
      .snp_res_line_i(snp_res_line),
      .snp_res_src_i(snp_res_src),
      .cfg_snp_lim_i(cfg_snp_lim),
      .cfg_grant_to_i(cfg_grant_to),
      .tok_held_o(tok_held),
      .tok_holder_o(tok_holder)
  );

  for (genvar core = 0; core < CORES; core++) begin : g_core
    skh_txctl #(
        .CORE_ID(core)
    ) u_txctl (
        .clk(clk),
        .rst_n(rst_n),
        .txop_valid_i(txop_valid[core]),
        .txop_ready_o(),
        .txop_op_i(txop_op[core*TXOP_W+:TXOP_W]),
        .txop_code_i(txop_code[core*CODE_W+:CODE_W]),
        .ctx_v_i(ctx_v[core]),
        .ctx_vmid_i(ctx_vmid[core*VMID_W+:VMID_W]),
        .txop_rsp_valid_o(),
        .txop_rsp_status_o(),
        .txop_rsp_depth_o(),
        .txab_valid_o(abort[core]),
        .txab_reason_o(),
        .txab_code_o(),
        .txab_retry_o(),
        .txab_token_o(token_asked[core]),
        .l1_active_o(),
        .l1_hold_o(),
        .l1_commit_o(),
        .l1_abort_o(),
        .l1_susp_o(),
        .l1_abort_req_i(l1_abort_req[core]),
        .l1_abort_reason_i(l1_abort_reason[core*ABR_W+:ABR_W]),
        .ts_active_o(),
        .ts_abort_o(),
        .ts_hold_o(),
        .ts_commit_o(),
        .ts_susp_o(susp[core]),
        .ts_holder_o(holder[core]),
        .ts_owned_i(ts_owned[core]),
        .ts_vrd_pending_i(ts_vrd_pending[core]),
        .ts_abort_req_i(ts_abort_req[core]),
        .ts_abort_reason_i(ts_abort_reason[core*ABR_W+:ABR_W]),
        .ts_clear_done_i(ts_clear_done[core]),
        .ad_apply_o(),
        .ad_applied_i(ad_applied[core]),
        .ad_abort_req_i(ad_abort_req[core]),
        .ad_abort_reason_i(ad_abort_reason[core*ABR_W+:ABR_W]),
        .tok_req_o(tok_req[core]),
        .tok_grant_i(tok_grant[core]),
        .tok_withdraw_i(tok_withdraw[core]),
        .tok_release_o(tok_release[core]),
        .cfg_tok_thr_i(cfg_tok_thr)
    );
  end

  // Reset in the first cycle
  logic started = 1'b0;
  logic [CORES-1:0] holder_prev = '0;
  logic [CORES-1:0] withdraw_prev = '0;

  // Core 0 released the token at its SUSPEND and is still suspended
  logic handed_over = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    holder_prev <= rst_n ? holder : '0;
    withdraw_prev <= rst_n ? tok_withdraw : '0;
    handed_over <= rst_n && susp[0] && (handed_over || (holder_prev[0] && tok_release[0]));
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Exclusivity, and a holder loses the token only by its release
  always_comb begin
    if (started && rst_n) begin
      p_one_grant : assert ((tok_grant & (tok_grant - 1'b1)) == 0);
      p_one_holder : assert ((holder & (holder - 1'b1)) == 0);
      p_holder_granted : assert ((holder & ~tok_grant) == '0);
      p_kept_until_release : assert ((holder_prev & ~holder & ~tok_release) == '0);
      p_suspended_not_holder : assert ((susp & holder) == '0);
      p_suspended_not_granted : assert ((susp & tok_grant & ~tok_release) == '0);
      p_withdraw_not_granted : assert ((tok_withdraw & (tok_grant | holder)) == '0);
      p_withdraw_clears : assert ((withdraw_prev & tok_req & ~(abort & token_asked)) == '0);
    end
  end

  // Reachability of a holder and its release
  always_comb begin
    if (started && rst_n) begin
      c_holder : cover (holder[1]);
      c_released : cover (holder_prev[0] && tok_release[0]);
      c_released_at_suspend : cover (holder_prev[0] && tok_release[0] && susp[0]);
      c_handed_over : cover (handed_over && holder[1]);
      c_withdrawn : cover (withdraw_prev[0] && !tok_req[0]);
    end
  end

endmodule
