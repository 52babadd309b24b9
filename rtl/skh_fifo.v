// Synchronous FIFO
// Flop storage with the head word shown on out_data_o while out_valid_o is
// high. The full, empty and count outputs come straight from registers, so
// neither handshake side sees a combinational path from the other.
module skh_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    clk,
    rst_n,
    in_valid_i,
    in_ready_o,
    in_data_i,
    out_valid_o,
    out_ready_i,
    out_data_o,
    count_o
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH_WORD[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [WIDTH-1:0] in_data_i;
  output wire out_valid_o;
  input wire out_ready_i;
  output wire [WIDTH-1:0] out_data_o;
  output wire [CNT_W-1:0] count_o;

  reg  [WIDTH-1:0] store_q    [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr_q;
  reg  [PTR_W-1:0] rd_ptr_q;
  reg  [CNT_W-1:0] count_q;
  reg              full_q;
  reg              empty_q;
  reg  [CNT_W-1:0] count_next;

  wire             push;
  wire             pop;

  assign push = in_valid_i & ~full_q;
  assign pop  = out_ready_i & ~empty_q;

  // Storage
  always @(posedge clk) begin
    if (push) begin
      store_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Next count
  always @(*) begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
    end else if (pop && !push) begin
      count_next = count_q - {{(CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      count_q <= count_next;
      full_q  <= (count_next == FULL_COUNT);
      empty_q <= (count_next == {CNT_W{1'b0}});
    end
  end

  assign in_ready_o = ~full_q;
  assign out_valid_o = ~empty_q;
  assign out_data_o = store_q[rd_ptr_q];
  assign count_o = count_q;

endmodule
