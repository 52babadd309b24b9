// Progress of misses under core quotas of 0, included in tb_top

localparam int QUOTA_MISSES = 4;

bit [63:0] quota_next_base = 64'h0000_0070_0000_0000;

function automatic bit is_quota_test(string name);
  return name == "quota_zero";
endfunction

task automatic run_quota_test(string name);
  if (CORES != 2) $fatal(1, "%s is written for two cores", name);
  build_reg_table();
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  test_quota_zero();
endtask

// One Sv48 walk alone by the Timing section: 8 cycles until its entry waits,
// 3 to its start, then for each of the four levels 2 cycles to the memory
// port, the home latency, a second beat and 4 cycles to the check, and 3 more
// to offer the result and answer the L1.
function automatic int quota_walk_alone();
  return 8 + 3 + 4 * (2 + home.latency + 1 + 4) + 3;
endfunction

// Every walk of a round run one after another, doubled for the home's random
// response gaps and the REQ arbitration
function automatic int quota_bound(int walks);
  return 2 * walks * quota_walk_alone();
endfunction

task automatic quota_set(int quota[2], string what);
  for (int c = 0; c < CORES; c++) begin
    bit [31:0] value;
    reg_write(reg_offset("CORE_QUOTA", c), 32'(quota[c]), what);
    reg_read(reg_offset("CORE_QUOTA", c), value, what);
    if (value != 32'(quota[c])) begin
      fail($sformatf("%s: CORE_QUOTA[%0d] reads %0d after a write of %0d", what, c, value, quota[c]));
    end
  end
endtask

// Fresh pages on both cores, queued in one step so that both cores miss at once
function automatic void quota_round(skh_space spaces[2], int count, ref skh_lookup items[$]);
  for (int c = 0; c < CORES; c++) begin
    for (int i = 0; i < count; i++) begin
      skh_lookup item;
      skh_lane_e lane;
      bit [43:0] ppn;
      bit [63:0] va;
      va = quota_next_base + 64'(c) * 64'h1_0000_0000 + 64'(i) * 64'h1000;
      ppn = data_ppn(12);
      spaces[c].map(va, ppn, 12, PF_RWXAD);
      lane = i % 3 == 0 ? LANE_ITLB : i % 3 == 1 ? LANE_DTLB0 : LANE_DTLB1;
      item = cores[c].lookup(lane, spaces[c].ctx(), va + 64'h80,
                             lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD);
      item.want_fault = int'(FLT_NONE);
      item.want_pa_set = 1'b1;
      item.want_pa = page_pa(ppn, 12, va + 64'h80);
      items.push_back(item);
    end
  end
  quota_next_base += 64'h10_0000_0000;
endfunction

// The same lookups again, which the L1s should now answer
function automatic void quota_repeat(skh_lookup done[$], ref skh_lookup items[$]);
  foreach (done[i]) begin
    skh_lookup item;
    item = cores[done[i].core].lookup(done[i].lane, done[i].ctx, done[i].va, done[i].acc);
    item.want_fault = int'(FLT_NONE);
    item.want_pa_set = 1'b1;
    item.want_pa = done[i].want_pa;
    items.push_back(item);
  end
endfunction

function automatic bit quota_all_answered(skh_lookup items[$]);
  foreach (items[i]) if (!items[i].answered) return 1'b0;
  return 1'b1;
endfunction

// Waits until every lookup is answered or the bound has passed since start.
// Prints each answer beside the reference model's translation and returns the
// lookups still open.
task automatic quota_wait(string what, skh_lookup items[$], longint unsigned start, int bound,
                          ref skh_lookup open[$]);
  int worst[2];
  while (!quota_all_answered(items) && cycle - start < longint'(bound)) @(posedge clk);
  worst = '{0, 0};
  open.delete();
  foreach (items[i]) begin
    skh_xlate_t choices[$];
    skh_lookup item;
    item = items[i];
    ref_model.translate_window(item.ctx, item.va, item.acc, cycle, cycle, choices);
    if (item.answered) begin
      $display("%s: core %0d %s va %h pa %h fault %0d, model pa %h, %0d cycles", what, item.core,
               item.lane.name(), item.va, item.paddr, item.fault, choices[0].pa, item.latency);
      if (item.latency > worst[item.core]) worst[item.core] = item.latency;
    end else begin
      $display("%s: core %0d %s va %h not answered, model pa %h", what, item.core,
               item.lane.name(), item.va, choices[0].pa);
      open.push_back(item);
    end
  end
  $display("%s: worst latency core 0 %0d, core 1 %0d, %0d of %0d open after %0d cycles (bound %0d)",
           what, worst[0], worst[1], open.size(), items.size(), cycle - start, bound);
  foreach (open[i]) begin
    fail($sformatf("%s: core %0d %s va %h not answered within %0d cycles", what, open[i].core,
                   open[i].lane.name(), open[i].va, bound));
  end
endtask

task automatic test_quota_zero();
  skh_space spaces[2];
  skh_lookup items[$];
  skh_lookup open[$];
  skh_lookup done[$];
  int bound;
  int checked;
  longint unsigned start;
  for (int c = 0; c < CORES; c++) spaces[c] = new_space(ATP_SV48);
  bound = quota_bound(CORES * QUOTA_MISSES);
  $display("quota zero: %0d misses a core, one walk alone about %0d cycles, bound %0d cycles",
           QUOTA_MISSES, quota_walk_alone(), bound);

  // Both cores at quota 0
  quota_set('{0, 0}, "both quotas 0");
  items.delete();
  quota_round(spaces, QUOTA_MISSES, items);
  start = cycle;
  quota_wait("both quotas 0", items, start, bound, open);

  // Lookups left open are released by the reset quotas, else by a block reset,
  // so that the later rounds still run
  if (open.size() != 0) begin
    skh_lookup still[$];
    quota_set('{int'(DEF_CORE_QUOTA), int'(DEF_CORE_QUOTA)}, "quotas restored");
    start = cycle;
    while (!quota_all_answered(open) && cycle - start < longint'(bound)) @(posedge clk);
    foreach (open[i]) if (!open[i].answered) still.push_back(open[i]);
    $display("both quotas 0: %0d of %0d open lookups answered within %0d cycles of the restore",
             open.size() - still.size(), open.size(), cycle - start);
    if (still.size() != 0) begin
      fail($sformatf("%0d lookups still open after the quotas were restored, the block is reset",
                     still.size()));
      pulse_reset(3);
      wait_cycles(10);
    end
  end

  // One core at 0 beside one at the reset quota, both ways round
  for (int zero = 0; zero < CORES; zero++) begin
    string what;
    int quota[2];
    what = $sformatf("core %0d quota 0, core %0d quota %0d", zero, 1 - zero, DEF_CORE_QUOTA);
    quota[zero] = 0;
    quota[1-zero] = int'(DEF_CORE_QUOTA);
    quota_set(quota, what);
    items.delete();
    quota_round(spaces, QUOTA_MISSES, items);
    start = cycle;
    quota_wait(what, items, start, bound, open);
    checked += items.size();
  end

  // Reset quotas, fresh misses and then the same pages again
  quota_set('{int'(DEF_CORE_QUOTA), int'(DEF_CORE_QUOTA)}, "quotas restored");
  items.delete();
  quota_round(spaces, QUOTA_MISSES, items);
  start = cycle;
  quota_wait("quotas restored, misses", items, start, bound, open);
  done = items;
  items.delete();
  quota_repeat(done, items);
  start = cycle;
  quota_wait("quotas restored, repeats", items, start, bound, open);
  checked += done.size() + items.size();

  min_checks = checked;
endtask
