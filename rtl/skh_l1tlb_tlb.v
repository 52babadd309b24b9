// One L1 TLB: lookup lanes, entry array and miss buffers
// A lookup taken in cycle 0 is compared in the array, checked in cycle 1 and
// answered in cycle 2 when it hits or needs no entry. A miss takes a free miss
// buffer. When none is free it waits in a two-deep replay queue of its lane,
// and new lookups are held off until every replay queue of this TLB is empty.
// Ready comes from registers and keeps a free buffer for every lookup it lets
// in, counting only the stage 1 lookups that can still take one.
// Miss answers use the lane's response register in cycles where the lane has
// no hit to return, and the lane stops taking lookups while one is waiting.
module skh_l1tlb_tlb #(
    parameter ENTRIES = 48,
    parameter LANES = 2,
    parameter BUFS = 4,
    parameter ID_BASE = 0
) (
    clk,
    rst_n,
    req_valid_i,
    req_ready_o,
    req_vaddr_i,
    req_acc_i,
    req_tx_i,
    req_tag_i,
    rsp_valid_o,
    rsp_tag_o,
    rsp_paddr_o,
    rsp_fault_o,
    rsp_gpa_o,
    rsp_aborted_o,
    ctx_i,
    key_virt_i,
    key_vmid_i,
    key_asid_i,
    key_s1en_i,
    tx_active_i,
    tx_susp_i,
    tx_hold_i,
    tx_commit_i,
    tx_abort_i,
    cfg_gpf_susp_i,
    inv_valid_i,
    inv_cmd_i,
    l2_want_o,
    l2_sure_o,
    l2_valid_o,
    l2_kill_o,
    l2_take_i,
    l2_vpn_o,
    l2_id_o,
    l2_acc_o,
    l2_tx_o,
    l2_ctx_o,
    refill_valid_i,
    refill_ids_i,
    refill_entry_i,
    refill_fault_i,
    refill_gpa_i,
    refill_gpa_imp_i,
    refill_deferred_i,
    refill_aborted_i,
    refill_ad_fault_i,
    refill_ad_gpa_i,
    abort_shoot_o,
    abort_cap_o,
    abort_fault_o,
    abort_susp_o
);

  `include "skh_defs.vh"

  input wire clk;
  input wire rst_n;

  // Lookup lanes
  input wire [LANES-1:0] req_valid_i;
  output wire [LANES-1:0] req_ready_o;
  input wire [LANES*VA_W-1:0] req_vaddr_i;
  input wire [LANES*ACC_W-1:0] req_acc_i;
  input wire [LANES-1:0] req_tx_i;
  input wire [LANES*TAG_W-1:0] req_tag_i;

  // Answers
  output wire [LANES-1:0] rsp_valid_o;
  output wire [LANES*TAG_W-1:0] rsp_tag_o;
  output wire [LANES*PA_W-1:0] rsp_paddr_o;
  output wire [LANES*FLT_W-1:0] rsp_fault_o;
  output wire [LANES*GPA_W-1:0] rsp_gpa_o;
  output wire [LANES-1:0] rsp_aborted_o;

  // Registered context, one cycle behind the core's ctx_i, and its lookup key
  input wire [CTX_W-1:0] ctx_i;
  input wire key_virt_i;
  input wire [VMID_W-1:0] key_vmid_i;
  input wire [ASID_W-1:0] key_asid_i;
  input wire key_s1en_i;

  // Transaction controller
  input wire tx_active_i;
  input wire tx_susp_i;
  input wire tx_hold_i;
  input wire tx_commit_i;
  input wire tx_abort_i;
  input wire cfg_gpf_susp_i;

  // Applied shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;

  // Next request for the L1's request register
  output wire l2_want_o;
  output wire l2_sure_o;
  output wire l2_valid_o;
  output wire l2_kill_o;
  input wire l2_take_i;
  output wire [VPN_W-1:0] l2_vpn_o;
  output wire [MISS_ID_W-1:0] l2_id_o;
  output wire [ACC_W-1:0] l2_acc_o;
  output wire l2_tx_o;
  output wire [CTX_W-1:0] l2_ctx_o;

  // Refills
  input wire refill_valid_i;
  input wire [BUFS-1:0] refill_ids_i;
  input wire [L1E_W-1:0] refill_entry_i;
  input wire [FLT_W-1:0] refill_fault_i;
  input wire [GPA_W-1:0] refill_gpa_i;
  input wire refill_gpa_imp_i;
  input wire refill_deferred_i;
  input wire refill_aborted_i;
  input wire [ADF_W-1:0] refill_ad_fault_i;
  input wire [GPA_W-1:0] refill_ad_gpa_i;

  // Abort causes
  output wire abort_shoot_o;
  output wire abort_cap_o;
  output wire abort_fault_o;
  output wire abort_susp_o;

  // Lookup record: key, context, tag, transactional flag, access and address
  localparam KEY_W = 1 + VMID_W + ASID_W + 1;
  localparam TAG_LSB = VA_W + ACC_W + 1;
  localparam CTX_LSB = TAG_LSB + TAG_W;
  localparam KEY_LSB = CTX_LSB + CTX_W;
  localparam REPLAY_W = KEY_LSB + KEY_W;
  localparam OFFSET_W = 30;
  localparam COUNT_W = 4;

  function atp_on;
    input [ATP_MODE_W-1:0] mode;
    begin
      atp_on = (mode == ATP_SV39) || (mode == ATP_SV48);
    end
  endfunction

  reg                       alive_q;
  reg                       tx_hold_q;
  wire [          BUFS-1:0] buf_free;
  reg  [       COUNT_W-1:0] free_count;
  reg  [       COUNT_W-1:0] miss_count;
  wire [         LANES-1:0] s1_may_miss;
  wire [         LANES-1:0] s1_may_take;
  wire                      room;

  // Replay queues
  reg  [         LANES-1:0] replay_go_q;
  reg  [         LANES-1:0] replay_valid0_q;
  reg  [         LANES-1:0] replay_valid1_q;
  reg  [         LANES-1:0] replay_dead0_q;
  reg  [         LANES-1:0] replay_dead1_q;
  reg  [      REPLAY_W-1:0] replay_data0_q  [0:LANES-1];
  reg  [      REPLAY_W-1:0] replay_data1_q  [0:LANES-1];

  // Lookup stage 1
  reg  [         LANES-1:0] s1_valid_q;
  reg  [         LANES-1:0] s1_tx_q;
  reg  [         LANES-1:0] s1_dead_q;
  reg  [         LANES-1:0] s1_refuse_q;
  reg  [         LANES-1:0] s1_held_q;
  reg  [         LANES-1:0] s1_bare_q;
  reg  [         LANES-1:0] s1_noncanon_q;
  reg  [         LANES-1:0] s1_gpa_wide_q;
  reg  [          VA_W-1:0] s1_vaddr_q      [0:LANES-1];
  reg  [         ACC_W-1:0] s1_acc_q        [0:LANES-1];
  reg  [         TAG_W-1:0] s1_tag_q        [0:LANES-1];
  reg  [         CTX_W-1:0] s1_ctx_q        [0:LANES-1];
  reg  [         KEY_W-1:0] s1_key_q        [0:LANES-1];

  // Response registers
  reg  [         LANES-1:0] rsp_valid_q;
  reg  [         LANES-1:0] rsp_aborted_q;
  reg  [         LANES-1:0] rsp_kill_q;
  reg  [         TAG_W-1:0] rsp_tag_q       [0:LANES-1];
  reg  [          PA_W-1:0] rsp_paddr_q     [0:LANES-1];
  reg  [         FLT_W-1:0] rsp_fault_q     [0:LANES-1];
  reg  [         GPA_W-1:0] rsp_gpa_q       [0:LANES-1];

  wire [         LANES-1:0] s0_valid;
  wire [   LANES*VPN_W-1:0] look_vpn;
  wire [   LANES*VPN_W-1:0] look_replay_vpn;
  wire [         LANES-1:0] look_virt;
  wire [  LANES*VMID_W-1:0] look_vmid;
  wire [  LANES*ASID_W-1:0] look_asid;
  wire [         LANES-1:0] look_s1en;
  wire [         LANES-1:0] look_plain;
  wire [   LANES*ACC_W-1:0] look_acc;
  wire [  LANES*PRIV_W-1:0] look_priv;
  wire [         LANES-1:0] look_sum;
  wire [         LANES-1:0] look_mxr;
  wire [         LANES-1:0] look_vsum;
  wire [         LANES-1:0] look_vmxr;

  wire [         LANES-1:0] sel_hit;
  wire [         LANES-1:0] sel_ok;
  wire [         LANES-1:0] sel_sure;
  wire [    LANES*PA_W-1:0] sel_paddr;
  wire [LANES*OFFSET_W-1:0] sel_offset;
  wire [         LANES-1:0] sel_hold;
  wire [         LANES-1:0] mark_set;

  wire [         LANES-1:0] s1_answer;
  wire [         LANES-1:0] s1_miss;
  wire [         LANES-1:0] s1_park;
  wire [         LANES-1:0] s1_fault_abort;
  wire [         LANES-1:0] s1_susp_abort;
  wire [         LANES-1:0] s1_kill;
  wire [         LANES-1:0] alloc_ok;
  wire                      any_free;
  wire [         LANES-1:0] pending_lane;
  wire [         LANES-1:0] answer_valid;
  wire [   LANES*TAG_W-1:0] answer_tag;
  wire [    LANES*PA_W-1:0] answer_paddr;
  wire [   LANES*FLT_W-1:0] answer_fault;
  wire [   LANES*GPA_W-1:0] answer_gpa;
  wire [         LANES-1:0] answer_aborted;
  wire [         LANES-1:0] answer_kill;
  wire [    LANES*VA_W-1:0] alloc_vaddr;
  wire [   LANES*ACC_W-1:0] alloc_acc;
  wire [   LANES*TAG_W-1:0] alloc_tag;
  wire [   LANES*CTX_W-1:0] alloc_ctx;

  wire                      fill_valid;
  wire [         L1E_W-1:0] fill_entry;
  wire                      fill_mark;
  wire                      fill_deferred;
  wire                      fill_kill;
  wire                      fill_full;
  wire                      replay_busy;
  wire                      miss_fault;
  wire                      tx_live;
  wire                      tx_take;

  genvar lane;
  integer b;
  integer l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q   <= 1'b0;
      tx_hold_q <= 1'b0;
    end else begin
      alive_q   <= 1'b1;
      tx_hold_q <= tx_hold_i;
    end
  end

  // Transaction flags. A live transaction keeps its misses and refills, and
  // only one that is also not suspended takes new transactional lookups from
  // the port. Both are registered with the lookup before any use.
  assign tx_live = tx_active_i && !tx_abort_i;
  assign tx_take = tx_live && !tx_susp_i;

  // Room for the lanes' next lookups
  // Ready comes from registers alone. A stage 1 lookup may take a miss buffer
  // at this edge unless it is parked, already dead, answered without an
  // entry or a sure hit, and each lane keeps one buffer for the lookup it may
  // take now. A lookup killed by an abort of this cycle still counts, and it
  // takes its buffer too.
  always @(*) begin
    free_count = {COUNT_W{1'b0}};
    miss_count = {COUNT_W{1'b0}};
    for (b = 0; b < BUFS; b = b + 1) begin
      free_count = free_count + buf_free[b];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      miss_count = miss_count + s1_may_miss[l];
    end
  end

  assign room = free_count >= miss_count + LANES[COUNT_W-1:0];

  assign replay_busy = |replay_valid0_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire                  accept;
      wire [  REPLAY_W-1:0] port_data;
      wire [  REPLAY_W-1:0] s0_data;
      wire [     CTX_W-1:0] s0_ctx;
      wire [     KEY_W-1:0] s0_key;
      wire [      VA_W-1:0] s0_vaddr;
      wire                  s0_tx;
      wire                  s0_dead;
      wire [    PRIV_W-1:0] s0_priv = s0_ctx[CTX_PRIV_LSB+:PRIV_W];
      wire                  s0_virt = s0_ctx[CTX_VIRT];
      wire [ATP_MODE_W-1:0] satp_mode = s0_ctx[CTX_SATP_LSB+ATP_MODE_LSB+:ATP_MODE_W];
      wire [ATP_MODE_W-1:0] vsatp_mode = s0_ctx[CTX_VSATP_LSB+ATP_MODE_LSB+:ATP_MODE_W];
      wire [ATP_MODE_W-1:0] hgatp_mode = s0_ctx[CTX_HGATP_LSB+ATP_MODE_LSB+:ATP_MODE_W];
      wire                  s1_on;
      wire                  g_on;
      wire                  bare;
      wire                  sv48;
      wire                  canonical;
      wire                  noncanon;
      wire                  gpa_wide;

      wire [     CTX_W-1:0] ctx = s1_ctx_q[lane];
      wire [      VA_W-1:0] vaddr = s1_vaddr_q[lane];
      wire                  dead;
      wire                  early;
      wire                  hit_ok;
      wire [     FLT_W-1:0] s1_fault;
      wire [      PA_W-1:0] s1_paddr;
      wire [     GPA_W-1:0] s1_gpa;
      wire [  REPLAY_W-1:0] s1_data;
      wire                  replay_push;
      wire                  replay_next;
      wire                  replay_kill0;
      wire                  replay_kill1;

      // Stage 0: the port, or a replay while the port is held off. The replay
      // is picked a cycle ahead from registers, so that its key and the pick
      // reach the entry compares from flops.
      assign req_ready_o[lane] = alive_q && !tx_hold_q && !replay_busy && !pending_lane[lane]
          && room;
      assign accept = req_valid_i[lane] && req_ready_o[lane];
      assign s0_valid[lane] = accept || replay_go_q[lane];

      assign port_data = {
        key_virt_i,
        key_vmid_i,
        key_asid_i,
        key_s1en_i,
        ctx_i,
        req_tag_i[lane*TAG_W+:TAG_W],
        req_tx_i[lane],
        req_acc_i[lane*ACC_W+:ACC_W],
        req_vaddr_i[lane*VA_W+:VA_W]
      };
      assign s0_data = replay_go_q[lane] ? replay_data0_q[lane] : port_data;
      assign s0_dead = replay_go_q[lane] && replay_dead0_q[lane];
      assign s0_key = s0_data[KEY_LSB+:KEY_W];
      assign s0_ctx = s0_data[CTX_LSB+:CTX_W];
      assign s0_vaddr = s0_data[VA_W-1:0];
      assign s0_tx = s0_data[VA_W+ACC_W];

      // Stage 0 lookup key
      assign look_vpn[lane*VPN_W+:VPN_W] = req_vaddr_i[lane*VA_W+12+:VPN_W];
      assign look_replay_vpn[lane*VPN_W+:VPN_W] = replay_data0_q[lane][12+:VPN_W];
      assign look_virt[lane] = s0_key[KEY_W-1];
      assign look_vmid[lane*VMID_W+:VMID_W] = s0_key[1+ASID_W+:VMID_W];
      assign look_asid[lane*ASID_W+:ASID_W] = s0_key[1+:ASID_W];
      assign look_s1en[lane] = s0_key[0];
      assign look_plain[lane] = !s0_tx;

      // Stage 0 checks of the access, made for every entry in the array
      assign look_acc[lane*ACC_W+:ACC_W] = s0_data[VA_W+:ACC_W];
      assign look_priv[lane*PRIV_W+:PRIV_W] = s0_priv;
      assign look_sum[lane] = s0_ctx[CTX_SUM];
      assign look_mxr[lane] = s0_ctx[CTX_MXR];
      assign look_vsum[lane] = s0_ctx[CTX_VSUM];
      assign look_vmxr[lane] = s0_ctx[CTX_VMXR];

      // Stage 0 translation mode and address checks
      assign s1_on = !s0_virt ? atp_on(satp_mode) : atp_on(vsatp_mode);
      assign g_on = s0_virt && atp_on(hgatp_mode);
      assign bare = (s0_priv == PRIV_M) || (!s1_on && !g_on);
      assign sv48 = s0_virt ? (vsatp_mode == ATP_SV48) : (satp_mode == ATP_SV48);
      assign canonical = sv48 ? ((&s0_vaddr[63:47]) || !(|s0_vaddr[63:47]))
          : ((&s0_vaddr[63:38]) || !(|s0_vaddr[63:38]));
      assign noncanon = !bare && s1_on && !canonical;
      assign gpa_wide = !bare && !s1_on
          && ((hgatp_mode == ATP_SV48) ? (|s0_vaddr[63:50]) : (|s0_vaddr[63:41]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid_q[lane]    <= 1'b0;
          s1_tx_q[lane]       <= 1'b0;
          s1_dead_q[lane]     <= 1'b0;
          s1_refuse_q[lane]   <= 1'b0;
          s1_held_q[lane]     <= 1'b0;
          s1_bare_q[lane]     <= 1'b0;
          s1_noncanon_q[lane] <= 1'b0;
          s1_gpa_wide_q[lane] <= 1'b0;
        end else begin
          s1_valid_q[lane]    <= s0_valid[lane];
          s1_tx_q[lane]       <= s0_valid[lane] && s0_tx;
          s1_dead_q[lane]     <= s0_dead || (s0_tx && !(accept ? tx_take : tx_live));
          s1_refuse_q[lane]   <= accept && s0_tx && tx_live && tx_susp_i;
          s1_held_q[lane]     <= s0_valid[lane] && tx_hold_i;
          s1_bare_q[lane]     <= bare;
          s1_noncanon_q[lane] <= noncanon;
          s1_gpa_wide_q[lane] <= gpa_wide;
        end
      end

      always @(posedge clk) begin
        if (s0_valid[lane]) begin
          s1_vaddr_q[lane] <= s0_vaddr;
          s1_acc_q[lane]   <= s0_data[VA_W+:ACC_W];
          s1_tag_q[lane]   <= s0_data[TAG_LSB+:TAG_W];
          s1_ctx_q[lane]   <= s0_ctx;
          s1_key_q[lane]   <= s0_key;
        end
      end

      // Stage 1: answers without an entry. Only a transaction that had
      // ended by the lookup's first cycle makes it dead here, or a suspension
      // that the lookup came in under. A replay was taken before, so a
      // suspension leaves it live. An abort or end in stage 1 comes too late
      // to steer the lookup, so it runs on and s1_kill turns its answer,
      // buffer or replay into an aborted one.
      assign dead = s1_tx_q[lane] && s1_dead_q[lane];
      assign s1_kill[lane] = s1_tx_q[lane] && (tx_abort_i || !tx_active_i);
      assign early = dead || s1_bare_q[lane] || s1_noncanon_q[lane] || s1_gpa_wide_q[lane];

      // Stage 1: pick of the hit and its address
      assign sel_offset[lane*OFFSET_W+:OFFSET_W] = vaddr[OFFSET_W-1:0];
      assign hit_ok = sel_hit[lane] && sel_ok[lane];

      // Stage 1 lookups counted against the free miss buffers
      assign s1_may_take[lane] = s1_valid_q[lane] && !s1_held_q[lane]
          && !(s1_tx_q[lane] && s1_dead_q[lane]) && !s1_bare_q[lane] && !s1_noncanon_q[lane]
          && !s1_gpa_wide_q[lane];
      assign s1_may_miss[lane] = s1_may_take[lane] && !sel_sure[lane];
      // A lookup taken in the cycle the commit hold rose waits in the replay
      // queue, because ready sees the hold one cycle late
      assign s1_park[lane] = s1_valid_q[lane] && s1_held_q[lane] && !dead;
      assign s1_answer[lane] = s1_valid_q[lane] && !s1_park[lane] && (early || hit_ok);
      assign s1_miss[lane] = s1_valid_q[lane] && !s1_park[lane] && !early && !hit_ok;
      assign sel_hold[lane] = s1_tx_q[lane] && !s1_dead_q[lane];
      assign mark_set[lane] = s1_valid_q[lane] && s1_tx_q[lane] && !s1_park[lane] && !early
          && !s1_kill[lane] && hit_ok;

      assign s1_fault = dead ? FLT_NONE
          : (s1_bare_q[lane] && (|vaddr[63:48])) ? FLT_ACCESS
          : s1_noncanon_q[lane] ? FLT_PAGE
          : s1_gpa_wide_q[lane] ? FLT_GUEST_PAGE : FLT_NONE;
      assign s1_paddr = (dead || (s1_fault != FLT_NONE)) ? {PA_W{1'b0}}
          : s1_bare_q[lane] ? vaddr[PA_W-1:0] : sel_paddr[lane*PA_W+:PA_W];
      assign s1_gpa = (s1_fault == FLT_GUEST_PAGE) ? vaddr[GPA_W-1:0] : {GPA_W{1'b0}};
      assign s1_fault_abort[lane] = s1_answer[lane] && s1_tx_q[lane] && !dead && !s1_kill[lane]
          && (s1_fault != FLT_NONE) && !(cfg_gpf_susp_i && (s1_fault == FLT_GUEST_PAGE));

      // A transactional lookup refused under a suspension asks for the
      // suspend-rule abort, unless the transaction is already going
      assign s1_susp_abort[lane] = s1_refuse_q[lane] && !s1_kill[lane];

      assign alloc_vaddr[lane*VA_W+:VA_W] = vaddr;
      assign alloc_acc[lane*ACC_W+:ACC_W] = s1_acc_q[lane];
      assign alloc_tag[lane*TAG_W+:TAG_W] = s1_tag_q[lane];
      assign alloc_ctx[lane*CTX_W+:CTX_W] = ctx;
      assign s1_data = {s1_key_q[lane], ctx, s1_tag_q[lane], s1_tx_q[lane], s1_acc_q[lane], vaddr};

      // Replay queue: pop from slot 0, push behind what is left. The next pick
      // counts a park, which comes from registers, and sees a miss that found
      // no buffer only a cycle later. A free buffer and a free answer slot
      // are judged from this cycle's registers, and a replay that finds no
      // buffer after all is pushed back.
      assign replay_push = s1_park[lane] || (s1_miss[lane] && !alloc_ok[lane]);
      assign replay_next = replay_go_q[lane] ? (replay_valid1_q[lane] || s1_park[lane])
          : (replay_valid0_q[lane] || s1_park[lane]);
      assign replay_kill0 = replay_data0_q[lane][VA_W+ACC_W] && tx_abort_i;
      assign replay_kill1 = replay_data1_q[lane][VA_W+ACC_W] && tx_abort_i;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          replay_go_q[lane]     <= 1'b0;
          replay_valid0_q[lane] <= 1'b0;
          replay_valid1_q[lane] <= 1'b0;
          replay_dead0_q[lane]  <= 1'b0;
          replay_dead1_q[lane]  <= 1'b0;
        end else if (replay_go_q[lane]) begin
          replay_go_q[lane]     <= alive_q && replay_next && any_free && !pending_lane[lane];
          replay_valid0_q[lane] <= replay_valid1_q[lane] || replay_push;
          replay_valid1_q[lane] <= replay_valid1_q[lane] && replay_push;
          replay_dead0_q[lane]  <= replay_valid1_q[lane] ? (replay_dead1_q[lane] || replay_kill1)
              : s1_kill[lane];
          replay_dead1_q[lane]  <= s1_kill[lane];
        end else begin
          replay_go_q[lane]     <= alive_q && replay_next && any_free && !pending_lane[lane];
          replay_valid0_q[lane] <= replay_valid0_q[lane] || replay_push;
          replay_valid1_q[lane] <= replay_valid1_q[lane] || (replay_valid0_q[lane] && replay_push);
          replay_dead0_q[lane]  <= replay_valid0_q[lane] ? (replay_dead0_q[lane] || replay_kill0)
              : s1_kill[lane];
          replay_dead1_q[lane]  <= replay_valid1_q[lane] ? (replay_dead1_q[lane] || replay_kill1)
              : s1_kill[lane];
        end
      end

      always @(posedge clk) begin
        if (replay_go_q[lane]) begin
          if (replay_valid1_q[lane]) begin
            replay_data0_q[lane] <= replay_data1_q[lane];
          end else if (replay_push) begin
            replay_data0_q[lane] <= s1_data;
          end
          if (replay_push) begin
            replay_data1_q[lane] <= s1_data;
          end
        end else if (replay_push) begin
          if (!replay_valid0_q[lane]) begin
            replay_data0_q[lane] <= s1_data;
          end else begin
            replay_data1_q[lane] <= s1_data;
          end
        end
      end

      // Response register
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsp_valid_q[lane]   <= 1'b0;
          rsp_aborted_q[lane] <= 1'b0;
          rsp_kill_q[lane]    <= 1'b0;
        end else begin
          rsp_valid_q[lane]   <= s1_answer[lane] || answer_valid[lane];
          rsp_aborted_q[lane] <= s1_answer[lane] ? dead : answer_aborted[lane];
          rsp_kill_q[lane]    <= s1_answer[lane] ? s1_kill[lane] : answer_kill[lane];
        end
      end

      always @(posedge clk) begin
        if (s1_answer[lane]) begin
          rsp_tag_q[lane]   <= s1_tag_q[lane];
          rsp_paddr_q[lane] <= s1_paddr;
          rsp_fault_q[lane] <= s1_fault;
          rsp_gpa_q[lane]   <= s1_gpa;
        end else if (answer_valid[lane]) begin
          rsp_tag_q[lane]   <= answer_tag[lane*TAG_W+:TAG_W];
          rsp_paddr_q[lane] <= answer_paddr[lane*PA_W+:PA_W];
          rsp_fault_q[lane] <= answer_fault[lane*FLT_W+:FLT_W];
          rsp_gpa_q[lane]   <= answer_gpa[lane*GPA_W+:GPA_W];
        end
      end

      // An aborted answer, or one killed as it was registered, leaves with
      // no address or fault
      assign rsp_valid_o[lane] = rsp_valid_q[lane];
      assign rsp_aborted_o[lane] = rsp_aborted_q[lane] || rsp_kill_q[lane];
      assign rsp_tag_o[lane*TAG_W+:TAG_W] = rsp_tag_q[lane];
      assign rsp_paddr_o[lane*PA_W+:PA_W] = rsp_paddr_q[lane] & {PA_W{!rsp_aborted_o[lane]}};
      assign rsp_fault_o[lane*FLT_W+:FLT_W] = rsp_fault_q[lane] & {FLT_W{!rsp_aborted_o[lane]}};
      assign rsp_gpa_o[lane*GPA_W+:GPA_W] = rsp_gpa_q[lane] & {GPA_W{!rsp_aborted_o[lane]}};
    end
  endgenerate

  skh_l1tlb_cam #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .look_replay_i(replay_go_q),
      .look_vpn_i(look_vpn),
      .look_replay_vpn_i(look_replay_vpn),
      .look_virt_i(look_virt),
      .look_vmid_i(look_vmid),
      .look_asid_i(look_asid),
      .look_s1en_i(look_s1en),
      .look_plain_i(look_plain),
      .look_acc_i(look_acc),
      .look_priv_i(look_priv),
      .look_sum_i(look_sum),
      .look_mxr_i(look_mxr),
      .look_vsum_i(look_vsum),
      .look_vmxr_i(look_vmxr),
      .sel_offset_i(sel_offset),
      .sel_hit_o(sel_hit),
      .sel_ok_o(sel_ok),
      .sel_sure_o(sel_sure),
      .sel_paddr_o(sel_paddr),
      .sel_hold_i(sel_hold),
      .mark_set_i(mark_set),
      .fill_valid_i(fill_valid),
      .fill_entry_i(fill_entry),
      .fill_mark_i(fill_mark),
      .fill_deferred_i(fill_deferred),
      .fill_kill_i(fill_kill),
      .fill_full_o(fill_full),
      .inv_valid_i(inv_valid_i),
      .inv_cmd_i(inv_cmd_i),
      .inv_marked_o(abort_shoot_o),
      .tx_commit_i(tx_commit_i),
      .tx_abort_i(tx_abort_i)
  );

  skh_l1tlb_miss #(
      .BUFS(BUFS),
      .LANES(LANES),
      .ID_BASE(ID_BASE)
  ) u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid_i(s1_miss),
      .alloc_vaddr_i(alloc_vaddr),
      .alloc_acc_i(alloc_acc),
      .alloc_tx_i(s1_tx_q),
      .alloc_tag_i(alloc_tag),
      .alloc_ctx_i(alloc_ctx),
      .alloc_kill_i(s1_kill),
      .alloc_maybe_i(s1_may_take),
      .alloc_ok_o(alloc_ok),
      .any_free_o(any_free),
      .free_o(buf_free),
      .lane_free_i(~s1_answer),
      .pending_lane_o(pending_lane),
      .answer_valid_o(answer_valid),
      .answer_tag_o(answer_tag),
      .answer_paddr_o(answer_paddr),
      .answer_fault_o(answer_fault),
      .answer_gpa_o(answer_gpa),
      .answer_aborted_o(answer_aborted),
      .answer_kill_o(answer_kill),
      .l2_want_o(l2_want_o),
      .l2_sure_o(l2_sure_o),
      .l2_valid_o(l2_valid_o),
      .l2_kill_o(l2_kill_o),
      .l2_take_i(l2_take_i),
      .l2_vpn_o(l2_vpn_o),
      .l2_id_o(l2_id_o),
      .l2_acc_o(l2_acc_o),
      .l2_tx_o(l2_tx_o),
      .l2_ctx_o(l2_ctx_o),
      .refill_valid_i(refill_valid_i),
      .refill_ids_i(refill_ids_i),
      .refill_entry_i(refill_entry_i),
      .refill_fault_i(refill_fault_i),
      .refill_gpa_i(refill_gpa_i),
      .refill_gpa_imp_i(refill_gpa_imp_i),
      .refill_deferred_i(refill_deferred_i),
      .refill_aborted_i(refill_aborted_i),
      .refill_ad_fault_i(refill_ad_fault_i),
      .refill_ad_gpa_i(refill_ad_gpa_i),
      .fill_valid_o(fill_valid),
      .fill_entry_o(fill_entry),
      .fill_mark_o(fill_mark),
      .fill_deferred_o(fill_deferred),
      .fill_kill_o(fill_kill),
      .fill_full_i(fill_full),
      .tx_active_i(tx_active_i),
      .tx_abort_i(tx_abort_i),
      .cfg_gpf_susp_i(cfg_gpf_susp_i),
      .abort_cap_o(abort_cap_o),
      .abort_fault_o(miss_fault)
  );

  assign abort_fault_o = miss_fault || (|s1_fault_abort);
  assign abort_susp_o  = |s1_susp_abort;

endmodule
