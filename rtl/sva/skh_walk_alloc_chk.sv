// Assertions for skh_walk_alloc
module skh_walk_alloc_chk #(
    parameter CORES   = 8,
    parameter WALKERS = 6
) (
    clk,
    rst_n,
    copy_wait,
    copy_core,
    copy_part,
    core_quota,
    part_quota,
    part_max,
    wk_busy,
    wk_charged,
    wk_charge_mq,
    core_count,
    part_count,
    start,
    pick_core
);

  `include "skh_defs.vh"

  localparam COUNT_W = 4;

  // Longest run of cycles with a free walker and an entry eligible for it
  // but no start on a free walker
  localparam IDLE_LIMIT = 8;

  input logic clk;
  input logic rst_n;
  input logic [MQ_ENTRIES-1:0] copy_wait;
  input logic [MQ_ENTRIES*CORE_W-1:0] copy_core;
  input logic [MQ_ENTRIES*PART_W-1:0] copy_part;
  input logic [CORES*QUOTA_W-1:0] core_quota;
  input logic [PARTS*QUOTA_W-1:0] part_quota;
  input logic [PARTS*QUOTA_W-1:0] part_max;
  input logic [WALKERS-1:0] wk_busy;
  input logic [WALKERS-1:0] wk_charged;
  input logic [WALKERS*MQ_W-1:0] wk_charge_mq;
  input logic [CORES*COUNT_W-1:0] core_count;
  input logic [PARTS*COUNT_W-1:0] part_count;
  input logic [WALKERS-1:0] start;
  input logic [CORE_W-1:0] pick_core;

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Entries eligible for a free walker, restated from the rules over the
  // registers that the judge cycle reads
  logic [MQ_ENTRIES-1:0] waiting;
  logic [MQ_ENTRIES-1:0] free_ready;
  logic any_free;
  logic [CORES-1:0] core_below;

  always_comb begin
    int count_c[CORES];
    int count_p[PARTS];
    int quota_c[CORES];
    logic [PARTS-1:0] room;
    logic [PARTS-1:0] below_waits;
    logic [CORES-1:0] core_waits;
    logic zero_blocked;
    for (int c = 0; c < CORES; c++) begin
      count_c[c] = int'(core_count[c*COUNT_W+:COUNT_W]);
      quota_c[c] = int'(core_quota[c*QUOTA_W+:QUOTA_W]);
      core_below[c] = count_c[c] < quota_c[c];
    end
    for (int p = 0; p < PARTS; p++) begin
      count_p[p] = int'(part_count[p*COUNT_W+:COUNT_W]);
      room[p] = count_p[p] < int'(part_max[p*QUOTA_W+:QUOTA_W]);
    end
    waiting = copy_wait;
    for (int w = 0; w < WALKERS; w++) begin
      if (wk_charged[w]) waiting[wk_charge_mq[w*MQ_W+:MQ_W]] = 1'b0;
    end
    any_free = wk_charged != '1;

    core_waits = '0;
    below_waits = '0;
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      int c;
      int p;
      c = int'(copy_core[e*CORE_W+:CORE_W]);
      p = int'(copy_part[e*PART_W+:PART_W]);
      if (waiting[e] && room[p]) begin
        core_waits[c] = 1'b1;
        if (count_p[p] < int'(part_quota[p*QUOTA_W+:QUOTA_W]) && count_c[c] < quota_c[c])
          below_waits[p] = 1'b1;
      end
    end
    zero_blocked = 1'b0;
    for (int c = 0; c < CORES; c++) begin
      if (core_waits[c] && (count_c[c] < quota_c[c] || (quota_c[c] == 0 && count_c[c] != 0)))
        zero_blocked = 1'b1;
    end

    for (int e = 0; e < MQ_ENTRIES; e++) begin
      int c;
      int p;
      logic grows;
      logic open;
      logic zero;
      c = int'(copy_core[e*CORE_W+:CORE_W]);
      p = int'(copy_part[e*PART_W+:PART_W]);
      grows = room[p] && (count_p[p] < int'(part_quota[p*QUOTA_W+:QUOTA_W]) ||
          (below_waits & ~(PARTS'(1) << p)) == '0);
      open = count_c[c] < quota_c[c] || (core_waits & ~(CORES'(1) << c)) == '0;
      zero = quota_c[c] == 0 && count_c[c] == 0 && !zero_blocked;
      free_ready[e] = any_free && waiting[e] && grows && (open || zero);
    end
  end

  // Progress
  // The bound assumes the queue's side of the port: an entry leaves waiting
  // only when its walk starts. An entry seen waiting and not taken that the
  // next copy shows gone or changed breaks it, so we start the count again.
  logic [MQ_ENTRIES-1:0] waiting_q;
  logic [MQ_ENTRIES*CORE_W-1:0] copy_core_q;
  logic [MQ_ENTRIES*PART_W-1:0] copy_part_q;
  logic [MQ_ENTRIES-1:0] owned;
  logic queue_break;
  logic free_start;
  logic eligible_free;
  int idle_run;
  int idle_run_q;

  always_comb begin
    owned = '0;
    for (int w = 0; w < WALKERS; w++) begin
      if (wk_charged[w]) owned[wk_charge_mq[w*MQ_W+:MQ_W]] = 1'b1;
    end
    queue_break = 1'b0;
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (waiting_q[e] && !owned[e] && (!copy_wait[e] ||
          copy_core[e*CORE_W+:CORE_W] != copy_core_q[e*CORE_W+:CORE_W] ||
          copy_part[e*PART_W+:PART_W] != copy_part_q[e*PART_W+:PART_W]))
        queue_break = 1'b1;
    end
    eligible_free = |free_ready;
    free_start = (start & ~wk_busy) != '0;
    idle_run = (eligible_free && !free_start && !queue_break) ? idle_run_q + 1 : 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q   <= '0;
      copy_core_q <= '0;
      copy_part_q <= '0;
      idle_run_q  <= 0;
    end else begin
      waiting_q   <= waiting;
      copy_core_q <= copy_core;
      copy_part_q <= copy_part;
      idle_run_q  <= idle_run;
    end
  end

  a_free_walker_taken :
  assert property (idle_run < IDLE_LIMIT)
  else $error("a walker free for %0d cycles while an entry was eligible for it", idle_run);

  c_free_walker_eligible :
  cover property (eligible_free && !free_start);

  c_free_walker_wait :
  cover property (idle_run >= 3);

  // Cancellations
  // A pick that starts a busy walker cancels its walk. The core of the pick
  // must have been below its own quota in the judge cycle.
  logic [CORES-1:0] core_below_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_below_q <= '0;
    else core_below_q <= core_below;
  end

  a_cancel_below_quota :
  assert property ((start & wk_busy) != '0 |-> core_below_q[pick_core])
  else $error("core %0d cancelled a walk while at or above its own quota", pick_core);

  c_cancel :
  cover property ((start & wk_busy) != '0);

endmodule

bind skh_walk_alloc skh_walk_alloc_chk #(
    .CORES  (CORES),
    .WALKERS(WALKERS)
) u_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .copy_wait(copy_wait_q),
    .copy_core(copy_core_q),
    .copy_part(copy_part_q),
    .core_quota(core_quota_q),
    .part_quota(part_quota_q),
    .part_max(part_max_q),
    .wk_busy(wk_busy_i),
    .wk_charged(charged_q),
    .wk_charge_mq(wk_charge_mq_o),
    .core_count(core_count_o),
    .part_count(part_count_o),
    .start(start_o),
    .pick_core(pick_core)
);
