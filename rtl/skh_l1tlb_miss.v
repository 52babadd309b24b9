// L1 TLB miss buffers
// Each buffer holds one missed lookup with its context until the L2 refill
// that names it. We offer the L1's request register one request a cycle: the
// oldest buffer whose request has not gone out, else the lookup that takes a
// buffer in this cycle. A refill is checked against every named requester and
// answered on the requester's own lane, right away when the lane is free in
// that cycle, else from the buffer in a later cycle.
module skh_l1tlb_miss #(
    parameter BUFS = 4,
    parameter LANES = 2,
    parameter ID_BASE = 0
) (
    clk,
    rst_n,
    alloc_valid_i,
    alloc_vaddr_i,
    alloc_acc_i,
    alloc_tx_i,
    alloc_tag_i,
    alloc_ctx_i,
    alloc_kill_i,
    alloc_maybe_i,
    alloc_ok_o,
    any_free_o,
    free_o,
    lane_free_i,
    pending_lane_o,
    answer_valid_o,
    answer_tag_o,
    answer_paddr_o,
    answer_fault_o,
    answer_gpa_o,
    answer_aborted_o,
    answer_kill_o,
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
    fill_valid_o,
    fill_entry_o,
    fill_mark_o,
    fill_deferred_o,
    fill_kill_o,
    fill_full_i,
    tx_active_i,
    tx_abort_i,
    cfg_gpf_susp_i,
    abort_cap_o,
    abort_fault_o
);

  `include "skh_defs.vh"

  input wire clk;
  input wire rst_n;

  // Allocation from the missing lanes
  input wire [LANES-1:0] alloc_valid_i;
  input wire [LANES*VA_W-1:0] alloc_vaddr_i;
  input wire [LANES*ACC_W-1:0] alloc_acc_i;
  input wire [LANES-1:0] alloc_tx_i;
  input wire [LANES*TAG_W-1:0] alloc_tag_i;
  input wire [LANES*CTX_W-1:0] alloc_ctx_i;
  input wire [LANES-1:0] alloc_kill_i;
  input wire [LANES-1:0] alloc_maybe_i;
  output wire [LANES-1:0] alloc_ok_o;
  output wire any_free_o;
  output wire [BUFS-1:0] free_o;

  // Answers toward the lanes
  input wire [LANES-1:0] lane_free_i;
  output wire [LANES-1:0] pending_lane_o;
  output wire [LANES-1:0] answer_valid_o;
  output wire [LANES*TAG_W-1:0] answer_tag_o;
  output wire [LANES*PA_W-1:0] answer_paddr_o;
  output wire [LANES*FLT_W-1:0] answer_fault_o;
  output wire [LANES*GPA_W-1:0] answer_gpa_o;
  output wire [LANES-1:0] answer_aborted_o;
  output wire [LANES-1:0] answer_kill_o;

  // Next request, for the L1's request register. Want and sure come from
  // registers, valid only once stage 1 has resolved.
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

  // Entry array fill
  output wire fill_valid_o;
  output wire [L1E_W-1:0] fill_entry_o;
  output wire fill_mark_o;
  output wire fill_deferred_o;
  output wire fill_kill_o;
  input wire fill_full_i;

  input wire tx_active_i;
  input wire tx_abort_i;
  input wire cfg_gpf_susp_i;

  output wire abort_cap_o;
  output wire abort_fault_o;

  function [BUFS-1:0] first_one;
    input [BUFS-1:0] vector;
    reg [BUFS-1:0] found;
    reg seen;
    integer bit_index;
    begin
      seen  = 1'b0;
      found = {BUFS{1'b0}};
      for (bit_index = 0; bit_index < BUFS; bit_index = bit_index + 1) begin
        found[bit_index] = vector[bit_index] && !seen;
        seen = seen || vector[bit_index];
      end
      first_one = found;
    end
  endfunction

  // Buffer state
  reg  [       BUFS-1:0] busy_q;
  reg  [       BUFS-1:0] need_q;
  reg  [       BUFS-1:0] sent_q;
  reg  [       BUFS-1:0] dead_q;
  reg  [       BUFS-1:0] pending_q;
  reg  [      LANES-1:0] lane_q           [ 0:BUFS-1];
  reg  [      TAG_W-1:0] tag_q            [ 0:BUFS-1];
  reg  [       VA_W-1:0] vaddr_q          [ 0:BUFS-1];
  reg  [      ACC_W-1:0] acc_q            [ 0:BUFS-1];
  reg  [       BUFS-1:0] tx_q;
  reg  [      CTX_W-1:0] ctx_q            [ 0:BUFS-1];
  reg  [       PA_W-1:0] answer_paddr_q   [ 0:BUFS-1];
  reg  [      FLT_W-1:0] answer_fault_q   [ 0:BUFS-1];
  reg  [      GPA_W-1:0] answer_gpa_q     [ 0:BUFS-1];
  reg  [       BUFS-1:0] answer_aborted_q;

  // Next request
  reg  [       BUFS-1:0] older_q          [ 0:BUFS-1];
  wire [       BUFS-1:0] unsent;
  reg  [       BUFS-1:0] oldest;
  wire                   from_buf;
  reg  [      LANES-1:0] first_lane;
  reg  [       BUFS-1:0] start_first;
  wire [       BUFS-1:0] start_buf;
  wire [       BUFS-1:0] start_low;
  wire [       BUFS-1:0] send_pick;
  reg  [      VPN_W-1:0] send_vpn;
  reg  [  MISS_ID_W-1:0] send_id;
  reg  [      ACC_W-1:0] send_acc;
  reg                    send_tx;
  reg  [      CTX_W-1:0] send_ctx;

  // Allocation
  reg  [       BUFS-1:0] alloc_buf        [0:LANES-1];
  reg  [      LANES-1:0] alloc_ok;
  reg  [       BUFS-1:0] alloc_left;

  // Refill and answers
  wire [       BUFS-1:0] named;
  wire [       BUFS-1:0] kill_now;
  wire [       BUFS-1:0] buf_kill;
  wire [       BUFS-1:0] owe_abort;
  wire [       BUFS-1:0] new_answer;
  wire [       BUFS-1:0] take;
  wire [       BUFS-1:0] cap_full;
  wire [       BUFS-1:0] refill_cap;
  wire [       BUFS-1:0] refill_fault;
  wire [       BUFS-1:0] spare;
  wire [       BUFS-1:0] entry_user;
  wire [       BUFS-1:0] ad_hit;
  wire                   refill_final;
  wire [       PA_W-1:0] new_paddr        [ 0:BUFS-1];
  wire [      FLT_W-1:0] new_fault        [ 0:BUFS-1];
  wire [      GPA_W-1:0] new_gpa          [ 0:BUFS-1];
  wire [       PA_W-1:0] walk_paddr       [ 0:BUFS-1];
  wire [      GPA_W-1:0] walk_gpa         [ 0:BUFS-1];
  wire [       BUFS-1:0] new_aborted;
  wire [       BUFS-1:0] lane_pick        [0:LANES-1];
  reg  [LANES*TAG_W-1:0] answer_tag;
  reg  [ LANES*PA_W-1:0] answer_paddr;
  reg  [LANES*FLT_W-1:0] answer_fault;
  reg  [LANES*GPA_W-1:0] answer_gpa;
  reg  [      LANES-1:0] answer_aborted;
  reg  [       PA_W-1:0] pick_paddr;
  reg  [      GPA_W-1:0] pick_gpa;

  genvar b;
  genvar lane;
  integer i;
  integer l;

  // Allocation, lower lane first
  always @(*) begin
    alloc_left = ~busy_q;
    for (l = 0; l < LANES; l = l + 1) begin
      alloc_buf[l] = first_one(alloc_left);
      alloc_ok[l]  = |alloc_left;
      if (alloc_valid_i[l]) begin
        alloc_left = alloc_left & ~alloc_buf[l];
      end
    end
  end

  assign alloc_ok_o = alloc_ok;
  assign any_free_o = |(~busy_q);
  assign free_o = ~busy_q;

  // Next request. A buffer that missed earlier goes ahead of this cycle's
  // misses, oldest first. Without one, the first lane that takes a buffer now
  // is offered straight from stage 1, so its request leaves in the next cycle.
  assign unsent = busy_q & need_q & ~sent_q & ~dead_q;

  always @(*) begin
    for (i = 0; i < BUFS; i = i + 1) begin
      oldest[i] = unsent[i];
      for (l = 0; l < BUFS; l = l + 1) begin
        if (unsent[l] && older_q[l][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    first_lane = {LANES{1'b0}};
    start_first = {BUFS{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (alloc_valid_i[l] && alloc_ok[l] && !(|first_lane)) begin
        first_lane[l] = 1'b1;
        start_first = alloc_buf[l];
      end
    end
  end

  assign from_buf = |unsent;
  assign send_pick = from_buf ? oldest : start_first;
  assign l2_want_o = from_buf || (|alloc_maybe_i);
  assign l2_sure_o = from_buf;
  assign l2_valid_o = |send_pick;

  always @(*) begin
    send_vpn = {VPN_W{1'b0}};
    send_id  = {MISS_ID_W{1'b0}};
    send_acc = {ACC_W{1'b0}};
    send_tx  = 1'b0;
    send_ctx = {CTX_W{1'b0}};
    for (i = 0; i < BUFS; i = i + 1) begin
      if (send_pick[i]) begin
        send_id = send_id | (ID_BASE[MISS_ID_W-1:0] + i[MISS_ID_W-1:0]);
      end
    end
    if (from_buf) begin
      for (i = 0; i < BUFS; i = i + 1) begin
        if (oldest[i]) begin
          send_vpn = send_vpn | vaddr_q[i][12+:VPN_W];
          send_acc = send_acc | acc_q[i];
          send_tx  = send_tx | tx_q[i];
          send_ctx = send_ctx | ctx_q[i];
        end
      end
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (first_lane[l]) begin
          send_vpn = send_vpn | alloc_vaddr_i[l*VA_W+12+:VPN_W];
          send_acc = send_acc | alloc_acc_i[l*ACC_W+:ACC_W];
          send_tx  = send_tx | alloc_tx_i[l];
          send_ctx = send_ctx | alloc_ctx_i[l*CTX_W+:CTX_W];
        end
      end
    end
  end

  assign l2_vpn_o = send_vpn;
  assign l2_id_o  = send_id;
  assign l2_acc_o = send_acc;
  assign l2_tx_o  = send_tx;
  assign l2_ctx_o = send_ctx;

  // A request whose transaction aborts in this cycle is dropped with its
  // buffer. The abort comes late, so it gates only the register's valid flop.
  assign l2_kill_o = from_buf ? (send_tx && tx_abort_i) : (|(first_lane & alloc_kill_i));

  // Age order of the buffers, a lower lane ahead when two start together
  always @(posedge clk) begin
    for (i = 0; i < BUFS; i = i + 1) begin
      for (l = 0; l < BUFS; l = l + 1) begin
        if (start_buf[i] && start_buf[l]) begin
          older_q[i][l] <= start_low[i] && !start_low[l];
        end else if (start_buf[i]) begin
          older_q[i][l] <= 1'b0;
        end else if (start_buf[l]) begin
          older_q[i][l] <= 1'b1;
        end
      end
    end
  end

  // Refill
  assign named = {BUFS{refill_valid_i}} & refill_ids_i & busy_q & need_q & sent_q;
  assign kill_now = tx_q & {BUFS{tx_abort_i || !tx_active_i}};

  // A walk fault on the final address ranks behind each requester's stage-1
  // check, as the privileged architecture orders them. The walker leaves the
  // stage-1 leaf in the refill entry for this. For a G-stage leaf beyond 48
  // bits it also leaves the leaf's G-stage bits, and these rank ahead of the
  // access fault. The fault of an A/D update that a requester's own access
  // kind needed ranks ahead of everything else for that requester.
  assign refill_final = !refill_gpa_imp_i
      && ((refill_fault_i == FLT_GUEST_PAGE) || (refill_fault_i == FLT_ACCESS));

  // Every refill is kept, also one that a shootdown reached while its miss
  // waited. The L2 answers no translation that a command applied up to its
  // answer cycle has reached, and we apply a command one cycle after the L2,
  // which matches the register on its answer.
  // The abort comes late from the controller, so it never gates the write.
  // A refill whose every requester is killed in its cycle still takes its
  // target, and fill_kill_o leaves that entry invalid.
  assign fill_valid_o = refill_valid_i && (refill_fault_i == FLT_NONE) && !refill_aborted_i
      && (|(named & ~dead_q));
  assign fill_kill_o = !(|(named & ~dead_q & ~kill_now));
  assign fill_entry_o = refill_entry_i;
  assign fill_mark_o = |(named & ~dead_q & ~kill_now & tx_q & entry_user);
  assign fill_deferred_o = refill_deferred_i;

  // Kills of this cycle, applied at the answer register. A waiting answer
  // is killed only by an abort, a new one also when the transaction is over.
  assign buf_kill = (tx_q & {BUFS{tx_abort_i}}) | (kill_now & ~pending_q);

  // A miss still waiting at an abort gets its aborted answer from the next
  // cycle, out of its answer register
  assign owe_abort = busy_q & need_q & tx_q & ~dead_q & ~named & {BUFS{tx_abort_i}};

  generate
    for (b = 0; b < BUFS; b = b + 1) begin : g_buf
      wire [ CTX_W-1:0] ctx = ctx_q[b];
      wire              virt = ctx[CTX_VIRT];
      wire              s1_ok;
      wire              g_ok;
      wire              walk_first;
      reg  [ FLT_W-1:0] ad_code;
      wire [ FLT_W-1:0] first_code;
      wire [  PA_W-1:0] paddr;
      wire [PGSZ_W-1:0] size = refill_entry_i[L1E_SIZE_LSB+:PGSZ_W];
      reg  [ GPA_W-1:0] g_gpa;
      wire [ LANES-1:0] start_lane;
      wire              start;
      wire              start_kill;
      reg               need_next;
      reg               pending_next;
      reg  [ CTX_W-1:0] start_ctx;
      reg  [  VA_W-1:0] start_vaddr;
      reg  [ ACC_W-1:0] start_acc;
      reg  [ TAG_W-1:0] start_tag;
      reg               start_tx;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_start
        assign start_lane[lane] = alloc_valid_i[lane] && alloc_ok[lane] && alloc_buf[lane][b];
      end

      assign start = |start_lane;
      assign start_buf[b] = start;
      assign start_low[b] = start_lane[0];
      assign start_kill = |(start_lane & alloc_kill_i);

      always @(*) begin
        start_ctx   = {CTX_W{1'b0}};
        start_vaddr = {VA_W{1'b0}};
        start_acc   = {ACC_W{1'b0}};
        start_tag   = {TAG_W{1'b0}};
        start_tx    = 1'b0;
        for (l = 0; l < LANES; l = l + 1) begin
          if (start_lane[l]) begin
            start_ctx   = start_ctx | alloc_ctx_i[l*CTX_W+:CTX_W];
            start_vaddr = start_vaddr | alloc_vaddr_i[l*VA_W+:VA_W];
            start_acc   = start_acc | alloc_acc_i[l*ACC_W+:ACC_W];
            start_tag   = start_tag | alloc_tag_i[l*TAG_W+:TAG_W];
            start_tx    = start_tx | alloc_tx_i[l];
          end
        end
      end

      skh_l1tlb_perm u_perm (
          .entry_i(refill_entry_i),
          .offset_i(vaddr_q[b][29:0]),
          .acc_i(acc_q[b]),
          .priv_i(ctx[CTX_PRIV_LSB+:PRIV_W]),
          .virt_i(virt),
          .sum_i(ctx[CTX_SUM]),
          .mxr_i(ctx[CTX_MXR]),
          .vsum_i(ctx[CTX_VSUM]),
          .vmxr_i(ctx[CTX_VMXR]),
          .s1_ok_o(s1_ok),
          .g_ok_o(g_ok),
          .paddr_o(paddr)
      );

      // A/D fault of this access kind
      always @(*) begin
        case (acc_q[b])
          ACC_LOAD:  ad_code = refill_ad_fault_i[ACC_LOAD*FLT_W+:FLT_W];
          ACC_STORE: ad_code = refill_ad_fault_i[ACC_STORE*FLT_W+:FLT_W];
          ACC_FETCH: ad_code = refill_ad_fault_i[ACC_FETCH*FLT_W+:FLT_W];
          default:   ad_code = FLT_NONE;
        endcase
      end

      assign ad_hit[b] = ad_code != FLT_NONE;
      assign first_code = ad_hit[b] ? ad_code : refill_fault_i;

      // Guest physical address of a fault. That of an A/D fault is the exact
      // address of the leaf PTE, with no page offset.
      always @(*) begin
        if (ad_hit[b]) begin
          g_gpa = refill_ad_gpa_i;
        end else if (refill_fault_i == FLT_GUEST_PAGE) begin
          g_gpa = refill_gpa_imp_i ? refill_gpa_i : {refill_gpa_i[GPA_W-1:12], vaddr_q[b][11:0]};
        end else if (size == PGSZ_1G) begin
          g_gpa = {refill_gpa_i[GPA_W-1:30], vaddr_q[b][29:0]};
        end else if (size == PGSZ_2M) begin
          g_gpa = {refill_gpa_i[GPA_W-1:21], vaddr_q[b][20:0]};
        end else begin
          g_gpa = {refill_gpa_i[GPA_W-1:12], vaddr_q[b][11:0]};
        end
      end

      // New answer of this cycle
      assign cap_full[b] = named[b] && !dead_q[b] && tx_q[b] && (refill_fault_i == FLT_NONE)
          && !refill_aborted_i && fill_full_i && entry_user[b];
      assign refill_cap[b] = cap_full[b] && !kill_now[b];

      assign new_answer[b] = !dead_q[b] && named[b];

      assign new_aborted[b] = refill_aborted_i || cap_full[b];

      // The A/D fault is folded in beside the walk fault, so that it adds no
      // level behind the entry's permission check
      assign walk_first = ad_hit[b] || ((refill_fault_i != FLT_NONE)
          && (!refill_final || (s1_ok && ((refill_fault_i != FLT_ACCESS) || g_ok))));

      // An aborted answer keeps its fault and address here, and the lane's
      // output clears them, so the capacity check stays out of this path
      assign new_fault[b] = walk_first ? first_code
          : !s1_ok ? FLT_PAGE
          : !g_ok ? FLT_GUEST_PAGE : FLT_NONE;

      assign new_gpa[b] = (new_fault[b] == FLT_GUEST_PAGE) ? g_gpa : {GPA_W{1'b0}};
      assign new_paddr[b] = (new_fault[b] != FLT_NONE) ? {PA_W{1'b0}} : paddr;
      assign walk_paddr[b] = paddr;
      assign walk_gpa[b] = g_gpa;

      // Guest-page fault rule. With it on, a transactional requester answered
      // with a guest-page fault raises no abort, and it neither marks the
      // refill nor counts against a full array. A requester answered with an
      // A/D fault did not use the entry either. A deferred refill is still
      // marked, because its logged update must keep its translation until the
      // transaction ends.
      assign spare[b] = cfg_gpf_susp_i && (new_fault[b] == FLT_GUEST_PAGE);
      assign entry_user[b] = !(spare[b] || ad_hit[b]) || refill_deferred_i;

      // A fault raises its abort in the cycle its answer goes to the lane. An
      // answer left waiting would otherwise be killed by its own abort.
      assign refill_fault[b] = take[b] && tx_q[b] && !kill_now[b] && (pending_q[b]
          ? (!answer_aborted_q[b] && (answer_fault_q[b] != FLT_NONE)
             && !(cfg_gpf_susp_i && (answer_fault_q[b] == FLT_GUEST_PAGE)))
          : (!new_aborted[b] && (new_fault[b] != FLT_NONE) && !spare[b]));

      // Buffer state
      always @(*) begin
        need_next = need_q[b];
        if (named[b]) begin
          need_next = 1'b0;
        end else if (need_q[b] && tx_q[b] && tx_abort_i && !sent_q[b]) begin
          // A request not yet in the request register is dropped with its
          // transaction
          need_next = 1'b0;
        end
        pending_next = ((pending_q[b] || new_answer[b]) && !take[b]) || owe_abort[b];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[b] <= 1'b0;
          need_q[b] <= 1'b0;
          sent_q[b] <= 1'b0;
          dead_q[b] <= 1'b0;
          pending_q[b] <= 1'b0;
        end else if (start) begin
          busy_q[b] <= 1'b1;
          need_q[b] <= !start_kill;
          sent_q[b] <= l2_take_i && send_pick[b];
          dead_q[b] <= start_kill;
          pending_q[b] <= start_kill;
        end else if (busy_q[b]) begin
          busy_q[b] <= need_next || pending_next;
          need_q[b] <= need_next;
          pending_q[b] <= pending_next;
          if (named[b]) begin
            sent_q[b] <= 1'b0;
          end else if (l2_take_i && send_pick[b]) begin
            sent_q[b] <= 1'b1;
          end
          if (tx_q[b] && tx_abort_i) begin
            dead_q[b] <= 1'b1;
          end
        end
      end

      // Buffer contents
      always @(posedge clk) begin
        if (start) begin
          lane_q[b]  <= start_lane;
          tag_q[b]   <= start_tag;
          vaddr_q[b] <= start_vaddr;
          acc_q[b]   <= start_acc;
          tx_q[b]    <= start_tx;
          ctx_q[b]   <= start_ctx;
        end
        if (new_answer[b] && !take[b]) begin
          answer_paddr_q[b] <= new_paddr[b];
          answer_fault_q[b] <= new_fault[b];
          answer_gpa_q[b]   <= new_gpa[b];
        end
      end

      // The aborted flag alone follows a kill, and the lane's output clears
      // the rest of the answer with it
      always @(posedge clk) begin
        if (start) begin
          answer_aborted_q[b] <= start_kill;
        end else if (new_answer[b] && !take[b]) begin
          answer_aborted_q[b] <= new_aborted[b] || kill_now[b];
        end else if (owe_abort[b] || (pending_q[b] && tx_q[b] && tx_abort_i && !dead_q[b])) begin
          answer_aborted_q[b] <= 1'b1;
        end
      end
    end
  endgenerate

  assign abort_cap_o   = |refill_cap;
  assign abort_fault_o = |refill_fault;

  // Answers, waiting ones first
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [BUFS-1:0] on_lane;
      wire [BUFS-1:0] pending_here;
      wire [BUFS-1:0] new_here;

      for (b = 0; b < BUFS; b = b + 1) begin : g_on
        assign on_lane[b] = lane_q[b][lane];
      end

      assign pending_here = pending_q & on_lane;
      assign new_here = new_answer & on_lane;
      assign lane_pick[lane] = (|pending_here) ? first_one(pending_here) : first_one(new_here);
      assign pending_lane_o[lane] = |pending_here;
      assign answer_valid_o[lane] = lane_free_i[lane] && (|lane_pick[lane]);
      assign answer_kill_o[lane] = |(lane_pick[lane] & buf_kill);
    end

    for (b = 0; b < BUFS; b = b + 1) begin : g_take
      wire [LANES-1:0] taken_on;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_on
        assign taken_on[lane] = lane_pick[lane][b] && lane_free_i[lane];
      end

      assign take[b] = |taken_on;
    end
  endgenerate

  // Answer read-out. A new answer's address is zeroed after the pick, from
  // the picked fault, so the refill ids fan out to the pick alone and not to
  // every address bit ahead of it. The aborted flag goes out beside it.
  always @(*) begin
    answer_tag     = {(LANES * TAG_W) {1'b0}};
    answer_paddr   = {(LANES * PA_W) {1'b0}};
    answer_fault   = {(LANES * FLT_W) {1'b0}};
    answer_gpa     = {(LANES * GPA_W) {1'b0}};
    answer_aborted = {LANES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      pick_paddr = {PA_W{1'b0}};
      pick_gpa   = {GPA_W{1'b0}};
      for (i = 0; i < BUFS; i = i + 1) begin
        if (lane_pick[l][i]) begin
          answer_tag[l*TAG_W+:TAG_W] = answer_tag[l*TAG_W+:TAG_W] | tag_q[i];
          if (pending_q[i]) begin
            pick_paddr = pick_paddr | answer_paddr_q[i];
            pick_gpa = pick_gpa | answer_gpa_q[i];
            answer_fault[l*FLT_W+:FLT_W] = answer_fault[l*FLT_W+:FLT_W] | answer_fault_q[i];
            answer_aborted[l] = answer_aborted[l] | answer_aborted_q[i];
          end else begin
            pick_paddr = pick_paddr | walk_paddr[i];
            pick_gpa = pick_gpa | walk_gpa[i];
            answer_fault[l*FLT_W+:FLT_W] = answer_fault[l*FLT_W+:FLT_W] | new_fault[i];
            answer_aborted[l] = answer_aborted[l] | new_aborted[i];
          end
        end
      end
      if (answer_fault[l*FLT_W+:FLT_W] == FLT_NONE) begin
        answer_paddr[l*PA_W+:PA_W] = pick_paddr;
      end
      if (answer_fault[l*FLT_W+:FLT_W] == FLT_GUEST_PAGE) begin
        answer_gpa[l*GPA_W+:GPA_W] = pick_gpa;
      end
    end
  end

  assign answer_tag_o     = answer_tag;
  assign answer_paddr_o   = answer_paddr;
  assign answer_fault_o   = answer_fault;
  assign answer_gpa_o     = answer_gpa;
  assign answer_aborted_o = answer_aborted;

endmodule
