// Unit test of skh_ram_1rw
`ifndef TB_DEPTH
`define TB_DEPTH 16
`endif
`ifndef TB_WIDTH
`define TB_WIDTH 32
`endif

module tb_skh_ram_1rw;

  localparam DEPTH = `TB_DEPTH;
  localparam WIDTH = `TB_WIDTH;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CYCLES = 20000;
  localparam WATCHDOG = 40000;

  logic              clk = 1'b0;
  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model          [DEPTH];
  bit                written        [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;
  int                errors = 0;
  int                reads = 0;
  int                checked = 0;
  int                writes = 0;

  skh_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .ce_i(ce),
      .we_i(we),
      .addr_i(addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // Reference memory; read data must hold until the next read
  always @(posedge clk) begin
    if (expected_known) begin
      checked++;
      if (rdata !== expected) begin
        $error("read data %h, expected %h", rdata, expected);
        errors++;
      end
    end
    if (ce && !we) begin
      reads++;
      expected_known <= written[addr];
      expected <= model[addr];
    end
    if (ce && we) begin
      writes++;
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    int window;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected = '0;
    expected_known = 1'b0;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;

      // Narrow windows make read-after-write on one row common
      if (cycle % 1000 == 0) window = ($urandom_range(1) != 0) ? DEPTH : 4;
      ce   = $urandom_range(99) < 70;
      we   = $urandom_range(99) < 40;
      addr = ADDR_W'($urandom_range((window < DEPTH ? window : DEPTH) - 1));
      if (window < DEPTH && DEPTH > 4) addr = ADDR_W'(DEPTH - 1 - int'(addr));
      wdata = random_word();
    end

    if (writes < CYCLES / 10 || checked < CYCLES / 4) begin
      $error("too little traffic: %0d writes, %0d checked reads", writes, checked);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_skh_ram_1rw %0dx%0d: %0d writes, %0d reads, %0d checked cycles", DEPTH,
             WIDTH, writes, reads, checked);
    $finish;
  end

endmodule
