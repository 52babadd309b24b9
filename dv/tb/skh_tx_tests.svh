// Transaction tests, included in tb_top

// Lines used by transactions, far from page tables and translated data
localparam bit [47:0] TX_BASE = 48'h0080_0000_0000;
localparam int AGENT_PROBE = AGENT_SNOOPER + 1;

skh_probe probe;
int tx_area_next;

// A fresh block of lines with random contents, known to the model
function automatic bit [47:0] tx_area(int lines);
  bit [47:0] base;
  base = TX_BASE + 48'(tx_area_next) * 64;
  tx_area_next += lines;
  for (int i = 0; i < lines * 8; i++) tx_model.preset(base + 48'(i * 8), {$urandom, $urandom});
  return base;
endfunction

function automatic bit [63:0] random_word();
  return {$urandom, $urandom};
endfunction

task automatic expect_status(int core, bit [1:0] status, bit [1:0] want, string what);
  if (status != want)
    fail($sformatf("core %0d: %s answered status %0d, the test wants %0d", core, what, status, want
         ));
endtask

task automatic expect_abort(int core, int events_before, bit [3:0] reason, string what);
  if (tx_cores[core].abort_events != events_before + 1) begin
    fail($sformatf(
         "core %0d: %s gave %0d abort events, the test wants one",
         core,
         what,
         tx_cores[core].abort_events - events_before
         ));
  end else if (tx_cores[core].last_reason != reason) begin
    fail($sformatf(
         "core %0d: %s aborted with reason %0d, the test wants %0d",
         core,
         what,
         tx_cores[core].last_reason,
         reason
         ));
  end
endtask

task automatic expect_no_abort(int core, int events_before, string what);
  if (tx_cores[core].abort_events != events_before) begin
    fail($sformatf("core %0d: %s aborted (reason %0d)", core, what, tx_cores[core].last_reason));
  end
endtask

task automatic expect_word(int core, bit [47:0] pa, bit [63:0] want, string what);
  bit [63:0] value;
  tx_cores[core].plain_load(pa, value);
  if (value != want)
    fail($sformatf("core %0d: %s read %h at %h, the test wants %h", core, what, value, pa, want));
endtask

// A transaction of one core that stores words and commits
task automatic commit_words(int core, bit [47:0] pas[$], bit [63:0] values[$]);
  bit [1:0] status;
  int events;
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  foreach (pas[i]) void'(tx_cores[core].post(1'b1, pas[i], 3, values[i]));
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, "END");
  expect_no_abort(core, events, "commit_words");
endtask

// Until the model and the bench are idle, then every touched line must be in memory
task automatic drain_and_compare();
  wait_all_idle();
  for (int c = 0; c < CORES; c++) dcaches[c].flush();
  wait_cycles(600);
  while (!home.idle()) @(posedge clk);
  wait_cycles(50);
  void'(tx_model.compare_memory(mem));
endtask

function automatic void tx_setup();
  probe = new(home, AGENT_PROBE);
  for (int c = 0; c < CORES; c++) begin
    dcaches[c].evict_percent = 0;
    tx_cores[c].debug = $test$plusargs("TXDEBUG");
  end
  home.snoop_gap_percent = 0;
  home.expect_ack_only = 1'b0;
  min_checks = 0;
endfunction

task automatic run_tx_test(string name);
  tx_setup();
  case (name)
    "tx_visibility": test_tx_visibility();
    "tx_conflict": test_tx_conflict();
    "tx_read_capacity": test_tx_read_capacity();
    "tx_read_set_full": test_tx_read_set_full();
    "tx_write_capacity": test_tx_write_capacity();
    "tx_tlb_capacity": test_tx_tlb_capacity();
    "tx_nesting": test_tx_nesting();
    "tx_explicit": test_tx_explicit();
    "tx_outside": test_tx_outside();
    "tx_lookup_fault": test_tx_lookup_fault();
    "tx_commit_window": test_tx_commit_window();
    "tx_drain_snoop": test_tx_drain_snoop();
    "tx_orphan_unique": test_tx_orphan_unique();
    "tx_mem_error": test_tx_mem_error();
    "tx_reset": test_tx_reset();
    "tx_own_load": test_tx_own_load();
    "tx_cache_race": test_tx_cache_race();
    "tx_random": test_tx_random();
    "tx_dual_lane": test_tx_dual_lane();
    "pc_commit_vs_verdict": test_pc_commit_vs_verdict();
    "pc_read_set_after_commit": test_pc_read_set_after_commit();
    "pc_stale_cache_read": test_pc_stale_cache_read();
    "pc_own_cache_speculative_line": test_pc_own_cache_speculative_line();
    "pc_read_once_during_commit": test_pc_read_once_during_commit();
    "pc_orphan_entry": test_pc_orphan_entry();
    "pc_drained_entry_result": test_pc_drained_entry_result();
    "pc_store_waits_for_drain": test_pc_store_waits_for_drain();
    "pc_abort_same_edge": test_pc_abort_same_edge();
    "tx_abort_lookup_edge": test_tx_abort_lookup_edge();
    default: hand_test_to(TESTS_CSR);
  endcase
endtask

