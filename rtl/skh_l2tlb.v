// Shared L2 TLB
// Each of the four banks takes one lookup a cycle, picked round-robin over the
// cores, and we answer a hit five cycles after the request was taken. A miss
// joins or takes a miss-queue entry, or is parked and replayed as a fresh
// lookup once its core has room under its cap. A finished walk waits in a short
// queue, then answers all of its requesters at once while the fill engine
// writes it back. A miss-queue entry that followed another walk looks up the
// L2 through its core's request slot, and a hit answers it on the same path as
// a walk. Shootdowns retire context numbers in their apply cycle, probe one set
// and the superpage array, and mark every matching translation in flight
// stale.
module skh_l2tlb #(
    parameter CORES = 8,
    parameter L2TLB_ENTRIES = 2048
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
    l1_rsp_entry_o,
    l1_rsp_fault_o,
    l1_rsp_gpa_o,
    l1_rsp_gpa_imp_o,
    l1_rsp_deferred_o,
    l1_rsp_aborted_o,
    l1_rsp_ad_fault_o,
    l1_rsp_ad_gpa_o,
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
    walk_done_valid_i,
    walk_done_ready_o,
    walk_done_mq_i,
    walk_done_entry_i,
    walk_done_fault_i,
    walk_done_gpa_i,
    walk_done_gpa_imp_i,
    walk_done_fill_i,
    walk_done_deferred_i,
    walk_done_aborted_i,
    walk_done_ad_fault_i,
    walk_done_ad_gpa_i,
    inv_valid_i,
    inv_cmd_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o,
    tx_abort_i,
    tok_holder_i,
    cfg_i
);

  `include "skh_defs.vh"

  localparam LANES = L2_BANKS;
  localparam SETS = L2TLB_ENTRIES / (L2_BANKS * L2_WAYS);
  localparam SET_W = $clog2(SETS);
  localparam BANK_W = 2;
  localparam CNT_W = 5;
  localparam NUMS = 1 << CTXN_W;
  localparam WAY_IDX_W = $clog2(L2_WAYS);
  localparam PAGE_OFS_W = 12;
  localparam REGION_LSB = 18;
  localparam ACC_KINDS = 3;
  localparam [ADF_W-1:0] ADF_NONE = {ACC_KINDS{FLT_NONE}};

  input wire clk;
  input wire rst_n;

  // L1 misses
  input wire [CORES-1:0] l1_req_valid_i;
  output wire [CORES-1:0] l1_req_ready_o;
  input wire [CORES*VPN_W-1:0] l1_req_vpn_i;
  input wire [CORES*MISS_ID_W-1:0] l1_req_id_i;
  input wire [CORES*ACC_W-1:0] l1_req_acc_i;
  input wire [CORES-1:0] l1_req_tx_i;
  input wire [CORES*CTX_W-1:0] l1_req_ctx_i;

  // L1 refills
  output reg [CORES-1:0] l1_rsp_valid_o;
  output reg [CORES*MISS_IDS-1:0] l1_rsp_ids_o;
  output reg [CORES*L1E_W-1:0] l1_rsp_entry_o;
  output reg [CORES*FLT_W-1:0] l1_rsp_fault_o;
  output reg [CORES*GPA_W-1:0] l1_rsp_gpa_o;
  output reg [CORES-1:0] l1_rsp_gpa_imp_o;
  output reg [CORES-1:0] l1_rsp_deferred_o;
  output reg [CORES-1:0] l1_rsp_aborted_o;
  output reg [CORES*ADF_W-1:0] l1_rsp_ad_fault_o;
  output reg [CORES*GPA_W-1:0] l1_rsp_ad_gpa_o;

  // Miss queue toward the walker pool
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
  input wire walk_done_valid_i;
  output wire walk_done_ready_o;
  input wire [MQ_W-1:0] walk_done_mq_i;
  input wire [L1E_W-1:0] walk_done_entry_i;
  input wire [FLT_W-1:0] walk_done_fault_i;
  input wire [GPA_W-1:0] walk_done_gpa_i;
  input wire walk_done_gpa_imp_i;
  input wire walk_done_fill_i;
  input wire walk_done_deferred_i;
  input wire walk_done_aborted_i;
  input wire [ADF_W-1:0] walk_done_ad_fault_i;
  input wire [GPA_W-1:0] walk_done_ad_gpa_i;

  // Shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire [SD_TAG_W-1:0] inv_tag_i;
  output wire inv_done_o;
  output wire [SD_TAG_W-1:0] inv_done_tag_o;

  input wire [CORES-1:0] tx_abort_i;
  input wire [CORES-1:0] tok_holder_i;
  input wire [CFG_W-1:0] cfg_i;

  integer c;
  integer e;
  integer l;
  genvar core;
  genvar lane;

  // Replay heads, shown in place of the port while their select is high
  wire [CORES-1:0] rp_sel;
  wire [CORES-1:0] rp_hold;
  wire [CORES*MISS_ID_W-1:0] rp_id;
  wire [CORES*ACC_W-1:0] rp_acc;
  wire [CORES-1:0] rp_tx;
  wire [CORES*VPN_W-1:0] rp_vpn;
  wire [CORES*CTX_W-1:0] rp_ctx;
  wire [CORES-1:0] rp_dead;

  // Lookup of a following miss-queue entry, shown in place of its core's
  // port ahead of the replays
  wire [MQ_W-1:0] fq_mq;
  wire [MQ_ENTRIES-1:0] fq_mq_sel;
  wire [ACC_W-1:0] fq_acc;
  wire fq_tx;
  wire [VPN_W-1:0] fq_vpn;
  wire [CTX_W-1:0] fq_ctx;
  wire fq_dead;
  wire [CORES-1:0] fq_sel;

  // Per-core request view
  wire [CORES-1:0] l2_req_valid;
  wire [CORES*MISS_ID_W-1:0] l2_req_id;
  wire [CORES*ACC_W-1:0] l2_req_acc;
  wire [CORES-1:0] l2_req_tx;
  wire [CORES*VPN_W-1:0] l2_req_vpn;
  wire [CORES*CTX_W-1:0] l2_req_ctx;
  wire [CORES-1:0] l2_req_virt;
  wire [CORES*VMID_W-1:0] l2_req_vmid;
  wire [CORES*ASID_W-1:0] l2_req_asid;
  wire [CORES-1:0] l2_req_s1en;
  wire [CORES*BANK_W-1:0] l2_req_bank;

  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_req
      localparam CTX_LSB = core * CTX_W;
      wire follower = fq_sel[core];
      wire replay = rp_sel[core];
      wire [CTX_W-1:0] ctx = follower ? fq_ctx :
          (replay ? rp_ctx[CTX_LSB+:CTX_W] : l1_req_ctx_i[CTX_LSB+:CTX_W]);
      wire [VPN_W-1:0] vpn = follower ? fq_vpn :
          (replay ? rp_vpn[core*VPN_W+:VPN_W] : l1_req_vpn_i[core*VPN_W+:VPN_W]);
      wire virt = ctx[CTX_VIRT];
      wire [VMID_W-1:0] vmid = ctx[CTX_HGATP_LSB+ATP_VMID_LSB+:VMID_W];
      wire [ASID_W-1:0] asid = ctx[CTX_SATP_LSB+ATP_ASID_LSB+:ASID_W];
      wire [ASID_W-1:0] vasid = ctx[CTX_VSATP_LSB+ATP_ASID_LSB+:ASID_W];
      wire [ATP_MODE_W-1:0] vmode = ctx[CTX_VSATP_LSB+ATP_MODE_LSB+:ATP_MODE_W];

      assign l2_req_valid[core] = follower || replay || l1_req_valid_i[core];
      assign l2_req_id[core*MISS_ID_W+:MISS_ID_W] = replay ?
          rp_id[core*MISS_ID_W+:MISS_ID_W] : l1_req_id_i[core*MISS_ID_W+:MISS_ID_W];
      assign l2_req_acc[core*ACC_W+:ACC_W] = follower ? fq_acc :
          (replay ? rp_acc[core*ACC_W+:ACC_W] : l1_req_acc_i[core*ACC_W+:ACC_W]);
      assign l2_req_tx[core] = follower ? fq_tx : (replay ? rp_tx[core] : l1_req_tx_i[core]);
      assign l2_req_vpn[core*VPN_W+:VPN_W] = vpn;
      assign l2_req_ctx[CTX_LSB+:CTX_W] = ctx;
      assign l2_req_virt[core] = virt;
      assign l2_req_vmid[core*VMID_W+:VMID_W] = virt ? vmid : {VMID_W{1'b0}};
      assign l2_req_asid[core*ASID_W+:ASID_W] = virt ? vasid : asid;
      assign l2_req_s1en[core] = !virt || (vmode != ATP_BARE);
      assign l2_req_bank[core*BANK_W+:BANK_W] = vpn[BANK_W-1:0];
    end
  endgenerate

  // Context numbers of every core's request, resolved a cycle ahead of the
  // bank arbitration. We register each core's key every cycle, search the
  // table with it in the next, and keep the result with the key it belongs
  // to. The L1 shows the context of its newest lookups while it has no
  // request, so a miss normally finds its number ready. A request whose key
  // differs waits while its own key is searched, and a result that a change
  // of the table reaches is dropped until the next search.
  wire [CORES-1:0] ct_hit_a;
  wire [CORES*CTXN_W-1:0] ct_num_a;
  wire [CORES-1:0] ct_hit_g;
  wire [CORES*CTXN_W-1:0] ct_num_g;
  wire [CORES-1:0] ct_stale;

  reg [CORES-1:0] rk_valid_q;
  reg [CORES-1:0] rk_virt_q;
  reg [CORES*VMID_W-1:0] rk_vmid_q;
  reg [CORES*ASID_W-1:0] rk_asid_q;
  reg [CORES-1:0] cn_ok_q;
  reg [CORES-1:0] cn_virt_q;
  reg [CORES*VMID_W-1:0] cn_vmid_q;
  reg [CORES*ASID_W-1:0] cn_asid_q;
  reg [CORES-1:0] cn_hit_a_q;
  reg [CORES*CTXN_W-1:0] cn_num_a_q;
  reg [CORES-1:0] cn_hit_g_q;
  reg [CORES*CTXN_W-1:0] cn_num_g_q;
  reg [CORES-1:0] cn_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_valid_q <= {CORES{1'b0}};
      cn_ok_q <= {CORES{1'b0}};
    end else begin
      rk_valid_q <= l2_req_valid;
      cn_ok_q <= ~ct_stale;
    end
  end

  always @(posedge clk) begin
    rk_virt_q <= l2_req_virt;
    rk_vmid_q <= l2_req_vmid;
    rk_asid_q <= l2_req_asid;
    cn_virt_q <= rk_virt_q;
    cn_vmid_q <= rk_vmid_q;
    cn_asid_q <= rk_asid_q;
    cn_hit_a_q <= ct_hit_a;
    cn_num_a_q <= ct_num_a;
    cn_hit_g_q <= ct_hit_g;
    cn_num_g_q <= ct_num_g;
  end

  // The key of each source is compared apart and the view's select picks
  // last, because a following entry's select comes late from the miss queue
  function key_same;
    input [CTX_W-1:0] ctx;
    input key_virt;
    input [VMID_W-1:0] key_vmid;
    input [ASID_W-1:0] key_asid;
    begin
      key_same = (ctx[CTX_VIRT] == key_virt)
          && ((ctx[CTX_VIRT] ? ctx[CTX_HGATP_LSB+ATP_VMID_LSB+:VMID_W] : {VMID_W{1'b0}}) == key_vmid)
          && ((ctx[CTX_VIRT] ? ctx[CTX_VSATP_LSB+ATP_ASID_LSB+:ASID_W]
          : ctx[CTX_SATP_LSB+ATP_ASID_LSB+:ASID_W]) == key_asid);
    end
  endfunction

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      if (fq_sel[c]) begin
        cn_ready[c] = key_same(fq_ctx, cn_virt_q[c], cn_vmid_q[c*VMID_W+:VMID_W],
                               cn_asid_q[c*ASID_W+:ASID_W]);
      end else if (rp_sel[c]) begin
        cn_ready[c] = key_same(rp_ctx[c*CTX_W+:CTX_W], cn_virt_q[c],
                               cn_vmid_q[c*VMID_W+:VMID_W], cn_asid_q[c*ASID_W+:ASID_W]);
      end else begin
        cn_ready[c] = key_same(l1_req_ctx_i[c*CTX_W+:CTX_W], cn_virt_q[c],
                               cn_vmid_q[c*VMID_W+:VMID_W], cn_asid_q[c*ASID_W+:ASID_W]);
      end
      cn_ready[c] = cn_ready[c] && cn_ok_q[c];
    end
  end

  // Lookups need no miss-queue room, so only a collision hold keeps a core out
  reg [CORES-1:0] l2_hold_q;
  reg [CORES-1:0] l2_eligible;
  reg l2_run_q;

  // Run flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_run_q <= 1'b0;
    end else begin
      l2_run_q <= 1'b1;
    end
  end

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      l2_eligible[c] = l2_run_q && l2_req_valid[c] && !l2_hold_q[c] && cn_ready[c];
    end
  end

  // Bank arbitration
  wire [LANES-1:0] fl_block;
  wire [CORES-1:0] l2_gnt[0:LANES-1];
  reg [CORES-1:0] l2_accept;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_arb
      reg [CORES-1:0] req;
      integer k;

      always @(*) begin
        for (k = 0; k < CORES; k = k + 1) begin
          req[k] = l2_eligible[k] && (l2_req_bank[k*BANK_W+:BANK_W] == lane) && !fl_block[lane];
        end
      end

      skh_rr_arb #(
          .N(CORES)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req_i(req),
          .advance_i(1'b1),
          .gnt_o(l2_gnt[lane])
      );
    end
  endgenerate

  always @(*) begin
    l2_accept = {CORES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      l2_accept = l2_accept | l2_gnt[l];
    end
  end

  assign l1_req_ready_o = l2_accept & ~rp_sel & ~fq_sel;
  wire fq_issue = |(l2_accept & fq_sel);

  // Stale mark of every core's request, set below
  wire [CORES-1:0] req_stale;

  // Granted request per lane. A lane grants at most one core, so we OR the
  // granted fields rather than build a priority chain.
  reg [LANES-1:0] s0_valid;
  reg [LANES*CORE_W-1:0] s0_core;
  reg [LANES*MISS_ID_W-1:0] s0_id;
  reg [LANES*ACC_W-1:0] s0_acc;
  reg [LANES-1:0] s0_tx;
  reg [LANES*VPN_W-1:0] s0_vpn;
  reg [LANES*CTX_W-1:0] s0_ctx;
  reg [LANES-1:0] s0_virt;
  reg [LANES*VMID_W-1:0] s0_vmid;
  reg [LANES*ASID_W-1:0] s0_asid;
  reg [LANES-1:0] s0_s1en;
  reg [LANES-1:0] s0_replay;
  reg [LANES-1:0] s0_dead;
  reg [LANES-1:0] s0_stale;
  reg [LANES-1:0] s0_follow;
  reg [LANES-1:0] s0_hit_a;
  reg [LANES*CTXN_W-1:0] s0_num_a;
  reg [LANES-1:0] s0_hit_g;
  reg [LANES*CTXN_W-1:0] s0_num_g;

  always @(*) begin
    s0_valid = {LANES{1'b0}};
    s0_core = {LANES * CORE_W{1'b0}};
    s0_id = {LANES * MISS_ID_W{1'b0}};
    s0_acc = {LANES * ACC_W{1'b0}};
    s0_tx = {LANES{1'b0}};
    s0_vpn = {LANES * VPN_W{1'b0}};
    s0_ctx = {LANES * CTX_W{1'b0}};
    s0_virt = {LANES{1'b0}};
    s0_vmid = {LANES * VMID_W{1'b0}};
    s0_asid = {LANES * ASID_W{1'b0}};
    s0_s1en = {LANES{1'b0}};
    s0_replay = {LANES{1'b0}};
    s0_dead = {LANES{1'b0}};
    s0_stale = {LANES{1'b0}};
    s0_follow = {LANES{1'b0}};
    s0_hit_a = {LANES{1'b0}};
    s0_num_a = {LANES * CTXN_W{1'b0}};
    s0_hit_g = {LANES{1'b0}};
    s0_num_g = {LANES * CTXN_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        if (l2_gnt[l][c]) begin
          s0_valid[l] = 1'b1;
          s0_core[l*CORE_W+:CORE_W] = s0_core[l*CORE_W+:CORE_W] | c[CORE_W-1:0];
          s0_id[l*MISS_ID_W+:MISS_ID_W] = s0_id[l*MISS_ID_W+:MISS_ID_W] |
              l2_req_id[c*MISS_ID_W+:MISS_ID_W];
          s0_acc[l*ACC_W+:ACC_W] = s0_acc[l*ACC_W+:ACC_W] | l2_req_acc[c*ACC_W+:ACC_W];
          s0_tx[l] = s0_tx[l] | l2_req_tx[c];
          s0_vpn[l*VPN_W+:VPN_W] = s0_vpn[l*VPN_W+:VPN_W] | l2_req_vpn[c*VPN_W+:VPN_W];
          s0_ctx[l*CTX_W+:CTX_W] = s0_ctx[l*CTX_W+:CTX_W] | l2_req_ctx[c*CTX_W+:CTX_W];
          s0_virt[l] = s0_virt[l] | l2_req_virt[c];
          s0_vmid[l*VMID_W+:VMID_W] = s0_vmid[l*VMID_W+:VMID_W] | l2_req_vmid[c*VMID_W+:VMID_W];
          s0_asid[l*ASID_W+:ASID_W] = s0_asid[l*ASID_W+:ASID_W] | l2_req_asid[c*ASID_W+:ASID_W];
          s0_s1en[l] = s0_s1en[l] | l2_req_s1en[c];
          s0_replay[l] = s0_replay[l] | (rp_sel[c] && !fq_sel[c]);
          s0_dead[l] = s0_dead[l] | (fq_sel[c] ? fq_dead : (rp_sel[c] && rp_dead[c]));
          s0_stale[l] = s0_stale[l] | req_stale[c];
          s0_follow[l] = s0_follow[l] | fq_sel[c];
          s0_hit_a[l] = s0_hit_a[l] | cn_hit_a_q[c];
          s0_num_a[l*CTXN_W+:CTXN_W] = s0_num_a[l*CTXN_W+:CTXN_W] | cn_num_a_q[c*CTXN_W+:CTXN_W];
          s0_hit_g[l] = s0_hit_g[l] | cn_hit_g_q[c];
          s0_num_g[l*CTXN_W+:CTXN_W] = s0_num_g[l*CTXN_W+:CTXN_W] | cn_num_g_q[c*CTXN_W+:CTXN_W];
        end
      end
    end
  end

  // Shootdown pipeline
  wire [SDT_W-1:0] inv_type = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  wire inv_global = inv_valid_i && (inv_type == SDT_GLOBAL);
  wire inv_addr = (inv_type == SDT_ADDR_ASID) || (inv_type == SDT_ADDR);

  reg p1_valid_q;
  reg p1_addr_q;
  reg [SDC_W-1:0] p1_cmd_q;
  reg [SD_TAG_W-1:0] p1_tag_q;
  reg p2_valid_q;
  reg p2_addr_q;
  reg [VPN_W-1:0] p2_vpn_q;
  reg [SD_TAG_W-1:0] p2_tag_q;
  reg p3_valid_q;
  reg [SD_TAG_W-1:0] p3_tag_q;

  wire [VPN_W-1:0] p1_vpn = p1_cmd_q[SDC_ADDR_LSB+PAGE_OFS_W+:VPN_W];
  wire [NUMS-1:0] p1_scope;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= inv_valid_i;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always @(posedge clk) begin
    p1_addr_q  <= inv_addr;
    p1_cmd_q   <= inv_cmd_i;
    p1_tag_q   <= inv_tag_i;
    p2_addr_q  <= p1_addr_q;
    p2_vpn_q   <= p1_vpn;
    p2_tag_q   <= p1_tag_q;
    p3_tag_q   <= p2_tag_q;
  end

  assign inv_done_o = p3_valid_q;
  assign inv_done_tag_o = p3_tag_q;

  // Each core's request is matched against this cycle's command and the last
  // one ahead of the grant, which comes late, and the lane takes the result
  // of the core it grants.
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_req_stale
      wire match_now;
      wire match_p1;
      wire [VPN_W-REGION_LSB-1:0] region = l2_req_vpn[core*VPN_W+REGION_LSB+:VPN_W-REGION_LSB];

      skh_l2tlb_sdmatch u_match_now (
          .cmd_i(inv_cmd_i),
          .virt_i(l2_req_virt[core]),
          .vmid_i(l2_req_vmid[core*VMID_W+:VMID_W]),
          .asid_i(l2_req_asid[core*ASID_W+:ASID_W]),
          .region_i(region),
          .match_o(match_now)
      );

      skh_l2tlb_sdmatch u_match_p1 (
          .cmd_i(p1_cmd_q),
          .virt_i(l2_req_virt[core]),
          .vmid_i(l2_req_vmid[core*VMID_W+:VMID_W]),
          .asid_i(l2_req_asid[core*ASID_W+:ASID_W]),
          .region_i(region),
          .match_o(match_p1)
      );

      assign req_stale[core] = (inv_valid_i && match_now) || (p1_valid_q && match_p1);
    end
  endgenerate

  wire [LANES-1:0] pr_rd;
  wire [LANES-1:0] pr_cmp;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_probe
      assign pr_rd[lane]  = p1_valid_q && p1_addr_q && (p1_vpn[BANK_W-1:0] == lane);
      assign pr_cmp[lane] = p2_valid_q && p2_addr_q && (p2_vpn_q[BANK_W-1:0] == lane);
    end
  endgenerate

  // Context table
  wire fl_ct_valid;
  wire [CTXT_ENTRIES-1:0] fl_ct_allowed;
  wire fl_ct_ok;
  wire [CTXN_W-1:0] fl_ct_num;
  wire [NUMS-1:0] ct_live;
  wire scrub_valid;
  wire [CTXN_W-1:0] scrub_num;
  wire [L1E_W-1:0] fl_entry;
  wire [GPPN_W-1:0] fl_gppn;
  wire [CTXN_W-1:0] fl_num;

  skh_l2tlb_ctxtab #(
      .PORTS(CORES)
  ) u_ctxtab (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid_i(rk_valid_q),
      .lk_virt_i(rk_virt_q),
      .lk_vmid_i(rk_vmid_q),
      .lk_asid_i(rk_asid_q),
      .lk_hit_a_o(ct_hit_a),
      .lk_num_a_o(ct_num_a),
      .lk_hit_g_o(ct_hit_g),
      .lk_num_g_o(ct_num_g),
      .lk_stale_o(ct_stale),
      .fl_valid_i(fl_ct_valid),
      .fl_virt_i(fl_entry[L1E_VIRT]),
      .fl_vmid_i(fl_entry[L1E_VMID_LSB+:VMID_W]),
      .fl_asid_i(fl_entry[L1E_ASID_LSB+:ASID_W]),
      .fl_global_i(fl_entry[L1E_GLOBAL]),
      .fl_allowed_i(fl_ct_allowed),
      .fl_ok_o(fl_ct_ok),
      .fl_num_o(fl_ct_num),
      .inv_valid_i(inv_valid_i),
      .inv_cmd_i(inv_cmd_i),
      .scope_o(p1_scope),
      .live_o(ct_live),
      .scrub_valid_o(scrub_valid),
      .scrub_num_o(scrub_num)
  );

  // Walk results wait in a two-entry queue, so the walker's choice of result
  // and the miss-queue updates that it causes fall in different cycles
  localparam DONE_W = MQ_W + L1E_W + FLT_W + GPA_W + 4 + ADF_W + GPA_W;

  wire dq_ready;
  wire dq_valid;
  wire dq_take;
  wire [DONE_W-1:0] dq_data;
  wire [MQ_W-1:0] dq_mq;
  wire [L1E_W-1:0] dq_entry;
  wire [FLT_W-1:0] dq_fault;
  wire [GPA_W-1:0] dq_gpa;
  wire dq_gpa_imp;
  wire dq_fill;
  wire dq_deferred;
  wire dq_aborted;
  wire [ADF_W-1:0] dq_ad_fault;
  wire [GPA_W-1:0] dq_ad_gpa;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] dq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  skh_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(2)
  ) u_done_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(walk_done_valid_i && l2_run_q),
      .in_ready_o(dq_ready),
      .in_data_i({
        walk_done_mq_i,
        walk_done_entry_i,
        walk_done_fault_i,
        walk_done_gpa_i,
        walk_done_gpa_imp_i,
        walk_done_fill_i,
        walk_done_deferred_i,
        walk_done_aborted_i,
        walk_done_ad_fault_i,
        walk_done_ad_gpa_i
      }),
      .out_valid_o(dq_valid),
      .out_ready_i(dq_take),
      .out_data_o(dq_data),
      .count_o(dq_count)
  );

  assign {
    dq_mq,
    dq_entry,
    dq_fault,
    dq_gpa,
    dq_gpa_imp,
    dq_fill,
    dq_deferred,
    dq_aborted,
    dq_ad_fault,
    dq_ad_gpa
  } = dq_data;
  assign walk_done_ready_o = l2_run_q && dq_ready;

  // Fill engine
  wire fl_busy;
  wire fl_start;
  wire [SET_W-1:0] fl_set;
  wire [L2_WAYS-1:0] fl_row_valid[0:LANES-1];
  wire [LANES-1:0] fl_rd;
  wire [LANES-1:0] fl_wr;
  wire fl_ok;
  wire [WAY_IDX_W-1:0] fl_way;
  wire fl_sp_valid;
  wire fl_sp_ok;
  wire [GROUPS-1:0] fl_sp_mask;
  wire [PART_W-1:0] dn_part;

  skh_l2tlb_fill #(
      .SETS(SETS)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .start_i(fl_start),
      .entry_i(dq_entry),
      .gppn_i(dq_gpa[GPA_W-1:PAGE_OFS_W]),
      .part_i(dn_part),
      .cfg_i(cfg_i),
      .busy_o(fl_busy),
      .ct_valid_o(fl_ct_valid),
      .ct_allowed_o(fl_ct_allowed),
      .ct_ok_i(fl_ct_ok),
      .ct_num_i(fl_ct_num),
      .live_i(ct_live),
      .inv_valid_i(inv_valid_i),
      .inv_cmd_i(inv_cmd_i),
      .pr_rd_i(pr_rd),
      .block_o(fl_block),
      .bk_set_o(fl_set),
      .bk_row_valid_i(fl_row_valid[fl_entry[L1E_VPN_LSB+:BANK_W]]),
      .bk_rd_o(fl_rd),
      .bk_wr_o(fl_wr),
      .bk_ok_o(fl_ok),
      .bk_way_o(fl_way),
      .sp_valid_o(fl_sp_valid),
      .sp_ok_o(fl_sp_ok),
      .sp_group_mask_o(fl_sp_mask),
      .fl_entry_o(fl_entry),
      .fl_gppn_o(fl_gppn),
      .fl_num_o(fl_num)
  );

  // Superpage array
  wire [LANES-1:0] sp_lk_valid;
  wire [LANES*VPN_W-1:0] sp_lk_vpn;
  wire [LANES-1:0] sp_lk_hit_a;
  wire [LANES*CTXN_W-1:0] sp_lk_num_a;
  wire [LANES-1:0] sp_lk_hit_g;
  wire [LANES*CTXN_W-1:0] sp_lk_num_g;
  wire [LANES-1:0] sp_lk_s1en;
  wire [LANES-1:0] sp_rs_hit;
  wire [LANES*L1E_W-1:0] sp_rs_entry;
  wire [LANES*GPPN_W-1:0] sp_rs_gppn;

  skh_l2tlb_sparray u_sparray (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid_i(sp_lk_valid),
      .lk_vpn_i(sp_lk_vpn),
      .lk_hit_a_i(sp_lk_hit_a),
      .lk_num_a_i(sp_lk_num_a),
      .lk_hit_g_i(sp_lk_hit_g),
      .lk_num_g_i(sp_lk_num_g),
      .lk_s1en_i(sp_lk_s1en),
      .rs_hit_o(sp_rs_hit),
      .rs_entry_o(sp_rs_entry),
      .rs_gppn_o(sp_rs_gppn),
      .pr_valid_i(p1_valid_q && p1_addr_q),
      .pr_vpn_i(p1_vpn),
      .pr_scope_i(p1_scope),
      .fl_valid_i(fl_sp_valid),
      .fl_ok_i(fl_sp_ok),
      .fl_entry_i(fl_entry),
      .fl_gppn_i(fl_gppn),
      .fl_num_i(fl_num),
      .fl_group_mask_i(fl_sp_mask),
      .scrub_valid_i(scrub_valid),
      .scrub_num_i(scrub_num),
      .global_clr_i(inv_global)
  );

  // Banks
  wire [LANES-1:0] s4_valid;
  wire [LANES*CORE_W-1:0] s4_core;
  wire [LANES*MISS_ID_W-1:0] s4_id;
  wire [LANES*ACC_W-1:0] s4_acc;
  wire [LANES-1:0] s4_tx;
  wire [LANES*VPN_W-1:0] s4_vpn;
  wire [LANES*CTX_W-1:0] s4_ctx;
  wire [LANES-1:0] s4_replay;
  wire [LANES-1:0] s4_hit;
  wire [LANES-1:0] s4_dead;
  wire [LANES*L1E_W-1:0] s4_entry;
  wire [LANES*GPA_W-1:0] s4_gpa;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
      skh_l2tlb_bank #(
          .CORES(CORES),
          .SETS (SETS)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .s0_valid_i(s0_valid[lane]),
          .s0_core_i(s0_core[lane*CORE_W+:CORE_W]),
          .s0_id_i(s0_id[lane*MISS_ID_W+:MISS_ID_W]),
          .s0_acc_i(s0_acc[lane*ACC_W+:ACC_W]),
          .s0_tx_i(s0_tx[lane]),
          .s0_vpn_i(s0_vpn[lane*VPN_W+:VPN_W]),
          .s0_ctx_i(s0_ctx[lane*CTX_W+:CTX_W]),
          .s0_virt_i(s0_virt[lane]),
          .s0_vmid_i(s0_vmid[lane*VMID_W+:VMID_W]),
          .s0_asid_i(s0_asid[lane*ASID_W+:ASID_W]),
          .s0_s1en_i(s0_s1en[lane]),
          .s0_hit_a_i(s0_hit_a[lane]),
          .s0_num_a_i(s0_num_a[lane*CTXN_W+:CTXN_W]),
          .s0_hit_g_i(s0_hit_g[lane]),
          .s0_num_g_i(s0_num_g[lane*CTXN_W+:CTXN_W]),
          .s0_replay_i(s0_replay[lane]),
          .s0_dead_i(s0_dead[lane]),
          .sp_valid_o(sp_lk_valid[lane]),
          .sp_vpn_o(sp_lk_vpn[lane*VPN_W+:VPN_W]),
          .sp_hit_a_o(sp_lk_hit_a[lane]),
          .sp_num_a_o(sp_lk_num_a[lane*CTXN_W+:CTXN_W]),
          .sp_hit_g_o(sp_lk_hit_g[lane]),
          .sp_num_g_o(sp_lk_num_g[lane*CTXN_W+:CTXN_W]),
          .sp_s1en_o(sp_lk_s1en[lane]),
          .sp_hit_i(sp_rs_hit[lane]),
          .sp_entry_i(sp_rs_entry[lane*L1E_W+:L1E_W]),
          .sp_gppn_i(sp_rs_gppn[lane*GPPN_W+:GPPN_W]),
          .inv_valid_i(inv_valid_i),
          .inv_cmd_i(inv_cmd_i),
          .s0_stale_i(s0_stale[lane]),
          .pr_rd_i(pr_rd[lane]),
          .pr_cmp_i(pr_cmp[lane]),
          .pr_rd_set_i(p1_vpn[BANK_W+:SET_W]),
          .pr_cmp_page_i(p2_vpn_q[VPN_W-1:BANK_W]),
          .pr_scope_i(p1_scope),
          .global_clr_i(inv_global),
          .tx_abort_i(tx_abort_i),
          .fl_set_i(fl_set),
          .fl_row_valid_o(fl_row_valid[lane]),
          .fl_rd_i(fl_rd[lane]),
          .fl_wr_i(fl_wr[lane]),
          .fl_ok_i(fl_ok),
          .fl_way_i(fl_way),
          .fl_entry_i(fl_entry),
          .fl_gppn_i(fl_gppn),
          .fl_num_i(fl_num),
          .scrub_valid_i(scrub_valid),
          .scrub_num_i(scrub_num),
          .s4_valid_o(s4_valid[lane]),
          .s4_core_o(s4_core[lane*CORE_W+:CORE_W]),
          .s4_id_o(s4_id[lane*MISS_ID_W+:MISS_ID_W]),
          .s4_acc_o(s4_acc[lane*ACC_W+:ACC_W]),
          .s4_tx_o(s4_tx[lane]),
          .s4_vpn_o(s4_vpn[lane*VPN_W+:VPN_W]),
          .s4_ctx_o(s4_ctx[lane*CTX_W+:CTX_W]),
          .s4_replay_o(s4_replay[lane]),
          .s4_hit_o(s4_hit[lane]),
          .s4_dead_o(s4_dead[lane]),
          .s4_entry_o(s4_entry[lane*L1E_W+:L1E_W]),
          .s4_gpa_o(s4_gpa[lane*GPA_W+:GPA_W])
      );
    end
  endgenerate

  // Lanes carrying a following entry's lookup, four stages behind s0
  reg [LANES-1:0] s1_follow_q;
  reg [LANES-1:0] s2_follow_q;
  reg [LANES-1:0] s3_follow_q;
  reg [LANES-1:0] s4_follow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_follow_q <= {LANES{1'b0}};
      s2_follow_q <= {LANES{1'b0}};
      s3_follow_q <= {LANES{1'b0}};
      s4_follow_q <= {LANES{1'b0}};
    end else begin
      s1_follow_q <= s0_follow;
      s2_follow_q <= s1_follow_q;
      s3_follow_q <= s2_follow_q;
      s4_follow_q <= s3_follow_q;
    end
  end

  wire [LANES-1:0] s4_lane = s4_valid & ~s4_follow_q;
  wire [LANES-1:0] s4_fq = s4_valid & s4_follow_q;

  // Miss queue
  wire [LANES-1:0] s4_answer = s4_lane & (s4_hit | s4_dead);
  wire [LANES-1:0] s4_miss = s4_lane & ~s4_hit & ~s4_dead;

  // Lane misses in their second miss-queue cycle, and replays leaving the
  // lanes. A replay counts as in flight until its miss has been taken.
  reg [LANES-1:0] s5_miss_q;
  reg [LANES-1:0] s5_back_q;
  reg [LANES*CORE_W-1:0] s5_core_q;
  reg [LANES*MISS_ID_W-1:0] s5_id_q;
  reg [LANES*ACC_W-1:0] s5_acc_q;
  reg [LANES-1:0] s5_tx_q;
  reg [LANES*VPN_W-1:0] s5_vpn_q;
  reg [LANES*CTX_W-1:0] s5_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_miss_q <= {LANES{1'b0}};
      s5_back_q <= {LANES{1'b0}};
    end else begin
      s5_miss_q <= s4_miss;
      s5_back_q <= s4_lane & s4_replay;
    end
  end

  always @(posedge clk) begin
    s5_core_q <= s4_core;
    s5_id_q <= s4_id;
    s5_acc_q <= s4_acc;
    s5_tx_q <= s4_tx;
    s5_vpn_q <= s4_vpn;
    s5_ctx_q <= s4_ctx;
  end
  wire [CORES-1:0] dn_cores;
  wire dn_accept;
  wire dn_answer;
  wire [LANES-1:0] mq_park;
  wire [CORES*CNT_W-1:0] mq_count;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] mq_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CORES*MISS_IDS-1:0] dn_req;
  wire dn_dead;
  wire dn_fill;

  // A following entry's hit (or dead lookup) waits in a register and takes
  // the done path ahead of walk results. A miss or stale lookup sends the
  // entry back to waiting straight from s4.
  wire fq_back = |(s4_fq & ~s4_hit & ~s4_dead);
  wire fq_hit = |(s4_fq & (s4_hit | s4_dead));
  reg [L1E_W-1:0] fq_lane_entry;
  reg [GPA_W-1:0] fq_lane_gpa;

  always @(*) begin
    fq_lane_entry = {L1E_W{1'b0}};
    fq_lane_gpa   = {GPA_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (s4_fq[l]) begin
        fq_lane_entry = s4_entry[l*L1E_W+:L1E_W];
        fq_lane_gpa   = s4_gpa[l*GPA_W+:GPA_W];
      end
    end
  end

  reg fr_valid_q;
  reg [L1E_W-1:0] fr_entry_q;
  reg [GPA_W-1:0] fr_gpa_q;
  wire fr_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid_q <= 1'b0;
    end else if (fq_hit) begin
      fr_valid_q <= 1'b1;
    end else if (fr_take) begin
      fr_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fq_hit) begin
      fr_entry_q <= fq_lane_entry;
      fr_gpa_q   <= fq_lane_gpa;
    end
  end

  // Done path source
  wire dn_pending = fr_valid_q || dq_valid;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MQ_W-1:0] dn_mq = fr_valid_q ? fq_mq : dq_mq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire dn_fill_in = !fr_valid_q && dq_fill;
  wire dn_deferred = !fr_valid_q && dq_deferred;
  wire dn_aborted = !fr_valid_q && dq_aborted;
  wire [L1E_W-1:0] dn_entry = fr_valid_q ? fr_entry_q : dq_entry;
  wire [FLT_W-1:0] dn_fault = fr_valid_q ? FLT_NONE : dq_fault;
  wire [GPA_W-1:0] dn_gpa = fr_valid_q ? fr_gpa_q : dq_gpa;
  wire dn_gpa_imp = !fr_valid_q && dq_gpa_imp;
  wire [ADF_W-1:0] dn_ad_fault = fr_valid_q ? ADF_NONE : dq_ad_fault;

  // Head of the done path as a registered one-hot vector, so the miss queue
  // does not decode dn_mq behind the fr_valid_q mux. The done queue's first
  // two numbers are kept beside it in the same form. A lookup's hit takes the
  // shown number, which holds while its entry probes, and so until the hit
  // has been taken.
  reg [MQ_ENTRIES-1:0] dq_sel_q;
  reg [MQ_ENTRIES-1:0] dq_second_q;
  reg [MQ_ENTRIES-1:0] dn_sel_q;
  reg [MQ_ENTRIES-1:0] done_in_sel;
  reg [MQ_ENTRIES-1:0] dq_sel_next;
  reg [MQ_ENTRIES-1:0] dq_second_next;
  wire dq_push = walk_done_valid_i && l2_run_q && dq_ready;
  wire fr_next = fq_hit || (fr_valid_q && !fr_take);

  always @(*) begin
    for (e = 0; e < MQ_ENTRIES; e = e + 1) begin
      done_in_sel[e] = (walk_done_mq_i == e[MQ_W-1:0]);
    end
    dq_sel_next = dq_sel_q;
    dq_second_next = dq_second_q;
    if (dq_take) begin
      dq_sel_next = (|dq_second_q) ? dq_second_q : ({MQ_ENTRIES{dq_push}} & done_in_sel);
      dq_second_next = {MQ_ENTRIES{1'b0}};
    end else if (dq_push) begin
      if (|dq_sel_q) begin
        dq_second_next = done_in_sel;
      end else begin
        dq_sel_next = done_in_sel;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_sel_q <= {MQ_ENTRIES{1'b0}};
      dq_second_q <= {MQ_ENTRIES{1'b0}};
      dn_sel_q <= {MQ_ENTRIES{1'b0}};
    end else begin
      dq_sel_q <= dq_sel_next;
      dq_second_q <= dq_second_next;
      dn_sel_q <= fr_next ? fq_mq_sel : dq_sel_next;
    end
  end

  skh_l2tlb_mq #(
      .CORES(CORES)
  ) u_mq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_i(cfg_i),
      .cmp_valid_i(s4_miss),
      .cmp_replay_i(s4_replay),
      .cmp_core_i(s4_core),
      .cmp_id_i(s4_id),
      .cmp_acc_i(s4_acc),
      .cmp_tx_i(s4_tx),
      .cmp_vpn_i(s4_vpn),
      .cmp_ctx_i(s4_ctx),
      .al_vpn_i(s5_vpn_q),
      .al_ctx_i(s5_ctx_q),
      .al_merged_o(mq_merged),
      .al_park_o(mq_park),
      .order_hold_i(rp_hold),
      .tok_holder_i(tok_holder_i),
      .count_o(mq_count),
      .mq_wait_o(mq_wait_o),
      .mq_core_o(mq_core_o),
      .mq_part_o(mq_part_o),
      .walk_start_valid_i(walk_start_valid_i),
      .walk_start_mq_i(walk_start_mq_i),
      .mq_rd_vpn_o(mq_rd_vpn_o),
      .mq_rd_ctx_o(mq_rd_ctx_o),
      .mq_rd_accmask_o(mq_rd_accmask_o),
      .mq_rd_tx_o(mq_rd_tx_o),
      .mq_rd_dead_o(mq_rd_dead_o),
      .mq_rd_core_o(mq_rd_core_o),
      .walk_requeue_i(walk_requeue_i),
      .offer_valid_i(walk_done_valid_i),
      .offer_mq_i(walk_done_mq_i),
      .dn_sel_i(dn_sel_q),
      .dn_valid_i(dn_accept),
      .dn_fill_i(dn_fill_in),
      .dn_deferred_i(dn_deferred),
      .dn_aborted_i(dn_aborted),
      .dn_cores_o(dn_cores),
      .dn_answer_o(dn_answer),
      .dn_req_o(dn_req),
      .dn_dead_o(dn_dead),
      .dn_fill_o(dn_fill),
      .dn_part_o(dn_part),
      .inv_valid_i(inv_valid_i),
      .inv_cmd_i(inv_cmd_i),
      .tx_abort_i(tx_abort_i),
      .fill_idle_i(!fl_busy),
      .fq_cores_o(fq_sel),
      .fq_mq_o(fq_mq),
      .fq_sel_o(fq_mq_sel),
      .fq_acc_o(fq_acc),
      .fq_tx_o(fq_tx),
      .fq_vpn_o(fq_vpn),
      .fq_ctx_o(fq_ctx),
      .fq_dead_o(fq_dead),
      .fq_issue_i(fq_issue),
      .fq_back_i(fq_back)
  );

  // Replay of parked misses
  wire [CORES-1:0] rp_issue = l2_accept & rp_sel & ~fq_sel;

  skh_l2tlb_replay #(
      .CORES(CORES)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .lane_core_i(s5_core_q),
      .lane_miss_i(s5_miss_q),
      .park_valid_i(mq_park),
      .park_id_i(s5_id_q),
      .park_acc_i(s5_acc_q),
      .park_tx_i(s5_tx_q),
      .park_vpn_i(s5_vpn_q),
      .park_ctx_i(s5_ctx_q),
      .back_valid_i(s5_back_q),
      .count_i(mq_count),
      .tx_abort_i(tx_abort_i),
      .issue_i(rp_issue),
      .sel_o(rp_sel),
      .hold_o(rp_hold),
      .head_id_o(rp_id),
      .head_acc_o(rp_acc),
      .head_tx_o(rp_tx),
      .head_vpn_o(rp_vpn),
      .head_ctx_o(rp_ctx),
      .head_dead_o(rp_dead)
  );

  // A walk result waits while a lane answers one of its cores. We then hold
  // those cores off the lanes until it has gone, or a core that keeps hitting
  // could starve it.
  reg [CORES-1:0] lane_cores;

  always @(*) begin
    lane_cores = {CORES{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (s4_lane[l] && (s4_core[l*CORE_W+:CORE_W] == c[CORE_W-1:0])) begin
          lane_cores[c] = 1'b1;
        end
      end
    end
  end

  wire dn_collide = |(dn_cores & lane_cores);

  // A result that may fill waits while the fill engine is busy. We judge that
  // from the result's own flags, so a command in this cycle, which can only
  // make it stale, does not reach the accept.
  wire dn_may_fill = dn_fill_in && !dn_deferred && !dn_aborted;

  assign dn_accept = dn_pending && !dn_collide && !(fl_busy && dn_may_fill);
  assign fr_take   = fr_valid_q && dn_accept;
  assign dq_take   = !fr_valid_q && dn_accept;
  assign fl_start  = dn_accept && dn_fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_hold_q <= {CORES{1'b0}};
    end else begin
      l2_hold_q <= (dn_pending && dn_collide) ? dn_cores : {CORES{1'b0}};
    end
  end

  // Refills
  reg [CORES-1:0] rsp_valid;
  reg [CORES*MISS_IDS-1:0] rsp_ids;
  reg [CORES*L1E_W-1:0] rsp_entry;
  reg [CORES*FLT_W-1:0] rsp_fault;
  reg [CORES*GPA_W-1:0] rsp_gpa;
  reg [CORES-1:0] rsp_gpa_imp;
  reg [CORES-1:0] rsp_deferred;
  reg [CORES-1:0] rsp_aborted;
  reg [CORES*ADF_W-1:0] rsp_ad_fault;
  reg [CORES*GPA_W-1:0] rsp_ad_gpa;

  always @(*) begin
    for (c = 0; c < CORES; c = c + 1) begin
      rsp_valid[c] = dn_answer && dn_cores[c];
      rsp_ids[c*MISS_IDS+:MISS_IDS] = dn_req[c*MISS_IDS+:MISS_IDS];
      rsp_entry[c*L1E_W+:L1E_W] = dn_entry;
      rsp_fault[c*FLT_W+:FLT_W] = dn_fault;
      rsp_gpa[c*GPA_W+:GPA_W] = dn_gpa;
      rsp_gpa_imp[c] = dn_gpa_imp;
      rsp_deferred[c] = dn_deferred;
      rsp_aborted[c] = dn_aborted || dn_dead;
      rsp_ad_fault[c*ADF_W+:ADF_W] = (dn_answer && dn_cores[c]) ? dn_ad_fault : ADF_NONE;
      rsp_ad_gpa[c*GPA_W+:GPA_W] = dq_ad_gpa;
      for (l = 0; l < LANES; l = l + 1) begin
        // The wide payload follows the lane alone, because a walk result for
        // a core never goes out while a lane serves it. The lane's hit can
        // turn stale by a command of this cycle and only decides the valid.
        if (s4_lane[l] && (s4_core[l*CORE_W+:CORE_W] == c[CORE_W-1:0])) begin
          rsp_ids[c*MISS_IDS+:MISS_IDS] = {{(MISS_IDS - 1) {1'b0}}, 1'b1} << s4_id[l*MISS_ID_W+:MISS_ID_W];
          rsp_entry[c*L1E_W+:L1E_W] = s4_entry[l*L1E_W+:L1E_W];
          rsp_gpa[c*GPA_W+:GPA_W] = s4_gpa[l*GPA_W+:GPA_W];
        end
        if (s4_answer[l] && (s4_core[l*CORE_W+:CORE_W] == c[CORE_W-1:0])) begin
          rsp_valid[c] = 1'b1;
          rsp_fault[c*FLT_W+:FLT_W] = FLT_NONE;
          rsp_gpa_imp[c] = 1'b0;
          rsp_deferred[c] = 1'b0;
          rsp_aborted[c] = s4_dead[l];
          rsp_ad_fault[c*ADF_W+:ADF_W] = ADF_NONE;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_rsp_valid_o <= {CORES{1'b0}};
    end else begin
      l1_rsp_valid_o <= rsp_valid;
    end
  end

  always @(posedge clk) begin
    l1_rsp_ids_o <= rsp_ids;
    l1_rsp_entry_o <= rsp_entry;
    l1_rsp_fault_o <= rsp_fault;
    l1_rsp_gpa_o <= rsp_gpa;
    l1_rsp_gpa_imp_o <= rsp_gpa_imp;
    l1_rsp_deferred_o <= rsp_deferred;
    l1_rsp_aborted_o <= rsp_aborted;
    l1_rsp_ad_fault_o <= rsp_ad_fault;
    l1_rsp_ad_gpa_o <= rsp_ad_gpa;
  end

endmodule
