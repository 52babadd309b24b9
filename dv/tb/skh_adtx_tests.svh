// Transactional A/D tests: deferred updates, their log and the apply at END, included in tb_top

function automatic bit is_adtx_test(string name);
  case (name)
    "adtx_commit", "adtx_race", "adtx_log", "adtx_conflict", "adtx_write_capacity",
        "adtx_dead_walk", "adtx_vs_stage", "adtx_reset", "adtx_random", "adtx_plain_deferred":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_adtx_test(string name);
  tx_setup();
  adtx_setup();
  case (name)
    "adtx_commit": test_adtx_commit();
    "adtx_race": test_adtx_race();
    "adtx_log": test_adtx_log();
    "adtx_conflict": test_adtx_conflict();
    "adtx_write_capacity": test_adtx_write_capacity();
    "adtx_dead_walk": test_adtx_dead_walk();
    "adtx_vs_stage": test_adtx_vs_stage();
    "adtx_reset": test_adtx_reset();
    "adtx_plain_deferred": test_adtx_plain_deferred();
    default: test_adtx_random();
  endcase
  adtx_finish();
endtask

// Leaf flags with A and D clear
localparam bit [7:0] PF_RWX_CLEAN = PF_V | PF_R | PF_W | PF_X;
localparam bit [63:0] PTE_RSW_LOW = 64'h100;

// PTE words under watch: value at the start, last value seen, changes
bit [63:0] adtx_start[bit [44:0]];
bit [63:0] adtx_seen[bit [44:0]];
int adtx_changes[bit [44:0]];
longint unsigned adtx_first_change[bit [44:0]];
bit adtx_lines[bit [41:0]];

// Requests of the block to watched PTEs: CAS by word, ReadUnique and ReadOnce by line
int adtx_cas_seen[bit [44:0]];
int adtx_reads[bit [41:0]];
bit [41:0] adtx_unique_line[$];
int adtx_unique_src[$];
longint unsigned adtx_unique_cycle[$];

// Writes of deferred updates as the PTE guard judged them
skh_tx_pte_judge adtx_judge;

// The PTE guard of every test takes its transactional writes from here
function automatic void adtx_judge_on();
  adtx_judge = new(tx_model, CORES);
  pte_guard.judge = adtx_judge;
endfunction

task automatic adtx_setup();
  home.start_log();
  fork
    adtx_monitor();
  join_none
endtask

function automatic void adtx_watch(bit [47:0] pte);
  bit [44:0] word;
  word = pte[47:3];
  if (adtx_seen.exists(word)) return;
  adtx_start[word] = mem.read64(pte);
  adtx_seen[word] = adtx_start[word];
  adtx_changes[word] = 0;
  adtx_cas_seen[word] = 0;
  adtx_lines[pte[47:6]] = 1'b1;
  if (!adtx_reads.exists(pte[47:6])) adtx_reads[pte[47:6]] = 0;
endfunction

// A write of the test itself, as an agent outside the bench would make it
function automatic void adtx_poke(bit [47:0] pte, bit [63:0] value);
  mem.write64(pte, value);
  if (adtx_seen.exists(pte[47:3])) adtx_seen[pte[47:3]] = value;
  tx_model.ad_changed(pte, cycle);
endfunction

