// Unit test of skh_rst_sync
module tb_skh_rst_sync;

  localparam PULSES = 400;
  localparam WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n_in = 1'b1;
  logic rst_n_out;

  int   high_edges = 0;
  int   last_high_edges = 0;
  int   errors = 0;
  int   releases = 0;

  skh_rst_sync dut (
      .clk(clk),
      .rst_n_i(rst_n_in),
      .rst_n_o(rst_n_out)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // Reference: released once two edges have seen rst_n_in high
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) high_edges <= 0;
    else if (high_edges < 2) high_edges <= high_edges + 1;
  end

  always @(posedge clk) begin
    #1;
    if (rst_n_out !== (high_edges >= 2)) begin
      $error("rst_n_out %b after %0d high edges", rst_n_out, high_edges);
      errors++;
    end
    if (rst_n_out && high_edges == 2 && last_high_edges == 1) releases++;
    last_high_edges = high_edges;
  end

  always @(negedge rst_n_in) begin
    #1;
    if (rst_n_out !== 1'b0) begin
      $error("rst_n_out not asserted with rst_n_in");
      errors++;
    end
  end

  // Edges never land on a clock edge, to avoid a race with the reference
  task automatic wait_off_edge(int span);
    longint delay = $urandom_range(span, 1);
    if (($time + delay) % 10 == 5) delay++;
    #(delay);
  endtask

  // Pulses of random width at random points within the cycle
  initial begin
    rst_n_in = 1'b0;
    #23;
    for (int pulse = 0; pulse < PULSES; pulse++) begin
      rst_n_in = 1'b1;
      wait_off_edge(60);
      rst_n_in = 1'b0;
      wait_off_edge(25);
    end
    rst_n_in = 1'b1;
    repeat (4) @(posedge clk);
    #2;

    if (releases < PULSES / 4) begin
      $error("only %0d releases seen", releases);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_skh_rst_sync: %0d pulses, %0d releases", PULSES, releases);
    $finish;
  end

endmodule
