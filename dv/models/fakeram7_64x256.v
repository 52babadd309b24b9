// Simulation model of the 64 x 256 single-port SRAM macro
// Rows never written read as X, and so does a read whose controls are
// unknown. A write with an unknown address or enable spoils the rows it may
// have touched, to avoid hiding X on the control path of the design.
module fakeram7_64x256 (
    output reg  [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  localparam ROWS = 64;

  reg [255:0] row_q[0:ROWS-1];
  reg [ROWS-1:0] written_q;

  integer index;

  initial begin
    written_q = {ROWS{1'b0}};
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= written_q[addr_in] ? row_q[addr_in] : {256{1'bx}};
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      row_q[addr_in] <= wd_in;
      written_q[addr_in] <= 1'b1;
    end else if (ce_in !== 1'b0) begin
      rd_out <= {256{1'bx}};
      if (we_in !== 1'b0) begin
        for (index = 0; index < ROWS; index = index + 1) begin
          if ($isunknown(addr_in) || addr_in == index[5:0]) begin
            row_q[index] <= {256{1'bx}};
          end
        end
      end
    end
  end

endmodule
