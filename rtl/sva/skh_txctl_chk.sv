// Checker for skh_txctl
module skh_txctl_chk (
    clk,
    rst_n,
    txop_valid_i,
    txop_ready_o,
    txop_op_i,
    txop_code_i,
    txop_rsp_valid_o,
    txop_rsp_status_o,
    txop_rsp_depth_o,
    ctx_v_i,
    ctx_vmid_i,
    txab_valid_o,
    txab_reason_o,
    txab_code_o,
    txab_retry_o,
    txab_token_o,
    l1_active_o,
    l1_susp_o,
    l1_hold_o,
    l1_commit_o,
    l1_abort_o,
    l1_abort_req_i,
    ts_active_o,
    ts_susp_o,
    ts_abort_o,
    ts_hold_o,
    ts_commit_o,
    ts_holder_o,
    ts_owned_i,
    ts_vrd_pending_i,
    ts_abort_req_i,
    ts_clear_done_i,
    ad_apply_o,
    ad_applied_i,
    ad_abort_req_i,
    tok_req_o,
    tok_grant_i,
    tok_withdraw_i,
    tok_release_o,
    token_wait,
    apply_wait,
    own_wait,
    depth,
    running,
    suspended,
    flag,
    rec_v,
    rec_vmid
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic txop_valid_i;
  input logic txop_ready_o;
  input logic [TXOP_W-1:0] txop_op_i;
  input logic [CODE_W-1:0] txop_code_i;
  input logic txop_rsp_valid_o;
  input logic [TXST_W-1:0] txop_rsp_status_o;
  input logic [DEPTH_W-1:0] txop_rsp_depth_o;

  input logic ctx_v_i;
  input logic [VMID_W-1:0] ctx_vmid_i;

  input logic txab_valid_o;
  input logic [ABR_W-1:0] txab_reason_o;
  input logic [CODE_W-1:0] txab_code_o;
  input logic txab_retry_o;
  input logic txab_token_o;

  input logic l1_active_o;
  input logic l1_susp_o;
  input logic l1_hold_o;
  input logic l1_commit_o;
  input logic l1_abort_o;
  input logic l1_abort_req_i;

  input logic ts_active_o;
  input logic ts_susp_o;
  input logic ts_abort_o;
  input logic ts_hold_o;
  input logic ts_commit_o;
  input logic ts_holder_o;
  input logic ts_owned_i;
  input logic ts_vrd_pending_i;
  input logic ts_abort_req_i;
  input logic ts_clear_done_i;

  input logic ad_apply_o;
  input logic ad_applied_i;
  input logic ad_abort_req_i;

  input logic tok_req_o;
  input logic tok_grant_i;
  input logic tok_withdraw_i;
  input logic tok_release_o;

  // Controller internals
  input logic token_wait;
  input logic apply_wait;
  input logic own_wait;
  input logic [DEPTH_W-1:0] depth;
  input logic running;
  input logic suspended;
  input logic flag;
  input logic rec_v;
  input logic [VMID_W-1:0] rec_vmid;

  logic op_take;

  assign op_take = txop_valid_i && txop_ready_o;

  // Reset
  // The property reads the reset as data to check the ports while it is
  // asserted. Nothing is flopped on it. It samples on the falling clock edge,
  // because a simulation that starts with the reset already low applies it to
  // the flops only at the first rising edge.
  // verilator lint_off SYNCASYNCNET
  // First rising edge in reset
  // Before it the flops still hold their random start values, so the check
  // begins only once one has been seen.
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(negedge clk) reset_seen_q && !rst_n |-> !txop_ready_o && !txop_rsp_valid_o && !txab_valid_o
                   && !l1_active_o && !ts_active_o && !l1_susp_o && !ts_susp_o && !flag)
  else $error("port not quiet in reset");
  // verilator lint_on SYNCASYNCNET

  // Operation handshake
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_valid_i && !txop_ready_o |=> txop_valid_i && $stable(
      {txop_op_i, txop_code_i}
  ))
  else $error("operation changed or withdrawn before it was taken");

  // One operation outstanding, answered once
  logic               outstanding_q;
  logic [ TXOP_W-1:0] op_q;
  logic [DEPTH_W-1:0] op_depth_q;
  logic               op_running_q;
  logic               op_suspended_q;
  logic               op_flag_q;
  logic               op_same_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q  <= 1'b0;
      op_q           <= TXOP_TEST;
      op_depth_q     <= '0;
      op_running_q   <= 1'b0;
      op_suspended_q <= 1'b0;
      op_flag_q      <= 1'b0;
      op_same_q      <= 1'b0;
    end else if (op_take) begin
      outstanding_q  <= 1'b1;
      op_q           <= txop_op_i;
      op_depth_q     <= depth;
      op_running_q   <= running;
      op_suspended_q <= suspended;
      op_flag_q      <= flag;
      op_same_q      <= ctx_v_i == rec_v && ctx_vmid_i == rec_vmid;
    end else if (txop_rsp_valid_o) begin
      outstanding_q <= 1'b0;
    end
  end

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q |-> !txop_ready_o)
  else $error("operation taken while another is outstanding");

  a_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) txop_rsp_valid_o |-> outstanding_q)
  else $error("answer without an operation");

  // Depth stays within seven levels
  a_depth_active :
  assert property (@(posedge clk) disable iff (!rst_n) l1_active_o == (depth != '0))
  else $error("depth %0d disagrees with the active flag", depth);

  a_begin_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && op_q == TXOP_BEGIN && txop_rsp_status_o == TXST_OK && !op_suspended_q
      |-> {1'b0, txop_rsp_depth_o} == {1'b0, op_depth_q} + 4'd1)
  else $error("BEGIN from depth %0d answered depth %0d", op_depth_q, txop_rsp_depth_o);

  a_nesting_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && op_q == TXOP_BEGIN && op_depth_q == DEPTH_W'(MAX_DEPTH) && op_running_q
      |-> txop_rsp_status_o == TXST_ABORTED && txop_rsp_depth_o == '0)
  else $error("BEGIN at depth seven not aborted");

  // One abort event for each transaction, which ends with it
  logic ended_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= 1'b1;
    end else if (txab_valid_o || ts_commit_o) begin
      ended_q <= 1'b1;
    end else if (l1_active_o) begin
      ended_q <= 1'b0;
    end
  end

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) txab_valid_o |-> !ended_q)
  else $error("second abort event for one transaction");

  a_event_ends :
  assert property (@(posedge clk) disable iff (!rst_n) txab_valid_o |-> $past(
      l1_active_o
  ) && !l1_active_o)
  else $error("abort event without an ending transaction");

  a_end_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      l1_active_o
  ) && !l1_active_o |-> txab_valid_o || $past(
      ts_commit_o
  ))
  else $error("transaction ended without commit or abort event");

  a_pulses_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_abort_o == txab_valid_o && ts_abort_o == txab_valid_o && l1_active_o == ts_active_o)
  else $error("abort pulses or active flags disagree");

  // Abort reasons and retry hints
  logic retry_expected;

  always_comb begin
    case (txab_reason_o)
      ABR_CONFLICT, ABR_SHOOTDOWN, ABR_AD_CONFLICT, ABR_SUSPEND: retry_expected = 1'b1;
      ABR_EXPLICIT: retry_expected = txab_code_o[CODE_W-1];
      default: retry_expected = 1'b0;
    endcase
  end

  a_reason_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      txab_valid_o |-> txab_reason_o != ABR_NONE && txab_reason_o < ABR_W'(ABR_COUNT))
  else $error("abort reason %0d", txab_reason_o);

  a_retry_hint :
  assert property (@(posedge clk) disable iff (!rst_n)
      txab_valid_o |-> txab_retry_o == retry_expected)
  else $error("reason %0d with retry hint %0d", txab_reason_o, txab_retry_o);

  a_code_explicit :
  assert property (@(posedge clk) disable iff (!rst_n)
      txab_valid_o && txab_reason_o != ABR_EXPLICIT |-> txab_code_o == '0)
  else $error("code %0h on a reason %0d abort", txab_code_o, txab_reason_o);

  // Commit decision and point
  // A snoop that arrives in the commit cycle is held, not judged, so only the
  // decision cycle must be free of pending verdicts.
  a_commit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ts_commit_o |-> $past(
      ts_owned_i && !ts_vrd_pending_i
  ))
  else $error("commit without ownership or with a conflict verdict pending");

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ts_commit_o |-> ts_hold_o && $past(
      ts_hold_o
  ) && $past(
      own_wait
  ))
  else $error("snoop check not held in the decision and commit cycles");

  a_commit_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n) ts_commit_o |-> !$past(
      ts_abort_req_i || l1_abort_req_i || ad_abort_req_i
  ))
  else $error("commit after an abort request in the decision cycle");

  a_commit_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_commit_o |=> l1_commit_o && !txab_valid_o && !ts_commit_o)
  else $error("commit cycle not followed by the L1 clear alone");

  a_commit_only_after :
  assert property (@(posedge clk) disable iff (!rst_n) l1_commit_o |-> $past(ts_commit_o))
  else $error("L1 commit clear without a commit");

  // Deferred A/D updates applied before the ownership wait
  a_apply_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ad_apply_o |-> apply_wait && $past(
      !apply_wait && op_take && txop_op_i == TXOP_END && depth == DEPTH_W'(1)
  ))
  else $error("A/D apply not in the first cycle after END at depth 1");

  a_apply_first :
  assert property (@(posedge clk) disable iff (!rst_n) apply_wait && !$past(
      apply_wait
  ) |-> ad_apply_o || txab_valid_o)
  else $error("apply wait entered without an A/D apply");

  a_own_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) own_wait && !$past(
      own_wait
  ) |-> $past(
      apply_wait && ad_applied_i
  ))
  else $error("ownership wait entered before the A/D log was handed over");

  // L1 held until every clear has landed
  logic txset_clear_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txset_clear_wait_q <= 1'b0;
    end else begin
      txset_clear_wait_q <= (txset_clear_wait_q || ts_commit_o) && !ts_clear_done_i;
    end
  end

  a_hold_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_commit_o || l1_commit_o || txset_clear_wait_q |-> l1_hold_o && !txop_ready_o)
  else $error("L1 released before the clears landed");

  a_answer_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) txop_rsp_valid_o |-> !l1_hold_o)
  else $error("answer given while the L1 is held");

  // Token
  a_holder_requests :
  assert property (@(posedge clk) disable iff (!rst_n) ts_holder_o |-> tok_req_o)
  else $error("holder without a request");

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) tok_release_o |-> $past(
      ts_holder_o
  ) && !ts_holder_o && !tok_req_o)
  else $error("release without a holder");

  a_token_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      txab_valid_o && txab_token_o |-> txab_reason_o == ABR_CONFLICT && tok_req_o)
  else $error("token flag without a conflict request");

  // Suspension
  a_susp_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_susp_o == suspended && ts_susp_o == suspended && (!suspended || l1_active_o))
  else $error("suspended flags disagree");

  a_susp_no_token :
  assert property (@(posedge clk) disable iff (!rst_n) suspended |-> !ts_holder_o && !tok_req_o)
  else $error("token held or requested while suspended");

  // The holder's SUSPEND in cycle t: in t+1 the release pulses, the holder
  // bit is low and the susp flags are high, as after a commit or abort
  a_susp_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_take && txop_op_i == TXOP_SUSPEND && running && ts_holder_o
      |=> tok_release_o && !ts_holder_o && (ts_susp_o || txab_valid_o) ##1 !tok_release_o)
  else $error("holder kept the token at SUSPEND");

  a_susp_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_take && txop_op_i == TXOP_SUSPEND && running |=> rec_v == $past(ctx_v_i) && rec_vmid == $past(ctx_vmid_i))
  else $error("SUSPEND did not record its context");

  a_susp_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      suspended && !(op_take && txop_op_i == TXOP_RESUME)
      |=> txab_valid_o || (suspended && depth == $past(depth)))
  else $error("suspended transaction changed without RESUME or abort");

  // An answer SUSPENDED changes nothing, and only a suspended core gives it
  a_susp_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && txop_rsp_status_o == TXST_SUSPENDED
      |-> op_suspended_q && suspended && !txab_valid_o && depth == op_depth_q
          && txop_rsp_depth_o == op_depth_q && flag == op_flag_q
          && op_q inside {TXOP_BEGIN, TXOP_END, TXOP_TEST, TXOP_SUSPEND, 3'd6, 3'd7})
  else $error("answer SUSPENDED to operation %0d", op_q);

  a_reserved_test :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && op_q inside {TXOP_TEST, 3'd6, 3'd7} && !txab_valid_o
      |-> txop_rsp_status_o == (op_suspended_q ? TXST_SUSPENDED : TXST_OK) && txop_rsp_depth_o == op_depth_q)
  else $error("TEST or reserved operation %0d answered %0d", op_q, txop_rsp_status_o);

  a_resume_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && op_q == TXOP_RESUME && op_suspended_q && op_same_q && !txab_valid_o
      |-> txop_rsp_status_o == TXST_OK && running && txop_rsp_depth_o == op_depth_q)
  else $error("RESUME in the recorded context did not run again");

  a_resume_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && op_q == TXOP_RESUME && op_suspended_q && !op_same_q
      |-> txab_valid_o && txop_rsp_depth_o == '0 && !l1_active_o
          && (txop_rsp_status_o == TXST_ABORTED
              || (txop_rsp_status_o == TXST_NOT_IN_TX && txab_reason_o == ABR_SUSPEND)))
  else $error("RESUME in another context not aborted with the suspend rule");

  a_resume_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && op_q == TXOP_RESUME && !op_running_q && !op_suspended_q
      |-> txop_rsp_depth_o == '0
          && txop_rsp_status_o == ((op_flag_q && op_same_q) ? TXST_ABORTED : TXST_NOT_IN_TX))
  else $error("RESUME outside a transaction answered %0d", txop_rsp_status_o);

  a_resume_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && op_q == TXOP_RESUME && op_running_q && !txab_valid_o
      |-> txop_rsp_status_o == TXST_NOT_IN_TX && txop_rsp_depth_o == op_depth_q && running)
  else $error("RESUME in a running transaction changed it");

  a_meet_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      txop_rsp_valid_o && txab_valid_o && op_q inside {TXOP_SUSPEND, TXOP_RESUME}
      && !(op_q == TXOP_RESUME && txab_reason_o == ABR_SUSPEND && txop_rsp_status_o == TXST_NOT_IN_TX)
      |-> txop_rsp_status_o == TXST_ABORTED && txop_rsp_depth_o == '0)
  else $error("SUSPEND or RESUME in an abort cycle answered %0d", txop_rsp_status_o);

  // Suspended-abort flag: set only by an abort of a suspended transaction,
  // by SUSPEND in an abort cycle, or by a suspend-rule abort; cleared only by
  // RESUME or by ABORT outside a running transaction
  a_flag_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(flag) |-> txab_valid_o && ($past(suspended) || txab_reason_o == ABR_SUSPEND
          || $past(op_take && txop_op_i == TXOP_SUSPEND && running)))
  else $error("suspended-abort flag set without a suspended abort");

  a_flag_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(flag) |-> $past(op_take && !running && (txop_op_i == TXOP_RESUME || txop_op_i == TXOP_ABORT))
          || ($past(op_take && txop_op_i == TXOP_RESUME) && txab_valid_o))
  else $error("suspended-abort flag cleared without RESUME or ABORT");

  a_flag_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_take && txop_op_i == TXOP_RESUME |=> !flag || (!txab_valid_o && $past(running && flag)))
  else $error("suspended-abort flag kept after RESUME");

  a_flag_suspended_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      suspended && !(op_take && (txop_op_i == TXOP_ABORT || txop_op_i == TXOP_RESUME)) ##1 txab_valid_o
      |-> flag)
  else $error("suspended transaction aborted without setting the flag");

  a_grant_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      tok_grant_i
  ) && !tok_grant_i && !ts_holder_o && !$past(
      ts_holder_o
  ) && !$past(
      tok_release_o
  ) |=> !tok_req_o || (txab_valid_o && txab_token_o))
  else $error("request kept after the grant fell without a BEGIN");

  // Withdrawn grants, seen or not
  a_withdraw_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_withdraw_i |=> !tok_req_o || (txab_valid_o && txab_token_o))
  else $error("request kept after its grant was withdrawn");

  a_withdraw_runs_begin :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_withdraw_i && token_wait |=> running && !ts_holder_o && txop_rsp_valid_o
      && txop_rsp_status_o == TXST_OK && txop_rsp_depth_o == 1)
  else $error("BEGIN still waiting after the grant was withdrawn");

