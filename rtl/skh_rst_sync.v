// Reset synchronizer
module skh_rst_sync (
    clk,
    rst_n_i,
    rst_n_o
);

  input wire clk;
  input wire rst_n_i;
  output wire rst_n_o;

  reg meta_q;
  reg sync_q;

  // Assert at once, release after two edges
  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_n_o = sync_q;

endmodule
