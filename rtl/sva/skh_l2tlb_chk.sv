// Checker for skh_l2tlb
module skh_l2tlb_chk #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    l1_req_valid_i,
    l1_req_ready_o,
    l1_req_vpn_i,
    l1_req_id_i,
    l1_req_acc_i,
    l1_req_tx_i,
    l1_req_ctx_i,
    l1_rsp_valid_o,
    l1_rsp_ids_o,
    walk_done_valid_i,
    walk_done_ready_o,
    walk_done_mq_i,
    walk_done_entry_i,
    walk_done_fault_i,
    walk_done_fill_i,
    walk_done_aborted_i,
    walk_done_ad_fault_i,
    walk_done_ad_gpa_i,
    walk_start_valid_i,
    walk_start_mq_i,
    walk_requeue_i,
    mq_wait_o,
    inv_valid_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o,
    s0_valid,
    s0_core,
    s0_virt,
    s0_vmid,
    s0_asid,
    s0_hit_a,
    s0_num_a,
    s0_hit_g,
    s0_num_g,
    ct_valid,
    ct_global,
    ct_virt,
    ct_vmid,
    ct_asid,
    ct_num,
    s4_miss,
    s5_miss,
    s5_core,
    s5_id,
    s5_tx,
    s5_replay,
    mq_merged,
    mq_alloc,
    mq_follow,
    mq_alloc_into,
    mq_lead_into,
    mq_park,
    mq_count,
    rp_hold,
    ct_live,
    ct_retired,
    bank_fill_write,
    fl_num,
    sp_fill_write,
    sp_valid,
    sp_num,
    dn_answer,
    dn_deferred,
    dn_cores,
    dn_tx,
    dn_fill,
    tok_holder_i,
    mq_state,
    mq_lead,
    mq_tx,
    mq_core,
    mq_vpn,
    mq_key,
    mq_dead,
    mq_req,
    dn_head,
    dn_valid,
    dn_mq,
    dn_sel
);

  `include "skh_defs.vh"

  localparam LANES = L2_BANKS;
  localparam CNT_W = 5;
  localparam NUMS = 1 << CTXN_W;
  localparam CAP = MQ_ENTRIES / CORES;
  localparam REQ_W = VPN_W + MISS_ID_W + ACC_W + 1 + CTX_W;
  localparam DONE_W = MQ_W + L1E_W + FLT_W + ADF_W + GPA_W;

  input logic clk;
  input logic rst_n;

  input logic [CORES-1:0] l1_req_valid_i;
  input logic [CORES-1:0] l1_req_ready_o;
  input logic [CORES*VPN_W-1:0] l1_req_vpn_i;
  input logic [CORES*MISS_ID_W-1:0] l1_req_id_i;
  input logic [CORES*ACC_W-1:0] l1_req_acc_i;
  input logic [CORES-1:0] l1_req_tx_i;
  input logic [CORES*CTX_W-1:0] l1_req_ctx_i;
  input logic [CORES-1:0] l1_rsp_valid_o;
  input logic [CORES*MISS_IDS-1:0] l1_rsp_ids_o;

  input logic walk_done_valid_i;
  input logic walk_done_ready_o;
  input logic [MQ_W-1:0] walk_done_mq_i;
  input logic [L1E_W-1:0] walk_done_entry_i;
  input logic [FLT_W-1:0] walk_done_fault_i;
  input logic walk_done_fill_i;
  input logic walk_done_aborted_i;
  input logic [ADF_W-1:0] walk_done_ad_fault_i;
  input logic [GPA_W-1:0] walk_done_ad_gpa_i;
  input logic walk_start_valid_i;
  input logic [MQ_W-1:0] walk_start_mq_i;
  input logic [MQ_ENTRIES-1:0] walk_requeue_i;
  input logic [MQ_ENTRIES-1:0] mq_wait_o;

  input logic inv_valid_i;
  input logic [SD_TAG_W-1:0] inv_tag_i;
  input logic inv_done_o;
  input logic [SD_TAG_W-1:0] inv_done_tag_o;

  // Lanes, miss queue and replay
  input logic [LANES-1:0] s0_valid;
  input logic [LANES*CORE_W-1:0] s0_core;
  input logic [LANES-1:0] s0_virt;
  input logic [LANES*VMID_W-1:0] s0_vmid;
  input logic [LANES*ASID_W-1:0] s0_asid;
  input logic [LANES-1:0] s0_hit_a;
  input logic [LANES*CTXN_W-1:0] s0_num_a;
  input logic [LANES-1:0] s0_hit_g;
  input logic [LANES*CTXN_W-1:0] s0_num_g;
  input logic [CTXT_ENTRIES-1:0] ct_valid;
  input logic [CTXT_ENTRIES-1:0] ct_global;
  input logic [CTXT_ENTRIES-1:0] ct_virt;
  input logic [VMID_W-1:0] ct_vmid[CTXT_ENTRIES];
  input logic [ASID_W-1:0] ct_asid[CTXT_ENTRIES];
  input logic [CTXN_W-1:0] ct_num[CTXT_ENTRIES];
  input logic [LANES-1:0] s4_miss;
  input logic [LANES-1:0] s5_miss;
  input logic [LANES*CORE_W-1:0] s5_core;
  input logic [LANES*MISS_ID_W-1:0] s5_id;
  input logic [LANES-1:0] s5_tx;
  input logic [LANES-1:0] s5_replay;
  input logic [LANES-1:0] mq_merged;
  input logic [LANES-1:0] mq_alloc;
  input logic [LANES-1:0] mq_follow;
  input logic [MQ_ENTRIES-1:0] mq_alloc_into[LANES];
  input logic [MQ_ENTRIES-1:0] mq_lead_into[LANES];
  input logic [LANES-1:0] mq_park;
  input logic [CORES*CNT_W-1:0] mq_count;
  input logic [CORES-1:0] rp_hold;

  // Context numbers and fills
  input logic [NUMS-1:0] ct_live;
  input logic [NUMS-1:0] ct_retired;
  input logic [LANES-1:0] bank_fill_write;
  input logic [CTXN_W-1:0] fl_num;
  input logic sp_fill_write;
  input logic [L2_SP_ENTRIES-1:0] sp_valid;
  input logic [L2_SP_ENTRIES*CTXN_W-1:0] sp_num;

  // Walk results leaving the done queue
  input logic dn_answer;
  input logic dn_deferred;
  input logic [CORES-1:0] dn_cores;
  input logic dn_tx;
  input logic dn_fill;

  // Miss-queue entries, for the following rules
  localparam MQ_ST_W = 3;
  localparam [MQ_ST_W-1:0] MQ_WAIT = 3'd1;
  localparam [MQ_ST_W-1:0] MQ_WALK = 3'd2;
  localparam [MQ_ST_W-1:0] MQ_FOLLOW = 3'd3;
  localparam [MQ_ST_W-1:0] MQ_LOOK = 3'd4;
  localparam [MQ_ST_W-1:0] MQ_PROBE = 3'd5;
  localparam MQ_KEY_W = 41 + PRIV_W + 4;

  input logic [CORES-1:0] tok_holder_i;
  input logic [MQ_ST_W-1:0] mq_state[MQ_ENTRIES];
  input logic [MQ_W-1:0] mq_lead[MQ_ENTRIES];
  input logic [MQ_ENTRIES-1:0] mq_tx;
  input logic [CORE_W-1:0] mq_core[MQ_ENTRIES];
  input logic [VPN_W-1:0] mq_vpn[MQ_ENTRIES];
  input logic [MQ_KEY_W-1:0] mq_key[MQ_ENTRIES];
  input logic [MQ_ENTRIES-1:0] mq_dead;
  input logic [CORES*MISS_IDS-1:0] mq_req[MQ_ENTRIES];
  input logic dn_head;
  input logic dn_valid;
  input logic [MQ_W-1:0] dn_mq;
  input logic [MQ_ENTRIES-1:0] dn_sel;

  // A following entry is never offered to a walker, and its leader waits or
  // walks and follows nothing, so leaders and followers form no chain
  for (genvar e = 0; e < MQ_ENTRIES; e++) begin : g_follow
    a_follow_not_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_state[e] == MQ_FOLLOW |-> !mq_wait_o[e])
    else $error("following entry %0d offered to a walker", e);

    a_follow_leader :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_state[e] == MQ_FOLLOW |-> mq_lead[e] != MQ_W'(e) &&
        (mq_state[mq_lead[e]] == MQ_WAIT || mq_state[mq_lead[e]] == MQ_WALK))
    else $error("entry %0d follows entry %0d in state %0d", e, mq_lead[e], mq_state[mq_lead[e]]);

    a_holder_not_following :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_state[e] == MQ_FOLLOW && mq_tx[e] && tok_holder_i[mq_core[e]] |=> mq_state[e] != MQ_FOLLOW)
    else $error("transactional entry %0d of the token holder kept following", e);

    // How a follower leaves its leader. An answered leader hands its
    // followers to a lookup or a walker, so none is left behind. A leader
    // that goes back to waiting keeps its transactional followers of other
    // cores and sends the others to wait.
    logic answered;
    logic back;
    logic keeps;

    always_comb begin
      answered = dn_answer && dn_mq == mq_lead[e];
      back = (walk_requeue_i[mq_lead[e]] && mq_state[mq_lead[e]] == MQ_WALK) ||
          (dn_valid && !dn_answer && dn_mq == mq_lead[e]);
      keeps = mq_tx[e] && mq_core[e] != mq_core[mq_lead[e]];
    end

    a_follow_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_state[e] == MQ_FOLLOW && answered |=> mq_state[e] == MQ_WAIT || mq_state[e] == MQ_LOOK)
    else $error("entry %0d still follows after its leader was answered", e);

    a_follow_keeps :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_state[e] == MQ_FOLLOW && keeps && !answered && !tok_holder_i[mq_core[e]] |=>
        mq_state[e] == MQ_FOLLOW)
    else $error("transactional entry %0d of another core stopped following a live leader", e);

    a_follow_plain_back :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_state[e] == MQ_FOLLOW && !keeps && back && !answered |=> mq_state[e] == MQ_WAIT)
    else $error("entry %0d kept following a leader that went back to waiting", e);
  end

  // The head of the done path is a walk's result or a lookup's hit, so its
  // entry walks or looks up
  a_head_begun :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_head |-> mq_state[dn_mq] == MQ_WALK || mq_state[dn_mq] == MQ_PROBE)
  else $error("entry %0d at the head of the done path in state %0d", dn_mq, mq_state[dn_mq]);

  // The registered one-hot head names the entry of dn_mq, and none when the
  // done path is empty
  a_head_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_sel == (dn_head ? MQ_ENTRIES'(1) << dn_mq : '0))
  else $error("done path head %0h, expected entry %0d (pending %0b)", dn_sel, dn_mq, dn_head);

  a_follow_walk_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start_valid_i |-> mq_state[walk_start_mq_i] != MQ_FOLLOW)
  else $error("walker took following entry %0d", walk_start_mq_i);

  // One following entry looks up the L2 at a time
  logic [MQ_ENTRIES-1:0] probing;

  always_comb begin
    for (int e = 0; e < MQ_ENTRIES; e++) probing[e] = (mq_state[e] == MQ_PROBE);
  end

  // The held counts, kept as registers, match the entries
  for (genvar c = 0; c < CORES; c++) begin : g_held
    logic [CNT_W-1:0] entries;

    always_comb begin
      entries = '0;
      for (int e = 0; e < MQ_ENTRIES; e++) begin
        if (mq_state[e] != '0 && mq_core[e] == CORE_W'(c)) entries++;
      end
    end

    a_held_count :
    assert property (@(posedge clk) disable iff (!rst_n) mq_count[c*CNT_W+:CNT_W] == entries)
    else $error("core %0d held count %0d, entries %0d", c, mq_count[c*CNT_W+:CNT_W], entries);
  end

  a_one_probe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(probing))
  else $error("entries %b look up the L2 at once", probing);

  // Miss-queue occupancy
  logic [CNT_W:0] held_total;

  always_comb begin
    held_total = '0;
    for (int c = 0; c < CORES; c++) begin
      held_total += (CNT_W + 1)'(mq_count[c*CNT_W+:CNT_W]);
    end
  end

  a_mq_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= (CNT_W + 1)'(MQ_ENTRIES))
  else $error("miss queue holds %0d entries", held_total);

  for (genvar c = 0; c < CORES; c++) begin : g_core
    a_mq_core_cap :
    assert property (@(posedge clk) disable iff (!rst_n) mq_count[c*CNT_W+:CNT_W] <= CNT_W'(CAP))
    else $error("core %0d holds %0d miss-queue entries, cap %0d", c, mq_count[c*CNT_W+:CNT_W], CAP);
  end

  // One lookup of a core a cycle enters the lanes, so one leaves them
  function automatic int lanes_of(logic [LANES-1:0] valid, logic [LANES*CORE_W-1:0] core, int c);
    int count = 0;
    for (int l = 0; l < LANES; l++) begin
      if (valid[l] && int'(core[l*CORE_W+:CORE_W]) == c) count++;
    end
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        a_s0_once :
        assert (lanes_of(s0_valid, s0_core, c) <= 1)
        else $error("core %0d entered %0d lanes in one cycle", c, lanes_of(s0_valid, s0_core, c));
      end
    end
  end

  // Context numbers resolved a cycle ahead are those of the table now
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (s0_valid[l]) begin
          logic hit_a;
          logic hit_g;
          logic [CTXN_W-1:0] num_a;
          logic [CTXN_W-1:0] num_g;
          hit_a = 1'b0;
          hit_g = 1'b0;
          num_a = '0;
          num_g = '0;
          for (int e = 0; e < CTXT_ENTRIES; e++) begin
            if (ct_valid[e] && ct_virt[e] == s0_virt[l] && ct_vmid[e] == s0_vmid[l*VMID_W+:VMID_W]) begin
              if (ct_global[e]) begin
                hit_g = 1'b1;
                num_g = ct_num[e];
              end else if (ct_asid[e] == s0_asid[l*ASID_W+:ASID_W]) begin
                hit_a = 1'b1;
                num_a = ct_num[e];
              end
            end
          end
          a_s0_context :
          assert (s0_hit_a[l] == hit_a && s0_hit_g[l] == hit_g &&
                  (!hit_a || s0_num_a[l*CTXN_W+:CTXN_W] == num_a) &&
                  (!hit_g || s0_num_g[l*CTXN_W+:CTXN_W] == num_g))
          else $error("lane %0d resolved context hits %b%b numbers %0d %0d, the table gives %b%b %0d %0d",
                      l, s0_hit_a[l], s0_hit_g[l], s0_num_a[l*CTXN_W+:CTXN_W],
                      s0_num_g[l*CTXN_W+:CTXN_W], hit_a, hit_g, num_a, num_g);
        end
      end
    end
  end

  // A miss parks only at its cap or behind an older parked miss, and a replay
  // never parks again, because it was sent out against counted room
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (mq_park[l]) begin
          a_park_reason :
          assert (mq_count[int'(s5_core[l*CORE_W+:CORE_W])*CNT_W+:CNT_W] >= CNT_W'(CAP) ||
                  rp_hold[s5_core[l*CORE_W+:CORE_W]])
          else
            $error(
                "lane %0d parked a miss of core %0d with room in the queue",
                l,
                s5_core[l*CORE_W+:CORE_W]
            );
          a_replay_not_parked :
          assert (!s5_replay[l])
          else $error("lane %0d parked a replay of core %0d again", l, s5_core[l*CORE_W+:CORE_W]);
        end
      end
    end
  end

  // Miss intake. A lane's miss is taken in the cycle after S4, and there it
  // is counted exactly once: merged, following, waiting or parked. A merged
  // requester is held by exactly one entry in the next cycle, and a parked
  // one by none. A new entry's requester is written a cycle later, so an
  // allocated one is checked two cycles on, when its entry cannot yet have
  // been answered.
  logic [LANES-1:0] intake_q[2];
  logic [LANES-1:0] intake_merged_q[2];
  logic [LANES-1:0] intake_alloc_q[2];
  int intake_bit_q[2][LANES];

  function automatic int holders(int bit_index);
    int count = 0;
    for (int e = 0; e < MQ_ENTRIES; e++) begin
      if (mq_state[e] != '0 && mq_req[e][bit_index]) count++;
    end
    return count;
  endfunction

  logic [MQ_ENTRIES-1:0] following;

  always_comb begin
    for (int e = 0; e < MQ_ENTRIES; e++) following[e] = (mq_state[e] == MQ_FOLLOW);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_intake
    a_intake_second_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) s5_miss[l] == $past(s4_miss[l]))
    else $error("lane %0d miss lost or made between its two cycles", l);

    a_intake_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        s5_miss[l] |-> $onehot({mq_merged[l], mq_alloc[l] && mq_follow[l],
                                mq_alloc[l] && !mq_follow[l], mq_park[l]}))
    else $error("lane %0d miss merged %0d, allocated %0d (following %0d), parked %0d", l,
                mq_merged[l], mq_alloc[l], mq_follow[l], mq_park[l]);

    // A new following entry follows in the next cycle, even when its leader
    // goes back to waiting in the cycle it is made
    logic made_follow_q;
    logic [MQ_ENTRIES-1:0] made_into_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        made_follow_q <= 1'b0;
        made_into_q <= '0;
      end else begin
        made_follow_q <= mq_alloc[l] && mq_follow[l];
        made_into_q <= mq_alloc_into[l];
      end
    end

    a_intake_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        made_follow_q |-> $onehot(made_into_q) && (made_into_q & following) == made_into_q)
    else $error("lane %0d made a following entry that does not follow", l);

    a_intake_one_leader :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mq_lead_into[l]))
    else $error("lane %0d found leaders %b", l, mq_lead_into[l]);

    a_intake_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !s5_miss[l] |-> !mq_merged[l] && !mq_alloc[l] && !mq_park[l])
    else $error("lane %0d counted a miss it does not hold", l);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_q <= '{default: '0};
      intake_merged_q <= '{default: '0};
      intake_alloc_q <= '{default: '0};
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (intake_q[0][l] && !intake_alloc_q[0][l]) begin
          a_intake_held :
          assert (holders(intake_bit_q[0][l]) == (intake_merged_q[0][l] ? 1 : 0))
          else
            $error(
                "lane %0d miss (requester bit %0d) held by %0d entries, %s",
                l,
                intake_bit_q[0][l],
                holders(intake_bit_q[0][l]),
                intake_merged_q[0][l] ? "merged" : "parked"
            );
        end
        if (intake_q[1][l] && intake_alloc_q[1][l]) begin
          a_intake_allocated :
          assert (holders(intake_bit_q[1][l]) == 1)
          else
            $error(
                "lane %0d miss (requester bit %0d) held by %0d entries after its allocation",
                l,
                intake_bit_q[1][l],
                holders(intake_bit_q[1][l])
            );
        end
        intake_q[0][l] <= s5_miss[l];
        intake_merged_q[0][l] <= mq_merged[l];
        intake_alloc_q[0][l] <= mq_alloc[l];
        intake_bit_q[0][l] <= int'(s5_core[l*CORE_W+:CORE_W]) * MISS_IDS +
            int'(s5_id[l*MISS_ID_W+:MISS_ID_W]);
      end
      intake_q[1] <= intake_q[0];
      intake_merged_q[1] <= intake_merged_q[0];
      intake_alloc_q[1] <= intake_alloc_q[0];
      intake_bit_q[1] <= intake_bit_q[0];
    end
  end

  // Two entries of one page, context and walk key are never both waiting or
  // walking unless one follows the other. We check it where entries are made:
  // an entry made to wait for a walker has no twin that was waiting or
  // walking, alive and not at the head of the done path when it was made,
  // including an entry that its lane made in the cycle between. The token
  // holder's transactional misses are exempt, as they never follow. The
  // fields are compared two cycles later, once the new entry's are written.
  logic [MQ_ENTRIES-1:0] leading_q[2];
  logic [LANES-1:0] made_q[2];
  int made_entry_q[2][LANES];

  function automatic bit twins(int e, int f);
    return mq_vpn[e] == mq_vpn[f] && mq_key[e] == mq_key[f] && mq_tx[e] == mq_tx[f] &&
        (!mq_tx[e] || mq_core[e] == mq_core[f]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leading_q <= '{default: '0};
      made_q <= '{default: '0};
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (made_q[1][l] && !mq_dead[made_entry_q[1][l]]) begin
          for (int f = 0; f < MQ_ENTRIES; f++) begin
            if (f != made_entry_q[1][l] && leading_q[1][f] && mq_state[f] != '0) begin
              a_intake_no_twin :
              assert (!twins(made_entry_q[1][l], f))
              else $error("entry %0d made to wait beside entry %0d of the same page and key",
                          made_entry_q[1][l], f);
            end
          end
        end
      end
      for (int e = 0; e < MQ_ENTRIES; e++) begin
        leading_q[0][e] <= (mq_state[e] == MQ_WAIT || mq_state[e] == MQ_WALK) && !mq_dead[e] &&
            !(dn_head && dn_mq == MQ_W'(e));
      end
      for (int l = 0; l < LANES; l++) begin
        made_q[0][l] <= mq_alloc[l] && !mq_follow[l] &&
            !(s5_tx[l] && tok_holder_i[s5_core[l*CORE_W+:CORE_W]]);
        made_entry_q[0][l] <= 0;
        for (int e = 0; e < MQ_ENTRIES; e++) begin
          if (mq_alloc_into[l][e]) made_entry_q[0][l] <= e;
        end
      end
      leading_q[1] <= leading_q[0];
      made_q[1] <= made_q[0];
      made_entry_q[1] <= made_entry_q[0];
    end
  end

  // Every refill names only outstanding requests, so none is answered twice
  logic [CORES*MISS_IDS-1:0] pending_q;
  logic [CORES*MISS_IDS-1:0] taken;

  always_comb begin
    taken = '0;
    for (int c = 0; c < CORES; c++) begin
      if (l1_req_valid_i[c] && l1_req_ready_o[c]) begin
        taken[c*MISS_IDS+int'(l1_req_id_i[c*MISS_ID_W+:MISS_ID_W])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (l1_rsp_valid_o[c]) begin
          a_rsp_pending :
          assert ((l1_rsp_ids_o[c*MISS_IDS+:MISS_IDS] & ~pending_q[c*MISS_IDS+:MISS_IDS]) == '0)
          else
            $error(
                "core %0d answered ids %b, pending %b",
                c,
                l1_rsp_ids_o[c*MISS_IDS+:MISS_IDS],
                pending_q[c*MISS_IDS+:MISS_IDS]
            );
          a_rsp_named :
          assert (l1_rsp_ids_o[c*MISS_IDS+:MISS_IDS] != '0)
          else $error("core %0d refill names no id", c);
        end
      end
      a_req_fresh :
      assert ((taken & pending_q) == '0)
      else $error("a miss id was sent again while outstanding");
      pending_q <= (pending_q & ~rsp_mask()) | taken;
    end
  end

  function automatic logic [CORES*MISS_IDS-1:0] rsp_mask();
    logic [CORES*MISS_IDS-1:0] mask = '0;
    for (int c = 0; c < CORES; c++) begin
      if (l1_rsp_valid_o[c]) begin
        mask[c*MISS_IDS+:MISS_IDS] = l1_rsp_ids_o[c*MISS_IDS+:MISS_IDS];
      end
    end
    return mask;
  endfunction

  // Handshakes hold until taken. These are checked on registered copies, so
  // the check sees the same ready as the edge that decided the transfer.
  logic [CORES-1:0] req_stalled_q;
  logic [CORES*REQ_W-1:0] req_payload_q;
  logic done_stalled_q;
  logic [DONE_W-1:0] done_payload_q;
  logic done_fill_q;
  logic done_aborted_q;
  logic [CORES*REQ_W-1:0] req_payload;
  logic [DONE_W-1:0] done_payload;

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      req_payload[c*REQ_W+:REQ_W] = {
        l1_req_vpn_i[c*VPN_W+:VPN_W],
        l1_req_id_i[c*MISS_ID_W+:MISS_ID_W],
        l1_req_acc_i[c*ACC_W+:ACC_W],
        l1_req_tx_i[c],
        l1_req_ctx_i[c*CTX_W+:CTX_W]
      };
    end
    done_payload = {
      walk_done_mq_i, walk_done_entry_i, walk_done_fault_i, walk_done_ad_fault_i, walk_done_ad_gpa_i
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stalled_q  <= '0;
      done_stalled_q <= 1'b0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (req_stalled_q[c]) begin
          a_req_stable :
          assert (l1_req_valid_i[c] && (req_payload[c*REQ_W+:REQ_W] == req_payload_q[c*REQ_W+:REQ_W]))
          else $error("core %0d request changed before it was taken", c);
        end
      end
      // A waiting result may lose its fill flag or become aborted, nothing else
      if (done_stalled_q) begin
        a_done_stable :
        assert (walk_done_valid_i && (done_payload == done_payload_q) &&
                (!walk_done_fill_i || done_fill_q) && (walk_done_aborted_i || !done_aborted_q))
        else $error("walk result changed before it was taken");
      end
      req_stalled_q  <= l1_req_valid_i & ~l1_req_ready_o;
      done_stalled_q <= walk_done_valid_i && !walk_done_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    req_payload_q  <= req_payload;
    done_payload_q <= done_payload;
    done_fill_q    <= walk_done_fill_i;
    done_aborted_q <= walk_done_aborted_i;
  end

  a_start_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start_valid_i |-> mq_wait_o[walk_start_mq_i])
  else $error("walker took entry %0d that was not waiting", walk_start_mq_i);

  // Fills only under a live context number
  a_bank_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n) (|bank_fill_write) |-> ct_live[fl_num])
  else $error("bank fill under context number %0d that is not live", fl_num);

  a_sp_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n) sp_fill_write |-> ct_live[fl_num])
  else $error("superpage fill under context number %0d that is not live", fl_num);

  // A valid superpage entry never carries a number that went back to the pool
  for (genvar e = 0; e < L2_SP_ENTRIES; e++) begin : g_sp
    a_sp_number_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_valid[e] |-> ct_live[sp_num[e*CTXN_W+:CTXN_W]] || ct_retired[sp_num[e*CTXN_W+:CTXN_W]])
    else $error("superpage entry %0d valid under free number %0d", e, sp_num[e*CTXN_W+:CTXN_W]);
  end

  // A deferred result answers one transactional entry of one core and
  // never fills the L2
  a_deferred_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      dn_answer && dn_deferred |-> dn_tx && $onehot0(dn_cores) && !dn_fill)
  else $error("deferred walk result answered to cores %b or filled", dn_cores);

  // Shootdowns complete in order
  logic [SD_TAG_W-1:0] tags_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_q.delete();
    end else begin
      if (inv_done_o) begin
        a_done_known :
        assert (tags_q.size() > 0)
        else $error("shootdown done without a command");
        if (tags_q.size() > 0) begin
          a_done_order :
          assert (tags_q[0] == inv_done_tag_o)
          else $error("shootdown done tag %0d, expected %0d", inv_done_tag_o, tags_q[0]);
          void'(tags_q.pop_front());
        end
      end
      if (inv_valid_i) begin
        tags_q.push_back(inv_tag_i);
      end
    end
  end

endmodule

bind skh_l2tlb skh_l2tlb_chk #(
    .CORES(CORES)
) u_l2tlb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .l1_req_valid_i(l1_req_valid_i),
    .l1_req_ready_o(l1_req_ready_o),
    .l1_req_vpn_i(l1_req_vpn_i),
    .l1_req_id_i(l1_req_id_i),
    .l1_req_acc_i(l1_req_acc_i),
    .l1_req_tx_i(l1_req_tx_i),
    .l1_req_ctx_i(l1_req_ctx_i),
    .l1_rsp_valid_o(l1_rsp_valid_o),
    .l1_rsp_ids_o(l1_rsp_ids_o),
    .walk_done_valid_i(walk_done_valid_i),
    .walk_done_ready_o(walk_done_ready_o),
    .walk_done_mq_i(walk_done_mq_i),
    .walk_done_entry_i(walk_done_entry_i),
    .walk_done_fault_i(walk_done_fault_i),
    .walk_done_fill_i(walk_done_fill_i),
    .walk_done_aborted_i(walk_done_aborted_i),
    .walk_done_ad_fault_i(walk_done_ad_fault_i),
    .walk_done_ad_gpa_i(walk_done_ad_gpa_i),
    .walk_start_valid_i(walk_start_valid_i),
    .walk_start_mq_i(walk_start_mq_i),
    .walk_requeue_i(walk_requeue_i),
    .mq_wait_o(mq_wait_o),
    .inv_valid_i(inv_valid_i),
    .inv_tag_i(inv_tag_i),
    .inv_done_o(inv_done_o),
    .inv_done_tag_o(inv_done_tag_o),
    .s0_valid(s0_valid),
    .s0_core(s0_core),
    .s0_virt(s0_virt),
    .s0_vmid(s0_vmid),
    .s0_asid(s0_asid),
    .s0_hit_a(s0_hit_a),
    .s0_num_a(s0_num_a),
    .s0_hit_g(s0_hit_g),
    .s0_num_g(s0_num_g),
    .ct_valid(u_ctxtab.ent_valid_q),
    .ct_global(u_ctxtab.ent_global_q),
    .ct_virt(u_ctxtab.ent_virt_q),
    .ct_vmid(u_ctxtab.ent_vmid_q),
    .ct_asid(u_ctxtab.ent_asid_q),
    .ct_num(u_ctxtab.ent_num_q),
    .s4_miss(s4_miss),
    .s5_miss(s5_miss_q),
    .s5_core(s5_core_q),
    .s5_id(s5_id_q),
    .s5_tx(s5_tx_q),
    .s5_replay(u_mq.al_replay_q),
    .mq_merged(mq_merged),
    .mq_alloc(u_mq.allocs),
    .mq_follow(u_mq.follow),
    .mq_alloc_into(u_mq.alloc_into),
    .mq_lead_into(u_mq.lead_into),
    .mq_park(mq_park),
    .mq_count(mq_count),
    .rp_hold(rp_hold),
    .ct_live(ct_live),
    .ct_retired(u_ctxtab.retired_q),
    .bank_fill_write(fl_wr & ~pr_rd & {L2_BANKS{fl_ok}}),
    .fl_num(fl_num),
    .sp_fill_write(u_sparray.fill_write),
    .sp_valid(u_sparray.valid_q),
    .sp_num(u_sparray.num_q),
    .dn_answer(dn_answer),
    .dn_deferred(dn_deferred),
    .dn_cores(dn_cores),
    .dn_tx(u_mq.tx_q[dn_mq]),
    .tok_holder_i(tok_holder_i),
    .mq_state(u_mq.state_q),
    .mq_lead(u_mq.lead_q),
    .mq_tx(u_mq.tx_q),
    .mq_core(u_mq.core_q),
    .mq_vpn(u_mq.vpn_q),
    .mq_key(u_mq.key_q),
    .mq_dead(u_mq.dead_q),
    .mq_req(u_mq.req_q),
    .dn_head(dn_pending),
    .dn_valid(dn_accept),
    .dn_mq(dn_mq),
    .dn_sel(dn_sel_q),
    .dn_fill(fl_start)
);
