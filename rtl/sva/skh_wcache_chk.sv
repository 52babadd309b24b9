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
    s1_lk_req,
    g_lk_req,
    s1_fl_req,
    g_fl_req,
    s1_lk_take,
    g_lk_take,
    s1_fl_take,
    g_fl_take,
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
  input logic [WALKERS-1:0] s1_lk_req;
  input logic [WALKERS-1:0] g_lk_req;
  input logic [WALKERS-1:0] s1_fl_req;
  input logic [WALKERS-1:0] g_fl_req;
  input logic [WALKERS-1:0] s1_lk_take;
  input logic [WALKERS-1:0] g_lk_take;
  input logic [WALKERS-1:0] s1_fl_take;
  input logic [WALKERS-1:0] g_fl_take;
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

  // Takes
  a_lk_take_requested :
  assert property (((s1_lk_take & ~(lk_valid_i & ~lk_gstage_i)) |
      (g_lk_take & ~(lk_valid_i & lk_gstage_i))) == '0)
  else $error("lookup taken from a walker that did not ask");

  a_fl_take_requested :
  assert property (((s1_fl_take & ~(fl_valid_i & ~fl_gstage_i)) |
      (g_fl_take & ~(fl_valid_i & fl_gstage_i))) == '0)
  else $error("fill taken from a walker that did not ask");

  a_lk_take_one :
  assert property ($onehot0(s1_lk_take) && $onehot0(g_lk_take))
  else $error("more than one lookup taken by a cache in a cycle");

  a_fl_take_one :
  assert property ($onehot0(s1_fl_take) && $onehot0(g_fl_take))
  else $error("more than one fill taken by a cache in a cycle");

  a_lk_served :
  assert property ((|s1_lk_req) |-> (|s1_lk_take))
  else $error("stage-1 lookups waiting and none taken");

  a_lk_g_served :
  assert property ((|g_lk_req) |-> (|g_lk_take))
  else $error("G-stage lookups waiting and none taken");

  a_fl_served :
  assert property ((|s1_fl_req) |-> (|s1_fl_take))
  else $error("stage-1 fills waiting and none taken");

  a_fl_g_served :
  assert property ((|g_fl_req) |-> (|g_fl_take))
  else $error("G-stage fills waiting and none taken");

  // A walker is passed over in the cycle its grant shows
  a_lk_passed_over :
  assert property (((s1_lk_req | g_lk_req) & lk_grant_o) == '0)
  else $error("lookup of a walker asked again while its grant shows");

  a_fl_passed_over :
  assert property (((s1_fl_req | g_fl_req) & fl_grant_o) == '0)
  else $error("fill of a walker asked again while its grant shows");

  // Cycles out of reset. A lookup taken before a reset is never answered,
  // and nothing is answered in the first cycles after it.
  logic [RSP_DELAY-1:0] run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= '0;
    else run_q <= {run_q[RSP_DELAY-2:0], 1'b1};
  end

  a_lk_grant :
  assert property (run_q[0] |-> lk_grant_o == $past(s1_lk_take | g_lk_take))
  else $error("lookup grant not shown one cycle after the take");

  a_fl_grant :
  assert property (run_q[0] |-> fl_grant_o == $past(s1_fl_take | g_fl_take))
  else $error("fill grant not shown one cycle after the take");

  // Every lookup taken is answered to its walker, and only those
  a_s1_answer :
  assert property (s1_rsp_valid_o == ({WALKERS{run_q[RSP_DELAY-1]}} & $past(s1_lk_take, RSP_DELAY)))
  else $error("stage-1 answer does not match the lookup taken three cycles before");

  a_g_answer :
  assert property (g_rsp_valid_o == ({WALKERS{run_q[RSP_DELAY-1]}} & $past(g_lk_take, RSP_DELAY)))
  else $error("G-stage answer does not match the lookup taken three cycles before");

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
    .s1_lk_req(s1_lk_req),
    .g_lk_req(g_lk_req),
    .s1_fl_req(s1_fl_req),
    .g_fl_req(g_fl_req),
    .s1_lk_take(s1_lk_take),
    .g_lk_take(g_lk_take),
    .s1_fl_take(s1_fl_take),
    .g_fl_take(g_fl_take),
    .inv_valid_i(inv_valid_i),
    .inv_tag_i(inv_tag_i),
    .inv_done_o(inv_done_o),
    .inv_done_tag_o(inv_done_tag_o)
);
