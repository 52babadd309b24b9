// Unit test of skh_csr with an APB driver and a register model
`ifndef TB_CORES
`define TB_CORES 8
`endif
`ifndef TB_WALKERS
`define TB_WALKERS 6
`endif

module tb_csr;

  `include "skh_defs.vh"

  localparam CORES = `TB_CORES;
  localparam WALKERS = `TB_WALKERS;
  localparam L2TLB_ENTRIES = 1024;
  localparam WATCHDOG = 200000;
  localparam longint FULL = 64'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [CFG_W-1:0] cfg;

  logic tok_held;
  logic [CORE_W-1:0] tok_holder;
  logic [CORES-1:0] ev_commit;
  logic [CORES-1:0] ev_abort;
  logic [CORES*ABR_W-1:0] ev_abort_reason;
  logic ev_walk;
  logic [CORE_W-1:0] ev_walk_core;
  logic ev_read;
  logic [CORE_W-1:0] ev_read_core;
  logic [CORES-1:0] ev_shoot;
  logic [WALKERS-1:0] walk_busy;
  logic [WALKERS*CORE_W-1:0] walk_core;
  logic err_valid;
  logic [ERRK_W-1:0] err_kind;
  logic [CORE_W-1:0] err_core;
  logic [PA_W-1:0] err_addr;

  int errors = 0;
  int cycle = 0;
  int reads_checked = 0;
  int slverrs_seen = 0;
  int irqs_seen = 0;
  int saturations = 0;
  logic events_on;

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

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // Register model
  logic [7:0] m_thr;
  logic [9:0] m_lim;
  logic [15:0] m_gto;
  logic [4:0] m_irq_en;
  logic [4:0] m_err;
  logic [47:0] m_err_addr;
  logic [2:0] m_err_core;
  logic [1:0] m_err_kind;
  logic [3:0] m_quota[MAX_CORES];
  logic [3:0] m_weight[MAX_CORES];
  logic [16:0] m_pmap[PT_ENTRIES];
  logic [31:0] m_pmask[PARTS];
  logic [3:0] m_pquota[PARTS];
  logic [3:0] m_pmax[PARTS];
  // Counter 16 of a core is its COUNT_SUSPEND
  localparam int COUNTERS = 17;
  localparam int K_SUSPEND = 16;
  logic m_ctrl;
  longint m_count[MAX_CORES][COUNTERS];
  longint m_count_setup[MAX_CORES][COUNTERS];

  task automatic model_reset();
    m_thr = 8'd4;
    m_lim = 10'd512;
    m_gto = 16'd1024;
    m_irq_en = '0;
    m_err = '0;
    m_err_addr = '0;
    m_err_core = '0;
    m_err_kind = '0;
    m_ctrl = 1'b0;
    for (int c = 0; c < MAX_CORES; c++) begin
      m_quota[c] = 4'd2;
      m_weight[c] = 4'd1;
      for (int k = 0; k < COUNTERS; k++) m_count[c][k] = 0;
    end
    for (int e = 0; e < PT_ENTRIES; e++) m_pmap[e] = '0;
    for (int p = 0; p < PARTS; p++) begin
      m_pmask[p]  = '1;
      m_pquota[p] = 4'd8;
      m_pmax[p] = 4'(WALKERS);
    end
  endtask

  // Decode of the register map as the specification gives it
  typedef enum {
    R_NONE,
    R_ID,
    R_BUILD,
    R_THR,
    R_LIM,
    R_GTO,
    R_TOKST,
    R_ERR,
    R_ADDR_LO,
    R_ADDR_HI,
    R_IRQ_EN,
    R_ERR_INFO,
    R_CTRL,
    R_SUSP,
    R_QUOTA,
    R_WEIGHT,
    R_PMAP,
    R_PMASK,
    R_PQUOTA,
    R_COUNT
  } reg_t;

  function automatic reg_t decode(logic [11:0] addr, output int index, output int sub);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    index = 0;
    sub = 0;
    case (a)
      12'h000: return R_ID;
      12'h004: return R_BUILD;
      12'h008: return R_THR;
      12'h00C: return R_LIM;
      12'h010: return R_GTO;
      12'h014: return R_TOKST;
      12'h018: return R_ERR;
      12'h01C: return R_ADDR_LO;
      12'h020: return R_ADDR_HI;
      12'h024: return R_IRQ_EN;
      12'h028: return R_ERR_INFO;
      12'h02C: return R_CTRL;
      default: ;
    endcase
    if (a >= 12'h040 && a < 12'h060) begin
      index = (a - 12'h040) / 4;
      return index < CORES ? R_QUOTA : R_NONE;
    end
    if (a >= 12'h060 && a < 12'h080) begin
      index = (a - 12'h060) / 4;
      return index < CORES ? R_WEIGHT : R_NONE;
    end
    if (a >= 12'h080 && a < 12'h0A0) begin
      index = (a - 12'h080) / 4;
      return R_PMAP;
    end
    if (a >= 12'h0A0 && a < 12'h0C0) begin
      index = (a - 12'h0A0) / 4;
      sub = K_SUSPEND;
      return index < CORES ? R_SUSP : R_NONE;
    end
    if (a >= 12'h0C0 && a < 12'h0E0) begin
      index = (a - 12'h0C0) / 8;
      return a[2] ? R_PQUOTA : R_PMASK;
    end
    if (a >= 12'h400 && a < 12'h600) begin
      index = (a - 12'h400) / 64;
      sub = ((a - 12'h400) % 64) / 4;
      return index < CORES ? R_COUNT : R_NONE;
    end
    return R_NONE;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int index;
    int sub;
    case (decode(addr, index, sub))
      R_ID: return 32'h534B_4801;
      R_BUILD: return 32'(CORES) | (32'(WALKERS) << 4) | (32'(L2TLB_ENTRIES) << 8);
      R_THR: return 32'(m_thr);
      R_LIM: return 32'(m_lim);
      R_GTO: return 32'(m_gto);
      R_TOKST: return 32'(tok_held) | (32'(tok_holder) << 4);
      R_ERR: return 32'(m_err);
      R_ADDR_LO: return m_err_addr[31:0];
      R_ADDR_HI: return 32'(m_err_addr[47:32]);
      R_IRQ_EN: return 32'(m_irq_en);
      R_ERR_INFO: return 32'(m_err_kind) | (32'(m_err_core) << 4);
      R_CTRL: return 32'(m_ctrl);
      R_SUSP: return m_count[index][sub][31:0];
      R_QUOTA: return 32'(m_quota[index]);
      R_WEIGHT: return 32'(m_weight[index]);
      R_PMAP: return 32'(m_pmap[index]);
      R_PMASK: return m_pmask[index];
      R_PQUOTA: return 32'(m_pquota[index]) | (32'(m_pmax[index]) << 8);
      R_COUNT: return m_count[index][sub][31:0];
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic model_error(logic [11:0] addr, logic write);
    int index;
    int sub;
    reg_t kind;
    kind = decode(addr, index, sub);
    if (kind == R_NONE) return 1'b1;
    if (write && kind inside {R_ID, R_BUILD, R_TOKST, R_ADDR_LO, R_ADDR_HI, R_ERR_INFO}) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strb);
    logic [31:0] bits;
    for (int lane = 0; lane < 4; lane++) bits[lane*8+:8] = {8{strb[lane]}};
    return bits;
  endfunction

  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int index;
    int sub;
    logic [31:0] mask;
    logic [31:0] merged;
    mask = strobe_bits(strb);
    merged = (model_read(addr) & ~mask) | (data & mask);
    case (decode(addr, index, sub))
      R_THR: m_thr = merged[7:0];
      R_LIM: m_lim = merged[9:0] > 512 ? 10'd512 : merged[9:0];
      R_GTO: m_gto = merged[15:0];
      R_IRQ_EN: m_irq_en = merged[4:0];
      R_CTRL: m_ctrl = merged[0];
      R_ERR: m_err = m_err & ~(data[4:0] & mask[4:0]);
      R_QUOTA: m_quota[index] = merged[3:0];
      R_WEIGHT: m_weight[index] = merged[3:0];
      R_PMAP: m_pmap[index] = merged[16:0];
      R_PMASK: m_pmask[index] = merged;
      R_PQUOTA: begin
        m_pquota[index] = merged[3:0] == 0 ? 4'd1 : merged[3:0];
        m_pmax[index] = merged[11:8] == 0 ? 4'd1 : merged[11:8] > WALKERS ? 4'(WALKERS) : merged[11:8];
      end
      R_COUNT, R_SUSP: m_count[index][sub] = m_count[index][sub] & ~longint'(mask);
      default: ;
    endcase
  endtask

  function automatic logic [CFG_W-1:0] model_cfg();
    logic [CFG_W-1:0] bundle;
    bundle = '0;
    for (int e = 0; e < PT_ENTRIES; e++) bundle[CFG_PT_LSB+e*PT_W+:PT_W] = m_pmap[e];
    for (int p = 0; p < PARTS; p++) begin
      bundle[CFG_PM_LSB+p*PM_W+:32] = m_pmask[p];
      bundle[CFG_PM_LSB+p*PM_W+PM_QUOTA_LSB+:QUOTA_W] = m_pquota[p];
      bundle[CFG_PM_LSB+p*PM_W+PM_MAX_LSB+:QUOTA_W] = m_pmax[p];
    end
    for (int c = 0; c < CORES; c++) begin
      bundle[CFG_CQ_LSB+c*QUOTA_W+:QUOTA_W]   = m_quota[c];
      bundle[CFG_WT_LSB+c*WEIGHT_W+:WEIGHT_W] = m_weight[c];
    end
    bundle[CFG_TOK_THR_LSB+:CFG_TOK_THR_W]   = m_thr;
    bundle[CFG_SNP_LIM_LSB+:CFG_SNP_LIM_W]   = m_lim;
    bundle[CFG_GRANT_TO_LSB+:CFG_GRANT_TO_W] = m_gto;
    bundle[CFG_GPF_SUSP] = m_ctrl;
    return bundle;
  endfunction

  // Model step at every clock edge: check the outputs, answer the transfer,
  // then apply the events and the write of this cycle
  logic [31:0] expect_rdata;
  logic expect_err;
  logic in_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      in_wait <= 1'b0;
    end else begin
      logic write_done;
      int clear_core;
      int clear_index;

      if (cfg !== model_cfg()) fail("configuration bundle differs from the model");
      if (irq !== (|(m_err & m_irq_en))) fail($sformatf("irq %b, status %b enable %b", irq, m_err, m_irq_en));
      if (irq) irqs_seen++;

      // Transfer. A counter read returns the events before the setup phase.
      write_done = 1'b0;
      if (psel && !penable) m_count_setup = m_count;
      if (psel && penable && !in_wait) begin
        int count_core;
        int count_index;
        if (pready) fail("no wait state");
        expect_rdata = pwrite ? 32'h0 : model_read(paddr);
        if (!pwrite && decode(paddr, count_core, count_index) inside {R_COUNT, R_SUSP}) begin
          expect_rdata = m_count_setup[count_core][count_index][31:0];
        end
        expect_err = model_error(paddr, pwrite);
        if (expect_err) expect_rdata = 32'h0;
        in_wait <= 1'b1;
      end else if (psel && penable && in_wait) begin
        if (!pready) fail("transfer not completed after one wait state");
        else begin
          if (pslverr !== expect_err) fail($sformatf("%s of %h: error %b, expected %b", pwrite ? "write" : "read", paddr, pslverr, expect_err));
          if (pslverr) slverrs_seen++;
          if (!pwrite && prdata !== expect_rdata) begin
            fail($sformatf("read of %h: %h, expected %h", paddr, prdata, expect_rdata));
          end
          if (!pwrite) reads_checked++;
          write_done = pwrite && !expect_err;
        end
        in_wait <= 1'b0;
      end else if (pready) begin
        fail("ready outside a transfer");
      end

      // Counters. A cleared counter drops the events of its clear cycle.
      // The address is decoded only inside the write_done branch, because
      // the Verilator build calls a function with output arguments on the
      // right of && even when the left side is false. The model then dropped
      // a counter's events in every cycle in which paddr pointed at it.
      clear_core = -1;
      clear_index = -1;
      if (write_done) begin
        if (!(decode(paddr, clear_core, clear_index) inside {R_COUNT, R_SUSP})) begin
          clear_core = -1;
          clear_index = -1;
        end
      end
      for (int c = 0; c < CORES; c++) begin
        int busy;
        longint add[COUNTERS];
        int reason;
        for (int k = 0; k < COUNTERS; k++) add[k] = 0;
        add[0] = ev_commit[c];
        reason = ev_abort_reason[c*ABR_W+:ABR_W];
        if (ev_abort[c]) add[reason == ABR_SUSPEND ? K_SUSPEND : reason] += 1;
        add[12] = ev_walk && ev_walk_core == c;
        add[13] = ev_read && ev_read_core == c;
        add[14] = ev_shoot[c];
        busy = 0;
        for (int w = 0; w < WALKERS; w++) if (walk_busy[w] && walk_core[w*CORE_W+:CORE_W] == c) busy++;
        add[15] = busy;
        for (int k = 0; k < COUNTERS; k++) begin
          if (c == clear_core && k == clear_index) continue;
          if (m_count[c][k] + add[k] >= FULL) begin
            if (m_count[c][k] != FULL && add[k] != 0) saturations++;
            m_count[c][k] = FULL;
          end else begin
            m_count[c][k] = m_count[c][k] + add[k];
          end
        end
      end
      if (write_done) model_write(paddr, pwdata, pstrb);

      // Error log
      if (err_valid) begin
        logic full;
        full = |(m_err & 5'b11101);
        case (err_kind)
          ERRK_PTE_READ: m_err[2] = 1'b1;
          ERRK_CAS: m_err[3] = 1'b1;
          ERRK_READ_UNIQUE: m_err[4] = 1'b1;
          default: m_err[0] = 1'b1;
        endcase
        if (full) m_err[1] = 1'b1;
        else begin
          m_err_addr = err_addr;
          m_err_core = err_core;
          m_err_kind = err_kind;
        end
      end
    end
  end

  // APB driver
  task automatic apb(logic write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom_range(7));
    @(posedge clk);
    #1 penable = 1'b1;
    do begin
      @(posedge clk);
      #1;
    end while (!pready && rst_n);
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [11:0] pick_address();
    logic [11:0] table_addr[] = '{
        12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024,
        12'h028, 12'h02C, 12'h030, 12'h03C, 12'h044, 12'h05C, 12'h064, 12'h07C, 12'h084, 12'h09C,
        12'h0A0, 12'h0A4, 12'h0BC, 12'h0C0, 12'h0C4, 12'h0D8, 12'h0DC, 12'h0E0, 12'h100, 12'h3FC, 12'h400, 12'h43C,
        12'h478, 12'h5FC, 12'h600, 12'hFFC};
    case ($urandom_range(4))
      0: return table_addr[$urandom_range(table_addr.size() - 1)];
      1: return 12'h400 + 12'($urandom_range(8 * 16 - 1) * 4);
      2: return 12'h040 + 12'($urandom_range(47) * 4);
      3: return 12'h0A0 + 12'($urandom_range(8) * 4);
      default: return 12'($urandom_range(4095));
    endcase
  endfunction

  // Random events, changed away from the clock edge
  always @(negedge clk) begin
    if (events_on) begin
      ev_commit = CORES'($urandom) & CORES'($urandom);
      ev_abort = CORES'($urandom) & CORES'($urandom);
      for (int c = 0; c < CORES; c++) ev_abort_reason[c*ABR_W+:ABR_W] = ABR_W'($urandom_range(12, 1));
      ev_walk = $urandom_range(1);
      ev_walk_core = CORE_W'($urandom_range(CORES - 1));
      ev_read = $urandom_range(1);
      ev_read_core = CORE_W'($urandom_range(CORES - 1));
      ev_shoot = CORES'($urandom) & CORES'($urandom);
      walk_busy = WALKERS'($urandom);
      for (int w = 0; w < WALKERS; w++) walk_core[w*CORE_W+:CORE_W] = CORE_W'($urandom_range(CORES - 1));
      err_valid = $urandom_range(40) == 0;
      err_kind = ERRK_W'($urandom);
      err_core = CORE_W'($urandom_range(CORES - 1));
      err_addr = {PA_W'($urandom), 32'($urandom)};
      tok_held = $urandom_range(1);
      tok_holder = CORE_W'($urandom);
    end else begin
      ev_commit = '0;
      ev_abort = '0;
      ev_walk = 1'b0;
      ev_read = 1'b0;
      ev_shoot = '0;
      walk_busy = '0;
      err_valid = 1'b0;
    end
  end

  initial begin
    logic [31:0] rdata;
    logic error;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    events_on = 1'b0;
    tok_held = 1'b0;
    tok_holder = '0;
    ev_abort_reason = '0;
    ev_walk_core = '0;
    ev_read_core = '0;
    walk_core = '0;
    err_kind = '0;
    err_core = '0;
    err_addr = '0;

    #3 rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // An access that starts in the first cycle after reset
    #1 rst_n = 1'b1;
    apb(1'b0, 12'h000, 32'h0, 4'h0, rdata, error);
    if (error || rdata !== 32'h534B_4801) fail($sformatf("first read after reset: %h error %b", rdata, error));

    // Reset values of every register
    for (int addr = 0; addr < 12'h700; addr += 4) begin
      apb(1'b0, 12'(addr), 32'h0, 4'h0, rdata, error);
    end

    // Byte strobes, the snoop-limit cap and read-only writes
    apb(1'b1, 12'h0C0, 32'h1234_5678, 4'b0101, rdata, error);
    apb(1'b0, 12'h0C0, 32'h0, 4'h0, rdata, error);
    if (rdata !== 32'hFF34_FF78) fail($sformatf("PART_MASK after a strobed write: %h", rdata));
    apb(1'b1, 12'h00C, 32'h0000_03FF, 4'hF, rdata, error);
    apb(1'b0, 12'h00C, 32'h0, 4'h0, rdata, error);
    if (rdata !== 32'd512) fail($sformatf("SNOOP_LIMIT after writing 1023: %0d", rdata));
    apb(1'b1, 12'h00C, 32'hD0C0_314A, 4'hF, rdata, error);
    apb(1'b0, 12'h00C, 32'h0, 4'h0, rdata, error);
    if (rdata !== 32'h14A) fail($sformatf("SNOOP_LIMIT after writing D0C0314A: %h", rdata));
    apb(1'b1, 12'h000, 32'hFFFF_FFFF, 4'hF, rdata, error);
    if (!error) fail("write to ID without an error");

    // Counters: traffic, saturation and the clear rule
    events_on = 1'b1;
    repeat (200) @(posedge clk);

    // Events are counted a cycle after they happen, so they stop for two
    // cycles around the deposit of the near-full values.
    events_on = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    for (int c = 0; c < CORES; c++) begin
      for (int k = 0; k < COUNTERS; k++) begin
        dut.u_cnt.count_q[c*COUNTERS+k] = 32'hFFFF_FFF0;
        m_count[c][k] = 64'hFFFF_FFF0;
      end
    end
    events_on = 1'b1;
    repeat (300) @(posedge clk);
    #1;
    for (int c = 0; c < CORES; c++) apb(1'b0, 12'(12'h400 + c * 64 + 15 * 4), 32'h0, 4'h0, rdata, error);
    for (int c = 0; c < CORES; c++) apb(1'b1, 12'(12'h400 + c * 64 + 15 * 4), 32'h0, 4'b0011, rdata, error);

    // Random accesses with events and errors running
    for (int step = 0; step < 3000; step++) begin
      logic write;
      logic [11:0] addr;
      logic [31:0] data;
      write = $urandom_range(2) == 0;
      addr = pick_address();
      data = $urandom;
      if (addr == 12'h024 && $urandom_range(1)) data = 32'h1F;
      apb(write, addr, data, 4'($urandom), rdata, error);
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) @(posedge clk);
      #1;

      // Reset in the middle of a transfer
      if (step % 1000 == 500) begin
        psel = 1'b1;
        pwrite = 1'b1;
        paddr = 12'h008;
        pwdata = 32'h77;
        pstrb = 4'hF;
        @(posedge clk);
        #1 penable = 1'b1;
        #2 rst_n = 1'b0;
        @(posedge clk);
        #1;
        if (pready) fail("ready in reset");
        psel = 1'b0;
        penable = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        apb(1'b0, 12'h008, 32'h0, 4'h0, rdata, error);
        if (rdata !== 32'd4) fail($sformatf("write cut by reset took effect: %h", rdata));
      end
    end
    events_on = 1'b0;

    if (reads_checked < 1000 || slverrs_seen < 100 || irqs_seen == 0 || saturations == 0) begin
      fail($sformatf("too little coverage: %0d reads, %0d errors, %0d irq cycles, %0d saturations",
                     reads_checked, slverrs_seen, irqs_seen, saturations));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_csr: %0d cores, %0d reads, %0d PSLVERR, %0d saturations", CORES, reads_checked,
             slverrs_seen, saturations);
    $finish;
  end

endmodule