// Stores of every size on both lanes, forwarding, then visibility to every core
task automatic test_tx_visibility();
  bit [47:0] base;
  bit [47:0] other;
  bit [1:0] status;
  bit [63:0] words[4][8];
  int events;
  base  = tx_area(4);
  other = tx_area(1);
  foreach (words[l, w]) words[l][w] = tx_model.gold_word(base + 48'(l * 64 + w * 8));

  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  for (int l = 0; l < 4; l++) begin
    bit [47:0] line;
    bit [63:0] value;
    line  = base + 48'(l * 64);
    value = random_word();
    void'(tx_cores[0].post(1'b1, line, 3, value, 0));
    words[l][0] = value;
    value = random_word();
    void'(tx_cores[0].post(1'b1, line + 12, 2, value, 1));
    words[l][1][63:32] = value[31:0];
    value = random_word();
    void'(tx_cores[0].post(1'b1, line + 22, 1, value, 0));
    words[l][2][63:48] = value[15:0];
    value = random_word();
    void'(tx_cores[0].post(1'b1, line + 61, 0, value, 1));
    words[l][7][47:40] = value[7:0];
  end
  tx_cores[0].wait_accesses();

  // Loads of stored bytes, of unstored bytes of written lines, and of another line
  for (int l = 0; l < 4; l++) begin
    bit [47:0] line;
    line = base + 48'(l * 64);
    void'(tx_cores[0].post(1'b0, line, 3, 0, l % 2));
    void'(tx_cores[0].post(1'b0, line + 8, 3, 0, 1 - l % 2));
    void'(tx_cores[0].post(1'b0, line + 40, 3, 0));
    void'(tx_cores[0].post(1'b0, line + 61, 0, 0));
  end
  void'(tx_cores[0].post(1'b0, other, 3, 0));
  tx_cores[0].end_tx(status);
  expect_status(0, status, TXST_OK, "END");
  expect_no_abort(0, events, "writer");

  // Plain loads on every core, then a transaction reading the lines
  for (int c = CORES - 1; c >= 0; c--) begin
    for (int l = 0; l < 4; l++) begin
      expect_word(c, base + 48'(l * 64), words[l][0], "committed word");
      expect_word(c, base + 48'(l * 64 + 8), words[l][1], "committed half");
      expect_word(c, base + 48'(l * 64 + 16), words[l][2], "committed bytes");
      expect_word(c, base + 48'(l * 64 + 56), words[l][7], "committed byte");
    end
  end
  events = tx_cores[1].abort_events;
  tx_cores[1].begin_tx();
  for (int l = 0; l < 4; l++) void'(tx_cores[1].post(1'b0, base + 48'(l * 64 + 8), 3, 0));
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, "reader END");
  expect_no_abort(1, events, "reader");
  drain_and_compare();
  if (tx_model.checked_reads < 18)
    fail($sformatf("only %0d reads checked", tx_model.checked_reads));
endtask

// Both lanes on one line in the same cycle: two inserts, two allocations,
// and stores to words that the other lane loads later
task automatic test_tx_dual_lane();
  tx_cores[0].gap_percent = 0;
  for (int round = 0; round < 4; round++) begin
    bit [47:0] base;
    bit [1:0] status;
    int events;
    int first;
    int second;
    int third;
    int low;
    base   = tx_area(8);
    first  = 8 * (round % 8);
    second = 8 * ((round + 3) % 8);
    third  = 8 * ((round + 5) % 8);
    low    = first % 32;
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    for (int l = 0; l < 4; l++) begin
      bit [47:0] line;
      line = base + 48'(l * 64);
      void'(tx_cores[0].post(1'b0, line + 48'(first), 3, 0, 0));
      void'(tx_cores[0].post(1'b0, line + 48'(second), 3, 0, 1));
    end
    for (int l = 4; l < 8; l++) begin
      bit [47:0] line;
      line = base + 48'(l * 64);
      void'(tx_cores[0].post(1'b1, line + 48'(low), 3, random_word(), 0));
      void'(tx_cores[0].post(1'b1, line + 48'(low + 32), 3, random_word(), 1));
    end
    for (int l = 0; l < 8; l++) begin
      bit [47:0] line;
      line = base + 48'(l * 64);
      void'(tx_cores[0].post(1'b1, line + 48'(third), 2, random_word(), 0));
      void'(tx_cores[0].post(1'b0, line + 48'(third), 3, 0, 1));
      void'(tx_cores[0].post(1'b0, line + 48'(first), 3, 0, 0));
    end
    tx_cores[0].end_tx(status);
    expect_status(0, status, TXST_OK, "END after dual-lane accesses");
    expect_no_abort(0, events, "dual-lane accesses");
    for (int l = 0; l < 8; l++) begin
      for (int w = 0; w < 8; w++) begin
        expect_word(1 + (l + w) % (CORES - 1), base + 48'(l * 64 + w * 8), tx_model.gold_word(
                    base + 48'(l * 64 + w * 8)), "word after dual-lane accesses");
      end
    end
  end
  tx_cores[0].gap_percent = 0;
  drain_and_compare();
endtask

// Conflicts in both directions, won by the later request at the home
task automatic test_tx_conflict();
  bit [47:0] x;
  bit [63:0] value;
  bit [1:0] status;
  bit [511:0] line_data;
  int events[2];

  // Read set against a plain store
  x = tx_area(1);
  events[0] = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].load(x, 3, value);
  tx_cores[1].plain_store(x, 64'h1111_0000_0000_0001);
  tx_cores[0].settle();
  expect_abort(0, events[0], ABR_CONFLICT, "read set against a plain store");
  if (tx_cores[0].last_retry !== 1'b1) fail("conflict abort without the retry hint");
  expect_word(0, x, 64'h1111_0000_0000_0001, "store that won");

  // Speculative line against a transactional store, each core first in turn
  for (int first = 0; first < 2; first++) begin
    int second;
    second = 1 - first;
    x = tx_area(1);
    events[first] = tx_cores[first].abort_events;
    events[second] = tx_cores[second].abort_events;
    tx_cores[first].begin_tx();
    tx_cores[first].store(x, 3, 64'hf1f1);
    wait_cycles(home.latency + 80);
    tx_cores[second].begin_tx();
    tx_cores[second].store(x + 8, 3, 64'h5e5e);
    tx_cores[second].end_tx(status);
    expect_status(second, status, TXST_OK, "winner END");
    expect_abort(first, events[first], ABR_CONFLICT, "speculative line against a later store");
    expect_no_abort(second, events[second], "winner");
    expect_word(2, x, tx_model.gold_word(x), "loser's word");
    expect_word(2, x + 8, 64'h5e5e, "winner's word");
  end

  // Speculative line against a plain load
  x = tx_area(1);
  value = tx_model.gold_word(x);
  events[0] = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].store(x, 3, 64'h7777);
  wait_cycles(home.latency + 80);
  expect_word(1, x, value, "old word under a speculative store");
  tx_cores[0].settle();
  expect_abort(0, events[0], ABR_CONFLICT, "speculative line against a plain load");

  // Read set against a transactional store
  x = tx_area(1);
  events[0] = tx_cores[0].abort_events;
  events[1] = tx_cores[1].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].load(x + 16, 3, value);
  tx_cores[1].begin_tx();
  tx_cores[1].store(x, 3, 64'h2222);
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, "writer END");
  tx_cores[0].settle();
  expect_abort(0, events[0], ABR_CONFLICT, "read set against a transactional store");

  // Readers never conflict with each other
  x = tx_area(1);
  events[0] = tx_cores[0].abort_events;
  events[1] = tx_cores[1].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[1].begin_tx();
  tx_cores[0].load(x, 3, value);
  tx_cores[1].load(x, 3, value);
  tx_cores[0].load(x + 8, 3, value);
  tx_cores[0].end_tx(status);
  expect_status(0, status, TXST_OK, "reader END");
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, "reader END");
  expect_no_abort(0, events[0], "reader");
  expect_no_abort(1, events[1], "reader");

  // A ReadOnce of another agent takes nothing from a speculative line
  x = tx_area(1);
  value = tx_model.gold_word(x);
  events[0] = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].store(x, 3, 64'h3333);
  wait_cycles(home.latency + 80);
  probe.read(REQ_READ_ONCE, x, line_data);
  if (line_data[63:0] != value) fail("ReadOnce of a speculative line did not get the old data");
  tx_cores[0].end_tx(status);
  expect_status(0, status, TXST_OK, "END after a ReadOnce");
  expect_no_abort(0, events[0], "ReadOnce of a speculative line");
  expect_word(3 % CORES, x, 64'h3333, "committed after a ReadOnce");
  drain_and_compare();
endtask

// Eight lines of one read-set set fit, the ninth aborts
task automatic test_tx_read_capacity();
  bit [47:0] base;
  bit [63:0] value;
  bit [1:0] status;
  int events;

  // Lines 1 MiB apart fall in one set whatever low line bits index it
  base = tx_area(1);
  for (int round = 0; round < 2; round++) begin
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    for (int i = 0; i < 8; i++) tx_cores[0].load(base + 48'(i) * 48'h10_0000, 3, value);
    if (round == 0) begin
      tx_cores[0].load(base, 3, value);
      tx_cores[0].end_tx(status);
      expect_status(0, status, TXST_OK, "END with eight lines in one set");
      expect_no_abort(0, events, "eight lines in one set");
    end else begin
      tx_cores[0].load(base + 48'h80_0000, 3, value);
      tx_cores[0].settle();
      expect_abort(0, events, ABR_READ_CAP, "ninth line in one set");
      if (tx_cores[0].last_retry !== 1'b0) fail("read-capacity abort with the retry hint");
      tx_cores[0].end_tx(status);
      expect_status(0, status, TXST_NOT_IN_TX, "END after the abort");
    end
  end
endtask

// 128 consecutive lines fill every set exactly
task automatic test_tx_read_set_full();
  bit [47:0] base;
  bit [1:0] status;
  int events;
  base   = tx_area(128);
  events = tx_cores[1].abort_events;
  tx_cores[1].begin_tx();
  for (int i = 0; i < 128; i++) begin
    int offset;
    offset = i * 64 + (i % 8) * 8;
    void'(tx_cores[1].post(1'b0, base + 48'(offset), 3, 0));
  end
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, "END with 128 lines read");
  expect_no_abort(1, events, "128 lines read");
endtask

// 32 written lines commit, the 33rd aborts. The first transaction keeps
// storing while the fills of its lines come back at full rate.
task automatic test_tx_write_capacity();
  bit [47:0] base;
  bit [1:0] status;
  int events;
  base = tx_area(33);
  home.rsp_gap_percent = 0;
  events = tx_cores[2].abort_events;
  tx_cores[2].begin_tx();
  for (int i = 0; i < 32; i++) void'(tx_cores[2].post(1'b1, base + 48'(i * 64), 3, random_word()));
  void'(tx_cores[2].post(1'b1, base + 8, 3, random_word()));
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < 32; i++) begin
      int offset;
      offset = i * 64 + 8 * ((i + round) % 8);
      void'(tx_cores[2].post(1'b1, base + 48'(offset), 2 - round % 3, random_word()));
    end
  end
  for (int i = 0; i < 32; i++) begin
    int offset;
    offset = i * 64 + 8 * (i % 8);
    void'(tx_cores[2].post(1'b0, base + 48'(offset), 3));
    void'(tx_cores[2].post(1'b0, base + 48'(offset ^ 8), 3));
  end
  tx_cores[2].end_tx(status);
  expect_status(2, status, TXST_OK, "END with 32 lines written");
  expect_no_abort(2, events, "32 lines written");

  tx_cores[2].begin_tx();
  for (int i = 0; i < 32; i++)
    void'(tx_cores[2].post(1'b1, base + 48'(i * 64 + 16), 3, random_word()));
  tx_cores[2].wait_accesses();
  tx_cores[2].store(base + 48'(32 * 64), 3, random_word());
  expect_abort(2, events, ABR_WRITE_CAP, "33rd written line");
  if (tx_cores[2].last_retry !== 1'b0) fail("write-capacity abort with the retry hint");
  home.rsp_gap_percent = 20;
  drain_and_compare();
endtask

// The 49th marked DTLB and the 33rd marked ITLB translation abort
task automatic tx_lookups(int core, skh_space space, skh_lane_e lane, int first, int count);
  for (int i = first; i < first + count; i++) begin
    skh_lookup item;
    item = cores[core].lookup(
        lane,
        space.ctx(),
        space.page_va[i] + 64'(i * 8 % 4096),
        lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD
    );
    item.tx = 1'b1;
    while (!item.answered) @(posedge clk);
  end
endtask

task automatic test_tx_tlb_capacity();
  skh_space space;
  bit [1:0] status;
  int events;
  space = new_space(ATP_SV39);
  for (int i = 0; i < 60; i++)
    space.map(64'h0000_0010_0000_0000 + 64'(i) * 64'h1000, data_ppn(12), 12, PF_RWXAD);
  for (int kind = 0; kind < 2; kind++) begin
    skh_lane_e lane;
    int entries;
    lane = kind == 0 ? LANE_DTLB0 : LANE_ITLB;
    entries = kind == 0 ? DTLB_ENTRIES : ITLB_ENTRIES;

    // Every entry marked, then commit
    events = tx_cores[3].abort_events;
    tx_cores[3].begin_tx();
    tx_lookups(3, space, lane, 0, entries);
    tx_cores[3].end_tx(status);
    expect_status(3, status, TXST_OK, $sformatf("END with %0d marked entries", entries));
    expect_no_abort(3, events, "a full TLB of marked entries");

    // One more translation than there are entries
    tx_cores[3].begin_tx();
    tx_lookups(3, space, lane, 8, entries);
    expect_no_abort(3, events, "a full TLB of marked entries");
    tx_lookups(3, space, lane, 0, 1);
    tx_cores[3].settle();
    expect_abort(3, events, ABR_TLB_CAP,
                 kind == 0 ? "49th DTLB translation" : "33rd ITLB translation");
  end
  min_checks = 2 * (DTLB_ENTRIES + ITLB_ENTRIES);
endtask

// BEGIN nests to seven, TEST reports the depth, the eighth level aborts
task automatic test_tx_nesting();
  bit [1:0] status;
  bit [2:0] depth;
  bit [47:0] x;
  int events;
  x = tx_area(1);
  events = tx_cores[4%CORES].abort_events;
  for (int d = 1; d <= MAX_DEPTH; d++) begin
    tx_cores[4%CORES].txop(TXOP_BEGIN, 8'h00, status, depth);
    expect_status(4 % CORES, status, TXST_OK, "nested BEGIN");
    if (depth != 3'(d)) fail($sformatf("BEGIN to depth %0d answered depth %0d", d, depth));
    tx_cores[4%CORES].txop(TXOP_TEST, 8'h00, status, depth);
    if (depth != 3'(d)) fail($sformatf("TEST at depth %0d answered %0d", d, depth));
    void'(tx_cores[4%CORES].post(1'b1, x + 48'(d * 8), 3, 64'(d)));
  end
  for (int d = MAX_DEPTH - 1; d >= 0; d--) begin
    tx_cores[4%CORES].txop(TXOP_END, 8'h00, status, depth);
    expect_status(4 % CORES, status, TXST_OK, "nested END");
    if (depth != 3'(d)) fail($sformatf("END to depth %0d answered depth %0d", d, depth));
  end
  expect_no_abort(4 % CORES, events, "nesting to seven");
  for (int d = 1; d <= MAX_DEPTH; d++) expect_word(0, x + 48'(d * 8), 64'(d), "nested store");

  // Eighth level
  for (int d = 1; d <= MAX_DEPTH + 1; d++) begin
    tx_cores[4%CORES].txop(TXOP_BEGIN, 8'h00, status, depth);
    if (d <= MAX_DEPTH) void'(tx_cores[4%CORES].post(1'b1, x + 48'(d * 8), 3, 64'(d + 100)));
  end
  expect_status(4 % CORES, status, TXST_ABORTED, "eighth BEGIN");
  if (depth != 0) fail($sformatf("eighth BEGIN answered depth %0d", depth));
  expect_abort(4 % CORES, events, ABR_NESTING, "eighth level");
  tx_cores[4%CORES].txop(TXOP_TEST, 8'h00, status, depth);
  if (status != TXST_OK || depth != 0) fail("TEST after the nesting abort not OK at depth 0");
  for (int d = 1; d <= MAX_DEPTH; d++)
    expect_word(1, x + 48'(d * 8), 64'(d), "store of the aborted level");
endtask

// ABORT reports its code, with the retry hint from bit 7
task automatic test_tx_explicit();
  bit [ 7:0] codes[6] = '{8'h00, 8'h01, 8'h7f, 8'h80, 8'hc3, 8'hff};
  bit [47:0] x;
  x = tx_area(2);
  foreach (codes[i]) begin
    int events;
    int core;
    bit [63:0] value;
    core   = i % CORES;
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(x, 3, random_word());
    tx_cores[core].load(x + 64, 3, value);
    if (i % 2 == 1) begin
      bit [1:0] status;
      bit [2:0] depth;
      tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
    end
    tx_cores[core].abort_tx(codes[i]);
    expect_abort(core, events, ABR_EXPLICIT, "ABORT");
    if (tx_cores[core].last_code != codes[i])
      fail($sformatf("ABORT code %h reported as %h", codes[i], tx_cores[core].last_code));
    if (tx_cores[core].last_retry != codes[i][7])
      fail($sformatf("ABORT code %h with retry %0d", codes[i], tx_cores[core].last_retry));
    expect_word((core + 1) % CORES, x, tx_model.gold_word(x), "word of the aborted store");
  end
  drain_and_compare();
endtask

// Operations and accesses outside a transaction
task automatic test_tx_outside();
  bit [1:0] status;
  bit [2:0] depth;
  bit [47:0] x;
  skh_tx_access access;
  skh_space space;
  skh_lookup item;
  x = tx_area(1);
  for (int c = 0; c < CORES; c++) begin
    tx_cores[c].txop(TXOP_END, 8'h00, status, depth);
    expect_status(c, status, TXST_NOT_IN_TX, "END outside");
    tx_cores[c].txop(TXOP_ABORT, 8'h85, status, depth);
    expect_status(c, status, TXST_NOT_IN_TX, "ABORT outside");
    tx_cores[c].txop(TXOP_TEST, 8'h00, status, depth);
    expect_status(c, status, TXST_OK, "TEST outside");
    if (depth != 0) fail($sformatf("TEST outside answered depth %0d", depth));
    if (tx_cores[c].abort_events != 0) fail($sformatf("core %0d: abort event outside", c));
  end

  // A transactional access or lookup outside is refused
  access = tx_cores[0].post(1'b1, x, 3, 64'h55);
  tx_cores[0].access_wait(access);
  if (access.status != TXR_ABORTED) fail("transactional store outside not answered ABORTED");
  access = tx_cores[0].post(1'b0, x, 3);
  tx_cores[0].access_wait(access);
  if (access.status != TXR_ABORTED) fail("transactional load outside not answered ABORTED");
  space = new_space(ATP_SV39);
  space.map(64'h0000_0000_0040_0000, data_ppn(12), 12, PF_RWXAD);
  item = cores[1].lookup(LANE_DTLB1, space.ctx(), 64'h0000_0000_0040_0010, SKH_ACC_LOAD);
  item.tx = 1'b1;
  while (!item.answered) @(posedge clk);
  if (!item.aborted) fail("transactional lookup outside not answered aborted");

  // END after an abort is outside too
  tx_cores[0].begin_tx();
  tx_cores[0].abort_tx(8'h10);
  tx_cores[0].txop(TXOP_END, 8'h00, status, depth);
  expect_status(0, status, TXST_NOT_IN_TX, "END after ABORT");
  expect_word(1, x, tx_model.gold_word(x), "refused store");
endtask

// A faulting transactional lookup aborts with the fault reason and still gets its fault
task automatic test_tx_lookup_fault();
  skh_space space;
  skh_lookup item;
  bit [1:0] status;
  int events;
  space = new_space(ATP_SV39);
  space.map(64'h0000_0000_0050_0000, data_ppn(12), 12, PF_RWXAD);
  for (int kind = 0; kind < 2; kind++) begin
    events = tx_cores[5%CORES].abort_events;
    tx_cores[5%CORES].begin_tx();
    tx_lookups(5 % CORES, space, kind == 0 ? LANE_DTLB1 : LANE_ITLB, 0, 1);
    item = cores[5%CORES].lookup(
        kind == 0 ? LANE_DTLB1 : LANE_ITLB,
        space.ctx(),
        64'h0000_0000_0060_0000,
        kind == 0 ? SKH_ACC_STORE : SKH_ACC_FETCH
    );
    item.tx = 1'b1;
    item.want_fault = int'(FLT_PAGE);
    while (!item.answered) @(posedge clk);
    tx_cores[5%CORES].settle();
    expect_abort(5 % CORES, events, ABR_FAULT, "faulting transactional lookup");
    if (item.aborted || item.fault != FLT_PAGE)
      fail("faulting transactional lookup not answered with its page fault");
    tx_cores[5%CORES].end_tx(status);
    expect_status(5 % CORES, status, TXST_NOT_IN_TX, "END after a fault");
  end
  min_checks = 4;
endtask

// Snoops swept over END: each is judged wholly before or wholly after the commit point
task automatic test_tx_commit_window();
  int commits;
  int aborts;
  commits = 0;
  aborts  = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int offset = -3; offset <= 14; offset++) begin
      bit [47:0] x;
      bit [63:0] value;
      bit [1:0] status;
      int events;
      x = tx_area(2);
      events = tx_cores[0].abort_events;
      tx_cores[0].begin_tx();
      tx_cores[0].store(x, 3, 64'hc0de_0000 + 64'(offset + 100 * kind));
      tx_cores[0].load(x + 64, 3, value);
      wait_cycles(home.latency + 60);
      fork
        begin
          if (offset < 0) wait_cycles(-offset);
          tx_cores[0].end_tx(status);
        end
        begin
          if (offset > 0) wait_cycles(offset);
          case (kind)
            0: tx_cores[1].plain_load(x, value);
            1: tx_cores[1].plain_store(x + 8, 64'h1234);
            default: tx_cores[1].plain_store(x + 64, 64'h4321);
          endcase
        end
      join
      tx_cores[0].settle();
      if (tx_cores[0].abort_events != events) begin
        aborts++;
        expect_abort(0, events, ABR_CONFLICT, "snoop before the commit point");
      end else begin
        commits++;
        expect_status(0, status, TXST_OK, "END");
      end
    end
  end
  $display("commit window: %0d committed, %0d aborted", commits, aborts);
  if (commits == 0 || aborts == 0) fail("the sweep never landed on both sides of the commit point");
  drain_and_compare();
endtask

// Snoops to committed lines while they drain get the committed data
int readers_left;

task automatic test_tx_drain_snoop();
  home.credit_gap = 6;
  for (int round = 0; round < 8; round++) begin
    bit [47:0] base;
    bit [47:0] pas[$];
    bit [63:0] values[$];
    base = tx_area(12);
    for (int i = 0; i < 12; i++) begin
      int offset;
      offset = i * 64 + (i % 8) * 8;
      pas.push_back(base + 48'(offset));
      values.push_back(random_word());
    end
    commit_words(0, pas, values);
    wait_cycles(round * 4);

    // Every line is read at once by another core or by ReadOnce, in a new order each round.
    // The bench's own threads are children of this process too, so we count
    // the readers instead of waiting for every child.
    readers_left = 12;
    for (int i = 0; i < 12; i++) begin
      fork
        automatic int index = (i * 5 + round) % 12;
        if (index % 4 == 3) begin
          bit [511:0] line_data;
          probe.read(REQ_READ_ONCE, pas[index], line_data);
          if (line_data[(index%8)*64+:64] != values[index]) begin
            fail($sformatf(
                 "ReadOnce of draining line %h got %h, committed %h",
                 pas[index],
                 line_data[(index%8)*64+:64],
                 values[index]
                 ));
          end
        end else begin
          bit [63:0] value;
          tx_cores[1+index%(CORES-1)].plain_load(pas[index], value);
          if (value != values[index]) begin
            fail($sformatf(
                 "load of draining line %h got %h, committed %h", pas[index], value, values[index]
                 ));
          end
        end
        readers_left--;
      join_none
    end
    while (readers_left > 0) @(posedge clk);
  end
  home.credit_gap = 0;
  drain_and_compare();
endtask

// DR-3: an abort with ReadUniques outstanding, then a transaction on other lines
task automatic test_tx_orphan_unique();
  home.latency = 250;
  for (int round = 0; round < 3; round++) begin
    bit [47:0] old_lines;
    bit [47:0] new_lines;
    bit [63:0] value;
    bit [1:0] status;
    int events;
    old_lines = tx_area(8);
    new_lines = tx_area(8);
    events = tx_cores[1].abort_events;
    tx_cores[1].begin_tx();
    for (int i = 0; i < 8; i++)
    void'(tx_cores[1].post(1'b1, old_lines + 48'(i * 64), 3, random_word()));
    tx_cores[1].wait_accesses();
    tx_cores[1].abort_tx(8'h02);
    expect_abort(1, events, ABR_EXPLICIT, "ABORT with ReadUniques outstanding");

    // The retry stores other lines and reads their unwritten bytes back
    tx_cores[1].begin_tx();
    for (int i = 0; i < 8; i++)
    void'(tx_cores[1].post(1'b1, new_lines + 48'(i * 64), 3, random_word()));
    for (int i = 0; i < 8; i++) void'(tx_cores[1].post(1'b0, new_lines + 48'(i * 64 + 24), 3));
    tx_cores[1].end_tx(status);
    expect_status(1, status, TXST_OK, "END of the retry");
    expect_no_abort(1, events + 1, "retry");
    for (int i = 0; i < 8; i++)
    expect_word(2, old_lines + 48'(i * 64), tx_model.gold_word(old_lines + 48'(i * 64)),
                "line of the aborted transaction");
  end
  home.latency = 60;
  drain_and_compare();
endtask

// An error on a ReadUnique aborts with the memory-error reason
task automatic test_tx_mem_error();
  bit [47:0] x;
  bit [1:0] status;
  int events;
  x = tx_area(2);
  for (int beats = 1; beats <= 3; beats++) begin
    home.error_beats = beats;
    home.set_error_line(x, 1'b1);
    events = tx_cores[6%CORES].abort_events;
    tx_cores[6%CORES].begin_tx();
    tx_cores[6%CORES].store(x + 64, 3, random_word());
    tx_cores[6%CORES].store(x, 3, random_word());
    tx_cores[6%CORES].end_tx(status);
    expect_status(6 % CORES, status, TXST_ABORTED, "END after a ReadUnique error");
    expect_abort(6 % CORES, events, ABR_MEM_ERROR, "ReadUnique error");
    if (tx_cores[6%CORES].last_retry !== 1'b0) fail("memory-error abort with the retry hint");
    home.set_error_line(x, 1'b0);
    wait_cycles(300);
  end

  // The retry without the error commits
  events = tx_cores[6%CORES].abort_events;
  commit_words(6 % CORES, '{x, x + 64}, '{64'h1, 64'h2});
  expect_word(0, x, 64'h1, "store after the error");
  drain_and_compare();
endtask

// Reset in mid-transaction and in mid-drain
task automatic test_tx_reset();
  int unsigned requests;
  bit [47:0] base;
  bit [63:0] value;
  bit [1:0] status;
  bit [2:0] depth;
  home.req_credits = 4;
  pulse_reset(2);
  wait_cycles(20);

  // Transactions on every core with stores in flight
  base = tx_area(4 * CORES);
  for (int c = 0; c < CORES; c++) begin
    tx_cores[c].begin_tx();
    for (int i = 0; i < 4; i++) begin
      int offset;
      offset = (c * 4 + i) * 64;
      void'(tx_cores[c].post(1'b1, base + 48'(offset), 3, random_word()));
    end
  end
  wait_cycles(30);
  pulse_reset(3);
  wait_cycles(5);
  for (int c = 0; c < CORES; c++) begin
    tx_cores[c].txop(TXOP_TEST, 8'h00, status, depth);
    if (status != TXST_OK || depth != 0)
      fail($sformatf("core %0d: TEST after reset gave %0d depth %0d", c, status, depth));
    if (tx_cores[c].abort_events != 0) fail($sformatf("core %0d: abort event for a reset", c));
  end
  for (int i = 0; i < 4 * CORES; i++)
    expect_word(i % CORES, base + 48'(i * 64), tx_model.gold_word(base + 48'(i * 64)),
                "word of a transaction cut by reset");

  // Commit 16 lines while WriteBacks can hardly drain, then reset
  for (int round = 0; round < 2; round++) begin
    bit [47:0] pas[$];
    bit [63:0] values[$];
    base = tx_area(16);
    for (int i = 0; i < 16; i++) begin
      pas.push_back(base + 48'(i * 64));
      values.push_back(random_word());
    end
    requests = home.reqs_seen;
    tx_cores[round].begin_tx();
    foreach (pas[i]) void'(tx_cores[round].post(1'b1, pas[i], 3, values[i]));
    tx_cores[round].wait_accesses();
    while (home.reqs_seen < requests + 16 || home.block_outstanding() != 0) @(posedge clk);
    wait_cycles(10);
    home.credit_hold = 1'b1;
    tx_cores[round].end_tx(status);
    expect_status(round, status, TXST_OK, "END before the reset");
    wait_cycles(10 + round * 150);
    home.credit_hold = 1'b0;
    pulse_reset(2);
    @(posedge clk);

    // A transaction presented right after reset, then the lines read back
    tx_cores[round].begin_tx();
    tx_cores[round].store(pas[0] + 8, 3, 64'h600d);
    tx_cores[round].end_tx(status);
    expect_status(round, status, TXST_OK, "END after the reset");
    foreach (pas[i])
    expect_word(2, pas[i], tx_model.gold_word(pas[i]), "line committed before the reset");
    expect_word(3, pas[0] + 8, 64'h600d, "store after the reset");
  end
  if (tx_model.lost_lines == 0) fail("no committed line was still undrained at a reset");
  $display("reset: %0d committed lines lost", tx_model.lost_lines);
  home.req_credits = 16;
  drain_and_compare();
endtask

// Second review case 6: a plain load of a line the core's own transaction has not drained.
// The home hands out two REQ credits and holds them back once the ReadUniques
// have taken them, so the WriteBacks cannot leave the block.
task automatic test_tx_own_load();
  int data_answers;
  home.req_credits = 2;
  pulse_reset(2);
  wait_cycles(20);
  for (int round = 0; round < 4; round++) begin
    bit [47:0] x;
    bit [1:0] status;
    int core;
    core = round % CORES;
    x = tx_area(2);
    wait_cycles(20);
    tx_cores[core].begin_tx();
    void'(tx_cores[core].post(1'b1, x + 16, 3, 64'h0abc_0000 + 64'(round)));
    void'(tx_cores[core].post(1'b1, x + 64, 3, 64'h0def_0000 + 64'(round)));
    tx_cores[core].wait_accesses();
    home.credit_hold = 1'b1;
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_OK, "END");
    wait_cycles(20);
    if (home.block_req_credits != 0)
      fail("the block still holds REQ credits, the case is not set up");
    data_answers = home.srsp_data;
    expect_word(core, x + 16, 64'h0abc_0000 + 64'(round), "own plain load of an undrained line");
    expect_word(core, x + 64, 64'h0def_0000 + 64'(round), "own plain load of an undrained line");
    if (home.srsp_data != data_answers + 2) begin
      fail($sformatf(
           "%0d own loads of undrained lines answered with data, the test wants 2",
           home.srsp_data - data_answers
           ));
    end
    home.credit_hold = 1'b0;
    wait_cycles(300);
    expect_word((core + 1) % CORES, x + 16, 64'h0abc_0000 + 64'(round), "load after the drain");
  end
  home.req_credits = 16;
  drain_and_compare();
endtask

// Second review case 2: transactions read lines that other caches hold and that plain stores change
task automatic test_tx_cache_race();
  bit [47:0] base;
  int stores;
  longint unsigned longest;
  base = tx_area(4);
  fork
    for (int i = 0; i < 120; i++) begin
      tx_cores[1].plain_store(base + 48'($urandom_range(3) * 64), random_word());
      wait_cycles($urandom_range(0, 40));
    end
    for (int i = 0; i < 120; i++) begin
      bit [63:0] value;
      tx_cores[2].plain_load(base + 48'($urandom_range(3) * 64), value);
      wait_cycles($urandom_range(0, 20));
    end
    for (int i = 0; i < 60; i++) begin
      bit [63:0] value;
      bit [ 1:0] status;
      tx_cores[0].begin_tx();
      for (int l = 0; l < 4; l++) void'(tx_cores[0].post(1'b0, base + 48'(l * 64), 3));
      tx_cores[0].end_tx(status);
    end
  join
  if (tx_cores[0].commits < 5)
    fail($sformatf("only %0d reader transactions committed", tx_cores[0].commits));

  // The reader's own cache reads go ahead of a retried store, so none may wait
  // out the holder's whole RETRY window
  longest = home.wait_max.exists(AGENT_DCACHE_BASE) ? home.wait_max[AGENT_DCACHE_BASE] : 0;
  if (longest >= longint'(DEF_SNP_LIM)) begin
    fail($sformatf(
         "a read of data cache 0 waited %0d cycles for the home, the snoop limit is %0d",
         longest,
         DEF_SNP_LIM
         ));
  end
  $display("tx_cache_race: %0d commits, %0d RETRY answers, longest data cache 0 wait %0d cycles",
           tx_cores[0].commits, home.srsp_retries, longest);
  drain_and_compare();
endtask

// Lock elision on shared lines. A transaction reads the lock and runs the
// section, and after repeated aborts the core takes the lock with plain accesses.
bit [47:0] elide_lines;
bit [47:0] elide_lock;
int elide_increments[MAX_CORES];
int elide_fallbacks[MAX_CORES];
int elide_line_count = 16;

task automatic elide_section(int core, int max_attempts);
  int ops;
  int line_pick[12];
  int word_pick[12];
  bit increment[12];
  ops = $urandom_range(4, 12);
  for (int i = 0; i < ops; i++) begin
    line_pick[i] = $urandom_range(elide_line_count - 1);
    word_pick[i] = $urandom_range(7);
    increment[i] = chance(50);
  end

  for (int attempt = 0; attempt < max_attempts; attempt++) begin
    bit [1:0] status;
    bit [2:0] depth;
    bit [63:0] lock;
    bit gone;
    int done_increments;
    skh_tx_access access;
    tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
    if (status != TXST_OK) continue;

    // The lock must be free, and stays in the read set
    access = tx_cores[core].post(1'b0, elide_lock, 3);
    tx_cores[core].access_wait(access);
    if (access.status == TXR_ABORTED) continue;
    if (skh_tx_core::loaded(access) != 0) begin
      tx_cores[core].txop(TXOP_ABORT, 8'h81, status, depth);
      do begin
        wait_cycles($urandom_range(5, 30));
        tx_cores[core].plain_load(elide_lock, lock);
      end while (lock != 0);
      continue;
    end

    gone = 1'b0;
    done_increments = 0;
    for (int i = 0; i < ops && !gone; i++) begin
      bit [47:0] pa;
      pa = elide_lines + 48'(line_pick[i] * 64 + word_pick[i] * 8);
      access = tx_cores[core].post(1'b0, pa, 3, 0, -1, "elided load");
      tx_cores[core].access_wait(access);
      if (access.status == TXR_ABORTED ||
          tx_cores[core].aborted_serial == tx_cores[core].tx_serial) begin
        gone = 1'b1;
      end else if (increment[i]) begin
        void'(tx_cores[core].post(1'b1, pa, 3, skh_tx_core::loaded(access) + 1));
        done_increments++;
      end
    end
    if (gone) continue;
    tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
    if (status == TXST_OK) begin
      elide_increments[core] += done_increments;
      return;
    end
    wait_cycles($urandom_range(0, 20 * (attempt + 1)));
  end

  // Fallback path under the lock
  begin
    bit [63:0] old;
    forever begin
      dcaches[core].cas_word(elide_lock, 64'd0, 64'(core + 1), old);
      if (old == 0) break;
      do begin
        wait_cycles($urandom_range(5, 30));
        tx_cores[core].plain_load(elide_lock, old);
      end while (old != 0);
    end
    for (int i = 0; i < ops; i++) begin
      bit [47:0] pa;
      bit [63:0] value;
      pa = elide_lines + 48'(line_pick[i] * 64 + word_pick[i] * 8);
      tx_cores[core].plain_load(pa, value);
      if (increment[i]) begin
        tx_cores[core].plain_store(pa, value + 1);
        elide_increments[core]++;
      end
    end
    tx_cores[core].plain_store(elide_lock, 64'd0);
    elide_fallbacks[core]++;
  end
endtask

task automatic test_tx_random();
  int sections;
  longint total;
  longint sum;
  if (!$value$plusargs("SECTIONS=%d", sections)) sections = 25;
  tx_model.strict = 1'b0;
  home.latency = $urandom_range(20, 40);
  home.rsp_gap_percent = $urandom_range(0, 30);
  void'($value$plusargs("CREDIT_GAP=%d", home.credit_gap));
  void'($value$plusargs("WDAT_CREDITS=%d", home.wdat_credits));
  if ($value$plusargs("REQ_CREDITS=%d", home.req_credits)) pulse_reset(3);
  for (int c = 0; c < CORES; c++) begin
    dcaches[c].evict_percent = 1;
    dcaches[c].capacity = 12;
    tx_cores[c].gap_percent = $urandom_range(0, 30);
  end
  elide_lines = tx_area(elide_line_count);
  elide_lock  = tx_area(1);
  for (int i = 0; i < elide_line_count * 8; i++) tx_model.preset(elide_lines + 48'(i * 8), 64'd0);
  tx_model.preset(elide_lock, 64'd0);
  $display("random: %0d cores, %0d sections each, home latency %0d, %0d REQ and %0d WDAT credits",
           CORES, sections, home.latency, home.req_credits, home.wdat_credits);

  readers_left = CORES;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        for (int s = 0; s < sections; s++) begin
          elide_section(core, 6);
          wait_cycles($urandom_range(0, 30));
        end
        readers_left--;
      end
    join_none
  end
  while (readers_left > 0) @(posedge clk);
  drain_and_compare();

  // Every increment of a committed section is in memory exactly once
  total = 0;
  sum   = 0;
  for (int c = 0; c < CORES; c++) total += longint'(elide_increments[c]);
  for (int i = 0; i < elide_line_count * 8; i++)
    sum += longint'(mem.read64(elide_lines + 48'(i * 8)));
  if (sum != total)
    fail($sformatf("memory holds %0d increments, committed sections made %0d", sum, total));
  if (mem.read64(elide_lock) != 0) fail("lock still taken at the end");
  for (int c = 0; c < CORES; c++) begin
    $display("random: core %0d %0d commits, %0d fallbacks, %0d increments", c, tx_cores[c].commits,
             elide_fallbacks[c], elide_increments[c]);
    if (tx_cores[c].commits + elide_fallbacks[c] != sections) begin
      fail($sformatf(
           "core %0d finished %0d of %0d sections",
           c,
           tx_cores[c].commits + elide_fallbacks[c],
           sections
           ));
    end
  end
  if (tx_model.checked_reads == 0) fail("no transactional read checked");
endtask

// Protocol cases: the directed cases that the protocol models turned up

// commit_vs_verdict and snoop_in_decision_cycle: core 1's ReadUnique of a
// line that core 0 commits, swept over END one cycle at a time
task automatic test_pc_commit_vs_verdict();
  int commits;
  int aborts;
  commits = 0;
  aborts  = 0;
  for (int offset = -14; offset <= 8; offset++) begin
    bit [47:0] x;
    bit [63:0] old_word;
    bit [63:0] value;
    bit [1:0] status[2];
    int events;
    x = tx_area(1);
    old_word = tx_model.gold_word(x);
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    tx_cores[0].store(x, 3, 64'hc0c0_0000 + 64'(offset + 20));
    wait_cycles(home.latency + 60);
    fork
      begin
        if (offset < 0) wait_cycles(-offset);
        tx_cores[0].end_tx(status[0]);
      end
      begin
        if (offset > 0) wait_cycles(offset);
        tx_cores[1].begin_tx();
        tx_cores[1].store(x + 8, 3, 64'hd1d1_0000 + 64'(offset + 20));
        tx_cores[1].load(x, 3, value);
        tx_cores[1].end_tx(status[1]);
      end
    join
    tx_cores[0].settle();
    expect_status(1, status[1], TXST_OK, "END of the requester");
    if (tx_cores[0].abort_events != events) begin
      aborts++;
      expect_abort(0, events, ABR_CONFLICT, "ReadUnique before the commit point");
      if (value != old_word)
        fail($sformatf("requester read %h after an abort, old value %h", value, old_word));
    end else begin
      commits++;
      expect_status(0, status[0], TXST_OK, "END");
      if (value != 64'hc0c0_0000 + 64'(offset + 20)) begin
        fail($sformatf(
             "requester read %h after the commit of %h", value, 64'hc0c0_0000 + 64'(offset + 20)));
      end
    end
  end
  $display("commit against verdict: %0d committed, %0d aborted", commits, aborts);
  if (commits == 0 || aborts == 0) fail("the sweep never landed on both sides of the commit point");
  drain_and_compare();
endtask

// read_set_after_commit: a SnpUnique to a read line just after the commit
task automatic test_pc_read_set_after_commit();
  for (int offset = 0; offset <= 12; offset++) begin
    bit [47:0] x;
    bit [47:0] z;
    bit [63:0] value;
    bit [1:0] status;
    int events;
    x = tx_area(1);
    z = tx_area(1);
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    tx_cores[0].load(x, 3, value);
    tx_cores[0].store(z + 8, 3, 64'(offset));
    wait_cycles(home.latency + 60);
    fork
      tx_cores[0].end_tx(status);
      begin
        wait_cycles(offset);
        tx_cores[1].plain_store(x, 64'hacac_0000 + 64'(offset));
      end
    join
    if (status == TXST_OK) begin
      // The next transaction starts at once and must not see the old read set
      tx_cores[0].begin_tx();
      tx_cores[0].load(z, 3, value);
      tx_cores[0].end_tx(status);
      expect_status(0, status, TXST_OK, "transaction after the commit");
      expect_no_abort(0, events, "read-set hit after the commit point");
    end else begin
      expect_abort(0, events, ABR_CONFLICT, "read-set hit before the commit point");
    end
  end
  drain_and_compare();
endtask

// stale_cache_read: with late invalidation answers from the data caches, a
// reader never commits an old X beside a new Y
task automatic test_pc_stale_cache_read();
  int commits;
  home.inval_cycles = 10;
  commits = 0;
  for (int offset = 0; offset <= 200; offset += 8) begin
    bit [47:0] x;
    bit [47:0] y;
    bit [63:0] x_old;
    bit [63:0] y_old;
    bit [63:0] x_seen;
    bit [63:0] y_seen;
    bit [63:0] value;
    bit [1:0] status[2];
    int events;
    x = tx_area(1);
    y = tx_area(1);
    x_old = tx_model.gold_word(x);
    y_old = tx_model.gold_word(y);
    tx_cores[0].plain_load(x, value);
    tx_cores[0].plain_load(y, value);
    events = tx_cores[0].abort_events;
    fork
      begin
        tx_cores[1].begin_tx();
        void'(tx_cores[1].post(1'b1, x, 3, ~x_old));
        void'(tx_cores[1].post(1'b1, y, 3, ~y_old));
        tx_cores[1].end_tx(status[1]);
      end
      begin
        wait_cycles(offset);
        tx_cores[0].begin_tx();
        tx_cores[0].load(x, 3, x_seen);
        wait_cycles(8);
        tx_cores[0].load(y, 3, y_seen);
        tx_cores[0].end_tx(status[0]);
      end
    join
    tx_cores[0].settle();
    if (tx_cores[0].abort_events == events) begin
      commits++;
      if (x_seen == x_old && y_seen != y_old) fail("reader committed the old X beside the new Y");
    end
  end
  home.inval_cycles = 0;
  $display("stale cache read: %0d readers committed", commits);
  if (commits == 0) fail("no reader committed, so the case was never checked");
  drain_and_compare();
endtask

// own_cache_speculative_line: a core's plain load of its own speculative line
task automatic test_pc_own_cache_speculative_line();
  for (int round = 0; round < 3; round++) begin
    bit [47:0] x;
    bit [63:0] old_word;
    int core;
    int events;
    core = (round * 3) % CORES;
    x = tx_area(1);
    old_word = tx_model.gold_word(x + 8);
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(x + 8, 3, 64'h5a5a);
    wait_cycles(home.latency + 60);
    expect_word(core, x + 8, old_word, "own plain load of a speculative line");
    tx_cores[core].settle();
    expect_abort(core, events, ABR_CONFLICT, "own plain load of a speculative line");
  end
  drain_and_compare();
endtask

// read_once_during_commit: a walk of another core reads a line that a
// transaction commits, and gets a right translation either way
task automatic test_pc_read_once_during_commit();
  skh_space space;
  bit [63:0] base_va;
  space   = new_space(ATP_SV39);
  base_va = 64'h0000_0000_7000_0000;
  for (int offset = -2; offset <= 12; offset++) begin
    bit [63:0] va;
    bit [47:0] pte_pa;
    bit [1:0] status;
    int events;
    va = base_va + 64'(offset + 2) * 64'h8000;
    space.map(va, data_ppn(12), 12, PF_RWXAD);
    pte_pa = space.pte_addr(va, 0);
    events = tx_cores[0].abort_events;

    // Core 0 writes an invalid PTE beside the live one, in the same line
    tx_cores[0].begin_tx();
    tx_cores[0].store(pte_pa ^ 48'h8, 3, {$urandom, $urandom} & ~64'h1);
    wait_cycles(home.latency + 60);
    fork
      begin
        if (offset < 0) wait_cycles(-offset);
        tx_cores[0].end_tx(status);
      end
      begin
        skh_lookup item;
        if (offset > 0) wait_cycles(offset);
        item = expect_fault(1, LANE_DTLB0, space.ctx(), va + 64'h10, SKH_ACC_LOAD, FLT_NONE,
                            "walk during a commit");
        while (!item.answered) @(posedge clk);
      end
    join
    expect_status(0, status, TXST_OK, "END beside a walk");
    expect_no_abort(0, events, "ReadOnce of a speculative line");
  end
  min_checks = 15;
  drain_and_compare();
endtask

// orphan_entry: the first ReadUnique is held until the retry has stored the line again
task automatic test_pc_orphan_entry();
  bit [47:0] x;
  bit [47:0] y;
  bit [63:0] value;
  bit [1:0] status;
  int events;
  x = tx_area(1);
  y = tx_area(1);
  events = tx_cores[0].abort_events;
  home.hold_lines[x[47:6]] = 1'b1;
  tx_cores[0].begin_tx();
  tx_cores[0].load(y, 3, value);
  tx_cores[0].store(x, 3, 64'h0001);
  wait_cycles(20);
  tx_cores[1].plain_store(y, 64'h0bad);
  tx_cores[0].settle();
  expect_abort(0, events, ABR_CONFLICT, "conflict on Y");

  // The retry stores X again while the first ReadUnique is still held
  tx_cores[0].begin_tx();
  void'(tx_cores[0].post(1'b1, x + 8, 3, 64'h0002));
  wait_cycles(200);
  home.hold_lines.delete(x[47:6]);
  tx_cores[0].load(x, 3, value);
  tx_cores[0].end_tx(status);
  expect_status(0, status, TXST_OK, "END of the retry");
  expect_word(1, x + 8, 64'h0002, "store of the retry");
  expect_word(1, x, tx_model.gold_word(x), "store of the aborted transaction");
  drain_and_compare();
endtask

// drained_entry_result: another core's snoop meets the committed line while
// it drains, and the core stores the line again at once
task automatic test_pc_drained_entry_result();
  for (int offset = 0; offset <= 60; offset += 4) begin
    bit [47:0] x;
    bit [1:0] status;
    bit done;
    x = tx_area(1);
    commit_words(0, '{x}, '{64'h1000 + 64'(offset)});
    fork
      begin
        wait_cycles(offset);
        tx_cores[1].plain_store(x + 8, 64'h2000 + 64'(offset));
      end
      begin
        done = 1'b0;
        for (int attempt = 0; attempt < 6 && !done; attempt++) begin
          tx_cores[0].begin_tx();
          tx_cores[0].store(x + 16, 3, 64'h3000 + 64'(offset));
          tx_cores[0].end_tx(status);
          done = status == TXST_OK;
        end
        if (!done) fail("the store after the drain never committed");
      end
    join
    expect_word(2, x + 16, 64'h3000 + 64'(offset), "store after the drain");
    expect_word(2, x + 8, 64'h2000 + 64'(offset), "other core's store");
  end
  drain_and_compare();
endtask

// store_waits_for_drain: the home holds the WriteBack of X
task automatic test_pc_store_waits_for_drain();
  for (int round = 0; round < 3; round++) begin
    bit [47:0] x;
    bit [1:0] status;
    int unsigned requests;
    x = tx_area(1);
    commit_words(round, '{x}, '{64'h4000 + 64'(round)});
    home.hold_lines[x[47:6]] = 1'b1;
    home.start_log();
    tx_cores[round].begin_tx();
    void'(tx_cores[round].post(1'b1, x + 8, 3, 64'h5000 + 64'(round)));
    wait_cycles(200);
    requests = 0;
    foreach (home.req_log[i]) begin
      if (home.req_log[i].addr[47:6] == x[47:6] && home.req_log[i].op == REQ_READ_UNIQUE)
        requests++;
    end
    if (requests != 0) fail("ReadUnique sent for a line whose WriteBack is held");
    home.log_reqs = 1'b0;
    home.hold_lines.delete(x[47:6]);
    tx_cores[round].end_tx(status);
    expect_status(round, status, TXST_OK, "END after the drain");
    expect_word((round + 1) % CORES, x, 64'h4000 + 64'(round), "first committed store");
    expect_word((round + 1) % CORES, x + 8, 64'h5000 + 64'(round), "second committed store");
  end
  drain_and_compare();
endtask

// abort_same_edge: a store to a new line presented as the conflict abort lands
task automatic test_pc_abort_same_edge();
  int aborted_stores;
  aborted_stores = 0;
  for (int offset = -2; offset <= 8; offset++) begin
    bit [47:0] y;
    bit [47:0] z;
    bit [63:0] value;
    skh_tx_access access;
    int events;
    y = tx_area(1);
    z = tx_area(1);
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    tx_cores[0].load(y, 3, value);
    home.start_log();
    fork
      tx_cores[1].plain_store(y, 64'h6000 + 64'(offset + 2));
      begin
        wait_cycles(offset + 2);
        access = tx_cores[0].post(1'b1, z, 3, 64'h7000);
      end
    join
    tx_cores[0].access_wait(access);
    wait_cycles(home.latency + 40);
    expect_abort(0, events, ABR_CONFLICT, "store beside a conflict");
    if (access.status == TXR_ABORTED) begin
      aborted_stores++;
      foreach (home.req_log[i]) begin
        if (home.req_log[i].addr[47:6] == z[47:6])
          fail("ReadUnique sent for a store answered ABORTED");
      end
    end
    home.log_reqs = 1'b0;
    expect_word(2, z, tx_model.gold_word(z), "store of the aborted transaction");
  end
  $display("abort on the same edge: %0d stores answered ABORTED", aborted_stores);
  drain_and_compare();
endtask

// abort_lookup_edge: a transactional lookup presented from four cycles before
// to six after an explicit ABORT, on a page the L1 holds and on a new one.
// Every lookup is answered once, with its translation or aborted, and a new
// transaction then translates and marks the same page.
task automatic test_tx_abort_lookup_edge();
  skh_space space;
  bit [1:0] status;
  int aborted_lookups;
  space = new_space(ATP_SV39);
  for (int i = 0; i < 22; i++)
    space.map(64'h0000_0020_0000_0000 + 64'(i) * 64'h1000, data_ppn(12), 12, PF_RWXAD);
  aborted_lookups = 0;
  for (int offset = -4; offset <= 6; offset++) begin
    for (int kind = 0; kind < 2; kind++) begin
      skh_lookup item;
      bit [63:0] va;
      int events;
      va = space.page_va[(offset + 4) * 2 + kind] + 64'h18;

      // A plain lookup first, so the transactional one hits
      if (kind == 0) begin
        item = cores[2].lookup(LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD);
        while (!item.answered) @(posedge clk);
      end

      events = tx_cores[2].abort_events;
      tx_cores[2].begin_tx();
      fork
        begin
          wait_cycles(4);
          tx_cores[2].abort_tx(8'h21);
        end
        begin
          wait_cycles(offset + 4);
          item = cores[2].lookup(LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD);
          item.tx = 1'b1;
          while (!item.answered) @(posedge clk);
        end
      join
      tx_cores[2].settle();
      expect_abort(2, events, ABR_EXPLICIT, $sformatf("ABORT beside a lookup at offset %0d", offset));
      if (item.aborted) begin
        aborted_lookups++;
        if (item.paddr != '0 || item.fault != FLT_NONE || item.gpa != '0)
          fail($sformatf("aborted lookup carries a translation: %s", item.describe()));
      end

      // The next transaction gets the page and keeps its mark to the END
      events = tx_cores[2].abort_events;
      tx_cores[2].begin_tx();
      item = cores[2].lookup(LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD);
      item.tx = 1'b1;
      while (!item.answered) @(posedge clk);
      if (item.aborted) fail($sformatf("lookup of a live transaction aborted: %s", item.describe()));
      tx_cores[2].end_tx(status);
      expect_status(2, status, TXST_OK, "END after the page was used again");
      expect_no_abort(2, events, "transaction after the ABORT");
    end
  end
  $display("abort beside a lookup: %0d of 22 lookups answered aborted", aborted_lookups);
  if (aborted_lookups == 0) fail("no lookup was caught by the abort");
  if (aborted_lookups == 22) fail("no lookup was answered ahead of the abort");
endtask
