// Assertions for skh_wcache
module skh_wcache_chk (
    clk,
    rst_n,
    lk_valid_i,
    lk_gstage_i,
    lk_grant_o,
    s1_rsp_valid_o,
    g_rsp_valid_o,
    fl_valid_i,
    fl_gstage_i,
    fl_grant_o,
    inv_valid_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o
);

  parameter WALKERS = 6;

  `include "skh_defs.vh"

  localparam int RSP_DELAY = 3;

  input logic clk;
  input logic rst_n;
  input logic [WALKERS-1:0] lk_valid_i;
  input logic [WALKERS-1:0] lk_gstage_i;
  input logic [WALKERS-1:0] lk_grant_o;
  input logic [WALKERS-1:0] s1_rsp_valid_o;
  input logic [WALKERS-1:0] g_rsp_valid_o;
  input logic [WALKERS-1:0] fl_valid_i;
  input logic [WALKERS-1:0] fl_gstage_i;
  input logic [WALKERS-1:0] fl_grant_o;
  input logic inv_valid_i;
  input logic [SD_TAG_W-1:0] inv_tag_i;
  input logic inv_done_o;
  input logic [SD_TAG_W-1:0] inv_done_tag_o;

  default clocking cb @(posedge clk);
  endclocking
  // The disable condition only reads the reset, it does not flop it.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Grants
  logic [WALKERS-1:0] s1_lk_grant;
  logic [WALKERS-1:0] g_lk_grant;
  logic [WALKERS-1:0] s1_fl_grant;
  logic [WALKERS-1:0] g_fl_grant;

  assign s1_lk_grant = lk_grant_o & ~lk_gstage_i;
  assign g_lk_grant  = lk_grant_o & lk_gstage_i;
  assign s1_fl_grant = fl_grant_o & ~fl_gstage_i;
  assign g_fl_grant  = fl_grant_o & fl_gstage_i;

  a_lk_grant_requested :
  assert property ((lk_grant_o & ~lk_valid_i) == '0)
  else $error("lookup granted to a walker that did not ask");

  a_fl_grant_requested :
  assert property ((fl_grant_o & ~fl_valid_i) == '0)
  else $error("fill granted to a walker that did not ask");

  a_lk_grant_one :
  assert property ($onehot0(s1_lk_grant) && $onehot0(g_lk_grant))
  else $error("more than one lookup granted to a cache in a cycle");

  a_fl_grant_one :
  assert property ($onehot0(s1_fl_grant) && $onehot0(g_fl_grant))
  else $error("more than one fill granted to a cache in a cycle");

  a_lk_served :
  assert property ((|(lk_valid_i & ~lk_gstage_i)) |-> (|s1_lk_grant))
  else $error("stage-1 lookups waiting and none granted");

  a_lk_g_served :
  assert property ((|(lk_valid_i & lk_gstage_i)) |-> (|g_lk_grant))
  else $error("G-stage lookups waiting and none granted");

  // Cycles out of reset, so a lookup cut short by a reset is not looked for
  logic [RSP_DELAY-1:0] run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= '0;
    else run_q <= {run_q[RSP_DELAY-2:0], 1'b1};
  end

  // Every granted lookup is answered to its walker, and only those
  a_s1_answer :
  assert property (run_q[RSP_DELAY-1] |-> s1_rsp_valid_o == $past(s1_lk_grant, RSP_DELAY))
  else $error("stage-1 answer does not match the lookup granted three cycles before");

  a_g_answer :
  assert property (run_q[RSP_DELAY-1] |-> g_rsp_valid_o == $past(g_lk_grant, RSP_DELAY))
  else $error("G-stage answer does not match the lookup granted three cycles before");

  // Shootdown answer
  a_inv_done :
  assert property (inv_valid_i |=> inv_done_o && inv_done_tag_o == $past(inv_tag_i))
  else $error("walk caches did not answer one cycle after the apply cycle");

  a_inv_done_only :
  assert property (!inv_valid_i |=> !inv_done_o)
  else $error("walk-cache shootdown answer without a command");

endmodule

bind skh_wcache skh_wcache_chk #(
    .WALKERS(WALKERS)
) u_wcache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid_i(lk_valid_i),
    .lk_gstage_i(lk_gstage_i),
    .lk_grant_o(lk_grant_o),
    .s1_rsp_valid_o(s1_rsp_valid_o),
    .g_rsp_valid_o(g_rsp_valid_o),
    .fl_valid_i(fl_valid_i),
    .fl_gstage_i(fl_gstage_i),
    .fl_grant_o(fl_grant_o),
    .inv_valid_i(inv_valid_i),
    .inv_tag_i(inv_tag_i),
    .inv_done_o(inv_done_o),
    .inv_done_tag_o(inv_done_tag_o)
);
