// Two-cycle walker allocation, swaps, charged counts and port timing, included in tb_top

// Lookup accepted to the first read of a walk that starts at once, about 16
// cycles by the specified timing, with room for a dropped start
localparam int ALLOC_START_BOUND = 48;

// Cycles between the two counter reads of a walker measurement
localparam int ALLOC_SAMPLE = 96;

// Walker reads and CASes outstanding at the home by core, and how long each
// core has had more lookups out than that
int alloc_out[MAX_CORES];
int alloc_idle_run[MAX_CORES];
bit alloc_monitor_on;
bit [41:0] alloc_held_lines[$];

function automatic bit is_alloc_test(string name);
  case (name)
    "alloc_victim_race", "alloc_swap_at_max", "alloc_swap_at_quota", "alloc_part_rewrite",
        "alloc_swap_keeps_leader", "dtlb_full_rate", "ctx_registered":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_alloc_test(string name);
  tx_setup();
  adtx_setup();
  build_reg_table();
  follow_logging = 1'b1;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  if (name.substr(0, 5) == "alloc_" && CORES != 4) begin
    $fatal(1, "%s is written for four cores, so that a core can hold four miss-queue entries", name);
  end
  case (name)
    "alloc_victim_race": test_alloc_victim_race();
    "alloc_swap_at_max": test_alloc_swap_at_max();
    "alloc_swap_at_quota": test_alloc_swap_at_quota();
    "alloc_part_rewrite": test_alloc_part_rewrite();
    "alloc_swap_keeps_leader": test_alloc_swap_keeps_leader();
    "dtlb_full_rate": test_dtlb_full_rate();
    default: test_ctx_registered();
  endcase
endtask

