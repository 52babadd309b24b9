// TLB: the answer comes three cycles after the broadcast with its tag, and
// a shootdown abort is raised in the cycle before it. A suspension of a live
// transaction gets at most one suspend-rule abort request.
module l1tlb_prop (
    clk,
    rst_n,
    inv_valid_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o,
    abort_shoot,
    abort_susp,
    tx_active_i,
    tx_susp_i,
    tx_abort_i,
    tx_abort_req_o,
    tx_abort_reason_o
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic inv_valid_i;
  input logic [SD_TAG_W-1:0] inv_tag_i;
  input logic inv_done_o;
  input logic [SD_TAG_W-1:0] inv_done_tag_o;
  input logic [1:0] abort_shoot;
  input logic [1:0] abort_susp;
  input logic tx_active_i;
  input logic tx_susp_i;
  input logic tx_abort_i;
  input logic tx_abort_req_o;
  input logic [ABR_W-1:0] tx_abort_reason_o;

  logic started = 1'b0;
  logic [2:0] sent_q = '0;
  logic [SD_TAG_W-1:0] tag_q[3];
  logic [1:0] marked_q = '0;
  logic asked_q = 1'b0;
  logic refused_q = 1'b0;
  logic held_q = 1'b0;
  wire held = tx_susp_i && tx_active_i && !tx_abort_i;
  wire susp_req = tx_abort_req_o && tx_abort_reason_o == ABR_SUSPEND;

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    sent_q   <= rst_n ? {sent_q[1:0], inv_valid_i} : '0;
    tag_q[0] <= inv_tag_i;
    tag_q[1] <= tag_q[0];
    tag_q[2] <= tag_q[1];
    marked_q <= rst_n ? {marked_q[0], |abort_shoot} : '0;
    refused_q <= rst_n && (|abort_susp);
    held_q <= rst_n && held;
    asked_q <= rst_n && held && ((susp_req && held_q) || asked_q);
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_comb begin
    if (started && rst_n) begin
      p_done_timing : assert (inv_done_o == sent_q[2]);
      if (inv_done_o) begin
        p_done_tag : assert (inv_done_tag_o == tag_q[2]);
      end
      if (marked_q[0]) begin
        p_abort_raised : assert (tx_abort_req_o && tx_abort_reason_o == ABR_SHOOTDOWN);
      end
      if (susp_req) begin
        p_susp_cause : assert (refused_q);
        p_susp_once : assert (!asked_q);
      end
    end
  end

endmodule

bind skh_l1tlb l1tlb_prop u_l1tlb_prop (
    .clk(clk),
    .rst_n(rst_n),
    .inv_valid_i(inv_valid_i),
    .inv_tag_i(inv_tag_i),
    .inv_done_o(inv_done_o),
    .inv_done_tag_o(inv_done_tag_o),
    .abort_shoot(abort_shoot),
    .abort_susp(abort_susp),
    .tx_active_i(tx_active_i),
    .tx_susp_i(tx_susp_i),
    .tx_abort_i(tx_abort_i),
    .tx_abort_req_o(tx_abort_req_o),
    .tx_abort_reason_o(tx_abort_reason_o)
);
