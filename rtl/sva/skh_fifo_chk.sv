// Checker for skh_fifo
module skh_fifo_chk #(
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

  localparam CNT_W = $clog2(DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic in_valid_i;
  input logic in_ready_o;
  input logic [WIDTH-1:0] in_data_i;
  input logic out_valid_o;
  input logic out_ready_i;
  input logic [WIDTH-1:0] out_data_o;
  input logic [CNT_W-1:0] count_o;

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Occupancy and flags
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_o <= CNT_W'(DEPTH))
  else $error("count %0d above depth", count_o);

  a_ready_flag :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready_o == (count_o != CNT_W'(DEPTH)))
  else $error("in_ready_o disagrees with count %0d", count_o);

  a_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o == (count_o != '0))
  else $error("out_valid_o disagrees with count %0d", count_o);

  // Count and head one cycle on
  logic [CNT_W-1:0] count_next;
  logic [CNT_W-1:0] count_expected;
  logic [WIDTH-1:0] head_prev;
  logic             stalled_prev;
  logic             armed;

  assign count_next = count_o + CNT_W'(push) - CNT_W'(pop);

  always @(posedge clk) begin
    count_expected <= count_next;
    head_prev <= out_data_o;
    stalled_prev <= out_valid_o && !out_ready_i;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  property p_count_step;
    @(posedge clk) disable iff (!rst_n) armed |-> count_o == count_expected;
  endproperty
  a_count_step :
  assert property (p_count_step)
  else $error("count stepped wrongly");

  // Head holds under backpressure
  property p_head_stable;
    @(posedge clk) disable iff (!rst_n) stalled_prev |-> out_valid_o && out_data_o == head_prev;
  endproperty
  a_head_stable :
  assert property (p_head_stable)
  else $error("head word changed while stalled");

  // Known flags out of reset
  logic flags_known;
  assign flags_known = !$isunknown({in_ready_o, out_valid_o, count_o});

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) flags_known)
  else $error("unknown FIFO flags");

endmodule

bind skh_fifo skh_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .in_data_i(in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o(out_data_o),
    .count_o(count_o)
);