task automatic alloc_monitor();
  if (alloc_monitor_on) return;
  alloc_monitor_on = 1'b1;
  fork
    forever begin
      @(posedge clk);
      foreach (alloc_out[c]) alloc_out[c] = 0;
      foreach (home.block_txns[id]) begin
        skh_home_txn txn;
        txn = home.block_txns[id];
        if ((txn.op == REQ_READ_ONCE || txn.op == REQ_CAS) && int'(txn.src) < CORES) begin
          alloc_out[int'(txn.src)]++;
        end
      end
      for (int c = 0; c < CORES; c++) begin
        if (cores[c].itlb_out.num() + cores[c].dtlb_out.num() > alloc_out[c]) alloc_idle_run[c]++;
        else alloc_idle_run[c] = 0;
      end
    end
  join_none
endtask

function automatic bit alloc_waiting(int core);
  return alloc_idle_run[core] >= WALKER_IDLE_EVIDENCE;
endfunction

// Held lines
function automatic void alloc_hold(bit [47:0] pa);
  home.hold_lines[pa[47:6]] = 1'b1;
  alloc_held_lines.push_back(pa[47:6]);
endfunction

function automatic void alloc_release(bit [47:0] pa);
  if (home.hold_lines.exists(pa[47:6])) home.hold_lines.delete(pa[47:6]);
endfunction

function automatic void alloc_release_all();
  foreach (alloc_held_lines[i]) begin
    if (home.hold_lines.exists(alloc_held_lines[i])) home.hold_lines.delete(alloc_held_lines[i]);
  end
  alloc_held_lines.delete();
endfunction

// 4 KiB pages eight apart, so that each leaf PTE has a line of its own,
// which the home holds. The home serves the reads of one line one after
// another, so reads of a shared line would drain slowly after the release.
function automatic skh_va_list_t alloc_held_pages(skh_space space, bit [63:0] base, int count,
                                                  bit [7:0] flags = PF_RWXAD);
  skh_va_list_t vas;
  for (int i = 0; i < count; i++) begin
    bit [63:0] va;
    va = base + 64'(i) * 64'h8000;
    space.map(va, data_ppn(12), 12, flags);
    alloc_hold(space.leaf_addr(va));
    vas.push_back(va);
  end
  return vas;
endfunction

function automatic void alloc_post_all(int core, skh_ctx_t lookup_ctx, bit [63:0] vas[$],
                                       string label);
  foreach (vas[i]) begin
    skh_lookup item;
    item = cores[core].lookup(i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, lookup_ctx, vas[i] + 64'h80,
                              SKH_ACC_LOAD);
    item.label = label;
  end
endfunction

// Waits until no core's outstanding walker reads have changed for 200 cycles
task automatic alloc_settle(string what, int bound = 20000);
  int last[MAX_CORES];
  int still;
  longint unsigned start;
  start = cycle;
  still = 0;
  foreach (last[c]) last[c] = alloc_out[c];
  while (still < 200) begin
    bit same;
    @(posedge clk);
    same = 1'b1;
    foreach (last[c]) begin
      if (alloc_out[c] != last[c]) same = 1'b0;
      last[c] = alloc_out[c];
    end
    if (same) still++;
    else still = 0;
    if (cycle - start > longint'(bound)) begin
      fail($sformatf("%s: walker reads still changing after %0d cycles", what, bound));
      return;
    end
  end
endtask

// Walkers held by each core while nothing moves, from the walk-cycle
// counter read twice. A count that is not a whole multiple of the cycles
// between the reads means a walker started or ended meanwhile.
task automatic alloc_held(string what, output int held[MAX_CORES]);
  bit [31:0] first[MAX_CORES];
  longint unsigned start[MAX_CORES];
  for (int c = 0; c < CORES; c++) begin
    start[c] = cycle;
    reg_read(count_offset(c, COUNT_WALK_CYCLES), first[c], "walk cycles");
  end
  wait_cycles(ALLOC_SAMPLE);
  for (int c = 0; c < CORES; c++) begin
    bit [31:0] value;
    longint unsigned span;
    span = cycle - start[c];
    reg_read(count_offset(c, COUNT_WALK_CYCLES), value, "walk cycles");
    value = value - first[c];
    held[c] = int'(longint'(value) / span);
    if (longint'(value) % span != 0) begin
      fail($sformatf("%s: core %0d's walk cycles rose by %0d in %0d cycles, so its walkers changed while measured",
                     what, c, value, span));
    end
  end
  $display("%s: walkers held by core %0d, %0d, %0d, %0d", what, held[0], held[1], held[2], held[3]);
endtask

function automatic void alloc_expect(string what, string who, int seen, int want);
  if (seen != want) fail($sformatf("%s: %s holds %0d walkers, the allocation rules give %0d", what, who, seen, want));
endfunction

// First walker read of a core since log position first, within the start
// bound of a lookup's acceptance
task automatic alloc_expect_start(int core, int first, skh_lookup item, string what);
  longint unsigned start;
  start = cycle;
  while (item.accept_cycle == 0 && cycle - start < 2000) @(posedge clk);
  while (follow_reads(first, core) == 0 && cycle - item.accept_cycle <= ALLOC_START_BOUND) @(posedge clk);
  for (int i = first; i < follow_log.size(); i++) begin
    if (follow_log[i].op != REQ_READ_ONCE || follow_log[i].src != core) continue;
    $display("%s: core %0d's first walker read %0d cycles after its lookup was accepted", what,
             core, follow_log[i].cycle - item.accept_cycle);
    return;
  end
  fail($sformatf("%s: core %0d got no walker within %0d cycles of its lookup", what, core, ALLOC_START_BOUND));
endtask

// Walkers held during the race come from the walk-cycle counters, read
// core by core in turn. Each read returns the events before its setup
// phase, so the difference of two reads of one core is the sum of its
// walkers over the cycles between their setups. A cancelled walk stops
// counting as the swap lands, while its read may stay out at the home for a
// whole home latency, so reads out are no measure of walkers held.

// Cycles from seeing a core wait below its quota until the swaps that it
// forces must be done
localparam int ALLOC_SWAP_GRACE = 32;

// A walker request reaches the home within this many cycles of its issue
localparam int ALLOC_REQUEST_LEAD = 16;

// Rounds of counter reads compared for the maximum, and cycles of evidence
// kept for the quota
localparam int ALLOC_SPANS = 16;
localparam int ALLOC_HISTORY = 1024;

typedef struct packed {
  longint unsigned at;
  bit [MAX_CORES-1:0] pressed;
  bit [MAX_CORES-1:0] stale;
  bit [4*MAX_CORES-1:0] cas;
} alloc_step_t;

typedef struct packed {
  bit [MAX_CORES-1:0][63:0] at;
  bit [MAX_CORES-1:0][31:0] walked;
} alloc_round_t;

typedef struct {
  int core;
  longint unsigned first;
  longint unsigned last;
  bit [31:0] walked;
} alloc_window_t;

bit alloc_stop;
bit alloc_watch_done;
int alloc_quota;
int alloc_maximum;
skh_sd_cmd alloc_commands[$];
int alloc_command_cores[$];
longint unsigned alloc_batch_cut[MAX_CORES];
int alloc_violations;
int alloc_quota_windows;
int alloc_exempt_windows;
int alloc_maximum_windows;
int alloc_press_run[MAX_CORES];
alloc_step_t alloc_steps[$];

// Per-cycle evidence: which cores another core presses by waiting below its
// quota, which cores may have stale walks, and the CASes out by core.
//
// A walk made stale by a command waits for its reads in flight and then
// re-reads its PTEs as one batch, and it cannot be swapped meanwhile. So a
// core may have stale walks while a command of its context is not yet
// acknowledged, while a read of it that reached the home up to
// ALLOC_REQUEST_LEAD cycles after the acknowledge is out, and while a read
// that may belong to such a batch is out.
task automatic alloc_sample();
  foreach (alloc_press_run[d]) alloc_press_run[d] = 0;
  foreach (alloc_batch_cut[c]) alloc_batch_cut[c] = 0;
  alloc_steps.delete();
  while (!alloc_watch_done) begin
    alloc_step_t step;
    @(posedge clk);
    step = '0;
    step.at = cycle;
    for (int d = 0; d < CORES; d++) begin
      if (alloc_waiting(d) && alloc_out[d] < alloc_quota) alloc_press_run[d]++;
      else alloc_press_run[d] = 0;
    end
    foreach (home.block_txns[id]) begin
      skh_home_txn txn;
      txn = home.block_txns[id];
      if (txn.op == REQ_CAS && int'(txn.src) < CORES) step.cas[4*int'(txn.src)+:4] += 4'd1;
    end

    // Stale walks
    begin
      bit open[MAX_CORES];
      longint unsigned cut[MAX_CORES];
      foreach (cut[c]) begin
        open[c] = 1'b0;
        cut[c] = 0;
      end
      foreach (alloc_commands[i]) begin
        int c;
        c = alloc_command_cores[i];
        if (!alloc_commands[i].acked) begin
          open[c] = 1'b1;
        end else if (alloc_commands[i].ack_cycle + ALLOC_REQUEST_LEAD > cut[c]) begin
          cut[c] = alloc_commands[i].ack_cycle + ALLOC_REQUEST_LEAD;
        end
      end
      foreach (home.block_txns[id]) begin
        skh_home_txn txn;
        int c;
        txn = home.block_txns[id];
        c = int'(txn.src);
        if (txn.op != REQ_READ_ONCE || c >= CORES) continue;
        if (open[c] || txn.arrive_cycle <= cut[c]) alloc_batch_cut[c] = cycle + ALLOC_REQUEST_LEAD;
      end
      foreach (home.block_txns[id]) begin
        skh_home_txn txn;
        int c;
        txn = home.block_txns[id];
        c = int'(txn.src);
        if (txn.op == REQ_READ_ONCE && c < CORES && txn.arrive_cycle <= alloc_batch_cut[c]) begin
          step.stale[c] = 1'b1;
        end
      end
      for (int c = 0; c < CORES; c++) if (open[c]) step.stale[c] = 1'b1;
    end

    for (int c = 0; c < CORES; c++) begin
      for (int d = 0; d < CORES; d++) begin
        if (d != c && alloc_press_run[d] >= ALLOC_SWAP_GRACE) step.pressed[c] = 1'b1;
      end
    end
    alloc_steps.push_back(step);
    if (alloc_steps.size() > ALLOC_HISTORY) void'(alloc_steps.pop_front());
  end
endtask

// Core quota over one window. Only a window pressed throughout is checked,
// with two cycles of slack for where the counter's cycles fall. A walk that
// waits on its CAS cannot be swapped, so every CAS of the core out near the
// window adds one walker to the quota. A core that may have had a stale walk
// up to the swap grace before the window is not checked, because the
// allocator picks the youngest walk beyond the quota as the victim and
// drops the swap while that walk is stale.
function automatic void alloc_check_quota(alloc_window_t window);
  bit pressed;
  bit stale;
  int protect;
  longint unsigned span;
  if (alloc_steps.size() == 0 || alloc_steps[0].at + ALLOC_SWAP_GRACE + 2 > window.first) return;
  pressed = 1'b1;
  stale = 1'b0;
  protect = 0;
  foreach (alloc_steps[i]) begin
    longint unsigned at;
    at = alloc_steps[i].at;
    if (at + 2 >= window.first && at < window.last + 2) begin
      if (!alloc_steps[i].pressed[window.core]) pressed = 1'b0;
    end
    if (at + ALLOC_SWAP_GRACE + 2 >= window.first && at < window.last + 2) begin
      if (alloc_steps[i].stale[window.core]) stale = 1'b1;
    end
    if (at + ALLOC_SWAP_GRACE + 2 >= window.first && at < window.last + ALLOC_REQUEST_LEAD + 2) begin
      int cas;
      cas = int'(alloc_steps[i].cas[4*window.core+:4]);
      if (cas > protect) protect = cas;
    end
  end
  if (!pressed) return;
  if (stale) begin
    alloc_exempt_windows++;
    return;
  end
  span = window.last - window.first;
  alloc_quota_windows++;
  if (longint'(window.walked) > longint'(alloc_quota + protect) * longint'(span)) begin
    alloc_violations++;
    fail($sformatf("core %0d held %0d walker-cycles in the %0d cycles from %0d while another core waited, above its quota of %0d with %0d CAS walks",
                   window.core, window.walked, span, window.first, alloc_quota, protect));
  end
endfunction

// Partition maximum between two rounds of reads. The cores' windows all
// lie between the first read of one round and the last of the other.
function automatic void alloc_check_maximum(alloc_round_t first, alloc_round_t last);
  longint unsigned span;
  longint walked;
  span = last.at[CORES-1] - first.at[0];
  walked = 0;
  for (int c = 0; c < CORES; c++) walked += longint'(last.walked[c] - first.walked[c]);
  alloc_maximum_windows++;
  if (walked > longint'(alloc_maximum) * longint'(span)) begin
    alloc_violations++;
    fail($sformatf("the partition held %0d walker-cycles in the %0d cycles from %0d, above its maximum of %0d",
                   walked, span, first.at[0], alloc_maximum));
  end
endfunction

// Reads its settings from module variables, since it runs forked
task automatic alloc_watch();
  alloc_round_t rounds[$];
  alloc_window_t pending[$];
  alloc_watch_done = 1'b0;
  alloc_violations = 0;
  alloc_quota_windows = 0;
  alloc_exempt_windows = 0;
  alloc_maximum_windows = 0;
  fork
    alloc_sample();
  join_none
  while (!alloc_stop) begin
    alloc_round_t now;
    for (int c = 0; c < CORES; c++) begin
      bit [31:0] value;
      while (apb_busy) @(posedge clk);
      now.at[c] = cycle;
      reg_read(count_offset(c, COUNT_WALK_CYCLES), value, "walk cycles");
      now.walked[c] = value;
    end
    if (rounds.size() != 0) begin
      for (int c = 0; c < CORES; c++) begin
        pending.push_back('{c, rounds[$].at[c], now.at[c], now.walked[c] - rounds[$].walked[c]});
      end
    end
    foreach (rounds[i]) alloc_check_maximum(rounds[i], now);
    rounds.push_back(now);
    if (rounds.size() > ALLOC_SPANS) void'(rounds.pop_front());
    while (pending.size() != 0 && alloc_steps.size() != 0
           && pending[0].last + ALLOC_REQUEST_LEAD + 2 < alloc_steps[$].at) begin
      alloc_check_quota(pending.pop_front());
    end
  end

  // Windows still waiting for their CAS evidence
  wait_cycles(ALLOC_REQUEST_LEAD + 4);
  foreach (pending[i]) alloc_check_quota(pending[i]);
  alloc_watch_done = 1'b1;
endtask

// Core v floods alone and holds walkers beyond its quota, and the
// other cores' misses then take them by swaps while v's walks end, go stale
// under shootdowns of their pages, or send CASes of clean pages, at random
// offsets. Every answer is checked, and quotas and the maximum are watched.
// Afterwards a swap probe for each core shows that the counts came back to
// the truth: core j floods alone and must hold exactly the maximum, core
// k's misses must take two of them by swaps at once, and a third core's
// misses must then get none.
typedef struct {
  int at;
  int core;
  bit shootdown;
} alloc_event_t;

task automatic test_alloc_victim_race();
  localparam int MAXIMUM = 4;
  skh_space spaces[MAX_CORES];
  skh_ctx_t contexts[MAX_CORES];
  int rounds;
  int swept;
  int next_page[MAX_CORES];
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
  ample_credits();
  alloc_monitor();
  reg_write(reg_offset("PART_QUOTA", 0), part_quota_value(8, MAXIMUM), "host maximum");
  for (int c = 0; c < CORES; c++) begin
    spaces[c] = new_space(ATP_SV39);
    contexts[c] = with_adue(spaces[c].ctx(), 1'b1, 1'b0);
    next_page[c] = 0;
  end
  alloc_quota = int'(DEF_CORE_QUOTA);
  alloc_maximum = MAXIMUM;
  alloc_stop = 1'b0;
  fork
    alloc_watch();
  join_none

  swept = 0;
  for (int round = 0; round < rounds; round++) begin
    int victim;
    int delay;
    int horizon;
    bit [63:0] victim_vas[$];
    alloc_event_t events[$];
    home.latency = $urandom_range(20, 160);
    home.rsp_gap_percent = $urandom_range(0, 30);
    victim = round % CORES;

    // Victim's walks: clean pages need a CAS, the others do not
    for (int i = 0; i < 6; i++) begin
      bit [63:0] va;
      skh_lookup item;
      bit clean;
      va = 64'h0000_0000_4000_0000 + 64'(next_page[victim]) * 64'h1000;
      next_page[victim]++;
      clean = chance(50);
      spaces[victim].map(va, data_ppn(12), 12, clean ? PF_RWX_CLEAN : PF_RWXAD);
      victim_vas.push_back(va);
      item = cores[victim].lookup(i % 3 == 0 ? LANE_ITLB : i % 3 == 1 ? LANE_DTLB0 : LANE_DTLB1,
                                  contexts[victim], va + 64'h10,
                                  i % 3 == 0 ? SKH_ACC_FETCH : chance(40) ? SKH_ACC_STORE : SKH_ACC_LOAD);
      item.label = "victim";
    end

    // Misses of the others and shootdowns of the victim's pages, at random
    // offsets around the time its walks run
    delay = $urandom_range(0, 3 * home.latency);
    horizon = delay + 6 * home.latency;
    for (int c = 0; c < CORES; c++) begin
      if (c == victim) continue;
      for (int n = $urandom_range(1, 4); n > 0; n--) events.push_back('{$urandom_range(delay, horizon), c, 1'b0});
    end
    for (int n = $urandom_range(0, 3); n > 0; n--) events.push_back('{$urandom_range(delay, horizon), victim, 1'b1});
    events.sort() with (item.at);
    for (int t = 0; events.size() != 0; t++) begin
      while (events.size() != 0 && events[0].at <= t) begin
        alloc_event_t event_now;
        event_now = events.pop_front();
        if (!event_now.shootdown) begin
          bit [63:0] va;
          skh_lookup item;
          int c;
          c = event_now.core;
          va = 64'h0000_0000_4000_0000 + 64'(next_page[c]) * 64'h1000;
          next_page[c]++;
          spaces[c].map(va, data_ppn(12), 12, chance(30) ? PF_RWX_CLEAN : PF_RWXAD);
          item = cores[c].lookup(data_lane(), contexts[c], va + 64'h20, SKH_ACC_LOAD);
          item.label = "newcomer";
        end else begin
          bit [63:0] va;
          va = victim_vas[$urandom_range(victim_vas.size() - 1)];
          alloc_commands.push_back(sd_cover((victim + 1 + $urandom_range(CORES - 2)) % CORES,
                                            SDT_ADDR_ASID, contexts[victim], va, null,
                                            "stale victim"));
          alloc_command_cores.push_back(victim);
          swept++;
        end
      end
      @(posedge clk);
    end
    wait_all_idle(40000);
  end
  alloc_stop = 1'b1;
  wait (alloc_watch_done);
  home.latency = 60;
  home.rsp_gap_percent = 0;
  $display("victim race: %0d rounds, %0d shootdowns of victim pages, %0d CASes, %0d quota or maximum violations",
           rounds, swept, home.cas_seen, alloc_violations);
  $display("victim race: quota checked in %0d windows (%0d more skipped for stale walks), maximum in %0d",
           alloc_quota_windows, alloc_exempt_windows, alloc_maximum_windows);
  if (home.cas_seen == 0) fail("no victim walk sent a CAS");
  if (swept == 0) fail("no victim walk was shot down");
  if (alloc_quota_windows == 0) fail("no window had a core waiting below its quota, so the quota was not checked");
  if (alloc_maximum_windows == 0) fail("the walk-cycle counters were never read, so the maximum was not checked");

  // Swap probes
  for (int k = 0; k < CORES; k++) begin
    int j;
    int m;
    int held[MAX_CORES];
    int first;
    skh_lookup item;
    bit [63:0] vas[$];
    string what;
    j = (k + 1) % CORES;
    what = $sformatf("probe of core %0d", k);
    vas = alloc_held_pages(spaces[j], 64'h0000_0000_6000_0000 + 64'(k) * 64'h20_0000, 4);
    alloc_post_all(j, contexts[j], vas, what);
    alloc_settle(what);
    alloc_held({what, ", owner alone"}, held);
    for (int c = 0; c < CORES; c++) alloc_expect(what, $sformatf("core %0d", c), held[c], c == j ? MAXIMUM : 0);
    vas = alloc_held_pages(spaces[k], 64'h0000_0000_7000_0000 + 64'(k) * 64'h20_0000, 4);
    first = follow_log.size();
    item = cores[k].lookup(LANE_DTLB0, contexts[k], vas[0] + 64'h80, SKH_ACC_LOAD);
    for (int i = 1; i < 4; i++) void'(cores[k].lookup(LANE_DTLB1, contexts[k], vas[i] + 64'h80, SKH_ACC_LOAD));
    alloc_expect_start(k, first, item, what);
    alloc_settle(what);
    alloc_held({what, ", after the swaps"}, held);
    for (int c = 0; c < CORES; c++) begin
      alloc_expect(what, $sformatf("core %0d", c), held[c], c == j || c == k ? int'(DEF_CORE_QUOTA) : 0);
    end

    // A third core gets nothing: the partition is at its maximum and no
    // core holds more than its quota
    m = (k + 2) % CORES;
    vas = alloc_held_pages(spaces[m], 64'h0000_0000_7800_0000 + 64'(k) * 64'h20_0000, 2);
    alloc_post_all(m, contexts[m], vas, what);
    wait_cycles(4 * ALLOC_START_BOUND);
    alloc_settle(what);
    alloc_held({what, ", third core waiting"}, held);
    for (int c = 0; c < CORES; c++) begin
      alloc_expect(what, $sformatf("core %0d", c), held[c], c == j || c == k ? int'(DEF_CORE_QUOTA) : 0);
    end
    alloc_release_all();
    wait_all_idle();
  end
  min_checks = rounds * 7 + 10 * CORES;
endtask

// Cores 0 and 1 in the host partition at a maximum of 3, cores 2 and 3
// in partition 2 with quota 1 and maximum 3. Core 0 takes the host's three
// walkers alone, partition 2 then takes the other three, which are younger
// and beyond its quota, and every read is held at the home. Core 1's misses
// must swap with core 0's youngest walk, once, and not with partition 2's.
task automatic test_alloc_swap_at_max();
  skh_space host;
  skh_guest guest;
  skh_space guest_space;
  skh_ctx_t host_ctx;
  skh_ctx_t guest_ctx;
  bit [63:0] vas[$];
  int held[MAX_CORES];
  int first;
  int over;
  skh_lookup item;
  string what;
  what = "swap at the maximum";
  ample_credits();
  alloc_monitor();
  host = new_space(ATP_SV39);
  host_ctx = host.ctx();
  guest = new_guest(ATP_SV39, 14'h0e2);
  guest_space = new_space(ATP_SV39);
  guest_ctx = guest.ctx(guest_space);
  program_partition(0, guest.vmid, 2);
  reg_write(reg_offset("PART_QUOTA", 0), part_quota_value(3, 3), "host quota and maximum");
  reg_write(reg_offset("PART_QUOTA", 2), part_quota_value(1, 3), "partition 2 quota and maximum");
  for (int c = 2; c < 4; c++) reg_write(reg_offset("CORE_QUOTA", c), 32'hF, "core quota");

  // Host, core 0 alone
  vas = alloc_held_pages(host, 64'h0000_0000_5000_0000, 4);
  alloc_post_all(0, host_ctx, vas, what);
  alloc_settle(what);

  // Partition 2 beside it
  for (int c = 2; c < 4; c++) begin
    vas = alloc_held_pages(guest_space, 64'h0000_0000_5000_0000 + 64'(c) * 64'h20_0000, 4);
    guest.identity(DATA_BASE, next_data_pa - DATA_BASE);
    alloc_post_all(c, guest_ctx, vas, what);
  end
  alloc_settle(what);
  alloc_held({what, ", before core 1"}, held);
  alloc_expect(what, "core 0", held[0], 3);
  alloc_expect(what, "core 1", held[1], 0);
  alloc_expect(what, "partition 2", held[2] + held[3], 3);

  // Core 1
  vas = alloc_held_pages(host, 64'h0000_0000_5100_0000, 2);
  first = follow_log.size();
  item = cores[1].lookup(LANE_DTLB0, host_ctx, vas[0] + 64'h40, SKH_ACC_LOAD);
  void'(cores[1].lookup(LANE_DTLB1, host_ctx, vas[1] + 64'h40, SKH_ACC_LOAD));
  alloc_expect_start(1, first, item, what);
  alloc_settle(what);
  alloc_held({what, ", after core 1"}, held);
  alloc_expect(what, "core 0", held[0], 2);
  alloc_expect(what, "core 1", held[1], 1);
  alloc_expect(what, "partition 2", held[2] + held[3], 3);

  // Released, the partitions stay within their maxima to the end. A
  // cancelled walk's read may stay out for one home latency.
  alloc_release_all();
  over = 0;
  while (cores[0].pending() + cores[1].pending() + cores[2].pending() + cores[3].pending() != 0) begin
    @(posedge clk);
    if (alloc_out[0] + alloc_out[1] > 3 || alloc_out[2] + alloc_out[3] > 3) over++;
    else over = 0;
    if (over == home.latency + 40) begin
      fail($sformatf("%s: host %0d and partition 2 %0d walker requests out, each against a maximum of 3",
                     what, alloc_out[0] + alloc_out[1], alloc_out[2] + alloc_out[3]));
    end
  end
  wait_all_idle();
  min_checks = 4 + 2 * 4 + 2;
endtask

// The host partition (cores 0 and 1) and partition 2 (cores 2 and 3)
// both at quota 3 with maximum WALKERS. Core 0 takes four walkers alone,
// partition 2 takes the two free ones and one of core 0's, and with every
// read held both partitions sit at their quotas with misses waiting. With
// core 0's quota back at 2, partition 2 takes one more of core 0's walks,
// and core 1's misses must then take one walker back from partition 2, and
// no more. Released, core 0 keeps no more than its quota while core 1 waits.
task automatic test_alloc_swap_at_quota();
  skh_space host;
  skh_guest guest;
  skh_space guest_space;
  skh_ctx_t host_ctx;
  skh_ctx_t guest_ctx;
  bit [63:0] vas[$];
  int held[MAX_CORES];
  int first;
  int group[$];
  int others[$];
  int over_max;
  int violations;
  skh_lookup item;
  string what;
  what = "swap at the quota";
  ample_credits();
  alloc_monitor();
  if (!walker_monitor_on) walker_monitor();
  host = new_space(ATP_SV39);
  host_ctx = host.ctx();
  guest = new_guest(ATP_SV39, 14'h0e3);
  guest_space = new_space(ATP_SV39);
  guest_ctx = guest.ctx(guest_space);
  program_partition(0, guest.vmid, 2);
  reg_write(reg_offset("PART_QUOTA", 0), part_quota_value(3, WALKERS), "host quota");
  reg_write(reg_offset("PART_QUOTA", 2), part_quota_value(3, WALKERS), "partition 2 quota");
  for (int c = 2; c < 4; c++) reg_write(reg_offset("CORE_QUOTA", c), 32'hF, "core quota");

  // Core 0 at quota 3 while partition 2 floods. At the default of 2, core
  // 0's third walk is beyond its quota, and in the judge cycle before the
  // cancelled entry waits again partition 2 may grow and take it as well.
  reg_write(reg_offset("CORE_QUOTA", 0), 32'h3, "core 0 quota");

  vas = alloc_held_pages(host, 64'h0000_0000_5000_0000, 4);
  alloc_post_all(0, host_ctx, vas, what);
  alloc_settle(what);
  alloc_held({what, ", core 0 alone"}, held);
  alloc_expect(what, "core 0", held[0], 4);

  for (int c = 2; c < 4; c++) begin
    vas = alloc_held_pages(guest_space, 64'h0000_0000_5000_0000 + 64'(c) * 64'h20_0000, 4);
    guest.identity(DATA_BASE, next_data_pa - DATA_BASE);
    alloc_post_all(c, guest_ctx, vas, what);
  end
  alloc_settle(what);
  alloc_held({what, ", both partitions at quota"}, held);
  alloc_expect(what, "core 0", held[0], 3);
  alloc_expect(what, "partition 2", held[2] + held[3], 3);

  // Core 0 now holds one walker beyond its quota while cores 2 and 3 wait.
  // Neither partition waits below its quota, so partition 2 can grow and
  // takes core 0's youngest walk. The host partition then waits below its
  // quota, which stops partition 2 at four.
  reg_write(reg_offset("CORE_QUOTA", 0), DEF_CORE_QUOTA, "core 0 quota");
  wait_cycles(ALLOC_SAMPLE);
  alloc_held({what, ", core 0 quota back to its reset"}, held);
  alloc_expect(what, "core 0", held[0], 2);
  alloc_expect(what, "partition 2", held[2] + held[3], 4);

  vas = alloc_held_pages(host, 64'h0000_0000_5100_0000, 2);
  first = follow_log.size();
  item = cores[1].lookup(LANE_DTLB0, host_ctx, vas[0] + 64'h40, SKH_ACC_LOAD);
  void'(cores[1].lookup(LANE_DTLB1, host_ctx, vas[1] + 64'h40, SKH_ACC_LOAD));
  alloc_expect_start(1, first, item, what);
  alloc_settle(what);
  alloc_held({what, ", after core 1"}, held);
  alloc_expect(what, "core 0", held[0], 2);
  alloc_expect(what, "core 1", held[1], 1);
  alloc_expect(what, "partition 2", held[2] + held[3], 3);

  // Released, with more misses of both host cores once the reads of the
  // cancelled walks have drained
  alloc_release_all();
  wait_cycles(2 * home.latency + 100);
  alloc_post_all(0, host_ctx, fresh_pages(host, 64'h0000_0000_5200_0000, 24), what);
  alloc_post_all(1, host_ctx, fresh_pages(host, 64'h0000_0000_5300_0000, 24), what);
  group.push_back(0);
  others.push_back(1);
  watch_quota(group, others, int'(DEF_CORE_QUOTA), cycle + 30000, "core 0 beside core 1", over_max,
              violations);
  wait_all_idle();
  min_checks = 4 + 2 * 4 + 2 + 48;
endtask

// Guests A (cores 0 and 1) and B (cores 2 and 3) walk at full rate
// while the partition table moves their VMIDs between partitions every few
// dozen cycles. Afterwards, with every partition at quota and maximum 2 and
// every read held, each partition that floods must hold exactly two
// walkers, and with core quotas of 1 each core exactly one.
task automatic test_alloc_part_rewrite();
  skh_guest guests[2];
  skh_space spaces[2];
  int rewrites;
  int moves;
  int next_index[MAX_CORES];
  if (!$value$plusargs("REWRITES=%d", rewrites)) rewrites = 60;
  ample_credits();
  alloc_monitor();
  for (int vm = 0; vm < 2; vm++) begin
    guests[vm] = new_guest(ATP_SV39, 14'(vm == 0 ? 'h0a5 : 'h0b6));
    spaces[vm] = new_space(ATP_SV39);
  end
  for (int p = 0; p < REG_PARTITIONS; p++) begin
    reg_write(reg_offset("PART_QUOTA", p), part_quota_value(2, 2), "partition quota and maximum");
  end

  // Rewrites under traffic
  for (int c = 0; c < CORES; c++) begin
    void'(guest_pages(guests[c / 2], spaces[c / 2], 64'h0000_0010_0000_0000 + 64'(c) * 64'h1_0000_0000, 400));
    next_index[c] = 0;
  end
  moves = 0;
  for (int n = 0; n < rewrites; n++) begin
    int gap;
    gap = $urandom_range(20, 200);
    if (n % 10 == 0) home.latency = $urandom_range(30, 120);
    for (int t = 0; t < gap; t++) begin
      for (int c = 0; c < CORES; c++) begin
        if (cores[c].pending() < 4) begin
          bit [63:0] va;
          va = 64'h0000_0010_0000_0000 + 64'(c) * 64'h1_0000_0000 + 64'(next_index[c] % 400) * 64'h1000;
          next_index[c]++;
          void'(cores[c].lookup(data_lane(), guests[c / 2].ctx(spaces[c / 2]), va + 64'h100, SKH_ACC_LOAD));
        end
      end
      @(posedge clk);
    end
    for (int vm = 0; vm < 2; vm++) begin
      int partition;
      partition = $urandom_range(0, REG_PARTITIONS - 1);
      if (chance(20)) reg_write(reg_offset("PART_MAP", vm), 32'h0, "partition map entry cleared");
      else program_partition(vm, guests[vm].vmid, partition);
      moves++;
    end
  end
  wait_all_idle();
  home.latency = 60;
  $display("partition rewrites: %0d entry writes under traffic, lookups by core %0d, %0d, %0d, %0d",
           moves, next_index[0], next_index[1], next_index[2], next_index[3]);

  // Counts back to the truth, for two maps that between them use every partition
  for (int map = 0; map < 2; map++) begin
    int parts[2];
    parts = map == 0 ? '{1, 2} : '{3, 0};
    for (int vm = 0; vm < 2; vm++) begin
      if (parts[vm] == 0) reg_write(reg_offset("PART_MAP", vm), 32'h0, "partition map entry cleared");
      else program_partition(vm, guests[vm].vmid, parts[vm]);
    end
    for (int quota = 15; quota >= 1; quota -= 14) begin
      int held[MAX_CORES];
      string what;
      what = $sformatf("partitions %0d and %0d, core quotas %0d", parts[0], parts[1], quota);
      for (int c = 0; c < CORES; c++) reg_write(reg_offset("CORE_QUOTA", c), 32'(quota), "core quota");
      for (int c = 0; c < CORES; c++) begin
        bit [63:0] vas[$];
        vas = alloc_held_pages(spaces[c / 2], 64'h0000_0020_0000_0000 + 64'(c) * 64'h1_0000_0000 +
                               64'(map * 2 + (quota == 1 ? 1 : 0)) * 64'h20_0000, 4);
        guests[c / 2].identity(DATA_BASE, next_data_pa - DATA_BASE);
        alloc_post_all(c, guests[c / 2].ctx(spaces[c / 2]), vas, what);
      end
      alloc_settle(what);
      alloc_held(what, held);
      for (int vm = 0; vm < 2; vm++) begin
        alloc_expect(what, $sformatf("partition %0d", parts[vm]), held[2 * vm] + held[2 * vm + 1], 2);
      end
      if (quota == 1) begin
        for (int c = 0; c < CORES; c++) alloc_expect(what, $sformatf("core %0d", c), held[c], 1);
      end
      alloc_release_all();
      wait_all_idle();
    end
  end
  min_checks = 200;
endtask

// Host partition at a maximum of 4. Core 0 holds all four walkers,
// the youngest a plain load walk of clean page X under ADUE whose leaf read
// the home holds. Core 1's transactional load of X follows that walk, and
// core 2's miss then forces a swap. No walk is exempt as a leader, so the
// swap may take X's walk or another of core 0's. If it takes X's, core 1
// keeps following X's entry while it waits again. Either way X's walk sets A
// by its CAS, core 1 is answered from the L2, logs nothing, and commits, and
// the leaf is read once by each walk of X.
task automatic test_alloc_swap_keeps_leader();
  skh_space space;
  skh_ctx_t c;
  bit [63:0] vas[$];
  bit [63:0] x;
  bit [63:0] other;
  bit [47:0] leaf;
  bit [63:0] old;
  bit [47:0] lines;
  bit [1:0] status;
  int events;
  int first;
  int first_cas;
  skh_lookup follower;
  skh_lookup newcomer;
  skh_ad_write_t want[$];
  string what;
  what = "swap beside a followed walk";
  ample_credits();
  alloc_monitor();
  lines = tx_area(2);
  reg_write(reg_offset("PART_QUOTA", 0), part_quota_value(8, 4), "host maximum");
  space = new_space(ATP_SV39);
  c = adtx_ctx(space);

  // Core 0's three older walks. One is a fetch, because the DTLB drops ready
  // on both lanes with three misses out and would not take X's lookup.
  vas = alloc_held_pages(space, 64'h0000_0000_3000_0000, 3);
  void'(cores[0].lookup(LANE_ITLB, c, vas[0] + 64'h80, SKH_ACC_FETCH));
  void'(cores[0].lookup(LANE_DTLB0, c, vas[1] + 64'h80, SKH_ACC_LOAD));
  void'(cores[0].lookup(LANE_DTLB1, c, vas[2] + 64'h80, SKH_ACC_LOAD));
  alloc_settle(what);

  // Its youngest, of X
  x = 64'h0000_0000_3010_0000;
  space.map(x, data_ppn(12), 12, PF_RWX_CLEAN);
  leaf = space.leaf_addr(x);
  adtx_watch(leaf);
  old = mem.read64(leaf);
  alloc_hold(leaf);
  first = follow_log.size();
  first_cas = home.cas_log.size();
  void'(cores[0].lookup(LANE_DTLB0, c, x + 64'h10, SKH_ACC_LOAD));
  follow_wait_held(leaf, what);
  alloc_settle(what);

  // Core 1's transactional follower
  events = tx_cores[1].abort_events;
  tx_cores[1].begin_tx();
  tx_model.ad_lookup(1, leaf, cycle, 1'b0);
  follower = cores[1].lookup(LANE_DTLB0, c, x + 64'h20, SKH_ACC_LOAD);
  follower.tx = 1'b1;
  wait_cycles(40);

  // Core 2's miss forces the swap
  other = 64'h0000_0000_3020_0000;
  space.map(other, data_ppn(12), 12, PF_RWXAD);
  newcomer = cores[2].lookup(LANE_DTLB0, c, other, SKH_ACC_LOAD);
  alloc_expect_start(2, follow_log.size(), newcomer, what);
  sd_wait_lookup(newcomer, 3000);
  if (follower.answered) fail($sformatf("%s: core 1 answered while X's leaf read was held", what));

  alloc_release(leaf);
  sd_wait_lookup(follower, 5000);
  void'(tx_cores[1].post(1'b1, lines, 3, 64'h5a5a));
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, {what, ", END"});
  expect_no_abort(1, events, what);
  alloc_release_all();
  wait_all_idle();
  want.push_back('{leaf, old, old | 64'(PF_A)});
  ad_match(what, want, first_cas, 1'b1);
  want_flags(leaf, PF_RWX_CLEAN | PF_A, what);
  if (follow_line_reads(first, leaf) < 1 || follow_line_reads(first, leaf) > 2) begin
    fail($sformatf("%s: X's leaf was read %0d times, by one walk or by a cancelled walk and the next",
                   what, follow_line_reads(first, leaf)));
  end
  drain_and_compare();
  min_checks = 3 + 3;
endtask

// Core 0's DTLB at full rate on pages it holds, with misses held at
// the home. With one and with two misses out both lanes must take a lookup
// every cycle, and with three ready must be low on both lanes.
task automatic dtlb_burst(skh_space space, bit [63:0] hits[$], int count, output skh_lookup lanes[2][$]);
  for (int i = 0; i < count; i++) begin
    for (int l = 0; l < 2; l++) begin
      lanes[l].push_back(cores[0].lookup(l == 0 ? LANE_DTLB0 : LANE_DTLB1, space.ctx(),
                                         hits[$urandom_range(hits.size() - 1)] + 64'($urandom_range(511) * 8),
                                         chance(30) ? SKH_ACC_STORE : SKH_ACC_LOAD));
    end
  end
endtask

task automatic alloc_wait_accept(skh_lookup item, string what, int bound = 2000);
  longint unsigned start;
  start = cycle;
  while (item.accept_cycle == 0 && cycle - start < longint'(bound)) @(posedge clk);
  if (item.accept_cycle == 0) fail($sformatf("%s: a lookup was not accepted within %0d cycles", what, bound));
endtask

function automatic void dtlb_expect_full_rate(string what, skh_lookup lanes[2][$]);
  int gaps;
  gaps = 0;
  for (int i = 0; i < lanes[0].size(); i++) begin
    for (int l = 0; l < 2; l++) begin
      if (lanes[l][i].accept_cycle != lanes[0][0].accept_cycle + longint'(i)) gaps++;
    end
  end
  $display("%s: %0d lookups on two lanes accepted from cycle %0d to %0d", what, 2 * lanes[0].size(),
           lanes[0][0].accept_cycle, lanes[0][$].accept_cycle > lanes[1][$].accept_cycle ?
           lanes[0][$].accept_cycle : lanes[1][$].accept_cycle);
  if (gaps != 0) begin
    fail($sformatf("%s: %0d of %0d lookups not accepted in their cycle of a two-a-cycle stream",
                   what, gaps, 2 * lanes[0].size()));
  end
endfunction

task automatic test_dtlb_full_rate();
  skh_space space;
  bit [63:0] hits[$];
  bit [63:0] misses[3];
  bit [47:0] leaves[3];
  skh_lookup miss_items[3];
  skh_lookup lanes[2][$];
  int ready_high;
  int taken;
  string what;
  space = new_space(ATP_SV39);
  hits = fresh_pages(space, 64'h0000_0000_2000_0000, 8);
  foreach (hits[i]) void'(cores[0].lookup(i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, space.ctx(), hits[i], SKH_ACC_STORE));
  wait_all_idle();

  // Each miss has its leaf in a line of its own
  for (int m = 0; m < 3; m++) begin
    misses[m] = 64'h0000_0000_2100_0000 + 64'(m) * 64'h8000;
    space.map(misses[m], data_ppn(12), 12, PF_RWXAD);
    leaves[m] = space.leaf_addr(misses[m]);
    alloc_hold(leaves[m]);
  end

  for (int m = 0; m < 3; m++) begin
    what = $sformatf("DTLB with %0d misses out", m + 1);
    miss_items[m] = cores[0].lookup(LANE_DTLB0, space.ctx(), misses[m], SKH_ACC_LOAD);

    // A core holds two miss-queue entries at eight cores, so the third miss
    // is parked in the L2 and never reaches the home while the others are held
    if (m < 2) follow_wait_held(leaves[m], what);
    else alloc_wait_accept(miss_items[m], what);
    wait_cycles(20);
    for (int l = 0; l < 2; l++) lanes[l].delete();
    dtlb_burst(space, hits, 40, lanes);
    if (m < 2) begin
      foreach (lanes[l, i]) sd_wait_lookup(lanes[l][i], 2000);
      dtlb_expect_full_rate(what, lanes);
      foreach (lanes[l, i]) begin
        if (lanes[l][i].latency != 2) fail($sformatf("%s: an L1 hit answered after %0d cycles", what, lanes[l][i].latency));
      end
    end else begin
      // One buffer free: nothing taken while the third miss is held
      ready_high = 0;
      taken = 0;
      wait_cycles(4);
      repeat (60) begin
        @(posedge clk);
        if (cores[0].vif.dtlb_req_ready !== 2'b00) ready_high++;
      end
      foreach (lanes[l, i]) if (lanes[l][i].accept_cycle != 0) taken++;
      $display("%s: ready high in %0d of 60 cycles, %0d lookups taken", what, ready_high, taken);
      if (ready_high != 0 || taken != 0) begin
        fail($sformatf("%s: one miss buffer free, yet ready was high in %0d of 60 cycles and %0d lookups were taken",
                       what, ready_high, taken));
      end

      // The first miss answered, the stream resumes at full rate
      alloc_release(leaves[0]);
      sd_wait_lookup(miss_items[0], 3000);
      foreach (lanes[l, i]) sd_wait_lookup(lanes[l][i], 3000);
      begin
        skh_lookup tail[2][$];
        for (int l = 0; l < 2; l++) for (int i = 4; i < lanes[l].size(); i++) tail[l].push_back(lanes[l][i]);
        dtlb_expect_full_rate({what, ", after the first was answered"}, tail);
      end
    end
  end
  alloc_release_all();
  wait_all_idle();
  min_checks = 8 + 3 + 6 * 40;
endtask

// The same address is mapped to another page in a second
// space, and a lookup is presented with ctx_i switched to the other space in
// the cycle it is accepted. It must be translated with the context of the
// cycle before, first as an L1 miss and then as a hit, on every lane.
task automatic test_ctx_registered();
  skh_space spaces[2];
  int core;
  int lookups;
  core = 1;
  lookups = 0;
  for (int s = 0; s < 2; s++) spaces[s] = new_space(ATP_SV39);

  // Every lane and space used once before
  for (int s = 0; s < 2; s++) begin
    bit [63:0] va;
    va = 64'h0000_0000_1400_0000;
    spaces[s].map(va, data_ppn(12), 12, PF_RWXAD);
    for (int lane = 0; lane < 3; lane++) begin
      skh_lookup item;
      item = cores[core].lookup(skh_lane_e'(lane), spaces[s].ctx(), va + 64'(lane) * 64'h100,
                                lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD);
      sd_wait_lookup(item, 5000);
      lookups++;
    end
  end

  for (int lane = 0; lane < 3; lane++) begin
    bit [63:0] va;
    bit [43:0] ppns[2];
    va = 64'h0000_0000_1500_0000 + 64'(lane) * 64'h1000;
    for (int s = 0; s < 2; s++) begin
      ppns[s] = data_ppn(12);
      spaces[s].map(va, ppns[s], 12, PF_RWXAD);
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int own = 0; own < 2; own++) begin
        skh_lookup item;
        skh_acc_e acc;
        skh_lane_e lane_name;
        string what;
        lane_name = skh_lane_e'(lane);
        what = $sformatf("%s lookup of space %0d with ctx_i at space %0d in its cycle, %s",
                         lane_name.name(), own, 1 - own, pass == 0 ? "miss" : "hit");
        acc = lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD;
        item = expect_pa(core, skh_lane_e'(lane), spaces[own].ctx(), va + 64'h30, acc,
                         page_pa(ppns[own], 12, va + 64'h30), what);
        item.present_ctx = spaces[1 - own].ctx();
        item.present_ctx_set = 1'b1;
        sd_wait_lookup(item, 5000);
        lookups++;
        if (item.accept_cycle != item.present_cycle) begin
          fail($sformatf("%s: accepted %0d cycles after it was presented, so the case was not made",
                         what, item.accept_cycle - item.present_cycle));
        end
        if (pass == 1 && item.latency != 2) fail($sformatf("%s: answered after %0d cycles, not as an L1 hit", what, item.latency));
      end
    end
  end
  wait_all_idle();
  min_checks = lookups;
endtask
