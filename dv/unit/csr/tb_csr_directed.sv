// Directed register-block checks against the register table
`ifndef TB_CORES
`define TB_CORES 8
`endif
`ifndef TB_WALKERS
`define TB_WALKERS 6
`endif
`ifndef TB_L2TLB_ENTRIES
`define TB_L2TLB_ENTRIES 2048
`endif

module tb_csr_directed;

  `include "skh_defs.vh"

  localparam CORES = `TB_CORES;
  localparam WALKERS = `TB_WALKERS;
  localparam L2TLB_ENTRIES = `TB_L2TLB_ENTRIES;
  localparam WATCHDOG = 100000;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_THR = 12'h008;
  localparam logic [11:0] A_LIM = 12'h00C;
  localparam logic [11:0] A_GTO = 12'h010;
  localparam logic [11:0] A_TOKST = 12'h014;
  localparam logic [11:0] A_ERR = 12'h018;
  localparam logic [11:0] A_ADDR_LO = 12'h01C;
  localparam logic [11:0] A_ADDR_HI = 12'h020;
  localparam logic [11:0] A_IRQ_EN = 12'h024;
  localparam logic [11:0] A_INFO = 12'h028;
  localparam logic [11:0] A_CTRL = 12'h02C;

  // Inputs change at the falling edge and outputs are sampled 3 ns later,
  // well before the rising edge at which the block takes them.
  localparam SAMPLE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [CFG_W-1:0] cfg;

  logic tok_held = 1'b0;
  logic [CORE_W-1:0] tok_holder = '0;
  logic [CORES-1:0] ev_commit = '0;
  logic [CORES-1:0] ev_abort = '0;
  logic [CORES*ABR_W-1:0] ev_abort_reason = '0;
  logic ev_walk = 1'b0;
  logic [CORE_W-1:0] ev_walk_core = '0;
  logic ev_read = 1'b0;
  logic [CORE_W-1:0] ev_read_core = '0;
  logic [CORES-1:0] ev_shoot = '0;
  logic [WALKERS-1:0] walk_busy = '0;
  logic [WALKERS*CORE_W-1:0] walk_core = '0;
  logic err_valid = 1'b0;
  logic [ERRK_W-1:0] err_kind = '0;
  logic [CORE_W-1:0] err_core = '0;
  logic [PA_W-1:0] err_addr = '0;

  int errors = 0;
  int checks = 0;

  skh_csr #(
      .CORES(CORES),
      .L2TLB_ENTRIES(L2TLB_ENTRIES),
      .WALKERS(WALKERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .cfg_o(cfg),
      .tok_held_i(tok_held),
      .tok_holder_i(tok_holder),
      .ev_commit_i(ev_commit),
      .ev_abort_i(ev_abort),
      .ev_abort_reason_i(ev_abort_reason),
      .ev_walk_i(ev_walk),
      .ev_walk_core_i(ev_walk_core),
      .ev_read_i(ev_read),
      .ev_read_core_i(ev_read_core),
      .ev_shoot_i(ev_shoot),
      .walk_busy_i(walk_busy),
      .walk_core_i(walk_core),
      .err_valid_i(err_valid),
      .err_kind_i(err_kind),
      .err_core_i(err_core),
      .err_addr_i(err_addr)
  );

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  task automatic fail(string text);
    $error("%0t: %s", $time, text);
    errors++;
  endtask

  task automatic expect_value(string what, logic [31:0] seen, logic [31:0] want);
    checks++;
    if (seen !== want) fail($sformatf("%s: %h, expected %h", what, seen, want));
  endtask

  // Expected register contents
  logic [7:0] e_thr;
  logic [9:0] e_lim;
  logic [15:0] e_gto;
  logic [4:0] e_irq_en;
  logic e_ctrl;
  logic [3:0] e_quota[MAX_CORES];
  logic [3:0] e_weight[MAX_CORES];
  logic [16:0] e_pmap[PT_ENTRIES];
  logic [31:0] e_pmask[PARTS];
  logic [3:0] e_pquota[PARTS];
  logic [3:0] e_pmax[PARTS];

  task automatic expect_reset_values();
    e_thr = 8'd4;
    e_lim = 10'd512;
    e_gto = 16'd1024;
    e_irq_en = '0;
    e_ctrl = 1'b0;
    for (int c = 0; c < MAX_CORES; c++) begin
      e_quota[c]  = 4'd2;
      e_weight[c] = 4'd1;
    end
    for (int e = 0; e < PT_ENTRIES; e++) e_pmap[e] = '0;
    for (int p = 0; p < PARTS; p++) begin
      e_pmask[p]  = 32'hFFFF_FFFF;
      e_pquota[p] = 4'd8;
      e_pmax[p]   = 4'(WALKERS);
    end
  endtask

  function automatic logic [CFG_W-1:0] expected_cfg();
    logic [CFG_W-1:0] bundle;
    bundle = '0;
    for (int e = 0; e < PT_ENTRIES; e++) bundle[CFG_PT_LSB+e*PT_W+:PT_W] = e_pmap[e];
    for (int p = 0; p < PARTS; p++) begin
      bundle[CFG_PM_LSB+p*PM_W+:32] = e_pmask[p];
      bundle[CFG_PM_LSB+p*PM_W+PM_QUOTA_LSB+:QUOTA_W] = e_pquota[p];
      bundle[CFG_PM_LSB+p*PM_W+PM_MAX_LSB+:QUOTA_W] = e_pmax[p];
    end
    for (int c = 0; c < CORES; c++) begin
      bundle[CFG_CQ_LSB+c*QUOTA_W+:QUOTA_W]   = e_quota[c];
      bundle[CFG_WT_LSB+c*WEIGHT_W+:WEIGHT_W] = e_weight[c];
    end
    bundle[CFG_TOK_THR_LSB+:CFG_TOK_THR_W]   = e_thr;
    bundle[CFG_SNP_LIM_LSB+:CFG_SNP_LIM_W]   = e_lim;
    bundle[CFG_GRANT_TO_LSB+:CFG_GRANT_TO_W] = e_gto;
    bundle[CFG_GPF_SUSP] = e_ctrl;
    return bundle;
  endfunction

  // The bundle must follow every write from the cycle after it completes
  task automatic check_cfg(string where);
    logic [CFG_W-1:0] want;
    want = expected_cfg();
    checks++;
    if (cfg !== want) fail($sformatf("%s: configuration bundle %h, expected %h", where, cfg, want));
  endtask

  // APB transfer: setup, one wait state, completion. With keep set psel stays
  // high, and the next call must follow at once as a back-to-back transfer.
  task automatic apb(logic write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     logic [2:0] prot, output logic [31:0] rdata, output logic error,
                     input bit keep = 1'b0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = prot;
    @(negedge clk);
    penable = 1'b1;
    #SAMPLE;
    checks++;
    if (pready !== 1'b0) fail($sformatf("access %h: ready in the first access cycle", addr));
    @(negedge clk);
    #SAMPLE;
    checks++;
    if (pready !== 1'b1) fail($sformatf("access %h: not completed after one wait state", addr));
    rdata = prdata;
    error = pslverr;
    if (!keep) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic read_check(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] rdata;
    logic error;
    apb(1'b0, addr, 32'h0, 4'h0, 3'($urandom_range(7)), rdata, error);
    checks++;
    if (error) fail($sformatf("%s: read of %h answered with PSLVERR", what, addr));
    expect_value($sformatf("%s (read of %h)", what, addr), rdata, want);
  endtask

  task automatic write_ok(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, string what);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, strb, 3'($urandom_range(7)), rdata, error);
    checks++;
    if (error) fail($sformatf("%s: write of %h to %h answered with PSLVERR", what, data, addr));
  endtask

  task automatic expect_slverr(logic write, logic [11:0] addr, string what);
    logic [31:0] rdata;
    logic error;
    apb(write, addr, 32'hFFFF_FFFF, 4'hF, 3'($urandom_range(7)), rdata, error);
    checks++;
    if (error !== 1'b1) fail($sformatf("%s: %s of %h without PSLVERR", what, write ? "write" : "read", addr));
  endtask

  function automatic logic [31:0] build_value();
    return 32'(CORES) | (32'(WALKERS) << 4) | (32'(L2TLB_ENTRIES) << 8);
  endfunction

  function automatic logic [11:0] count_addr(int core, int k);
    return 12'(12'h400 + core * 64 + k * 4);
  endfunction

  function automatic logic [11:0] suspend_addr(int core);
    return 12'(12'h0A0 + core * 4);
  endfunction

  task automatic check_all_rw(string what);
    read_check(A_THR, 32'(e_thr), {what, ", TOKEN_THRESHOLD"});
    read_check(A_LIM, 32'(e_lim), {what, ", SNOOP_LIMIT"});
    read_check(A_GTO, 32'(e_gto), {what, ", GRANT_TIMEOUT"});
    read_check(A_IRQ_EN, 32'(e_irq_en), {what, ", IRQ_ENABLE"});
    read_check(A_CTRL, 32'(e_ctrl), {what, ", CTRL"});
    for (int c = 0; c < CORES; c++) begin
      read_check(12'(12'h040 + 4 * c), 32'(e_quota[c]), $sformatf("%s, CORE_QUOTA[%0d]", what, c));
      read_check(12'(12'h060 + 4 * c), 32'(e_weight[c]), $sformatf("%s, CORE_WEIGHT[%0d]", what, c));
    end
    for (int e = 0; e < PT_ENTRIES; e++) begin
      read_check(12'(12'h080 + 4 * e), 32'(e_pmap[e]), $sformatf("%s, PART_MAP[%0d]", what, e));
    end
    for (int p = 0; p < PARTS; p++) begin
      read_check(12'(12'h0C0 + 8 * p), e_pmask[p], $sformatf("%s, PART_MASK[%0d]", what, p));
      read_check(12'(12'h0C4 + 8 * p), 32'(e_pquota[p]) | (32'(e_pmax[p]) << 8),
                 $sformatf("%s, PART_QUOTA[%0d]", what, p));
    end
    check_cfg(what);
  endtask

  task automatic check_reset_state(string what);
    expect_reset_values();
    read_check(A_ID, 32'h534B_4801, {what, ", ID"});
    read_check(A_BUILD, build_value(), {what, ", BUILD"});
    read_check(A_ERR, 32'h0, {what, ", ERR_STATUS"});
    read_check(A_ADDR_LO, 32'h0, {what, ", ERR_ADDR_LO"});
    read_check(A_ADDR_HI, 32'h0, {what, ", ERR_ADDR_HI"});
    read_check(A_INFO, 32'h0, {what, ", ERR_INFO"});
    check_all_rw(what);
    for (int c = 0; c < CORES; c++) begin
      for (int k = 0; k < 16; k++) read_check(count_addr(c, k), 32'h0, $sformatf("%s, COUNT[%0d][%0d]", what, c, k));
      read_check(suspend_addr(c), 32'h0, $sformatf("%s, COUNT_SUSPEND[%0d]", what, c));
    end
    checks++;
    if (irq !== 1'b0) fail({what, ": irq high"});
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset, with a transfer presented while it is held
  task automatic step_reset();
    logic [31:0] rdata;
    logic error;

    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = A_THR;
    pwdata = 32'h11;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) begin
      #SAMPLE;
      checks++;
      if (pready !== 1'b0) fail("ready while the block is in reset");
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;

    // A write whose setup phase is the first cycle after reset
    rst_n = 1'b1;
    expect_reset_values();
    pwdata = 32'h0000_0029;
    psel = 1'b1;
    paddr = A_THR;
    pwrite = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    #SAMPLE;
    checks++;
    if (pready !== 1'b0) fail("first write after reset: ready in the first access cycle");
    @(negedge clk);
    #SAMPLE;
    checks++;
    if (pready !== 1'b1 || pslverr !== 1'b0) fail("first write after reset not completed cleanly");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    e_thr = 8'h29;
    read_check(A_THR, 32'h29, "first write after reset");
    check_cfg("first write after reset");
    write_ok(A_THR, 32'h4, 4'hF, "TOKEN_THRESHOLD back to its reset value");
    e_thr = 8'd4;
  endtask

  // Every writable field, reserved bits and the byte lanes
  task automatic step_fields();
    logic [9:0] limits[7] = '{10'd0, 10'd1, 10'd511, 10'd512, 10'd513, 10'd768, 10'd1023};

    // All ones, then all zeros, with every strobe
    for (int pass = 0; pass < 2; pass++) begin
      logic [31:0] data;
      data = pass == 0 ? 32'hFFFF_FFFF : 32'h0;
      write_ok(A_THR, data, 4'hF, "TOKEN_THRESHOLD");
      e_thr = data[7:0];
      write_ok(A_LIM, data, 4'hF, "SNOOP_LIMIT");
      e_lim = pass == 0 ? 10'd512 : 10'd0;
      write_ok(A_GTO, data, 4'hF, "GRANT_TIMEOUT");
      e_gto = data[15:0];
      write_ok(A_IRQ_EN, data, 4'hF, "IRQ_ENABLE");
      e_irq_en = data[4:0];
      for (int c = 0; c < CORES; c++) begin
        write_ok(12'(12'h040 + 4 * c), data, 4'hF, "CORE_QUOTA");
        e_quota[c] = data[3:0];
        write_ok(12'(12'h060 + 4 * c), data, 4'hF, "CORE_WEIGHT");
        e_weight[c] = data[3:0];
      end
      for (int e = 0; e < PT_ENTRIES; e++) begin
        write_ok(12'(12'h080 + 4 * e), data, 4'hF, "PART_MAP");
        e_pmap[e] = data[16:0];
      end
      for (int p = 0; p < PARTS; p++) begin
        write_ok(12'(12'h0C0 + 8 * p), data, 4'hF, "PART_MASK");
        e_pmask[p] = data;
        write_ok(12'(12'h0C4 + 8 * p), data, 4'hF, "PART_QUOTA");
        e_pquota[p] = data[3:0] == 0 ? 4'd1 : data[3:0];
        e_pmax[p] = pass == 0 ? 4'(WALKERS) : 4'd1;
      end
      check_all_rw(pass == 0 ? "after writing all ones" : "after writing zeros");
    end

    // One byte lane at a time over a known background
    for (int lane = 0; lane < 4; lane++) begin
      logic [3:0] strb;
      logic [31:0] keep;
      logic [31:0] data;
      strb = 4'b0001 << lane;
      keep = ~(32'hFF << (8 * lane));
      data = 32'hA5C3_5A3C ^ (32'h0101_0101 * lane);

      write_ok(12'h0C8, 32'h1357_9BDF, 4'hF, "PART_MASK[1] background");
      write_ok(12'h0C8, data, strb, "PART_MASK[1] one lane");
      e_pmask[1] = (32'h1357_9BDF & keep) | (data & ~keep);

      write_ok(A_GTO, 32'h0000_8421, 4'hF, "GRANT_TIMEOUT background");
      write_ok(A_GTO, data, strb, "GRANT_TIMEOUT one lane");
      e_gto = 16'((32'h0000_8421 & keep) | (data & ~keep));

      write_ok(12'h084, 32'h0001_2345, 4'hF, "PART_MAP[1] background");
      write_ok(12'h084, data, strb, "PART_MAP[1] one lane");
      e_pmap[1] = 17'((32'h0001_2345 & keep) | (data & ~keep));

      write_ok(A_THR, 32'h0000_0033, 4'hF, "TOKEN_THRESHOLD background");
      write_ok(A_THR, data, strb, "TOKEN_THRESHOLD one lane");
      e_thr = lane == 0 ? data[7:0] : 8'h33;

      check_all_rw($sformatf("after a write of lane %0d", lane));
    end

    // No strobe at all changes nothing
    write_ok(A_GTO, 32'h0000_0007, 4'h0, "GRANT_TIMEOUT without strobes");
    write_ok(12'h0C0, 32'h0, 4'h0, "PART_MASK[0] without strobes");
    check_all_rw("after writes without strobes");

    // SNOOP_LIMIT stores at most 512, judged on the merged value
    foreach (limits[i]) begin
      logic [9:0] value;
      value = limits[i];
      write_ok(A_LIM, {22'h3FFFFF, value}, 4'hF, "SNOOP_LIMIT");
      e_lim = value > 10'd512 ? 10'd512 : value;
      read_check(A_LIM, 32'(e_lim), $sformatf("SNOOP_LIMIT after writing %0d", value));
    end
    write_ok(A_LIM, 32'h0000_0014, 4'hF, "SNOOP_LIMIT low byte");
    write_ok(A_LIM, 32'h0000_0300, 4'b0010, "SNOOP_LIMIT bits 9:8 alone");
    e_lim = 10'd512;
    read_check(A_LIM, 32'd512, "SNOOP_LIMIT after 0x314 built from two lanes");
    write_ok(A_LIM, 32'h0000_0100, 4'b0010, "SNOOP_LIMIT bit 8 alone");
    e_lim = 10'h100;
    read_check(A_LIM, 32'h100, "SNOOP_LIMIT after bits 9:8 written to 1");

    // The walker maximum is held between 1 and WALKERS, and the quota of 0
    // that the last write carries is stored as 1
    for (int value = 0; value < 16; value++) begin
      int p;
      p = value % PARTS;
      write_ok(12'(12'h0C4 + 8 * p), 32'(value) << 8 | 32'(15 - value), 4'b0011, "PART_QUOTA");
      e_pquota[p] = value == 15 ? 4'd1 : 4'(15 - value);
      e_pmax[p] = value == 0 ? 4'd1 : value > WALKERS ? 4'(WALKERS) : 4'(value);
      read_check(12'(12'h0C4 + 8 * p), 32'(e_pquota[p]) | (32'(e_pmax[p]) << 8),
                 $sformatf("PART_QUOTA[%0d] after a maximum of %0d", p, value));
    end
    write_ok(12'h0C4, 32'h0000_0005, 4'b0001, "PART_QUOTA quota byte alone");
    e_pquota[0] = 4'd5;
    write_ok(12'h0C4, 32'h0000_0000, 4'b0010, "PART_QUOTA maximum byte alone");
    e_pmax[0] = 4'd1;
    check_all_rw("after the walker maximum writes");

    // Address bits 1:0 and PPROT play no part
    write_ok(12'h00B, 32'h0000_0061, 4'hF, "TOKEN_THRESHOLD at offset 0x00B");
    e_thr = 8'h61;
    read_check(12'h00A, 32'h61, "TOKEN_THRESHOLD read at offset 0x00A");
    read_check(12'h001, 32'h534B_4801, "ID read at offset 0x001");
    for (int prot = 0; prot < 8; prot++) begin
      logic [31:0] rdata;
      logic error;
      apb(1'b1, 12'h064, 32'(prot + 3), 4'hF, 3'(prot), rdata, error);
      checks++;
      if (error) fail($sformatf("write with PPROT %0d answered with PSLVERR", prot));
      e_weight[1] = 4'(prot + 3);
      apb(1'b0, 12'h064, 32'h0, 4'h0, 3'(prot), rdata, error);
      checks++;
      if (error) fail($sformatf("read with PPROT %0d answered with PSLVERR", prot));
      expect_value($sformatf("CORE_WEIGHT[1] with PPROT %0d", prot), rdata, 32'(prot + 3));
    end
    check_cfg("after the PPROT sweep");
  endtask

  // PSLVERR on read-only writes and unmapped addresses
  task automatic step_errors();
    logic [11:0] read_only[6] = '{A_ID, A_BUILD, A_TOKST, A_ADDR_LO, A_ADDR_HI, A_INFO};
    logic [11:0] unmapped[$];

    foreach (read_only[i]) expect_slverr(1'b1, read_only[i], "read-only register");
    read_check(A_ID, 32'h534B_4801, "ID after a write");
    read_check(A_BUILD, build_value(), "BUILD after a write");
    read_check(A_ADDR_LO, 32'h0, "ERR_ADDR_LO after a write");
    read_check(A_ADDR_HI, 32'h0, "ERR_ADDR_HI after a write");
    read_check(A_INFO, 32'h0, "ERR_INFO after a write");

    unmapped = '{12'h030, 12'h034, 12'h038, 12'h03C, 12'h0E0, 12'h0F8, 12'h100, 12'h200, 12'h3FC,
                 12'h600, 12'h604, 12'h800, 12'hC0C, 12'hFFC};
    for (int c = CORES; c < MAX_CORES; c++) begin
      unmapped.push_back(12'(12'h040 + 4 * c));
      unmapped.push_back(12'(12'h060 + 4 * c));
      unmapped.push_back(suspend_addr(c));
      unmapped.push_back(count_addr(c, 0));
      unmapped.push_back(count_addr(c, 15));
    end
    foreach (unmapped[i]) begin
      expect_slverr(1'b0, unmapped[i], "unmapped address");
      expect_slverr(1'b1, unmapped[i], "unmapped address");
      expect_slverr(1'b1, unmapped[i] | 12'h3, "unmapped address with bits 1:0 set");
    end
    check_all_rw("after writes to unmapped addresses");
  endtask

  // Back-to-back transfers with PSEL held high between them
  task automatic step_back_to_back();
    logic [31:0] rdata;
    logic error;

    apb(1'b1, A_THR, 32'h0000_0017, 4'hF, 3'd0, rdata, error, 1'b1);
    apb(1'b0, A_THR, 32'h0, 4'h0, 3'd0, rdata, error, 1'b1);
    expect_value("read right after a write", rdata, 32'h17);
    apb(1'b1, 12'h0D0, 32'hC001_D00D, 4'hF, 3'd0, rdata, error, 1'b1);
    apb(1'b1, 12'h0D4, 32'h0000_0203, 4'hF, 3'd0, rdata, error, 1'b1);
    apb(1'b1, 12'h030, 32'hFFFF_FFFF, 4'hF, 3'd0, rdata, error, 1'b1);
    checks++;
    if (!error) fail("unmapped write in a back-to-back run without PSLVERR");
    apb(1'b0, 12'h0D0, 32'h0, 4'h0, 3'd0, rdata, error, 1'b1);
    expect_value("PART_MASK[2] in a back-to-back run", rdata, 32'hC001_D00D);
    checks++;
    if (error) fail("mapped read after an unmapped write kept PSLVERR");
    apb(1'b0, A_ID, 32'h0, 4'h0, 3'd0, rdata, error);
    expect_value("ID at the end of a back-to-back run", rdata, 32'h534B_4801);
    e_thr = 8'h17;
    e_pmask[2] = 32'hC001_D00D;
    e_pquota[2] = 4'd3;
    e_pmax[2] = 4'd2;
    check_all_rw("after back-to-back transfers");
  endtask

  // TOKEN_STATUS follows the token inputs
  task automatic step_token_status();
    for (int holder = 0; holder < MAX_CORES; holder++) begin
      @(negedge clk);
      tok_held = holder[0];
      tok_holder = CORE_W'(holder);
      read_check(A_TOKST, 32'(holder[0]) | (32'(holder) << 4), $sformatf("TOKEN_STATUS with core %0d", holder));
    end
    @(negedge clk);
    tok_held = 1'b0;
    tok_holder = '0;
  endtask

  // Error log
  task automatic report_error(logic [1:0] kind, int core, logic [47:0] addr);
    @(negedge clk);
    err_valid = 1'b1;
    err_kind = kind;
    err_core = CORE_W'(core);
    err_addr = addr;
    @(negedge clk);
    err_valid = 1'b0;
    err_kind = '0;
    err_core = '0;
    err_addr = '0;
    idle(3);
  endtask

  task automatic check_log(logic [4:0] status, logic [47:0] addr, logic [1:0] kind, int core, string what);
    read_check(A_ERR, 32'(status), {what, ", ERR_STATUS"});
    read_check(A_ADDR_LO, addr[31:0], {what, ", ERR_ADDR_LO"});
    read_check(A_ADDR_HI, 32'(addr[47:32]), {what, ", ERR_ADDR_HI"});
    read_check(A_INFO, 32'(kind) | (32'(core) << 4), {what, ", ERR_INFO"});
    #SAMPLE;
    checks++;
    if (irq !== |(status & e_irq_en)) fail($sformatf("%s: irq %b with status %b and enable %b", what, irq, status, e_irq_en));
  endtask

  task automatic step_error_log();
    int last;
    last = CORES - 1;
    write_ok(A_IRQ_EN, 32'h0, 4'hF, "IRQ_ENABLE");
    e_irq_en = '0;

    // The example of the register description
    report_error(ERRK_WRITE_BACK, 3 % CORES, 48'h1234_5678_9A40);
    check_log(5'h01, 48'h1234_5678_9A40, 2'd3, 3 % CORES, "WriteBack error");
    write_ok(A_ERR, 32'h1, 4'hF, "ERR_STATUS clear");
    check_log(5'h00, 48'h1234_5678_9A40, 2'd3, 3 % CORES, "WriteBack error cleared");

    // Each kind opens the log with its own bit
    report_error(ERRK_PTE_READ, last, 48'hFFFF_FFFF_FFF8);
    check_log(5'h04, 48'hFFFF_FFFF_FFF8, 2'd0, last, "PTE read error");
    write_ok(A_ERR, 32'h4, 4'hF, "ERR_STATUS clear");
    report_error(ERRK_CAS, 1, 48'h0000_8000_0018);
    check_log(5'h08, 48'h0000_8000_0018, 2'd1, 1, "CAS error");
    write_ok(A_ERR, 32'h8, 4'hF, "ERR_STATUS clear");
    report_error(ERRK_READ_UNIQUE, 0, 48'h8001_0000_0040);
    check_log(5'h10, 48'h8001_0000_0040, 2'd2, 0, "ReadUnique error");

    // Later errors set their bits and the overflow bit and leave the log
    report_error(ERRK_READ_UNIQUE, last, 48'h0000_0000_1000);
    check_log(5'h12, 48'h8001_0000_0040, 2'd2, 0, "second ReadUnique error");
    report_error(ERRK_CAS, 1, 48'h0000_0000_2000);
    report_error(ERRK_PTE_READ, 1, 48'h0000_0000_3000);
    check_log(5'h1E, 48'h8001_0000_0040, 2'd2, 0, "four errors");

    // A write with the low strobe off clears nothing, bits 7:5 are ignored
    write_ok(A_ERR, 32'hFFFF_FFFF, 4'b1110, "ERR_STATUS write without lane 0");
    write_ok(A_ERR, 32'hFFFF_FFE0, 4'hF, "ERR_STATUS write of undefined bits");
    check_log(5'h1E, 48'h8001_0000_0040, 2'd2, 0, "after writes that clear nothing");

    // The log stays closed until every error bit is clear
    write_ok(A_ERR, 32'h0000_0014, 4'hF, "ERR_STATUS clear of two bits");
    check_log(5'h0A, 48'h8001_0000_0040, 2'd2, 0, "CAS bit still set");
    report_error(ERRK_WRITE_BACK, 2 % CORES, 48'h0000_0000_4000);
    check_log(5'h0B, 48'h8001_0000_0040, 2'd2, 0, "WriteBack error while the CAS bit is set");

    // With the overflow bit alone left set, the next error is logged
    write_ok(A_ERR, 32'h0000_0009, 4'hF, "ERR_STATUS clear of all but overflow");
    check_log(5'h02, 48'h8001_0000_0040, 2'd2, 0, "overflow alone");
    report_error(ERRK_CAS, last, 48'h0000_ABCD_EF08);
    check_log(5'h0A, 48'h0000_ABCD_EF08, 2'd1, last, "CAS error logged beside overflow");
    write_ok(A_ERR, 32'h0000_001F, 4'hF, "ERR_STATUS clear of all");
    check_log(5'h00, 48'h0000_ABCD_EF08, 2'd1, last, "all clear");

    // Each enable raises the interrupt for its own bit only
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      logic [1:0] kind;
      logic [4:0] status;
      kind = bit_index == 0 ? ERRK_WRITE_BACK : bit_index == 2 ? ERRK_PTE_READ :
             bit_index == 3 ? ERRK_CAS : ERRK_READ_UNIQUE;
      status = 5'(1 << (bit_index == 1 ? 4 : bit_index));
      if (bit_index == 1) status |= 5'h03;
      write_ok(A_IRQ_EN, 32'(1 << bit_index), 4'hF, "IRQ_ENABLE");
      e_irq_en = 5'(1 << bit_index);
      report_error(kind, bit_index % CORES, 48'(64 * (bit_index + 1)));
      if (bit_index == 1) report_error(ERRK_WRITE_BACK, 0, 48'h40);
      check_log(status, 48'(64 * (bit_index + 1)), kind, bit_index % CORES, $sformatf("enable of bit %0d", bit_index));
      #SAMPLE;
      checks++;
      if (irq !== 1'b1) fail($sformatf("enable of bit %0d: no interrupt", bit_index));
      write_ok(A_IRQ_EN, ~(32'(1 << bit_index)), 4'hF, "IRQ_ENABLE other bits");
      e_irq_en = ~(5'(1 << bit_index));
      #SAMPLE;
      checks++;
      if (irq !== |(status & e_irq_en)) fail($sformatf("bit %0d with the other enables: irq %b", bit_index, irq));
      write_ok(A_IRQ_EN, 32'h1F, 4'hF, "IRQ_ENABLE all");
      e_irq_en = 5'h1F;
      write_ok(A_ERR, 32'(status), 4'hF, "ERR_STATUS clear");
      idle(1);
      #SAMPLE;
      checks++;
      if (irq !== 1'b0) fail($sformatf("bit %0d: interrupt stays after the clear", bit_index));
    end
  endtask

  // Counters
  task automatic stop_events();
    @(negedge clk);
    ev_commit = '0;
    ev_abort = '0;
    ev_abort_reason = '0;
    ev_walk = 1'b0;
    ev_read = 1'b0;
    ev_shoot = '0;
    walk_busy = '0;
    idle(3);
  endtask

  task automatic deposit(int core, int k, logic [31:0] value);
    @(negedge clk);
    dut.u_cnt.count_q[core*17+k] = value;
  endtask

  // CTRL: bit 0 alone is kept, by its byte strobe, and reaches the bundle
  task automatic step_ctrl();
    write_ok(A_CTRL, 32'hFFFF_FFFF, 4'hF, "CTRL all ones");
    e_ctrl = 1'b1;
    read_check(A_CTRL, 32'h1, "CTRL after writing all ones");
    check_cfg("CTRL set");
    write_ok(A_CTRL, 32'h0, 4'b1110, "CTRL without the lane of bit 0");
    read_check(A_CTRL, 32'h1, "CTRL after a write without its lane");
    write_ok(A_CTRL, 32'hFFFF_FFFE, 4'hF, "CTRL bit 0 clear");
    e_ctrl = 1'b0;
    read_check(A_CTRL, 32'h0, "CTRL after clearing bit 0");
    check_cfg("CTRL clear");
    write_ok(A_CTRL, 32'h1, 4'b0001, "CTRL bit 0 by its lane");
    e_ctrl = 1'b1;
    check_cfg("CTRL set by its lane");
    check_all_rw("after CTRL writes");
  endtask

  // COUNT_SUSPEND counts aborts with reason 12 only, and the walk counter,
  // which shares index 12 in COUNT, does not see them
  task automatic step_suspend_counters();
    logic [31:0] walks[MAX_CORES];
    for (int c = 0; c < CORES; c++) begin
      apb_read_raw(count_addr(c, 12), walks[c]);
      for (int n = 0; n < c + 2; n++) begin
        @(negedge clk);
        ev_abort = CORES'(1) << c;
        ev_abort_reason = '0;
        ev_abort_reason[c*ABR_W+:ABR_W] = ABR_SUSPEND;
        @(negedge clk);
        ev_abort = '0;
      end
      @(negedge clk);
      ev_abort = CORES'(1) << c;
      ev_abort_reason = '0;
      ev_abort_reason[c*ABR_W+:ABR_W] = ABR_EXPLICIT;
      @(negedge clk);
      ev_abort = '0;
    end
    stop_events();
    for (int c = 0; c < CORES; c++) begin
      read_check(suspend_addr(c), 32'(c + 2), $sformatf("COUNT_SUSPEND[%0d] after suspend-rule aborts", c));
      read_check(count_addr(c, 12), walks[c], $sformatf("COUNT[%0d][12] after suspend-rule aborts", c));
    end

    // Clear by lanes, saturation, and a clear that drops its cycle's event
    write_ok(suspend_addr(0), 32'h0, 4'b0001, "COUNT_SUSPEND clear of lane 0");
    read_check(suspend_addr(0), 32'h0, "COUNT_SUSPEND[0] after its clear");
    deposit(CORES - 1, 16, 32'hFFFF_FFFE);
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      ev_abort = CORES'(1) << (CORES - 1);
      ev_abort_reason = '0;
      ev_abort_reason[(CORES-1)*ABR_W+:ABR_W] = ABR_SUSPEND;
    end
    stop_events();
    read_check(suspend_addr(CORES - 1), 32'hFFFF_FFFF, "COUNT_SUSPEND at its limit");
    write_ok(suspend_addr(CORES - 1), 32'h0, 4'b1000, "COUNT_SUSPEND clear of lane 3");
    read_check(suspend_addr(CORES - 1), 32'h00FF_FFFF, "COUNT_SUSPEND after clearing lane 3");
    write_ok(suspend_addr(CORES - 1), 32'h0, 4'hF, "COUNT_SUSPEND clear");
    read_check(suspend_addr(CORES - 1), 32'h0, "COUNT_SUSPEND after a full clear");
  endtask

  task automatic apb_read_raw(logic [11:0] addr, output logic [31:0] value);
    logic error;
    apb(1'b0, addr, 32'h0, 4'h0, 3'd0, value, error);
    checks++;
    if (error) fail($sformatf("read of %h answered with PSLVERR", addr));
  endtask

  task automatic step_counters();
    longint want[MAX_CORES][16];
    logic [31:0] rdata;
    logic error;

    for (int c = 0; c < CORES; c++) for (int k = 0; k < 16; k++) want[c][k] = 0;

    // One kind of event at a time, on each core with its own number
    for (int c = 0; c < CORES; c++) begin
      for (int n = 0; n <= c; n++) begin
        @(negedge clk);
        ev_commit = CORES'(1) << c;
        ev_shoot = CORES'(1) << c;
        ev_walk = 1'b1;
        ev_walk_core = CORE_W'(c);
        @(negedge clk);
        ev_commit = '0;
        ev_shoot = '0;
        ev_walk = 1'b0;
        ev_read = 1'b1;
        ev_read_core = CORE_W'(c);
        @(negedge clk);
        ev_read = 1'b0;
      end
      want[c][0] = c + 1;
      want[c][12] = c + 1;
      want[c][13] = c + 1;
      want[c][14] = c + 1;
      for (int reason = 1; reason <= 11; reason++) begin
        repeat ((reason + c) % 3 + 1) begin
          @(negedge clk);
          ev_abort = CORES'(1) << c;
          ev_abort_reason = '0;
          ev_abort_reason[c*ABR_W+:ABR_W] = ABR_W'(reason);
          @(negedge clk);
          ev_abort = '0;
        end
        want[c][reason] = (reason + c) % 3 + 1;
      end
    end

    // Walk cycles count every walker of the core in every cycle
    @(negedge clk);
    for (int w = 0; w < WALKERS; w++) walk_core[w*CORE_W+:CORE_W] = CORE_W'(w % CORES);
    walk_busy = '1;
    repeat (9) @(negedge clk);
    walk_busy = '0;
    for (int w = 0; w < WALKERS; w++) want[w % CORES][15] += 9;
    stop_events();
    for (int c = 0; c < CORES; c++) begin
      for (int k = 0; k < 16; k++) read_check(count_addr(c, k), want[c][k][31:0], $sformatf("COUNT[%0d][%0d] after directed events", c, k));
    end

    // A read returns the events up to the cycle before its setup phase. One
    // commit comes in the cycle before the setup phase and one in it.
    @(negedge clk);
    ev_commit = CORES'(1);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = count_addr(0, 0);
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    ev_commit = '0;
    @(negedge clk);
    #SAMPLE;
    expect_value("COUNT[0][0] with an event in the setup phase", prdata, 32'(want[0][0] + 1));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_check(count_addr(0, 0), 32'(want[0][0] + 2), "COUNT[0][0] on the next read");
    want[0][0] += 2;

    // A write clears its lanes whatever the data, and drops the events of
    // the cycle in which it takes effect
    @(negedge clk);
    walk_core = '0;
    walk_busy = WALKERS'(1);
    idle(4);
    apb(1'b1, count_addr(0, 15), 32'hFFFF_FFFF, 4'hF, 3'd0, rdata, error);
    repeat (6) @(negedge clk);
    walk_busy = '0;
    stop_events();
    read_check(count_addr(0, 15), 32'd6, "walk cycles after a clear under events");
    want[0][15] = 6;

    // Saturation of every counter of a core, by one event a cycle and by
    // many walkers a cycle
    for (int k = 0; k < 16; k++) deposit(CORES - 1, k, 32'hFFFF_FFFD);
    for (int n = 0; n < 5; n++) begin
      @(negedge clk);
      ev_commit = CORES'(1) << (CORES - 1);
      ev_shoot = CORES'(1) << (CORES - 1);
      ev_walk = 1'b1;
      ev_walk_core = CORE_W'(CORES - 1);
      ev_read = 1'b1;
      ev_read_core = CORE_W'(CORES - 1);
      ev_abort = CORES'(1) << (CORES - 1);
      ev_abort_reason = '0;
      ev_abort_reason[(CORES-1)*ABR_W+:ABR_W] = ABR_W'(n % 11 + 1);
      for (int w = 0; w < WALKERS; w++) walk_core[w*CORE_W+:CORE_W] = CORE_W'(CORES - 1);
      walk_busy = '1;
    end
    stop_events();
    for (int k = 0; k < 16; k++) begin
      logic [31:0] value;
      value = k == 0 || k >= 12 ? 32'hFFFF_FFFF : k <= 5 ? 32'hFFFF_FFFE : 32'hFFFF_FFFD;
      read_check(count_addr(CORES - 1, k), value, $sformatf("COUNT[%0d][%0d] at its limit", CORES - 1, k));
      want[CORES-1][k] = value;
    end

    // More events leave a full counter full
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      ev_commit = CORES'(1) << (CORES - 1);
      walk_busy = '1;
    end
    stop_events();
    read_check(count_addr(CORES - 1, 0), 32'hFFFF_FFFF, "full commit counter after more events");
    read_check(count_addr(CORES - 1, 15), 32'hFFFF_FFFF, "full walk-cycle counter after more events");

    // Clears of some lanes of a full counter, then counting from there
    write_ok(count_addr(CORES - 1, 0), 32'h0, 4'b0011, "COUNT clear of lanes 1:0");
    read_check(count_addr(CORES - 1, 0), 32'hFFFF_0000, "full counter after clearing lanes 1:0");
    write_ok(count_addr(CORES - 1, 0), 32'h1234_5678, 4'b1000, "COUNT clear of lane 3");
    read_check(count_addr(CORES - 1, 0), 32'h00FF_0000, "counter after clearing lane 3");
    @(negedge clk);
    ev_commit = CORES'(1) << (CORES - 1);
    repeat (2) @(negedge clk);
    stop_events();
    read_check(count_addr(CORES - 1, 0), 32'h00FF_0003, "counter counting on after partial clears");
    write_ok(count_addr(CORES - 1, 15), 32'h0, 4'h0, "COUNT write without strobes");
    read_check(count_addr(CORES - 1, 15), 32'hFFFF_FFFF, "full counter after a write without strobes");
    write_ok(count_addr(CORES - 1, 15), 32'hFFFF_FFFF, 4'hF, "COUNT clear");
    read_check(count_addr(CORES - 1, 15), 32'h0, "counter after a full clear");

    // Other counters kept their values
    for (int c = 0; c < CORES - 1; c++) begin
      for (int k = 0; k < 16; k++) read_check(count_addr(c, k), want[c][k][31:0], $sformatf("COUNT[%0d][%0d] at the end", c, k));
    end
  endtask

  // Reset cuts a transfer in each of its three cycles
  task automatic step_reset_cut();
    for (int phase = 0; phase < 3; phase++) begin
      for (int write = 0; write < 2; write++) begin
        write_ok(A_GTO, 32'h0000_0BAD, 4'hF, "GRANT_TIMEOUT before the cut");
        write_ok(12'h0C4, 32'h0000_0107, 4'hF, "PART_QUOTA[0] before the cut");
        write_ok(A_IRQ_EN, 32'h1F, 4'hF, "IRQ_ENABLE before the cut");
        report_error(ERRK_CAS, 0, 48'h40);
        @(negedge clk);
        ev_commit = '1;
        @(negedge clk);
        ev_commit = '0;
        psel = 1'b1;
        penable = 1'b0;
        pwrite = write[0];
        paddr = write ? A_THR : A_GTO;
        pwdata = 32'h0000_00EE;
        pstrb = write ? 4'hF : 4'h0;
        if (phase >= 1) begin
          @(negedge clk);
          penable = 1'b1;
        end
        if (phase == 2) begin
          #SAMPLE;
          checks++;
          if (pready !== 1'b0) fail("ready in the first access cycle before a reset");
          @(negedge clk);
        end
        #1 rst_n = 1'b0;
        #(SAMPLE - 1);
        checks++;
        if (pready !== 1'b0) fail($sformatf("transfer completed under reset (phase %0d)", phase));
        @(negedge clk);
        #SAMPLE;
        checks++;
        if (pready !== 1'b0) fail($sformatf("ready in reset (phase %0d)", phase));
        @(negedge clk);
        psel = 1'b0;
        penable = 1'b0;
        rst_n = 1'b1;
        check_reset_state($sformatf("after a reset in cycle %0d of a %s", phase, write ? "write" : "read"));
      end
    end
  endtask

  initial begin
    expect_reset_values();
    step_reset();
    check_reset_state("reset values");
    step_fields();
    step_errors();
    step_back_to_back();
    step_token_status();
    step_error_log();
    step_counters();
    step_ctrl();
    step_suspend_counters();
    step_reset_cut();

    if (checks < 1000) fail($sformatf("only %0d checks ran", checks));
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS tb_csr_directed: %0d cores, %0d walkers, %0d checks", CORES, WALKERS, checks);
    $finish;
  end

endmodule
