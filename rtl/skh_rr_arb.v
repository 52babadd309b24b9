// Round-robin arbiter
// The grant is combinational from the requests and a registered priority mask.
// The mask holds the requesters above the last one granted, so a first pass
// picks the lowest request inside it and a second pass, over all requests,
// covers the wrap. advance_i moves the mask past the current grant.
module skh_rr_arb #(
    parameter N = 4
) (
    clk,
    rst_n,
    req_i,
    advance_i,
    gnt_o
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req_i;
  input wire advance_i;
  output wire [N-1:0] gnt_o;

  localparam [N-1:0] UNIT = {{(N - 1) {1'b0}}, 1'b1};

  reg  [N-1:0] prio_q;
  wire [N-1:0] masked_req;
  wire [N-1:0] masked_gnt;
  wire [N-1:0] plain_gnt;
  wire [N-1:0] above_gnt;

  // Two passes
  assign masked_req = req_i & prio_q;
  assign masked_gnt = masked_req & (~masked_req + UNIT);
  assign plain_gnt = req_i & (~req_i + UNIT);
  assign gnt_o = (|masked_req) ? masked_gnt : plain_gnt;

  // Requesters strictly above the grant
  assign above_gnt = ~(gnt_o | (gnt_o - UNIT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_q <= {N{1'b1}};
    end else if (advance_i && (|req_i)) begin
      prio_q <= above_gnt;
    end
  end

endmodule
