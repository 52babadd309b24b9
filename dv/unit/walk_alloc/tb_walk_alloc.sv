// Unit test of skh_walk_alloc: partition walker maxima beside the quotas
`ifndef TB_CORES
`define TB_CORES 8
`endif
`ifndef TB_WALKERS
`define TB_WALKERS 6
`endif

module tb_walk_alloc;

  `include "skh_defs.vh"

  localparam CORES = `TB_CORES;
  localparam WALKERS = `TB_WALKERS;
  localparam WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [MQ_ENTRIES-1:0] mq_wait;
  logic [MQ_ENTRIES*CORE_W-1:0] mq_core;
  logic [MQ_ENTRIES*PART_W-1:0] mq_part;
  logic [WALKERS-1:0] wk_busy;
  logic [WALKERS-1:0] wk_cancel_ok;
  logic [WALKERS*MQ_W-1:0] wk_mq;
  logic [CORES*QUOTA_W-1:0] core_quota;
  logic [PARTS*QUOTA_W-1:0] part_quota;
  logic [PARTS*QUOTA_W-1:0] part_max;

  // Settings as written, applied to the ports away from the clock edge
  logic [CORES*QUOTA_W-1:0] core_quota_set;
  logic [PARTS*QUOTA_W-1:0] part_quota_set;
  logic [PARTS*QUOTA_W-1:0] part_max_set;
  wire alloc_valid;
  wire [WALKERS-1:0] alloc_walker;
  wire [MQ_W-1:0] alloc_mq;
  wire alloc_cancel;
  wire [WALKERS-1:0] wk_over;

  skh_walk_alloc #(
      .CORES  (CORES),
      .WALKERS(WALKERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mq_wait_i(mq_wait),
      .mq_core_i(mq_core),
      .mq_part_i(mq_part),
      .wk_busy_i(wk_busy),
      .wk_cancel_ok_i(wk_cancel_ok),
      .wk_mq_i(wk_mq),
      .core_quota_i(core_quota),
      .part_quota_i(part_quota),
      .part_max_i(part_max),
      .alloc_valid_o(alloc_valid),
      .alloc_walker_o(alloc_walker),
      .alloc_mq_o(alloc_mq),
      .alloc_cancel_o(alloc_cancel),
      .wk_over_o(wk_over)
  );

  always #5 clk = ~clk;

  // Miss queue and walker model. An entry is free, waiting or walking; a
  // walker holds one entry for its latency, or until held back.
  bit used[MQ_ENTRIES];
  int entry_core[MQ_ENTRIES];
  int entry_part[MQ_ENTRIES];
  int walker_mq[WALKERS];
  int walker_left[WALKERS];
  bit busy[WALKERS];
  int walker_age[WALKERS];
  bit hold_walks;
  int p_miss;
  int miss_parts[$];
  int errors = 0;
  longint cycle = 0;
  int allocations = 0;
  int cancels = 0;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int quota_of(int p);
    return int'(part_quota[p*QUOTA_W+:QUOTA_W]);
  endfunction

  function automatic int max_of(int p);
    return int'(part_max[p*QUOTA_W+:QUOTA_W]);
  endfunction

  function automatic int held_part(int p);
    int count = 0;
    for (int w = 0; w < WALKERS; w++) begin
      if (wk_busy[w] && entry_part[walker_mq[w]] == p) count++;
    end
    return count;
  endfunction

  function automatic int held_core(int c);
    int count = 0;
    for (int w = 0; w < WALKERS; w++) begin
      if (wk_busy[w] && entry_core[walker_mq[w]] == c) count++;
    end
    return count;
  endfunction

  // Waiting misses as the specification counts them: only those of a
  // partition below its maximum
  function automatic bit counted(int e);
    return mq_wait[e] && held_part(entry_part[e]) < max_of(entry_part[e]);
  endfunction

  function automatic bit other_part_counted(int p);
    for (int e = 0; e < MQ_ENTRIES; e++) if (counted(e) && entry_part[e] != p) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit other_core_counted(int c);
    for (int e = 0; e < MQ_ENTRIES; e++) if (counted(e) && entry_core[e] != c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int free_walkers();
    return WALKERS - $countones(wk_busy);
  endfunction

  // Drive the model's view onto the ports
  function automatic void show();
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      bit owned = 1'b0;
      for (int w = 0; w < WALKERS; w++) if (busy[w] && walker_mq[w] == e) owned = 1'b1;
      mq_wait[e] = used[e] && !owned;
      mq_core[e*CORE_W+:CORE_W] = CORE_W'(entry_core[e]);
      mq_part[e*PART_W+:PART_W] = PART_W'(entry_part[e]);
    end
    for (int w = 0; w < WALKERS; w++) begin
      wk_mq[w*MQ_W+:MQ_W] = MQ_W'(walker_mq[w]);
      wk_busy[w] = busy[w];
      wk_cancel_ok[w] = busy[w] && walker_age[w] >= 2;
    end
    core_quota = core_quota_set;
    part_quota = part_quota_set;
    part_max = part_max_set;
  endfunction

  // Checks of the cycle's decision, against the rules of the specification
  task automatic check_decision();
    int p;
    int c;
    int victim;
    if (!alloc_valid) begin
      // A free walker and a counted miss whose core and partition may start
      if (free_walkers() > 0) begin
        for (int e = 0; e < MQ_ENTRIES; e++) begin
          p = entry_part[e];
          c = entry_core[e];
          if (counted(e) && (held_part(p) < quota_of(p) || !other_part_counted(p)) &&
              (held_core(c) < int'(core_quota[c*QUOTA_W+:QUOTA_W]) || !other_core_counted(c))) begin
            fail($sformatf("walker free and entry %0d (core %0d, partition %0d) may start, none started",
                           e, c, p));
            break;
          end
        end
      end
      return;
    end
    if (!mq_wait[alloc_mq]) fail($sformatf("entry %0d started that was not waiting", alloc_mq));
    p = entry_part[alloc_mq];
    c = entry_core[alloc_mq];
    if (!counted(alloc_mq)) begin
      fail($sformatf("partition %0d holds %0d walkers, maximum %0d, and got another", p,
                     held_part(p), max_of(p)));
    end
    if ($countones(alloc_walker) != 1) fail("allocation names no single walker");
    if (alloc_cancel) begin
      victim = -1;
      for (int w = 0; w < WALKERS; w++) if (alloc_walker[w]) victim = w;
      if (free_walkers() != 0) fail("walk cancelled while a walker was free");
      if (victim >= 0) begin
        int vp = entry_part[walker_mq[victim]];
        int vc = entry_core[walker_mq[victim]];
        if (!wk_busy[victim] || !wk_cancel_ok[victim]) fail("cancelled a walker that may not be cancelled");
        if (!((held_part(vp) > quota_of(vp) && other_part_counted(vp)) ||
              (held_core(vc) > int'(core_quota[vc*QUOTA_W+:QUOTA_W]) && other_core_counted(vc)))) begin
          fail($sformatf("walk of core %0d, partition %0d cancelled within both quotas", vc, vp));
        end
      end
    end else if (wk_busy[$clog2(alloc_walker)]) begin
      fail("allocation to a busy walker without a cancel");
    end
  endtask

  // One edge of the model
  task automatic step();
    @(negedge clk);
    show();
    #1;
    check_decision();
    @(posedge clk);
    cycle++;
    for (int w = 0; w < WALKERS; w++) begin
      if (alloc_valid && alloc_walker[w]) begin
        walker_mq[w] = int'(alloc_mq);
        walker_left[w] = $urandom_range(4, 40);
        walker_age[w] = 0;
        busy[w] = 1'b1;
      end else if (busy[w]) begin
        walker_age[w]++;
        if (!hold_walks && --walker_left[w] <= 0) begin
          busy[w] = 1'b0;
          used[walker_mq[w]] = 1'b0;
        end
      end
    end
    if (alloc_valid) begin
      allocations++;
      cancels += alloc_cancel;
    end
    if (miss_parts.size() != 0 && $urandom_range(0, 99) < p_miss) begin
      for (int e = 0; e < MQ_ENTRIES; e++) begin
        if (!used[e]) begin
          used[e] = 1'b1;
          entry_part[e] = miss_parts[$urandom_range(0, miss_parts.size() - 1)];
          entry_core[e] = $urandom_range(0, CORES - 1);
          break;
        end
      end
    end
  endtask

  task automatic settle(int cycles);
    repeat (cycles) step();
  endtask

  function automatic void set_part(int p, int quota, int maximum);
    part_quota_set[p*QUOTA_W+:QUOTA_W] = QUOTA_W'(quota);
    part_max_set[p*QUOTA_W+:QUOTA_W] = QUOTA_W'(maximum);
  endfunction

  // Fill free entries with misses of one partition and core
  function automatic void add_misses(int p, int c, int count);
    for (int e = 0; e < MQ_ENTRIES && count > 0; e++) begin
      if (!used[e]) begin
        used[e] = 1'b1;
        entry_part[e] = p;
        entry_core[e] = c;
        count--;
      end
    end
  endfunction

  task automatic drain();
    miss_parts.delete();
    hold_walks = 1'b0;
    defaults();
    for (int i = 0; i < 2000; i++) begin
      bit any = 1'b0;
      foreach (used[e]) any |= used[e];
      if (!any) return;
      step();
    end
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (used[e]) $display("entry %0d core %0d partition %0d waiting %0d", e, entry_core[e], entry_part[e], mq_wait[e]);
    end
    for (int w = 0; w < WALKERS; w++) $display("walker %0d busy %0d entry %0d left %0d", w, busy[w], walker_mq[w], walker_left[w]);
    fail("model did not drain");
  endtask

  function automatic void defaults();
    for (int c = 0; c < CORES; c++) core_quota_set[c*QUOTA_W+:QUOTA_W] = 4'd15;
    for (int p = 0; p < PARTS; p++) set_part(p, 15, WALKERS);
  endfunction

  // A partition alone never holds more than its maximum, and the walkers it
  // may not take stay free for the next partition that misses
  task automatic test_idle_partitions();
    int most;
    defaults();
    set_part(1, 15, 2);
    hold_walks = 1'b1;
    add_misses(1, 0, 8);
    settle(20);
    most = held_part(1);
    if (most != 2) fail($sformatf("lone partition at maximum 2 holds %0d walkers", most));
    if (cancels != 0) fail("walk cancelled with free walkers");
    add_misses(2, 1, 3);
    settle(10);
    if (held_part(2) != (WALKERS - 2 < 3 ? WALKERS - 2 : 3)) begin
      fail($sformatf("idle walkers not taken by partition 2: it holds %0d", held_part(2)));
    end
    if (held_part(1) != 2) fail($sformatf("partition 1 holds %0d walkers, maximum 2", held_part(1)));
    drain();
  endtask

  // A busy partition over its quota keeps its walks while the other one waits
  // only at its maximum, and loses one as soon as the other is below it
  task automatic test_busy_partitions();
    int cancels_before;
    defaults();
    if (WALKERS < 4) return;
    set_part(1, 1, 1);
    set_part(2, 1, WALKERS);
    hold_walks = 1'b1;
    add_misses(2, 2, WALKERS);
    settle(WALKERS + 4);
    add_misses(1, 3, 1);
    settle(4);
    if (held_part(1) != 1 || held_part(2) != WALKERS - 1) begin
      fail($sformatf("partition 1 below its maximum did not take a walk from the one over quota: %0d and %0d",
                     held_part(1), held_part(2)));
    end
    add_misses(1, 3, 3);
    cancels_before = cancels;
    settle(30);
    if (cancels != cancels_before) fail("walk cancelled for a partition at its maximum");
    if (held_part(2) != WALKERS - 1) begin
      fail($sformatf("partition 2 lost walks to a partition at its maximum: holds %0d", held_part(2)));
    end
    drain();
  endtask

  // A maximum lowered below what a partition holds cancels nothing, and the
  // partition starts no walk until it is below the new maximum
  task automatic test_lowered();
    int cancels_before;
    defaults();
    hold_walks = 1'b1;
    add_misses(1, 0, 10);
    settle(WALKERS + 4);
    if (held_part(1) != WALKERS) fail($sformatf("partition 1 alone holds %0d walkers", held_part(1)));
    cancels_before = cancels;
    set_part(1, 15, 2);
    settle(20);
    if (cancels != cancels_before || held_part(1) != WALKERS) fail("lowered maximum took walks away");
    hold_walks = 1'b0;
    for (int i = 0; i < 400; i++) begin
      step();
      if (held_part(1) > 2 && allocations > 0 && alloc_valid) fail("partition above its new maximum started a walk");
    end
    drain();
  endtask

  // Random misses of all partitions under random quotas and maxima
  task automatic test_random(int cycles);
    defaults();
    for (int p = 0; p < PARTS; p++) set_part(p, $urandom_range(0, WALKERS), $urandom_range(1, WALKERS));
    for (int c = 0; c < CORES; c++) core_quota_set[c*QUOTA_W+:QUOTA_W] = QUOTA_W'($urandom_range(1, 3));
    miss_parts = '{0, 1, 2, 3};
    p_miss = 60;
    for (int i = 0; i < cycles; i++) begin
      if (i % 2000 == 1999) begin
        int p = $urandom_range(0, PARTS - 1);
        set_part(p, $urandom_range(0, WALKERS), $urandom_range(1, WALKERS));
      end
      step();
    end
    drain();
  endtask

  initial begin
    foreach (used[e]) begin
      used[e] = 1'b0;
      entry_core[e] = 0;
      entry_part[e] = 0;
    end
    foreach (walker_mq[w]) begin
      walker_mq[w] = 0;
      walker_left[w] = 0;
      busy[w] = 1'b0;
      walker_age[w] = 0;
    end
    wk_busy = '0;
    wk_cancel_ok = '0;
    hold_walks = 1'b0;
    p_miss = 0;
    defaults();
    show();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    test_idle_partitions();
    test_busy_partitions();
    test_lowered();
    test_random(40000);

    $display("tb_walk_alloc: %0d allocations, %0d cancels", allocations, cancels);
    if (allocations == 0 || cancels == 0) fail("no allocation or no cancel seen");
    if (errors == 0) $display("PASS tb_walk_alloc CORES=%0d WALKERS=%0d", CORES, WALKERS);
    else $fatal(1, "FAIL tb_walk_alloc: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
