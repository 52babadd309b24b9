// Checker for skh_l1tlb
module skh_l1tlb_chk #(
    parameter D_ENTRIES = 48,
    parameter I_ENTRIES = 32,
    parameter ANSWER_BOUND = 8
) (
    clk,
    rst_n,
    dtlb_req_valid_i,
    dtlb_req_ready_o,
    dtlb_req_tx_i,
    dtlb_req_tag_i,
    itlb_req_valid_i,
    itlb_req_ready_o,
    itlb_req_tx_i,
    itlb_req_tag_i,
    dtlb_rsp_valid_o,
    dtlb_rsp_tag_o,
    dtlb_rsp_fault_o,
    dtlb_rsp_aborted_o,
    itlb_rsp_valid_o,
    itlb_rsp_tag_o,
    itlb_rsp_fault_o,
    itlb_rsp_aborted_o,
    tx_hold_i,
    l2_req_valid_o,
    l2_req_ready_i,
    l2_req_vpn_o,
    l2_req_id_o,
    l2_req_acc_o,
    l2_req_tx_o,
    l2_req_ctx_o,
    l2_rsp_valid_i,
    l2_rsp_ids_i,
    inv_valid_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o,
    tx_active_i,
    tx_susp_i,
    tx_commit_i,
    tx_abort_i,
    tx_abort_req_o,
    tx_abort_reason_o,
    cfg_gpf_susp_i,
    inv_marked,
    buf_busy,
    buf_waiting,
    buf_refilled,
    lane_hit_answer,
    lane_miss_answer,
    lane_replay_full,
    lane_port_miss,
    lane_replay_empty,
    lane_park,
    lane_uncounted_miss,
    lane_mark_set,
    d_fill_valid,
    d_fill_plain,
    d_fill_changed,
    i_fill_valid,
    i_fill_plain,
    i_fill_changed,
    d_fill_write,
    d_fill_target,
    d_fill_over,
    d_valid,
    d_mark,
    d_inv_hit,
    i_fill_write,
    i_fill_target,
    i_fill_over,
    i_valid,
    i_mark,
    i_inv_hit,
    d_hit_sel,
    i_hit_sel
);

  `include "skh_defs.vh"

  localparam D_LANES = 2;
  localparam ALL_LANES = D_LANES + 1;

  input logic clk;
  input logic rst_n;

  input logic [D_LANES-1:0] dtlb_req_valid_i;
  input logic [D_LANES-1:0] dtlb_req_ready_o;
  input logic [D_LANES-1:0] dtlb_req_tx_i;
  input logic [D_LANES*TAG_W-1:0] dtlb_req_tag_i;
  input logic itlb_req_valid_i;
  input logic itlb_req_ready_o;
  input logic itlb_req_tx_i;
  input logic [TAG_W-1:0] itlb_req_tag_i;
  input logic [D_LANES-1:0] dtlb_rsp_valid_o;
  input logic [D_LANES*TAG_W-1:0] dtlb_rsp_tag_o;
  input logic [D_LANES*FLT_W-1:0] dtlb_rsp_fault_o;
  input logic [D_LANES-1:0] dtlb_rsp_aborted_o;
  input logic itlb_rsp_valid_o;
  input logic [TAG_W-1:0] itlb_rsp_tag_o;
  input logic [FLT_W-1:0] itlb_rsp_fault_o;
  input logic itlb_rsp_aborted_o;
  input logic tx_hold_i;

  input logic l2_req_valid_o;
  input logic l2_req_ready_i;
  input logic [VPN_W-1:0] l2_req_vpn_o;
  input logic [MISS_ID_W-1:0] l2_req_id_o;
  input logic [ACC_W-1:0] l2_req_acc_o;
  input logic l2_req_tx_o;
  input logic [CTX_W-1:0] l2_req_ctx_o;
  input logic l2_rsp_valid_i;
  input logic [MISS_IDS-1:0] l2_rsp_ids_i;

  input logic inv_valid_i;
  input logic [SD_TAG_W-1:0] inv_tag_i;
  input logic inv_done_o;
  input logic [SD_TAG_W-1:0] inv_done_tag_o;
  input logic tx_active_i;
  input logic tx_susp_i;
  input logic tx_commit_i;
  input logic tx_abort_i;
  input logic tx_abort_req_o;
  input logic [ABR_W-1:0] tx_abort_reason_o;
  input logic cfg_gpf_susp_i;

  // A marked entry matched in the apply cycle, either TLB
  input logic inv_marked;

  // Miss buffers, DTLB then ITLB
  input logic [MISS_IDS-1:0] buf_busy;
  input logic [MISS_IDS-1:0] buf_waiting;
  input logic [MISS_IDS-1:0] buf_refilled;

  // Answer sources of each lane: DTLB 0, DTLB 1, ITLB
  input logic [ALL_LANES-1:0] lane_hit_answer;
  input logic [ALL_LANES-1:0] lane_miss_answer;
  input logic [ALL_LANES-1:0] lane_replay_full;

  // Stage 1 misses that found no free buffer, and lookups parked by a hold
  input logic [ALL_LANES-1:0] lane_port_miss;
  input logic [ALL_LANES-1:0] lane_replay_empty;
  input logic [ALL_LANES-1:0] lane_park;

  // Stage 1 misses that the ready count left out
  input logic [ALL_LANES-1:0] lane_uncounted_miss;

  // Stage 1 lookups that mark the entry they hit
  input logic [ALL_LANES-1:0] lane_mark_set;

  // Refills offered to the entry arrays, those with no transactional user,
  // and the entries they rewrite, killed refills included
  input logic d_fill_valid;
  input logic d_fill_plain;
  input logic [D_ENTRIES-1:0] d_fill_changed;
  input logic i_fill_valid;
  input logic i_fill_plain;
  input logic [I_ENTRIES-1:0] i_fill_changed;

  // Entry arrays, with only the refills that are kept as fill writes
  input logic d_fill_write;
  input logic [D_ENTRIES-1:0] d_fill_target;
  input logic [D_ENTRIES-1:0] d_fill_over;
  input logic [D_ENTRIES-1:0] d_valid;
  input logic [D_ENTRIES-1:0] d_mark;
  input logic [D_ENTRIES-1:0] d_inv_hit;
  input logic i_fill_write;
  input logic [I_ENTRIES-1:0] i_fill_target;
  input logic [I_ENTRIES-1:0] i_fill_over;
  input logic [I_ENTRIES-1:0] i_valid;
  input logic [I_ENTRIES-1:0] i_mark;
  input logic [I_ENTRIES-1:0] i_inv_hit;

  // Cycle 1 picks, DTLB lane 0, DTLB lane 1 and the ITLB lane
  input logic [2*D_ENTRIES-1:0] d_hit_sel;
  input logic [I_ENTRIES-1:0] i_hit_sel;

  logic [D_ENTRIES-1:0] d_keep;
  logic [I_ENTRIES-1:0] i_keep;

  // L2 request port
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_req_valid_o && !l2_req_ready_i |=> l2_req_valid_o && $stable(
      {l2_req_vpn_o, l2_req_id_o, l2_req_acc_o, l2_req_tx_o, l2_req_ctx_o}
  ))
  else $error("L2 request changed before it was taken");

  a_req_id :
  assert property (@(posedge clk) disable iff (!rst_n) l2_req_valid_o |-> l2_req_id_o < MISS_IDS)
  else $error("L2 request id %0d out of range", l2_req_id_o);

  // Refills name only buffers waiting for one
  a_refill_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_rsp_valid_i |-> (l2_rsp_ids_i & ~buf_waiting) == '0 && l2_rsp_ids_i != '0)
  else $error("refill ids %b, waiting buffers %b", l2_rsp_ids_i, buf_waiting);

  // One answer per lane and cycle, and nothing dropped from the replay queues
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_hit_answer & lane_miss_answer) == '0)
  else $error("two answers for one lane in a cycle");

  a_replay_pick :
  assert property (@(posedge clk) disable iff (!rst_n) lane_replay_empty == '0)
  else $error("replay picked on lanes %b with an empty replay queue", lane_replay_empty);

  a_replay_room :
  assert property (@(posedge clk) disable iff (!rst_n) lane_replay_full == '0)
  else $error("replay queue overflow on lanes %b", lane_replay_full);

  // A refill frees its buffer within the bound
  generate
    genvar b;
    for (b = 0; b < MISS_IDS; b = b + 1) begin : g_buf
      a_answered :
      assert property (@(posedge clk) disable iff (!rst_n)
          buf_refilled[b] |-> ##[1:ANSWER_BOUND] !buf_busy[b])
      else $error("miss buffer %0d not answered within %0d cycles of its refill", b, ANSWER_BOUND);
    end
  endgenerate

  // Cycle 1 reads out at most one entry a lane
  a_hit_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      d_hit_sel[0+:D_ENTRIES]
  ) && $onehot0(
      d_hit_sel[D_ENTRIES+:D_ENTRIES]
  ) && $onehot0(
      i_hit_sel
  ))
  else $error("more than one entry picked for a lookup");

  // Marked entries are never victims and stay until commit, abort or shootdown
  a_d_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_fill_write |-> (d_fill_target & d_mark) == '0)
  else $error("marked DTLB entry chosen as victim");

  a_i_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_fill_write |-> (i_fill_target & i_mark) == '0)
  else $error("marked ITLB entry chosen as victim");

  // A refill that replaces a marked entry of the same page takes the mark over
  a_d_mark_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_fill_write && (d_fill_over & d_mark) != '0 && !tx_commit_i && !tx_abort_i
      |=> (d_mark & $past(
      d_fill_target
  )) != '0)
  else $error("mark of a replaced DTLB entry lost");

  a_i_mark_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_fill_write && (i_fill_over & i_mark) != '0 && !tx_commit_i && !tx_abort_i
      |=> (i_mark & $past(
      i_fill_target
  )) != '0)
  else $error("mark of a replaced ITLB entry lost");

  assign d_keep = d_mark & ~d_inv_hit & ~({D_ENTRIES{d_fill_write}} & d_fill_over)
      & {D_ENTRIES{!tx_commit_i && !tx_abort_i}};
  assign i_keep = i_mark & ~i_inv_hit & ~({I_ENTRIES{i_fill_write}} & i_fill_over)
      & {I_ENTRIES{!tx_commit_i && !tx_abort_i}};

  a_d_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      d_keep
  ) & ~(d_valid & d_mark)) == '0)
  else $error("marked DTLB entry lost");

  a_i_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      i_keep
  ) & ~(i_valid & i_mark)) == '0)
  else $error("marked ITLB entry lost");

  // Shootdown answers, in order and after the abort they caused
  a_inv_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid_i |-> ##3 inv_done_o && inv_done_tag_o == $past(
      inv_tag_i, 3
  ))
  else $error("shootdown not answered three cycles later with its tag");

  a_inv_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) inv_done_o |-> $past(inv_valid_i, 3))
  else $error("answer without a shootdown");

  a_inv_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_marked |=> tx_abort_req_o && tx_abort_reason_o == ABR_SHOOTDOWN ##1 inv_done_o)
  else $error("marked entry shot down without an abort request ahead of the answer");

  a_abort_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_abort_req_o |-> tx_abort_reason_o inside {ABR_SHOOTDOWN, ABR_TLB_CAP, ABR_FAULT, ABR_SUSPEND})
  else $error("abort request with reason %0d", tx_abort_reason_o);

  // Lookup ports. Ready sees the hold one cycle late, and a lookup taken in
  // the cycle the hold rises is parked in stage 1.
  logic [ALL_LANES-1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= {itlb_req_valid_i && itlb_req_ready_o, dtlb_req_valid_i & dtlb_req_ready_o};
    end
  end

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      tx_hold_i
  ) |-> dtlb_req_ready_o == 2'b00 && !itlb_req_ready_o)
  else $error("lookup taken while held");

  a_hold_park :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      tx_hold_i
  ) |-> (taken_q & ~lane_park & ~lane_hit_answer) == '0)
  else $error("lookup taken in the first cycle of a hold looked up while held");

  // Ready keeps a miss buffer for every lookup it lets in
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_port_miss & taken_q) == '0)
  else
    $error(
        "lookups %b taken by ready found no free miss buffer", $sampled(lane_port_miss & taken_q)
    );

  // A stage 1 lookup that ready did not count never takes a miss buffer
  a_miss_counted :
  assert property (@(posedge clk) disable iff (!rst_n) lane_uncounted_miss == '0)
  else $error("stage 1 misses %b left out of the ready count", $sampled(lane_uncounted_miss));

  // Suspended transactions. A refused lookup is a transactional one taken
  // from the port while the live transaction is suspended. Its abort request
  // comes two cycles after it was taken, so requests are counted against the
  // suspension that was up two cycles before.
  logic [   ALL_LANES-1:0] lane_taken;
  logic [   ALL_LANES-1:0] lane_tx;
  logic [       TAG_W-1:0] lane_tag         [ALL_LANES];
  logic [   ALL_LANES-1:0] lane_rsp;
  logic [   ALL_LANES-1:0] lane_rsp_aborted;
  logic [   ALL_LANES-1:0] lane_rsp_tx;
  logic [       TAG_W-1:0] lane_rsp_tag     [ALL_LANES];
  logic [       FLT_W-1:0] lane_rsp_fault   [ALL_LANES];
  logic [(1<<TAG_W)-1:0] d_tag_tx;
  logic [(1<<TAG_W)-1:0] i_tag_tx;
  logic [   ALL_LANES-1:0] refused;
  logic [   ALL_LANES-1:0] refused_q1;
  logic [   ALL_LANES-1:0] refused_q2;
  logic [       TAG_W-1:0] refused_tag_q1   [ALL_LANES];
  logic [       TAG_W-1:0] refused_tag_q2   [ALL_LANES];
  logic                    live_q;
  logic                    gpf_susp_q;
  logic [             2:0] susp_seen_q;
  logic                    asked_susp_q;
  logic                    asked_any_q;
  logic                    window_new;
  logic                    asked_susp;
  logic                    asked_any;
  logic                    susp_req;
  logic [   ALL_LANES-1:0] fault_answer;

  always_comb begin
    lane_taken = {itlb_req_valid_i && itlb_req_ready_o, dtlb_req_valid_i & dtlb_req_ready_o};
    lane_tx = {itlb_req_tx_i, dtlb_req_tx_i};
    lane_rsp = {itlb_rsp_valid_o, dtlb_rsp_valid_o};
    lane_rsp_aborted = {itlb_rsp_aborted_o, dtlb_rsp_aborted_o};
    for (int l = 0; l < D_LANES; l++) begin
      lane_tag[l] = dtlb_req_tag_i[l*TAG_W+:TAG_W];
      lane_rsp_tag[l] = dtlb_rsp_tag_o[l*TAG_W+:TAG_W];
      lane_rsp_fault[l] = dtlb_rsp_fault_o[l*FLT_W+:FLT_W];
      lane_rsp_tx[l] = d_tag_tx[lane_rsp_tag[l]];
    end
    lane_tag[D_LANES] = itlb_req_tag_i;
    lane_rsp_tag[D_LANES] = itlb_rsp_tag_o;
    lane_rsp_fault[D_LANES] = itlb_rsp_fault_o;
    lane_rsp_tx[D_LANES] = i_tag_tx[itlb_rsp_tag_o];
    refused = lane_taken & lane_tx & {ALL_LANES{tx_susp_i && tx_active_i && !tx_abort_i}};
    for (int l = 0; l < ALL_LANES; l++) begin
      fault_answer[l] = lane_rsp[l] && lane_rsp_tx[l] && !lane_rsp_aborted[l]
          && lane_rsp_fault[l] != FLT_NONE && !(gpf_susp_q && lane_rsp_fault[l] == FLT_GUEST_PAGE);
    end
    susp_req = tx_abort_req_o && tx_abort_reason_o == ABR_SUSPEND;
    window_new = susp_seen_q[1] && !susp_seen_q[2];
    asked_susp = asked_susp_q && !window_new;
    asked_any = asked_any_q && !window_new;
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < D_LANES; l++) begin
      if (lane_taken[l]) d_tag_tx[lane_tag[l]] <= lane_tx[l];
    end
    if (lane_taken[D_LANES]) i_tag_tx[lane_tag[D_LANES]] <= lane_tx[D_LANES];
    for (int l = 0; l < ALL_LANES; l++) begin
      refused_tag_q1[l] <= lane_tag[l];
      refused_tag_q2[l] <= refused_tag_q1[l];
    end
    gpf_susp_q <= cfg_gpf_susp_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q1   <= '0;
      refused_q2   <= '0;
      live_q       <= 1'b0;
      susp_seen_q  <= '0;
      asked_susp_q <= 1'b0;
      asked_any_q  <= 1'b0;
    end else begin
      refused_q1   <= refused;
      refused_q2   <= refused_q1;
      live_q       <= tx_active_i && !tx_abort_i;
      susp_seen_q  <= {susp_seen_q[1:0], tx_susp_i};
      asked_susp_q <= asked_susp || susp_req;
      asked_any_q  <= asked_any || (tx_abort_req_o && (|refused_q2));
    end
  end

  a_susp_no_mark :
  assert property (@(posedge clk) disable iff (!rst_n) (refused_q1 & lane_mark_set) == '0)
  else $error("lookups %b taken while suspended mark an entry", $sampled(refused_q1 & lane_mark_set));

  generate
    genvar lane;
    for (lane = 0; lane < ALL_LANES; lane = lane + 1) begin : g_refused
      a_susp_answer :
      assert property (@(posedge clk) disable iff (!rst_n)
          refused_q2[lane] |-> lane_rsp[lane] && lane_rsp_aborted[lane]
          && lane_rsp_tag[lane] == refused_tag_q2[lane])
      else $error("lookup taken while suspended on lane %0d not answered aborted in cycle 2", lane);
    end
  endgenerate

  a_susp_once :
  assert property (@(posedge clk) disable iff (!rst_n) susp_req |-> !asked_susp)
  else $error("second suspend-rule abort request in one suspension");

  a_susp_cause :
  assert property (@(posedge clk) disable iff (!rst_n) susp_req |-> |refused_q2)
  else $error("suspend-rule abort request with no lookup refused two cycles before");

  a_susp_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|refused_q2) && live_q |-> tx_abort_req_o || asked_any)
  else $error("lookup refused under a suspension raised no abort request");

  // Guest-page fault rule. A fault abort request goes out beside the answer
  // that caused it, and only a fault the rule leaves out needs none.
  a_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_abort_req_o && tx_abort_reason_o == ABR_FAULT |-> |fault_answer)
  else $error("fault abort request with no faulting transactional answer beside it");

  a_fault_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (|fault_answer) && live_q |-> tx_abort_req_o)
  else $error("transactional answer with fault and no abort request, lanes %b", $sampled(fault_answer));

  // No refill rewrites a marked entry, and a plain one finds no room when
  // every entry is marked
  a_d_no_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n) (d_fill_changed & d_mark) == '0)
  else $error("refill rewrites a marked DTLB entry");

  a_i_no_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n) (i_fill_changed & i_mark) == '0)
  else $error("refill rewrites a marked ITLB entry");

  a_d_plain_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_fill_valid && d_fill_plain && (&d_mark) |-> d_fill_changed == '0)
  else $error("plain refill written into a DTLB with every entry marked");

  a_i_plain_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_fill_valid && i_fill_plain && (&i_mark) |-> i_fill_changed == '0)
  else $error("plain refill written into an ITLB with every entry marked");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dtlb_req_ready_o, itlb_req_ready_o, dtlb_rsp_valid_o, itlb_rsp_valid_o, l2_req_valid_o}
  ))
  else $error("unknown handshake output");

endmodule

bind skh_l1tlb skh_l1tlb_chk #(
    .D_ENTRIES(D_ENTRIES),
    .I_ENTRIES(I_ENTRIES)
) u_l1tlb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dtlb_req_valid_i(dtlb_req_valid_i),
    .dtlb_req_ready_o(dtlb_req_ready_o),
    .dtlb_req_tx_i(dtlb_req_tx_i),
    .dtlb_req_tag_i(dtlb_req_tag_i),
    .itlb_req_valid_i(itlb_req_valid_i),
    .itlb_req_ready_o(itlb_req_ready_o),
    .itlb_req_tx_i(itlb_req_tx_i),
    .itlb_req_tag_i(itlb_req_tag_i),
    .dtlb_rsp_valid_o(dtlb_rsp_valid_o),
    .dtlb_rsp_tag_o(dtlb_rsp_tag_o),
    .dtlb_rsp_fault_o(dtlb_rsp_fault_o),
    .dtlb_rsp_aborted_o(dtlb_rsp_aborted_o),
    .itlb_rsp_valid_o(itlb_rsp_valid_o),
    .itlb_rsp_tag_o(itlb_rsp_tag_o),
    .itlb_rsp_fault_o(itlb_rsp_fault_o),
    .itlb_rsp_aborted_o(itlb_rsp_aborted_o),
    .tx_hold_i(tx_hold_i),
    .l2_req_valid_o(l2_req_valid_o),
    .l2_req_ready_i(l2_req_ready_i),
    .l2_req_vpn_o(l2_req_vpn_o),
    .l2_req_id_o(l2_req_id_o),
    .l2_req_acc_o(l2_req_acc_o),
    .l2_req_tx_o(l2_req_tx_o),
    .l2_req_ctx_o(l2_req_ctx_o),
    .l2_rsp_valid_i(l2_rsp_valid_i),
    .l2_rsp_ids_i(l2_rsp_ids_i),
    .inv_valid_i(inv_valid_i),
    .inv_tag_i(inv_tag_i),
    .inv_done_o(inv_done_o),
    .inv_done_tag_o(inv_done_tag_o),
    .tx_active_i(tx_active_i),
    .tx_susp_i(tx_susp_i),
    .tx_commit_i(tx_commit_i),
    .tx_abort_i(tx_abort_i),
    .tx_abort_req_o(tx_abort_req_o),
    .tx_abort_reason_o(tx_abort_reason_o),
    .cfg_gpf_susp_i(cfg_gpf_susp_i),
    .inv_marked(u_dtlb.u_cam.inv_marked_o || u_itlb.u_cam.inv_marked_o),
    .buf_busy({u_itlb.u_miss.busy_q, u_dtlb.u_miss.busy_q}),
    .buf_waiting({
      u_itlb.u_miss.busy_q & u_itlb.u_miss.need_q & u_itlb.u_miss.sent_q,
      u_dtlb.u_miss.busy_q & u_dtlb.u_miss.need_q & u_dtlb.u_miss.sent_q
    }),
    .buf_refilled({u_itlb.u_miss.named, u_dtlb.u_miss.named}),
    .lane_hit_answer({u_itlb.s1_answer, u_dtlb.s1_answer}),
    .lane_miss_answer({u_itlb.answer_valid, u_dtlb.answer_valid}),
    .lane_replay_full({
      u_itlb.replay_valid1_q & ~u_itlb.replay_go_q
          & (u_itlb.s1_park | (u_itlb.s1_miss & ~u_itlb.alloc_ok)),
      u_dtlb.replay_valid1_q & ~u_dtlb.replay_go_q
          & (u_dtlb.s1_park | (u_dtlb.s1_miss & ~u_dtlb.alloc_ok))
    }),
    .lane_port_miss({u_itlb.s1_miss & ~u_itlb.alloc_ok, u_dtlb.s1_miss & ~u_dtlb.alloc_ok}),
    .lane_replay_empty({
      u_itlb.replay_go_q & ~u_itlb.replay_valid0_q, u_dtlb.replay_go_q & ~u_dtlb.replay_valid0_q
    }),
    .lane_park({u_itlb.s1_park, u_dtlb.s1_park}),
    .lane_uncounted_miss({
      u_itlb.s1_miss & ~u_itlb.s1_may_miss, u_dtlb.s1_miss & ~u_dtlb.s1_may_miss
    }),
    .lane_mark_set({u_itlb.mark_set, u_dtlb.mark_set}),
    .d_fill_valid(u_dtlb.u_cam.fill_valid_i),
    .d_fill_plain(!u_dtlb.u_cam.fill_mark_i),
    .d_fill_changed(u_dtlb.u_cam.fill_changed),
    .i_fill_valid(u_itlb.u_cam.fill_valid_i),
    .i_fill_plain(!u_itlb.u_cam.fill_mark_i),
    .i_fill_changed(u_itlb.u_cam.fill_changed),
    .d_fill_write(u_dtlb.u_cam.fill_write && !u_dtlb.u_cam.fill_kill_i),
    .d_fill_target(u_dtlb.u_cam.fill_target),
    .d_fill_over(u_dtlb.u_cam.fill_over),
    .d_valid(u_dtlb.u_cam.valid_q),
    .d_mark(u_dtlb.u_cam.mark_q),
    .d_inv_hit(u_dtlb.u_cam.inv_hit),
    .i_fill_write(u_itlb.u_cam.fill_write && !u_itlb.u_cam.fill_kill_i),
    .i_fill_target(u_itlb.u_cam.fill_target),
    .i_fill_over(u_itlb.u_cam.fill_over),
    .i_valid(u_itlb.u_cam.valid_q),
    .i_mark(u_itlb.u_cam.mark_q),
    .i_inv_hit(u_itlb.u_cam.inv_hit),
    .d_hit_sel({u_dtlb.u_cam.hit_sel[1], u_dtlb.u_cam.hit_sel[0]}),
    .i_hit_sel(u_itlb.u_cam.hit_sel[0])
);
