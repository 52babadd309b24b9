// Walker allocation
// At most one waiting miss is started a cycle, chosen round-robin over
// partitions, then over the cores of the chosen partition, and then over the
// waiting entries of that core. A miss counts as waiting only while its
// partition holds fewer walkers than its maximum. A miss whose core or
// partition is at its quota while another one waits is not eligible, and with
// no free walker the youngest walk held beyond either quota gives its walker
// up to the chosen miss.
module skh_walk_alloc (
    clk,
    rst_n,
    mq_wait_i,
    mq_core_i,
    mq_part_i,
    wk_busy_i,
    wk_cancel_ok_i,
    wk_mq_i,
    core_quota_i,
    part_quota_i,
    part_max_i,
    alloc_valid_o,
    alloc_walker_o,
    alloc_mq_o,
    alloc_cancel_o,
    wk_over_o
);

  parameter CORES = 8;
  parameter WALKERS = 6;

  `include "skh_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [MQ_ENTRIES-1:0] mq_wait_i;
  input wire [MQ_ENTRIES*CORE_W-1:0] mq_core_i;
  input wire [MQ_ENTRIES*PART_W-1:0] mq_part_i;

  input wire [WALKERS-1:0] wk_busy_i;
  input wire [WALKERS-1:0] wk_cancel_ok_i;
  input wire [WALKERS*MQ_W-1:0] wk_mq_i;

  input wire [CORES*QUOTA_W-1:0] core_quota_i;
  input wire [PARTS*QUOTA_W-1:0] part_quota_i;
  input wire [PARTS*QUOTA_W-1:0] part_max_i;

  output wire alloc_valid_o;
  output wire [WALKERS-1:0] alloc_walker_o;
  output wire [MQ_W-1:0] alloc_mq_o;
  output wire alloc_cancel_o;

  // Walks held beyond a quota while another core or partition waits
  output wire [WALKERS-1:0] wk_over_o;

  localparam COUNT_W = 4;

  integer                  w;
  integer                  v;
  integer                  e;
  integer                  c;
  integer                  p;

  // Owner of each walk for quota accounting
  reg     [    CORE_W-1:0] acct_core_q                  [0:WALKERS-1];
  reg     [    PART_W-1:0] acct_part_q                  [0:WALKERS-1];

  // Set in older_q[w][v] when walker w started before walker v
  reg     [   WALKERS-1:0] older_q                      [0:WALKERS-1];

  // Entries no walker owns yet
  reg     [MQ_ENTRIES-1:0] owned;
  wire    [MQ_ENTRIES-1:0] waiting = mq_wait_i & ~owned;

  always @(*) begin
    owned = {MQ_ENTRIES{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (wk_busy_i[w]) begin
        owned[wk_mq_i[w*MQ_W+:MQ_W]] = 1'b1;
      end
    end
  end

  // Walks held per core and partition
  reg [COUNT_W-1:0] core_count[0:CORES-1];
  reg [COUNT_W-1:0] part_count[0:PARTS-1];
  reg [  PARTS-1:0] part_room;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      core_count[c] = {COUNT_W{1'b0}};
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (wk_busy_i[w] && (acct_core_q[w] == c[CORE_W-1:0])) begin
          core_count[c] = core_count[c] + 1'b1;
        end
      end
    end
    for (p = 0; p < PARTS; p = p + 1) begin
      part_count[p] = {COUNT_W{1'b0}};
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (wk_busy_i[w] && (acct_part_q[w] == p[PART_W-1:0])) begin
          part_count[p] = part_count[p] + 1'b1;
        end
      end
      part_room[p] = (part_count[p] < part_max_i[p*QUOTA_W+:QUOTA_W]);
    end
  end

  // Misses counted as waiting, only those of partitions below their maximum
  reg [MQ_ENTRIES-1:0] counted;
  reg [     CORES-1:0] core_wait;
  reg [     PARTS-1:0] part_wait;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      counted[e] = waiting[e] && part_room[mq_part_i[e*PART_W+:PART_W]];
    end
    for (c = 0; c < CORES; c = c + 1) begin
      core_wait[c] = 1'b0;
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        if (counted[e] && (mq_core_i[e*CORE_W+:CORE_W] == c[CORE_W-1:0])) begin
          core_wait[c] = 1'b1;
        end
      end
    end
    for (p = 0; p < PARTS; p = p + 1) begin
      part_wait[p] = 1'b0;
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        if (counted[e] && (mq_part_i[e*PART_W+:PART_W] == p[PART_W-1:0])) begin
          part_wait[p] = 1'b1;
        end
      end
    end
  end

  // Quota state
  reg [CORES-1:0] core_open;
  reg [CORES-1:0] core_over;
  reg [PARTS-1:0] part_open;
  reg [PARTS-1:0] part_over;
  reg [CORES-1:0] core_others;
  reg [PARTS-1:0] part_others;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      core_others = core_wait;
      core_others[c] = 1'b0;
      core_open[c] = (core_count[c] < core_quota_i[c*QUOTA_W+:QUOTA_W]) || !(|core_others);
      core_over[c] = (core_count[c] > core_quota_i[c*QUOTA_W+:QUOTA_W]) && (|core_others);
    end
    for (p = 0; p < PARTS; p = p + 1) begin
      part_others = part_wait;
      part_others[p] = 1'b0;
      part_open[p] = (part_count[p] < part_quota_i[p*QUOTA_W+:QUOTA_W]) || !(|part_others);
      part_over[p] = (part_count[p] > part_quota_i[p*QUOTA_W+:QUOTA_W]) && (|part_others);
    end
  end

  // Eligible misses
  reg [MQ_ENTRIES-1:0] eligible;
  reg [MQ_ENTRIES*CORES-1:0] entry_core;
  reg [MQ_ENTRIES*PARTS-1:0] entry_part;
  reg [PARTS-1:0] part_req;
  reg [PARTS*CORES-1:0] core_req;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        entry_core[e*CORES+c] = (mq_core_i[e*CORE_W+:CORE_W] == c[CORE_W-1:0]);
      end
      for (p = 0; p < PARTS; p = p + 1) begin
        entry_part[e*PARTS+p] = (mq_part_i[e*PART_W+:PART_W] == p[PART_W-1:0]);
      end
      eligible[e] = counted[e] && (|(entry_core[e*CORES+:CORES] & core_open)) &&
          (|(entry_part[e*PARTS+:PARTS] & part_open));
    end
    for (p = 0; p < PARTS; p = p + 1) begin
      part_req[p] = 1'b0;
      for (c = 0; c < CORES; c = c + 1) begin
        core_req[p*CORES+c] = 1'b0;
        for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
          if (eligible[e] && entry_part[e*PARTS+p] && entry_core[e*CORES+c]) begin
            core_req[p*CORES+c] = 1'b1;
            part_req[p] = 1'b1;
          end
        end
      end
    end
  end

  // Partition, then core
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
          .req_i(core_req[part*CORES+:CORES]),
          .advance_i(advance && part_gnt[part]),
          .gnt_o(core_gnt_all[part*CORES+:CORES])
      );
    end
  endgenerate

  always @(*) begin
    core_gnt = {CORES{1'b0}};
    for (p = 0; p < PARTS; p = p + 1) begin
      if (part_gnt[p]) begin
        core_gnt = core_gnt_all[p*CORES+:CORES];
      end
    end
  end

  // Waiting entry of the chosen core and partition, round-robin over the
  // entries so that a miss requeued again and again is not passed over
  reg [MQ_ENTRIES-1:0] pick_req;
  wire [MQ_ENTRIES-1:0] pick_gnt;
  reg [MQ_W-1:0] pick_mq;
  wire pick_valid = |pick_req;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      pick_req[e] = eligible[e] && (|(entry_part[e*PARTS+:PARTS] & part_gnt)) &&
          (|(entry_core[e*CORES+:CORES] & core_gnt));
    end
  end

  skh_rr_arb #(
      .N(MQ_ENTRIES)
  ) u_entry_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(pick_req),
      .advance_i(advance),
      .gnt_o(pick_gnt)
  );

  always @(*) begin
    pick_mq = {MQ_W{1'b0}};
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      if (pick_gnt[e]) begin
        pick_mq = e[MQ_W-1:0];
      end
    end
  end

  // Free walker, else the youngest walk beyond a quota
  reg [WALKERS-1:0] free_pick;
  reg [WALKERS-1:0] over;
  reg [WALKERS-1:0] victims;
  reg [WALKERS-1:0] victim_pick;

  always @(*) begin
    free_pick = {WALKERS{1'b0}};
    for (w = WALKERS - 1; w >= 0; w = w - 1) begin
      if (!wk_busy_i[w]) begin
        free_pick = {WALKERS{1'b0}};
        free_pick[w] = 1'b1;
      end
    end
    for (w = 0; w < WALKERS; w = w + 1) begin
      over[w] = 1'b0;
      for (c = 0; c < CORES; c = c + 1) begin
        if (core_over[c] && (acct_core_q[w] == c[CORE_W-1:0])) begin
          over[w] = wk_busy_i[w];
        end
      end
      for (p = 0; p < PARTS; p = p + 1) begin
        if (part_over[p] && (acct_part_q[w] == p[PART_W-1:0])) begin
          over[w] = wk_busy_i[w];
        end
      end
      victims[w] = over[w] && wk_cancel_ok_i[w];
    end
    for (w = 0; w < WALKERS; w = w + 1) begin
      victim_pick[w] = victims[w] && ((older_q[w] & victims) == {WALKERS{1'b0}});
    end
  end

  wire any_free = |free_pick;
  wire any_victim = |victims;
  wire [WALKERS-1:0] walker = any_free ? free_pick : victim_pick;

  assign advance = pick_valid && (any_free || any_victim);

  // Accounting and age on every allocation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < WALKERS; w = w + 1) begin
        acct_core_q[w] <= {CORE_W{1'b0}};
        acct_part_q[w] <= {PART_W{1'b0}};
        older_q[w] <= {WALKERS{1'b0}};
      end
    end else if (advance) begin
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (walker[w]) begin
          acct_core_q[w] <= mq_core_i[pick_mq*CORE_W+:CORE_W];
          acct_part_q[w] <= mq_part_i[pick_mq*PART_W+:PART_W];
          older_q[w] <= {WALKERS{1'b0}};
        end else begin
          for (v = 0; v < WALKERS; v = v + 1) begin
            if (walker[v]) begin
              older_q[w][v] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign alloc_valid_o = advance;
  assign alloc_walker_o = walker;
  assign alloc_mq_o = pick_mq;
  assign alloc_cancel_o = !any_free;
  assign wk_over_o = over;

endmodule