task automatic adtx_monitor();
  forever begin
    @(posedge clk);
    adtx_scan_requests();
    foreach (adtx_seen[word]) begin
      bit [63:0] value;
      value = mem.read64({word, 3'b000});
      if (value != adtx_seen[word]) adtx_note_change(word, value);
    end
  end
endtask

function automatic void adtx_scan_requests();
  while (home.req_log.size() > 0) begin
    skh_req_rec_t request;
    request = home.req_log.pop_front();
    case (request.op)
      REQ_CAS: begin
        if (adtx_seen.exists(request.addr[47:3])) adtx_cas_seen[request.addr[47:3]]++;
      end
      REQ_READ_UNIQUE: begin
        if (adtx_lines.exists(request.addr[47:6])) begin
          adtx_unique_line.push_back(request.addr[47:6]);
          adtx_unique_src.push_back(int'(request.src));
          adtx_unique_cycle.push_back(request.cycle);
        end
      end
      REQ_READ_ONCE: begin
        if (adtx_lines.exists(request.addr[47:6])) adtx_reads[request.addr[47:6]]++;
      end
      default: ;
    endcase
  end
endfunction

// Changes of the words watched. The PTE guard judges each write, so this
// keeps their count and time, and tells the transaction model.
function automatic void adtx_note_change(bit [44:0] word, bit [63:0] new_value);
  adtx_seen[word] = new_value;
  adtx_changes[word]++;
  if (adtx_changes[word] == 1) adtx_first_change[word] = cycle;
  tx_model.ad_changed({word, 3'b000}, cycle);
endfunction

function automatic void adtx_finish();
  pte_guard.report();
  $display("adtx: %0d PTE writes of committed transactions, %0d CASes swapped, %0d words watched",
           adtx_judge.credited.size(), home.cas_swapped, adtx_seen.num());
endfunction

// ReadUniques of a PTE line by the block's side of a core from a cycle on
function automatic int adtx_uniques(bit [47:0] pte, int src, longint unsigned from_cycle);
  int count;
  count = 0;
  foreach (adtx_unique_line[i]) begin
    if (adtx_unique_line[i] == pte[47:6] && adtx_unique_src[i] == src &&
        adtx_unique_cycle[i] >= from_cycle)
      count++;
  end
  return count;
endfunction

function automatic skh_ctx_t adtx_ctx(skh_space space);
  skh_ctx_t c;
  c = space.ctx();
  c.adue = 1'b1;
  c.hadue = 1'b1;
  return c;
endfunction

// A 4 KiB page with its leaf PTE watched
function automatic bit [47:0] adtx_page(skh_space space, bit [63:0] va,
                                        bit [7:0] flags = PF_RWX_CLEAN);
  bit [47:0] pte;
  space.map(va, data_ppn(12), 12, flags);
  pte = space.pte_addr(va, 0);
  adtx_watch(pte);
  return pte;
endfunction

function automatic skh_lookup adtx_post(int core, skh_ctx_t lookup_ctx, bit [63:0] va,
                                        skh_acc_e acc, bit tx, string label);
  skh_lookup item;
  item = cores[core].lookup(acc == SKH_ACC_FETCH ? LANE_ITLB : data_lane(), lookup_ctx, va, acc);
  item.tx = tx;
  item.label = label;
  if (tx) item.want_fault = int'(FLT_NONE);
  return item;
endfunction

// A transactional lookup whose walk may log the PTE at pte, answered with a translation
task automatic adtx_tx_lookup(int core, skh_ctx_t lookup_ctx, bit [63:0] va, skh_acc_e acc,
                              bit [47:0] pte, string label, output skh_lookup item);
  tx_model.ad_lookup(core, pte, cycle, acc == SKH_ACC_STORE);
  item = adtx_post(core, lookup_ctx, va, acc, 1'b1, label);
  sd_wait_lookup(item);
  if (item.aborted || item.fault != FLT_NONE) begin
    fail($sformatf(
         "transactional lookup answered %s%s: %s",
         skh_fault_name(
             item.fault
         ),
         item.aborted ? " and aborted" : "",
         item.describe()
         ));
  end
endtask

task automatic adtx_plain_lookup(int core, skh_ctx_t lookup_ctx, bit [63:0] va, skh_acc_e acc,
                                 int want_fault, string label);
  skh_lookup item;
  item = adtx_post(core, lookup_ctx, va, acc, 1'b0, label);
  item.want_fault = want_fault;
  sd_wait_lookup(item);
  if (int'(item.fault) != want_fault) begin
    fail($sformatf(
         "plain lookup answered %s fault, the test wants %s: %s",
         skh_fault_name(
             item.fault
         ),
         skh_fault_name(
             2'(want_fault)
         ),
         item.describe()
         ));
  end
endtask

task automatic adtx_wait_pte(bit [47:0] pte, bit [63:0] want, string what, int bound = 3000);
  longint unsigned start;
  start = cycle;
  while (mem.read64(pte) != want && cycle - start < longint'(bound)) @(posedge clk);

  // The monitor sees the change in the same cycles
  wait_cycles(2);
  if (mem.read64(pte) != want) begin
    fail($sformatf(
         "%s: PTE %h holds %h after %0d cycles, the test wants %h",
         what,
         pte,
         mem.read64(
             pte
         ),
         bound,
         want
         ));
  end
endtask

function automatic void adtx_expect_unchanged(bit [47:0] pte, string what);
  if (adtx_changes[pte[47:3]] != 0 || mem.read64(pte) != adtx_start[pte[47:3]]) begin
    fail($sformatf(
         "%s: PTE %h changed %0d times, from %h to %h",
         what,
         pte,
         adtx_changes[pte[47:3]],
         adtx_start[pte[47:3]],
         mem.read64(
             pte
         )
         ));
  end
endfunction

// A deferred update lands once, after END was taken, through the write set
function automatic void adtx_expect_deferred(int core, bit [47:0] pte, bit [63:0] want,
                                             longint unsigned end_cycle, string what);
  bit [44:0] word;
  longint unsigned begin_cycle;
  word = pte[47:3];
  if (mem.read64(pte) != want) begin
    fail($sformatf("%s: PTE %h holds %h, the test wants %h", what, pte, mem.read64(pte), want));
  end
  if (adtx_changes[word] != 1) begin
    fail($sformatf("%s: PTE %h changed %0d times, once wanted", what, pte, adtx_changes[word]));
  end else if (adtx_first_change[word] <= end_cycle) begin
    fail($sformatf(
         "%s: PTE %h changed in cycle %0d, END was taken in cycle %0d",
         what,
         pte,
         adtx_first_change[word],
         end_cycle
         ));
  end
  if (adtx_cas_seen[word] != 0) begin
    fail($sformatf("%s: %0d CAS requests for PTE %h", what, adtx_cas_seen[word], pte));
  end
  begin_cycle = tx_model.current[core] == null ? 0 : tx_model.current[core].begin_cycle;
  if (adtx_uniques(pte, core, end_cycle) == 0) begin
    fail($sformatf("%s: no ReadUnique of the line of PTE %h from core %0d", what, pte, core));
  end else if (adtx_uniques(pte, core, begin_cycle) != adtx_uniques(pte, core, end_cycle)) begin
    fail($sformatf("%s: ReadUnique of the line of PTE %h before END", what, pte));
  end
endfunction

task automatic adtx_wait_event(int core, int events_before, string what, int bound = 3000);
  longint unsigned start;
  start = cycle;
  while (tx_cores[core].abort_events == events_before && cycle - start < longint'(bound)) begin
    @(posedge clk);
  end
  if (tx_cores[core].abort_events == events_before) begin
    fail($sformatf("core %0d: %s gave no abort event in %0d cycles", core, what, bound));
  end
endtask

// A transaction that logs A for loads and fetches and A and D for stores,
// commits, and then one that aborts, in Sv39 and Sv48
task automatic test_adtx_commit();
  bit [3:0] modes[2] = '{ATP_SV39, ATP_SV48};
  int checks;
  checks = 0;
  foreach (modes[m]) begin
    skh_space space;
    bit [63:0] base;
    bit [63:0] vas[8];
    bit [47:0] ptes[8];
    bit [63:0] starts[8];
    bit [47:0] data;
    skh_ctx_t c;
    skh_lookup item;
    bit [1:0] status;
    int core;
    int other;
    int events;
    int reads;
    longint unsigned end_cycle;

    space = new_space(modes[m]);
    base  = m == 0 ? 64'h0000_0000_2000_0000 : 64'h0000_0123_4000_0000;
    for (int i = 0; i < 8; i++) begin
      vas[i]  = base + 64'(i) * 64'h8000;
      ptes[i] = adtx_page(space, vas[i], i == 6 ? PF_RWXAD : PF_RWX_CLEAN);
      starts[i] = mem.read64(ptes[i]);
    end
    data = tx_area(2);
    c = adtx_ctx(space);
    core = m;
    other = (m + 1) % CORES;

    // Loads, a store, a fetch, a load then a store of one page, and a page
    // that needs no update
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    adtx_tx_lookup(core, c, vas[0] + 64'h10, SKH_ACC_LOAD, ptes[0], "load", item);
    adtx_tx_lookup(core, c, vas[1] + 64'h18, SKH_ACC_STORE, ptes[1], "store", item);
    adtx_tx_lookup(core, c, vas[2] + 64'h20, SKH_ACC_FETCH, ptes[2], "fetch", item);
    adtx_tx_lookup(core, c, vas[3] + 64'h28, SKH_ACC_LOAD, ptes[3], "load before a store", item);
    adtx_tx_lookup(core, c, vas[3] + 64'h30, SKH_ACC_STORE, ptes[3], "store after a load", item);
    adtx_tx_lookup(core, c, vas[6] + 64'h38, SKH_ACC_STORE, ptes[6], "page with A and D", item);
    checks += 6;
    tx_cores[core].store(data, 3, random_word());
    void'(tx_cores[core].post(1'b0, data + 64, 3));
    tx_cores[core].wait_accesses();

    // The deferred entry serves the transaction's next lookup of the page
    reads = adtx_reads[ptes[0][47:6]];
    adtx_tx_lookup(core, c, vas[0] + 64'h40, SKH_ACC_LOAD, ptes[0], "load again", item);
    checks++;
    if (adtx_reads[ptes[0][47:6]] != reads) begin
      fail("a second transactional load of a page walked again, its deferred L1 entry unused");
    end

    // Nothing in memory yet, and no other core sees the translation: with
    // ADUE clear it must still fault on the clean PTE
    wait_cycles(100);
    for (int i = 0; i < 8; i++) adtx_expect_unchanged(ptes[i], "before END");
    adtx_plain_lookup(other, space.ctx(), vas[0] + 64'h48, SKH_ACC_LOAD, int'(FLT_PAGE),
                      "another core, ADUE clear, page logged but not committed");
    adtx_plain_lookup(other, space.ctx(), vas[1] + 64'h50, SKH_ACC_STORE, int'(FLT_PAGE),
                      "another core, ADUE clear, page logged but not committed");
    checks += 2;

    tx_cores[core].end_tx(status);
    end_cycle = tx_cores[core].op_accept_cycle;
    expect_status(core, status, TXST_OK, "END with deferred updates");
    expect_no_abort(core, events, "deferred updates");
    adtx_wait_pte(ptes[0], starts[0] | 64'(PF_A), "load");
    adtx_wait_pte(ptes[1], starts[1] | 64'(PF_A | PF_D), "store");
    adtx_wait_pte(ptes[2], starts[2] | 64'(PF_A), "fetch");
    adtx_wait_pte(ptes[3], starts[3] | 64'(PF_A | PF_D), "load and store");
    adtx_expect_deferred(core, ptes[0], starts[0] | 64'(PF_A), end_cycle, "load");
    adtx_expect_deferred(core, ptes[1], starts[1] | 64'(PF_A | PF_D), end_cycle, "store");
    adtx_expect_deferred(core, ptes[2], starts[2] | 64'(PF_A), end_cycle, "fetch");
    adtx_expect_deferred(core, ptes[3], starts[3] | 64'(PF_A | PF_D), end_cycle, "merged");
    for (int i = 4; i < 8; i++) adtx_expect_unchanged(ptes[i], "page not logged");

    // The aborted transaction leaves nothing, and its deferred L1 entries are
    // gone, so the core's next plain lookups walk and set A and D themselves
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    adtx_tx_lookup(core, c, vas[4] + 64'h10, SKH_ACC_LOAD, ptes[4], "load, aborted", item);
    adtx_tx_lookup(core, c, vas[5] + 64'h18, SKH_ACC_STORE, ptes[5], "store, aborted", item);
    adtx_tx_lookup(core, c, vas[7] + 64'h1c, SKH_ACC_FETCH, ptes[7], "fetch, aborted", item);
    checks += 3;
    tx_cores[core].store(data + 8, 3, random_word());
    tx_cores[core].abort_tx(8'h12);
    expect_abort(core, events, ABR_EXPLICIT, "ABORT with deferred updates");
    wait_cycles(300);
    adtx_expect_unchanged(ptes[4], "aborted load");
    adtx_expect_unchanged(ptes[5], "aborted store");
    if (adtx_uniques(ptes[4], core, 0) + adtx_uniques(ptes[5], core, 0) != 0) begin
      fail("the aborted transaction took a PTE line into its write set");
    end

    // The next transaction of the core starts with an empty log
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(data + 16, 3, random_word());
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_OK, "END after the abort");
    expect_no_abort(core, events, "transaction after the abort");
    wait_cycles(300);
    adtx_expect_unchanged(ptes[4], "aborted load, after the next commit");
    adtx_expect_unchanged(ptes[5], "aborted store, after the next commit");
    adtx_expect_unchanged(ptes[7], "aborted fetch, after the next commit");
    adtx_plain_lookup(core, c, vas[4] + 64'h20, SKH_ACC_LOAD, int'(FLT_NONE),
                      "plain load after the abort");
    adtx_plain_lookup(core, c, vas[5] + 64'h28, SKH_ACC_STORE, int'(FLT_NONE),
                      "plain store after the abort");
    adtx_plain_lookup(core, c, vas[7] + 64'h30, SKH_ACC_FETCH, int'(FLT_NONE),
                      "plain fetch after the abort");
    checks += 3;
    adtx_wait_pte(ptes[4], starts[4] | 64'(PF_A), "plain load after the abort");
    adtx_wait_pte(ptes[5], starts[5] | 64'(PF_A | PF_D), "plain store after the abort");
    adtx_wait_pte(ptes[7], starts[7] | 64'(PF_A), "plain fetch after the abort");
    if (adtx_cas_seen[ptes[4][47:3]] == 0 || adtx_cas_seen[ptes[5][47:3]] == 0 ||
        adtx_cas_seen[ptes[7][47:3]] == 0) begin
      fail("a plain lookup after the abort used a deferred entry instead of walking");
    end

    // A load and a store of one clean page on both lanes in one cycle, in a
    // nested transaction: the inner END applies nothing, the outer one both bits
    begin
      bit [63:0] va;
      bit [47:0] pte;
      bit [63:0] start;
      skh_lookup pair[2];
      bit [2:0] depth;
      va = base + 64'h10_0000;
      pte = adtx_page(space, va);
      start = mem.read64(pte);
      events = tx_cores[core].abort_events;
      tx_cores[core].begin_tx();
      tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
      tx_model.ad_lookup(core, pte, cycle, 1'b1);
      cores[core].gap_percent = 0;
      pair[0] = cores[core].lookup(LANE_DTLB0, c, va + 64'h40, SKH_ACC_LOAD);
      pair[1] = cores[core].lookup(LANE_DTLB1, c, va + 64'h48, SKH_ACC_STORE);
      foreach (pair[i]) begin
        pair[i].tx = 1'b1;
        pair[i].want_fault = int'(FLT_NONE);
        pair[i].label = "one page on both lanes";
      end
      foreach (pair[i]) sd_wait_lookup(pair[i]);
      checks += 2;
      if (pair[0].accept_cycle != pair[1].accept_cycle) fail("the two lanes were taken apart");
      tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
      expect_status(core, status, TXST_OK, "inner END");
      wait_cycles(200);
      adtx_expect_unchanged(pte, "after the inner END");
      if (adtx_uniques(pte, core, 0) != 0) fail("the inner END took the PTE line");
      tx_cores[core].end_tx(status);
      end_cycle = tx_cores[core].op_accept_cycle;
      expect_status(core, status, TXST_OK, "outer END");
      expect_no_abort(core, events, "one page on both lanes");
      adtx_wait_pte(pte, start | 64'(PF_A | PF_D), "one page on both lanes");
      adtx_expect_deferred(core, pte, start | 64'(PF_A | PF_D), end_cycle, "one page on both lanes");
      cores[core].gap_percent = 30;
    end
  end
  drain_and_compare();
  min_checks = checks;
endtask

// One clean page: a transactional store lookup on core 0 logs D while core 1
// makes a plain store to the page. Memory ends with A and D set once, and
// the transaction commits only if its update came first.
int adtx_race_commits;
int adtx_race_aborts[ABR_COUNT];

task automatic adtx_race_round(skh_space space, bit [63:0] va, int offset, string what);
  bit [47:0] pte;
  bit [63:0] start;
  bit [1:0] status;
  skh_lookup item;
  skh_ctx_t c;
  int events;
  longint unsigned end_cycle;
  bit committed;
  pte = adtx_page(space, va);
  start = mem.read64(pte);
  c = adtx_ctx(space);
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  adtx_tx_lookup(0, c, va + 64'h8, SKH_ACC_STORE, pte, what, item);
  if (offset == -1000) begin
    adtx_plain_lookup(1, c, va + 64'h10, SKH_ACC_STORE, int'(FLT_NONE), what);
    adtx_wait_pte(pte, start | 64'(PF_A | PF_D), "plain store first");
    tx_cores[0].end_tx(status);
  end else if (offset == 1000) begin
    tx_cores[0].end_tx(status);
    adtx_wait_pte(pte, start | 64'(PF_A | PF_D), "commit first");
    adtx_plain_lookup(1, c, va + 64'h10, SKH_ACC_STORE, int'(FLT_NONE), what);
  end else begin
    fork
      begin
        if (offset < 0) wait_cycles(-offset);
        tx_cores[0].end_tx(status);
      end
      begin
        if (offset > 0) wait_cycles(offset);
        adtx_plain_lookup(1, c, va + 64'h10, SKH_ACC_STORE, int'(FLT_NONE), what);
      end
    join
  end
  end_cycle = tx_cores[0].op_accept_cycle;
  adtx_wait_pte(pte, start | 64'(PF_A | PF_D), what);
  wait_cycles(100);
  committed = status == TXST_OK;
  if (committed) begin
    adtx_race_commits++;
    expect_no_abort(0, events, what);
  end else begin
    expect_status(0, status, TXST_ABORTED, {what, ", END"});
    if (tx_cores[0].abort_events != events + 1) begin
      fail($sformatf("%s: %0d abort events", what, tx_cores[0].abort_events - events));
    end else begin
      adtx_race_aborts[tx_cores[0].last_reason]++;
      if (tx_cores[0].last_reason != ABR_AD_CONFLICT && tx_cores[0].last_reason != ABR_CONFLICT) begin
        fail($sformatf("%s: aborted with reason %0d, not 3 or 1", what, tx_cores[0].last_reason));
      end
    end
    if (adtx_cas_seen[pte[47:3]] == 0) fail($sformatf("%s: aborted with no CAS of the plain walk", what));
  end
  if (adtx_changes[pte[47:3]] != 1) begin
    fail($sformatf("%s: PTE changed %0d times, once wanted", what, adtx_changes[pte[47:3]]));
  end else if (committed && adtx_first_change[pte[47:3]] <= end_cycle) begin
    fail($sformatf("%s: committed although D was set before END", what));
  end
endtask

task automatic test_adtx_race();
  skh_space space;
  bit [63:0] va;
  int rounds;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_3000_0000;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;

  // Both orders, then the plain lookup swept over END
  adtx_race_round(space, va, -1000, "plain store first");
  if (tx_cores[0].last_reason != ABR_AD_CONFLICT) fail("plain store first: no A/D-conflict abort");
  va += 64'h8000;
  adtx_race_round(space, va, 1000, "commit first");
  if (adtx_race_commits != 1) fail("commit first: the transaction did not commit");
  rounds = 2;
  for (int offset = -240; offset <= 40; offset += 8) begin
    va += 64'h8000;
    adtx_race_round(space, va, offset, $sformatf(
                    "plain store at END%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset));
    rounds++;
  end
  $display("adtx race: %0d rounds, %0d commits, %0d A/D-conflict and %0d conflict aborts", rounds,
           adtx_race_commits, adtx_race_aborts[ABR_AD_CONFLICT], adtx_race_aborts[ABR_CONFLICT]);
  drain_and_compare();
  min_checks = 2 * rounds;
endtask

// The log holds eight updates, merges updates of one PTE, and a ninth aborts
task automatic test_adtx_log();
  skh_space space;
  bit [63:0] vas[16];
  bit [47:0] ptes[16];
  bit [63:0] starts[16];
  skh_ctx_t c;
  skh_lookup item;
  bit [1:0] status;
  int events;
  int core;
  int checks;
  longint unsigned end_cycle;
  space = new_space(ATP_SV48);
  c = adtx_ctx(space);
  core = 2 % CORES;
  checks = 0;

  // Eight clean pages, each loaded and then stored, and four that need nothing
  for (int i = 0; i < 12; i++) begin
    vas[i] = 64'h0000_0042_0000_0000 + 64'(i) * 64'h8000;
    ptes[i] = adtx_page(space, vas[i], i < 8 ? PF_RWX_CLEAN : i < 10 ? PF_RWXAD : PF_RWX_CLEAN | PF_A);
    starts[i] = mem.read64(ptes[i]);
  end
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  for (int i = 0; i < 8; i++) begin
    adtx_tx_lookup(core, c, vas[i], SKH_ACC_LOAD, ptes[i], "load of eight", item);
  end
  for (int i = 0; i < 8; i++) begin
    adtx_tx_lookup(core, c, vas[i] + 64'h8, SKH_ACC_STORE, ptes[i], "store merged", item);
  end
  for (int i = 8; i < 12; i++) begin
    adtx_tx_lookup(core, c, vas[i] + 64'h10, i < 10 ? SKH_ACC_STORE : SKH_ACC_LOAD, ptes[i],
                   "needs no update", item);
  end
  checks += 20;
  tx_cores[core].end_tx(status);
  end_cycle = tx_cores[core].op_accept_cycle;
  expect_status(core, status, TXST_OK, "END with eight merged updates");
  expect_no_abort(core, events, "eight merged updates");
  for (int i = 0; i < 8; i++) adtx_wait_pte(ptes[i], starts[i] | 64'(PF_A | PF_D), "merged update");
  for (int i = 0; i < 8; i++) begin
    adtx_expect_deferred(core, ptes[i], starts[i] | 64'(PF_A | PF_D), end_cycle, "merged update");
  end
  for (int i = 8; i < 12; i++) adtx_expect_unchanged(ptes[i], "page that needs no update");

  // A full log still merges, and a ninth PTE aborts with no retry hint
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < 9; i++) begin
      vas[i] = 64'h0000_0043_0000_0000 + 64'(round) * 64'h10_0000 + 64'(i) * 64'h8000;
      ptes[i] = adtx_page(space, vas[i]);
      starts[i] = mem.read64(ptes[i]);
    end
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    for (int i = 0; i < 8; i++) begin
      adtx_tx_lookup(core, c, vas[i], SKH_ACC_LOAD, ptes[i], "load of a full log", item);
    end
    checks += 8;
    if (round == 0) begin
      adtx_tx_lookup(core, c, vas[3] + 64'h8, SKH_ACC_STORE, ptes[3], "store into a full log",
                     item);
      checks++;
      tx_cores[core].end_tx(status);
      end_cycle = tx_cores[core].op_accept_cycle;
      expect_status(core, status, TXST_OK, "END with a full log");
      expect_no_abort(core, events, "a full log");
      for (int i = 0; i < 8; i++) begin
        bit [63:0] want;
        want = starts[i] | 64'(PF_A) | (i == 3 ? 64'(PF_D) : 64'h0);
        adtx_wait_pte(ptes[i], want, "full log");
        adtx_expect_deferred(core, ptes[i], want, end_cycle, "full log");
      end
    end else begin
      tx_model.allow_abort(core, ABR_ADLOG_CAP);
      tx_model.ad_lookup(core, ptes[8], cycle, 1'b0);
      item = adtx_post(core, c, vas[8], SKH_ACC_LOAD, 1'b1, "ninth update");
      item.want_fault = -1;
      sd_wait_lookup(item);
      adtx_wait_event(core, events, "a ninth update");
      expect_abort(core, events, ABR_ADLOG_CAP, "ninth update");
      if (tx_cores[core].last_retry !== 1'b0) fail("A/D-log capacity abort with the retry hint");
      if (!item.aborted) fail("the lookup that made the ninth update was not answered aborted");
      tx_cores[core].end_tx(status);
      expect_status(core, status, TXST_NOT_IN_TX, "END after the ninth update");
      wait_cycles(300);
      for (int i = 0; i < 9; i++) adtx_expect_unchanged(ptes[i], "log that overflowed");

      // The abort emptied the log, so eight new pages fit again
      events = tx_cores[core].abort_events;
      tx_cores[core].begin_tx();
      for (int i = 0; i < 8; i++) begin
        adtx_tx_lookup(core, c, 64'h0000_0044_0000_0000 + 64'(i) * 64'h8000, SKH_ACC_LOAD,
                       adtx_page(space, 64'h0000_0044_0000_0000 + 64'(i) * 64'h8000),
                       "load after the overflow", item);
      end
      checks += 8;
      tx_cores[core].end_tx(status);
      expect_status(core, status, TXST_OK, "END of eight updates after the overflow");
      expect_no_abort(core, events, "eight updates after the overflow");
      for (int i = 0; i < 8; i++) begin
        bit [47:0] pte;
        pte = space.pte_addr(64'h0000_0044_0000_0000 + 64'(i) * 64'h8000, 0);
        adtx_wait_pte(pte, adtx_start[pte[47:3]] | 64'(PF_A), "load after the overflow");
      end
      for (int i = 0; i < 9; i++) adtx_expect_unchanged(ptes[i], "log that overflowed");
    end
    adtx_expect_unchanged(ptes[8], "ninth page");
  end
  drain_and_compare();
  min_checks = checks;
endtask

// A PTE that changes between the walk and END fails the compare at END, and a
// second update of a PTE that read another value aborts at once
task automatic test_adtx_conflict();
  skh_space space;
  bit [63:0] va;
  bit [47:0] pte;
  bit [63:0] start;
  skh_ctx_t c;
  skh_lookup item;
  bit [1:0] status;
  int events;
  int core;
  bit [47:0] line;
  bit [63:0] value;
  space = new_space(ATP_SV39);
  c = adtx_ctx(space);
  core = 3 % CORES;

  // Another agent writes a software bit of the PTE
  va = 64'h0000_0000_4000_0000;
  pte = adtx_page(space, va);
  start = mem.read64(pte);
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  adtx_tx_lookup(core, c, va, SKH_ACC_LOAD, pte, "load, PTE then written", item);
  adtx_poke(pte, start | PTE_RSW_LOW);
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_ABORTED, "END after the PTE was written");
  expect_abort(core, events, ABR_AD_CONFLICT, "PTE written between the walk and END");
  if (tx_cores[core].last_retry !== 1'b1) fail("A/D-conflict abort without the retry hint");
  wait_cycles(300);
  if (mem.read64(pte) != (start | PTE_RSW_LOW)) fail("PTE written by another agent was changed");

  // A plain walk of another core sets A first, and D never reaches memory
  va += 64'h8000;
  pte = adtx_page(space, va);
  start = mem.read64(pte);
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  adtx_tx_lookup(core, c, va, SKH_ACC_STORE, pte, "store, then a plain load elsewhere", item);
  adtx_plain_lookup((core + 1) % CORES, c, va + 64'h8, SKH_ACC_LOAD, int'(FLT_NONE),
                    "plain load between the walk and END");
  adtx_wait_pte(pte, start | 64'(PF_A), "plain load");
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_ABORTED, "END after a plain walk set A");
  expect_abort(core, events, ABR_AD_CONFLICT, "A set by a plain walk between the walk and END");
  wait_cycles(300);
  if (mem.read64(pte) != (start | 64'(PF_A))) fail("D of an aborted transaction reached memory");
  if (adtx_changes[pte[47:3]] != 1) fail("PTE changed more than once");

  // Load, PTE written, then a store of the same page: the store's walk reads
  // another value and its merge aborts before END
  va += 64'h8000;
  pte = adtx_page(space, va);
  start = mem.read64(pte);
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  adtx_tx_lookup(core, c, va, SKH_ACC_LOAD, pte, "load before the PTE is written", item);
  adtx_poke(pte, start | PTE_RSW_LOW);
  item = adtx_post(core, c, va + 64'h10, SKH_ACC_STORE, 1'b1, "store after the PTE was written");
  item.want_fault = -1;
  sd_wait_lookup(item);
  adtx_wait_event(core, events, "a merge with another value read");
  expect_abort(core, events, ABR_AD_CONFLICT, "merge with another value read");
  if (!item.aborted) fail("the lookup whose merge aborted was not answered aborted");
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_NOT_IN_TX, "END after the merge abort");
  wait_cycles(300);
  if (mem.read64(pte) != (start | PTE_RSW_LOW)) fail("PTE of the aborted merge was changed");

  // A conflict on a read line while END waits for the logged PTE's line. The
  // line's ReadUnique is then orphaned, and nothing of it may land.
  va += 64'h8000;
  pte = adtx_page(space, va);
  line = tx_area(1);
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  tx_cores[core].load(line, 3, value);
  adtx_tx_lookup(core, c, va, SKH_ACC_STORE, pte, "store, conflict while END applies", item);
  home.hold_lines[pte[47:6]] = 1'b1;
  fork
    tx_cores[core].end_tx(status);
    begin
      longint unsigned waited;
      waited = 0;
      while (adtx_uniques(pte, core, 0) == 0 && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 3000) fail("END never asked for the line of the logged PTE");
      tx_cores[(core + 1) % CORES].plain_store(line, 64'hc0ff_ee00_0000_0001);
      adtx_wait_event(core, events, "a conflict while END applies");
      home.hold_lines.delete(pte[47:6]);
    end
  join
  expect_status(core, status, TXST_ABORTED, "END with a conflict while it applies");
  expect_abort(core, events, ABR_CONFLICT, "conflict while END applies");

  // The next transaction of the core commits, and the PTE stays clean
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  tx_cores[core].store(line + 8, 3, random_word());
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, "END after the orphaned PTE line");
  expect_no_abort(core, events, "transaction after the orphaned PTE line");
  wait_cycles(300);
  adtx_expect_unchanged(pte, "PTE line orphaned by the abort");
  drain_and_compare();
  min_checks = 4;
endtask

// Lines of deferred updates count toward the 32 of the write set
task automatic test_adtx_write_capacity();
  skh_space space;
  bit [63:0] va;
  bit [47:0] pte;
  bit [63:0] start;
  bit [47:0] base;
  skh_ctx_t c;
  skh_lookup item;
  bit [1:0] status;
  int events;
  int core;
  longint unsigned end_cycle;
  space = new_space(ATP_SV39);
  c = adtx_ctx(space);
  core = 4 % CORES;
  base = tx_area(32);

  for (int lines = 31; lines <= 32; lines++) begin
    va = 64'h0000_0000_5000_0000 + 64'(lines) * 64'h8000;
    pte = adtx_page(space, va);
    start = mem.read64(pte);
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    adtx_tx_lookup(core, c, va, SKH_ACC_LOAD, pte, "load beside the data lines", item);
    for (int i = 0; i < lines; i++) void'(tx_cores[core].post(1'b1, base + 48'(i * 64 + 8), 3,
                                                              random_word()));
    tx_cores[core].wait_accesses();
    if (lines == 32) tx_model.allow_abort(core, ABR_WRITE_CAP);
    tx_cores[core].end_tx(status);
    end_cycle = tx_cores[core].op_accept_cycle;
    if (lines == 31) begin
      expect_status(core, status, TXST_OK, "END with 31 data lines and one update");
      expect_no_abort(core, events, "31 data lines and one update");
      adtx_wait_pte(pte, start | 64'(PF_A), "update beside 31 data lines");
      adtx_expect_deferred(core, pte, start | 64'(PF_A), end_cycle, "update beside 31 lines");
    end else begin
      expect_status(core, status, TXST_ABORTED, "END with 32 data lines and one update");
      expect_abort(core, events, ABR_WRITE_CAP, "32 data lines and one update");
      if (tx_cores[core].last_retry !== 1'b0) fail("write-capacity abort with the retry hint");
      wait_cycles(300);
      adtx_expect_unchanged(pte, "update beside 32 data lines");
    end
  end
  drain_and_compare();
  min_checks = 2;
endtask

// An abort while a transactional walk waits for its leaf, and a new
// transaction at once. The dead walk never logs, fills or merges.
task automatic test_adtx_dead_walk();
  skh_space space;
  skh_ctx_t c;
  bit [47:0] data;
  int core;
  int checks;
  space = new_space(ATP_SV39);
  c = adtx_ctx(space);
  core = 5 % CORES;
  data = tx_area(3);
  checks = 0;
  for (int round = 0; round < 3; round++) begin
    bit [63:0] va;
    bit [47:0] pte;
    bit [63:0] start;
    bit [63:0] fresh_va[8];
    bit [47:0] fresh_pte[8];
    skh_lookup dead;
    skh_lookup item;
    bit [1:0] status;
    int events;
    longint unsigned waited;
    longint unsigned end_cycle;
    string what;
    what = $sformatf("round %0d", round);
    va = 64'h0000_0000_6000_0000 + 64'(round) * 64'h10_0000;
    pte = adtx_page(space, va);
    start = mem.read64(pte);
    for (int i = 0; i < 8; i++) begin
      fresh_va[i]  = va + 64'h8000 + 64'(i) * 64'h8000;
      fresh_pte[i] = adtx_page(space, fresh_va[i]);
    end

    // The walk waits at the home for its leaf
    home.hold_lines[pte[47:6]] = 1'b1;
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_model.ad_lookup(core, pte, cycle, round == 2);
    dead = adtx_post(core, c, va + 64'h8, round == 2 ? SKH_ACC_STORE : SKH_ACC_LOAD, 1'b1,
                     "walk cut by ABORT");
    dead.want_fault = -1;
    waited = 0;
    while (!(home.line_queue.exists(pte[47:6]) && home.line_queue[pte[47:6]].size() > 0) &&
           waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 3000) fail($sformatf("%s: the walk never read its leaf", what));
    tx_cores[core].abort_tx(8'h24);
    expect_abort(core, events, ABR_EXPLICIT, "ABORT during a walk");

    // Its lookup belongs to the aborted transaction and must be answered aborted
    dead.tx_alive = 1'b0;
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(data + 48'(round * 64), 3, random_word());
    if (round == 1) begin
      item = adtx_post(core, c, va + 64'h10, SKH_ACC_LOAD, 1'b1, "same page, new transaction");
      tx_model.ad_lookup(core, pte, cycle, 1'b0);
      wait_cycles(40);
    end
    if (round == 2) begin
      for (int i = 0; i < 8; i++) begin
        adtx_tx_lookup(core, c, fresh_va[i], SKH_ACC_LOAD, fresh_pte[i], "fills the new log",
                       item);
      end
      checks += 8;
    end
    home.hold_lines.delete(pte[47:6]);
    sd_wait_lookup(dead);
    if (!dead.aborted) fail($sformatf("%s: the dead walk's lookup was answered with a translation", what));
    if (round == 1) begin
      sd_wait_lookup(item);
      checks++;
      if (item.aborted || item.fault != FLT_NONE) begin
        fail($sformatf("%s: the new transaction's lookup of the page was not translated", what));
      end
    end
    wait_cycles(100);
    tx_cores[core].end_tx(status);
    end_cycle = tx_cores[core].op_accept_cycle;
    expect_status(core, status, TXST_OK, {what, ": END of the new transaction"});
    expect_no_abort(core, events, {what, ": new transaction"});
    wait_cycles(300);
    if (round == 1) begin
      adtx_wait_pte(pte, start | 64'(PF_A), what);
      adtx_expect_deferred(core, pte, start | 64'(PF_A), end_cycle, {what, ", new lookup"});
    end else begin
      adtx_expect_unchanged(pte, {what, ", page of the dead walk"});
    end
    if (round == 2) begin
      for (int i = 0; i < 8; i++) begin
        adtx_wait_pte(fresh_pte[i], adtx_start[fresh_pte[i][47:3]] | 64'(PF_A), what);
      end
    end
  end

  // ABORT swept over the walk's log request: the leaf read is let go and the
  // core aborts 0 to 23 cycles later, then begins again at once
  home.rsp_gap_percent = 0;
  for (int offset = 0; offset < 24; offset++) begin
    bit [63:0] va;
    bit [47:0] pte;
    skh_lookup dead;
    bit [1:0] status;
    int events;
    longint unsigned waited;
    longint unsigned begin_cycle;
    string what;
    what = $sformatf("ABORT %0d cycles after the leaf read", offset);
    va = 64'h0000_0000_6800_0000 + 64'(offset) * 64'h8000;
    pte = adtx_page(space, va);
    home.hold_lines[pte[47:6]] = 1'b1;
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_model.ad_lookup(core, pte, cycle, 1'b1);
    dead = adtx_post(core, c, va + 64'h8, SKH_ACC_STORE, 1'b1, what);
    dead.want_fault = -1;
    waited = 0;
    while (!(home.line_queue.exists(pte[47:6]) && home.line_queue[pte[47:6]].size() > 0) &&
           waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 3000) fail($sformatf("%s: the walk never read its leaf", what));
    home.hold_lines.delete(pte[47:6]);
    wait_cycles(offset);
    tx_cores[core].abort_tx(8'h26);
    expect_abort(core, events, ABR_EXPLICIT, what);
    if (!dead.answered) dead.tx_alive = 1'b0;

    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    begin_cycle = cycle;
    tx_cores[core].store(data + 48'(offset % 3 * 64 + 8), 3, random_word());
    sd_wait_lookup(dead);
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_OK, {what, ": END of the next transaction"});
    expect_no_abort(core, events, {what, ": next transaction"});
    wait_cycles(300);
    adtx_expect_unchanged(pte, what);
    if (adtx_uniques(pte, core, begin_cycle) != 0) begin
      fail($sformatf("%s: the next transaction took the line of the aborted update", what));
    end
  end
  home.rsp_gap_percent = 20;
  drain_and_compare();
  min_checks = checks;
endtask

// G-stage leaf of a guest page, 0 when there is none
function automatic bit [47:0] adtx_gstage_leaf(skh_guest guest, bit [63:0] gpa);
  for (int level = guest.levels - 1; level >= 0; level--) begin
    bit [47:0] addr;
    bit [63:0] entry;
    addr = guest.pt.pte_addr(guest.root, guest.levels, 1'b1, gpa, level);
    if (addr == '1) return '0;
    entry = mem.read64(addr);
    if (entry[PTE_R] || entry[PTE_X]) return addr;
  end
  return '0;
endfunction

// A VS-stage update is a store to the guest page holding the PTE: it logs
// that page's G-stage D, and faults when the G-stage leaf is read-only
task automatic test_adtx_vs_stage();
  string names[4] = '{"commit", "commit of a store", "abort", "read-only table page"};
  int checks;
  checks = 0;
  foreach (names[variant]) begin
    skh_guest guest;
    skh_space space;
    skh_ctx_t c;
    skh_lookup item;
    bit [63:0] va;
    bit [63:0] gpa;
    bit [47:0] vs_leaf;
    bit [47:0] g_table;
    bit [47:0] g_data;
    bit [63:0] vs_start;
    bit [63:0] g_table_start;
    bit [63:0] g_data_start;
    bit [1:0] status;
    int core;
    int events;
    longint unsigned end_cycle;

    guest = new_guest(ATP_SV39, 14'h2a0 + 14'(variant));
    space = new_space(ATP_SV39);
    va = 64'h0000_0000_7000_0000;
    gpa = guest_gpa(12);
    space.map(va, 44'(gpa >> 12), 12, PF_RWX_CLEAN);
    guest.map(gpa, data_ppn(12), 12, variant == 1 ? PF_RWX_CLEAN | PF_U : PF_RWXAD | PF_U);
    vs_leaf = space.pte_addr(va, 0);
    g_table = adtx_gstage_leaf(guest, 64'(vs_leaf));
    g_data  = adtx_gstage_leaf(guest, gpa);
    if (g_table == '0 || g_data == '0) begin
      fail("no G-stage leaf for the table page or the data page");
      return;
    end
    mem.write64(g_table, mem.read64(g_table) & ~(variant == 3 ? 64'(PF_W | PF_D) : 64'(PF_D)));
    adtx_watch(vs_leaf);
    adtx_watch(g_table);
    adtx_watch(g_data);
    vs_start = mem.read64(vs_leaf);
    g_table_start = mem.read64(g_table);
    g_data_start = mem.read64(g_data);
    c = guest.ctx(space);
    c.adue = 1'b1;
    c.hadue = 1'b1;
    core = (6 + variant) % CORES;

    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_model.ad_lookup(core, g_table, cycle, 1'b1);
    tx_model.ad_lookup(core, g_data, cycle, variant == 1);
    if (variant == 3) begin
      item = adtx_post(core, c, va + 64'h18, SKH_ACC_LOAD, 1'b1, names[variant]);
      item.want_fault = int'(FLT_GUEST_PAGE);
      sd_wait_lookup(item);
      checks++;
      if (item.fault != FLT_GUEST_PAGE || item.gpa != 50'(vs_leaf)) begin
        fail($sformatf(
             "A of a VS-stage PTE in a read-only guest page answered %s fault, gpa %h, the test wants a guest-page fault at %h",
             skh_fault_name(
                 item.fault
             ),
             item.gpa,
             vs_leaf
             ));
      end
      tx_cores[core].settle();
      expect_abort(core, events, ABR_FAULT, "guest-page fault of the VS-stage update");
      tx_cores[core].end_tx(status);
    end else begin
      adtx_tx_lookup(core, c, va + 64'h18, variant == 1 ? SKH_ACC_STORE : SKH_ACC_LOAD, vs_leaf,
                     names[variant], item);
      checks++;
      if (variant == 2) begin
        tx_cores[core].abort_tx(8'h25);
        expect_abort(core, events, ABR_EXPLICIT, "ABORT after a VS-stage update");
      end else begin
        tx_cores[core].end_tx(status);
        end_cycle = tx_cores[core].op_accept_cycle;
        expect_status(core, status, TXST_OK, {"END, ", names[variant]});
        expect_no_abort(core, events, names[variant]);
        adtx_wait_pte(g_table, g_table_start | 64'(PF_D), {names[variant], ", G-stage D"});
        adtx_expect_deferred(core, g_table, g_table_start | 64'(PF_D), end_cycle,
                             {names[variant], ", G-stage D of the table page"});
        if (variant == 1) begin
          adtx_wait_pte(vs_leaf, vs_start | 64'(PF_A | PF_D), names[variant]);
          adtx_expect_deferred(core, vs_leaf, vs_start | 64'(PF_A | PF_D), end_cycle,
                               {names[variant], ", VS-stage leaf"});
          adtx_wait_pte(g_data, g_data_start | 64'(PF_A | PF_D), names[variant]);
          adtx_expect_deferred(core, g_data, g_data_start | 64'(PF_A | PF_D), end_cycle,
                               {names[variant], ", G-stage leaf of the data"});
        end else begin
          adtx_wait_pte(vs_leaf, vs_start | 64'(PF_A), names[variant]);
          adtx_expect_deferred(core, vs_leaf, vs_start | 64'(PF_A), end_cycle,
                               {names[variant], ", VS-stage leaf"});
          adtx_expect_unchanged(g_data, {names[variant], ", G-stage leaf of the data"});
        end
      end
    end
    if (variant >= 2) begin
      wait_cycles(300);
      adtx_expect_unchanged(vs_leaf, {names[variant], ", VS-stage leaf"});
      adtx_expect_unchanged(g_table, {names[variant], ", G-stage leaf of the table page"});
      adtx_expect_unchanged(g_data, {names[variant], ", G-stage leaf of the data"});
    end
  end
  drain_and_compare();
  min_checks = checks;
endtask

// Reset while a transactional walk waits and while END applies the log:
// nothing reaches memory, and the block then works as before
task automatic test_adtx_reset();
  skh_space space;
  bit [63:0] vas[3];
  bit [47:0] ptes[3];
  bit [63:0] starts[3];
  bit [47:0] data;
  bit [63:0] data_word;
  skh_ctx_t c;
  skh_lookup item;
  bit [1:0] status;
  int core;
  int events;
  longint unsigned waited;
  longint unsigned end_cycle;
  space = new_space(ATP_SV39);
  c = adtx_ctx(space);
  core = 1;
  data = tx_area(1);
  data_word = tx_model.gold_word(data);
  for (int i = 0; i < 3; i++) begin
    vas[i]  = 64'h0000_0000_0800_0000 + 64'(i) * 64'h8000;
    ptes[i] = adtx_page(space, vas[i]);
    starts[i] = mem.read64(ptes[i]);
  end

  // Reset while the walk of a transactional lookup waits for its leaf
  home.hold_lines[ptes[2][47:6]] = 1'b1;
  tx_cores[core].begin_tx();
  tx_model.ad_lookup(core, ptes[2], cycle, 1'b1);
  item = adtx_post(core, c, vas[2], SKH_ACC_STORE, 1'b1, "walk cut by reset");
  waited = 0;
  while (!(home.line_queue.exists(ptes[2][47:6]) && home.line_queue[ptes[2][47:6]].size() > 0) &&
         waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 3000) fail("the walk never read its leaf");
  pulse_reset(3);
  home.hold_lines.delete(ptes[2][47:6]);
  wait_cycles(300);
  adtx_expect_unchanged(ptes[2], "walk cut by reset");

  // Reset while END waits for the ReadUnique of a PTE line
  tx_cores[core].begin_tx();
  adtx_tx_lookup(core, c, vas[0], SKH_ACC_STORE, ptes[0], "store, reset at END", item);
  adtx_tx_lookup(core, c, vas[1], SKH_ACC_LOAD, ptes[1], "load, reset at END", item);
  tx_cores[core].store(data, 3, random_word());
  home.hold_lines[ptes[0][47:6]] = 1'b1;
  fork
    tx_cores[core].end_tx(status);
    begin
      waited = 0;
      while (adtx_uniques(ptes[0], core, 0) == 0 && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 3000) fail("END never asked for the line of the logged PTE");
      wait_cycles(5);
      pulse_reset(3);
    end
  join
  home.hold_lines.delete(ptes[0][47:6]);
  wait_cycles(300);
  adtx_expect_unchanged(ptes[0], "update cut by reset at END");
  adtx_expect_unchanged(ptes[1], "update cut by reset at END");
  expect_word((core + 1) % CORES, data, data_word, "store of the transaction cut by reset");

  // The same updates after reset
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  for (int i = 0; i < 3; i++) begin
    adtx_tx_lookup(core, c, vas[i] + 64'h8, i == 1 ? SKH_ACC_LOAD : SKH_ACC_STORE, ptes[i],
                   "after reset", item);
  end
  tx_cores[core].end_tx(status);
  end_cycle = tx_cores[core].op_accept_cycle;
  expect_status(core, status, TXST_OK, "END after reset");
  expect_no_abort(core, events, "updates after reset");
  for (int i = 0; i < 3; i++) begin
    bit [63:0] want;
    want = starts[i] | 64'(PF_A) | (i == 1 ? 64'h0 : 64'(PF_D));
    adtx_wait_pte(ptes[i], want, "update after reset");
    adtx_expect_deferred(core, ptes[i], want, end_cycle, "update after reset");
  end
  drain_and_compare();
  min_checks = 5;
endtask

// Random transactions with ADUE set over clean pages, beside plain lookups of
// the same pages. A PTE ends with A when a plain lookup or a committed
// transaction used it, and D when a store did, and with nothing else.
skh_space adtx_spaces[$];
skh_ctx_t adtx_space_ctx[$];
bit [63:0] adtx_va[$];
bit [47:0] adtx_pte[$];
int adtx_space_of[$];
bit adtx_want_a[$];
bit adtx_want_d[$];
bit [47:0] adtx_data[MAX_CORES];

task automatic adtx_random_tx(int core);
  bit [1:0] status;
  bit [2:0] depth;
  skh_lookup items[$];
  int pages[$];
  bit seen[int];
  int lookups;
  int space;
  tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
  if (status != TXST_OK) return;
  space = $urandom_range(adtx_spaces.size() - 1);
  lookups = $urandom_range(1, 10);
  for (int i = 0; i < lookups; i++) begin
    int page;
    skh_acc_e acc;
    skh_lookup item;
    do page = $urandom_range(adtx_va.size() - 1); while (adtx_space_of[page] != space);
    acc = chance(40) ? SKH_ACC_STORE : chance(25) ? SKH_ACC_FETCH : SKH_ACC_LOAD;
    if (!seen.exists(page)) begin
      seen[page] = 1'b1;
      if (seen.num() > ADLOG_ENTRIES) tx_model.allow_abort(core, ABR_ADLOG_CAP);
    end
    tx_model.ad_lookup(core, adtx_pte[page], cycle, acc == SKH_ACC_STORE);
    item = adtx_post(core, adtx_space_ctx[space], adtx_va[page] | 64'($urandom_range(511) * 8), acc,
                     1'b1, "random transactional lookup");
    item.want_fault = -1;
    items.push_back(item);
    pages.push_back(page);
    if (chance(30)) begin
      void'(tx_cores[core].post(chance(50), adtx_data[core] + 48'($urandom_range(3) * 64 +
                                                                 $urandom_range(7) * 8), 3,
                                random_word()));
    end
  end
  foreach (items[i]) sd_wait_lookup(items[i]);
  tx_cores[core].wait_accesses();
  if (chance(10)) begin
    tx_cores[core].txop(TXOP_ABORT, 8'h30, status, depth);
    return;
  end
  tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
  if (status != TXST_OK) return;
  foreach (items[i]) begin
    if (items[i].aborted || items[i].fault != FLT_NONE) begin
      fail($sformatf("transaction committed with a lookup answered %s%s: %s", skh_fault_name(
                     items[i].fault), items[i].aborted ? " and aborted" : "", items[i].describe()));
      continue;
    end
    adtx_want_a[pages[i]] = 1'b1;
    if (items[i].acc == SKH_ACC_STORE) adtx_want_d[pages[i]] = 1'b1;
  end
endtask

task automatic adtx_random_plain(int core);
  skh_lookup items[$];
  int pages[$];
  int lookups;
  lookups = $urandom_range(1, 6);
  for (int i = 0; i < lookups; i++) begin
    int page;
    skh_acc_e acc;
    page = $urandom_range(adtx_va.size() - 1);
    acc = chance(40) ? SKH_ACC_STORE : chance(25) ? SKH_ACC_FETCH : SKH_ACC_LOAD;
    items.push_back(adtx_post(core, adtx_space_ctx[adtx_space_of[page]],
                              adtx_va[page] | 64'($urandom_range(511) * 8), acc, 1'b0,
                              "random plain lookup"));
    items[$].want_fault = int'(FLT_NONE);
    pages.push_back(page);
  end
  foreach (items[i]) begin
    sd_wait_lookup(items[i]);
    if (items[i].fault != FLT_NONE) continue;
    adtx_want_a[pages[i]] = 1'b1;
    if (items[i].acc == SKH_ACC_STORE) adtx_want_d[pages[i]] = 1'b1;
  end
endtask

task automatic test_adtx_random();
  int sections;
  int done_cores;
  int commits;
  int ad_aborts;
  skh_guest guest;
  if (!$value$plusargs("SECTIONS=%d", sections)) sections = 30;
  tx_model.strict = 1'b0;
  home.latency = $urandom_range(20, 40);
  home.rsp_gap_percent = $urandom_range(0, 30);

  // An Sv39 and an Sv48 space and an Sv39 guest over Sv39x4, each with pages
  // that share PTE lines and pages alone in theirs
  adtx_spaces.push_back(new_space(ATP_SV39));
  adtx_spaces.push_back(new_space(ATP_SV48));
  adtx_spaces.push_back(new_space(ATP_SV39));
  guest = new_guest(ATP_SV39, 14'h3c1);
  foreach (adtx_spaces[s]) begin
    skh_ctx_t c;
    c = s == 2 ? guest.ctx(adtx_spaces[s]) : adtx_spaces[s].ctx();
    c.adue = 1'b1;
    c.hadue = 1'b1;
    adtx_space_ctx.push_back(c);
    for (int i = 0; i < 14; i++) begin
      bit [63:0] va;
      bit [7:0] flags;
      va = 64'h0000_0000_0a00_0000 + (i < 6 ? 64'(i) * 64'h1000 : 64'(i) * 64'h8000);
      flags = chance(70) ? PF_RWX_CLEAN : chance(50) ? PF_RWX_CLEAN | PF_A : PF_RWXAD;
      if (s == 2) begin
        bit [63:0] gpa;
        gpa = guest_gpa(12);
        adtx_spaces[s].map(va, 44'(gpa >> 12), 12, flags);
        guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
      end else begin
        adtx_spaces[s].map(va, data_ppn(12), 12, flags);
      end
      adtx_va.push_back(va);
      adtx_pte.push_back(adtx_spaces[s].pte_addr(va, 0));
      adtx_space_of.push_back(s);
      adtx_want_a.push_back(flags[PTE_A]);
      adtx_want_d.push_back(flags[PTE_D]);
      adtx_watch(adtx_pte[$]);
    end
  end
  for (int c = 0; c < CORES; c++) begin
    adtx_data[c] = tx_area(4);
    cores[c].gap_percent = $urandom_range(0, 30);
    tx_cores[c].gap_percent = $urandom_range(0, 30);
  end
  $display("adtx random: %0d cores, %0d sections each, %0d pages, home latency %0d", CORES,
           sections, adtx_va.size(), home.latency);

  done_cores = 0;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        for (int s = 0; s < sections; s++) begin
          if (chance(65)) adtx_random_tx(core);
          else adtx_random_plain(core);
          wait_cycles($urandom_range(0, 40));
        end
        done_cores++;
      end
    join_none
  end
  while (done_cores < CORES) @(posedge clk);
  drain_and_compare();

  foreach (adtx_pte[i]) begin
    bit [63:0] want;
    want = adtx_start[adtx_pte[i][47:3]] | (adtx_want_a[i] ? 64'(PF_A) : 64'h0) |
        (adtx_want_d[i] ? 64'(PF_D) : 64'h0);
    if (mem.read64(adtx_pte[i]) != want) begin
      fail($sformatf(
           "page %0d (va %h, space %0d): PTE %h holds %h, the lookups answered want %h",
           i,
           adtx_va[i],
           adtx_space_of[i],
           adtx_pte[i],
           mem.read64(
               adtx_pte[i]
           ),
           want
           ));
    end
  end
  commits = 0;
  ad_aborts = 0;
  for (int c = 0; c < CORES; c++) begin
    commits += tx_cores[c].commits;
    ad_aborts += tx_cores[c].abort_by_reason[ABR_AD_CONFLICT] +
        tx_cores[c].abort_by_reason[ABR_ADLOG_CAP];
  end
  $display("adtx random: %0d commits, %0d A/D aborts", commits, ad_aborts);
  if (commits == 0) fail("no transaction committed");
  if (adtx_judge.credited.size() == 0) fail("no deferred update reached memory");
  if (home.cas_swapped == 0) fail("no plain walk set A or D");
  min_checks = CORES * sections / 2;
endtask

// A plain lookup of a page whose L1 entry is deferred must miss, walk and set
// the bits in memory itself
task automatic adtx_plain_walk(skh_ctx_t lookup_ctx, bit [63:0] va, skh_acc_e acc, bit [47:0] pte,
                               bit [63:0] want, string what);
  skh_lookup item;
  bit [63:0] leaf;
  bit [47:0] pa;
  int reads;
  int cas;
  leaf = mem.read64(pte);
  pa = {leaf[45:10], va[11:0]};
  reads = adtx_reads[pte[47:6]];
  cas = adtx_cas_seen[pte[47:3]];
  item = adtx_post(0, lookup_ctx, va, acc, 1'b0, what);
  item.want_fault = int'(FLT_NONE);
  item.want_pa_set = 1'b1;
  item.want_pa = pa;
  sd_wait_lookup(item);
  adtx_scan_requests();
  if (item.fault != FLT_NONE || item.aborted || item.paddr != pa) begin
    fail($sformatf(
         "%s: answered %s, pa %h, aborted %0d, the test wants pa %h: %s",
         what,
         skh_fault_name(
             item.fault
         ),
         item.paddr,
         item.aborted,
         pa,
         item.describe()
         ));
  end
  if (item.latency <= 2) begin
    fail($sformatf(
         "%s: answered in %0d cycles, as an L1 hit on the deferred entry", what, item.latency));
  end
  if (adtx_cas_seen[pte[47:3]] != cas + 1) begin
    fail($sformatf(
         "%s: %0d CAS requests for PTE %h before the answer, one wanted",
         what,
         adtx_cas_seen[pte[47:3]] - cas,
         pte
         ));
  end
  if (adtx_reads[pte[47:6]] == reads) fail($sformatf("%s: no walk read of PTE %h", what, pte));
  if (mem.read64(pte) != want) begin
    fail($sformatf(
         "%s: answered while PTE %h holds %h, the test wants %h", what, pte, mem.read64(pte), want
         ));
  end
endtask

// A plain lookup that the L1 must answer from the entry refilled by a plain walk
task automatic adtx_plain_hit(skh_ctx_t lookup_ctx, bit [63:0] va, skh_acc_e acc, bit [47:0] pte,
                              string what);
  skh_lookup item;
  bit [63:0] leaf;
  bit [47:0] pa;
  int reads;
  int cas;
  leaf = mem.read64(pte);
  pa = {leaf[45:10], va[11:0]};
  reads = adtx_reads[pte[47:6]];
  cas = adtx_cas_seen[pte[47:3]];
  item = adtx_post(0, lookup_ctx, va, acc, 1'b0, what);
  item.want_fault = int'(FLT_NONE);
  item.want_pa_set = 1'b1;
  item.want_pa = pa;
  sd_wait_lookup(item);
  wait_cycles(50);
  adtx_scan_requests();
  if (item.fault != FLT_NONE || item.aborted || item.paddr != pa) begin
    fail($sformatf(
         "%s: answered %s, pa %h, aborted %0d, the test wants pa %h: %s",
         what,
         skh_fault_name(
             item.fault
         ),
         item.paddr,
         item.aborted,
         pa,
         item.describe()
         ));
  end
  if (item.latency != 2) begin
    fail($sformatf("%s: answered in %0d cycles, an L1 hit takes 2", what, item.latency));
  end
  if (adtx_reads[pte[47:6]] != reads || adtx_cas_seen[pte[47:3]] != cas) begin
    fail($sformatf(
         "%s: walked again (%0d reads, %0d CAS requests of PTE %h)",
         what,
         adtx_reads[pte[47:6]] - reads,
         adtx_cas_seen[pte[47:3]] - cas,
         pte
         ));
  end
endtask

// Core 0 looks up two clean pages in a transaction, a load on the first and a
// store on the second, and after each makes a plain lookup of the same kind
// and page. The plain walks set A, and A and D, before they are answered, and
// these bits stay after ABORT. The store uses a page of its own because a
// transactional walk that read A set would find the load's log entry made from
// another value and abort with the A/D-conflict reason.
task automatic test_adtx_plain_deferred();
  skh_space space;
  skh_ctx_t c;
  skh_lookup item;
  bit [63:0] load_va;
  bit [63:0] store_va;
  bit [47:0] load_pte;
  bit [47:0] store_pte;
  bit [63:0] load_start;
  bit [63:0] store_start;
  int events;
  int guard_cas;
  int guard_other;

  space = new_space(ATP_SV39);
  load_va = 64'h0000_0000_3000_0000;
  store_va = load_va + 64'h8000;
  load_pte = adtx_page(space, load_va);
  store_pte = adtx_page(space, store_va);
  load_start = mem.read64(load_pte);
  store_start = mem.read64(store_pte);
  c = adtx_ctx(space);
  guard_cas = pte_guard.cas_writes;
  guard_other = pte_guard.other_writes;
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();

  // Load round
  adtx_tx_lookup(0, c, load_va + 64'h10, SKH_ACC_LOAD, load_pte, "transactional load", item);
  wait_cycles(50);
  adtx_scan_requests();
  adtx_expect_unchanged(load_pte, "transactional load");
  if (adtx_cas_seen[load_pte[47:3]] != 0) fail("a transactional load walk sent a CAS");
  adtx_plain_walk(c, load_va + 64'h18, SKH_ACC_LOAD, load_pte, load_start | 64'(PF_A),
                  "plain load over a deferred entry");

  // Store round
  adtx_tx_lookup(0, c, store_va + 64'h20, SKH_ACC_STORE, store_pte, "transactional store", item);
  wait_cycles(50);
  adtx_scan_requests();
  adtx_expect_unchanged(store_pte, "transactional store");
  if (adtx_cas_seen[store_pte[47:3]] != 0) fail("a transactional store walk sent a CAS");
  adtx_plain_walk(c, store_va + 64'h28, SKH_ACC_STORE, store_pte, store_start | 64'(PF_A | PF_D),
                  "plain store over a deferred entry");
  expect_no_abort(0, events, "plain lookups over deferred entries");

  // Abort keeps the plain walks' bits
  tx_cores[0].abort_tx(8'h21);
  expect_abort(0, events, ABR_EXPLICIT, "ABORT after the plain lookups");
  wait_cycles(300);
  adtx_scan_requests();
  if (mem.read64(load_pte) != (load_start | 64'(PF_A))) begin
    fail($sformatf(
         "load page: PTE holds %h after ABORT, the test wants %h",
         mem.read64(
             load_pte
         ),
         load_start | 64'(PF_A)
         ));
  end
  if (mem.read64(store_pte) != (store_start | 64'(PF_A | PF_D))) begin
    fail($sformatf(
         "store page: PTE holds %h after ABORT, the test wants %h",
         mem.read64(
             store_pte
         ),
         store_start | 64'(PF_A | PF_D)
         ));
  end
  if (adtx_changes[load_pte[47:3]] != 1 || adtx_changes[store_pte[47:3]] != 1) begin
    fail($sformatf(
         "PTEs changed %0d and %0d times, once each wanted",
         adtx_changes[load_pte[47:3]],
         adtx_changes[store_pte[47:3]]
         ));
  end
  if (adtx_uniques(load_pte, 0, 0) + adtx_uniques(store_pte, 0, 0) != 0) begin
    fail("the aborted transaction took a PTE line into its write set");
  end
  if (pte_guard.cas_writes != guard_cas + 2 || pte_guard.other_writes != guard_other) begin
    fail($sformatf(
         "PTE guard saw %0d CAS and %0d other writes, two CAS wanted",
         pte_guard.cas_writes - guard_cas,
         pte_guard.other_writes - guard_other
         ));
  end

  // The plain refills survive the abort
  adtx_plain_hit(c, load_va + 64'h30, SKH_ACC_LOAD, load_pte, "plain load after ABORT");
  adtx_plain_hit(c, store_va + 64'h38, SKH_ACC_STORE, store_pte, "plain store after ABORT");

  // Both rounds on one page. The transactional store's walk reads A set where
  // the log holds the clean value, so the transaction aborts with the
  // A/D-conflict reason and only the plain store's CAS sets D.
  begin
    bit [63:0] va;
    bit [47:0] pte;
    bit [63:0] start;
    va = load_va + 64'h1_0000;
    pte = adtx_page(space, va);
    start = mem.read64(pte);
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    adtx_tx_lookup(0, c, va + 64'h10, SKH_ACC_LOAD, pte, "one page, transactional load", item);
    adtx_plain_walk(c, va + 64'h18, SKH_ACC_LOAD, pte, start | 64'(PF_A),
                    "one page, plain load over a deferred entry");
    expect_no_abort(0, events, "one page, plain load");
    tx_model.ad_lookup(0, pte, cycle, 1'b1);
    item = adtx_post(0, c, va + 64'h20, SKH_ACC_STORE, 1'b1, "one page, transactional store");
    sd_wait_lookup(item);
    adtx_wait_event(0, events, "a transactional store over a changed logged PTE");
    expect_abort(0, events, ABR_AD_CONFLICT, "one page, transactional store");
    if (!item.aborted && item.fault != FLT_NONE) begin
      fail($sformatf(
           "one page: transactional store answered %s: %s",
           skh_fault_name(
               item.fault
           ),
           item.describe()
           ));
    end
    wait_cycles(100);
    adtx_scan_requests();
    if (mem.read64(pte) != (start | 64'(PF_A)) || adtx_uniques(pte, 0, 0) != 0) begin
      fail($sformatf(
           "one page: PTE holds %h after the A/D-conflict abort, the test wants %h",
           mem.read64(
               pte
           ),
           start | 64'(PF_A)
           ));
    end
    adtx_plain_walk(c, va + 64'h28, SKH_ACC_STORE, pte, start | 64'(PF_A | PF_D),
                    "one page, plain store");
    adtx_plain_hit(c, va + 64'h30, SKH_ACC_LOAD, pte, "one page, plain load after the abort");
    if (adtx_changes[pte[47:3]] != 2) begin
      fail($sformatf("one page: PTE changed %0d times, twice wanted", adtx_changes[pte[47:3]]));
    end
  end
  if (pte_guard.cas_writes != guard_cas + 4 || pte_guard.other_writes != guard_other) begin
    fail($sformatf(
         "PTE guard saw %0d CAS and %0d other writes in all, four CAS wanted",
         pte_guard.cas_writes - guard_cas,
         pte_guard.other_writes - guard_other
         ));
  end
  drain_and_compare();
  min_checks = 10;
endtask
