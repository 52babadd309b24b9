// Unit test of skh_fifo
`ifndef TB_WIDTH
`define TB_WIDTH 16
`endif
`ifndef TB_DEPTH
`define TB_DEPTH 4
`endif

module tb_skh_fifo;

  localparam WIDTH = `TB_WIDTH;
  localparam DEPTH = `TB_DEPTH;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam CYCLES = 20000;
  localparam WATCHDOG = 40000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] expected        [$];
  int               errors = 0;
  int               pushes = 0;
  int               pops = 0;
  int               full_stalls = 0;
  int               resets = 0;
  int               in_rate;
  int               out_rate;

  skh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_data_i(in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o(out_data),
      .count_o(count)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // Scoreboard, sampled just before each edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (count != CNT_W'(expected.size())) begin
        $error("count %0d, expected %0d", count, expected.size());
        errors++;
      end
      if (in_ready != (expected.size() < DEPTH)) begin
        $error("in_ready %0b with %0d words held", in_ready, expected.size());
        errors++;
      end
      if (in_valid && !in_ready) full_stalls++;
      if (out_valid != (expected.size() > 0)) begin
        $error("out_valid %0b with %0d words held", out_valid, expected.size());
        errors++;
      end else if (out_valid && out_ready) begin
        if (out_data !== expected[0]) begin
          $error("popped %h, expected %h", out_data, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushes++;
      end
    end
  end

  // Producer holds valid and data until accepted
  task automatic drive_cycle();
    if (!in_valid || in_ready) begin
      in_valid = ($urandom_range(99) < in_rate);
      in_data  = WIDTH'({$urandom, $urandom});
    end
    out_ready = ($urandom_range(99) < out_rate);
  endtask

  initial begin
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    in_rate   = 50;
    out_rate  = 50;

    // Reset with the first access right after release
    #3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    in_valid = 1'b1;
    in_data  = WIDTH'(32'h1234_5678);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;

      // New traffic mix every 500 cycles
      if (cycle % 500 == 0) begin
        in_rate  = $urandom_range(100, 10);
        out_rate = $urandom_range(100, 10);
      end

      // Reset in mid-traffic
      if (cycle % 3000 == 1500) begin
        #2 rst_n = 1'b0;
        expected.delete();
        resets++;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #1 rst_n = 1'b1;
      end

      drive_cycle();
    end

    if (pushes < CYCLES / 10 || pops < CYCLES / 10 || resets == 0) begin
      $error("too little traffic: %0d pushes, %0d pops, %0d resets", pushes, pops, resets);
      errors++;
    end
    if (full_stalls == 0) begin
      $error("FIFO never filled");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_skh_fifo: %0d pushes, %0d pops, %0d full stalls, %0d resets", pushes, pops,
             full_stalls, resets);
    $finish;
  end

endmodule
