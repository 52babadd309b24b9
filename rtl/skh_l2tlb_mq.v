// L2 TLB miss queue
// Sixteen entries shared by the cores. An entry waits for a walker or walks,
// and stays allocated until its requesters are answered. A lane miss takes two
// cycles: the first compares it with the entries and registers the result,
// the second joins an entry of the same context and page (plain with plain,
// transactional only with the same core's transactional entry) or takes a
// free one while its core is under its cap. A store joins a walk that has
// started only if a store is already among its requesters, and with ADUE set
// the same holds for loads and fetches. A miss that cannot join the oldest
// entry of its page takes an entry that follows it: that entry is never
// walked while its leader walks, and once the leader has filled the L2 it
// makes one L2 lookup, which either answers it or sends it back to wait for a
// walker. A miss that cannot take an entry is parked for replay instead.
module skh_l2tlb_mq #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    cfg_i,
    cmp_valid_i,
    cmp_replay_i,
    cmp_core_i,
    cmp_id_i,
    cmp_acc_i,
    cmp_tx_i,
    cmp_vpn_i,
    cmp_ctx_i,
    al_vpn_i,
    al_ctx_i,
    al_merged_o,
    al_park_o,
    order_hold_i,
    tok_holder_i,
    count_o,
    mq_wait_o,
    mq_core_o,
    mq_part_o,
    walk_start_valid_i,
    walk_start_mq_i,
    mq_rd_vpn_o,
    mq_rd_ctx_o,
    mq_rd_accmask_o,
    mq_rd_tx_o,
    mq_rd_dead_o,
    mq_rd_core_o,
    walk_requeue_i,
    offer_valid_i,
    offer_mq_i,
    dn_sel_i,
    dn_valid_i,
    dn_fill_i,
    dn_deferred_i,
    dn_aborted_i,
    dn_cores_o,
    dn_answer_o,
    dn_req_o,
    dn_dead_o,
    dn_fill_o,
    dn_part_o,
    inv_valid_i,
    inv_cmd_i,
    tx_abort_i,
    fill_idle_i,
    fq_cores_o,
    fq_mq_o,
    fq_sel_o,
    fq_acc_o,
    fq_tx_o,
    fq_vpn_o,
    fq_ctx_o,
    fq_dead_o,
    fq_issue_i,
    fq_back_i
);

  `include "skh_defs.vh"

  localparam REGION_LSB = 18;

  localparam LANES = L2_BANKS;
  localparam REQ_W = CORES * MISS_IDS;
  localparam PERM_KEY_W = PRIV_W + 4;
  localparam KEY_W = 41 + PERM_KEY_W;
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_WAIT = 3'd1;
  localparam [ST_W-1:0] ST_WALK = 3'd2;
  localparam [ST_W-1:0] ST_FOLLOW = 3'd3;
  localparam [ST_W-1:0] ST_LOOK = 3'd4;
  localparam [ST_W-1:0] ST_PROBE = 3'd5;
  localparam PERM_LSB = 2 * ATP_MODE_W + VMID_W + ASID_W;
  localparam CNT_W = 5;
  localparam ACC_KINDS = 3;
  localparam CAP_VALUE = MQ_ENTRIES / CORES;
  localparam [CNT_W-1:0] CORE_CAP = CAP_VALUE[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam LOWER_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [CFG_W-1:0] cfg_i;

  // Lane misses at S4, compared with the entries
  input wire [LANES-1:0] cmp_valid_i;
  input wire [LANES-1:0] cmp_replay_i;
  input wire [LANES*CORE_W-1:0] cmp_core_i;
  input wire [LANES*MISS_ID_W-1:0] cmp_id_i;
  input wire [LANES*ACC_W-1:0] cmp_acc_i;
  input wire [LANES-1:0] cmp_tx_i;
  input wire [LANES*VPN_W-1:0] cmp_vpn_i;
  input wire [LANES*CTX_W-1:0] cmp_ctx_i;

  // The same misses a cycle later, merged, allocated or parked. Only their
  // page and context come in again, as payload.
  input wire [LANES*VPN_W-1:0] al_vpn_i;
  input wire [LANES*CTX_W-1:0] al_ctx_i;
  output wire [LANES-1:0] al_merged_o;
  output wire [LANES-1:0] al_park_o;
  input wire [CORES-1:0] order_hold_i;
  input wire [CORES-1:0] tok_holder_i;
  output wire [CORES*CNT_W-1:0] count_o;

  // Walker pool
  output wire [MQ_ENTRIES-1:0] mq_wait_o;
  output wire [MQ_ENTRIES*CORE_W-1:0] mq_core_o;
  output wire [MQ_ENTRIES*PART_W-1:0] mq_part_o;
  input wire walk_start_valid_i;
  input wire [MQ_W-1:0] walk_start_mq_i;
  output wire [VPN_W-1:0] mq_rd_vpn_o;
  output wire [CTX_W-1:0] mq_rd_ctx_o;
  output wire [ACC_KINDS-1:0] mq_rd_accmask_o;
  output wire mq_rd_tx_o;
  output wire mq_rd_dead_o;
  output wire [CORE_W-1:0] mq_rd_core_o;
  input wire [MQ_ENTRIES-1:0] walk_requeue_i;

  // Walk result offered on the done port
  input wire offer_valid_i;
  input wire [MQ_W-1:0] offer_mq_i;

  // Walk result at the head of the done path (one-hot, zero when there is
  // none), and accepted this cycle
  input wire [MQ_ENTRIES-1:0] dn_sel_i;
  input wire dn_valid_i;
  input wire dn_fill_i;
  input wire dn_deferred_i;
  input wire dn_aborted_i;
  output reg [CORES-1:0] dn_cores_o;
  output wire dn_answer_o;
  output wire [CORES*MISS_IDS-1:0] dn_req_o;
  output wire dn_dead_o;
  output wire dn_fill_o;
  output wire [PART_W-1:0] dn_part_o;

  // Shootdown and transaction aborts
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire [CORES-1:0] tx_abort_i;

  // Lookups of following entries
  input wire fill_idle_i;
  output wire [CORES-1:0] fq_cores_o;
  output wire [MQ_W-1:0] fq_mq_o;
  output wire [MQ_ENTRIES-1:0] fq_sel_o;
  output wire [ACC_W-1:0] fq_acc_o;
  output wire fq_tx_o;
  output wire [VPN_W-1:0] fq_vpn_o;
  output wire [CTX_W-1:0] fq_ctx_o;
  output wire fq_dead_o;
  input wire fq_issue_i;
  input wire fq_back_i;

  integer e;
  integer f;
  integer l;
  integer c;

  // Walk key: what decides the walk's result besides the page. A walk that
  // may set A or D judges the access with its first requester's privilege,
  // SUM and MXR, so with either ADUE set only requesters that agree on them
  // share it.
  localparam S1_LSB = CTX_SATP_LSB;
  localparam VS1_LSB = CTX_VSATP_LSB;
  localparam G_LSB = CTX_HGATP_LSB;

  function [KEY_W-1:0] walk_key;
    input [CTX_W-1:0] ctx;
    reg [PERM_KEY_W-1:0] perm;
    begin
      perm = {PERM_KEY_W{1'b0}};
      if (ctx[CTX_ADUE] || ctx[CTX_HADUE]) begin
        perm = {
          ctx[CTX_PRIV_LSB+:PRIV_W], ctx[CTX_SUM], ctx[CTX_MXR], ctx[CTX_VSUM], ctx[CTX_VMXR]
        };
      end
      if (ctx[CTX_VIRT]) begin
        walk_key = {
          1'b1,
          ctx[CTX_ADUE],
          ctx[CTX_HADUE],
          perm,
          ctx[VS1_LSB+ATP_MODE_LSB+:ATP_MODE_W],
          ctx[G_LSB+ATP_MODE_LSB+:ATP_MODE_W],
          ctx[G_LSB+ATP_VMID_LSB+:VMID_W],
          ctx[VS1_LSB+ATP_ASID_LSB+:ASID_W]
        };
      end else begin
        walk_key = {
          1'b0,
          ctx[CTX_ADUE],
          ctx[CTX_HADUE],
          perm,
          ctx[S1_LSB+ATP_MODE_LSB+:ATP_MODE_W],
          {ATP_MODE_W{1'b0}},
          {VMID_W{1'b0}},
          ctx[S1_LSB+ATP_ASID_LSB+:ASID_W]
        };
      end
    end
  endfunction

  // Partition of a context: the table entry for its VMID under V=1, else 0
  function [PART_W-1:0] part_of;
    input [CTX_W-1:0] ctx;
    input [CFG_W-1:0] cfg;
    reg [PT_W-1:0] row;
    integer p;
    begin
      part_of = {PART_W{1'b0}};
      for (p = PT_ENTRIES - 1; p >= 0; p = p - 1) begin
        row = cfg[CFG_PT_LSB+p*PT_W+:PT_W];
        if (ctx[CTX_VIRT] && row[PT_VALID] &&
            (row[PT_VMID_LSB+:VMID_W] == ctx[CTX_HGATP_LSB+ATP_VMID_LSB+:VMID_W])) begin
          part_of = row[PT_PART_LSB+:PART_W];
        end
      end
    end
  endfunction

  // Entries
  reg [ST_W-1:0] state_q[0:MQ_ENTRIES-1];
  reg [MQ_ENTRIES-1:0] stale_q;
  reg [MQ_ENTRIES-1:0] watch_q;
  reg [MQ_ENTRIES-1:0] dead_q;
  reg [MQ_ENTRIES-1:0] tx_q;
  reg [CORE_W-1:0] core_q[0:MQ_ENTRIES-1];
  reg [PART_W-1:0] part_q[0:MQ_ENTRIES-1];
  reg [VPN_W-1:0] vpn_q[0:MQ_ENTRIES-1];
  reg [CTX_W-1:0] ctx_q[0:MQ_ENTRIES-1];
  reg [KEY_W-1:0] key_q[0:MQ_ENTRIES-1];
  reg [ACC_KINDS-1:0] acc_q[0:MQ_ENTRIES-1];
  reg [ACC_W-1:0] kind_q[0:MQ_ENTRIES-1];
  reg [REQ_W-1:0] req_q[0:MQ_ENTRIES-1];
  reg [MQ_W-1:0] lead_q[0:MQ_ENTRIES-1];

  // Set in older_q[e][f] when entry e was allocated before entry f
  reg [MQ_ENTRIES-1:0] older_q[0:MQ_ENTRIES-1];

  // Walker view
  genvar entry;

  generate
    for (entry = 0; entry < MQ_ENTRIES; entry = entry + 1) begin : g_view
      assign mq_wait_o[entry] = (state_q[entry] == ST_WAIT);
      assign mq_core_o[entry*CORE_W+:CORE_W] = core_q[entry];
      assign mq_part_o[entry*PART_W+:PART_W] = part_q[entry];
    end
  endgenerate

  assign mq_rd_vpn_o = vpn_q[walk_start_mq_i];
  assign mq_rd_ctx_o = ctx_q[walk_start_mq_i];
  assign mq_rd_accmask_o = acc_q[walk_start_mq_i];
  assign mq_rd_tx_o = tx_q[walk_start_mq_i];
  assign mq_rd_dead_o = dead_q[walk_start_mq_i];
  assign mq_rd_core_o = core_q[walk_start_mq_i];

  // Shootdown match per entry
  wire [MQ_ENTRIES-1:0] inv_match;

  generate
    for (entry = 0; entry < MQ_ENTRIES; entry = entry + 1) begin : g_match
      skh_l2tlb_sdmatch u_match (
          .cmd_i(inv_cmd_i),
          .virt_i(key_q[entry][KEY_W-1]),
          .vmid_i(key_q[entry][ASID_W+:VMID_W]),
          .asid_i(key_q[entry][ASID_W-1:0]),
          .region_i(vpn_q[entry][VPN_W-1:REGION_LSB]),
          .match_o(inv_match[entry])
      );
    end
  endgenerate


  // Results on the done port and commands, one cycle late. The offer is
  // taken from a register so that the walkers' result choice does not reach
  // the entries in the same cycle.
  reg offer_valid_q;
  reg [MQ_W-1:0] offer_mq_q;
  reg [MQ_ENTRIES-1:0] inv_hit_q;
  reg [MQ_ENTRIES-1:0] offered_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_mq_q <= {MQ_W{1'b0}};
      inv_hit_q <= {MQ_ENTRIES{1'b0}};
    end else begin
      offer_valid_q <= offer_valid_i;
      offer_mq_q <= offer_mq_i;
      inv_hit_q <= {MQ_ENTRIES{inv_valid_i}} & inv_match;
    end
  end

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      offered_q[e] = offer_valid_q && (offer_mq_q == e[MQ_W-1:0]);
    end
  end

  // A result offered in a cycle with a matching command
  wire [MQ_ENTRIES-1:0] offer_hit = offered_q & inv_hit_q;

  // Aborts and the token holder by core number
  reg  [ MAX_CORES-1:0] abort_any;
  reg  [ MAX_CORES-1:0] holder_any;

  always @(*) begin
    abort_any = {MAX_CORES{1'b0}};
    abort_any[CORES-1:0] = tx_abort_i;
    holder_any = {MAX_CORES{1'b0}};
    holder_any[CORES-1:0] = tok_holder_i;
  end

  // Walk result. The entry at the head is chosen from registers, so a command
  // of this cycle is matched against its fields alone.
  reg [CORE_W-1:0] dn_core;
  reg [KEY_W-1:0] dn_key;
  reg [VPN_W-REGION_LSB-1:0] dn_region;
  reg dn_dead_q;
  reg dn_tx;
  reg dn_stale_q;
  reg [REQ_W-1:0] dn_req;
  reg [PART_W-1:0] dn_part;
  wire dn_match;

  always @(*) begin
    dn_core = {CORE_W{1'b0}};
    dn_key = {KEY_W{1'b0}};
    dn_region = {(VPN_W - REGION_LSB) {1'b0}};
    dn_dead_q = 1'b0;
    dn_tx = 1'b0;
    dn_stale_q = 1'b0;
    dn_req = {REQ_W{1'b0}};
    dn_part = {PART_W{1'b0}};
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      dn_core = dn_core | ({CORE_W{dn_sel_i[e]}} & core_q[e]);
      dn_key = dn_key | ({KEY_W{dn_sel_i[e]}} & key_q[e]);
      dn_region = dn_region | ({(VPN_W - REGION_LSB) {dn_sel_i[e]}} & vpn_q[e][VPN_W-1:REGION_LSB]);
      dn_dead_q = dn_dead_q | (dn_sel_i[e] & dead_q[e]);
      dn_tx = dn_tx | (dn_sel_i[e] & tx_q[e]);
      dn_stale_q = dn_stale_q | (dn_sel_i[e] & (stale_q[e] | offer_hit[e]));
      dn_req = dn_req | ({REQ_W{dn_sel_i[e]}} & req_q[e]);
      dn_part = dn_part | ({PART_W{dn_sel_i[e]}} & part_q[e]);
    end
  end

  skh_l2tlb_sdmatch u_dn_match (
      .cmd_i(inv_cmd_i),
      .virt_i(dn_key[KEY_W-1]),
      .vmid_i(dn_key[ASID_W+:VMID_W]),
      .asid_i(dn_key[ASID_W-1:0]),
      .region_i(dn_region),
      .match_o(dn_match)
  );

  wire dn_dead_now = dn_dead_q || (dn_tx && abort_any[dn_core]);
  wire dn_stale = dn_stale_q || (inv_valid_i && dn_match);

  // A stale result sends its entry back to wait for a new walk, except for an
  // aborted transaction, which we answer at once. A deferred result belongs to
  // one transaction and never enters the L2.
  assign dn_answer_o = dn_valid_i && (!dn_stale || dn_dead_now);
  assign dn_req_o = dn_req;
  assign dn_dead_o = dn_dead_now;
  wire dn_fillable = dn_fill_i && !dn_deferred_i && !dn_stale && !dn_dead_now && !dn_aborted_i;
  assign dn_fill_o = dn_valid_i && dn_fillable;
  assign dn_part_o = dn_part;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      dn_cores_o[c] = |dn_req_o[c*MISS_IDS+:MISS_IDS];
    end
  end

  // Leader events. Entries following a leader that filled the L2 look it up,
  // and a leader answered otherwise sends them to wait for a walker. When
  // the leader goes back to waiting (a stale result, a cancel or a give-up)
  // a plain follower waits for a walker too, but a transactional follower of
  // another core keeps following: its own walk would log an update that the
  // leader's compare-and-set can make stale. Each follower compares its
  // leader with the done port from registers, so the late answer only picks
  // between the outcomes.
  wire dn_filled = dn_answer_o && dn_fillable;
  reg [MQ_ENTRIES-1:0] lead_done;
  reg [MQ_ENTRIES-1:0] lead_requeue;
  reg [MQ_ENTRIES-1:0] lead_back;
  reg [MQ_ENTRIES-1:0] keeps;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      lead_done[e] = dn_valid_i && dn_sel_i[lead_q[e]];
      lead_requeue[e] = walk_requeue_i[e] && (state_q[e] == ST_WALK);
    end
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      lead_back[e] = lead_requeue[lead_q[e]];
      keeps[e] = tx_q[e] && (core_q[e] != core_q[lead_q[e]]);
    end
  end

  // Entries held per core, counted by the core of the miss that allocated
  // them. The count is a register that follows every allocation and answer,
  // so the cap check has no path from the entry fields.
  reg [CORES*CNT_W-1:0] held_q;

  assign count_o = held_q;

  // Lookups of following entries, one at a time. An entry is shown once the
  // fill engine is idle, so the fill of its leader has been written.
  reg sh_valid_q;
  reg [MQ_W-1:0] sh_mq_q;
  reg [MQ_ENTRIES-1:0] look_ready;
  reg [MQ_ENTRIES-1:0] look_first;
  reg [MQ_W-1:0] look_mq;
  reg probing;

  always @(*) begin
    probing = 1'b0;
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      look_ready[e] = (state_q[e] == ST_LOOK);
      probing = probing || (state_q[e] == ST_PROBE);
    end
    look_first = look_ready & (~look_ready + {{(MQ_ENTRIES - 1) {1'b0}}, 1'b1});
    look_mq = {MQ_W{1'b0}};
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      if (look_first[e]) begin
        look_mq = e[MQ_W-1:0];
      end
    end
  end

  wire show_next = !sh_valid_q && !probing && fill_idle_i && (|look_ready);

  // The shown entry and its core are kept in one-hot form as well, the core
  // only while shown, so the lane grant and the intake decode neither
  reg [MQ_ENTRIES-1:0] sh_sel_q;
  reg [CORES-1:0] sh_cores_q;
  reg [CORES-1:0] look_cores;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      look_cores[c] = (core_q[look_mq] == c[CORE_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_valid_q <= 1'b0;
      sh_mq_q <= {MQ_W{1'b0}};
      sh_sel_q <= {{(MQ_ENTRIES - 1) {1'b0}}, 1'b1};
      sh_cores_q <= {CORES{1'b0}};
    end else if (show_next) begin
      sh_valid_q <= 1'b1;
      sh_mq_q <= look_mq;
      sh_sel_q <= look_first;
      sh_cores_q <= look_cores;
    end else if (fq_issue_i) begin
      sh_valid_q <= 1'b0;
      sh_cores_q <= {CORES{1'b0}};
    end
  end

  // The shown lookup's page and context are copied when it is shown, so that
  // bank arbitration and the context search start from registers. A lookup
  // is shown only while none is, so its issue never meets a show. The access
  // kind is read from the entry, because a store may join it in the cycle it
  // is shown.
  reg sh_tx_q;
  reg [VPN_W-1:0] sh_vpn_q;
  reg [CTX_W-1:0] sh_ctx_q;

  always @(posedge clk) begin
    if (show_next) begin
      sh_tx_q  <= tx_q[look_mq];
      sh_vpn_q <= vpn_q[look_mq];
      sh_ctx_q <= ctx_q[look_mq];
    end
  end

  assign fq_cores_o = sh_cores_q;
  assign fq_mq_o = sh_mq_q;
  assign fq_sel_o = sh_sel_q;
  assign fq_acc_o = acc_q[sh_mq_q][ACC_STORE] ? ACC_STORE : kind_q[sh_mq_q];
  assign fq_tx_o = sh_tx_q;
  assign fq_vpn_o = sh_vpn_q;
  assign fq_ctx_o = sh_ctx_q;
  assign fq_dead_o = dead_q[sh_mq_q];

  // Miss intake, first cycle. The lane's miss at S4 is compared with every
  // allocated entry on the fields that hold while the entry lives, and with
  // the miss in the lane's second cycle, which may allocate an entry now.
  // Every miss of a page comes down the lane of its bank, so no other lane
  // can allocate an entry of its page in between.
  localparam [KEY_W-1:0] PERM_MASK = {
    {(KEY_W - PERM_LSB - PERM_KEY_W) {1'b0}}, {PERM_KEY_W{1'b1}}, {PERM_LSB{1'b0}}
  };

  // The lane's miss, held for its second cycle
  reg [LANES-1:0] al_valid_q;
  reg [LANES-1:0] al_replay_q;
  reg [LANES*CORE_W-1:0] al_core_q;
  reg [LANES*MISS_ID_W-1:0] al_id_q;
  reg [LANES*ACC_W-1:0] al_acc_q;
  reg [LANES-1:0] al_tx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_valid_q <= {LANES{1'b0}};
    end else begin
      al_valid_q <= cmp_valid_i;
    end
  end

  always @(posedge clk) begin
    al_replay_q <= cmp_replay_i;
    al_core_q   <= cmp_core_i;
    al_id_q     <= cmp_id_i;
    al_acc_q    <= cmp_acc_i;
    al_tx_q     <= cmp_tx_i;
  end

  // A new entry's page, context and requester are written in the cycle after
  // its allocation, from this copy of the lane's miss, to keep the wide
  // payload off the allocation decision. So the compare skips entries
  // allocated in the cycle before and compares with their misses instead.
  reg [LANES*VPN_W-1:0] wr_vpn_q;
  reg [LANES*CTX_W-1:0] wr_ctx_q;
  reg [LANES*ACC_W-1:0] wr_acc_q;
  reg [LANES*CORE_W-1:0] wr_core_q;
  reg [LANES*MISS_ID_W-1:0] wr_id_q;
  reg [LANES-1:0] wr_tx_q;

  always @(posedge clk) begin
    wr_vpn_q  <= al_vpn_i;
    wr_ctx_q  <= al_ctx_i;
    wr_acc_q  <= al_acc_q;
    wr_core_q <= al_core_q;
    wr_id_q   <= al_id_q;
    wr_tx_q   <= al_tx_q;
  end

  reg [MQ_ENTRIES-1:0] cmp_merge[0:LANES-1];
  reg [MQ_ENTRIES-1:0] cmp_lead[0:LANES-1];
  reg [LANES-1:0] cmp_pair_merge;
  reg [LANES-1:0] cmp_pair_lead;
  reg [LANES-1:0] cmp_written_merge;
  reg [LANES-1:0] cmp_written_lead;
  reg [MQ_ENTRIES-1:0] alloc_into[0:LANES-1];
  reg [MQ_ENTRIES-1:0] merge_into[0:LANES-1];
  reg [MQ_ENTRIES-1:0] prev_alloc_q[0:LANES-1];
  reg [MQ_ENTRIES-1:0] writing;
  reg [KEY_W-1:0] cmp_key;
  reg [KEY_W-1:0] prev_key;
  reg [KEY_W-1:0] written_key;
  reg [CORE_W-1:0] cmp_core;
  reg [VPN_W-1:0] cmp_vpn;
  reg [ACC_W-1:0] cmp_acc;
  reg [MQ_ENTRIES-1:0] cmp_lacks[0:LANES-1];
  reg [LANES-1:0] cmp_strict;
  reg [LANES-1:0] cmp_same_kind;

  always @(*) begin
    writing = {MQ_ENTRIES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      writing = writing | prev_alloc_q[l];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      cmp_key = walk_key(cmp_ctx_i[l*CTX_W+:CTX_W]);
      prev_key = walk_key(al_ctx_i[l*CTX_W+:CTX_W]);
      written_key = walk_key(wr_ctx_q[l*CTX_W+:CTX_W]);
      cmp_core = cmp_core_i[l*CORE_W+:CORE_W];
      cmp_vpn = cmp_vpn_i[l*VPN_W+:VPN_W];
      cmp_acc = cmp_acc_i[l*ACC_W+:ACC_W];

      // Access check: which entries lack the miss's access kind now, and
      // whether that keeps it out of a walk under way (a store, or any kind
      // with ADUE set)
      cmp_strict[l] = (cmp_acc == ACC_STORE) || cmp_ctx_i[l*CTX_W+CTX_ADUE] ||
          cmp_ctx_i[l*CTX_W+CTX_HADUE];
      cmp_same_kind[l] = (al_acc_q[l*ACC_W+:ACC_W] == cmp_acc);
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        cmp_lacks[l][e] = (cmp_acc == ACC_STORE) ? !acc_q[e][ACC_STORE] :
            ((cmp_acc == ACC_FETCH) ? !acc_q[e][ACC_FETCH] : !acc_q[e][ACC_LOAD]);
      end

      // The miss's valid, late because a command can make the lane's hit
      // stale, is left out here. Every use of these matches in the second
      // cycle is gated by al_valid_q.
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        cmp_lead[l][e] = (state_q[e] != ST_FREE) && !writing[e] &&
            (vpn_q[e] == cmp_vpn) && ((key_q[e] & ~PERM_MASK) == (cmp_key & ~PERM_MASK));
        cmp_merge[l][e] = cmp_lead[l][e] && ((key_q[e] & PERM_MASK) == (cmp_key & PERM_MASK)) &&
            (cmp_tx_i[l] ? (tx_q[e] && (core_q[e] == cmp_core)) : !tx_q[e]);
      end

      // The lane's miss that allocates now
      cmp_pair_lead[l] = al_valid_q[l] &&
          (al_vpn_i[l*VPN_W+:VPN_W] == cmp_vpn) &&
          ((prev_key & ~PERM_MASK) == (cmp_key & ~PERM_MASK));
      cmp_pair_merge[l] = cmp_pair_lead[l] && ((prev_key & PERM_MASK) == (cmp_key & PERM_MASK)) &&
          (cmp_tx_i[l] ? (al_tx_q[l] && (al_core_q[l*CORE_W+:CORE_W] == cmp_core)) : !al_tx_q[l]);

      // The lane's miss that allocated in the cycle before
      cmp_written_lead[l] = (|prev_alloc_q[l]) &&
          (wr_vpn_q[l*VPN_W+:VPN_W] == cmp_vpn) &&
          ((written_key & ~PERM_MASK) == (cmp_key & ~PERM_MASK));
      cmp_written_merge[l] = cmp_written_lead[l] &&
          ((written_key & PERM_MASK) == (cmp_key & PERM_MASK)) &&
          (cmp_tx_i[l] ? (wr_tx_q[l] && (wr_core_q[l*CORE_W+:CORE_W] == cmp_core)) : !wr_tx_q[l]);
    end
  end

  reg [MQ_ENTRIES-1:0] match_merge_q[0:LANES-1];
  reg [MQ_ENTRIES-1:0] match_lead_q[0:LANES-1];
  reg [LANES-1:0] pair_merge_q;
  reg [LANES-1:0] pair_lead_q;
  reg [MQ_ENTRIES-1:0] lacks_q[0:LANES-1];
  reg [MQ_ENTRIES-1:0] prev_merge_q[0:LANES-1];
  reg [LANES-1:0] strict_q;
  reg [LANES-1:0] same_kind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < LANES; l = l + 1) begin
        match_merge_q[l] <= {MQ_ENTRIES{1'b0}};
        match_lead_q[l]  <= {MQ_ENTRIES{1'b0}};
        prev_alloc_q[l]  <= {MQ_ENTRIES{1'b0}};
        prev_merge_q[l]  <= {MQ_ENTRIES{1'b0}};
      end
      pair_merge_q <= {LANES{1'b0}};
      pair_lead_q  <= {LANES{1'b0}};
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        match_merge_q[l] <= cmp_merge[l] | (prev_alloc_q[l] & {MQ_ENTRIES{cmp_written_merge[l]}});
        match_lead_q[l]  <= cmp_lead[l] | (prev_alloc_q[l] & {MQ_ENTRIES{cmp_written_lead[l]}});
        prev_alloc_q[l]  <= alloc_into[l];
        prev_merge_q[l]  <= merge_into[l];
      end
      pair_merge_q <= cmp_pair_merge;
      pair_lead_q  <= cmp_pair_lead;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      lacks_q[l] <= cmp_lacks[l];
    end
    strict_q    <= cmp_strict;
    same_kind_q <= cmp_same_kind;
  end

  // Miss intake, second cycle: merge, follow, allocate or park. The match
  // vectors are masked with the entries' state now, and the entry that the
  // lane allocated in the first cycle joins them through the pair compare.
  // A miss that needs an entry takes one only while its core is under the
  // cap and no older miss of that core is parked or being replayed, so parked
  // misses keep their order. Only replays pass that hold, because the replay
  // unit sends them out against room it has counted. A miss neither joins nor
  // follows an entry whose result is at the head of the done path, taken this
  // cycle or not, and an entry shown for its lookup counts as looking up.
  // Both keep the answer decision and the lane grant off the allocation path.
  reg [MQ_ENTRIES-1:0] starting;
  reg [MQ_ENTRIES-1:0] at_head;
  reg [MQ_ENTRIES-1:0] taken;
  reg [MQ_ENTRIES-1:0] cand;
  reg [MQ_ENTRIES-1:0] free_left;
  reg [MQ_ENTRIES-1:0] free_pick[0:LANES-1];
  reg [LANES-1:0] free_any;
  reg [LANES-1:0] allocs;
  reg [LOWER_W-1:0] ahead;
  reg [LANES-1:0] needs;
  reg [CORES*CNT_W-1:0] held_next;
  reg [LANES-1:0] merged;
  reg [LANES-1:0] park;
  reg [MQ_ENTRIES-1:0] match_merge;
  reg [MQ_ENTRIES-1:0] match_lead;
  reg [MQ_ENTRIES-1:0] lead_cand;
  reg [MQ_ENTRIES-1:0] lead_oldest;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MQ_ENTRIES-1:0] lead_into[0:LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MQ_W-1:0] lead_mq[0:LANES-1];
  reg [LANES-1:0] follow;
  reg [MQ_ENTRIES-1:0] elder;
  reg [MQ_ENTRIES-1:0] live;
  reg [MQ_ENTRIES-1:0] leading;
  reg [MQ_ENTRIES-1:0] walk_begun;
  reg [MQ_ENTRIES-1:0] blocked;
  reg [MQ_ENTRIES-1:0] open_cand;
  reg [MQ_ENTRIES-1:0] start_cand;
  reg [MQ_W-1:0] start_mq;
  reg start_many;
  reg [CORE_W-1:0] lane_core;
  reg [MAX_CORES-1:0] under_cap;
  reg [MAX_CORES-1:0] order_hold;

  // Free entries in order, from the registered state alone. A lane that
  // allocates takes the first free entry that no lower lane took, so lane l
  // takes free_pick[n] after n lower lanes needed one. A lower lane that
  // needed one and found none means that none is left for lane l either.
  // The rank of every free entry comes from a prefix count in thermometer
  // code, saturated at LANES (bit k set for a count of k or more), so the
  // picks of the four lanes are formed side by side rather than in turn.
  reg [LANES:0] free_count[0:MQ_ENTRIES-1];
  reg [LANES:0] free_below;
  reg [LANES:0] count_sum;
  integer step;
  integer k;
  integer i;

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      free_left[e] = (state_q[e] == ST_FREE);
      free_count[e] = {{(LANES - 1) {1'b0}}, free_left[e], 1'b1};
    end

    // Inclusive counts, highest entry first so each step reads the last
    for (step = 1; step < MQ_ENTRIES; step = step * 2) begin
      for (e = MQ_ENTRIES - 1; e >= step; e = e - 1) begin
        for (k = 0; k <= LANES; k = k + 1) begin
          count_sum[k] = 1'b0;
          for (i = 0; i <= k; i = i + 1) begin
            count_sum[k] = count_sum[k] | (free_count[e-step][i] & free_count[e][k-i]);
          end
        end
        free_count[e] = count_sum;
      end
    end

    for (l = 0; l < LANES; l = l + 1) begin
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        free_below = (e == 0) ? {{LANES{1'b0}}, 1'b1} : free_count[e-1];
        free_pick[l][e] = free_left[e] && free_below[l] && !free_below[l+1];
      end
      free_any[l] = free_count[MQ_ENTRIES-1][l+1];
    end
  end

  always @(*) begin
    under_cap  = {MAX_CORES{1'b0}};
    order_hold = {MAX_CORES{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      under_cap[c]  = (held_q[c*CNT_W+:CNT_W] < CORE_CAP);
      order_hold[c] = order_hold_i[c];
    end
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      starting[e] = walk_start_valid_i && (walk_start_mq_i == e[MQ_W-1:0]);
      at_head[e] = dn_sel_i[e];
      live[e] = (state_q[e] != ST_FREE) && !at_head[e] && !dead_q[e];
      leading[e] = live[e] && ((state_q[e] == ST_WAIT) || (state_q[e] == ST_WALK));
      walk_begun[e] = (state_q[e] == ST_WALK) || (state_q[e] == ST_PROBE) ||
          (sh_valid_q && sh_sel_q[e]);
    end
    taken  = {MQ_ENTRIES{1'b0}};
    allocs = {LANES{1'b0}};
    needs  = {LANES{1'b0}};
    ahead  = {LOWER_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      lane_core = al_core_q[l*CORE_W+:CORE_W];
      match_merge = match_merge_q[l] | (prev_alloc_q[l] & {MQ_ENTRIES{pair_merge_q[l]}});
      match_lead = match_lead_q[l] | (prev_alloc_q[l] & {MQ_ENTRIES{pair_lead_q[l]}});

      // The entry that the lane's miss of the cycle between allocated or
      // merged into holds that miss's kind now
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        blocked[e] = strict_q[l] && (prev_alloc_q[l][e] ? !same_kind_q[l] :
            (lacks_q[l][e] && !(prev_merge_q[l][e] && same_kind_q[l])));
        open_cand[e] = al_valid_q[l] && match_merge[e] && live[e] && !(walk_begun[e] && blocked[e]);
      end

      // A walk that starts now removes a candidate that it would not serve.
      // One walk starts a cycle, so the start is compared with the number of
      // the one such candidate rather than decoded onto every entry.
      start_cand = open_cand & blocked;
      start_many = |(start_cand & (start_cand - {{(MQ_ENTRIES - 1) {1'b0}}, 1'b1}));
      start_mq = {MQ_W{1'b0}};
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        if (start_cand[e]) begin
          start_mq = start_mq | e[MQ_W-1:0];
        end
      end
      cand = open_cand & ~(starting & blocked);
      merge_into[l] = cand & (~cand + {{(MQ_ENTRIES - 1) {1'b0}}, 1'b1});
      merged[l] = (|(open_cand & ~blocked)) || start_many ||
          ((|start_cand) && !(walk_start_valid_i && (walk_start_mq_i == start_mq)));

      // Leader: the oldest entry of the context and page, waiting or walking.
      // Entries allocated in one cycle come from different lanes and hold
      // different pages, so the age order is total over one page's entries.
      // The oldest is then one entry at most, and its number is an OR.
      lead_cand = {MQ_ENTRIES{al_valid_q[l]}} & match_lead & leading;
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        for (f = 0; f < MQ_ENTRIES; f = f + 1) begin
          elder[f] = older_q[f][e];
        end
        lead_oldest[e] = lead_cand[e] && !(|(lead_cand & elder));
      end
      lead_into[l] = lead_oldest;
      lead_mq[l]   = {MQ_W{1'b0}};
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        lead_mq[l] = lead_mq[l] | (lead_oldest[e] ? e[MQ_W-1:0] : {MQ_W{1'b0}});
      end
      follow[l] = (|lead_cand) && !(al_tx_q[l] && holder_any[lane_core]);

      needs[l] = al_valid_q[l] && !merged[l] && under_cap[lane_core] &&
          (al_replay_q[l] || !order_hold[lane_core]);
      allocs[l] = needs[l] && free_any[ahead];
      park[l] = al_valid_q[l] && !merged[l] && !allocs[l];
      alloc_into[l] = allocs[l] ? free_pick[ahead] : {MQ_ENTRIES{1'b0}};
      taken = taken | alloc_into[l];
      ahead = ahead + {{(LOWER_W - 1) {1'b0}}, needs[l]};
    end
  end

  // Held count after this cycle's allocations and answer. A core enters at
  // most one lane a cycle, and the done port frees at most one entry, so a
  // count moves by one at most. Both neighbours are formed from the register
  // and the late allocation and answer only choose between them.
  reg [CORES-1:0] held_up;
  reg [CORES-1:0] held_down;
  reg [CNT_W-1:0] held_now;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      held_up[c] = 1'b0;
      for (l = 0; l < LANES; l = l + 1) begin
        held_up[c] = held_up[c] | (allocs[l] && (al_core_q[l*CORE_W+:CORE_W] == c[CORE_W-1:0]));
      end
      held_down[c] = dn_answer_o && (dn_core == c[CORE_W-1:0]);
      held_now = held_q[c*CNT_W+:CNT_W];
      if (held_up[c] && !held_down[c]) begin
        held_next[c*CNT_W+:CNT_W] = held_now + CNT_ONE;
      end else if (held_down[c] && !held_up[c]) begin
        held_next[c*CNT_W+:CNT_W] = held_now - CNT_ONE;
      end else begin
        held_next[c*CNT_W+:CNT_W] = held_now;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {CORES * CNT_W{1'b0}};
    end else begin
      held_q <= held_next;
    end
  end

  assign al_merged_o = merged;
  assign al_park_o   = park;


  // Entry control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        state_q[e] <= ST_FREE;
        core_q[e]  <= {CORE_W{1'b0}};
        part_q[e]  <= {PART_W{1'b0}};
        req_q[e]   <= {REQ_W{1'b0}};
        acc_q[e]   <= {ACC_KINDS{1'b0}};
        lead_q[e]  <= {MQ_W{1'b0}};
        older_q[e] <= {MQ_ENTRIES{1'b0}};
      end
      stale_q <= {MQ_ENTRIES{1'b0}};
      watch_q <= {MQ_ENTRIES{1'b0}};
      dead_q  <= {MQ_ENTRIES{1'b0}};
      tx_q    <= {MQ_ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
        // Transaction abort
        if (tx_q[e] && abort_any[core_q[e]] && (state_q[e] != ST_FREE)) begin
          dead_q[e] <= 1'b1;
        end

        // The walker re-reads a walk that a command reaches before its result
        // is offered. From the first offer until the answer the result is
        // ours to watch, so a command then sends the entry back to waiting.
        if (offer_hit[e] || (inv_valid_i && inv_match[e] && (watch_q[e] || offered_q[e]))) begin
          stale_q[e] <= 1'b1;
        end
        if (offered_q[e]) begin
          watch_q[e] <= 1'b1;
        end

        // Walker
        if (starting[e] && (state_q[e] == ST_WAIT)) begin
          state_q[e] <= ST_WALK;
          stale_q[e] <= 1'b0;
          watch_q[e] <= 1'b0;
        end
        if (walk_requeue_i[e] && (state_q[e] == ST_WALK)) begin
          state_q[e] <= ST_WAIT;
          stale_q[e] <= 1'b0;
        end

        // Following. A store whose leader had no store waits for a walker at
        // once, because the leader's fill may lack D. A transactional entry of
        // the token holder stops following, since the holder may retry the
        // snoop of the walk it follows.
        if (state_q[e] == ST_FOLLOW) begin
          if (lead_done[e] && dn_filled) begin
            state_q[e] <= (acc_q[e][ACC_STORE] && !acc_q[lead_q[e]][ACC_STORE]) ? ST_WAIT : ST_LOOK;
          end else if ((lead_done[e] && dn_answer_o) || (tx_q[e] && holder_any[core_q[e]]) ||
                       (!keeps[e] && (lead_done[e] || lead_back[e]))) begin
            state_q[e] <= ST_WAIT;
          end
        end

        // Lookup of a following entry. From the lookup on, a matching command
        // makes its hit stale, and a miss sends it back to waiting.
        if (fq_issue_i && sh_sel_q[e] && (state_q[e] == ST_LOOK)) begin
          state_q[e] <= ST_PROBE;
          stale_q[e] <= 1'b0;
          watch_q[e] <= 1'b1;
        end
        if (fq_back_i && (state_q[e] == ST_PROBE)) begin
          state_q[e] <= ST_WAIT;
          stale_q[e] <= 1'b0;
          watch_q[e] <= 1'b0;
        end

        // Walk result, or the hit of a following entry's lookup
        if (dn_valid_i && dn_sel_i[e]) begin
          watch_q[e] <= 1'b0;
          if (dn_answer_o) begin
            state_q[e] <= ST_FREE;
            req_q[e]   <= {REQ_W{1'b0}};
            dead_q[e]  <= 1'b0;
            stale_q[e] <= 1'b0;
          end else begin
            state_q[e] <= ST_WAIT;
            stale_q[e] <= 1'b0;
          end
        end

        // Lane misses
        for (l = 0; l < LANES; l = l + 1) begin
          if (merge_into[l][e]) begin
            req_q[e][al_core_q[l*CORE_W+:CORE_W]*MISS_IDS+al_id_q[l*MISS_ID_W+:MISS_ID_W]] <= 1'b1;
            acc_q[e][al_acc_q[l*ACC_W+:ACC_W]] <= 1'b1;
          end
          if (alloc_into[l][e]) begin
            state_q[e] <= follow[l] ? ST_FOLLOW : ST_WAIT;
            lead_q[e] <= lead_mq[l];
            stale_q[e] <= 1'b0;
            watch_q[e] <= 1'b0;
            dead_q[e] <= al_tx_q[l] && abort_any[al_core_q[l*CORE_W+:CORE_W]];
            tx_q[e] <= al_tx_q[l];
            core_q[e] <= al_core_q[l*CORE_W+:CORE_W];
            part_q[e] <= part_of(al_ctx_i[l*CTX_W+:CTX_W], cfg_i);
            acc_q[e] <= {{(ACC_KINDS - 1) {1'b0}}, 1'b1} << al_acc_q[l*ACC_W+:ACC_W];
          end

          // The requester of an entry allocated in the cycle before. A free
          // entry holds no requester, so it is set beside any merge.
          if (prev_alloc_q[l][e]) begin
            req_q[e][wr_core_q[l*CORE_W+:CORE_W]*MISS_IDS+wr_id_q[l*MISS_ID_W+:MISS_ID_W]] <= 1'b1;
          end
        end

        // Age: a new entry is younger than every other
        if (taken[e]) begin
          older_q[e] <= {MQ_ENTRIES{1'b0}};
        end else begin
          older_q[e] <= older_q[e] | taken;
        end
      end
    end
  end

  // Entry payload, in the cycle after the allocation
  always @(posedge clk) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (prev_alloc_q[l][e]) begin
          vpn_q[e]  <= wr_vpn_q[l*VPN_W+:VPN_W];
          ctx_q[e]  <= wr_ctx_q[l*CTX_W+:CTX_W];
          key_q[e]  <= walk_key(wr_ctx_q[l*CTX_W+:CTX_W]);
          kind_q[e] <= wr_acc_q[l*ACC_W+:ACC_W];
        end
      end
    end
  end

endmodule
