// Checker for skh_ram_1rw
module skh_ram_1rw_chk #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    clk,
    ce_i,
    we_i,
    addr_i,
    rdata_o
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input logic clk;
  input logic ce_i;
  input logic we_i;
  input logic [ADDR_W-1:0] addr_i;
  input logic [WIDTH-1:0] rdata_o;

  // The RAM has no reset, so these hold from the first enable on
  a_ctrl_known :
  assert property (@(posedge clk) ce_i |-> !$isunknown({we_i, addr_i}))
  else $error("we_i or addr_i unknown while enabled");

  a_addr_range :
  assert property (@(posedge clk) ce_i |-> 32'(addr_i) < DEPTH)
  else $error("address %0d beyond depth %0d", addr_i, DEPTH);

  // Read data holds between reads
  a_rdata_hold :
  assert property (@(posedge clk) !(ce_i && !we_i) |=> rdata_o === $past(rdata_o))
  else $error("rdata_o changed without a read");

endmodule

bind skh_ram_1rw skh_ram_1rw_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1rw_chk (
    .clk(clk),
    .ce_i(ce_i),
    .we_i(we_i),
    .addr_i(addr_i),
    .rdata_o(rdata_o)
);
