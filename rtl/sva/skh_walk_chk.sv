// Assertions for skh_walk
module skh_walk_chk (
    clk,
    rst_n,
    mq_wait_i,
    mq_core_i,
    mq_part_i,
    walk_start_valid_o,
    walk_start_mq_o,
    mq_rd_accmask_i,
    walk_requeue_o,
    walk_done_valid_o,
    walk_done_ready_i,
    walk_done_mq_o,
    walk_done_entry_o,
    walk_done_fault_o,
    walk_done_gpa_o,
    walk_done_gpa_imp_o,
    walk_done_ad_fault_o,
    walk_done_ad_gpa_o,
    walk_done_fill_o,
    walk_done_deferred_o,
    walk_done_aborted_o,
    walk_busy_o,
    walk_core_o,
    mem_req_valid_o,
    mem_req_ready_i,
    mem_req_addr_o,
    mem_req_core_o,
    mem_req_id_o,
    mem_rsp_valid_i,
    mem_rsp_id_i,
    mem_rsp_beat_i,
    ad_req_valid_o,
    ad_req_ready_i,
    ad_req_log_o,
    ad_req_walker_o,
    ad_req_core_o,
    ad_req_addr_o,
    ad_req_old_o,
    ad_req_new_o,
    ad_rsp_valid_i,
    ad_rsp_walker_i,
    inv_valid_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o,
    cfg_i,
    wk_busy,
    wk_mq,
    alloc_valid,
    alloc_walker,
    alloc_mq,
    alloc_start,
    wk_req_valid,
    rq_pop,
    rq_head,
    wk_cancel_ok,
    wk_stale,
    wk_charged,
    wk_charge_core,
    wk_charge_part,
    wk_charge_mq,
    wk_release,
    core_count,
    part_count,
    wk_core,
    wk_tx,
    wk_dead,
    wk_ad_valid,
    wk_ad_grant,
    ad_take,
    wk_fl_valid,
    wk_done_deferred,
    inv_valid_q,
    inv_cmd_q,
    wk_inv_valid_q,
    wk_inv_cmd_q
);

  parameter CORES = 8;
  parameter WALKERS = 6;

  `include "skh_defs.vh"

  localparam int IDS = 1 << PORT_ID_W;
  localparam int ID_WALKER_W = 3;
  localparam int SLOT_W = PORT_ID_W - ID_WALKER_W;
  localparam int READ_W = PA_W + CORE_W + SLOT_W;
  localparam int COUNT_W = 4;
  localparam int ACCMASK_W = ACC_FETCH + 1;
  localparam logic [PTE_VALUE_W-1:0] AD_MASK = (PTE_VALUE_W'(1) << PTE_A) |
      (PTE_VALUE_W'(1) << PTE_D);

  input logic clk;
  input logic rst_n;

  input logic [MQ_ENTRIES-1:0] mq_wait_i;
  input logic [MQ_ENTRIES*CORE_W-1:0] mq_core_i;
  input logic [MQ_ENTRIES*PART_W-1:0] mq_part_i;
  input logic walk_start_valid_o;
  input logic [MQ_W-1:0] walk_start_mq_o;
  input logic [ACCMASK_W-1:0] mq_rd_accmask_i;
  input logic [MQ_ENTRIES-1:0] walk_requeue_o;
  input logic walk_done_valid_o;
  input logic walk_done_ready_i;
  input logic [MQ_W-1:0] walk_done_mq_o;
  input logic [L1E_W-1:0] walk_done_entry_o;
  input logic [FLT_W-1:0] walk_done_fault_o;
  input logic [GPA_W-1:0] walk_done_gpa_o;
  input logic walk_done_gpa_imp_o;
  input logic [ADF_W-1:0] walk_done_ad_fault_o;
  input logic [GPA_W-1:0] walk_done_ad_gpa_o;
  input logic walk_done_fill_o;
  input logic walk_done_deferred_o;
  input logic walk_done_aborted_o;
  input logic [WALKERS-1:0] walk_busy_o;
  input logic [WALKERS*CORE_W-1:0] walk_core_o;
  input logic mem_req_valid_o;
  input logic mem_req_ready_i;
  input logic [PA_W-1:0] mem_req_addr_o;
  input logic [CORE_W-1:0] mem_req_core_o;
  input logic [PORT_ID_W-1:0] mem_req_id_o;
  input logic mem_rsp_valid_i;
  input logic [PORT_ID_W-1:0] mem_rsp_id_i;
  input logic mem_rsp_beat_i;
  input logic ad_req_valid_o;
  input logic ad_req_ready_i;
  input logic ad_req_log_o;
  input logic [WK_W-1:0] ad_req_walker_o;
  input logic [CORE_W-1:0] ad_req_core_o;
  input logic [PA_W-1:0] ad_req_addr_o;
  input logic [PTE_VALUE_W-1:0] ad_req_old_o;
  input logic [PTE_VALUE_W-1:0] ad_req_new_o;
  input logic ad_rsp_valid_i;
  input logic [WK_W-1:0] ad_rsp_walker_i;
  input logic inv_valid_i;
  input logic [SD_TAG_W-1:0] inv_tag_i;
  input logic inv_done_o;
  input logic [SD_TAG_W-1:0] inv_done_tag_o;
  input logic [CFG_W-1:0] cfg_i;

  input logic [WALKERS-1:0] wk_busy;
  input logic [WALKERS*MQ_W-1:0] wk_mq;
  input logic alloc_valid;
  input logic [WALKERS-1:0] alloc_walker;
  input logic [MQ_W-1:0] alloc_mq;
  input logic [WALKERS-1:0] alloc_start;
  input logic [WALKERS-1:0] wk_req_valid;
  input logic [WALKERS-1:0] rq_pop;
  input logic [WALKERS*READ_W-1:0] rq_head;
  input logic [WALKERS-1:0] wk_cancel_ok;
  input logic [WALKERS-1:0] wk_stale;
  input logic [WALKERS-1:0] wk_charged;
  input logic [WALKERS*CORE_W-1:0] wk_charge_core;
  input logic [WALKERS*PART_W-1:0] wk_charge_part;
  input logic [WALKERS*MQ_W-1:0] wk_charge_mq;
  input logic [WALKERS-1:0] wk_release;
  input logic [CORES*COUNT_W-1:0] core_count;
  input logic [PARTS*COUNT_W-1:0] part_count;
  input logic [WALKERS*CORE_W-1:0] wk_core;
  input logic [WALKERS-1:0] wk_tx;
  input logic [WALKERS-1:0] wk_dead;
  input logic [WALKERS-1:0] wk_ad_valid;
  input logic [WALKERS-1:0] wk_ad_grant;
  input logic [WALKERS-1:0] ad_take;
  input logic [WALKERS-1:0] wk_fl_valid;
  input logic [WALKERS-1:0] wk_done_deferred;
  input logic inv_valid_q;
  input logic [SDC_W-1:0] inv_cmd_q;
  input logic [WALKERS-1:0] wk_inv_valid_q;
  input logic [WALKERS*SDC_W-1:0] wk_inv_cmd_q;

  default clocking cb @(posedge clk);
  endclocking
  // The disable condition only reads the reset, it does not flop it.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Walker ownership
  logic owner_clash;

  always_comb begin
    owner_clash = 1'b0;
    for (int w = 0; w < WALKERS; w++) begin
      for (int v = w + 1; v < WALKERS; v++) begin
        if (wk_busy[w] && wk_busy[v] && wk_mq[w*MQ_W+:MQ_W] == wk_mq[v*MQ_W+:MQ_W]) begin
          owner_clash = 1'b1;
        end
      end
    end
  end

  a_owner_unique :
  assert property (!owner_clash)
  else $error("two walkers own one miss-queue entry");

  // Entries walking, as seen at the ports
  logic [MQ_ENTRIES-1:0] walking;
  logic [MQ_ENTRIES-1:0] started;
  logic [MQ_ENTRIES-1:0] finished;
  logic [MQ_ENTRIES*CORE_W-1:0] mq_core_q;
  logic [MQ_ENTRIES-1:0] mq_wait_q;

  always_comb begin
    started  = '0;
    finished = walk_requeue_o;
    if (walk_start_valid_o) begin
      started[walk_start_mq_o] = 1'b1;
    end
    if (walk_done_valid_o && walk_done_ready_i) begin
      finished[walk_done_mq_o] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking   <= '0;
      mq_core_q <= '0;
      mq_wait_q <= '0;
    end else begin
      walking   <= (walking & ~finished) | started;
      mq_core_q <= mq_core_i;
      mq_wait_q <= mq_wait_i;
    end
  end

  a_start_once :
  assert property (walk_start_valid_o |-> !walking[walk_start_mq_o])
  else $error("entry started again while its walk is in flight");

  a_start_waiting :
  assert property (walk_start_valid_o |-> mq_wait_q[walk_start_mq_o])
  else $error("entry started that was not waiting");

  a_requeue_walking :
  assert property ((walk_requeue_o & ~walking) == '0)
  else $error("requeue of an entry that is not walking");

  a_done_walking :
  assert property (walk_done_valid_o |-> walking[walk_done_mq_o])
  else $error("result for an entry that is not walking");

  a_done_requeue_apart :
  assert property (walk_done_valid_o |-> !walk_requeue_o[walk_done_mq_o])
  else $error("entry requeued and finished in one cycle");

  a_walkers_enough :
  assert property ($countones(walking) <= WALKERS)
  else $error("more walks in flight than walkers");

  // Charges and counts
  // Every count register equals the number of walkers charged to it, and an
  // idle walker holds no charge.
  logic [CORE_W-1:0] charge_core[WALKERS];
  logic [PART_W-1:0] charge_part[WALKERS];
  int charged_core[CORES];
  int charged_part[PARTS];
  logic count_wrong;

  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      charge_core[w] = wk_charge_core[w*CORE_W+:CORE_W];
      charge_part[w] = wk_charge_part[w*PART_W+:PART_W];
    end
    for (int c = 0; c < CORES; c++) charged_core[c] = 0;
    for (int p = 0; p < PARTS; p++) charged_part[p] = 0;
    for (int w = 0; w < WALKERS; w++) begin
      if (wk_charged[w]) begin
        charged_core[charge_core[w]]++;
        charged_part[charge_part[w]]++;
      end
    end
    count_wrong = 1'b0;
    for (int c = 0; c < CORES; c++) begin
      if (int'(core_count[c*COUNT_W+:COUNT_W]) != charged_core[c]) count_wrong = 1'b1;
    end
    for (int p = 0; p < PARTS; p++) begin
      if (int'(part_count[p*COUNT_W+:COUNT_W]) != charged_part[p]) count_wrong = 1'b1;
    end
  end

  a_count_charges :
  assert property (!count_wrong)
  else $error("walker count differs from the walkers charged to it");

  a_idle_uncharged :
  assert property ((wk_busy & ~wk_charged) == '0)
  else $error("walker busy without a charge");

  // A charge ends once: by the release of an idle walker or by a new walk
  a_release_once :
  assert property ((wk_release & ~wk_charged) == '0)
  else $error("walker released without a charge");

  a_release_start :
  assert property ((wk_release & ~alloc_start & ~wk_charged) == '0 &&
      ((wk_release & alloc_start) == (alloc_start & wk_charged)))
  else $error("new walk of a charged walker without exactly one release");

  // Maxima. A partition's count rises only when the judge cycle, two cycles
  // earlier, saw it below the maximum registered a cycle before that.
  function automatic int max_of(input logic [CFG_W-1:0] cfg, input int p);
    return int'(cfg[CFG_PM_LSB+p*PM_W+PM_MAX_LSB+:QUOTA_W]);
  endfunction

  function automatic int quota_of(input logic [CFG_W-1:0] cfg, input int p);
    return int'(cfg[CFG_PM_LSB+p*PM_W+PM_QUOTA_LSB+:QUOTA_W]);
  endfunction

  function automatic int core_quota_of(input logic [CFG_W-1:0] cfg, input int c);
    return int'(cfg[CFG_CQ_LSB+c*QUOTA_W+:QUOTA_W]);
  endfunction

  // The allocator registers the configuration before its judge cycle
  logic [CFG_W-1:0] cfg_q;
  logic [CFG_W-1:0] cfg_qq;
  logic [CFG_W-1:0] cfg_qqq;

  always_ff @(posedge clk) begin
    cfg_q   <= cfg_i;
    cfg_qq  <= cfg_q;
    cfg_qqq <= cfg_qq;
  end

  generate
    for (genvar gp = 0; gp < PARTS; gp++) begin : g_part_max
      a_part_max :
      assert property (part_count[gp*COUNT_W+:COUNT_W] > $past(
          part_count[gp*COUNT_W+:COUNT_W]
      ) |-> int'(part_count[gp*COUNT_W+:COUNT_W]) <= max_of(
          cfg_qqq, gp
      ))
      else $error("partition %0d given a walker beyond its maximum", gp);
    end
  endgenerate

  a_count_range :
  assert property (charged_core.sum() <= WALKERS && charged_part.sum() <= WALKERS)
  else $error("more charges than walkers");

  // Rules of the judge cycle, restated from the interface specification
  // over the count registers and the allocator's copy of the queue, a cycle
  // old, and kept for the start two cycles later
  logic [MQ_ENTRIES-1:0] copy_wait;
  logic [MQ_ENTRIES*CORE_W-1:0] copy_core;
  logic [MQ_ENTRIES*PART_W-1:0] copy_part;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wait <= '0;
      copy_core <= '0;
      copy_part <= '0;
    end else begin
      copy_wait <= mq_wait_i;
      copy_core <= mq_core_i;
      copy_part <= mq_part_i;
    end
  end

  logic [MQ_ENTRIES-1:0] taken;
  logic [MQ_ENTRIES-1:0] waiting;
  logic [PARTS-1:0] part_room;
  logic [PARTS-1:0] part_waits;
  logic [MQ_ENTRIES-1:0] may_start;
  logic [MQ_ENTRIES*WALKERS-1:0] may_take;
  logic [WALKERS-1:0] walker_movable;
  logic [WALKERS-1:0] started_last;

  always_comb begin
    int count_c[CORES];
    int count_p[PARTS];
    logic [CORES-1:0] core_waits;
    logic [CORES-1:0] core_zero;
    logic [CORES-1:0] core_below;
    logic zero_alone;
    for (int c = 0; c < CORES; c++) count_c[c] = int'(core_count[c*COUNT_W+:COUNT_W]);
    for (int p = 0; p < PARTS; p++) count_p[p] = int'(part_count[p*COUNT_W+:COUNT_W]);
    taken = '0;
    for (int w = 0; w < WALKERS; w++) begin
      if (wk_charged[w]) taken[wk_charge_mq[w*MQ_W+:MQ_W]] = 1'b1;
    end
    waiting = copy_wait & ~taken;
    for (int p = 0; p < PARTS; p++) part_room[p] = count_p[p] < max_of(cfg_q, p);
    for (int c = 0; c < CORES; c++) core_below[c] = count_c[c] < core_quota_of(cfg_q, c);
    part_waits = '0;
    core_waits = '0;
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (waiting[e] && part_room[copy_part[e*PART_W+:PART_W]]) begin
        core_waits[copy_core[e*CORE_W+:CORE_W]] = 1'b1;
        // Only a partition below its quota, through a core below its own,
        // holds the others back
        if (count_p[copy_part[e*PART_W+:PART_W]] < quota_of(cfg_q, copy_part[e*PART_W+:PART_W]) &&
            core_below[copy_core[e*CORE_W+:CORE_W]])
          part_waits[copy_part[e*PART_W+:PART_W]] = 1'b1;
      end
    end
    // A core at quota 0 with no walker may take a free walker while no other
    // waiting core is below its quota or at quota 0 with a walker
    for (int c = 0; c < CORES; c++) core_zero[c] = core_quota_of(cfg_q, c) == 0 && count_c[c] == 0;
    zero_alone = 1'b1;
    for (int c = 0; c < CORES; c++) begin
      if (core_waits[c] && (core_below[c] || (core_quota_of(cfg_q, c) == 0 && count_c[c] != 0)))
        zero_alone = 1'b0;
    end
    zero_alone = zero_alone && wk_charged != '1;
    for (int w = 0; w < WALKERS; w++) begin
      walker_movable[w] = wk_charged[w] && wk_cancel_ok[w] && !wk_stale[w] && !started_last[w];
    end
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      int   c;
      int   p;
      logic grows;
      logic others_c;
      logic others_p;
      c = int'(copy_core[e*CORE_W+:CORE_W]);
      p = int'(copy_part[e*PART_W+:PART_W]);
      others_p = |(part_waits & ~(PARTS'(1) << p));
      others_c = |(core_waits & ~(CORES'(1) << c));
      grows = part_room[p] && (count_p[p] < quota_of(cfg_q, p) || !others_p);
      for (int w = 0; w < WALKERS; w++) begin
        int vc;
        int vp;
        vc = int'(charge_core[w]);
        vp = int'(charge_part[w]);
        if (!wk_charged[w]) begin
          may_take[e*WALKERS+w] = grows;
        end else if (grows) begin
          // A walk is taken only while no walker is free
          may_take[e*WALKERS+w] = (wk_charged == '1) && walker_movable[w] &&
              ((count_c[vc] > core_quota_of(cfg_q, vc) && |(core_waits & core_below & ~(CORES'(1) << vc))) ||
              (count_p[vp] > quota_of(cfg_q, vp) && |(part_waits & ~(PARTS'(1) << vp))));
        end else begin
          may_take[e*WALKERS+w] = walker_movable[w] && vp == p && vc != c &&
              count_c[vc] > core_quota_of(cfg_q, vc);
        end
      end
      if (grows) begin
        may_start[e] = waiting[e] &&
            (count_c[c] < core_quota_of(cfg_q, c) || !others_c || (core_zero[c] && zero_alone));
      end else begin
        may_start[e] = waiting[e] && count_c[c] < core_quota_of(cfg_q, c);
      end
    end
  end

  logic [MQ_ENTRIES-1:0] may_start_q;
  logic [MQ_ENTRIES-1:0] may_start_qq;
  logic [MQ_ENTRIES*WALKERS-1:0] may_take_q;
  logic [MQ_ENTRIES*WALKERS-1:0] may_take_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_last <= '0;
      may_start_q  <= '0;
      may_start_qq <= '0;
      may_take_q   <= '0;
      may_take_qq  <= '0;
    end else begin
      started_last <= alloc_start;
      may_start_q  <= may_start;
      may_start_qq <= may_start_q;
      may_take_q   <= may_take;
      may_take_qq  <= may_take_q;
    end
  end

  a_start_allowed :
  assert property (alloc_valid |-> may_start_qq[alloc_mq])
  else $error("entry %0d started against the quotas or maxima", alloc_mq);

  a_walker_allowed :
  assert property (alloc_valid |-> $onehot(
      alloc_walker
  ) && (may_take_qq[alloc_mq*WALKERS+:WALKERS] & alloc_walker) != '0)
  else $error("entry %0d started on a walker that it may not take", alloc_mq);

  a_start_spaced :
  assert property (alloc_start != '0 |=> alloc_start == '0)
  else $error("walks started in two cycles in a row");

  // A walk that is cancelled was cancellable and not stale in the cycle of
  // the pick
  a_victim_now :
  assert property ((alloc_start & wk_busy) != '0 |->
      (alloc_start & wk_busy & ~(wk_cancel_ok & ~wk_stale)) == '0)
  else $error("walk cancelled after it ended, went stale or sent its compare-and-set");

  // PTE read port
  a_req_stable :
  assert property (mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable(
      mem_req_addr_o
  ) && $stable(
      mem_req_core_o
  ) && $stable(
      mem_req_id_o
  ))
  else $error("PTE read changed or dropped before it was taken");

  // Walker whose queue head went into the request register
  logic [WALKERS-1:0] req_owner_q;
  logic [ SLOT_W-1:0] req_slot_q;
  logic [ SLOT_W-1:0] pop_slot;

  always_comb begin
    pop_slot = '0;
    for (int w = 0; w < WALKERS; w++) begin
      if (rq_pop[w]) pop_slot = rq_head[w*READ_W+PA_W+CORE_W+:SLOT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_owner_q <= '0;
      req_slot_q  <= '0;
    end else if (!mem_req_valid_o || mem_req_ready_i) begin
      req_owner_q <= rq_pop;
      req_slot_q  <= pop_slot;
    end
  end

  a_req_pop_one :
  assert property ($onehot0(rq_pop))
  else $error("two read queues popped in one cycle");

  a_req_granted :
  assert property (mem_req_valid_o |->
      req_owner_q == (WALKERS'(1) << mem_req_id_o[ID_WALKER_W-1:0]) &&
      mem_req_id_o[PORT_ID_W-1:ID_WALKER_W] == req_slot_q)
  else $error("PTE read presented that no read queue gave");

  a_req_kept :
  assert property (req_owner_q != '0 |-> mem_req_valid_o)
  else $error("PTE read granted to a walker but not presented");

  a_req_aligned :
  assert property (mem_req_valid_o |-> mem_req_addr_o[2:0] == 3'd0)
  else $error("PTE read not 8-byte aligned");

  // Outstanding read ids, both beats each
  logic [IDS-1:0] outstanding;
  logic [IDS-1:0] beat0_seen;
  logic [IDS-1:0] beat1_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      beat0_seen  <= '0;
      beat1_seen  <= '0;
    end else begin
      if (mem_rsp_valid_i) begin
        if (mem_rsp_beat_i ? beat0_seen[mem_rsp_id_i] : beat1_seen[mem_rsp_id_i]) begin
          outstanding[mem_rsp_id_i] <= 1'b0;
          beat0_seen[mem_rsp_id_i]  <= 1'b0;
          beat1_seen[mem_rsp_id_i]  <= 1'b0;
        end else if (mem_rsp_beat_i) begin
          beat1_seen[mem_rsp_id_i] <= 1'b1;
        end else begin
          beat0_seen[mem_rsp_id_i] <= 1'b1;
        end
      end
      if (mem_req_valid_o && mem_req_ready_i) begin
        outstanding[mem_req_id_o] <= 1'b1;
      end
    end
  end

  a_req_id_form :
  assert property (mem_req_valid_o |-> int'(mem_req_id_o[ID_WALKER_W-1:0]) < WALKERS)
  else $error("PTE read id outside the walker range");

  a_req_id_free :
  assert property (mem_req_valid_o && mem_req_ready_i |-> !outstanding[mem_req_id_o])
  else $error("PTE read id reused while outstanding");

  a_rsp_id_known :
  assert property (mem_rsp_valid_i |-> outstanding[mem_rsp_id_i])
  else $error("response id matches no outstanding read");

  a_rsp_beat_once :
  assert property (mem_rsp_valid_i |->
      !(mem_rsp_beat_i ? beat1_seen[mem_rsp_id_i] : beat0_seen[mem_rsp_id_i]))
  else $error("response beat repeated");

  // A/D port
  a_ad_stable :
  assert property (ad_req_valid_o && !ad_req_ready_i |=> ad_req_valid_o && $stable(
      ad_req_log_o
  ) && $stable(
      ad_req_walker_o
  ) && $stable(
      ad_req_core_o
  ) && $stable(
      ad_req_addr_o
  ) && $stable(
      ad_req_old_o
  ) && $stable(
      ad_req_new_o
  ))
  else $error("A/D request changed or dropped before it was taken");

  a_ad_aligned :
  assert property (ad_req_valid_o |-> ad_req_addr_o[2:0] == 3'd0)
  else $error("A/D request not 8-byte aligned");

  a_ad_walker_range :
  assert property (ad_req_valid_o |-> int'(ad_req_walker_o) < WALKERS)
  else $error("A/D request from a walker outside the pool");

  a_ad_core :
  assert property (ad_req_valid_o |-> ad_req_core_o == wk_core[ad_req_walker_o*CORE_W+:CORE_W])
  else $error("A/D request without the core of its walk");

  a_ad_bits_only :
  assert property (ad_req_valid_o |->
      (ad_req_old_o & ~AD_MASK) == (ad_req_new_o & ~AD_MASK) &&
      (ad_req_old_o & ~ad_req_new_o) == '0 && ad_req_old_o != ad_req_new_o)
  else $error("A/D request changes more than setting A or D");

  // The kind of request follows the walk, and a dead walk logs nothing
  a_ad_no_tx_cas :
  assert property (ad_req_valid_o |-> ad_req_log_o == wk_tx[ad_req_walker_o])
  else $error("compare-and-set from a transactional walk, or a log from a plain one");

  a_ad_no_dead_log :
  assert property ((ad_take & wk_dead) == '0)
  else $error("A/D request taken from a dead walk");

  a_ad_grant_valid :
  assert property ((ad_take & ~wk_ad_valid) == '0)
  else $error("A/D request taken from a walker that asked for none");

  a_ad_grant_late :
  assert property (wk_ad_grant == $past(ad_take))
  else $error("A/D grant not shown one cycle after the take");

  // One request a walker, from its grant until the answer
  logic [WALKERS-1:0] ad_open;
  logic [WALKERS-1:0] ad_answer;

  always_comb begin
    ad_answer = '0;
    if (ad_rsp_valid_i) begin
      ad_answer[ad_rsp_walker_i] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_open <= '0;
    end else begin
      ad_open <= (ad_open & ~ad_answer) | ad_take;
    end
  end

  a_ad_one_open :
  assert property ((ad_take & ad_open) == '0 && (wk_ad_valid & ad_open & ~wk_ad_grant) == '0)
  else $error("second A/D request from a walker before its answer");

  a_ad_answer_known :
  assert property (ad_rsp_valid_i |-> int'(ad_rsp_walker_i) < WALKERS && ad_open[ad_rsp_walker_i])
  else $error("A/D answer to a walker with no request");

  a_ad_no_cancel :
  assert property ((wk_cancel_ok & (ad_open | wk_ad_valid)) == '0)
  else $error("walker open to cancel while its A/D request is pending");

  a_ad_logged_no_fill :
  assert property ((wk_fl_valid & wk_done_deferred) == '0)
  else $error("walk-cache fill from a walk that logged an update");

  a_ad_logged_tx :
  assert property ((wk_done_deferred & ~wk_tx & wk_busy) == '0)
  else $error("plain walk marked deferred");

  a_ad_busy :
  assert property ((ad_open & ~wk_busy) == '0)
  else $error("walker freed while its A/D request is pending");

  // Done port
  // Only two bits may move while a result waits: a shootdown can clear
  // fill, and a transaction abort can set aborted.
  a_done_stable :
  assert property (walk_done_valid_o && !walk_done_ready_i |=> walk_done_valid_o && $stable(
      walk_done_mq_o
  ) && $stable(
      walk_done_entry_o
  ) && $stable(
      walk_done_fault_o
  ) && $stable(
      walk_done_gpa_o
  ) && $stable(
      walk_done_gpa_imp_o
  ) && $stable(
      walk_done_ad_fault_o
  ) && $stable(
      walk_done_ad_gpa_o
  ) && $stable(
      walk_done_deferred_o
  ) && !(walk_done_fill_o && !$past(
      walk_done_fill_o
  )) && !(!walk_done_aborted_o && $past(
      walk_done_aborted_o
  )))
  else $error("walk result changed before it was taken");

  a_fill_clean :
  assert property (walk_done_valid_o && walk_done_fill_o |->
      walk_done_fault_o == FLT_NONE && !walk_done_aborted_o && !walk_done_deferred_o)
  else $error("fill allowed on a faulted, aborted or deferred result");

  // Fault kinds and the entry of a final-address fault
  logic done_final;

  assign done_final = walk_done_valid_o && !walk_done_gpa_imp_o && !walk_done_aborted_o &&
      (walk_done_fault_o == FLT_GUEST_PAGE || walk_done_fault_o == FLT_ACCESS);

  a_imp_fault :
  assert property (walk_done_valid_o && walk_done_gpa_imp_o |->
      walk_done_fault_o == FLT_GUEST_PAGE || walk_done_fault_o == FLT_ACCESS)
  else $error("gpa_imp set on a result that is not a guest-page or access fault");

  a_final_leaf :
  assert property (done_final && walk_done_entry_o[L1E_S1EN] |->
      (walk_done_entry_o[L1E_S1R] || walk_done_entry_o[L1E_S1X]) &&
      walk_done_entry_o[L1E_SIZE_LSB+:PGSZ_W] == walk_done_entry_o[L1E_S1SIZE_LSB+:PGSZ_W])
  else $error("final-address fault without the stage-1 leaf in its entry");

  // A/D update faults. The walk's kinds are those of its entry when it
  // started, which the walker takes in that cycle.
  logic [ACCMASK_W-1:0] walk_kinds[MQ_ENTRIES];
  logic [ACCMASK_W-1:0] ad_faulted;
  logic ad_code_bad;
  logic ad_guest;

  always_ff @(posedge clk) begin
    if (walk_start_valid_o) walk_kinds[walk_start_mq_o] <= mq_rd_accmask_i;
  end

  always_comb begin
    ad_code_bad = 1'b0;
    ad_guest = 1'b0;
    for (int k = 0; k < ACCMASK_W; k++) begin
      ad_faulted[k] = walk_done_ad_fault_o[k*FLT_W+:FLT_W] != FLT_NONE;
      if (walk_done_ad_fault_o[k*FLT_W+:FLT_W] == FLT_PAGE) ad_code_bad = 1'b1;
      if (walk_done_ad_fault_o[k*FLT_W+:FLT_W] == FLT_GUEST_PAGE) ad_guest = 1'b1;
    end
  end

  a_ad_fault_kind :
  assert property (walk_done_valid_o |-> (ad_faulted & ~walk_kinds[walk_done_mq_o]) == '0)
  else $error("A/D update fault for an access kind that the walk did not serve");

  a_ad_fault_code :
  assert property (walk_done_valid_o |-> !ad_code_bad)
  else $error("A/D update fault that is a page fault");

  a_ad_gpa_guest :
  assert property (walk_done_valid_o && walk_done_ad_gpa_o != '0 |-> ad_guest)
  else $error("A/D fault address without a guest-page code");

  // Walker occupancy
  a_busy_matches :
  assert property (walk_busy_o == wk_busy)
  else $error("walker occupancy output differs from the walkers");

  a_busy_core :
  assert property (walk_start_valid_o |-> (walk_busy_o & ~$past(
      walk_busy_o
  )) == '0 || mq_core_q[walk_start_mq_o*CORE_W+:CORE_W] == walk_core_o[$clog2(
      walk_busy_o&~$past(walk_busy_o)
  )*CORE_W+:CORE_W])
  else $error("walker started without the core of its miss");

  // Shootdown answer, two cycles after the broadcast
  a_inv_done :
  assert property (inv_valid_i |-> ##2 inv_done_o && inv_done_tag_o == $past(inv_tag_i, 2))
  else $error("shootdown not answered one cycle after the pool's apply cycle");

  a_inv_done_only :
  assert property (!inv_valid_i |-> ##2 !inv_done_o)
  else $error("shootdown answer without a command");

  // Walker copies of the broadcast
  a_inv_copy :
  assert property (wk_inv_valid_q == {WALKERS{inv_valid_q}} && wk_inv_cmd_q == {WALKERS{inv_cmd_q}})
  else $error("walker copy of the shootdown broadcast differs from the broadcast");

endmodule

bind skh_walk skh_walk_chk #(
    .CORES  (CORES),
    .WALKERS(WALKERS)
) u_walk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mq_wait_i(mq_wait_i),
    .mq_core_i(mq_core_i),
    .mq_part_i(mq_part_i),
    .walk_start_valid_o(walk_start_valid_o),
    .walk_start_mq_o(walk_start_mq_o),
    .mq_rd_accmask_i(mq_rd_accmask_i),
    .walk_requeue_o(walk_requeue_o),
    .walk_done_valid_o(walk_done_valid_o),
    .walk_done_ready_i(walk_done_ready_i),
    .walk_done_mq_o(walk_done_mq_o),
    .walk_done_entry_o(walk_done_entry_o),
    .walk_done_fault_o(walk_done_fault_o),
    .walk_done_gpa_o(walk_done_gpa_o),
    .walk_done_gpa_imp_o(walk_done_gpa_imp_o),
    .walk_done_ad_fault_o(walk_done_ad_fault_o),
    .walk_done_ad_gpa_o(walk_done_ad_gpa_o),
    .walk_done_fill_o(walk_done_fill_o),
    .walk_done_deferred_o(walk_done_deferred_o),
    .walk_done_aborted_o(walk_done_aborted_o),
    .walk_busy_o(walk_busy_o),
    .walk_core_o(walk_core_o),
    .mem_req_valid_o(mem_req_valid_o),
    .mem_req_ready_i(mem_req_ready_i),
    .mem_req_addr_o(mem_req_addr_o),
    .mem_req_core_o(mem_req_core_o),
    .mem_req_id_o(mem_req_id_o),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_id_i(mem_rsp_id_i),
    .mem_rsp_beat_i(mem_rsp_beat_i),
    .ad_req_valid_o(ad_req_valid_o),
    .ad_req_ready_i(ad_req_ready_i),
    .ad_req_log_o(ad_req_log_o),
    .ad_req_walker_o(ad_req_walker_o),
    .ad_req_core_o(ad_req_core_o),
    .ad_req_addr_o(ad_req_addr_o),
    .ad_req_old_o(ad_req_old_o),
    .ad_req_new_o(ad_req_new_o),
    .ad_rsp_valid_i(ad_rsp_valid_i),
    .ad_rsp_walker_i(ad_rsp_walker_i),
    .inv_valid_i(inv_valid_i),
    .inv_tag_i(inv_tag_i),
    .inv_done_o(inv_done_o),
    .inv_done_tag_o(inv_done_tag_o),
    .cfg_i(cfg_i),
    .wk_busy(wk_busy),
    .wk_mq(wk_mq),
    .alloc_valid(alloc_valid),
    .alloc_walker(alloc_walker),
    .alloc_mq(alloc_mq),
    .alloc_start(alloc_start),
    .wk_req_valid(wk_req_valid),
    .rq_pop(rq_pop),
    .rq_head(rq_head),
    .wk_cancel_ok(wk_cancel_ok),
    .wk_stale(wk_stale),
    .wk_charged(wk_charged),
    .wk_charge_core(wk_charge_core),
    .wk_charge_part(wk_charge_part),
    .wk_charge_mq(wk_charge_mq),
    .wk_release(wk_release),
    .core_count(core_count),
    .part_count(part_count),
    .wk_core(wk_core),
    .wk_tx(wk_tx),
    .wk_dead(wk_dead),
    .wk_ad_valid(wk_ad_valid),
    .wk_ad_grant(wk_ad_grant),
    .ad_take(ad_take),
    .wk_fl_valid(wk_fl_valid),
    .wk_done_deferred(wk_done_deferred),
    .inv_valid_q(inv_valid_q),
    .inv_cmd_q(inv_cmd_q),
    .wk_inv_valid_q(wk_inv_valid_q),
    .wk_inv_cmd_q(wk_inv_cmd_q)
);
