// Assertions for skh_mport
module skh_mport_chk #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    req_valid_o,
    req_credit_i,
    req_op_o,
    req_addr_o,
    req_txid_o,
    wdat_valid_o,
    wdat_credit_i,
    wdat_data_o,
    wdat_be_o,
    wdat_last_o,
    rsp_valid_i,
    rsp_err_i,
    err_valid_o,
    snp_valid_i,
    snp_credit_o,
    snp_id_i,
    srsp_valid_o,
    srsp_id_o,
    srsp_resp_o,
    srsp_beat_o,
    link_active_o,
    wk_req_valid_i,
    wk_req_ready_o,
    wk_req_addr_i,
    wk_req_core_i,
    wk_req_id_i,
    wk_rsp_valid_o,
    ad_req_valid_i,
    ad_req_ready_o,
    ad_req_addr_i,
    ad_req_core_i,
    ad_req_id_i,
    ad_req_cmp_i,
    ad_req_new_i,
    ad_rsp_valid_o,
    tx_req_valid_i,
    tx_req_ready_o,
    tx_req_op_i,
    tx_req_line_i,
    tx_req_id_i,
    tx_wdat_valid_i,
    tx_wdat_ready_o,
    tx_wdat_data_i,
    tx_rsp_valid_o,
    snp_fan_valid_o,
    snp_fan_op_o,
    snp_vrd_valid_i,
    snp_vrd_i,
    snp_res_valid_o,
    snp_res_retry_o,
    snp_res_line_o,
    snp_data_valid_i,
    req_credits_q,
    wdat_credits_q,
    grant,
    wdat_taken,
    wdat_owed_q
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic req_valid_o;
  input logic req_credit_i;
  input logic [2:0] req_op_o;
  input logic [PA_W-1:0] req_addr_o;
  input logic [9:0] req_txid_o;
  input logic wdat_valid_o;
  input logic wdat_credit_i;
  input logic [BEAT_W-1:0] wdat_data_o;
  input logic [BE_W-1:0] wdat_be_o;
  input logic wdat_last_o;
  input logic rsp_valid_i;
  input logic rsp_err_i;
  input logic err_valid_o;
  input logic snp_valid_i;
  input logic snp_credit_o;
  input logic [5:0] snp_id_i;
  input logic srsp_valid_o;
  input logic [5:0] srsp_id_o;
  input logic [1:0] srsp_resp_o;
  input logic srsp_beat_o;
  input logic link_active_o;

  input logic wk_req_valid_i;
  input logic wk_req_ready_o;
  input logic [PA_W-1:0] wk_req_addr_i;
  input logic [2:0] wk_req_core_i;
  input logic [7:0] wk_req_id_i;
  input logic wk_rsp_valid_o;
  input logic ad_req_valid_i;
  input logic ad_req_ready_o;
  input logic [PA_W-1:0] ad_req_addr_i;
  input logic [2:0] ad_req_core_i;
  input logic [7:0] ad_req_id_i;
  input logic [PTE_VALUE_W-1:0] ad_req_cmp_i;
  input logic [PTE_VALUE_W-1:0] ad_req_new_i;
  input logic ad_rsp_valid_o;
  input logic [CORES-1:0] tx_req_valid_i;
  input logic [CORES-1:0] tx_req_ready_o;
  input logic [CORES*3-1:0] tx_req_op_i;
  input logic [CORES*LINE_W-1:0] tx_req_line_i;
  input logic [CORES*8-1:0] tx_req_id_i;
  input logic [CORES-1:0] tx_wdat_valid_i;
  input logic [CORES-1:0] tx_wdat_ready_o;
  input logic [CORES*BEAT_W-1:0] tx_wdat_data_i;
  input logic [CORES-1:0] tx_rsp_valid_o;

  input logic snp_fan_valid_o;
  input logic [SNPOP_W-1:0] snp_fan_op_o;
  input logic [CORES-1:0] snp_vrd_valid_i;
  input logic [CORES*VRD_W-1:0] snp_vrd_i;
  input logic snp_res_valid_o;
  input logic snp_res_retry_o;
  input logic [LINE_W-1:0] snp_res_line_o;
  input logic [CORES-1:0] snp_data_valid_i;

  input logic [5:0] req_credits_q;
  input logic [5:0] wdat_credits_q;
  input logic grant;
  input logic [5:0] wdat_taken;
  input logic wdat_owed_q;


  localparam int CREDIT_MAX = (1 << CREDIT_W) - 1;
  localparam int WQ_DEPTH = 16;
  localparam int SQ_DEPTH = 16;
  localparam int FQ_DEPTH = 16;
  localparam int CNT_W = 8;
  localparam logic [BE_W-1:0] CAS_BE = 32'h0000_ffff;

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Credits seen from the home
  int req_shadow;
  int wdat_shadow;
  int snp_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_shadow  <= 0;
      wdat_shadow <= 0;
      snp_shadow  <= 0;
    end else begin
      req_shadow  <= req_shadow + int'(req_credit_i) - int'(req_valid_o);
      wdat_shadow <= wdat_shadow + int'(wdat_credit_i) - int'(wdat_valid_o);
      snp_shadow  <= snp_shadow + int'(snp_credit_o) - int'(snp_valid_i && link_active_o);
    end
  end

  a_req_credit :
  assert property (req_valid_o |-> req_shadow > 0)
  else $error("REQ sent without a credit");

  a_wdat_credit :
  assert property (wdat_valid_o |-> wdat_shadow > 0)
  else $error("WDAT beat sent without a credit");

  a_req_shadow_match :
  assert property (req_shadow == int'(req_credits_q) + int'(req_valid_o))
  else $error("REQ credit count disagrees with the home");

  a_req_credit_overflow :
  assert property (req_credit_i && !grant |-> req_credits_q != CREDIT_W'(CREDIT_MAX))
  else $error("REQ credit counter overflows");

  a_req_credit_underflow :
  assert property (grant |-> req_credits_q != '0)
  else $error("REQ credit counter goes negative");

  a_wdat_credit_overflow :
  assert property (wdat_credit_i |-> int'(wdat_credits_q) + 1 - int'(wdat_taken) <= CREDIT_MAX)
  else $error("WDAT credit counter overflows");

  a_wdat_credit_underflow :
  assert property (int'(wdat_taken) <= int'(wdat_credits_q))
  else $error("WDAT credit counter goes negative");

  // The home must not snoop past its credits
  a_snp_credit :
  assert property (snp_valid_i && link_active_o |-> snp_shadow > 0)
  else $error("snoop received without a credit");

  a_snp_credit_range :
  assert property (snp_shadow <= SNP_CREDITS)
  else $error("more snoop credits returned than buffer entries");

  // Link down
  a_rsp_ignored :
  assert property (rsp_valid_i && !link_active_o |=> !wk_rsp_valid_o && !ad_rsp_valid_o && tx_rsp_valid_o == '0)
  else $error("RSP taken while the link is down");

  a_rsp_routed :
  assert property (rsp_valid_i && link_active_o |=> $onehot(
      {wk_rsp_valid_o, ad_rsp_valid_o, tx_rsp_valid_o}
  ))
  else $error("RSP beat not routed to exactly one port");

  a_link_quiet :
  assert property (!link_active_o |-> !req_valid_o && !wdat_valid_o && !snp_credit_o && !srsp_valid_o)
  else $error("traffic while the link is down");

  // Accepted requests become REQ beats
  a_walk_req :
  assert property (wk_req_valid_i && wk_req_ready_o |=> req_valid_o && req_op_o == REQ_READ_ONCE
      && req_addr_o == {$past(
      wk_req_addr_i[47:6]
  ), 6'd0} && req_txid_o == {RID_WALK, $past(
      wk_req_id_i
  )})
  else $error("walker read not sent as accepted");

  a_cas_req :
  assert property (ad_req_valid_i && ad_req_ready_o |=> req_valid_o && req_op_o == REQ_CAS
      && req_addr_o == {$past(
      ad_req_addr_i[47:3]
  ), 3'd0} && req_txid_o == {RID_ADUPD, $past(
      ad_req_id_i
  )})
  else $error("CAS not sent as accepted");

  a_one_grant :
  assert property ($onehot0(
      {
        wk_req_valid_i && wk_req_ready_o,
        ad_req_valid_i && ad_req_ready_o,
        tx_req_valid_i & tx_req_ready_o
      }
  ))
  else $error("more than one request accepted in a cycle");

  a_req_pulse :
  assert property (req_valid_o |-> $past(grant))
  else $error("REQ beat without a grant");

  // WDAT order
  // Every WriteBack or CAS accepted queues its expected beats here, so a
  // WDAT beat must match the oldest one.
  logic         wq_cas       [WQ_DEPTH];
  logic [127:0] wq_data      [WQ_DEPTH];
  logic [  2:0] wq_core      [WQ_DEPTH];
  int           wq_head;
  int           wq_tail;
  logic         wq_second;
  logic         tx_wb_take;
  logic [  2:0] tx_wb_core;
  logic         wdat_pending;
  logic [255:0] wb_beat_q;
  logic         wb_beat_seen;
  logic [  2:0] wb_beat_core;

  always_comb begin
    tx_wb_take = 1'b0;
    tx_wb_core = '0;
    for (int c = 0; c < CORES; c++) begin
      if (tx_req_valid_i[c] && tx_req_ready_o[c] && tx_req_op_i[c*3+:3] == REQ_WRITE_BACK) begin
        tx_wb_take = 1'b1;
        tx_wb_core = 3'(c);
      end
    end
  end

  assign wdat_pending = wq_head != wq_tail;

  // Beats accepted but not yet on WDAT
  int wq_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_beats <= 0;
    end else begin
      wq_beats <= wq_beats + (ad_req_valid_i && ad_req_ready_o ? 1 : 0) + (tx_wb_take ? 2 : 0)
          - int'(wdat_valid_o && wdat_pending);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_head <= 0;
      wq_tail <= 0;
      wq_second <= 1'b0;
      wb_beat_seen <= 1'b0;
    end else begin
      wb_beat_seen <= 1'b0;
      for (int c = 0; c < CORES; c++) begin
        if (tx_wdat_valid_i[c] && tx_wdat_ready_o[c]) begin
          wb_beat_q <= tx_wdat_data_i[c*256+:256];
          wb_beat_core <= 3'(c);
          wb_beat_seen <= 1'b1;
        end
      end
      if (ad_req_valid_i && ad_req_ready_o) begin
        wq_cas[wq_tail%WQ_DEPTH] <= 1'b1;
        wq_data[wq_tail%WQ_DEPTH] <= {ad_req_new_i, ad_req_cmp_i};
        wq_core[wq_tail%WQ_DEPTH] <= ad_req_core_i;
        wq_tail <= wq_tail + 1;
      end else if (tx_wb_take) begin
        wq_cas[wq_tail%WQ_DEPTH] <= 1'b0;
        wq_core[wq_tail%WQ_DEPTH] <= tx_wb_core;
        wq_tail <= wq_tail + 1;
      end
      if (wdat_valid_o && wdat_pending) begin
        if (wq_cas[wq_head%WQ_DEPTH] || wq_second) begin
          wq_head   <= wq_head + 1;
          wq_second <= 1'b0;
        end else begin
          wq_second <= 1'b1;
        end
      end
    end
  end

  a_wdat_expected :
  assert property (wdat_valid_o |-> wdat_pending)
  else $error("WDAT beat with no WriteBack or CAS outstanding");

  a_wdat_cas :
  assert property (wdat_valid_o && wdat_pending && wq_cas[wq_head%WQ_DEPTH] |->
      wdat_last_o && wdat_be_o == CAS_BE && wdat_data_o == {128'd0, wq_data[wq_head%WQ_DEPTH]})
  else $error("CAS beat out of order or malformed");

  a_wdat_wb :
  assert property (wdat_valid_o && wdat_pending && !wq_cas[wq_head%WQ_DEPTH] |->
      wdat_last_o == wq_second && wdat_be_o == '1 && wb_beat_seen
      && wb_beat_core == wq_core[wq_head%WQ_DEPTH] && wdat_data_o == wb_beat_q)
  else $error("WriteBack beat out of order or malformed");

  // A WriteBack can be sent with one free WDAT credit and owe the second.
  // The home's count must then cover the free credits and every queued beat
  // but the owed one, and nothing else with data is granted until it is paid.
  a_wdat_shadow_match :
  assert property (wdat_shadow == int'(wdat_credits_q) + wq_beats - int'(wdat_owed_q))
  else $error("WDAT credit count disagrees with the home");

  a_wdat_owed_empty :
  assert property (wdat_owed_q |-> wdat_credits_q == '0)
  else $error("WDAT credit owed while credits are free");

  a_wdat_owed_no_grant :
  assert property (wdat_owed_q |-> !(ad_req_valid_i && ad_req_ready_o) && !tx_wb_take)
  else $error("CAS or WriteBack granted while a WDAT credit is owed");

  a_tx_wdat_one :
  assert property ($onehot0(tx_wdat_ready_o))
  else $error("WriteBack data offered to more than one core");

  // Snoop responses
  // Accepted snoop ids queue here, and every response must answer the
  // oldest one. ACK_DATA counts once, on its second beat.
  logic [5:0] sq_id[SQ_DEPTH];
  int sq_head;
  int sq_tail;
  logic srsp_done;

  assign srsp_done = srsp_valid_o && (srsp_resp_o != SRSP_ACK_DATA || srsp_beat_o);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_head <= 0;
      sq_tail <= 0;
    end else begin
      if (snp_valid_i && link_active_o) begin
        sq_id[sq_tail%SQ_DEPTH] <= snp_id_i;
        sq_tail <= sq_tail + 1;
      end
      if (srsp_done) begin
        sq_head <= sq_head + 1;
      end
    end
  end

  a_srsp_one_each :
  assert property (srsp_valid_o |-> sq_head != sq_tail && srsp_id_o == sq_id[sq_head%SQ_DEPTH])
  else $error("snoop response with no matching snoop");

  a_srsp_beats :
  assert property (srsp_valid_o && srsp_resp_o == SRSP_ACK_DATA && !srsp_beat_o |=>
      srsp_valid_o && srsp_resp_o == SRSP_ACK_DATA && srsp_beat_o && $stable(
      srsp_id_o
  ))
  else $error("ACK_DATA beats not in consecutive cycles");

  a_srsp_beat_order :
  assert property (srsp_valid_o && srsp_beat_o |-> $past(srsp_valid_o && !srsp_beat_o))
  else $error("ACK_DATA beat 1 without beat 0");

  a_srsp_outstanding :
  assert property (sq_tail - sq_head <= SNP_CREDITS + 4)
  else $error("more snoops outstanding than the buffer and ring hold");

  // Fan-out and verdicts
  logic [CNT_W-1:0] fanned_q;
  logic [CNT_W-1:0] resolved_q;
  logic [CNT_W-1:0] verdicts_q [CORES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fanned_q   <= '0;
      resolved_q <= '0;
      for (int c = 0; c < CORES; c++) verdicts_q[c] <= '0;
    end else begin
      fanned_q   <= fanned_q + CNT_W'(snp_fan_valid_o);
      resolved_q <= resolved_q + CNT_W'(snp_res_valid_o);
      for (int c = 0; c < CORES; c++) verdicts_q[c] <= verdicts_q[c] + CNT_W'(snp_vrd_valid_i[c]);
    end
  end

  a_data_one_owner :
  assert property ($onehot0(snp_data_valid_i))
  else $error("snoop data from more than one core in a cycle");

  generate
    for (genvar c = 0; c < CORES; c++) begin : g_core
      a_verdict_owed :
      assert property (snp_vrd_valid_i[c] |->
          CNT_W'(verdicts_q[c] - resolved_q) < CNT_W'(fanned_q + CNT_W'(snp_fan_valid_o) - resolved_q))
      else $error("verdict from core %0d without a snoop", c);

      a_res_after_all :
      assert property (snp_res_valid_o |-> verdicts_q[c] != resolved_q)
      else $error("snoop resolved before core %0d gave its verdict", c);
    end
  endgenerate

  a_res_after_fan :
  assert property (snp_res_valid_o |-> fanned_q != resolved_q)
  else $error("snoop resolved that was never broadcast");

  // Committed lines taken by a merged result
  // Snoops resolve in the order they were broadcast, and each core's
  // verdicts come in that order too, so both are kept by sequence number. A
  // core gives up its committed line when the result is not RETRY, the snoop
  // is a SnpShared or SnpUnique and the core answered with data.
  logic [SNPOP_W-1:0] fan_op_q[FQ_DEPTH];
  logic [VRD_W-1:0] vrd_q[CORES][FQ_DEPTH];
  logic [CORES-1:0] snp_takes;

  always_ff @(posedge clk) begin
    if (snp_fan_valid_o) fan_op_q[int'(fanned_q)%FQ_DEPTH] <= snp_fan_op_o;
    for (int c = 0; c < CORES; c++) begin
      if (snp_vrd_valid_i[c]) vrd_q[c][int'(verdicts_q[c])%FQ_DEPTH] <= snp_vrd_i[c*VRD_W+:VRD_W];
    end
  end

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      snp_takes[c] = snp_res_valid_o && !snp_res_retry_o
          && fan_op_q[int'(resolved_q)%FQ_DEPTH] != SNP_ONCE
          && vrd_q[c][int'(resolved_q)%FQ_DEPTH] == VRD_DATA;
    end
  end

  a_snp_in_flight :
  assert property (CNT_W'(fanned_q - resolved_q) <= CNT_W'(FQ_DEPTH))
  else $error("more snoops between broadcast and result than the checker keeps");

  // Valid and ready on the internal ports
  a_wk_stable :
  assert property (wk_req_valid_i && !wk_req_ready_o |=> wk_req_valid_i && $stable(
      wk_req_addr_i
  ) && $stable(
      wk_req_core_i
  ) && $stable(
      wk_req_id_i
  ))
  else $error("walker request changed before it was accepted");

  a_ad_stable :
  assert property (ad_req_valid_i && !ad_req_ready_o |=> ad_req_valid_i && $stable(
      ad_req_addr_i
  ) && $stable(
      ad_req_core_i
  ) && $stable(
      ad_req_id_i
  ) && $stable(
      ad_req_cmp_i
  ) && $stable(
      ad_req_new_i
  ))
  else $error("CAS request changed before it was accepted");

  generate
    for (genvar c = 0; c < CORES; c++) begin : g_tx
      wire [2:0] op = tx_req_op_i[c*3+:3];
      wire [LINE_W-1:0] line = tx_req_line_i[c*LINE_W+:LINE_W];
      wire [7:0] id = tx_req_id_i[c*8+:8];
      wire waiting = tx_req_valid_i[c] && !tx_req_ready_o[c];
      wire wb_taken = op == REQ_WRITE_BACK && snp_takes[c] && snp_res_line_o == line;

      // A transaction set withdraws a waiting WriteBack only in the cycle of
      // the merged result that takes its committed line. We index the ports by
      // core here instead of naming the wires above, because the coverage
      // build in Verilator 5.052 keeps one set of past values for wires local
      // to the loop and samples it from core 0 only.
      a_tx_stable :
      assert property (tx_req_valid_i[c] && !tx_req_ready_o[c]
          && !(tx_req_op_i[c*3+:3] == REQ_WRITE_BACK && snp_takes[c]
          && snp_res_line_o == tx_req_line_i[c*LINE_W+:LINE_W])
          |=> tx_req_valid_i[c] && $stable(
          tx_req_op_i[c*3+:3]
      ) && $stable(
          tx_req_line_i[c*LINE_W+:LINE_W]
      ) && $stable(
          tx_req_id_i[c*8+:8]
      ))
      else $error("transaction request of core %0d changed before it was accepted", c);

      // A withdrawn WriteBack never reaches REQ, until the set shows a request
      // with its id again
      logic taken_q;
      logic [2:0] taken_op_q;
      logic [LINE_W-1:0] taken_line_q;
      logic [7:0] taken_id_q;
      logic withdrawn_q;
      logic [LINE_W-1:0] withdrawn_line_q;
      logic [7:0] withdrawn_id_q;
      wire same = tx_req_valid_i[c] && op == taken_op_q && line == taken_line_q && id == taken_id_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          taken_q <= 1'b0;
          withdrawn_q <= 1'b0;
        end else begin
          taken_q <= waiting && wb_taken;
          taken_op_q <= op;
          taken_line_q <= line;
          taken_id_q <= id;
          if (taken_q && !same && !(tx_req_valid_i[c] && id == taken_id_q)) begin
            withdrawn_q <= 1'b1;
            withdrawn_line_q <= taken_line_q;
            withdrawn_id_q <= taken_id_q;
          end else if (tx_req_valid_i[c] && id == withdrawn_id_q) begin
            withdrawn_q <= 1'b0;
          end
        end
      end

      a_tx_withdrawn_wb :
      assert property (withdrawn_q && req_valid_o |-> !(req_op_o == REQ_WRITE_BACK
          && req_txid_o == {RID_TXSET, 3'(c), withdrawn_id_q[4:0]}
          && req_addr_o == {withdrawn_line_q, 6'd0}))
      else $error("WriteBack of core %0d reached REQ after it was withdrawn", c);

      a_tx_wdat_stable :
      assert property (tx_wdat_valid_i[c] && !tx_wdat_ready_o[c] |=> tx_wdat_valid_i[c] && $stable(
          tx_wdat_data_i[c*256+:256]
      ))
      else $error("WriteBack beat of core %0d changed before it was accepted", c);

      a_tx_ready_only_valid :
      assert property (tx_req_ready_o[c] |-> tx_req_valid_i[c])
      else $error("transaction request of core %0d granted without valid", c);

    end
  endgenerate

  a_wk_ready_only_valid :
  assert property (wk_req_ready_o |-> wk_req_valid_i)
  else $error("walker request granted without valid");

  a_ad_ready_only_valid :
  assert property (ad_req_ready_o |-> ad_req_valid_i)
  else $error("CAS request granted without valid");

  // Error reports follow a response beat with its error flag
  a_err_after_rsp :
  assert property (err_valid_o |-> $past(rsp_valid_i && rsp_err_i && link_active_o, 2))
  else $error("error report without a failed response beat");

endmodule

bind skh_mport skh_mport_chk #(
    .CORES(CORES)
) u_skh_mport_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid_o(req_valid_o),
    .req_credit_i(req_credit_i),
    .req_op_o(req_op_o),
    .req_addr_o(req_addr_o),
    .req_txid_o(req_txid_o),
    .wdat_valid_o(wdat_valid_o),
    .wdat_credit_i(wdat_credit_i),
    .wdat_data_o(wdat_data_o),
    .wdat_be_o(wdat_be_o),
    .wdat_last_o(wdat_last_o),
    .rsp_valid_i(rsp_valid_i),
    .rsp_err_i(rsp_err_i),
    .err_valid_o(err_valid_o),
    .snp_valid_i(snp_valid_i),
    .snp_credit_o(snp_credit_o),
    .snp_id_i(snp_id_i),
    .srsp_valid_o(srsp_valid_o),
    .srsp_id_o(srsp_id_o),
    .srsp_resp_o(srsp_resp_o),
    .srsp_beat_o(srsp_beat_o),
    .link_active_o(link_active_o),
    .wk_req_valid_i(wk_req_valid_i),
    .wk_req_ready_o(wk_req_ready_o),
    .wk_req_addr_i(wk_req_addr_i),
    .wk_req_core_i(wk_req_core_i),
    .wk_req_id_i(wk_req_id_i),
    .wk_rsp_valid_o(wk_rsp_valid_o),
    .ad_req_valid_i(ad_req_valid_i),
    .ad_req_ready_o(ad_req_ready_o),
    .ad_req_addr_i(ad_req_addr_i),
    .ad_req_core_i(ad_req_core_i),
    .ad_req_id_i(ad_req_id_i),
    .ad_req_cmp_i(ad_req_cmp_i),
    .ad_req_new_i(ad_req_new_i),
    .ad_rsp_valid_o(ad_rsp_valid_o),
    .tx_req_valid_i(tx_req_valid_i),
    .tx_req_ready_o(tx_req_ready_o),
    .tx_req_op_i(tx_req_op_i),
    .tx_req_line_i(tx_req_line_i),
    .tx_req_id_i(tx_req_id_i),
    .tx_wdat_valid_i(tx_wdat_valid_i),
    .tx_wdat_ready_o(tx_wdat_ready_o),
    .tx_wdat_data_i(tx_wdat_data_i),
    .tx_rsp_valid_o(tx_rsp_valid_o),
    .snp_fan_valid_o(snp_fan_valid_o),
    .snp_fan_op_o(snp_fan_op_o),
    .snp_vrd_valid_i(snp_vrd_valid_i),
    .snp_vrd_i(snp_vrd_i),
    .snp_res_valid_o(snp_res_valid_o),
    .snp_res_retry_o(snp_res_retry_o),
    .snp_res_line_o(snp_res_line_o),
    .snp_data_valid_i(snp_data_valid_i),
    .req_credits_q(req_credits_q),
    .wdat_credits_q(wdat_credits_q),
    .grant(grant),
    .wdat_taken(wdat_taken),
    .wdat_owed_q(wdat_owed_q)
);
