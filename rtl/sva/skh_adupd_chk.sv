// Checker for skh_adupd
module skh_adupd_chk #(
    parameter CORES   = 8,
    parameter WALKERS = 6
) (
    clk,
    rst_n,
    wk_req_valid_i,
    wk_req_ready_o,
    wk_req_log_i,
    wk_req_walker_i,
    wk_req_core_i,
    wk_rsp_valid_o,
    wk_rsp_walker_o,
    wk_rsp_status_o,
    wk_drop_i,
    mp_req_valid_o,
    mp_req_ready_i,
    mp_req_addr_o,
    mp_req_core_o,
    mp_req_id_o,
    mp_req_cmp_o,
    mp_req_new_o,
    mp_rsp_valid_i,
    mp_rsp_id_i,
    tx_active_i,
    tx_apply_i,
    tx_applied_o,
    tx_abort_i,
    tx_abort_req_o,
    tx_abort_reason_o,
    ts_valid_o,
    ts_ready_i,
    ts_addr_o,
    ts_cmp_o,
    ts_new_o,
    set_req_valid_i,
    set_req_ready_i,
    set_req_op_i,
    set_rsp_valid_i,
    set_rsp_op_i,
    set_req_hold_o
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic wk_req_valid_i;
  input logic wk_req_ready_o;
  input logic wk_req_log_i;
  input logic [WK_W-1:0] wk_req_walker_i;
  input logic [CORE_W-1:0] wk_req_core_i;
  input logic wk_rsp_valid_o;
  input logic [WK_W-1:0] wk_rsp_walker_o;
  input logic [ADS_W-1:0] wk_rsp_status_o;
  input logic [WALKERS-1:0] wk_drop_i;

  input logic mp_req_valid_o;
  input logic mp_req_ready_i;
  input logic [PA_W-1:0] mp_req_addr_o;
  input logic [CORE_W-1:0] mp_req_core_o;
  input logic [PORT_ID_W-1:0] mp_req_id_o;
  input logic [PTE_VALUE_W-1:0] mp_req_cmp_o;
  input logic [PTE_VALUE_W-1:0] mp_req_new_o;
  input logic mp_rsp_valid_i;
  input logic [PORT_ID_W-1:0] mp_rsp_id_i;

  input logic [CORES-1:0] tx_active_i;
  input logic [CORES-1:0] tx_apply_i;
  input logic [CORES-1:0] tx_applied_o;
  input logic [CORES-1:0] tx_abort_i;
  input logic [CORES-1:0] tx_abort_req_o;
  input logic [CORES*ABR_W-1:0] tx_abort_reason_o;

  input logic [CORES-1:0] ts_valid_o;
  input logic [CORES-1:0] ts_ready_i;
  input logic [CORES*PA_W-1:0] ts_addr_o;
  input logic [CORES*PTE_VALUE_W-1:0] ts_cmp_o;
  input logic [CORES*PTE_VALUE_W-1:0] ts_new_o;

  input logic [CORES-1:0] set_req_valid_i;
  input logic [CORES-1:0] set_req_ready_i;
  input logic [CORES*REQOP_W-1:0] set_req_op_i;
  input logic [CORES-1:0] set_rsp_valid_i;
  input logic [CORES*RSPOP_W-1:0] set_rsp_op_i;
  input logic [CORES-1:0] set_req_hold_o;

  localparam [PORT_ID_W-1:0] ID_LAST = PORT_ID_W'(WALKERS - 1);

  wire  req_take = wk_req_valid_i && wk_req_ready_o;
  wire  cas_take = mp_req_valid_o && mp_req_ready_i;

  // Reset
  // Sampled on the falling edge, as in the other checkers, because a
  // simulation that starts in reset applies it to the flops only at the first
  // rising edge.
  // verilator lint_off SYNCASYNCNET
  // First rising edge in reset
  // Before it the flops still hold their random start values, so the check
  // begins only once one has been seen.
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(negedge clk) reset_seen_q && !rst_n |-> !wk_req_ready_o && !wk_rsp_valid_o && !mp_req_valid_o
                   && ts_valid_o == '0 && tx_applied_o == '0 && tx_abort_req_o == '0)
  else $error("port not quiet in reset");
  // verilator lint_on SYNCASYNCNET

  default clocking cb @(posedge clk);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Memory port request held until taken
  a_mp_stable :
  assert property (mp_req_valid_o && !mp_req_ready_i |=> mp_req_valid_o && $stable(
      {mp_req_addr_o, mp_req_core_o, mp_req_id_o, mp_req_cmp_o, mp_req_new_o}
  ))
  else $error("CAS request changed or withdrawn before it was taken");

  a_mp_id :
  assert property (mp_req_valid_o |-> mp_req_id_o <= ID_LAST)
  else $error("CAS id %0d is not a walker", mp_req_id_o);

  // One request a walker, answered once, with a status of its kind
  logic [WALKERS-1:0] busy_q;
  logic [WALKERS-1:0] is_log_q;
  logic [WALKERS-1:0] cas_out_q;
  logic [ CORE_W-1:0] cas_core_q[WALKERS];
  logic [ LINE_W-1:0] cas_line_q[WALKERS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      is_log_q <= '0;
      cas_out_q <= '0;
    end else begin
      for (int w = 0; w < WALKERS; w++) begin
        if (req_take && wk_req_walker_i == WK_W'(w)) begin
          busy_q[w]   <= 1'b1;
          is_log_q[w] <= wk_req_log_i;
        end else if (wk_rsp_valid_o && wk_rsp_walker_o == WK_W'(w)) begin
          busy_q[w] <= 1'b0;
        end

        if (cas_take && mp_req_id_o == PORT_ID_W'(w)) begin
          cas_out_q[w]  <= 1'b1;
          cas_core_q[w] <= mp_req_core_o;
          cas_line_q[w] <= mp_req_addr_o[PA_W-1:LINE_OFS_W];
        end else if (mp_rsp_valid_i && mp_rsp_id_i == PORT_ID_W'(w)) begin
          cas_out_q[w] <= 1'b0;
        end
      end
    end
  end

  a_walker_once :
  assert property (req_take |-> !busy_q[wk_req_walker_i])
  else $error("walker %0d sent a second request", wk_req_walker_i);

  a_answer_owed :
  assert property (wk_rsp_valid_o |-> busy_q[wk_rsp_walker_o])
  else $error("answer to walker %0d, which has no request", wk_rsp_walker_o);

  a_cas_status :
  assert property (wk_rsp_valid_o && !is_log_q[wk_rsp_walker_o] |-> wk_rsp_status_o != ADS_ABORTED)
  else $error("compare-and-set answered aborted");

  a_log_status :
  assert property (wk_rsp_valid_o && is_log_q[wk_rsp_walker_o]
      |-> wk_rsp_status_o == ADS_OK || wk_rsp_status_o == ADS_ABORTED)
  else $error("deferred update answered %0d", wk_rsp_status_o);

  // Log requests caught by an abort
  // A log request whose core aborts or has no active transaction in any cycle
  // from the one it is first shown in up to the one it is handled in belongs
  // to a finished transaction.
  logic [CORES-1:0] tx_gone;
  logic in_doomed_q;
  logic in_gone;
  logic [WALKERS-1:0] doomed_q;
  logic [CORE_W-1:0] log_core_q[WALKERS];

  function automatic logic gone_of(logic [CORE_W-1:0] core);
    gone_of = 1'b0;
    for (int c = 0; c < CORES; c++) begin
      if (core == CORE_W'(c)) gone_of = tx_gone[c];
    end
  endfunction

  assign tx_gone = tx_abort_i | ~tx_active_i;
  assign in_gone = wk_req_log_i && (in_doomed_q || gone_of(wk_req_core_i));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_doomed_q <= 1'b0;
      doomed_q <= '0;
    end else begin
      in_doomed_q <= wk_req_valid_i && !wk_req_ready_o && in_gone;
      for (int w = 0; w < WALKERS; w++) begin
        if (req_take && wk_req_walker_i == WK_W'(w)) begin
          doomed_q[w]   <= in_gone;
          log_core_q[w] <= wk_req_core_i;
        end else if (busy_q[w] && is_log_q[w] && gone_of(log_core_q[w])) begin
          doomed_q[w] <= 1'b1;
        end
      end
    end
  end

  a_doomed_log :
  assert property (wk_rsp_valid_o && is_log_q[wk_rsp_walker_o] && doomed_q[wk_rsp_walker_o]
      |-> wk_rsp_status_o == ADS_ABORTED && !tx_abort_req_o[log_core_q[wk_rsp_walker_o]])
  else
    $error(
        "walker %0d: finished log request answered %0d or aborting",
        wk_rsp_walker_o,
        wk_rsp_status_o
    );

  // The log drops a restarted walk's entries in the next cycle, so the
  // restart must come after the walk's last update was answered
  a_drop_idle :
  assert property ((wk_drop_i & busy_q) == '0)
  else $error("walk restart with an A/D request of its walker outstanding");

  a_cas_kind :
  assert property (cas_take |-> busy_q[mp_req_id_o[WK_W-1:0]] && !is_log_q[mp_req_id_o[WK_W-1:0]])
  else $error("CAS sent for walker %0d, which has no compare-and-set", mp_req_id_o);

  a_cas_answer_owed :
  assert property (mp_rsp_valid_i |-> mp_rsp_id_i <= ID_LAST && cas_out_q[mp_rsp_id_i[WK_W-1:0]])
  else $error("CAS answer for id %0d, which has none out", mp_rsp_id_i);

  // Per-core apply, handover and abort requests
  genvar gc;
  generate
    for (gc = 0; gc < CORES; gc = gc + 1) begin : g_core
      logic apply_q;
      logic asked_q;
      logic [ADLOG_ENTRIES-1:0] sent_q;
      logic [LINE_W-1:0] sent_line_q[ADLOG_ENTRIES];
      logic [ADLOG_W:0] sent_count_q;
      logic ending;
      logic send_take;
      logic [LINE_W-1:0] send_line;
      logic [LINE_W-1:0] take_line;
      logic line_out;
      logic line_sent;
      wire [ABR_W-1:0] reason = tx_abort_reason_o[gc*ABR_W+:ABR_W];
      wire ru_take = set_req_valid_i[gc] && set_req_ready_i[gc]
          && set_req_op_i[gc*REQOP_W+:REQOP_W] == REQ_READ_UNIQUE;
      wire ru_beat = set_rsp_valid_i[gc] && set_rsp_op_i[gc*RSPOP_W+:RSPOP_W] == RSP_DATA;
      logic [7:0] ru_beats_q;
      logic cas_mine;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ru_beats_q <= '0;
        end else begin
          ru_beats_q <= ru_beats_q + (ru_take ? 8'd2 : 8'd0) - {7'd0, ru_beat};
        end
      end

      always_comb begin
        cas_mine = mp_req_valid_o && mp_req_core_o == CORE_W'(gc);
        for (int w = 0; w < WALKERS; w++) begin
          if (cas_out_q[w] && cas_core_q[w] == CORE_W'(gc)) cas_mine = 1'b1;
        end
      end

      assign ending = !tx_active_i[gc] || tx_abort_i[gc];
      assign send_take = ts_valid_o[gc] && ts_ready_i[gc];
      assign send_line = ts_addr_o[gc*PA_W+LINE_OFS_W+:LINE_W];
      assign take_line = mp_req_addr_o[PA_W-1:LINE_OFS_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          apply_q <= 1'b0;
          asked_q <= 1'b0;
          sent_q <= '0;
          sent_count_q <= '0;
        end else if (ending) begin
          apply_q <= 1'b0;
          asked_q <= 1'b0;
          sent_q <= '0;
          sent_count_q <= '0;
        end else begin
          if (tx_apply_i[gc]) begin
            apply_q <= 1'b1;
          end else if (tx_applied_o[gc]) begin
            apply_q <= 1'b0;
          end

          if (tx_abort_req_o[gc]) begin
            asked_q <= 1'b1;
          end

          if (send_take && sent_count_q < (ADLOG_W + 1)'(ADLOG_ENTRIES)) begin
            sent_q[sent_count_q[ADLOG_W-1:0]] <= 1'b1;
            sent_line_q[sent_count_q[ADLOG_W-1:0]] <= send_line;
            sent_count_q <= sent_count_q + 1'b1;
          end
        end
      end

      always_comb begin
        line_out  = 1'b0;
        line_sent = 1'b0;
        for (int w = 0; w < WALKERS; w++) begin
          if (cas_out_q[w] && cas_core_q[w] == CORE_W'(gc) && cas_line_q[w] == send_line) begin
            line_out = 1'b1;
          end
        end
        for (int e = 0; e < ADLOG_ENTRIES; e++) begin
          if (sent_q[e] && sent_line_q[e] == take_line) begin
            line_sent = 1'b1;
          end
        end
      end

      a_ts_stable :
      assert property (ts_valid_o[gc] && !ts_ready_i[gc] && !ending |=> ts_valid_o[gc] && $stable(
          {
            ts_addr_o[gc*PA_W+:PA_W],
            ts_cmp_o[gc*PTE_VALUE_W+:PTE_VALUE_W],
            ts_new_o[gc*PTE_VALUE_W+:PTE_VALUE_W]
          }
      ))
      else $error("core %0d: log entry changed or withdrawn before the set took it", gc);

      a_ts_in_apply :
      assert property (ts_valid_o[gc] |-> apply_q)
      else $error("core %0d: log entry offered outside the apply", gc);

      a_ts_count :
      assert property (send_take |-> sent_count_q < (ADLOG_W + 1)'(ADLOG_ENTRIES))
      else $error("core %0d: more than eight entries handed over", gc);

      a_applied_owed :
      assert property (tx_applied_o[gc] |-> apply_q && !ts_valid_o[gc] && !tx_apply_i[gc])
      else $error("core %0d: applied without an apply or with an entry left", gc);

      a_applied_pulse :
      assert property (tx_applied_o[gc] |=> !tx_applied_o[gc])
      else $error("core %0d: applied held", gc);

      a_abort_reason :
      assert property (tx_abort_req_o[gc] |-> reason == ABR_AD_CONFLICT || reason == ABR_ADLOG_CAP)
      else $error("core %0d: abort request with reason %0d", gc, reason);

      a_abort_once :
      assert property (tx_abort_req_o[gc] |-> !asked_q)
      else $error("core %0d: second abort request in one transaction", gc);

      // No CAS and ReadUnique of one core out to one line together
      a_send_no_cas :
      assert property (send_take |-> !line_out)
      else $error("core %0d: entry handed over while a CAS to its line is out", gc);

      a_ru_without_cas :
      assert property (ru_take |-> !cas_mine)
      else $error("core %0d: ReadUnique taken while a CAS of the core is shown or out", gc);

      a_cas_without_ru :
      assert property (cas_take && mp_req_core_o == CORE_W'(gc) |-> ru_beats_q == '0 && !ru_take)
      else $error("core %0d: CAS taken while a ReadUnique of the core is out", gc);

      a_hold_with_cas :
      assert property (set_req_hold_o[gc] |-> cas_mine)
      else $error("core %0d: set request held without a CAS out", gc);

      a_hold_no_withdraw :
      assert property (set_req_valid_i[gc] && !set_req_hold_o[gc] && !set_req_ready_i[gc]
                       |=> !set_req_hold_o[gc])
      else $error("core %0d: set request shown to the memory port and then held", gc);

      a_cas_no_send :
      assert property (cas_take && mp_req_core_o == CORE_W'(gc) |-> !line_sent && !(send_take && send_line == take_line))
      else $error("core %0d: CAS sent to a line handed over to the set", gc);
    end
  endgenerate

endmodule

bind skh_adupd skh_adupd_chk #(
    .CORES  (CORES),
    .WALKERS(WALKERS)
) u_adupd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wk_req_valid_i(wk_req_valid_i),
    .wk_req_ready_o(wk_req_ready_o),
    .wk_req_log_i(wk_req_log_i),
    .wk_req_walker_i(wk_req_walker_i),
    .wk_req_core_i(wk_req_core_i),
    .wk_rsp_valid_o(wk_rsp_valid_o),
    .wk_rsp_walker_o(wk_rsp_walker_o),
    .wk_rsp_status_o(wk_rsp_status_o),
    .wk_drop_i(wk_drop_i),
    .mp_req_valid_o(mp_req_valid_o),
    .mp_req_ready_i(mp_req_ready_i),
    .mp_req_addr_o(mp_req_addr_o),
    .mp_req_core_o(mp_req_core_o),
    .mp_req_id_o(mp_req_id_o),
    .mp_req_cmp_o(mp_req_cmp_o),
    .mp_req_new_o(mp_req_new_o),
    .mp_rsp_valid_i(mp_rsp_valid_i),
    .mp_rsp_id_i(mp_rsp_id_i),
    .tx_active_i(tx_active_i),
    .tx_apply_i(tx_apply_i),
    .tx_applied_o(tx_applied_o),
    .tx_abort_i(tx_abort_i),
    .tx_abort_req_o(tx_abort_req_o),
    .tx_abort_reason_o(tx_abort_reason_o),
    .ts_valid_o(ts_valid_o),
    .ts_ready_i(ts_ready_i),
    .ts_addr_o(ts_addr_o),
    .ts_cmp_o(ts_cmp_o),
    .ts_new_o(ts_new_o),
    .set_req_valid_i(set_req_valid_i),
    .set_req_ready_i(set_req_ready_i),
    .set_req_op_i(set_req_op_i),
    .set_rsp_valid_i(set_rsp_valid_i),
    .set_rsp_op_i(set_rsp_op_i),
    .set_req_hold_o(set_req_hold_o)
);
