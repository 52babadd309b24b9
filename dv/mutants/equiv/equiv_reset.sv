// Reset in the first cycle of every trace
module equiv_reset (
    input logic clk,
    input logic rst_n
);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

endmodule
