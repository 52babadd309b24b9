// Checker for skh_rst_sync
module skh_rst_sync_chk (
    clk,
    rst_n_i,
    rst_n_o
);

  input logic clk;
  input logic rst_n_i;
  input logic rst_n_o;

  // Reset asserts without delay
  always @(posedge clk) begin
    if (!rst_n_i) begin
      assert (!rst_n_o)
      else $error("rst_n_o released while rst_n_i is asserted");
    end
  end

  // Release only after two clean edges
  logic [1:0] input_history;
  logic       output_prev;

  always @(posedge clk) begin
    input_history <= {input_history[0], rst_n_i};
    output_prev   <= rst_n_o;
  end

  property p_release_after_two_edges;
    @(posedge clk) rst_n_o && !output_prev |-> &input_history;
  endproperty
  a_release_after_two_edges :
  assert property (p_release_after_two_edges)
  else $error("rst_n_o released less than two edges after rst_n_i");

endmodule

bind skh_rst_sync skh_rst_sync_chk u_rst_sync_chk (
    .clk(clk),
    .rst_n_i(rst_n_i),
    .rst_n_o(rst_n_o)
);
