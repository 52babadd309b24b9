// Checker for skh_rr_arb
module skh_rr_arb_chk #(
    parameter N = 4
) (
    clk,
    rst_n,
    req_i,
    advance_i,
    gnt_o
);

  input logic clk;
  input logic rst_n;
  input logic [N-1:0] req_i;
  input logic advance_i;
  input logic [N-1:0] gnt_o;

  // Grant shape
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_o))
  else $error("grant is not one-hot: %b", gnt_o);

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0)
  else $error("grant %b without request %b", gnt_o, req_i);

  a_gnt_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|req_i) |-> (|gnt_o))
  else $error("requests %b left without grant", req_i);

  // Last cycle's requests and grant
  logic [N-1:0] req_prev;
  logic [N-1:0] gnt_prev;

  always @(posedge clk) begin
    req_prev <= req_i;
    gnt_prev <= gnt_o;
  end

  // A held grant stays put until advanced
  property p_gnt_sticky;
    @(posedge clk) disable iff (!rst_n)
    (|gnt_o) && !advance_i ##1 req_i == req_prev |-> gnt_o == gnt_prev;
  endproperty
  a_gnt_sticky :
  assert property (p_gnt_sticky)
  else $error("grant moved without advance");

  // An advanced grant leaves the requester if others wait
  property p_gnt_rotates;
    @(posedge clk) disable iff (!rst_n)
    advance_i && (|(req_i & ~gnt_o)) ##1 req_i == req_prev |-> gnt_o != gnt_prev;
  endproperty
  a_gnt_rotates :
  assert property (p_gnt_rotates)
  else $error("grant stayed on %b after advance", gnt_o);

endmodule

bind skh_rr_arb skh_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_i(req_i),
    .advance_i(advance_i),
    .gnt_o(gnt_o)
);
