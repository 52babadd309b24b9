// Top-level testbench of skh_top

`ifndef TB_CORES
`define TB_CORES 8
`endif
`ifndef TB_L2TLB_ENTRIES
`define TB_L2TLB_ENTRIES 2048
`endif
`ifndef TB_WALKERS
`define TB_WALKERS 6
`endif

module tb_top;
  import skh_tb_pkg::*;
  import skh_top_env_pkg::*;

  localparam int CORES = `TB_CORES;
  localparam int L2TLB_ENTRIES = `TB_L2TLB_ENTRIES;
  localparam int WALKERS = `TB_WALKERS;

  // Page tables live here, data pages anywhere else
  localparam bit [47:0] POOL_BASE = 48'h0000_4000_0000;
  localparam bit [47:0] POOL_BYTES = 48'h0000_1000_0000;

  logic clk;
  logic rst_n;

  // Core ports
  logic [CORES-1:0] itlb_req_valid;
  logic [CORES-1:0] itlb_req_ready;
  logic [CORES*64-1:0] itlb_req_vaddr;
  logic [CORES-1:0] itlb_req_tx;
  logic [CORES*6-1:0] itlb_req_tag;
  logic [CORES-1:0] itlb_rsp_valid;
  logic [CORES*6-1:0] itlb_rsp_tag;
  logic [CORES*48-1:0] itlb_rsp_paddr;
  logic [CORES*2-1:0] itlb_rsp_fault;
  logic [CORES*50-1:0] itlb_rsp_gpa;
  logic [CORES-1:0] itlb_rsp_aborted;

  logic [2*CORES-1:0] dtlb_req_valid;
  logic [2*CORES-1:0] dtlb_req_ready;
  logic [2*CORES*64-1:0] dtlb_req_vaddr;
  logic [2*CORES-1:0] dtlb_req_store;
  logic [2*CORES-1:0] dtlb_req_tx;
  logic [2*CORES*6-1:0] dtlb_req_tag;
  logic [2*CORES-1:0] dtlb_rsp_valid;
  logic [2*CORES*6-1:0] dtlb_rsp_tag;
  logic [2*CORES*48-1:0] dtlb_rsp_paddr;
  logic [2*CORES*2-1:0] dtlb_rsp_fault;
  logic [2*CORES*50-1:0] dtlb_rsp_gpa;
  logic [2*CORES-1:0] dtlb_rsp_aborted;

  logic [CORES*201-1:0] ctx;

  logic [CORES-1:0] txop_valid;
  logic [CORES-1:0] txop_ready;
  logic [CORES*TXOP_W-1:0] txop_op;
  logic [CORES*8-1:0] txop_code;
  logic [CORES-1:0] txop_rsp_valid;
  logic [CORES*2-1:0] txop_rsp_status;
  logic [CORES*3-1:0] txop_rsp_depth;
  logic [CORES-1:0] txab_valid;
  logic [CORES*4-1:0] txab_reason;
  logic [CORES*8-1:0] txab_code;
  logic [CORES-1:0] txab_retry;
  logic [CORES-1:0] txab_token;

  logic [2*CORES-1:0] txa_req_valid;
  logic [2*CORES-1:0] txa_req_ready;
  logic [2*CORES-1:0] txa_req_store;
  logic [2*CORES*48-1:0] txa_req_addr;
  logic [2*CORES*2-1:0] txa_req_size;
  logic [2*CORES*64-1:0] txa_req_wdata;
  logic [2*CORES*8-1:0] txa_req_mask;
  logic [2*CORES*4-1:0] txa_req_tag;
  logic [2*CORES-1:0] txa_rsp_valid;
  logic [2*CORES*4-1:0] txa_rsp_tag;
  logic [2*CORES*2-1:0] txa_rsp_status;
  logic [2*CORES*64-1:0] txa_rsp_rdata;

  logic [CORES-1:0] sd_req_valid;
  logic [CORES-1:0] sd_req_ready;
  logic [CORES*3-1:0] sd_req_type;
  logic [CORES-1:0] sd_req_virt;
  logic [CORES*14-1:0] sd_req_vmid;
  logic [CORES*16-1:0] sd_req_asid;
  logic [CORES*64-1:0] sd_req_addr;
  logic [CORES-1:0] sd_ack_valid;
  logic [CORES-1:0] sd_ack_err;

  // APB, idle until the register block exists
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  skh_cluster_if cluster (
      .clk  (clk),
      .rst_n(rst_n)
  );

  skh_top #(
      .CORES(CORES),
      .L2TLB_ENTRIES(L2TLB_ENTRIES),
      .WALKERS(WALKERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .itlb_req_valid_i(itlb_req_valid),
      .itlb_req_ready_o(itlb_req_ready),
      .itlb_req_vaddr_i(itlb_req_vaddr),
      .itlb_req_tx_i(itlb_req_tx),
      .itlb_req_tag_i(itlb_req_tag),
      .itlb_rsp_valid_o(itlb_rsp_valid),
      .itlb_rsp_tag_o(itlb_rsp_tag),
      .itlb_rsp_paddr_o(itlb_rsp_paddr),
      .itlb_rsp_fault_o(itlb_rsp_fault),
      .itlb_rsp_gpa_o(itlb_rsp_gpa),
      .itlb_rsp_aborted_o(itlb_rsp_aborted),
      .dtlb_req_valid_i(dtlb_req_valid),
      .dtlb_req_ready_o(dtlb_req_ready),
      .dtlb_req_vaddr_i(dtlb_req_vaddr),
      .dtlb_req_store_i(dtlb_req_store),
      .dtlb_req_tx_i(dtlb_req_tx),
      .dtlb_req_tag_i(dtlb_req_tag),
      .dtlb_rsp_valid_o(dtlb_rsp_valid),
      .dtlb_rsp_tag_o(dtlb_rsp_tag),
      .dtlb_rsp_paddr_o(dtlb_rsp_paddr),
      .dtlb_rsp_fault_o(dtlb_rsp_fault),
      .dtlb_rsp_gpa_o(dtlb_rsp_gpa),
      .dtlb_rsp_aborted_o(dtlb_rsp_aborted),
      .ctx_i(ctx),
      .txop_valid_i(txop_valid),
      .txop_ready_o(txop_ready),
      .txop_op_i(txop_op),
      .txop_code_i(txop_code),
      .txop_rsp_valid_o(txop_rsp_valid),
      .txop_rsp_status_o(txop_rsp_status),
      .txop_rsp_depth_o(txop_rsp_depth),
      .txab_valid_o(txab_valid),
      .txab_reason_o(txab_reason),
      .txab_code_o(txab_code),
      .txab_retry_o(txab_retry),
      .txab_token_o(txab_token),
      .txa_req_valid_i(txa_req_valid),
      .txa_req_ready_o(txa_req_ready),
      .txa_req_store_i(txa_req_store),
      .txa_req_addr_i(txa_req_addr),
      .txa_req_size_i(txa_req_size),
      .txa_req_wdata_i(txa_req_wdata),
      .txa_req_mask_i(txa_req_mask),
      .txa_req_tag_i(txa_req_tag),
      .txa_rsp_valid_o(txa_rsp_valid),
      .txa_rsp_tag_o(txa_rsp_tag),
      .txa_rsp_status_o(txa_rsp_status),
      .txa_rsp_rdata_o(txa_rsp_rdata),
      .sd_req_valid_i(sd_req_valid),
      .sd_req_ready_o(sd_req_ready),
      .sd_req_type_i(sd_req_type),
      .sd_req_virt_i(sd_req_virt),
      .sd_req_vmid_i(sd_req_vmid),
      .sd_req_asid_i(sd_req_asid),
      .sd_req_addr_i(sd_req_addr),
      .sd_ack_valid_o(sd_ack_valid),
      .sd_ack_err_o(sd_ack_err),
      .req_valid_o(cluster.req_valid),
      .req_credit_i(cluster.req_credit),
      .req_op_o(cluster.req_op),
      .req_addr_o(cluster.req_addr),
      .req_src_o(cluster.req_src),
      .req_txid_o(cluster.req_txid),
      .wdat_valid_o(cluster.wdat_valid),
      .wdat_credit_i(cluster.wdat_credit),
      .wdat_data_o(cluster.wdat_data),
      .wdat_be_o(cluster.wdat_be),
      .wdat_last_o(cluster.wdat_last),
      .rsp_valid_i(cluster.rsp_valid),
      .rsp_op_i(cluster.rsp_op),
      .rsp_txid_i(cluster.rsp_txid),
      .rsp_data_i(cluster.rsp_data),
      .rsp_beat_i(cluster.rsp_beat),
      .rsp_err_i(cluster.rsp_err),
      .snp_valid_i(cluster.snp_valid),
      .snp_credit_o(cluster.snp_credit),
      .snp_op_i(cluster.snp_op),
      .snp_line_i(cluster.snp_line),
      .snp_src_i(cluster.snp_src),
      .snp_id_i(cluster.snp_id),
      .srsp_valid_o(cluster.srsp_valid),
      .srsp_id_o(cluster.srsp_id),
      .srsp_resp_o(cluster.srsp_resp),
      .srsp_data_o(cluster.srsp_data),
      .srsp_beat_o(cluster.srsp_beat),
      .link_active_o(cluster.link_active),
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
      .irq_o(irq)
  );

  // The cover points read RTL hierarchy, which the flat netlist of make gates
  // does not have, so that run leaves them out.
