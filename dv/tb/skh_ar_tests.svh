// Walker allocation at quota 0, host partition turns and followers of cancelled leaders, included in tb_top

// A start is seen at the ports as the core's first ReadOnce on REQ. From a
// walker going free the allocator starts an eligible entry within 5 cycles,
// and a single-stage walk's first read reaches REQ some 7 cycles after
// walk_start_valid (a walk-cache lookup answered 3 cycles after its take, and
// two cycles to the memory port). The walk that frees the walker has ended
// before its own answer, so a waiting core's first read must follow that
// answer within this many cycles.
localparam int AR_AFTER_END = 20;

// Lookup accepted to a read of COUNT[c][12] that must show a walk started on
// a free walker: 8 cycles until its entry waits, 5 to walk_start_valid, 1 to
// walk_busy, and a read returns the events before its setup phase. A nested
// walk makes walk-cache lookups of both stages before its first read, so the
// counter is the closer measure here.
localparam int AR_COUNT_BOUND = 16;

// An answer this long after the lookup's acceptance ends a walk that ended
// after the waiting entry had started to wait. Entries wait from cycle 8 at
// the earliest, and the rest covers the L2 lanes and the done path.
localparam int AR_WAIT_GUARD = 24;

bit ar_stop;
int ar_flooders;
skh_lookup ar_tenant_items[$];

function automatic bit is_ar_test(string name);
  case (name)
    "ar_quota_zero", "ar_host_quota", "ar_leader_swap", "ar_follow_pick", "ar_leader_give_up",
        "ar_part_core_quota":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_ar_test(string name);
  tx_setup();
  adtx_setup();
  build_reg_table();
  follow_logging = 1'b1;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  case (name)
    "ar_quota_zero": test_ar_quota_zero();
    "ar_host_quota": test_ar_host_quota();
    "ar_leader_swap": test_ar_leader_swap();
    "ar_follow_pick": test_ar_follow_pick();
    "ar_leader_give_up": test_ar_leader_give_up();
    default: test_ar_part_core_quota();
  endcase
endtask

function automatic void ar_need(string name, int want_cores, int want_walkers);
  if (CORES != want_cores || want_walkers > 0 && WALKERS != want_walkers) begin
    $fatal(1, "%s is written for %0d cores%s", name, want_cores,
           want_walkers > 0 ? $sformatf(" and %0d walkers", want_walkers) : "");
  end
endfunction

// Log positions and cycles
function automatic longint unsigned ar_first_read(int first, int core);
  for (int i = first; i < follow_log.size(); i++) begin
    if (follow_log[i].op == REQ_READ_ONCE && follow_log[i].src == core) return follow_log[i].cycle;
  end
  return 0;
endfunction

function automatic int ar_cas_count(int first, bit [47:0] pte);
  int count;
  count = 0;
  for (int i = first; i < follow_log.size(); i++) begin
    if (follow_log[i].op == REQ_CAS && follow_log[i].addr[47:3] == pte[47:3]) count++;
  end
  return count;
endfunction

function automatic longint unsigned ar_answer_cycle(skh_lookup item);
  return item.accept_cycle + longint'(item.latency);
endfunction

