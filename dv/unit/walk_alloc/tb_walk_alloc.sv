// Unit test of skh_walk_alloc against a model of the walker allocation rules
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
  localparam COUNT_W = 4;
  localparam WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [MQ_ENTRIES-1:0] mq_wait;
  logic [MQ_ENTRIES*CORE_W-1:0] mq_core;
  logic [MQ_ENTRIES*PART_W-1:0] mq_part;
  logic [WALKERS-1:0] wk_busy;
  logic [WALKERS-1:0] wk_cancel_ok;
  logic [WALKERS-1:0] wk_stale;
  logic [CORES*QUOTA_W-1:0] core_quota;
  logic [PARTS*QUOTA_W-1:0] part_quota;
  logic [PARTS*QUOTA_W-1:0] part_max;

  wire alloc_valid;
  wire [WALKERS-1:0] alloc_walker;
  wire [MQ_W-1:0] alloc_mq;
  wire [CORE_W-1:0] alloc_core;
  wire [PART_W-1:0] alloc_part;
  wire alloc_cancel;
  wire [WALKERS-1:0] start;
  wire [WALKERS-1:0] wk_over;
  wire [WALKERS-1:0] wk_charged;
  wire [WALKERS*CORE_W-1:0] wk_charge_core;
  wire [WALKERS*PART_W-1:0] wk_charge_part;
  wire [WALKERS*MQ_W-1:0] wk_charge_mq;
  wire [WALKERS-1:0] wk_release;
  wire [CORES*COUNT_W-1:0] core_count;
  wire [PARTS*COUNT_W-1:0] part_count;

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
      .wk_stale_i(wk_stale),
      .core_quota_i(core_quota),
      .part_quota_i(part_quota),
      .part_max_i(part_max),
      .alloc_valid_o(alloc_valid),
      .alloc_walker_o(alloc_walker),
      .alloc_mq_o(alloc_mq),
      .alloc_core_o(alloc_core),
      .alloc_part_o(alloc_part),
      .alloc_cancel_o(alloc_cancel),
      .start_o(start),
      .wk_over_o(wk_over),
      .wk_charged_o(wk_charged),
      .wk_charge_core_o(wk_charge_core),
      .wk_charge_part_o(wk_charge_part),
      .wk_charge_mq_o(wk_charge_mq),
      .wk_release_o(wk_release),
      .core_count_o(core_count),
      .part_count_o(part_count)
  );

  always #5 clk = ~clk;

  // Walker model, timed like the walk engine: a walk loads in the cycle
  // after its start reaches the walker and shows busy from then on. It runs,
  // may wait on a compare-and-set, and ends through its done state.
  typedef enum int {
    WK_IDLE,
    WK_LOAD,
    WK_RUN,
    WK_CAS,
    WK_DONE
  } wk_phase_e;

  wk_phase_e phase[WALKERS];
  int walker_mq[WALKERS];
  int walker_left[WALKERS];
  int cas_left[WALKERS];
  bit stale_now[WALKERS];

  // A walk marked stale that keeps its walker while it re-reads its PTEs
  int marked_left[WALKERS];

  // Charges of the model: the core and partition of the entry at its start,
  // held until the cycle after the walker is seen idle or given a new walk
  bit charged[WALKERS];
  int charge_core[WALKERS];
  int charge_part[WALKERS];
  int charge_mq[WALKERS];
  longint charge_age[WALKERS];
  bit started_last[WALKERS];

  // Miss queue model
  bit used[MQ_ENTRIES];
  bit waits[MQ_ENTRIES];
  int rewait_in[MQ_ENTRIES];
  int hide_in[MQ_ENTRIES];
  int entry_core[MQ_ENTRIES];
  int entry_part[MQ_ENTRIES];
  // Entries that lead a transactional following entry of another core. The
  // allocator is not told, because such a walk is a victim like any other.
  bit led_tx[MQ_ENTRIES];

  // The queue's fields as shown in the cycle before, which the allocator's
  // copy holds in this one
  bit shown_wait[MQ_ENTRIES];
  int shown_core[MQ_ENTRIES];
  int shown_part[MQ_ENTRIES];

  int core_quota_set[CORES];
  int part_quota_set[PARTS];
  int part_max_set[PARTS];

  // Settings as the allocator's registers hold them, a cycle after the ports
  int core_quota_seen[CORES];
  int part_quota_seen[PARTS];
  int part_max_seen[PARTS];

  // Stimulus knobs
  bit hold_walks;
  int p_miss;
  int p_cas;
  int p_stale;
  int p_rewrite;
  int miss_parts[$];

  int errors = 0;
  longint used_sum = 0;
  longint busy_sum = 0;
  longint cycle = 0;
  int starts = 0;
  int cancels = 0;
  int swaps = 0;
  int drops = 0;
  int zero_turns = 0;
  int progress_waits = 0;
  bit alloc_cancel_seen;

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, what);
  endfunction

  // Outcome of a directed case, printed past the limit of the per-cycle checks
  function automatic void fail_case(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit busy_of(int w);
    return phase[w] != WK_IDLE;
  endfunction

  function automatic bit cancel_ok_of(int w);
    return phase[w] == WK_RUN;
  endfunction

  // Drive the model's state onto the ports
  function automatic void show();
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      mq_wait[e] = used[e] && waits[e];
      mq_core[e*CORE_W+:CORE_W] = CORE_W'(entry_core[e]);
      mq_part[e*PART_W+:PART_W] = PART_W'(entry_part[e]);
    end
    for (int w = 0; w < WALKERS; w++) begin
      wk_busy[w] = busy_of(w);
      wk_cancel_ok[w] = cancel_ok_of(w);
      wk_stale[w] = busy_of(w) && marked_left[w] > 0;
    end
    for (int c = 0; c < CORES; c++) core_quota[c*QUOTA_W+:QUOTA_W] = QUOTA_W'(core_quota_set[c]);
    for (int p = 0; p < PARTS; p++) begin
      part_quota[p*QUOTA_W+:QUOTA_W] = QUOTA_W'(part_quota_set[p]);
      part_max[p*QUOTA_W+:QUOTA_W]   = QUOTA_W'(part_max_set[p]);
    end
  endfunction

  // The rules of the interface specification, on the model's charges

  typedef struct {
    bit allowed[MQ_ENTRIES][WALKERS];
    bit may_start[MQ_ENTRIES];
    bit held[WALKERS];
    bit over[WALKERS];
    bit any_free;
    bit grows[MQ_ENTRIES];
    bit zero_turn[MQ_ENTRIES];
    bit movable[WALKERS];
    longint age[WALKERS];
  } judge_t;

  function automatic int count_core(int c);
    int n = 0;
    for (int w = 0; w < WALKERS; w++) if (charged[w] && charge_core[w] == c) n++;
    return n;
  endfunction

  function automatic int count_part(int p);
    int n = 0;
    for (int w = 0; w < WALKERS; w++) if (charged[w] && charge_part[w] == p) n++;
    return n;
  endfunction

  function automatic bit entry_waiting(int e);
    if (!shown_wait[e]) return 1'b0;
    for (int w = 0; w < WALKERS; w++) if (charged[w] && charge_mq[w] == e) return 1'b0;
    return 1'b1;
  endfunction

  function automatic judge_t judge();
    judge_t j;
    bit part_waits[PARTS];
    bit core_waits[CORES];
    bit room[PARTS];
    bit zero_open;
    foreach (part_waits[p]) part_waits[p] = 1'b0;
    foreach (core_waits[c]) core_waits[c] = 1'b0;
    for (int p = 0; p < PARTS; p++) room[p] = count_part(p) < part_max_seen[p];
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (entry_waiting(e) && room[shown_part[e]]) begin
        core_waits[shown_core[e]] = 1'b1;
        // Only a partition below its quota holds the others back, and only
        // through a core below its own
        if (count_part(shown_part[e]) < part_quota_seen[shown_part[e]] &&
            count_core(shown_core[e]) < core_quota_seen[shown_core[e]])
          part_waits[shown_part[e]] = 1'b1;
      end
    end

    // A core at quota 0 with no walker may take a free walker while no other
    // waiting core is below its quota or at quota 0 holding a walker
    zero_open = 1'b1;
    foreach (core_waits[c]) begin
      if (core_waits[c] && (count_core(c) < core_quota_seen[c] ||
                            (core_quota_seen[c] == 0 && count_core(c) != 0)))
        zero_open = 1'b0;
    end

    j.any_free = 1'b0;
    for (int w = 0; w < WALKERS; w++) begin
      bit other_core = 1'b0;
      bit other_part = 1'b0;
      bit swap_claim;
      if (!charged[w]) j.any_free = 1'b1;
      j.age[w] = charge_age[w];
      j.movable[w] = charged[w] && cancel_ok_of(w) && marked_left[w] == 0 && !started_last[w];
      // Only a core below its own quota has a claim on a walk beyond a core quota
      for (int c = 0; c < CORES; c++) begin
        if (c != charge_core[w] && core_waits[c] && count_core(c) < core_quota_seen[c])
          other_core = 1'b1;
      end
      for (int p = 0; p < PARTS; p++) if (p != charge_part[w] && part_waits[p]) other_part = 1'b1;
      j.held[w] = charged[w] &&
          ((count_core(charge_core[w]) > core_quota_seen[charge_core[w]] && other_core) ||
           (count_part(charge_part[w]) > part_quota_seen[charge_part[w]] && other_part));

      // A core below its quota that could swap with the walk, were it not
      // stale, has a claim on it even when the partition is full
      swap_claim = 1'b0;
      for (int e = 0; e < MQ_ENTRIES; e++) begin
        if (entry_waiting(e) && shown_part[e] == charge_part[w] &&
            count_core(shown_core[e]) < core_quota_seen[shown_core[e]])
          swap_claim = 1'b1;
      end
      j.over[w] = j.held[w] ||
          (charged[w] && count_core(charge_core[w]) > core_quota_seen[charge_core[w]] && swap_claim);
    end
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      int c = shown_core[e];
      int p = shown_part[e];
      bit other_core = 1'b0;
      bit other_part = 1'b0;
      bit any_take = 1'b0;
      bit core_ok;
      for (int k = 0; k < CORES; k++) if (k != c && core_waits[k]) other_core = 1'b1;
      for (int k = 0; k < PARTS; k++) if (k != p && part_waits[k]) other_part = 1'b1;
      j.grows[e] = room[p] && (count_part(p) < part_quota_seen[p] || !other_part);
      core_ok = count_core(c) < core_quota_seen[c] || !other_core;

      // Let in by the quota 0 rule alone: a free walker and never a victim
      j.zero_turn[e] = j.grows[e] && !core_ok && core_quota_seen[c] == 0 && count_core(c) == 0 &&
          zero_open;
      for (int w = 0; w < WALKERS; w++) begin
        if (j.zero_turn[e]) begin
          j.allowed[e][w] = !charged[w];
        end else if (j.grows[e]) begin
          j.allowed[e][w] = !charged[w] || (!j.any_free && j.held[w] && j.movable[w]);
        end else begin
          j.allowed[e][w] = j.movable[w] && charge_part[w] == p && charge_core[w] != c &&
              count_core(charge_core[w]) > core_quota_seen[charge_core[w]];
        end
        any_take |= j.allowed[e][w];
      end
      if (j.grows[e]) begin
        j.may_start[e] = entry_waiting(e) && room[p] && (core_ok || j.zero_turn[e]) && any_take;
      end else begin
        j.may_start[e] = entry_waiting(e) && count_core(c) < core_quota_seen[c] && any_take;
      end
    end
    return j;
  endfunction

  // A victim may still be taken in the pick cycle: free now, or still running
  // the same walk, not ended, not stale and not on its compare-and-set. The
  // entry is checked on the copy, which shows the judge cycle's queue. A walk
  // that gives up its walker in the pick cycle itself does so as the cancel
  // lands, and counts as a cancel.
  function automatic bit pick_valid(int e, int w, bit was_free, int e_core, int e_part);
    if (!shown_wait[e] || shown_core[e] != e_core || shown_part[e] != e_part) return 1'b0;
    if (was_free) return 1'b1;
    if (!busy_of(w)) return 1'b1;
    return cancel_ok_of(w) && marked_left[w] == 0;
  endfunction

  judge_t judged;
  judge_t judged_prev;
  bit judged_charged[WALKERS];
  int judged_core[MQ_ENTRIES];
  int judged_part[MQ_ENTRIES];
  int pick_core[MQ_ENTRIES];
  int pick_part[MQ_ENTRIES];
  bit pick_on;
  bit start_prev;
  bit all_valid;
  bit expect_drop;
  bit pending_check;
  judge_t check_judge;
  bit check_free[WALKERS];
  bit check_busy[WALKERS];
  bit check_valid[MQ_ENTRIES][WALKERS];

  // Checks at the start shown on alloc_valid, of the pick a cycle earlier
  task automatic check_start();
    int e;
    int w;
    int youngest;
    e = int'(alloc_mq);
    w = -1;
    for (int k = 0; k < WALKERS; k++) if (alloc_walker[k]) w = k;
    if ($countones(alloc_walker) != 1) begin
      fail("start names no single walker");
      return;
    end
    if (!check_judge.may_start[e])
      fail($sformatf("entry %0d started, not eligible in the judge cycle", e));
    if (!check_judge.allowed[e][w])
      fail($sformatf("entry %0d took walker %0d, which it may not take", e, w));
    if (!check_valid[e][w])
      fail($sformatf("entry %0d started on walker %0d after it became invalid", e, w));
    if (alloc_cancel != check_busy[w]) begin
      fail($sformatf(
           "cancel flag %0d for walker %0d, which was %s in the pick cycle",
           alloc_cancel,
           w,
           check_busy[w] ? "busy" : "free"
           ));
    end
    if (int'(alloc_core) != pick_core[e] || int'(alloc_part) != pick_part[e]) begin
      fail("start charged to another core or partition than its entry's");
    end
    if (!check_free[w]) begin
      // The youngest of the walks that this entry may take
      youngest = -1;
      for (int k = 0; k < WALKERS; k++) begin
        if (check_judge.allowed[e][k] && !check_free[k] &&
            (youngest < 0 || check_judge.age[k] > check_judge.age[youngest])) begin
          youngest = k;
        end
      end
      if (youngest != w)
        fail($sformatf("entry %0d took walker %0d, the youngest it may take is %0d", e, w, youngest
             ));
      if (!check_judge.grows[e]) swaps++;
    end
    if (check_judge.zero_turn[e]) zero_turns++;
  endtask

  // One cycle: drive, check, then advance the model at the edge
  task automatic step();
    @(negedge clk);
    show();
    #1;
    cycle++;

    // Charges and counts
    for (int c = 0; c < CORES; c++) begin
      if (int'(core_count[c*COUNT_W+:COUNT_W]) != count_core(c)) begin
        fail($sformatf(
             "core %0d count %0d, model %0d", c, core_count[c*COUNT_W+:COUNT_W], count_core(c)));
      end
    end
    for (int p = 0; p < PARTS; p++) begin
      if (int'(part_count[p*COUNT_W+:COUNT_W]) != count_part(p)) begin
        fail($sformatf(
             "partition %0d count %0d, model %0d", p, part_count[p*COUNT_W+:COUNT_W], count_part(p)
             ));
      end
    end
    for (int w = 0; w < WALKERS; w++) begin
      if (wk_charged[w] != charged[w])
        fail($sformatf("walker %0d charged %0d, model %0d", w, wk_charged[w], charged[w]));
      if (cycle > 2 && wk_over[w] != judged.over[w]) begin
        fail($sformatf("walker %0d over %0d, model %0d", w, wk_over[w], judged.over[w]));
      end
    end

    // The start of the last pick
    if (alloc_valid != pending_check)
      fail($sformatf("start %0d, model expected %0d", alloc_valid, pending_check));
    if (alloc_valid && pending_check) check_start();

    // This cycle's pick, judged in the last cycle
    pick_on = !start_prev;
    all_valid = 1'b1;
    expect_drop = 1'b1;
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      for (int w = 0; w < WALKERS; w++) begin
        check_valid[e][w] = judged.allowed[e][w] && judged.may_start[e] &&
            pick_valid(e, w, !judged_charged[w], judged_core[e], judged_part[e]);
        if (judged.may_start[e] && judged.allowed[e][w]) begin
          if (!check_valid[e][w]) all_valid = 1'b0;
          else expect_drop = 1'b0;
        end
      end
    end
    if ((start != '0) && !pick_on) fail("walks started in two cycles in a row");
    if ((start != '0) && expect_drop)
      fail("start although every eligible entry or its walker became invalid");
    if (pick_on && (start == '0) && all_valid && !expect_drop)
      fail("an eligible entry whose walker is still valid was not started");
    if ((start == '0) && pick_on && !expect_drop && !all_valid) drops++;
    check_judge = judged;
    pick_core   = judged_core;
    pick_part   = judged_part;
    for (int w = 0; w < WALKERS; w++) begin
      check_free[w] = !judged_charged[w];
      check_busy[w] = busy_of(w);
    end
    start_prev = (start != '0);
    pending_check = (start != '0);

    // Judge cycle of the next pick
    judged_prev = judged;
    judged = judge();
    for (int w = 0; w < WALKERS; w++) judged_charged[w] = charged[w];
    core_quota_seen = core_quota_set;
    part_quota_seen = part_quota_set;
    part_max_seen   = part_max_set;
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      judged_core[e] = shown_core[e];
      judged_part[e] = shown_part[e];
    end
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      shown_wait[e] = mq_wait[e];
      shown_core[e] = entry_core[e];
      shown_part[e] = entry_part[e];
    end
    if (dut.u_alloc_chk.eligible_free && !dut.u_alloc_chk.free_start) progress_waits++;

    @(posedge clk);
    advance();
  endtask

  // Model at the clock edge
  task automatic advance();
    bit seen_idle[WALKERS];
    for (int w = 0; w < WALKERS; w++) seen_idle[w] = !busy_of(w) && !started_last[w];

    // Charges of the pick, from the start outputs of this cycle
    for (int w = 0; w < WALKERS; w++) begin
      started_last[w] = start[w];
      if (start[w]) begin
        // The entry shows on alloc_mq after the edge, checked against the pick
        charged[w] = 1'b1;
        charge_age[w] = cycle;
      end else if (charged[w] && seen_idle[w]) begin
        charged[w] = 1'b0;
      end
    end

    // Walkers
    for (int w = 0; w < WALKERS; w++) begin
      if (marked_left[w] > 0) marked_left[w]--;
      if (alloc_valid && alloc_walker[w]) begin
        marked_left[w] = 0;
        // A cancel and a stale mark in one cycle return the entry once
        if (busy_of(w) || stale_now[w]) rewait_in[walker_mq[w]] = 2;
        phase[w] = WK_LOAD;
        walker_mq[w] = int'(alloc_mq);
        walker_left[w] = $urandom_range(4, 40);
        hide_in[alloc_mq] = 2;
      end else if (stale_now[w]) begin
        // A stale walk beyond its quota gives its walker up
        phase[w] = WK_IDLE;
        marked_left[w] = 0;
        rewait_in[walker_mq[w]] = 2;
      end else begin
        case (phase[w])
          WK_LOAD: phase[w] = WK_RUN;
          WK_RUN: begin
            if (!hold_walks) begin
              if (--walker_left[w] <= 0) begin
                phase[w] = WK_DONE;
                walker_left[w] = $urandom_range(1, 3);
              end else if ($urandom_range(0, 99) < p_cas) begin
                phase[w] = WK_CAS;
                cas_left[w] = $urandom_range(1, 6);
              end
            end
          end
          WK_CAS:  if (--cas_left[w] <= 0) phase[w] = WK_RUN;
          WK_DONE: begin
            if (--walker_left[w] <= 0) begin
              phase[w] = WK_IDLE;
              used[walker_mq[w]] = 1'b0;
              led_tx[walker_mq[w]] = 1'b0;
            end
          end
          default: ;
        endcase
      end
      stale_now[w] = 1'b0;
    end

    // Entries
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (hide_in[e] > 0 && --hide_in[e] == 0) waits[e] = 1'b0;
      if (rewait_in[e] > 0 && --rewait_in[e] == 0) waits[e] = 1'b1;
    end

    // New misses, leaders, stale marks and partition rewrites
    if (miss_parts.size() != 0 && $urandom_range(0, 99) < p_miss) begin
      int e = $urandom_range(0, MQ_ENTRIES - 1);
      if (!used[e] && rewait_in[e] == 0 && hide_in[e] == 0) begin
        used[e] = 1'b1;
        waits[e] = 1'b1;
        led_tx[e] = 1'b0;
        entry_part[e] = miss_parts[$urandom_range(0, miss_parts.size()-1)];
        entry_core[e] = $urandom_range(0, CORES - 1);
      end
    end
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (used[e] && !waits[e] && $urandom_range(0, 9999) < p_rewrite) begin
        entry_part[e] = $urandom_range(0, PARTS - 1);
      end
      // A waiting entry answered and taken by a new miss at one edge
      if (used[e] && waits[e] && $urandom_range(0, 9999) < p_rewrite) begin
        entry_part[e] = miss_parts[$urandom_range(0, miss_parts.size()-1)];
        entry_core[e] = $urandom_range(0, CORES - 1);
      end
    end
    for (int w = 0; w < WALKERS; w++) begin
      if (phase[w] == WK_RUN && $urandom_range(0, 99) < p_stale) begin
        if (wk_over[w]) stale_now[w] = 1'b1;
        else marked_left[w] = $urandom_range(1, 8);
      end
    end
  endtask

  // The start shown on alloc_valid names the entry of the pick, whose core
  // and partition are those of its judge cycle
  always @(posedge clk) begin
    #2;
    if (alloc_valid) begin
      for (int w = 0; w < WALKERS; w++) begin
        if (alloc_walker[w]) begin
          charge_mq[w]   = int'(alloc_mq);
          charge_core[w] = pick_core[alloc_mq];
          charge_part[w] = pick_part[alloc_mq];
        end
      end
      starts++;
      cancels += alloc_cancel;
      alloc_cancel_seen = alloc_cancel;
    end
  end

  task automatic settle(int cycles);
    repeat (cycles) step();
  endtask

  function automatic void set_part(int p, int quota, int maximum);
    part_quota_set[p] = quota;
    part_max_set[p]   = maximum;
  endfunction

  function automatic void defaults();
    for (int c = 0; c < CORES; c++) core_quota_set[c] = 15;
    for (int p = 0; p < PARTS; p++) set_part(p, 15, WALKERS);
    p_cas = 0;
    p_stale = 0;
    p_rewrite = 0;
  endfunction

  // Misses of one partition and core in free entries
  function automatic void add_misses(int p, int c, int count);
    for (int e = 0; e < MQ_ENTRIES && count > 0; e++) begin
      if (!used[e] && rewait_in[e] == 0 && hide_in[e] == 0) begin
        used[e] = 1'b1;
        waits[e] = 1'b1;
        led_tx[e] = 1'b0;
        entry_part[e] = p;
        entry_core[e] = c;
        count--;
      end
    end
  endfunction

  function automatic int held_core(int c);
    return count_core(c);
  endfunction

  function automatic int held_part(int p);
    return count_part(p);
  endfunction

  // Walker holding the youngest walk of a core
  function automatic int youngest_of(int c);
    int y = -1;
    for (int w = 0; w < WALKERS; w++) begin
      if (charged[w] && charge_core[w] == c && (y < 0 || charge_age[w] > charge_age[y])) y = w;
    end
    return y;
  endfunction

  task automatic drain();
    miss_parts.delete();
    hold_walks = 1'b0;
    defaults();
    for (int i = 0; i < 4000; i++) begin
      bit any = 1'b0;
      foreach (used[e]) any |= used[e];
      foreach (charged[w]) any |= charged[w];
      if (!any) return;
      step();
    end
    fail("model did not drain");
  endtask

  // Fills every walker with core 0's walks in partition 0
  task automatic fill_core0(int p);
    hold_walks = 1'b1;
    add_misses(p, 0, WALKERS + 2);
    settle(3 * WALKERS + 6);
    if (held_core(0) != WALKERS) fail($sformatf("core 0 alone holds %0d walkers", held_core(0)));
  endtask

  // A partition alone never holds more than its maximum, and the walkers it
  // may not take stay free for the next partition that misses
  task automatic test_idle_partitions();
    defaults();
    set_part(1, 15, 2);
    hold_walks = 1'b1;
    add_misses(1, 0, 8);
    settle(30);
    if (held_part(1) != 2)
      fail($sformatf("lone partition at maximum 2 holds %0d walkers", held_part(1)));
    if (cancels != 0) fail("walk cancelled with free walkers");
    add_misses(2, 1, 3);
    settle(20);
    if (held_part(2) != (WALKERS - 2 < 3 ? WALKERS - 2 : 3)) begin
      fail($sformatf("idle walkers not taken by partition 2: it holds %0d", held_part(2)));
    end
    drain();
  endtask

  // Partitions at their quotas that both wait share the free walkers, quota 0
  // included
  task automatic test_parts_at_quota(int quota);
    int cancel_mark;
    int first;
    int second;
    defaults();
    if (quota > 0 && WALKERS < 2 * quota + 2) return;
    set_part(1, quota, WALKERS);
    set_part(2, quota, WALKERS);
    hold_walks = 1'b1;
    add_misses(1, 0, quota);
    add_misses(2, 1, quota);
    settle(4 * quota + 8);
    cancel_mark = cancels;
    add_misses(1, 0, WALKERS);
    add_misses(2, 1, WALKERS);
    settle(3 * WALKERS + 10);
    first  = held_part(1);
    second = held_part(2);
    if (first <= quota || second <= quota || first + second != WALKERS) begin
      fail($sformatf(
           "partitions at quota %0d hold %0d and %0d of %0d walkers", quota, first, second, WALKERS
           ));
    end
    if (cancels != cancel_mark)
      fail($sformatf("walk cancelled between partitions at quota %0d", quota));
    drain();
  endtask

  // Swap inside a partition at its maximum: core 1 takes core 0's youngest
  // walk, and the partition's count stays at its maximum
  task automatic test_swap_at_max();
    int victim;
    int start_mark;
    defaults();
    core_quota_set[0] = 1;
    core_quota_set[1] = 1;
    fill_core0(0);
    victim = youngest_of(0);
    start_mark = swaps;
    add_misses(0, 1, 2);
    settle(8);
    if (held_core(1) != 1)
      fail($sformatf("swap at the maximum: core 1 holds %0d walkers, quota 1", held_core(1)));
    if (held_part(0) != WALKERS) fail("swap changed the partition's count");
    if (swaps != start_mark + 1)
      fail($sformatf("swap at the maximum: %0d swaps", swaps - start_mark));
    if (!charged[victim] || charge_core[victim] != 1) begin
      fail($sformatf("swap at the maximum did not take core 0's youngest walk (walker %0d)", victim
           ));
    end
    // Core 1 is at its quota, so its second miss waits
    settle(20);
    if (held_core(1) != 1) fail("core 1 went past its quota by a swap");
    drain();
  endtask

  // Swap inside a partition at its quota while another partition waits below
  // its own, through core 3, which is below its core quota. Partition 1 was
  // granted last, so core 1's swap goes first, and core 3 then finds no walk
  // held beyond a quota.
  task automatic test_swap_at_quota();
    int start_mark;
    defaults();
    if (WALKERS < 4 || CORES < 4) return;
    core_quota_set[0] = 1;
    core_quota_set[1] = 1;
    core_quota_set[2] = WALKERS - 2;
    core_quota_set[3] = 1;
    set_part(0, 2, WALKERS);
    set_part(1, WALKERS - 1, WALKERS);
    hold_walks = 1'b1;
    add_misses(0, 0, 2);
    settle(10);
    add_misses(1, 2, WALKERS - 2);
    settle(3 * WALKERS);
    if (held_part(0) != 2 || held_part(1) != WALKERS - 2) begin
      fail($sformatf(
           "swap at the quota: partitions hold %0d and %0d before the test",
           held_part(
               0
           ),
           held_part(
               1
           )
           ));
    end
    start_mark = swaps;
    add_misses(1, 3, 1);
    add_misses(0, 1, 1);
    settle(20);
    if (swaps != start_mark + 1)
      fail($sformatf("swap at the quota: %0d swaps", swaps - start_mark));
    if (held_core(1) != 1 || held_part(0) != 2 || held_part(1) != WALKERS - 2) begin
      fail($sformatf(
           "swap at the quota: core 1 holds %0d, partitions %0d and %0d",
           held_core(
               1
           ),
           held_part(
               0
           ),
           held_part(
               1
           )
           ));
    end
    drain();
  endtask

  // A rewrite of the partition table moves no count
  task automatic test_rewrite();
    defaults();
    hold_walks = 1'b1;
    add_misses(1, 0, 1);
    add_misses(2, 1, 1);
    settle(16);
    if (held_part(1) != 1 || held_part(2) != 1)
      fail("partitions 1 and 2 did not get a walker each");
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (used[e] && entry_part[e] == 1) entry_part[e] = 3;
    end
    settle(10);
    if (int'(part_count[1*COUNT_W+:COUNT_W]) != 1 || int'(part_count[3*COUNT_W+:COUNT_W]) != 0) begin
      fail($sformatf(
           "partition rewrite moved counts: partition 1 %0d, partition 3 %0d",
           part_count[1*COUNT_W+:COUNT_W],
           part_count[3*COUNT_W+:COUNT_W]
           ));
    end
    drain();
  endtask

  // No walk is exempt as a leader: a walk that leads another core's
  // transactional following entry is taken by a swap like any other
  task automatic test_leader();
    int victim;
    defaults();
    core_quota_set[0] = 1;
    core_quota_set[1] = 1;
    fill_core0(0);
    victim = youngest_of(0);
    for (int w = 0; w < WALKERS; w++) led_tx[walker_mq[w]] = 1'b1;
    add_misses(0, 1, 1);
    settle(10);
    if (!charged[victim] || charge_core[victim] != 1)
      fail_case($sformatf("the youngest walk, a leader, was not taken (walker %0d)", victim));
    if (held_core(1) != 1) fail_case("core 1 did not swap with a leader's walk");
    drain();
  endtask

  // The victim changes between the judge and the pick cycle
  typedef enum int {
    EV_END,
    EV_MARK,
    EV_STALE_EARLY,
    EV_STALE,
    EV_CAS,
    EV_FREE,
    EV_UNWAIT
  } event_e;

  task automatic test_race(event_e ev);
    judge_t ahead;
    int victim;
    int entry;
    int start_mark;
    int guard;
    defaults();
    core_quota_set[0] = 1;
    core_quota_set[1] = 1;
    fill_core0(0);
    victim = youngest_of(0);
    add_misses(0, 1, 1);
    entry = -1;
    for (int e = 0; e < MQ_ENTRIES; e++) if (used[e] && entry_core[e] == 1) entry = e;
    guard = 0;
    if (ev == EV_STALE_EARLY || ev == EV_UNWAIT) begin
      // The stale mark comes in the judge cycle, so the walker is free by
      // the pick and is taken without a cancel. An entry that leaves waiting
      // in the judge cycle is missing from the copy that the pick reads.
      ahead = judge();
      while (!(ahead.may_start[entry] && ahead.allowed[entry][victim]) && guard < 20) begin
        step();
        guard++;
        ahead = judge();
      end
      if (ev == EV_UNWAIT) waits[entry] = 1'b0;
      else stale_now[victim] = 1'b1;
      step();
    end else begin
      do begin
        step();
        guard++;
      end while (!(judged.may_start[entry] && judged.allowed[entry][victim]) && guard < 20);
    end
    if (guard == 20) fail($sformatf("race %s: the swap was never judged", ev.name()));
    start_mark = starts;
    case (ev)
      EV_END: begin
        phase[victim] = WK_DONE;
        walker_left[victim] = 3;
      end
      EV_STALE:  stale_now[victim] = 1'b1;
      EV_MARK:   marked_left[victim] = 3;
      EV_CAS: begin
        phase[victim] = WK_CAS;
        cas_left[victim] = 3;
      end
      EV_FREE: begin
        phase[victim] = WK_IDLE;
        rewait_in[walker_mq[victim]] = 2;
      end
      default: ;
    endcase
    step();
    step();
    if (ev == EV_FREE || ev == EV_STALE_EARLY || ev == EV_STALE) begin
      if (starts != start_mark + 1) fail($sformatf("victim not taken after event %s", ev.name()));
      if (ev != EV_STALE && alloc_cancel_seen)
        fail($sformatf("victim cancelled after event %s", ev.name()));
    end else if (starts != start_mark) begin
      fail($sformatf("start not dropped after event %s", ev.name()));
    end
    if (ev == EV_UNWAIT) waits[entry] = 1'b1;
    if (ev == EV_CAS || ev == EV_MARK || ev == EV_UNWAIT) begin
      settle(20);
      if (held_core(1) != 1)
        fail($sformatf("entry not started on retry after event %s", ev.name()));
    end
    drain();
  endtask

  // A stale mark or an end of the victim in the cycle its cancel lands
  // releases it once
  task automatic test_one_release(bit ends);
    int victim;
    int guard;
    defaults();
    core_quota_set[0] = 1;
    core_quota_set[1] = 1;
    fill_core0(0);
    victim = youngest_of(0);
    add_misses(0, 1, 1);
    guard = 0;
    do begin
      step();
      guard++;
    end while (!start[victim] && guard < 20);
    if (guard == 20) fail("one release: the swap never started");
    if (ends) begin
      phase[victim] = WK_IDLE;
      used[walker_mq[victim]] = 1'b0;
    end else begin
      stale_now[victim] = 1'b1;
    end
    settle(10);
    if (held_core(0) != WALKERS - 1 || held_core(1) != 1) begin
      fail($sformatf("one release: core 0 holds %0d, core 1 %0d", held_core(0), held_core(1)));
    end
    drain();
  endtask

  // Cores at CORE_QUOTA 0 that wait together, with free walkers, take turns.
  // Each core keeps a second miss waiting, so the holder of the turn still
  // waits and is held to its quota until its walk ends.
  task automatic test_zero_turns(int group);
    int order[$];
    int base;
    int mark;
    int guard;
    int holder;
    int walker;
    int held;
    defaults();
    if (CORES < group || WALKERS < 2) return;
    for (int c = 0; c < group; c++) core_quota_set[c] = 0;
    hold_walks = 1'b1;

    // The allocator registers the quotas, so they settle before the misses
    settle(2);
    for (int c = 0; c < group; c++) add_misses(0, c, 2);

    base = starts;
    for (int turn = 0; turn < 2 * group; turn++) begin
      mark = base + turn;
      guard = 0;
      while (starts == mark && guard < 30) begin
        step();
        guard++;
      end
      if (starts == mark) begin
        fail_case($sformatf("%0d cores at quota 0 waiting with free walkers: no start in turn %0d",
                            group, turn));
        break;
      end

      // Nobody else starts while the holder still waits
      settle(20);
      holder = -1;
      walker = -1;
      held = 0;
      for (int w = 0; w < WALKERS; w++) begin
        if (charged[w]) begin
          held++;
          walker = w;
          holder = charge_core[w];
        end
      end
      if (starts != mark + 1 || held != 1 || holder < 0 || holder >= group) begin
        fail_case($sformatf("%0d cores at quota 0, turn %0d: %0d starts, %0d walkers held",
                            group, turn, starts - mark, held));
        break;
      end

      // Round-robin gives every core a turn before any core's second
      for (int k = 1; k < group && k <= order.size(); k++) begin
        if (order[order.size()-k] == holder) begin
          fail_case($sformatf("%0d cores at quota 0: core %0d walked again after %0d other turns",
                              group, holder, k - 1));
        end
      end
      order.push_back(holder);

      // End the walk, then give the core a fresh second miss
      phase[walker] = WK_DONE;
      walker_left[walker] = 2;
      guard = 0;
      while (charged[walker] && starts == mark + 1 && guard < 20) begin
        step();
        guard++;
      end
      add_misses(0, holder, 1);
    end
    drain();
  endtask

  // With every waiting core at quota 0 and no walker free, the exception
  // takes no walker: neither by a cancel (partition 1 can grow) nor by a swap
  // (partition 0 is at its maximum). Core 2 holds every walker beyond its
  // quota of 1 and no longer waits. No waiting core is below its quota, so
  // none of those walks counts as held beyond a quota.
  task automatic test_zero_no_victim();
    int mark;
    int cancel_mark;
    int filler;
    int walker;
    bit victim;
    defaults();
    if (CORES < 3) return;
    filler = 2;
    core_quota_set[0] = 0;
    core_quota_set[1] = 0;
    core_quota_set[filler] = 1;
    hold_walks = 1'b1;
    settle(2);
    add_misses(0, filler, WALKERS);
    settle(3 * WALKERS + 6);
    if (held_core(filler) != WALKERS)
      fail_case($sformatf("core %0d alone holds %0d walkers", filler, held_core(filler)));

    mark = starts;
    cancel_mark = cancels;
    victim = 1'b0;
    for (int c = 0; c < 2; c++) begin
      add_misses(0, c, 1);
      add_misses(1, c, 1);
    end
    repeat (30) begin
      step();
      foreach (judged.over[w]) begin
        victim |= judged.movable[w] && charge_core[w] == filler;
        if (judged.over[w]) fail_case($sformatf("quota 0 without free walkers: walker %0d over", w));
      end
    end
    if (!victim) fail_case("quota 0 without free walkers: no walk of core 2 could be cancelled");
    if (starts != mark)
      fail_case($sformatf("quota 0 without free walkers: %0d walks taken", starts - mark));

    // A walker that frees goes to one of them, without a cancel
    walker = youngest_of(filler);
    phase[walker] = WK_DONE;
    walker_left[walker] = 2;
    settle(30);
    if (starts != mark + 1 || cancels != cancel_mark || held_core(0) + held_core(1) != 1) begin
      fail_case($sformatf("quota 0, a walker freed: %0d starts, %0d cancels, cores 0 and 1 hold %0d",
                          starts - mark, cancels - cancel_mark, held_core(0) + held_core(1)));
    end
    drain();
  endtask

  // Cycles until core c holds n walkers, or -1 past the limit
  task automatic wait_held(int c, int n, int limit, output int waited);
    waited = 0;
    while (held_core(c) < n && waited <= limit) begin
      step();
      waited++;
    end
    if (held_core(c) < n) waited = -1;
  endtask

  // A core at quota 0 beside one at its quota of 2: the quota 0 core takes a
  // free walker, and without one it takes the first that goes free, never a
  // victim. With one walker left to core 1 after a walk ends, core 1 is below
  // its quota and takes it back, so core 0 waits while core 1 keeps misses.
  task automatic test_zero_beside_quota();
    int waited;
    int mark;
    int cancel_mark;
    int walker;
    defaults();
    if (WALKERS < 3) return;
    core_quota_set[0] = 0;
    core_quota_set[1] = 2;
    hold_walks = 1'b1;
    settle(2);
    add_misses(0, 1, 2);
    settle(12);
    if (held_core(1) != 2) fail_case($sformatf("quota 0 beside quota 2: core 1 holds %0d", held_core(1)));
    add_misses(0, 1, 4);
    add_misses(0, 0, 2);
    wait_held(0, 1, 8, waited);
    if (waited < 0) fail_case("quota 0 beside a core at its quota: no free walker taken");
    else if (waited > 6)
      fail_case($sformatf("quota 0 beside a core at its quota: start took %0d cycles", waited));
    settle(10);
    if (held_core(1) != 2 || held_core(0) != 1) begin
      fail_case($sformatf("quota 0 beside quota 2, core 0 still waiting: cores hold %0d and %0d",
                          held_core(0), held_core(1)));
    end
    drain();

    // Core 1 holds every walker, then core 0 misses
    defaults();
    core_quota_set[0] = 0;
    core_quota_set[1] = 2;
    hold_walks = 1'b1;
    settle(2);
    add_misses(0, 1, WALKERS + 2);
    settle(3 * WALKERS + 6);
    add_misses(0, 0, 1);
    mark = starts;
    cancel_mark = cancels;
    settle(20);
    if (starts != mark || held_core(0) != 0)
      fail_case("quota 0 without a free walker: a walk was taken");
    walker = youngest_of(1);
    phase[walker] = WK_DONE;
    walker_left[walker] = 1;
    wait_held(0, 1, 12, waited);
    if (waited < 0) fail_case("quota 0: the walker freed by core 1 was not taken");
    if (cancels != cancel_mark) fail_case("quota 0: a walk was cancelled");
    drain();
  endtask

  // The same at two walkers: core 1 holds both at its quota, and each walker
  // that frees goes back to core 1 while it has a miss waiting
  task automatic test_zero_two_walkers();
    int walker;
    defaults();
    if (WALKERS != 2 || CORES < 2) return;
    core_quota_set[0] = 0;
    core_quota_set[1] = 2;
    hold_walks = 1'b1;
    settle(2);
    add_misses(0, 1, 6);
    settle(12);
    add_misses(0, 0, 1);
    for (int i = 0; i < 4; i++) begin
      walker = youngest_of(1);
      phase[walker] = WK_DONE;
      walker_left[walker] = 1;
      settle(12);
      if (held_core(1) != 2 || held_core(0) != 0) begin
        fail_case($sformatf("two walkers, walk end %0d: core 1 holds %0d, core 0 %0d", i + 1,
                            held_core(1), held_core(0)));
      end
    end
    // Core 1 has nothing left waiting, so the fifth walk end goes to core 0
    walker = youngest_of(1);
    phase[walker] = WK_DONE;
    walker_left[walker] = 1;
    settle(12);
    if (held_core(0) != 1) fail_case("two walkers: core 0 not walked after core 1's last miss");
    drain();
  endtask

  // A partition waits below its quota only through cores below their own.
  // Core 2 is at its core quota, so partition 2 holds nobody back, and core
  // 1 takes a free walker although partition 1 is at its quota.
  task automatic test_part_below_cores();
    int waited;
    defaults();
    if (CORES < 4 || WALKERS < 6) return;
    for (int c = 0; c < 4; c++) core_quota_set[c] = 2;
    set_part(1, 2, 6);
    set_part(2, 4, 6);
    hold_walks = 1'b1;
    settle(2);
    add_misses(1, 0, 2);
    settle(10);
    add_misses(2, 2, 2);
    settle(10);
    if (held_core(0) != 2 || held_core(2) != 2) fail_case("partition test: setup failed");
    add_misses(2, 2, 2);
    add_misses(1, 1, 1);
    wait_held(1, 1, 8, waited);
    if (waited < 0) fail_case("core 1 held off by a partition waiting only through a core at its quota");
    else if (waited > 6) fail_case($sformatf("core 1 started after %0d cycles", waited));
    if (held_core(2) != 2) fail_case("core 2 grew past its quota while core 1 waited");
    drain();
  endtask

  // A core at its quota never cancels the walk of a core at quota 0. Core 1
  // (quota 1) walks A in partition 1 and then misses B as core 0 (quota 0)
  // misses X in partition 0. X takes the free walker, and B, with no other
  // core waiting, must wait for A to end rather than cancel X. Above two
  // walkers, core 2 first fills the others within its own and its
  // partition's quota and maximum.
  task automatic test_no_cancel_at_quota();
    int filler;
    int guard;
    int x_walker;
    int cancel_mark;
    int a_walker;
    defaults();
    if (WALKERS > 2 && CORES < 3) return;
    filler = WALKERS - 2;
    core_quota_set[0] = 0;
    core_quota_set[1] = 1;
    set_part(0, 1, 2);
    set_part(1, 1, 2);
    if (filler > 0) begin
      core_quota_set[2] = filler;
      set_part(2, filler, filler);
    end
    hold_walks = 1'b1;
    settle(2);
    if (filler > 0) begin
      add_misses(2, 2, filler);
      settle(3 * filler + 6);
      if (held_core(2) != filler) fail_case("no cancel at quota: filler setup failed");
    end
    add_misses(1, 1, 1);
    settle(8);
    if (held_core(1) != 1) fail_case("no cancel at quota: core 1 did not start A");
    a_walker = youngest_of(1);

    cancel_mark = cancels;
    add_misses(1, 1, 1);
    add_misses(0, 0, 1);
    guard = 0;
    while (held_core(0) == 0 && guard < 12) begin
      step();
      guard++;
    end
    if (held_core(0) != 1) begin
      fail_case("no cancel at quota: core 0 did not take the free walker");
    end else begin
      x_walker = youngest_of(0);
      settle(30);
      if (cancels != cancel_mark || !charged[x_walker] || charge_core[x_walker] != 0) begin
        fail_case($sformatf("no cancel at quota: core 0's walk taken, %0d cancels, core 1 holds %0d",
                            cancels - cancel_mark, held_core(1)));
      end
      if (held_core(1) != 1)
        fail_case($sformatf("no cancel at quota: core 1 holds %0d walkers, quota 1", held_core(1)));
    end

    // A's end frees a walker, which goes to B, and X still runs
    phase[a_walker] = WK_DONE;
    walker_left[a_walker] = 1;
    settle(12);
    if (held_core(1) != 1 || held_core(0) != 1 || cancels != cancel_mark) begin
      fail_case($sformatf("no cancel at quota, A ended: cores 0 and 1 hold %0d and %0d, %0d cancels",
                          held_core(0), held_core(1), cancels - cancel_mark));
    end
    drain();
  endtask

  // A stale walk beyond its core quota in a full partition gives its walker
  // up to a core below its quota. Partition 0 has maximum 1, core 1 (quota 0)
  // walks, and core 0 (quota 1) misses while commands keep core 1's walk
  // stale, so no swap can take it.
  task automatic test_stale_full_partition();
    int walker;
    int waited;
    defaults();
    core_quota_set[0] = 1;
    core_quota_set[1] = 0;
    set_part(0, 1, 1);
    hold_walks = 1'b1;
    settle(2);
    add_misses(0, 1, 1);
    settle(8);
    if (held_core(1) != 1) fail_case("stale in a full partition: core 1 did not start");
    walker = youngest_of(1);
    marked_left[walker] = 3;
    step();
    add_misses(0, 0, 1);
    waited = 0;
    while (held_core(0) == 0 && waited < 40) begin
      if (charged[walker] && charge_core[walker] == 1 && phase[walker] == WK_RUN) begin
        if (wk_over[walker]) stale_now[walker] = 1'b1;
        else marked_left[walker] = 3;
      end
      step();
      waited++;
    end
    if (held_core(0) == 0) fail_case("stale in a full partition: core 0 waited for the whole flood");
    else if (waited > 12)
      fail_case($sformatf("stale in a full partition: core 0 started after %0d cycles", waited));
    drain();
  endtask

  // Free walkers are taken even while swaps of other partitions keep failing.
  // Core 1 holds partition 1's two walkers beyond its quota, and they go
  // stale in turn, so core 2's swap is judged on one and dropped at the pick
  // every time. Partition 0 was granted last, so the arbiter would stay on
  // partition 1 if a dropped pick did not move it on.
  task automatic test_progress();
    int waited;
    int a;
    int b;
    defaults();
    if (WALKERS < 4 || CORES < 4) return;
    core_quota_set[1] = 0;
    core_quota_set[2] = 1;
    set_part(1, 15, 2);
    hold_walks = 1'b1;
    settle(2);
    add_misses(1, 1, 2);
    settle(12);
    add_misses(0, 3, 1);
    settle(10);
    if (held_core(1) != 2 || held_core(3) != 1) fail_case("progress test: setup failed");
    a = -1;
    b = -1;
    for (int w = 0; w < WALKERS; w++) begin
      if (charged[w] && charge_core[w] == 1) begin
        if (a < 0) a = w;
        else b = w;
      end
    end
    add_misses(1, 2, 1);
    add_misses(0, 0, 1);
    waited = 0;
    while (held_core(0) == 0 && waited < 40) begin
      marked_left[a] = waited % 2 == 0 ? 1 : 0;
      marked_left[b] = waited % 2 == 0 ? 0 : 1;
      step();
      waited++;
    end
    if (held_core(0) == 0) fail_case("free walker left idle behind a swap that keeps failing");
    else if (waited > 12) fail_case($sformatf("free walker taken after %0d cycles", waited));
    drain();
  endtask

  // Random misses of all partitions under random quotas, maxima, compare-and-
  // sets, stale marks, leaders and partition rewrites
  // Core quotas of 1 to 3, with several cores at 0 in one draw of three
  function automatic void draw_core_quotas();
    int cores[$];
    int zeros;
    for (int c = 0; c < CORES; c++) begin
      core_quota_set[c] = $urandom_range(1, 3);
      cores.push_back(c);
    end
    if ($urandom_range(0, 2) == 0) begin
      cores.shuffle();
      zeros = $urandom_range(2, CORES);
      for (int i = 0; i < zeros; i++) core_quota_set[cores[i]] = 0;
    end
  endfunction

  task automatic test_random(int cycles);
    int turns_before;
    defaults();
    turns_before = zero_turns;
    for (int p = 0; p < PARTS; p++)
      set_part(p, $urandom_range(0, WALKERS), $urandom_range(1, WALKERS));
    draw_core_quotas();
    miss_parts = '{0, 1, 2, 3};
    p_miss = 60;
    p_cas = 5;
    p_stale = 5;
    p_rewrite = 20;
    for (int i = 0; i < cycles; i++) begin
      if (i % 2000 == 1999) begin
        int p = $urandom_range(0, PARTS - 1);
        set_part(p, $urandom_range(0, WALKERS), $urandom_range(1, WALKERS));
        if ($urandom_range(0, 1) == 0) draw_core_quotas();
        else core_quota_set[$urandom_range(0, CORES-1)] = $urandom_range(0, 3);
      end
      step();
      foreach (used[e]) used_sum += used[e];
      foreach (charged[w]) busy_sum += charged[w];
    end
    $display("random: %0.1f entries in use, %0.1f walkers charged on average",
             real'(used_sum) / cycles, real'(busy_sum) / cycles);
    $display("random: %0d starts in quota 0 turns", zero_turns - turns_before);
    drain();
  endtask

  initial begin
    foreach (used[e]) begin
      used[e] = 1'b0;
      waits[e] = 1'b0;
      led_tx[e] = 1'b0;
      shown_wait[e] = 1'b0;
      shown_core[e] = 0;
      shown_part[e] = 0;
      rewait_in[e] = 0;
      hide_in[e] = 0;
      entry_core[e] = 0;
      entry_part[e] = 0;
      judged_core[e] = 0;
      judged_part[e] = 0;
    end
    foreach (phase[w]) begin
      phase[w] = WK_IDLE;
      walker_mq[w] = 0;
      walker_left[w] = 0;
      cas_left[w] = 0;
      stale_now[w] = 1'b0;
      marked_left[w] = 0;
      charged[w] = 1'b0;
      charge_core[w] = 0;
      charge_part[w] = 0;
      charge_mq[w] = 0;
      charge_age[w] = 0;
      started_last[w] = 1'b0;
    end
    hold_walks = 1'b0;
    p_miss = 0;
    start_prev = 1'b0;
    pending_check = 1'b0;
    defaults();
    core_quota_seen = core_quota_set;
    part_quota_seen = part_quota_set;
    part_max_seen   = part_max_set;
    show();
    judged = judge();
    judged_prev = judged;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    test_idle_partitions();
    test_parts_at_quota(0);
    test_parts_at_quota(1);
    test_swap_at_max();
    test_swap_at_quota();
    test_rewrite();
    test_leader();
    test_race(EV_END);
    test_race(EV_MARK);
    test_race(EV_STALE_EARLY);
    test_race(EV_STALE);
    test_race(EV_CAS);
    test_race(EV_FREE);
    test_race(EV_UNWAIT);
    test_one_release(1'b0);
    test_one_release(1'b1);
    test_zero_turns(2);
    test_zero_turns(3);
    test_zero_no_victim();
    test_zero_beside_quota();
    test_zero_two_walkers();
    test_part_below_cores();
    test_progress();
    test_no_cancel_at_quota();
    test_stale_full_partition();
    $display("directed tests: %0d starts, cycle %0d", starts, cycle);
    test_random(40000);

    $display("tb_walk_alloc: %0d starts, %0d cancels, %0d swaps, %0d drops, %0d quota 0 turns",
             starts, cancels, swaps, drops, zero_turns);
    $display("tb_walk_alloc: %0d cycles with a free walker and an eligible entry but no free start",
             progress_waits);
    if (starts == 0 || cancels == 0 || swaps == 0 || drops == 0 || zero_turns == 0)
      fail("no start, cancel, swap, drop or quota 0 turn seen");
    if (progress_waits == 0) fail("the progress check never saw a free walker wait");
    if (errors == 0) $display("PASS tb_walk_alloc CORES=%0d WALKERS=%0d", CORES, WALKERS);
    else $fatal(1, "FAIL tb_walk_alloc: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
