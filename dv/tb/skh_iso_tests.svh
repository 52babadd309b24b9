// Walker quota, partition and isolation tests, included in tb_top

// A core with more lookups out than walker reads out for this many cycles
// has a miss waiting for a walker, since the home has credits for every
// walker and a walker is between two reads for only a few cycles
localparam int WALKER_IDLE_EVIDENCE = 16;

// Walker reads outstanding at the home by core
int walk_reads_out[MAX_CORES];
int walker_idle_run[MAX_CORES];
int walk_reads_seen[MAX_CORES];
bit walker_monitor_on;

task automatic run_iso_test(string name);
  case (name)
    "quota_cores": test_quota_cores();
    "quota_parts": test_quota_parts();
    "quota_change": test_quota_change();
    "mask_change": test_mask_change();
    "iso_target": test_iso_target(1'b1);
    "iso_shared": test_iso_target(1'b0);
    default: run_cov_test(name);
  endcase
endtask

// Sampled every cycle from the home's outstanding block requests
task automatic walker_monitor();
  walker_monitor_on = 1'b1;
  fork
    forever begin
      @(posedge clk);
      foreach (walk_reads_out[c]) walk_reads_out[c] = 0;
      foreach (home.block_txns[id]) begin
        if (home.block_txns[id].op == REQ_READ_ONCE && int'(home.block_txns[id].src) < CORES) begin
          walk_reads_out[int'(home.block_txns[id].src)]++;
        end
      end
      for (int c = 0; c < CORES; c++) begin
        if (cores[c].itlb_out.num() + cores[c].dtlb_out.num() > walk_reads_out[c]) begin
          walker_idle_run[c]++;
        end else begin
          walker_idle_run[c] = 0;
        end
      end
    end
  join_none
endtask

function automatic bit walker_waiting(int core);
  return walker_idle_run[core] >= WALKER_IDLE_EVIDENCE;
endfunction

typedef bit [63:0] skh_va_list_t[$];

// Fresh 4 KiB pages of a space, each looked up once
function automatic skh_va_list_t fresh_pages(skh_space space, bit [63:0] base, int count);
  skh_va_list_t vas;
  for (int i = 0; i < count; i++) begin
    bit [63:0] va;
    va = base + 64'(i) * 64'h1000;
    space.map(va, data_ppn(12), 12, PF_RWXAD);
    vas.push_back(va);
  end
  return vas;
endfunction

// Lookups on all three lanes, as fast as the core takes them
function automatic void flood(int core, skh_ctx_t lookup_ctx, bit [63:0] vas[$]);
  cores[core].gap_percent = 0;
  foreach (vas[i]) begin
    skh_lane_e lane;
    lane = i % 3 == 0 ? LANE_ITLB : i % 3 == 1 ? LANE_DTLB0 : LANE_DTLB1;
    void'(cores[core].lookup(lane, lookup_ctx, vas[i] + 64'h40,
                             lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD));
  end
endfunction

// More walkers than the quota for longer than one read takes, while a core
// of the other group has a miss waiting and that group is below the same
// quota. A group at its own quota can take no freed walker anyway.
task automatic watch_quota(int group[$], int others[$], int quota, longint unsigned stop_cycle,
                           string what, output int over_max, output int violations);
  int over_run;
  int grace;
  int waited;
  grace = home.latency + 40;
  over_run = 0;
  over_max = 0;
  violations = 0;
  waited = 0;
  while (cycle < stop_cycle) begin
    int held;
    int other_held;
    bit other_waits;
    @(posedge clk);
    held = 0;
    foreach (group[i]) held += walk_reads_out[group[i]];
    other_waits = 1'b0;
    other_held = 0;
    foreach (others[i]) begin
      if (walker_waiting(others[i])) other_waits = 1'b1;
      other_held += walk_reads_out[others[i]];
    end
    if (other_held >= quota) other_waits = 1'b0;
    if (held > over_max) over_max = held;
    if (other_waits) waited++;
    if (held > quota && other_waits) over_run++;
    else over_run = 0;
    if (over_run == grace) begin
      violations++;
      fail($sformatf("%s: %0d walker reads out for %0d cycles against a quota of %0d while another waits",
                     what, held, grace, quota));
    end
    if (cores_idle(group) && cores_idle(others)) break;
  end
  $display("%s: the other side waited below its quota in %0d cycles", what, waited);
  if (waited == 0) fail($sformatf("%s: the other side never waited, so the quota was not exercised", what));
endtask

function automatic bit cores_idle(int group[$]);
  foreach (group[i]) if (cores[group[i]].pending() != 0) return 1'b0;
  return 1'b1;
endfunction

// Home with a credit for every walker, so a held walker always has its read out
task automatic ample_credits();
  home.req_credits = 63;
  home.rsp_gap_percent = 0;
  pulse_reset(3);
  wait_cycles(10);
endtask

// One core floods alone, then another core starts: the first drops to its
// quota of walkers
task automatic test_quota_cores();
  skh_space spaces[2];
  bit [63:0] vas[2][$];
  int group[$];
  int others[$];
  int alone_max;
  int over_max;
  int violations;
  int flooder;
  int victim;
  flooder = 0;
  victim = CORES - 1;
  ample_credits();
  walker_monitor();
  for (int i = 0; i < 2; i++) begin
    spaces[i] = new_space(ATP_SV48);
    vas[i] = fresh_pages(spaces[i], 64'h0000_0040_0000_0000 + 64'(i) * 64'h10_0000_0000, 90);
  end

  // Alone, the flooder may use every walker
  flood(flooder, spaces[0].ctx(), vas[0]);
  alone_max = 0;
  repeat (400) begin
    @(posedge clk);
    if (walk_reads_out[flooder] > alone_max) alone_max = walk_reads_out[flooder];
  end

  group.push_back(flooder);
  others.push_back(victim);
  flood(victim, spaces[1].ctx(), vas[1]);
  watch_quota(group, others, int'(DEF_CORE_QUOTA), cycle + 20000, "flooder core", over_max,
              violations);
  wait_all_idle();
  $display("walker quota: core %0d alone had up to %0d reads out, with core %0d waiting up to %0d (quota %0d)",
           flooder, alone_max, victim, over_max, DEF_CORE_QUOTA);
  min_checks = 2 * vas[0].size();
endtask

// Pages of a guest's VS-stage space, with the data pages mapped one to one
function automatic skh_va_list_t guest_pages(skh_guest guest, skh_space space, bit [63:0] base,
                                             int count);
  skh_va_list_t vas;
  vas = fresh_pages(space, base, count);
  guest.identity(DATA_BASE, next_data_pa - DATA_BASE);
  return vas;
endfunction

// PART_QUOTA with its walker maximum in bits 11:8. A maximum of 0 would be
// stored as 1, so every write here names the maximum it wants.
function automatic bit [31:0] part_quota_value(int quota, int maximum);
  return 32'(quota) & 32'hF | (32'(maximum) & 32'hF) << 8;
endfunction

task automatic program_partition(int entry, bit [13:0] vmid, int partition);
  reg_write(reg_offset("PART_MAP", entry), skh_regs_part_map(int'(vmid), partition), "partition map");
endtask

task automatic test_quota_parts();
  skh_guest guests[2];
  skh_space spaces[2];
  bit [63:0] vas[2][$];
  int vm_cores[2][$];
  int over_max[2];
  int violations;
  int part_quota;
  part_quota = 2;
  ample_credits();
  walker_monitor();
  for (int vm = 0; vm < 2; vm++) begin
    guests[vm] = new_guest(ATP_SV48, 14'(vm == 0 ? 'h0a1 : 'h0b2));
    spaces[vm] = new_space(ATP_SV39);
    program_partition(vm, guests[vm].vmid, vm + 1);
    reg_write(reg_offset("PART_QUOTA", vm + 1), part_quota_value(part_quota, WALKERS),
              "partition quota");
  end
  for (int c = 0; c < CORES; c++) begin
    reg_write(reg_offset("CORE_QUOTA", c), 32'hF, "core quota");
    vm_cores[c < CORES / 2 ? 0 : 1].push_back(c);
  end
  for (int vm = 0; vm < 2; vm++) begin
    for (int i = 0; i < vm_cores[vm].size(); i++) begin
      skh_va_list_t core_vas;
      core_vas = guest_pages(guests[vm], spaces[vm],
                             64'h0000_0010_0000_0000 + 64'(vm_cores[vm][i]) * 64'h1_0000_0000,
                             240 / CORES);
      vas[vm] = {vas[vm], core_vas};
    end
  end

  // VM A floods first and may take every walker, then VM B starts
  for (int i = 0; i < vm_cores[0].size(); i++) begin
    bit [63:0] core_vas[$];
    for (int p = i * (240 / CORES); p < (i + 1) * (240 / CORES); p++) core_vas.push_back(vas[0][p]);
    flood(vm_cores[0][i], guests[0].ctx(spaces[0]), core_vas);
  end
  wait_cycles(300);
  for (int i = 0; i < vm_cores[1].size(); i++) begin
    bit [63:0] core_vas[$];
    for (int p = i * (240 / CORES); p < (i + 1) * (240 / CORES); p++) core_vas.push_back(vas[1][p]);
    flood(vm_cores[1][i], guests[1].ctx(spaces[1]), core_vas);
  end
  fork
    begin
      int count;
      watch_quota(vm_cores[0], vm_cores[1], part_quota, cycle + 40000, "VM A", over_max[0], count);
      violations += count;
    end
    begin
      int count;
      watch_quota(vm_cores[1], vm_cores[0], part_quota, cycle + 40000, "VM B", over_max[1], count);
      violations += count;
    end
  join
  wait_all_idle();
  $display("partition quota: VM A up to %0d reads out, VM B up to %0d, quota %0d each, %0d violations",
           over_max[0], over_max[1], part_quota, violations);
  min_checks = vas[0].size() + vas[1].size();
endtask

// CORE_QUOTA lowered while the core's walks are in flight: from the write on,
// the core holds no more than the new quota while another waits
task automatic test_quota_change();
  skh_space spaces[2];
  bit [63:0] vas[2][$];
  int group[$];
  int others[$];
  int before_max;
  int over_max;
  int violations;
  int flooder;
  int victim;
  flooder = 0;
  victim = CORES - 1;
  ample_credits();
  walker_monitor();
  reg_write(reg_offset("CORE_QUOTA", flooder), 32'd4, "core quota");
  for (int i = 0; i < 2; i++) begin
    spaces[i] = new_space(ATP_SV48);
    vas[i] = fresh_pages(spaces[i], 64'h0000_0060_0000_0000 + 64'(i) * 64'h10_0000_0000, 120);
  end
  group.push_back(flooder);
  others.push_back(victim);
  flood(flooder, spaces[0].ctx(), vas[0]);
  wait_cycles(200);
  flood(victim, spaces[1].ctx(), vas[1]);
  before_max = 0;
  repeat (600) begin
    @(posedge clk);
    if (walk_reads_out[flooder] > before_max) before_max = walk_reads_out[flooder];
  end
  if (before_max < 3) fail($sformatf("core %0d never had more than %0d reads out under a quota of 4", flooder, before_max));

  // The new quota applies to allocations and cancellations from the next
  // cycle, so only reads already out may outlast it by a round trip
  reg_write(reg_offset("CORE_QUOTA", flooder), 32'd1, "core quota");
  watch_quota(group, others, 1, cycle + 30000, "flooder core after the quota write", over_max,
              violations);
  wait_all_idle();
  $display("quota change: core %0d up to %0d reads out under quota 4, up to %0d after the write of quota 1",
           flooder, before_max, over_max);
  min_checks = vas[0].size() + vas[1].size();
endtask

// Way mask of the host partition changed while a walk is in flight. Pages
// filled before the write keep their ways, and the walk that was in flight
// fills with the new mask because its fill starts after the write. Pages
// 16 MiB apart are taken to share an L2 set, which a first round without a
// mask change confirms.
task automatic test_mask_change();
  skh_space space;
  bit [63:0] keep[$];
  bit [63:0] sweep[$];
  bit [63:0] late;
  int walks_before;
  int evicted;
  int l1_hits;
  bit late_evicted;
  bit [11:0] mask_reg;
  mask_reg = reg_offset("PART_MASK", 0);
  space = new_space(ATP_SV39);
  home.start_log();
  for (int round = 0; round < 2; round++) begin
    bit [63:0] base;
    base = 64'h0000_0020_0000_0000 + 64'(round) * 64'h8_0000_0000;
    keep.delete();
    sweep.delete();
    for (int i = 0; i < 3; i++) begin
      keep.push_back(base + 64'(i) * 64'h100_0000);
      space.map(keep[i], data_ppn(12), 12, PF_RWXAD);
    end
    late = base + 64'(3) * 64'h100_0000;
    space.map(late, data_ppn(12), 12, PF_RWXAD);
    for (int i = 0; i < 64; i++) begin
      sweep.push_back(base + 64'(i + 8) * 64'h100_0000);
      space.map(sweep[i], data_ppn(12), 12, PF_RWXAD);
    end

    // Ways 0 to 3 for the pages to keep and for the walk in flight
    reg_write(mask_reg, skh_regs_part_mask(32'h0F, 32'hFF, 32'hFF, 32'hFF), "way mask");
    foreach (keep[i]) begin
      skh_lookup item;
      item = cores[0].lookup(LANE_DTLB0, space.ctx(), keep[i], SKH_ACC_LOAD);
      while (!item.answered) @(posedge clk);
    end
    home.latency = 300;
    void'(cores[0].lookup(LANE_DTLB1, space.ctx(), late, SKH_ACC_LOAD));
    wait_cycles(40);
    if (round == 1) reg_write(mask_reg, skh_regs_part_mask(32'hF0, 32'hFF, 32'hFF, 32'hFF), "way mask");
    wait_all_idle();
    home.latency = 60;

    // The sweep fills 64 pages of the same set under the mask now in force
    foreach (sweep[i]) void'(cores[0].lookup(i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, space.ctx(),
                                              sweep[i], SKH_ACC_LOAD));
    wait_all_idle();

    // Kept pages and the late page again: an L2 hit sends no walker read
    evicted = 0;
    l1_hits = 0;
    late_evicted = 1'b0;
    keep.push_back(late);
    foreach (keep[i]) begin
      skh_lookup item;
      walks_before = home.req_log.size();
      item = cores[0].lookup(LANE_DTLB0, space.ctx(), keep[i], SKH_ACC_LOAD);
      while (!item.answered) @(posedge clk);
      wait_cycles(4);
      if (item.latency <= 2) l1_hits++;
      else if (home.req_log.size() != walks_before) begin
        evicted++;
        if (keep[i] == late) late_evicted = 1'b1;
      end
    end
    if (l1_hits != 0) fail($sformatf("round %0d: %0d pages still in the L1 after the sweep", round, l1_hits));
    if (round == 0 && evicted != keep.size()) begin
      fail($sformatf("under one mask the sweep evicted %0d of %0d pages, so they do not share a set",
                     evicted, keep.size()));
    end
    if (round == 1 && (evicted != 1 || !late_evicted)) begin
      fail($sformatf("after the mask change %0d of %0d pages were walked again (the late page %0s), only the late page should be",
                     evicted, keep.size(), late_evicted ? "among them" : "not"));
    end
    $display("mask change: round %0d, %0d of %0d pages walked again after the sweep", round, evicted,
             keep.size());
    reg_write(mask_reg, '1, "way mask");
  end
  min_checks = 2 * (2 * 4 + 64);
endtask

// Isolation target: VM B's translation latency with VM A idle, then with VM A
// walking at full rate and shooting down its own entries every 100 cycles
typedef struct {
  int core;
  skh_lane_e lane;
  bit [63:0] va;
  bit tx;
} skh_iso_lookup_t;

skh_guest iso_guests[2];
bit iso_stop;
int iso_shootdowns;
skh_space iso_spaces[2];
int iso_cores[2][$];
bit [47:0] iso_lines[MAX_CORES];

// Latency breakdown of VM B's lookups, printed with +ISO_TRACE. Every cycle
// a lookup is outstanding is charged to the step its own miss-queue entry is
// in, and while that entry walks, to where its walker's read is.
localparam int ISO_STEPS = 11;
localparam int ISO_MQ_ENTRIES = 16;
localparam int ISO_MISS_IDS = 6;
localparam int ISO_MQ_W = 4;
localparam int ISO_WALKER_W = 3;
localparam bit [1:0] ISO_MQ_FREE = 2'd0;
localparam bit [1:0] ISO_MQ_WAIT = 2'd1;
localparam string ISO_STEP_NAMES[ISO_STEPS] = '{
    "L2 acceptance", "L2 and replay", "walker wait", "walker busy", "walk-cache port",
    "pool read port", "memory port", "home line queue", "home latency", "home response",
    "answer"};

class skh_iso_trace;
  skh_lookup item;
  int steps[ISO_STEPS];
  bit had_entry;
endclass

bit iso_trace_on;
skh_iso_trace iso_traced[$];
int iso_reads_by_vm[2];
int iso_trace_phase;
int iso_trace_running;

// The breakdown reads the design's miss queue and walker pool, so it is
// compiled only with +define+ISO_TRACE and stays out of normal builds.
`ifdef ISO_TRACE
// Miss-queue entry holding a request of this core for this page, or -1
function automatic int iso_entry(int core, bit [63:0] va);
  for (int e = 0; e < ISO_MQ_ENTRIES; e++) begin
    if (dut.u_l2tlb.u_mq.state_q[e] == ISO_MQ_FREE) continue;
    if (dut.u_l2tlb.u_mq.vpn_q[e] != va[49:12]) continue;
    if (dut.u_l2tlb.u_mq.req_q[e][core*ISO_MISS_IDS+:ISO_MISS_IDS] == 0) continue;
    return e;
  end
  return -1;
endfunction

function automatic int iso_walker_step(int walker);
  int step;
  step = -1;
  foreach (home.block_txns[id]) begin
    skh_home_txn txn;
    int at;
    txn = home.block_txns[id];
    if (txn.op != REQ_READ_ONCE || txn.txid[9:8] != RID_WALK || int'(txn.txid[ISO_WALKER_W-1:0]) != walker) continue;
    case (txn.state)
      HOME_QUEUED: at = 7;
      HOME_BUSY: at = 8;
      default: at = 9;
    endcase
    if (at > step) step = at;
  end
  if (step >= 0) return step;
  if (dut.wk_req_valid === 1'b1 && int'(dut.wk_req_id[ISO_WALKER_W-1:0]) == walker) return 6;
  if (dut.u_walk.wk_req_valid[walker] === 1'b1) return 5;
  if (dut.u_walk.wk_lk_valid[walker] === 1'b1) return 4;
  return 3;
endfunction

function automatic int iso_lookup_step(skh_iso_trace record);
  int e;
  e = iso_entry(record.item.core, record.item.va);
  if (e < 0) begin
    if (record.had_entry) return 10;
    return dut.l1_req_valid[record.item.core] === 1'b1 ? 0 : 1;
  end
  record.had_entry = 1'b1;
  if (dut.u_l2tlb.u_mq.state_q[e] == ISO_MQ_WAIT) return 2;
  for (int w = 0; w < WALKERS; w++) begin
    if (dut.walk_busy[w] === 1'b1 && int'(dut.u_walk.wk_mq[w*ISO_MQ_W+:ISO_MQ_W]) == e) return iso_walker_step(w);
  end
  return 10;
endfunction

task automatic iso_trace_start(int phase);
  iso_traced.delete();
  iso_reads_by_vm = '{0, 0};
  iso_trace_phase = phase;
  iso_trace_running = phase;
  fork
    while (iso_trace_phase == iso_trace_running) begin
      @(posedge clk);
      foreach (iso_traced[i]) begin
        skh_lookup item;
        item = iso_traced[i].item;
        if (item.answered || item.accept_cycle == 0 || cycle < item.accept_cycle) continue;
        iso_traced[i].steps[iso_lookup_step(iso_traced[i])]++;
      end
      if (dut.req_valid_o === 1'b1 && dut.req_op_o == REQ_READ_ONCE) begin
        iso_reads_by_vm[int'(dut.req_src_o) < CORES / 2 ? 0 : 1]++;
      end
    end
  join_none
endtask
`else
task automatic iso_trace_start(int phase);
  fail("+ISO_TRACE needs a build with +define+ISO_TRACE");
endtask
`endif

// Mean cycles a step over all of VM B's lookups and over the slowest 2%
function automatic void iso_trace_report(int phase);
  int order[$];
  int tail;
  real all_sum[ISO_STEPS];
  real tail_sum[ISO_STEPS];
  foreach (iso_traced[i]) order.push_back(i);
  order.sort() with (iso_traced[item].item.latency);
  tail = (order.size() + 49) / 50;
  foreach (all_sum[s]) begin
    all_sum[s]  = 0.0;
    tail_sum[s] = 0.0;
  end
  foreach (order[n]) begin
    for (int s = 0; s < ISO_STEPS; s++) begin
      all_sum[s] += iso_traced[order[n]].steps[s];
      if (n >= order.size() - tail) tail_sum[s] += iso_traced[order[n]].steps[s];
    end
  end
  $display("iso trace phase %0d: %0d lookups, walker reads VM A %0d VM B %0d", phase, order.size(),
           iso_reads_by_vm[0], iso_reads_by_vm[1]);
  for (int n = order.size() - tail; n < order.size(); n++) begin
    skh_iso_trace record;
    string steps;
    record = iso_traced[order[n]];
    steps = "";
    foreach (record.steps[s]) steps = {steps, $sformatf(" %0d", record.steps[s])};
    $display("iso trace phase %0d: latency %0d core %0d va %h steps%s", phase, record.item.latency,
             record.item.core, record.item.va, steps);
  end
  for (int s = 0; s < ISO_STEPS; s++) begin
    $display("iso trace phase %0d: %s, mean %0.1f cycles, slowest %0d mean %0.1f", phase,
             ISO_STEP_NAMES[s], all_sum[s] / order.size(), tail, tail_sum[s] / tail);
  end
endfunction

// Partition settings, the same in both phases. The host partition 0 gets
// quota 0, so the VMs' quotas share every walker, and partition 3 keeps its
// reset values. With capped set, every partition's walker maximum equals its
// quota, as a host that wants its tenants isolated would program it, and the
// host's maximum of 0 is stored as 1. Otherwise the maxima stay at WALKERS and
// the walkers are shared.
int iso_quota[REG_PARTITIONS];
int iso_maximum[REG_PARTITIONS];

task automatic iso_program(bit capped);
  bit [31:0] value;
  for (int p = 0; p < REG_PARTITIONS; p++) begin
    iso_quota[p]   = int'(DEF_PART_QUOTA);
    iso_maximum[p] = WALKERS;
  end
  iso_quota[0] = 0;
  iso_quota[1] = WALKERS - iso_cores[1].size();
  iso_quota[2] = iso_cores[1].size();
  for (int vm = 0; vm < 2; vm++) begin
    program_partition(vm, iso_guests[vm].vmid, vm + 1);
    reg_write(reg_offset("PART_MASK", vm + 1),
              vm == 0 ? skh_regs_part_mask(32'h0F, 32'h0F, 32'h0F, 32'h0F) :
                        skh_regs_part_mask(32'hF0, 32'hF0, 32'hF0, 32'hF0), "partition masks");
  end
  for (int p = 0; p < REG_PARTITIONS; p++) begin
    if (capped) iso_maximum[p] = iso_quota[p] < 1 ? 1 : iso_quota[p] < WALKERS ? iso_quota[p] : WALKERS;
    reg_write(reg_offset("PART_QUOTA", p), part_quota_value(iso_quota[p], iso_maximum[p]),
              "partition quota and walker maximum");
  end

  // The host partition keeps its reset masks
  reg_read(reg_offset("PART_QUOTA", 0), value);
  $display("isolation: host partition 0 PART_QUOTA %h (quota %0d, walker maximum %0d), VM A partition 1 quota %0d maximum %0d, VM B partition 2 quota %0d maximum %0d",
           value, value[3:0], value[11:8], iso_quota[1], iso_maximum[1], iso_quota[2],
           iso_maximum[2]);
endtask

// VM B's lookups and transactions, the same in both phases. Each VM B core
// has one lookup out at a time, and VM B's partition quota covers one walker
// for each of its cores. The forked processes use module variables only.
skh_iso_lookup_t iso_stream[$];
skh_lookup iso_measured[$];
int iso_finished;

task automatic iso_vm_b_lookups(int core);
  skh_lookup items[$];
  foreach (iso_stream[s]) begin
    if (iso_stream[s].core != core) continue;
    if (items.size() >= 1) begin
      while (!items[0].answered) @(posedge clk);
      void'(items.pop_front());
    end
    items.push_back(cores[core].lookup(iso_stream[s].lane, iso_guests[1].ctx(iso_spaces[1]),
                                       iso_stream[s].va,
                                       iso_stream[s].lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD));
    iso_measured.push_back(items[$]);
    if (iso_trace_on) begin
      skh_iso_trace record;
      record = new();
      record.item = items[$];
      iso_traced.push_back(record);
    end
  end
  iso_finished++;
endtask

task automatic iso_vm_b_transactions(int core);
  for (int n = 0; n < 12; n++) begin
    bit [1:0] status;
    skh_lookup item;
    tx_cores[core].begin_tx();
    item = cores[core].lookup(LANE_DTLB0, iso_guests[1].ctx(iso_spaces[1]), iso_stream[n].va,
                              SKH_ACC_LOAD);
    item.tx = 1'b1;
    while (!item.answered) @(posedge clk);
    void'(tx_cores[core].post(1'b0, iso_lines[core] + 48'(n % 4) * 64, 3));
    void'(tx_cores[core].post(1'b1, iso_lines[core] + 48'(n % 4) * 64 + 8, 3, 64'(n)));
    tx_cores[core].end_tx(status);
    wait_cycles(60);
  end
  iso_finished++;
endtask

int iso_latencies[$];
int iso_aborts;

task automatic iso_vm_b();
  int events[MAX_CORES];
  iso_finished = 0;
  iso_latencies.delete();
  iso_aborts = 0;
  iso_measured.delete();
  for (int i = 0; i < iso_cores[1].size(); i++) events[iso_cores[1][i]] = int'(tx_cores[iso_cores[1][i]].abort_events);
  for (int i = 0; i < iso_cores[1].size(); i++) begin
    fork
      automatic int core = iso_cores[1][i];
      iso_vm_b_lookups(core);
      iso_vm_b_transactions(core);
    join_none
  end
  while (iso_finished < 2 * iso_cores[1].size()) @(posedge clk);
  foreach (iso_measured[i]) iso_latencies.push_back(iso_measured[i].latency);
  for (int i = 0; i < iso_cores[1].size(); i++) begin
    iso_aborts += int'(tx_cores[iso_cores[1][i]].abort_events) - events[iso_cores[1][i]];
  end
endtask

// VM A: full-rate walks on fresh pages, and a shootdown of one of its pages every 100 cycles
task automatic iso_vm_a();
  for (int i = 0; i < iso_cores[0].size(); i++) begin
    fork
      automatic int core = iso_cores[0][i];
      automatic int slot = i;
      begin
        int page;
        page = 0;
        cores[core].gap_percent = 0;
        while (!iso_stop) begin
          bit [63:0] va;
          va = 64'h0000_0030_0000_0000 + 64'(slot) * 64'h1_0000_0000 + 64'(page % 512) * 64'h1000;
          if (cores[core].pending() < 6) begin
            void'(cores[core].lookup(page % 3 == 0 ? LANE_ITLB : page % 3 == 1 ? LANE_DTLB0 : LANE_DTLB1,
                                     iso_guests[0].ctx(iso_spaces[0]), va,
                                     page % 3 == 0 ? SKH_ACC_FETCH : SKH_ACC_LOAD));
            page++;
          end
          @(posedge clk);
        end
      end
    join_none
  end
  fork
    begin
      int turn;
      turn = 0;
      while (!iso_stop) begin
        int core;
        core = iso_cores[0][turn % iso_cores[0].size()];
        void'(cores[core].sd.post(SDT_ADDR, 1'b1, iso_guests[0].vmid, '0,
                                  64'h0000_0030_0000_0000 + 64'(turn % iso_cores[0].size()) * 64'h1_0000_0000 +
                                  64'($urandom_range(511)) * 64'h1000));
        iso_shootdowns++;
        turn++;
        wait_cycles(100);
      end
    end
  join_none
endtask

function automatic int percentile_99(int values[$]);
  int index;
  values.sort();
  if (values.size() == 0) return 0;
  index = (values.size() * 99 + 99) / 100 - 1;
  return values[index];
endfunction

// With capped clear the maxima stay at reset and the rise is only reported
task automatic test_iso_target(bit capped);
  bit [63:0] b_pages[$];
  int latencies[2][$];
  int aborts[2];
  int p99[2];
  int rise_permille;
  int lookups;
  string name;
  name = capped ? "isolation" : "isolation, walkers shared";
  if (!$value$plusargs("ISO_LOOKUPS=%d", lookups)) lookups = 300;
  iso_trace_on = $test$plusargs("ISO_TRACE");
  for (int c = 0; c < CORES; c++) begin
    iso_cores[c < CORES / 2 ? 0 : 1].push_back(c);
    iso_lines[c] = tx_area(4);
  end
  for (int vm = 0; vm < 2; vm++) begin
    iso_guests[vm] = new_guest(ATP_SV48, 14'(vm == 0 ? 'h0a1 : 'h0b2));
    iso_spaces[vm] = new_space(ATP_SV39);
  end
  for (int slot = 0; slot < iso_cores[0].size(); slot++) begin
    void'(fresh_pages(iso_spaces[0], 64'h0000_0030_0000_0000 + 64'(slot) * 64'h1_0000_0000, 512));
  end
  b_pages = fresh_pages(iso_spaces[1], 64'h0000_0010_0000_0000, 96);
  for (int vm = 0; vm < 2; vm++) iso_guests[vm].identity(DATA_BASE, next_data_pa - DATA_BASE);

  // VM B's stream, drawn once: hot pages often, the rest now and then
  iso_stream.delete();
  for (int i = 0; i < iso_cores[1].size(); i++) begin
    for (int n = 0; n < lookups; n++) begin
      skh_iso_lookup_t item;
      int pick;
      pick = chance(85) ? $urandom_range(23) : $urandom_range(b_pages.size() - 1);
      item.core = iso_cores[1][i];
      item.lane = n % 3 == 0 ? LANE_ITLB : n % 3 == 1 ? LANE_DTLB0 : LANE_DTLB1;
      item.va = b_pages[pick] + 64'($urandom_range(511) * 8);
      item.tx = 1'b0;
      iso_stream.push_back(item);
    end
  end

  for (int phase = 0; phase < 2; phase++) begin
    pulse_reset(3);
    wait_cycles(10);
    iso_program(capped);
    iso_stop = 1'b0;
    if (iso_trace_on) iso_trace_start(phase);
    if (phase == 1) begin
      iso_vm_a();
      wait_cycles(300);
    end
    iso_vm_b();
    latencies[phase] = iso_latencies;
    aborts[phase] = iso_aborts;
    iso_stop = 1'b1;
    wait_all_idle();
    p99[phase] = percentile_99(latencies[phase]);
    if (iso_trace_on) iso_trace_report(phase);
  end

  rise_permille = p99[0] == 0 ? 0 : (p99[1] - p99[0]) * 1000 / p99[0];
  $display("%s: VM B p99 %0d cycles with VM A idle, %0d cycles with VM A active, rise %0s%0d.%0d%% (target 25%%%0s)",
           name, p99[0], p99[1], rise_permille < 0 ? "-" : "",
           (rise_permille < 0 ? -rise_permille : rise_permille) / 10,
           (rise_permille < 0 ? -rise_permille : rise_permille) % 10,
           capped ? "" : ", reported only");
  $display("%s: %0d VM B lookups a phase, %0d VM A shootdowns, VM B aborts %0d then %0d", name,
           latencies[0].size(), iso_shootdowns, aborts[0], aborts[1]);
  if (iso_shootdowns == 0) fail("VM A issued no shootdown");
  if (capped && rise_permille > 250) begin
    fail($sformatf("VM B's p99 rose by %0d.%0d%%, above 25%%", rise_permille / 10, rise_permille % 10));
  end
  if (aborts[1] != 0) fail($sformatf("%0d VM B transactions aborted while VM A ran", aborts[1]));
  if (aborts[0] != 0) fail($sformatf("%0d VM B transactions aborted with VM A idle", aborts[0]));
  min_checks = latencies[0].size() + latencies[1].size();
endtask