task automatic ar_wait_first_read(int first, int core, int bound, output longint unsigned when);
  longint unsigned start;
  start = cycle;
  while (ar_first_read(first, core) == 0 && cycle - start < longint'(bound)) @(posedge clk);
  when = ar_first_read(first, core);
endtask

task automatic ar_core_quota(int core, int quota, string what);
  bit [31:0] value;
  reg_write(reg_offset("CORE_QUOTA", core), 32'(quota), what);
  reg_read(reg_offset("CORE_QUOTA", core), value, what);
  if (value != 32'(quota)) fail($sformatf("%s: CORE_QUOTA[%0d] reads %0d after a write of %0d", what, core, value, quota));
endtask

// A lane with a free miss buffer. The DTLB takes a lone lookup only while
// two of its four buffers are free, so it holds three misses.
function automatic int ar_lane_room(int core);
  int itlb;
  int dtlb;
  itlb = cores[core].itlb_out.num() + cores[core].lane_queue[LANE_ITLB].size() +
      (cores[core].presenting[LANE_ITLB] != null ? 1 : 0);
  dtlb = cores[core].dtlb_out.num();
  for (int l = LANE_DTLB0; l <= LANE_DTLB1; l++) begin
    dtlb += cores[core].lane_queue[l].size() + (cores[core].presenting[l] != null ? 1 : 0);
  end
  if (itlb < 2) return LANE_ITLB;
  if (dtlb < 3) return dtlb % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1;
  return -1;
endfunction

function automatic skh_lookup ar_post(int core, int lane, skh_ctx_t lookup_ctx, bit [63:0] va,
                                      string label, bit tx = 1'b0);
  skh_lookup item;
  item = cores[core].lookup(skh_lane_e'(lane), lookup_ctx, va,
                            lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD);
  item.tx = tx;
  item.label = label;
  return item;
endfunction

// Keeps up to count misses of a core out on fresh pages until ar_stop,
// recording every lookup for the walk-end counts
task automatic ar_flood(int core, skh_ctx_t lookup_ctx, bit [63:0] vas[$], int count, string label);
  int next;
  skh_lookup items[$];
  next = 0;
  ar_flooders++;
  while (!ar_stop) begin
    int lane;
    skh_lookup open[$];
    foreach (items[i]) if (!items[i].answered) open.push_back(items[i]);
    items = open;
    lane = ar_lane_room(core);
    if (items.size() < count && lane >= 0) begin
      if (next >= vas.size()) begin
        fail($sformatf("%s: core %0d ran out of fresh pages", label, core));
        break;
      end
      items.push_back(ar_post(core, lane, lookup_ctx, vas[next] + 64'h40, label));
      ar_tenant_items.push_back(items[$]);
      next++;
    end
    @(posedge clk);
  end
  ar_flooders--;
endtask

// Reads COUNT[core][12] until it differs from last, or until a read that
// began at or after deadline still shows last. Returns the start of the
// first read that showed a new walk, or 0.
task automatic ar_walk_counted(int core, bit [31:0] last, longint unsigned deadline,
                               output longint unsigned seen);
  seen = 0;
  forever begin
    bit [31:0] value;
    longint unsigned start;
    while (apb_busy) @(posedge clk);
    start = cycle;
    reg_read(count_offset(core, COUNT_WALKS), value, "walks started");
    if (value != last) begin
      seen = start;
      return;
    end
    if (start >= deadline) return;
  end
endtask

// Answers of the recorded lookups that came at or after from and more than
// AR_AFTER_END cycles before limit. Only walked lookups count, so an answer
// stands for a walk end, and with it a walker that went free.
function automatic int ar_walk_ends(int core_low, int core_high, longint unsigned from,
                                    longint unsigned limit);
  int ends;
  ends = 0;
  foreach (ar_tenant_items[i]) begin
    skh_lookup item;
    longint unsigned at;
    item = ar_tenant_items[i];
    if (item.core < core_low || item.core > core_high) continue;
    if (!item.answered || item.latency <= 20) continue;
    at = ar_answer_cycle(item);
    if (at >= from && at + longint'(AR_AFTER_END) < limit) ends++;
  end
  return ends;
endfunction

// The held leaf line of the first lookup, among those not yet let go,
// whose walk waits at the home
function automatic int ar_held_walk(skh_lookup items[$], bit [47:0] leaves[$], bit released[$]);
  foreach (items[i]) begin
    if (!released[i] && follow_held_at_home(leaves[i], REQ_READ_ONCE)) return i;
  end
  return -1;
endfunction

// Core 0 at CORE_QUOTA 0 beside core 1 at 2 in partition 0. First with
// core 1's walks held at their leaves, so that walkers go free one at a time
// when a leaf is let go, then with core 1 flooding fresh pages. At six
// walkers core 0 takes the first walker that goes free. At two walkers core 1
// is below its quota after each walk end and takes the walker back, so core
// 0 starts only at the walk end that finds no miss of core 1 waiting.
task automatic test_ar_quota_zero();
  skh_space spaces[2];
  skh_lookup items[$];
  skh_lookup extra[$];
  skh_lookup item0;
  bit [47:0] leaves[$];
  bit released[$];
  bit [63:0] vas[$];
  int held[MAX_CORES];
  int first;
  int checked;
  longint unsigned read0;
  string what;
  ar_need("ar_quota_zero", 2, 0);
  ample_credits();
  alloc_monitor();
  for (int c = 0; c < 2; c++) spaces[c] = new_space(ATP_SV48);
  ar_core_quota(0, 0, "core 0 quota 0");
  ar_core_quota(1, int'(DEF_CORE_QUOTA), "core 1 quota");
  checked = 0;

  // Core 1's six misses, every leaf held
  what = $sformatf("quota 0, %0d walkers, held", WALKERS);
  vas = alloc_held_pages(spaces[1], 64'h0000_0040_0000_0000, 6);
  foreach (vas[i]) begin
    items.push_back(ar_post(1, i < 2 ? LANE_ITLB : i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1,
                            spaces[1].ctx(), vas[i] + 64'h80, what));
    leaves.push_back(spaces[1].leaf_addr(vas[i]));
    released.push_back(1'b0);
  end
  alloc_settle(what);
  alloc_held({what, ", core 1 alone"}, held);
  alloc_expect(what, "core 1", held[1], WALKERS < 6 ? WALKERS : 6);

  // More misses of core 1 wait in its core model for an ITLB miss buffer,
  // which the first walk let go frees
  if (WALKERS >= 6) begin
    bit [63:0] more[$];
    more = alloc_held_pages(spaces[1], 64'h0000_0041_0000_0000, 2);
    foreach (more[i]) begin
      extra.push_back(ar_post(1, LANE_ITLB, spaces[1].ctx(), more[i] + 64'h80, what));
      leaves.push_back(spaces[1].leaf_addr(more[i]));
    end
  end

  // Core 0 misses while no walker is free and must not cancel or swap
  first = follow_log.size();
  vas = fresh_pages(spaces[0], 64'h0000_0050_0000_0000, 1);
  item0 = ar_post(0, LANE_DTLB0, spaces[0].ctx(), vas[0] + 64'h40, what);
  alloc_wait_accept(item0, what);
  wait_cycles(200);
  if (ar_first_read(first, 0) != 0) fail($sformatf("%s: core 0 at quota 0 took a walker while none was free", what));

  if (WALKERS >= 6) begin
    int i;
    longint unsigned answer;
    longint unsigned read1;
    i = ar_held_walk(items, leaves, released);
    if (i < 0) fail($sformatf("%s: no walk of core 1 waits at the home", what));
    else begin
      first = follow_log.size();
      released[i] = 1'b1;
      alloc_release(leaves[i]);
      sd_wait_lookup(items[i], 2000);
      answer = ar_answer_cycle(items[i]);
      ar_wait_first_read(first, 0, 1000, read0);
      wait_cycles(100);
      read1 = ar_first_read(first, 1);
      $display("%s: core 1's walk answered in cycle %0d, core 0's first read in cycle %0d, core 1's next in cycle %0d",
               what, answer, read0, read1);
      if (read0 == 0 || read0 > answer + longint'(AR_AFTER_END)) begin
        fail($sformatf("%s: core 0 did not start within %0d cycles of the walk end that freed a walker",
                       what, AR_AFTER_END));
      end
      if (read1 != 0 && (read0 == 0 || read1 < read0)) fail($sformatf("%s: core 1 started a walk while core 0 waited", what));
    end
  end else begin
    longint unsigned answers[$];
    for (int k = 1; k <= 5; k++) begin
      int i;
      longint unsigned answer;
      longint unsigned read1;
      i = ar_held_walk(items, leaves, released);
      if (i < 0) begin
        fail($sformatf("%s: no walk of core 1 waits at the home before walk end %0d", what, k));
        break;
      end
      first = follow_log.size();
      released[i] = 1'b1;
      alloc_release(leaves[i]);
      sd_wait_lookup(items[i], 2000);
      answer = ar_answer_cycle(items[i]);
      answers.push_back(answer);
      if (k < 5) begin
        ar_wait_first_read(first, 1, 300, read1);
        $display("%s: walk end %0d answered in cycle %0d, core 1's next read in cycle %0d", what, k, answer, read1);
        if (read1 == 0 || read1 > answer + longint'(AR_AFTER_END)) begin
          fail($sformatf("%s: core 1, below its quota with misses waiting, did not take the walker of walk end %0d", what, k));
        end
        if (ar_first_read(first, 0) != 0) begin
          fail($sformatf("%s: core 0 started at walk end %0d while core 1 was below its quota with misses waiting", what, k));
        end
      end else begin
        ar_wait_first_read(first, 0, 1000, read0);
        $display("%s: walk end 5 answered in cycle %0d, core 0's first read in cycle %0d", what, answer, read0);
        if (read0 == 0 || read0 > answer + longint'(AR_AFTER_END)) begin
          fail($sformatf("%s: core 0 did not start within %0d cycles of the walk end that found no miss of core 1 waiting",
                         what, AR_AFTER_END));
        end
      end
    end
  end
  alloc_release_all();
  wait_all_idle();
  checked += items.size() + extra.size() + 1;

  // Core 0's first miss takes a walker alone and its second waits, because
  // core 0 then holds a walker. Core 1's six misses take two walkers and wait
  // at its quota while core 0 waits, which leaves walkers free. When core 0's
  // walk ends, its second miss must start at once.
  if (WALKERS >= 6) begin
    bit [63:0] own[$];
    skh_lookup mine[$];
    longint unsigned answer;
    what = "quota 0, 6 walkers, core 1 at its quota";
    own = alloc_held_pages(spaces[0], 64'h0000_0052_0000_0000, 2);
    mine.push_back(ar_post(0, LANE_DTLB0, spaces[0].ctx(), own[0] + 64'h40, what));
    alloc_settle(what);
    mine.push_back(ar_post(0, LANE_DTLB1, spaces[0].ctx(), own[1] + 64'h40, what));
    vas = alloc_held_pages(spaces[1], 64'h0000_0042_0000_0000, 6);
    foreach (vas[i]) begin
      void'(ar_post(1, i < 2 ? LANE_ITLB : i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, spaces[1].ctx(),
                    vas[i] + 64'h80, what));
    end
    alloc_settle(what);
    alloc_held({what, ", core 0's second miss waiting"}, held);
    alloc_expect(what, "core 0", held[0], 1);
    alloc_expect(what, "core 1", held[1], int'(DEF_CORE_QUOTA));
    first = follow_log.size();
    alloc_release(spaces[0].leaf_addr(own[0]));
    sd_wait_lookup(mine[0], 2000);
    answer = ar_answer_cycle(mine[0]);
    ar_wait_first_read(first, 0, 1000, read0);
    $display("%s: core 0's first walk answered in cycle %0d, its second miss's first read in cycle %0d",
             what, answer, read0);
    if (read0 == 0 || read0 > answer + longint'(AR_AFTER_END)) begin
      fail($sformatf("%s: core 0's waiting miss did not start within %0d cycles of its own walk end, with walkers free",
                     what, AR_AFTER_END));
    end
    alloc_release_all();
    wait_all_idle();
    checked += 2 + 6;
  end

  // Core 1 floods fresh pages, core 0 misses one page at a time
  what = $sformatf("quota 0, %0d walkers, flood", WALKERS);
  ar_tenant_items.delete();
  ar_stop = 1'b0;
  vas = fresh_pages(spaces[1], 64'h0000_0060_0000_0000, 1200);
  fork
    begin
      automatic bit [63:0] pages[$] = vas;
      ar_flood(1, spaces[1].ctx(), pages, 6, what);
    end
  join_none
  wait_cycles(600);
  if (WALKERS >= 6) begin
    bit [63:0] pages[$];
    int worst;
    pages = fresh_pages(spaces[0], 64'h0000_0070_0000_0000, 10);
    worst = 0;
    foreach (pages[n]) begin
      skh_lookup item;
      int ends;
      first = follow_log.size();
      item = ar_post(0, n % 2 == 0 ? LANE_DTLB0 : LANE_ITLB, spaces[0].ctx(), pages[n] + 64'h10, what);
      alloc_wait_accept(item, what);
      ar_wait_first_read(first, 0, 5000, read0);
      sd_wait_lookup(item, 5000);
      if (read0 == 0) begin
        fail($sformatf("%s: core 0's miss %0d got no walker while core 1 flooded", what, n));
        continue;
      end
      ends = ar_walk_ends(1, 1, item.accept_cycle + longint'(AR_WAIT_GUARD), read0);
      if (ends > worst) worst = ends;
      if (ends != 0) begin
        fail($sformatf("%s: core 0's miss %0d started %0d cycles after acceptance, %0d walk ends of core 1 after the first it should have taken",
                       what, n, read0 - item.accept_cycle, ends));
      end
      checked++;
    end
    $display("%s: core 0's ten misses each took the first walker freed, at most %0d walk ends of core 1 passed over",
             what, worst);
  end else begin
    skh_lookup left[$];
    longint unsigned ends[$];
    longint unsigned stop_cycle;
    first = follow_log.size();
    vas = fresh_pages(spaces[0], 64'h0000_0071_0000_0000, 1);
    item0 = ar_post(0, LANE_DTLB1, spaces[0].ctx(), vas[0] + 64'h10, what);
    wait_cycles(2000);
    if (ar_first_read(first, 0) != 0) begin
      fail($sformatf("%s: core 0 started while core 1 kept misses waiting below its quota", what));
    end
    ar_stop = 1'b1;
    stop_cycle = cycle;
    while (ar_flooders != 0) @(posedge clk);
    foreach (ar_tenant_items[i]) if (!ar_tenant_items[i].answered) left.push_back(ar_tenant_items[i]);
    foreach (left[i]) sd_wait_lookup(left[i], 5000);
    ar_wait_first_read(first, 0, 5000, read0);
    sd_wait_lookup(item0, 5000);
    foreach (left[i]) ends.push_back(ar_answer_cycle(left[i]));
    ends.sort();
    $display("%s: %0d misses of core 1 out when its flood stopped in cycle %0d, core 0's first read in cycle %0d",
             what, left.size(), stop_cycle, read0);
    if (left.size() >= 2 && (read0 == 0 || read0 > ends[left.size() - 2] + longint'(AR_AFTER_END))) begin
      fail($sformatf("%s: core 0 did not start by the walk end that left core 1 one miss (answered in cycle %0d)",
                     what, ends[left.size() - 2]));
    end
    checked += 2;
  end
  ar_stop = 1'b1;
  wait_all_idle();
  min_checks = checked;
endtask

// VM A and VM B in partitions 1 and 2 at quota and maximum 3, the host
// partition written with quota 0 and maximum 1. VM A (cores 0 to 3) floods
// fresh pages with an ADDR command for one of its pages every 100 cycles, VM
// B (cores 4 to 6) keeps two misses a core out, and core 7 makes HS-mode
// misses one at a time. Each host miss must start by the second walker that
// goes free after its entry waits.
task automatic ar_vm_commands(skh_guest guest);
  int turn;
  turn = 0;
  while (!ar_stop) begin
    int core;
    core = turn % 4;
    if (cores[core].sd.pending() == 0) begin
      void'(cores[core].sd.post(SDT_ADDR, 1'b1, guest.vmid, '0,
                                64'h0000_0030_0000_0000 + 64'(core) * 64'h1_0000_0000 +
                                64'($urandom_range(399)) * 64'h1000));
    end
    turn++;
    wait_cycles(100);
  end
endtask

task automatic test_ar_host_quota();
  skh_guest guests[2];
  skh_space spaces[2];
  skh_space host;
  skh_va_list_t pages[MAX_CORES];
  int quotas[2][2];
  int worst;
  int slowest;
  string what;
  ar_need("ar_host_quota", 8, 6);
  what = "host partition at quota 0";
  ample_credits();
  alloc_monitor();
  for (int vm = 0; vm < 2; vm++) begin
    guests[vm] = new_guest(ATP_SV48, 14'(vm == 0 ? 'h0a1 : 'h0b2));
    spaces[vm] = new_space(ATP_SV39);
    program_partition(vm, guests[vm].vmid, vm + 1);
    reg_write(reg_offset("PART_QUOTA", vm + 1), part_quota_value(3, 3), "tenant quota and maximum");
  end

  // A quota written 0 is stored as 1, as a maximum of 0 is
  quotas = '{'{0, 0}, '{0, 1}};
  foreach (quotas[i]) begin
    bit [31:0] value;
    reg_write(reg_offset("PART_QUOTA", 0), part_quota_value(quotas[i][0], quotas[i][1]), "host quota");
    reg_read(reg_offset("PART_QUOTA", 0), value, "host quota");
    $display("%s: PART_QUOTA[0] written with quota %0d and maximum %0d reads %h", what, quotas[i][0],
             quotas[i][1], value);
    if (value[3:0] != 4'd1 || value[11:8] != 4'd1) begin
      fail($sformatf("%s: PART_QUOTA[0] written with quota %0d and maximum %0d reads quota %0d and maximum %0d, both should read 1",
                     what, quotas[i][0], quotas[i][1], value[3:0], value[11:8]));
    end
  end

  for (int c = 0; c < 7; c++) begin
    int vm;
    vm = c < 4 ? 0 : 1;
    pages[c] = guest_pages(guests[vm], spaces[vm], (vm == 0 ? 64'h0000_0030_0000_0000 : 64'h0000_0010_0000_0000) +
                           64'(c % 4) * 64'h1_0000_0000, 400);
  end
  host = new_space(ATP_SV48);

  ar_tenant_items.delete();
  ar_stop = 1'b0;
  for (int c = 0; c < 7; c++) begin
    fork
      automatic int core = c;
      automatic int vm = c < 4 ? 0 : 1;
      ar_flood(core, guests[vm].ctx(spaces[vm]), pages[core], vm == 0 ? 6 : 2, vm == 0 ? "VM A" : "VM B");
    join_none
  end
  fork
    ar_vm_commands(guests[0]);
  join_none

  // The tenants' first walks are cold nested walks, so the host is measured
  // once their walk caches are warm
  wait_cycles(3000);
  worst = 0;
  slowest = 0;
  for (int i = 0; i < 12; i++) begin
    skh_lookup item;
    bit [63:0] va;
    int first;
    int ends;
    longint unsigned read7;
    va = 64'h0000_0070_0000_0000 + 64'(i) * 64'h4000_0000;
    host.map(va, data_ppn(12), 12, PF_RWXAD);
    first = follow_log.size();
    item = expect_fault(7, i % 2 == 0 ? LANE_DTLB0 : LANE_ITLB, host.ctx(), va,
                        i % 2 == 0 ? SKH_ACC_LOAD : SKH_ACC_FETCH, FLT_NONE, "HS-mode miss");
    alloc_wait_accept(item, what);
    ar_wait_first_read(first, 7, 20000, read7);
    sd_wait_lookup(item, 20000);
    if (read7 == 0) begin
      fail($sformatf("%s: HS-mode miss %0d got no walker in 20,000 cycles", what, i));
      continue;
    end
    ends = ar_walk_ends(0, 6, item.accept_cycle + longint'(AR_WAIT_GUARD), read7);
    if (ends > worst) worst = ends;
    if (item.latency > slowest) slowest = item.latency;
    $display("%s: HS-mode miss %0d started %0d cycles after acceptance, %0d tenant walk ends passed over, answered after %0d cycles",
             what, i, read7 - item.accept_cycle, ends, item.latency);
    if (ends > 1) begin
      fail($sformatf("%s: HS-mode miss %0d started only after %0d tenant walk ends had freed walkers, the second must be its",
                     what, i, ends + 1));
    end
  end
  if (ar_flooders != 7) fail($sformatf("%s: only %0d of 7 tenant cores still flooded at the end", what, ar_flooders));
  ar_stop = 1'b1;
  wait_all_idle();
  $display("%s: 12 HS-mode misses, at most %0d tenant walk ends passed over, slowest answer %0d cycles, %0d tenant lookups",
           what, worst, slowest, ar_tenant_items.size());
  min_checks = 12 + ar_tenant_items.size();
endtask

// Four clean leaves under ADUE, each watched, with their reads held
function automatic skh_va_list_t ar_clean_pages(skh_space space, bit [63:0] base, int count,
                                                ref bit [47:0] leaves[$]);
  skh_va_list_t vas;
  vas = alloc_held_pages(space, base, count, PF_RWX_CLEAN);
  foreach (vas[i]) begin
    leaves.push_back(space.leaf_addr(vas[i]));
    adtx_watch(leaves[$]);
  end
  return vas;
endfunction

// The follower's transaction ends with a store and must commit, and each
// leaf must end with A set by exactly one CAS on REQ since first
task automatic ar_follower_commits(int core, int events, bit [47:0] line, bit [47:0] leaves[$],
                                   int first, string what);
  bit [1:0] status;
  void'(tx_cores[core].post(1'b1, line, 3, 64'h5a5a));
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, {what, ", END"});
  expect_no_abort(core, events, what);
  wait_all_idle();
  foreach (leaves[i]) begin
    int count;
    count = ar_cas_count(first, leaves[i]);
    if (count != 1) fail($sformatf("%s: %0d CASes of leaf %h on REQ, its A bit takes exactly one", what, count, leaves[i]));
    want_flags(leaves[i], PF_RWX_CLEAN | PF_A, what);
  end
endtask

// Core 1 takes the four walkers on four clean pages under ADUE with their
// leaf reads held, and core 2's transactional misses follow each of those
// walks. Core 3's two misses must then take two of core 1's walks by swaps,
// leaders or not. Core 2 keeps following, holds no walker, and commits.
task automatic test_ar_leader_swap();
  skh_space space;
  skh_ctx_t c;
  bit [63:0] vas[$];
  bit [63:0] others[$];
  bit [47:0] leaves[$];
  bit [47:0] line;
  skh_lookup followers[$];
  skh_lookup newcomer;
  int held[MAX_CORES];
  int first;
  int first3;
  int events;
  string what;
  ar_need("ar_leader_swap", 4, 4);
  what = "swaps of followed walks";
  ample_credits();
  alloc_monitor();
  line = tx_area(2);
  space = new_space(ATP_SV39);
  c = adtx_ctx(space);
  first = follow_log.size();

  // Core 1 alone
  vas = ar_clean_pages(space, 64'h0000_0000_3000_0000, 4, leaves);
  foreach (vas[i]) void'(ar_post(1, i < 2 ? LANE_ITLB : i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, c, vas[i] + 64'h80, what));
  foreach (leaves[i]) follow_wait_held(leaves[i], what);
  alloc_settle(what);
  alloc_held({what, ", core 1 alone"}, held);
  alloc_expect(what, "core 1", held[1], 4);

  // Core 2's followers
  events = tx_cores[2].abort_events;
  tx_cores[2].begin_tx();
  foreach (leaves[i]) tx_model.ad_lookup(2, leaves[i], cycle, 1'b0);
  foreach (vas[i]) begin
    followers.push_back(ar_post(2, i < 2 ? LANE_ITLB : i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, c,
                                vas[i] + 64'h100, what, 1'b1));
  end
  foreach (followers[i]) alloc_wait_accept(followers[i], what);
  wait_cycles(40);

  // Core 3's misses, also held
  others = alloc_held_pages(space, 64'h0000_0000_3100_0000, 2);
  first3 = follow_log.size();
  newcomer = ar_post(3, LANE_DTLB0, c, others[0] + 64'h40, what);
  void'(ar_post(3, LANE_DTLB1, c, others[1] + 64'h40, what));
  alloc_expect_start(3, first3, newcomer, what);
  alloc_settle(what);
  alloc_held({what, ", after core 3's misses"}, held);
  alloc_expect(what, "core 1", held[1], int'(DEF_CORE_QUOTA));
  alloc_expect(what, "core 2", held[2], 0);
  alloc_expect(what, "core 3", held[3], 2);
  foreach (followers[i]) begin
    if (followers[i].answered) fail($sformatf("%s: core 2's follower %0d answered while its leader's leaf read was held", what, i));
  end

  alloc_release_all();
  foreach (followers[i]) sd_wait_lookup(followers[i], 5000);
  ar_follower_commits(2, events, line, leaves, first, what);
  drain_and_compare();
  min_checks = 4 + 4 + 2;
endtask

// Core 1 holds the four walkers, its youngest a walk of clean page X. Core
// 3's miss swaps X's walk out while core 2's transactional miss of X is
// posted from 4 cycles before core 3's to 12 after, so that in some round it
// starts to follow X's entry in the pick cycle of the swap. In every round
// core 2 must commit and X's leaf must get A from exactly one CAS.
task automatic test_ar_follow_pick();
  bit [47:0] line;
  int rounds;
  string what;
  ar_need("ar_follow_pick", 4, 4);
  ample_credits();
  alloc_monitor();
  line = tx_area(2);
  rounds = 0;
  for (int offset = -4; offset <= 12; offset++) begin
    skh_space space;
    skh_ctx_t c;
    bit [63:0] older[$];
    bit [63:0] x;
    bit [63:0] y;
    bit [47:0] leaves[$];
    skh_lookup follower;
    skh_lookup newcomer;
    int first;
    int events;
    what = $sformatf("follower %0d cycles after the swapping miss", offset);
    space = new_space(ATP_SV39);
    c = adtx_ctx(space);
    first = follow_log.size();

    older = alloc_held_pages(space, 64'h0000_0000_3000_0000, 3);
    void'(ar_post(1, LANE_ITLB, c, older[0] + 64'h80, what));
    void'(ar_post(1, LANE_DTLB0, c, older[1] + 64'h80, what));
    void'(ar_post(1, LANE_DTLB1, c, older[2] + 64'h80, what));
    alloc_settle(what);
    x = 64'h0000_0000_3010_0000;
    leaves.delete();
    void'(ar_clean_pages(space, x, 1, leaves));
    void'(ar_post(1, LANE_DTLB0, c, x + 64'h10, what));
    follow_wait_held(leaves[0], what);
    alloc_settle(what);

    y = 64'h0000_0000_3020_0000;
    space.map(y, data_ppn(12), 12, PF_RWXAD);
    events = tx_cores[2].abort_events;
    tx_cores[2].begin_tx();
    tx_model.ad_lookup(2, leaves[0], cycle, 1'b0);
    if (offset < 0) begin
      follower = ar_post(2, LANE_DTLB0, c, x + 64'h20, what, 1'b1);
      wait_cycles(-offset);
      newcomer = ar_post(3, LANE_DTLB0, c, y + 64'h30, what);
    end else begin
      newcomer = ar_post(3, LANE_DTLB0, c, y + 64'h30, what);
      wait_cycles(offset);
      follower = ar_post(2, LANE_DTLB0, c, x + 64'h20, what, 1'b1);
    end
    alloc_expect_start(3, first, newcomer, what);
    sd_wait_lookup(newcomer, 3000);
    wait_cycles(40);
    if (follower.answered) fail($sformatf("%s: core 2 answered while X's leaf read was held", what));

    alloc_release_all();
    sd_wait_lookup(follower, 5000);
    ar_follower_commits(2, events, line, leaves, first, what);
    $display("%s: core 3 answered after %0d cycles, core 2 after %0d, %0d CAS of X's leaf", what,
             newcomer.latency, follower.latency, ar_cas_count(first, leaves[0]));
    rounds++;
  end
  drain_and_compare();
  min_checks = rounds * 6;
endtask

// Core 1 holds the four walkers of partition 0 at its maximum. Its three
// older walks wait on CASes that the home holds, and its youngest, of clean
// page X, waits on its held leaf read while core 2's transactional miss
// follows it. An ADDR_ASID command makes X's walk stale, and core 3's miss
// then finds no walk it may take by a swap, a stale walk or one waiting on
// its CAS being no victim. Core 1 holds more than its quota while core 3,
// below its own, waits in the partition, so the next command for X must make
// X's walk give its walker up to core 3. Core 2 keeps following and commits.
task automatic test_ar_leader_give_up();
  skh_space space;
  skh_ctx_t c;
  bit [63:0] vas[$];
  bit [63:0] x;
  bit [47:0] leaves[$];
  bit [47:0] line;
  skh_lookup follower;
  skh_lookup newcomer;
  skh_sd_cmd command;
  int held[MAX_CORES];
  int first;
  int first3;
  int events;
  longint unsigned read3;
  string what;
  ar_need("ar_leader_give_up", 4, 4);
  what = "followed walk given up";
  ample_credits();
  alloc_monitor();
  line = tx_area(2);
  space = new_space(ATP_SV39);
  c = adtx_ctx(space);
  first = follow_log.size();

  // Core 1's three older walks, each held at its CAS
  home.hold_cas = 1'b1;
  for (int i = 0; i < 3; i++) begin
    bit [63:0] va;
    va = 64'h0000_0000_4000_0000 + 64'(i) * 64'h8000;
    space.map(va, data_ppn(12), 12, PF_RWX_CLEAN);
    leaves.push_back(space.leaf_addr(va));
    adtx_watch(leaves[$]);
    void'(ar_post(1, i == 0 ? LANE_ITLB : i == 1 ? LANE_DTLB0 : LANE_DTLB1, c, va + 64'h80, what));
  end
  alloc_settle(what);

  // X in a 1 GiB region of its own, youngest
  x = 64'h0000_0000_8010_0000;
  void'(ar_clean_pages(space, x, 1, leaves));
  void'(ar_post(1, LANE_DTLB0, c, x + 64'h10, what));
  follow_wait_held(leaves[3], what);
  alloc_settle(what);
  alloc_held({what, ", core 1 alone"}, held);
  alloc_expect(what, "core 1", held[1], 4);

  events = tx_cores[2].abort_events;
  tx_cores[2].begin_tx();
  tx_model.ad_lookup(2, leaves[3], cycle, 1'b0);
  follower = ar_post(2, LANE_DTLB0, c, x + 64'h20, what, 1'b1);
  alloc_wait_accept(follower, what);
  wait_cycles(40);

  // X goes stale while no core waits, and keeps its walker
  command = sd_cover(0, SDT_ADDR_ASID, c, x, null, what);
  sd_wait(command);
  wait_cycles(20);

  // Core 3 waits, with no walk it may take
  vas = alloc_held_pages(space, 64'h0000_0000_c000_0000, 1);
  first3 = follow_log.size();
  newcomer = ar_post(3, LANE_DTLB0, c, vas[0] + 64'h40, what);
  alloc_wait_accept(newcomer, what);
  wait_cycles(200);
  if (ar_first_read(first3, 3) != 0) fail($sformatf("%s: core 3 took a stale walk or one waiting on its CAS", what));

  // The command that makes X's walk give its walker up
  command = sd_cover(0, SDT_ADDR_ASID, c, x, null, what);
  sd_wait(command);
  ar_wait_first_read(first3, 3, 500, read3);
  $display("%s: command acknowledged in cycle %0d, core 3's first read in cycle %0d", what,
           command.ack_cycle, read3);
  if (read3 == 0 || read3 > command.ack_cycle + longint'(AR_AFTER_END)) begin
    fail($sformatf("%s: core 3 did not start within %0d cycles of the command for X's stale walk",
                   what, AR_AFTER_END));
  end
  for (int n = 0; n < 4; n++) begin
    wait_cycles(60);
    command = sd_cover(0, SDT_ADDR_ASID, c, x, null, what);
    sd_wait(command);
  end
  alloc_settle(what);
  alloc_held({what, ", after the commands"}, held);
  alloc_expect(what, "core 1", held[1], 3);
  alloc_expect(what, "core 2", held[2], 0);
  alloc_expect(what, "core 3", held[3], 1);
  if (follower.answered) fail($sformatf("%s: core 2 answered while X's leaf read was held", what));

  home.hold_cas = 1'b0;
  alloc_release_all();
  sd_wait_lookup(follower, 5000);
  ar_follower_commits(2, events, line, leaves, first, what);
  drain_and_compare();
  min_checks = 4 + 1 + 1;
endtask

// Four cores, six walkers. VM 1 (cores 0 and 1) in partition 1 at quota 2,
// VM 2 (cores 2 and 3) in partition 2 at quota 4, both at maximum 6. Core 0
// misses on three held pages and core 2 on four in the same cycle, so each
// takes two walkers and is then held at its core quota by the other's
// waiting miss, with two walkers free. Core 1's miss must start on a free
// walker at once. With +ASID_FLOOD, ASID commands for core 0's context come
// every 14 cycles from before core 1's miss to the end.
task automatic ar_asid_flood(skh_guest guest, skh_space space);
  int turn;
  turn = 0;
  ar_flooders++;
  while (!ar_stop) begin
    int core;
    core = 2 + turn % 2;
    if (cores[core].sd.pending() == 0) void'(sd_post(core, SDT_ASID, 1'b1, guest.vmid, space.asid, '0, null, "flood"));
    turn++;
    wait_cycles(14);
  end
  ar_flooders--;
endtask

task automatic test_ar_part_core_quota();
  skh_guest guests[2];
  skh_space spaces[3];
  bit [63:0] vas[3][$];
  int held[MAX_CORES];
  int first;
  bit flood;
  bit [31:0] walks;
  longint unsigned counted;
  longint unsigned read1;
  skh_lookup item;
  string what;
  ar_need("ar_part_core_quota", 4, 6);
  flood = $test$plusargs("ASID_FLOOD");
  what = flood ? "partition below its quota, ASID flood" : "partition below its quota";
  ample_credits();
  alloc_monitor();
  for (int vm = 0; vm < 2; vm++) begin
    guests[vm] = new_guest(ATP_SV39, 14'(vm == 0 ? 'h0d1 : 'h0d2));
    program_partition(vm, guests[vm].vmid, vm + 1);
  end
  reg_write(reg_offset("PART_QUOTA", 1), part_quota_value(2, 6), "partition 1 quota");
  reg_write(reg_offset("PART_QUOTA", 2), part_quota_value(4, 6), "partition 2 quota");
  for (int s = 0; s < 3; s++) spaces[s] = new_space(ATP_SV39);
  vas[0] = alloc_held_pages(spaces[0], 64'h0000_0000_5000_0000, 3);
  vas[1] = alloc_held_pages(spaces[1], 64'h0000_0000_5100_0000, 1);
  vas[2] = alloc_held_pages(spaces[2], 64'h0000_0000_5200_0000, 4);
  for (int vm = 0; vm < 2; vm++) guests[vm].identity(DATA_BASE, next_data_pa - DATA_BASE);

  // Cores 0 and 2 together
  foreach (vas[0][i]) begin
    void'(ar_post(0, i == 0 ? LANE_ITLB : i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, guests[0].ctx(spaces[0]),
                  vas[0][i] + 64'h80, what));
  end
  foreach (vas[2][i]) begin
    void'(ar_post(2, i < 2 ? LANE_ITLB : i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, guests[1].ctx(spaces[2]),
                  vas[2][i] + 64'h80, what));
  end
  alloc_settle(what);
  alloc_held({what, ", cores 0 and 2 at their quotas"}, held);
  alloc_expect(what, "core 0", held[0], int'(DEF_CORE_QUOTA));
  alloc_expect(what, "core 2", held[2], int'(DEF_CORE_QUOTA));

  ar_stop = 1'b0;
  if (flood) begin
    fork
      ar_asid_flood(guests[0], spaces[0]);
    join_none
    wait_cycles(300);
  end

  // Core 1's miss, its start seen on the walks-started counter
  reg_read(count_offset(1, COUNT_WALKS), walks, "walks started");
  first = follow_log.size();
  item = ar_post(1, LANE_DTLB0, guests[0].ctx(spaces[1]), vas[1][0] + 64'h80, what);
  alloc_wait_accept(item, what);
  ar_walk_counted(1, walks, item.accept_cycle + longint'(AR_COUNT_BOUND), counted);
  ar_wait_first_read(first, 1, 2000, read1);
  $display("%s: core 1's walk counted by a read begun %0d cycles after its lookup was accepted (bound %0d), first read on REQ after %0d",
           what, counted == 0 ? -1 : counted - item.accept_cycle, AR_COUNT_BOUND,
           read1 == 0 ? -1 : read1 - item.accept_cycle);
  if (counted == 0) begin
    fail($sformatf("%s: COUNT[1][12] read %0d cycles after core 1's lookup shows no walk started",
                   what, AR_COUNT_BOUND));
  end
  alloc_settle(what);
  alloc_held({what, ", after core 1's miss"}, held);
  alloc_expect(what, "core 0", held[0], int'(DEF_CORE_QUOTA));
  alloc_expect(what, "core 1", held[1], 1);
  alloc_expect(what, "core 2", held[2], int'(DEF_CORE_QUOTA));

  ar_stop = 1'b1;
  while (ar_flooders != 0) @(posedge clk);
  alloc_release_all();
  wait_all_idle();
  min_checks = 3 + 1 + 4;
endtask
