// Walker allocation
// We first copy the queue's waiting flags, cores and partitions into our own
// registers. The judge cycle works from registers only: it decides for every
// waiting entry whether it may start and which walker it would take (a free
// walker, a walk held beyond a quota, or a swap inside a partition that
// cannot grow), chooses each partition and core pair's entry round-robin, and
// registers that. The pick cycle runs the partition and core arbiters over
// the registered eligibility, checks against the next copy that the winner
// still waits and that its victim still runs the walk seen in the judge
// cycle, and starts it. Every walker keeps the core and partition it was
// charged to, and the count registers follow the charges.
module skh_walk_alloc (
    clk,
    rst_n,
    mq_wait_i,
    mq_core_i,
    mq_part_i,
    wk_busy_i,
    wk_cancel_ok_i,
    wk_stale_i,
    core_quota_i,
    part_quota_i,
    part_max_i,
    alloc_valid_o,
    alloc_walker_o,
    alloc_mq_o,
    alloc_core_o,
    alloc_part_o,
    alloc_cancel_o,
    start_o,
    wk_over_o,
    wk_charged_o,
    wk_charge_core_o,
    wk_charge_part_o,
    wk_charge_mq_o,
    wk_release_o,
    core_count_o,
    part_count_o
);

  parameter CORES = 8;
  parameter WALKERS = 6;

  `include "skh_defs.vh"

  localparam COUNT_W = 4;

  input wire clk;
  input wire rst_n;

  // Miss queue, from its registers
  input wire [MQ_ENTRIES-1:0] mq_wait_i;
  input wire [MQ_ENTRIES*CORE_W-1:0] mq_core_i;
  input wire [MQ_ENTRIES*PART_W-1:0] mq_part_i;

  // Walkers
  input wire [WALKERS-1:0] wk_busy_i;
  input wire [WALKERS-1:0] wk_cancel_ok_i;
  input wire [WALKERS-1:0] wk_stale_i;

  input wire [CORES*QUOTA_W-1:0] core_quota_i;
  input wire [PARTS*QUOTA_W-1:0] part_quota_i;
  input wire [PARTS*QUOTA_W-1:0] part_max_i;

  // Start, registered toward the walkers
  output wire alloc_valid_o;
  output wire [WALKERS-1:0] alloc_walker_o;
  output wire [MQ_W-1:0] alloc_mq_o;
  output wire [CORE_W-1:0] alloc_core_o;
  output wire [PART_W-1:0] alloc_part_o;
  output wire alloc_cancel_o;

  // Walkers starting a new walk, in the pick cycle
  output wire [WALKERS-1:0] start_o;

  // Walks held beyond a quota, given up at a stale mark
  output wire [WALKERS-1:0] wk_over_o;

  // Charges and counts
  output wire [WALKERS-1:0] wk_charged_o;
  output wire [WALKERS*CORE_W-1:0] wk_charge_core_o;
  output wire [WALKERS*PART_W-1:0] wk_charge_part_o;
  output wire [WALKERS*MQ_W-1:0] wk_charge_mq_o;
  output wire [WALKERS-1:0] wk_release_o;
  output wire [CORES*COUNT_W-1:0] core_count_o;
  output wire [PARTS*COUNT_W-1:0] part_count_o;

  integer w;
  integer e;
  integer f;
  integer c;
  integer p;

  // Charges of the walkers
  reg [WALKERS-1:0] charged_q;
  reg [CORE_W-1:0] charge_core_q[0:WALKERS-1];
  reg [PART_W-1:0] charge_part_q[0:WALKERS-1];
  reg [MQ_W-1:0] charge_mq_q[0:WALKERS-1];
  reg [COUNT_W-1:0] core_count_q[0:CORES-1];
  reg [COUNT_W-1:0] part_count_q[0:PARTS-1];

  // Set in older_q[w][v] when walker w started before walker v
  reg [WALKERS-1:0] older_q[0:WALKERS-1];

  // Start on its way to the walkers
  reg alloc_valid_q;
  reg [WALKERS-1:0] alloc_walker_q;
  reg [MQ_W-1:0] alloc_mq_q;
  reg [CORE_W-1:0] alloc_core_q;
  reg [PART_W-1:0] alloc_part_q;
  reg alloc_cancel_q;

  // Quotas and maxima, registered so that the judge cycle starts from flops
  reg [CORES*QUOTA_W-1:0] core_quota_q;
  reg [PARTS*QUOTA_W-1:0] part_quota_q;
  reg [PARTS*QUOTA_W-1:0] part_max_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_quota_q <= {(CORES * QUOTA_W) {1'b0}};
      part_quota_q <= {(PARTS * QUOTA_W) {1'b0}};
      part_max_q   <= {(PARTS * QUOTA_W) {1'b0}};
    end else begin
      core_quota_q <= core_quota_i;
      part_quota_q <= part_quota_i;
      part_max_q   <= part_max_i;
    end
  end

  // Copy of the queue's fields
  // The queue's entry registers fan out widely inside the queue, so a path
  // from them through the judge or the pick checks into the counts misses the
  // clock. Every entry read below comes from this copy.
  reg [MQ_ENTRIES-1:0] copy_wait_q;
  reg [MQ_ENTRIES*CORE_W-1:0] copy_core_q;
  reg [MQ_ENTRIES*PART_W-1:0] copy_part_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wait_q <= {MQ_ENTRIES{1'b0}};
      copy_core_q <= {(MQ_ENTRIES * CORE_W) {1'b0}};
      copy_part_q <= {(MQ_ENTRIES * PART_W) {1'b0}};
    end else begin
      copy_wait_q <= mq_wait_i;
      copy_core_q <= mq_core_i;
      copy_part_q <= mq_part_i;
    end
  end

  // A walker chosen in the last cycle still shows its old walk
  wire [WALKERS-1:0] pend = alloc_valid_q ? alloc_walker_q : {WALKERS{1'b0}};

  // Judge cycle

  // Entries waiting and not yet taken
  reg [MQ_ENTRIES-1:0] owned;
  reg [MQ_ENTRIES-1:0] waiting;

  always @(*) begin
    owned = {MQ_ENTRIES{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (charged_q[w]) begin
        owned[charge_mq_q[w]] = 1'b1;
      end
    end
    waiting = copy_wait_q & ~owned;
  end

  // Decoded entry fields
  reg [MQ_ENTRIES*CORES-1:0] entry_core;
  reg [MQ_ENTRIES*PARTS-1:0] entry_part;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        entry_core[e*CORES+c] = (copy_core_q[e*CORE_W+:CORE_W] == c[CORE_W-1:0]);
      end
      for (p = 0; p < PARTS; p = p + 1) begin
        entry_part[e*PARTS+p] = (copy_part_q[e*PART_W+:PART_W] == p[PART_W-1:0]);
      end
    end
  end

  // Waiting entries by partition and core. Every waiting entry of one core
  // and partition is equally eligible, so the arbiters' requests are built
  // from these pairs and the counts alone.
  reg [PARTS*CORES-1:0] wait_pair;

  always @(*) begin
    wait_pair = {(PARTS * CORES) {1'b0}};
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      for (p = 0; p < PARTS; p = p + 1) begin
        if (waiting[e] && entry_part[e*PARTS+p]) begin
          wait_pair[p*CORES+:CORES] = wait_pair[p*CORES+:CORES] | entry_core[e*CORES+:CORES];
        end
      end
    end
  end

  // Partitions below their maximum and below their quota, the cores whose
  // misses count as waiting, and the partitions that wait below their quota.
  // A partition waits below its quota only through cores below their own,
  // because no other miss could use its share.
  reg [PARTS-1:0] part_room;
  reg [PARTS-1:0] part_under;
  reg [CORES-1:0] core_wait;
  reg [PARTS-1:0] part_wait;
  reg [CORES-1:0] core_under;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      core_under[c] = (core_count_q[c] < core_quota_q[c*QUOTA_W+:QUOTA_W]);
    end
    core_wait = {CORES{1'b0}};
    for (p = 0; p < PARTS; p = p + 1) begin
      part_room[p]  = (part_count_q[p] < part_max_q[p*QUOTA_W+:QUOTA_W]);
      part_under[p] = (part_count_q[p] < part_quota_q[p*QUOTA_W+:QUOTA_W]);
      part_wait[p]  = part_room[p] && part_under[p] && (|(wait_pair[p*CORES+:CORES] & core_under));
      if (part_room[p]) begin
        core_wait = core_wait | wait_pair[p*CORES+:CORES];
      end
    end
  end

  // Quota state
  reg [CORES-1:0] core_open;
  reg [CORES-1:0] core_beyond;
  reg [CORES-1:0] core_over;
  reg [PARTS-1:0] part_grow;
  reg [PARTS-1:0] part_over;
  reg [CORES-1:0] core_others;
  reg [PARTS-1:0] part_others;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      core_others = core_wait;
      core_others[c] = 1'b0;
      core_open[c] = core_under[c] || !(|core_others);
      core_beyond[c] = (core_count_q[c] > core_quota_q[c*QUOTA_W+:QUOTA_W]);
      core_over[c] = core_beyond[c] && (|(core_wait & core_under));
    end
    for (p = 0; p < PARTS; p = p + 1) begin
      part_others = part_wait;
      part_others[p] = 1'b0;
      part_grow[p] = part_room[p] && (part_under[p] || !(|part_others));
      part_over[p] = (part_count_q[p] > part_quota_q[p*QUOTA_W+:QUOTA_W]) && (|part_others);
    end
  end

  // Cores at quota 0
  // A core at CORE_QUOTA 0 is never below its quota, so on the core rule
  // alone it would wait for as long as any other core waits. We let one that
  // holds no walker take a free walker, never a victim, while no other
  // waiting core is below its quota. Cores at quota 0 still take turns: one
  // that holds a walker and waits holds the others off until its walk ends.
  reg [CORES-1:0] core_zero;
  reg [CORES-1:0] core_zero_held;
  reg zero_turn;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      core_zero[c] = (core_quota_q[c*QUOTA_W+:QUOTA_W] == {QUOTA_W{1'b0}}) &&
          (core_count_q[c] == {COUNT_W{1'b0}});
      core_zero_held[c] = (core_quota_q[c*QUOTA_W+:QUOTA_W] == {QUOTA_W{1'b0}}) &&
          (core_count_q[c] != {COUNT_W{1'b0}});
    end
    zero_turn = !(|(core_wait & (core_under | core_zero_held)));
  end

  // Walks that may be taken
  // A walk is never taken while it waits on its compare-and-set or while it
  // is stale, since the pick cycle would drop it anyway. A stale walk that a
  // core below its quota could swap with in a full partition is flagged as
  // over too, or a flood of commands would keep that core waiting.
  reg [  PARTS-1:0] part_beyond;
  reg [  CORES-1:0] charge_core_hot  [0:WALKERS-1];
  reg [WALKERS-1:0] free;
  reg [WALKERS-1:0] free_pick;
  reg [WALKERS-1:0] movable;
  reg [WALKERS-1:0] over;
  reg [WALKERS-1:0] beyond;
  reg [WALKERS-1:0] part_held_beyond;

  always @(*) begin
    for (p = 0; p < PARTS; p = p + 1) begin
      part_beyond[p] = (part_count_q[p] > part_quota_q[p*QUOTA_W+:QUOTA_W]);
    end
    free = ~charged_q;
    free_pick = {WALKERS{1'b0}};
    for (w = WALKERS - 1; w >= 0; w = w - 1) begin
      if (free[w]) begin
        free_pick = {WALKERS{1'b0}};
        free_pick[w] = 1'b1;
      end
    end
    for (w = 0; w < WALKERS; w = w + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        charge_core_hot[w][c] = (charge_core_q[w] == c[CORE_W-1:0]);
      end
      movable[w] = charged_q[w] && wk_cancel_ok_i[w] && !wk_stale_i[w] && !pend[w];
      over[w] = charged_q[w] && ((|(charge_core_hot[w] & core_over)) || part_over[charge_part_q[w]] ||
          ((|(charge_core_hot[w] & core_beyond)) &&
          (|(wait_pair[charge_part_q[w]*CORES+:CORES] & core_under))));
      beyond[w] = movable[w] && (|(charge_core_hot[w] & core_beyond));
      part_held_beyond[w] = movable[w] && part_beyond[charge_part_q[w]];
    end
  end

  wire any_free = |free;

  // Walks that an entry of partition p and core c may take when p can grow.
  // Only a core below its own quota takes a walk beyond a core quota. A core
  // at its quota that cancelled one would hold more than its quota while the
  // victim's core waits, and could take every walk a quota 0 core starts.
  reg [PARTS*CORES*WALKERS-1:0] grow_take;
  reg [PARTS*CORES-1:0] swap_pair;

  always @(*) begin
    for (p = 0; p < PARTS; p = p + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        swap_pair[p*CORES+c] = 1'b0;
        for (w = 0; w < WALKERS; w = w + 1) begin
          grow_take[(p*CORES+c)*WALKERS+w] =
              (beyond[w] && core_under[c]) ||
              (part_held_beyond[w] && part_wait[p] && (charge_part_q[w] != p[PART_W-1:0]));
          if (beyond[w] && (charge_part_q[w] == p[PART_W-1:0]) && (charge_core_q[w] != c[CORE_W-1:0])) begin
            swap_pair[p*CORES+c] = 1'b1;
          end
        end
      end
    end
  end

  // Eligible pairs. A partition that cannot grow takes part only through
  // its pairs that have a swap.
  reg [PARTS*CORES-1:0] core_req_d;

  always @(*) begin
    for (p = 0; p < PARTS; p = p + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        if (part_grow[p]) begin
          core_req_d[p*CORES+c] = wait_pair[p*CORES+c] &&
              ((core_open[c] && (any_free || (|grow_take[(p*CORES+c)*WALKERS+:WALKERS]))) ||
              (core_zero[c] && zero_turn && any_free));
        end else begin
          core_req_d[p*CORES+c] = wait_pair[p*CORES+c] && core_under[c] && swap_pair[p*CORES+c];
        end
      end
    end
  end

  // Walker of every entry: a free walker, else the youngest walk that it may
  // take, or by a swap the youngest walk of its partition held by another
  // core beyond that core's quota
  reg [WALKERS-1:0] entry_take;
  reg [WALKERS-1:0] swap_take;
  reg [MQ_ENTRIES*WALKERS-1:0] take_d;
  reg [MQ_ENTRIES-1:0] cancel_d;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      for (w = 0; w < WALKERS; w = w + 1) begin
        entry_take[w] = (beyond[w] && (|(entry_core[e*CORES+:CORES] & core_under))) ||
            (part_held_beyond[w] && (|(entry_part[e*PARTS+:PARTS] & part_wait)) &&
            (charge_part_q[w] != copy_part_q[e*PART_W+:PART_W]));
        swap_take[w] = beyond[w] && (charge_part_q[w] == copy_part_q[e*PART_W+:PART_W]) &&
            (charge_core_q[w] != copy_core_q[e*CORE_W+:CORE_W]);
      end
      if (|(entry_part[e*PARTS+:PARTS] & part_grow)) begin
        if (any_free) begin
          take_d[e*WALKERS+:WALKERS] = free_pick;
        end else begin
          for (w = 0; w < WALKERS; w = w + 1) begin
            take_d[e*WALKERS+w] = entry_take[w] && ((older_q[w] & entry_take) == {WALKERS{1'b0}});
          end
        end
        cancel_d[e] = !any_free;
      end else begin
        for (w = 0; w < WALKERS; w = w + 1) begin
          take_d[e*WALKERS+w] = swap_take[w] && ((older_q[w] & swap_take) == {WALKERS{1'b0}});
        end
        cancel_d[e] = 1'b1;
      end
    end
  end

  // Entry of every partition and core pair, chosen round-robin in the judge
  // cycle. The mask holds the entries above the last one started, so an
  // entry goes first when it is inside the mask and the other is not, or
  // when both are on the same side and it is the lower. The mask moves only
  // at a start, and the judge of that cycle is never picked from, so the
  // choice is the one the pick cycle would make.
  reg [MQ_ENTRIES-1:0] entry_prio_q;
  reg [MQ_ENTRIES-1:0] chosen;
  reg same_pair;
  reg ahead;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      chosen[e] = waiting[e];
      for (f = 0; f < MQ_ENTRIES; f = f + 1) begin
        same_pair = (copy_core_q[f*CORE_W+:CORE_W] == copy_core_q[e*CORE_W+:CORE_W]) &&
            (copy_part_q[f*PART_W+:PART_W] == copy_part_q[e*PART_W+:PART_W]);
        if (f < e) begin
          ahead = entry_prio_q[f] || !entry_prio_q[e];
        end else begin
          ahead = entry_prio_q[f] && !entry_prio_q[e];
        end
        if ((f != e) && waiting[f] && same_pair && ahead) begin
          chosen[e] = 1'b0;
        end
      end
    end
  end

  reg [MQ_ENTRIES-1:0] chosen_q;
  reg [MQ_ENTRIES*WALKERS-1:0] take_q;
  reg [MQ_ENTRIES-1:0] cancel_q;
  reg [MQ_ENTRIES*CORE_W-1:0] core_q;
  reg [MQ_ENTRIES*PART_W-1:0] part_q;
  reg [MQ_ENTRIES*CORES-1:0] core_hot_q;
  reg [MQ_ENTRIES*PARTS-1:0] part_hot_q;
  reg [PARTS*CORES-1:0] core_req_q;
  reg [WALKERS-1:0] over_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_q <= {MQ_ENTRIES{1'b0}};
      take_q <= {(MQ_ENTRIES * WALKERS) {1'b0}};
      cancel_q <= {MQ_ENTRIES{1'b0}};
      core_q <= {(MQ_ENTRIES * CORE_W) {1'b0}};
      part_q <= {(MQ_ENTRIES * PART_W) {1'b0}};
      core_hot_q <= {(MQ_ENTRIES * CORES) {1'b0}};
      part_hot_q <= {(MQ_ENTRIES * PARTS) {1'b0}};
      core_req_q <= {(PARTS * CORES) {1'b0}};
      over_q <= {WALKERS{1'b0}};
    end else begin
      chosen_q <= chosen;
      take_q <= take_d;
      cancel_q <= cancel_d;
      core_q <= copy_core_q;
      part_q <= copy_part_q;
      core_hot_q <= entry_core;
      part_hot_q <= entry_part;
      core_req_q <= core_req_d;
      over_q <= over;
    end
  end

  // Pick cycle
  // Judgements made in the cycle of a start missed its charge, so the pick
  // cycle skips the cycle after a start.
  wire pick_on = !alloc_valid_q;

  reg [PARTS-1:0] part_req;
  wire [PARTS-1:0] part_gnt;
  wire [PARTS*CORES-1:0] core_gnt_all;
  reg [CORES-1:0] core_gnt;
  wire advance;

  skh_rr_arb #(
      .N(PARTS)
  ) u_part_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(part_req),
      .advance_i(advance),
      .gnt_o(part_gnt)
  );

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      skh_rr_arb #(
          .N(CORES)
      ) u_core_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req_i(core_req_q[part*CORES+:CORES]),
          .advance_i(advance && part_gnt[part]),
          .gnt_o(core_gnt_all[part*CORES+:CORES])
      );
    end
  endgenerate

  // The grants are one-hot, so the selects are AND-OR trees
  always @(*) begin
    for (p = 0; p < PARTS; p = p + 1) begin
      part_req[p] = |core_req_q[p*CORES+:CORES];
    end
    core_gnt = {CORES{1'b0}};
    for (p = 0; p < PARTS; p = p + 1) begin
      core_gnt = core_gnt | (core_gnt_all[p*CORES+:CORES] & {CORES{part_gnt[p]}});
    end
  end

  // Entry of the chosen core and partition, from the judge cycle's choice
  reg [MQ_ENTRIES-1:0] pick_gnt;
  reg [MQ_ENTRIES-1:0] pick_above;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      pick_gnt[e] = chosen_q[e] && (|(part_hot_q[e*PARTS+:PARTS] & part_gnt)) &&
          (|(core_hot_q[e*CORES+:CORES] & core_gnt));
    end
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      pick_above[e] = 1'b0;
      for (f = 0; f < e; f = f + 1) begin
        pick_above[e] = pick_above[e] | pick_gnt[f];
      end
    end
  end

  // Checks of every entry beside the arbiters. An entry that the newer copy
  // no longer shows waiting with the same core and partition drops the
  // start. A victim that ended, went stale or sent its compare-and-set since
  // the judge cycle drops it too, and one that became free is taken without
  // a cancel. The stale mark is the walker's register, so a command applied
  // in the pick cycle itself is not seen. Its walk may give up the walker as
  // the cancel lands, and the walker is then released once.
  reg [WALKERS-1:0] wk_free_now;
  reg [WALKERS-1:0] wk_cancel_now;
  reg [MQ_ENTRIES-1:0] entry_ok;
  reg [MQ_ENTRIES-1:0] entry_cancel;

  always @(*) begin
    for (w = 0; w < WALKERS; w = w + 1) begin
      wk_free_now[w]   = !wk_busy_i[w];
      wk_cancel_now[w] = wk_cancel_ok_i[w] && !wk_stale_i[w];
    end
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      entry_ok[e] = copy_wait_q[e] && (copy_core_q[e*CORE_W+:CORE_W] == core_q[e*CORE_W+:CORE_W]) &&
          (copy_part_q[e*PART_W+:PART_W] == part_q[e*PART_W+:PART_W]) &&
          (|(take_q[e*WALKERS+:WALKERS] & (wk_free_now | (cancel_q[e] ? wk_cancel_now : {WALKERS{1'b0}}))));
      entry_cancel[e] = !(|(take_q[e*WALKERS+:WALKERS] & wk_free_now));
    end
  end

  reg [MQ_W-1:0] pick_mq;
  reg [WALKERS-1:0] pick_walker;
  reg [CORE_W-1:0] pick_core;
  reg [PART_W-1:0] pick_part;
  reg pick_ok;
  reg pick_cancel;

  always @(*) begin
    pick_mq = {MQ_W{1'b0}};
    pick_walker = {WALKERS{1'b0}};
    pick_core = {CORE_W{1'b0}};
    pick_part = {PART_W{1'b0}};
    pick_ok = 1'b0;
    pick_cancel = 1'b0;
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      pick_mq = pick_mq | (e[MQ_W-1:0] & {MQ_W{pick_gnt[e]}});
      pick_walker = pick_walker | (take_q[e*WALKERS+:WALKERS] & {WALKERS{pick_gnt[e]}});
      pick_core = pick_core | (core_q[e*CORE_W+:CORE_W] & {CORE_W{pick_gnt[e]}});
      pick_part = pick_part | (part_q[e*PART_W+:PART_W] & {PART_W{pick_gnt[e]}});
      pick_ok = pick_ok | (entry_ok[e] && pick_gnt[e]);
      pick_cancel = pick_cancel | (entry_cancel[e] && pick_gnt[e]);
    end
  end

  wire start = pick_on && pick_ok;
  wire [WALKERS-1:0] start_walker = start ? pick_walker : {WALKERS{1'b0}};

  // The arbiters move on at every pick, dropped or not, so that a winner
  // whose victim keeps changing cannot hold a free walker idle
  assign advance = pick_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_prio_q <= {MQ_ENTRIES{1'b1}};
    end else if (start) begin
      entry_prio_q <= pick_above;
    end
  end

  // Charges
  // A charge ends when its walker is seen idle, or when the walker is given
  // a new walk. A walker whose walk ends in the cycle it is cancelled loses
  // its charge once, to the new walk. The counts are computed both with and
  // without the pick, and the validity checks only choose between them.
  wire [WALKERS-1:0] release_now = charged_q & ~wk_busy_i & ~pend;
  wire [WALKERS-1:0] pick_victim = pick_walker & charged_q & ~release_now;

  reg [COUNT_W-1:0] core_down[0:CORES-1];
  reg [COUNT_W-1:0] part_down[0:PARTS-1];
  reg [COUNT_W-1:0] core_next[0:CORES-1];
  reg [COUNT_W-1:0] part_next[0:PARTS-1];
  reg [COUNT_W-1:0] core_next_start[0:CORES-1];
  reg [COUNT_W-1:0] part_next_start[0:PARTS-1];
  reg [CORES-1:0] core_victim;
  reg [PARTS-1:0] part_victim;

  always @(*) begin
    core_victim = {CORES{1'b0}};
    part_victim = {PARTS{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (pick_victim[w]) begin
        core_victim = core_victim | charge_core_hot[w];
        part_victim[charge_part_q[w]] = 1'b1;
      end
    end
    for (c = 0; c < CORES; c = c + 1) begin
      core_down[c] = {COUNT_W{1'b0}};
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (release_now[w] && (charge_core_q[w] == c[CORE_W-1:0])) begin
          core_down[c] = core_down[c] + 1'b1;
        end
      end
      core_next[c] = core_count_q[c] - core_down[c];
      core_next_start[c] = core_next[c] - {{(COUNT_W - 1) {1'b0}}, core_victim[c]} +
          {{(COUNT_W - 1) {1'b0}}, pick_core == c[CORE_W-1:0]};
    end
    for (p = 0; p < PARTS; p = p + 1) begin
      part_down[p] = {COUNT_W{1'b0}};
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (release_now[w] && (charge_part_q[w] == p[PART_W-1:0])) begin
          part_down[p] = part_down[p] + 1'b1;
        end
      end
      part_next[p] = part_count_q[p] - part_down[p];
      part_next_start[p] = part_next[p] - {{(COUNT_W - 1) {1'b0}}, part_victim[p]} +
          {{(COUNT_W - 1) {1'b0}}, pick_part == p[PART_W-1:0]};
    end
  end

  wire [WALKERS-1:0] uncharge = release_now | (start_walker & charged_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= {WALKERS{1'b0}};
      for (w = 0; w < WALKERS; w = w + 1) begin
        charge_core_q[w] <= {CORE_W{1'b0}};
        charge_part_q[w] <= {PART_W{1'b0}};
        charge_mq_q[w] <= {MQ_W{1'b0}};
        older_q[w] <= {WALKERS{1'b0}};
      end
      for (c = 0; c < CORES; c = c + 1) begin
        core_count_q[c] <= {COUNT_W{1'b0}};
      end
      for (p = 0; p < PARTS; p = p + 1) begin
        part_count_q[p] <= {COUNT_W{1'b0}};
      end
    end else begin
      charged_q <= (charged_q & ~release_now) | start_walker;
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (start_walker[w]) begin
          charge_core_q[w] <= pick_core;
          charge_part_q[w] <= pick_part;
          charge_mq_q[w] <= pick_mq;
          older_q[w] <= {WALKERS{1'b0}};
        end else if (start) begin
          older_q[w] <= older_q[w] | pick_walker;
        end
      end
      for (c = 0; c < CORES; c = c + 1) begin
        core_count_q[c] <= start ? core_next_start[c] : core_next[c];
      end
      for (p = 0; p < PARTS; p = p + 1) begin
        part_count_q[p] <= start ? part_next_start[p] : part_next[p];
      end
    end
  end

  // Start register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
      alloc_walker_q <= {WALKERS{1'b0}};
      alloc_mq_q <= {MQ_W{1'b0}};
      alloc_core_q <= {CORE_W{1'b0}};
      alloc_part_q <= {PART_W{1'b0}};
      alloc_cancel_q <= 1'b0;
    end else begin
      alloc_valid_q <= start;
      alloc_walker_q <= pick_walker;
      alloc_mq_q <= pick_mq;
      alloc_core_q <= pick_core;
      alloc_part_q <= pick_part;
      alloc_cancel_q <= pick_cancel;
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_walker_o = alloc_walker_q;
  assign alloc_mq_o = alloc_mq_q;
  assign alloc_core_o = alloc_core_q;
  assign alloc_part_o = alloc_part_q;
  assign alloc_cancel_o = alloc_cancel_q;
  assign start_o = start_walker;
  assign wk_over_o = over_q;
  assign wk_charged_o = charged_q;
  assign wk_release_o = uncharge;

  genvar walker;
  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_charge
      assign wk_charge_core_o[walker*CORE_W+:CORE_W] = charge_core_q[walker];
      assign wk_charge_part_o[walker*PART_W+:PART_W] = charge_part_q[walker];
      assign wk_charge_mq_o[walker*MQ_W+:MQ_W] = charge_mq_q[walker];
    end
  endgenerate

  genvar count;
  generate
    for (count = 0; count < CORES; count = count + 1) begin : g_core_count
      assign core_count_o[count*COUNT_W+:COUNT_W] = core_count_q[count];
    end
    for (count = 0; count < PARTS; count = count + 1) begin : g_part_count
      assign part_count_o[count*COUNT_W+:COUNT_W] = part_count_q[count];
    end
  endgenerate

endmodule