endmodule

bind skh_txctl skh_txctl_chk u_txctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .txop_valid_i(txop_valid_i),
    .txop_ready_o(txop_ready_o),
    .txop_op_i(txop_op_i),
    .txop_code_i(txop_code_i),
    .txop_rsp_valid_o(txop_rsp_valid_o),
    .txop_rsp_status_o(txop_rsp_status_o),
    .txop_rsp_depth_o(txop_rsp_depth_o),
    .ctx_v_i(ctx_v_i),
    .ctx_vmid_i(ctx_vmid_i),
    .txab_valid_o(txab_valid_o),
    .txab_reason_o(txab_reason_o),
    .txab_code_o(txab_code_o),
    .txab_retry_o(txab_retry_o),
    .txab_token_o(txab_token_o),
    .l1_active_o(l1_active_o),
    .l1_susp_o(l1_susp_o),
    .l1_hold_o(l1_hold_o),
    .l1_commit_o(l1_commit_o),
    .l1_abort_o(l1_abort_o),
    .l1_abort_req_i(l1_abort_req_i),
    .ts_active_o(ts_active_o),
    .ts_susp_o(ts_susp_o),
    .ts_abort_o(ts_abort_o),
    .ts_hold_o(ts_hold_o),
    .ts_commit_o(ts_commit_o),
    .ts_holder_o(ts_holder_o),
    .ts_owned_i(ts_owned_i),
    .ts_vrd_pending_i(ts_vrd_pending_i),
    .ts_abort_req_i(ts_abort_req_i),
    .ts_clear_done_i(ts_clear_done_i),
    .ad_apply_o(ad_apply_o),
    .ad_applied_i(ad_applied_i),
    .ad_abort_req_i(ad_abort_req_i),
    .tok_req_o(tok_req_o),
    .tok_grant_i(tok_grant_i),
    .tok_withdraw_i(tok_withdraw_i),
    .tok_release_o(tok_release_o),
    .token_wait(state_q == ST_TOKEN),
    .apply_wait(state_q == ST_APPLY),
    .own_wait(state_q == ST_OWN),
    .depth(depth_q),
    .running(state_q == ST_RUN),
    .suspended(state_q == ST_SUSP),
    .flag(flag_q),
    .rec_v(rec_v_q),
    .rec_vmid(rec_vmid_q)
);
