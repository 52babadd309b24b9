// Unit test of skh_rr_arb
`ifndef TB_N
`define TB_N 5
`endif

module tb_skh_rr_arb;

  localparam N = `TB_N;
  localparam CYCLES = 20000;
  localparam WATCHDOG = 40000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] gnt;

  logic [N-1:0] taken;
  int           pointer;
  int           wait_advances[N];
  int           errors = 0;
  int           grants = 0;
  int           resets = 0;
  int           req_rate;

  skh_rr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(req),
      .advance_i(advance),
      .gnt_o(gnt)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // Reference: first requester at or after the pointer, cyclically
  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int start);
    for (int step = 0; step < N; step++) begin
      int index = (start + step) % N;
      if (requests[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= 0;
      taken   <= '0;
      for (int index = 0; index < N; index++) wait_advances[index] <= 0;
    end else begin
      logic [N-1:0] want;
      want = expected_grant(req, pointer);
      if (gnt !== want) begin
        $error("requests %b pointer %0d: grant %b, expected %b", req, pointer, gnt, want);
        errors++;
      end
      taken <= advance ? want : '0;
      if (advance && (|want)) begin
        grants++;
        for (int index = 0; index < N; index++) begin
          if (want[index]) begin
            pointer <= (index + 1) % N;
            wait_advances[index] <= 0;
          end else if (req[index]) begin
            wait_advances[index] <= wait_advances[index] + 1;
            if (wait_advances[index] + 1 >= N) begin
              $error("requester %0d passed over %0d times", index, wait_advances[index] + 1);
              errors++;
            end
          end else begin
            wait_advances[index] <= 0;
          end
        end
      end
    end
  end

  // Requests stay up until granted and advanced
  task automatic drive_cycle();
    logic [N-1:0] hold;
    hold = req & ~taken;
    for (int index = 0; index < N; index++) begin
      if (!hold[index] && $urandom_range(99) < req_rate) hold[index] = 1'b1;
    end
    req = hold;
    advance = $urandom_range(3) != 0;
  endtask

  initial begin
    req = '0;
    advance = 1'b0;
    req_rate = 30;

    #3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    req = N'(1) << (N - 1);
    advance = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;

      if (cycle % 400 == 0) req_rate = $urandom_range(90, 5);

      // Reset in mid-traffic
      if (cycle % 5000 == 2500) begin
        #2 rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #1 rst_n = 1'b1;
      end

      drive_cycle();
    end

    if (grants < CYCLES / 4 || resets == 0) begin
      $error("too little traffic: %0d grants, %0d resets", grants, resets);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_skh_rr_arb: %0d grants over %0d requesters, %0d resets", grants, N, resets);
    $finish;
  end

endmodule