`ifndef TB_NETLIST
  tb_cover #(
      .CORES  (CORES),
      .WALKERS(WALKERS)
  ) cover_points (
      .clk(clk),
      .rst_n(rst_n),
      .sd_ack_valid(sd_ack_valid),
      .txab_valid(txab_valid),
      .txab_reason(txab_reason)
  );
`endif

  // Per-core port groups
  virtual skh_core_if core_vif[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_core
    skh_core_if port (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign itlb_req_valid[c] = port.itlb_req_valid;
    assign port.itlb_req_ready = itlb_req_ready[c];
    assign itlb_req_vaddr[c*64+:64] = port.itlb_req_vaddr;
    assign itlb_req_tx[c] = port.itlb_req_tx;
    assign itlb_req_tag[c*6+:6] = port.itlb_req_tag;
    assign port.itlb_rsp_valid = itlb_rsp_valid[c];
    assign port.itlb_rsp_tag = itlb_rsp_tag[c*6+:6];
    assign port.itlb_rsp_paddr = itlb_rsp_paddr[c*48+:48];
    assign port.itlb_rsp_fault = itlb_rsp_fault[c*2+:2];
    assign port.itlb_rsp_gpa = itlb_rsp_gpa[c*50+:50];
    assign port.itlb_rsp_aborted = itlb_rsp_aborted[c];

    for (genvar l = 0; l < 2; l++) begin : g_lane
      localparam int S = 2 * c + l;
      assign dtlb_req_valid[S] = port.dtlb_req_valid[l];
      assign port.dtlb_req_ready[l] = dtlb_req_ready[S];
      assign dtlb_req_vaddr[S*64+:64] = port.dtlb_req_vaddr[l];
      assign dtlb_req_store[S] = port.dtlb_req_store[l];
      assign dtlb_req_tx[S] = port.dtlb_req_tx[l];
      assign dtlb_req_tag[S*6+:6] = port.dtlb_req_tag[l];
      assign port.dtlb_rsp_valid[l] = dtlb_rsp_valid[S];
      assign port.dtlb_rsp_tag[l] = dtlb_rsp_tag[S*6+:6];
      assign port.dtlb_rsp_paddr[l] = dtlb_rsp_paddr[S*48+:48];
      assign port.dtlb_rsp_fault[l] = dtlb_rsp_fault[S*2+:2];
      assign port.dtlb_rsp_gpa[l] = dtlb_rsp_gpa[S*50+:50];
      assign port.dtlb_rsp_aborted[l] = dtlb_rsp_aborted[S];

      assign txa_req_valid[S] = port.txa_req_valid[l];
      assign port.txa_req_ready[l] = txa_req_ready[S];
      assign txa_req_store[S] = port.txa_req_store[l];
      assign txa_req_addr[S*48+:48] = port.txa_req_addr[l];
      assign txa_req_size[S*2+:2] = port.txa_req_size[l];
      assign txa_req_wdata[S*64+:64] = port.txa_req_wdata[l];
      assign txa_req_mask[S*8+:8] = port.txa_req_mask[l];
      assign txa_req_tag[S*4+:4] = port.txa_req_tag[l];
      assign port.txa_rsp_valid[l] = txa_rsp_valid[S];
      assign port.txa_rsp_tag[l] = txa_rsp_tag[S*4+:4];
      assign port.txa_rsp_status[l] = txa_rsp_status[S*2+:2];
      assign port.txa_rsp_rdata[l] = txa_rsp_rdata[S*64+:64];
    end

    assign ctx[c*201+:201] = port.ctx;

    assign txop_valid[c] = port.txop_valid;
    assign port.txop_ready = txop_ready[c];
    assign txop_op[c*TXOP_W+:TXOP_W] = port.txop_op;
    assign txop_code[c*8+:8] = port.txop_code;
    assign port.txop_rsp_valid = txop_rsp_valid[c];
    assign port.txop_rsp_status = txop_rsp_status[c*2+:2];
    assign port.txop_rsp_depth = txop_rsp_depth[c*3+:3];
    assign port.txab_valid = txab_valid[c];
    assign port.txab_reason = txab_reason[c*4+:4];
    assign port.txab_code = txab_code[c*8+:8];
    assign port.txab_retry = txab_retry[c];
    assign port.txab_token = txab_token[c];

    assign sd_req_valid[c] = port.sd_req_valid;
    assign port.sd_req_ready = sd_req_ready[c];
    assign sd_req_type[c*3+:3] = port.sd_req_type;
    assign sd_req_virt[c] = port.sd_req_virt;
    assign sd_req_vmid[c*14+:14] = port.sd_req_vmid;
    assign sd_req_asid[c*16+:16] = port.sd_req_asid;
    assign sd_req_addr[c*64+:64] = port.sd_req_addr;
    assign port.sd_ack_valid = sd_ack_valid[c];
    assign port.sd_ack_err = sd_ack_err[c];

    initial core_vif[c] = port;
  end

  // Bench objects
  skh_mem mem;
  skh_ref_model ref_model;
  skh_pt_builder pt;
  skh_scoreboard scoreboard;
  skh_home home;
  skh_snooper snooper;
  skh_core_model cores[CORES];
  skh_tx_model tx_model;
  skh_dcache dcaches[CORES];
  skh_tx_core tx_cores[CORES];
  skh_sd_marks sd_marks;
  int unsigned next_asid = 1;
  int unsigned min_checks = 1;

  // Clock, cycle count and watchdog
  longint unsigned watchdog_limit = 200000;
  bit irq_checked_by_test;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A clock that starts at a random 1 in Verilator falls to the initial 0
  // at time 0, which must not count as a cycle
  always @(negedge clk) if ($time > 0) cycle <= cycle + 1;

  // The block leaves reset two to three cycles after rst_n rises and takes
  // cluster traffic from the next cycle
  int cycles_since_reset;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) cycles_since_reset <= 0;
    else cycles_since_reset <= cycles_since_reset + 1;
    if (rst_n === 1'b1 && cycles_since_reset == 5 && cluster.link_active !== 1'b1) begin
      fail("link_active_o still low five cycles after reset");
    end
  end

  // Flops that start from a random value see their first reset at the first
  // edge when the synchronized reset was already low, so the checks of reset
  // values begin at the second rising edge. They count rising edges of their
  // own, because cycle counts falling edges and a random start value of clk
  // can add one at time 0.
  int unsigned rising_edges = 0;
  always @(posedge clk) rising_edges <= rising_edges + 1;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      if (home != null) home.dump();
      $fatal(1, "watchdog: test still running after %0d cycles", cycle);
    end
    if (rst_n === 1'b1 && !irq_checked_by_test && irq !== 1'b0) begin
      fail("irq_o raised with every interrupt disabled");
    end
    if (rst_n !== 1'b1 && rising_edges > 0 && cluster.link_active === 1'b1) begin
      fail("link_active_o high in reset");
    end
    if (rst_n !== 1'b1 && rising_edges > 0 && pready === 1'b1) fail("pready_o high in reset");
  end

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end


  // Asynchronous reset, asserted and released between clock edges
  task automatic pulse_reset(int cycles);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #3 rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_all_idle(int bound = 100000);
    longint unsigned start;
    start = cycle;
    for (int c = 0; c < CORES; c++) begin
      while (cores[c].pending() != 0 || tx_cores[c].pending() != 0) begin
        @(posedge clk);
        if (cycle - start > longint'(bound)) begin
          fail($sformatf(
               "core %0d still has %0d lookups and %0d transaction requests after %0d cycles",
               c,
               cores[c].pending(),
               tx_cores[c].pending(),
               bound
               ));
          return;
        end
      end
    end
  endtask

  // One APB transfer; the caller checks the response
  task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] data, output bit error,
                            output bit [31:0] rdata, output bit answered);
    int waited;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= 4'hf;
    @(posedge clk);
    penable <= 1'b1;
    answered = 1'b0;
    for (waited = 0; waited < 64; waited++) begin
      @(posedge clk);
      if (pready === 1'b1) begin
        answered = 1'b1;
        break;
      end
    end
    error = pslverr === 1'b1;
    rdata = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  function automatic skh_space new_space(bit [3:0] mode);
    skh_space space;
    space = new(pt, mode, 16'(next_asid));
    next_asid++;
    return space;
  endfunction

  // Test families. Each family runs in a process of its own, which Verilator
  // compiles into a function of its own, because one process calling every
  // test task becomes a single function too large to compile quickly. The
  // random state moves with the test from process to process, so the
  // simulator draws the same numbers as it would in one process.
  typedef enum int {
    TESTS_BENCH,
    TESTS_BASIC,
    TESTS_TX,
    TESTS_ERR,
    TESTS_CSR,
    TESTS_FAIR,
    TESTS_ISO,
    TESTS_FOLLOW,
    TESTS_ALLOC,
    TESTS_SD,
    TESTS_MIX,
    TESTS_PC,
    TESTS_FIX,
    TESTS_AD,
    TESTS_ADTX,
    TESTS_QUOTA,
    TESTS_AR,
    TESTS_SUS,
    TESTS_RAISE,
    TESTS_SVADE,
    TESTS_LIMIT,
    TESTS_ADMERGE,
    TESTS_ADCAS
  } test_family_e;

  string test_name;
  test_family_e test_owner = TESTS_BENCH;
  test_family_e test_callers[$];
  string test_rand_state;

  task automatic hand_test_to(test_family_e family);
    test_family_e caller;
    caller = test_owner;
    test_callers.push_back(caller);
    test_rand_state = process::self().get_randstate();
    test_owner = family;
    wait (test_owner == caller);
    process::self().set_randstate(test_rand_state);
  endtask

  task automatic take_test(test_family_e family);
    wait (test_owner == family);
    process::self().set_randstate(test_rand_state);
  endtask

  task automatic give_test_back();
    test_rand_state = process::self().get_randstate();
    test_owner = test_callers.pop_back();
  endtask

  `include "skh_tests.svh"
  `include "skh_tx_tests.svh"
  `include "skh_sd_tests.svh"
  `include "skh_fix_tests.svh"
  `include "skh_ad_tests.svh"
  `include "skh_adtx_tests.svh"
  `include "skh_cov_tests.svh"

  initial begin
    string test;
    int seed;

    // A falling edge, so the flops take the asynchronous reset before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test)) test = "xlate_sizes";
    void'($value$plusargs("CYCLES=%d", watchdog_limit));
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));

    mem = new();
    ref_model = new(mem);
    pt = new(mem, POOL_BASE, POOL_BYTES);
    scoreboard = new(ref_model);
    tx_model = new(mem, CORES);
    @(posedge clk);
    home = new(cluster, mem, ref_model, CORES);
    home.tx_model = tx_model;
    ad_watch_on();
    adtx_judge_on();
    home.run();
    snooper = new(home, AGENT_SNOOPER);
    for (int c = 0; c < CORES; c++) begin
      cores[c] = new(c, core_vif[c], scoreboard);
      cores[c].tx_model = tx_model;
      cores[c].run();
      dcaches[c]  = new(home, c, tx_model);
      tx_cores[c] = new(c, core_vif[c], dcaches[c], tx_model);
      tx_cores[c].run();
    end
    sd_marks = new(core_vif[0], tx_model, scoreboard, CORES);
    sd_marks.run();
    for (int c = 0; c < CORES; c++) begin
      cores[c].marks = sd_marks;
      cores[c].sd.marks = sd_marks;
    end
    $display("test %s: CORES=%0d L2TLB_ENTRIES=%0d WALKERS=%0d", test, CORES, L2TLB_ENTRIES,
             WALKERS);
    repeat (6) @(posedge clk);
    #3 rst_n = 1'b1;

    test_name = test;
    if (is_follow_test(test)) hand_test_to(TESTS_FOLLOW);
    else if (is_err_test(test)) hand_test_to(TESTS_ERR);
    else if (is_alloc_test(test)) hand_test_to(TESTS_ALLOC);
    else if (is_quota_test(test)) hand_test_to(TESTS_QUOTA);
    else if (is_ar_test(test)) hand_test_to(TESTS_AR);
    else if (is_raise_test(test)) hand_test_to(TESTS_RAISE);
    else if (is_svade_test(test)) hand_test_to(TESTS_SVADE);
    else if (is_limit_test(test)) hand_test_to(TESTS_LIMIT);
    else if (is_admerge_test(test)) hand_test_to(TESTS_ADMERGE);
    else if (is_adcas_test(test)) hand_test_to(TESTS_ADCAS);
    else if (test.substr(0, 2) == "sd_") hand_test_to(TESTS_SD);
    else if (is_mix_test(test)) hand_test_to(TESTS_MIX);
    else if (is_pc_test(test)) hand_test_to(TESTS_PC);
    else if (is_fix_test(test)) hand_test_to(TESTS_FIX);
    else if (is_ad_test(test)) hand_test_to(TESTS_AD);
    else if (is_adtx_test(test)) hand_test_to(TESTS_ADTX);
    else if (test.substr(0, 3) == "sus_") hand_test_to(TESTS_SUS);
    else hand_test_to(TESTS_BASIC);

    wait_all_idle();
    wait_cycles(200);
    home.report();
    scoreboard.report();
    for (int c = 0; c < CORES; c++) cores[c].report();
    sd_marks.report();
    if (tx_model.touched.num() != 0 || tx_model.operations != 0) begin
      tx_model.report();
      for (int c = 0; c < CORES; c++) begin
        tx_cores[c].report();
        dcaches[c].report();
      end
    end
    if (tx_model.errors != 0) fail($sformatf("%0d transaction model errors", tx_model.errors));
    adtx_judge.check_committed();
    if (!home.idle()) fail("home still has requests or snoops outstanding at the end");
    if (error_count != 0) home.dump();
    if (scoreboard.checked < min_checks) begin
      fail($sformatf("only %0d answers checked, the test needs %0d", scoreboard.checked, min_checks
           ));
    end
    if (error_count != 0) $fatal(1, "FAIL %s: %0d errors", test, error_count);
    $display("PASS %s after %0d cycles", test, cycle);
    $finish;
  end

  `include "skh_apb.svh"
  `include "skh_csr_tests.svh"
  `include "skh_err_tests.svh"
  `include "skh_fair_tests.svh"
  `include "skh_mix_tests.svh"
  `include "skh_iso_tests.svh"
  `include "skh_pc_tests.svh"
  `include "skh_follow_tests.svh"
  `include "skh_alloc_tests.svh"
  `include "skh_quota_tests.svh"
  `include "skh_ar_tests.svh"
  `include "skh_sus_tests.svh"
  `include "skh_raise_tests.svh"
  `include "skh_svade_tests.svh"
  `include "skh_limit_tests.svh"
  `include "skh_admerge_tests.svh"
  `include "skh_adcas_tests.svh"

  // One process a test family

  initial begin
    take_test(TESTS_BASIC);
    run_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_TX);
    run_tx_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_ERR);
    run_err_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_CSR);
    run_csr_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_FAIR);
    run_fair_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_ISO);
    run_iso_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_FOLLOW);
    run_follow_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_ALLOC);
    run_alloc_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_SD);
    run_sd_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_MIX);
    run_mix_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_PC);
    run_pc_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_FIX);
    run_fix_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_AD);
    run_ad_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_ADTX);
    run_adtx_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_QUOTA);
    run_quota_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_AR);
    run_ar_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_SUS);
    run_sus_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_RAISE);
    run_raise_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_SVADE);
    run_svade_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_LIMIT);
    run_limit_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_ADMERGE);
    run_admerge_test(test_name);
    give_test_back();
  end

  initial begin
    take_test(TESTS_ADCAS);
    run_adcas_test(test_name);
    give_test_back();
  end
endmodule
