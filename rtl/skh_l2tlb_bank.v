// L2 TLB bank
// One bank holds 8 ways of 4 KiB entries in four RAMs of two ways a row, with
// the valid bit and context number of every way in flops, and runs the lookup
// lane that reads it. A lookup reads its set in S1, compares tags and picks
// its way in S2, takes the superpage result in S3 and leaves in S4. A fill
// reads the row and writes it back, because the RAM has no write mask.
module skh_l2tlb_bank #(
    parameter CORES = 8,
    parameter SETS  = 64
) (
    clk,
    rst_n,
    s0_valid_i,
    s0_core_i,
    s0_id_i,
    s0_acc_i,
    s0_tx_i,
    s0_vpn_i,
    s0_ctx_i,
    s0_virt_i,
    s0_vmid_i,
    s0_asid_i,
    s0_s1en_i,
    s0_hit_a_i,
    s0_num_a_i,
    s0_hit_g_i,
    s0_num_g_i,
    s0_replay_i,
    s0_dead_i,
    sp_valid_o,
    sp_vpn_o,
    sp_hit_a_o,
    sp_num_a_o,
    sp_hit_g_o,
    sp_num_g_o,
    sp_s1en_o,
    sp_hit_i,
    sp_entry_i,
    sp_gppn_i,
    inv_valid_i,
    inv_cmd_i,
    s0_stale_i,
    pr_rd_i,
    pr_cmp_i,
    pr_rd_set_i,
    pr_cmp_page_i,
    pr_scope_i,
    global_clr_i,
    tx_abort_i,
    fl_set_i,
    fl_row_valid_o,
    fl_rd_i,
    fl_wr_i,
    fl_ok_i,
    fl_way_i,
    fl_entry_i,
    fl_gppn_i,
    fl_num_i,
    scrub_valid_i,
    scrub_num_i,
    s4_valid_o,
    s4_core_o,
    s4_id_o,
    s4_acc_o,
    s4_tx_o,
    s4_vpn_o,
    s4_ctx_o,
    s4_replay_o,
    s4_hit_o,
    s4_dead_o,
    s4_entry_o,
    s4_gpa_o
);

  `include "skh_defs.vh"

  localparam REGION_LSB = 18;

  localparam SET_W = $clog2(SETS);
  localparam BANK_W = 2;
  localparam PAIRS = L2_WAYS / 2;
  localparam ROW_W = 256;
  localparam WAY_W = 128;
  localparam TAG_LEN = VPN_W - BANK_W - SET_W;
  localparam TAG_LSB = BANK_W + SET_W;
  localparam WAY_IDX_W = $clog2(L2_WAYS);
  localparam NUMS = 1 << CTXN_W;

  input wire clk;
  input wire rst_n;

  // Accepted lookup
  input wire s0_valid_i;
  input wire [CORE_W-1:0] s0_core_i;
  input wire [MISS_ID_W-1:0] s0_id_i;
  input wire [ACC_W-1:0] s0_acc_i;
  input wire s0_tx_i;
  input wire [VPN_W-1:0] s0_vpn_i;
  input wire [CTX_W-1:0] s0_ctx_i;
  input wire s0_virt_i;
  input wire [VMID_W-1:0] s0_vmid_i;
  input wire [ASID_W-1:0] s0_asid_i;
  input wire s0_s1en_i;
  input wire s0_hit_a_i;
  input wire [CTXN_W-1:0] s0_num_a_i;
  input wire s0_hit_g_i;
  input wire [CTXN_W-1:0] s0_num_g_i;
  input wire s0_replay_i;
  input wire s0_dead_i;

  // Superpage search key and result
  output wire sp_valid_o;
  output wire [VPN_W-1:0] sp_vpn_o;
  output wire sp_hit_a_o;
  output wire [CTXN_W-1:0] sp_num_a_o;
  output wire sp_hit_g_o;
  output wire [CTXN_W-1:0] sp_num_g_o;
  output wire sp_s1en_o;
  input wire sp_hit_i;
  input wire [L1E_W-1:0] sp_entry_i;
  input wire [GPPN_W-1:0] sp_gppn_i;

  // Shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire s0_stale_i;
  input wire pr_rd_i;
  input wire pr_cmp_i;
  input wire [SET_W-1:0] pr_rd_set_i;
  input wire [VPN_W-BANK_W-1:0] pr_cmp_page_i;
  input wire [NUMS-1:0] pr_scope_i;
  input wire global_clr_i;
  input wire [CORES-1:0] tx_abort_i;

  // Fill
  input wire [SET_W-1:0] fl_set_i;
  output wire [L2_WAYS-1:0] fl_row_valid_o;
  input wire fl_rd_i;
  input wire fl_wr_i;
  input wire fl_ok_i;
  input wire [WAY_IDX_W-1:0] fl_way_i;
  input wire [L1E_W-1:0] fl_entry_i;
  input wire [GPPN_W-1:0] fl_gppn_i;
  input wire [CTXN_W-1:0] fl_num_i;

  // Scrubber
  input wire scrub_valid_i;
  input wire [CTXN_W-1:0] scrub_num_i;

  // Lookup result
  output reg s4_valid_o;
  output reg [CORE_W-1:0] s4_core_o;
  output reg [MISS_ID_W-1:0] s4_id_o;
  output reg [ACC_W-1:0] s4_acc_o;
  output reg s4_tx_o;
  output reg [VPN_W-1:0] s4_vpn_o;
  output reg [CTX_W-1:0] s4_ctx_o;
  output reg s4_replay_o;
  output wire s4_hit_o;
  output wire s4_dead_o;
  output reg [L1E_W-1:0] s4_entry_o;
  output reg [GPA_W-1:0] s4_gpa_o;

  // RAM entry layout
  localparam EN_TAG_LSB = 0;
  localparam EN_TAG_W = 32;
  localparam EN_PPN_LSB = 32;
  localparam EN_GPPN_LSB = 68;
  localparam EN_VIRT = 106;
  localparam EN_GLOBAL = 107;
  localparam EN_S1EN = 108;
  localparam EN_S1PERM_LSB = 109;
  localparam EN_S1PERM_W = 6;
  localparam EN_GPERM_LSB = 115;
  localparam EN_GPERM_W = 5;

  integer w;
  genvar set;
  genvar pair;

  function [EN_TAG_W-1:0] tag_of;
    input [TAG_LEN-1:0] upper;
    begin
      tag_of = {EN_TAG_W{1'b0}};
      tag_of[TAG_LEN-1:0] = upper;
    end
  endfunction

  // Lane stages
  reg s1_valid_q, s2_valid_q, s3_valid_q;
  reg [CORE_W-1:0] s1_core_q, s2_core_q, s3_core_q;
  reg [MISS_ID_W-1:0] s1_id_q, s2_id_q, s3_id_q;
  reg [ACC_W-1:0] s1_acc_q, s2_acc_q, s3_acc_q;
  reg s1_tx_q, s2_tx_q, s3_tx_q;
  reg [VPN_W-1:0] s1_vpn_q, s2_vpn_q, s3_vpn_q;
  reg [CTX_W-1:0] s1_ctx_q, s2_ctx_q, s3_ctx_q;
  reg s1_virt_q, s2_virt_q, s3_virt_q, s4_virt_q;
  reg [VMID_W-1:0] s1_vmid_q, s2_vmid_q, s3_vmid_q, s4_vmid_q;
  reg [ASID_W-1:0] s1_asid_q, s2_asid_q, s3_asid_q, s4_asid_q;
  reg s1_s1en_q, s2_s1en_q;
  reg s1_hit_a_q, s2_hit_a_q;
  reg [CTXN_W-1:0] s1_num_a_q, s2_num_a_q;
  reg s1_hit_g_q, s2_hit_g_q;
  reg [CTXN_W-1:0] s1_num_g_q, s2_num_g_q;
  reg s1_stale_q, s2_stale_q, s3_stale_q, s4_stale_q;
  reg s1_dead_q, s2_dead_q, s3_dead_q, s4_dead_q;
  reg s1_replay_q, s2_replay_q, s3_replay_q;
  reg s4_hit_q;

  // Shootdown matches
  wire s1_match, s2_match, s3_match, s4_match;

  skh_l2tlb_sdmatch u_match_s1 (
      .cmd_i(inv_cmd_i),
      .virt_i(s1_virt_q),
      .vmid_i(s1_vmid_q),
      .asid_i(s1_asid_q),
      .region_i(s1_vpn_q[VPN_W-1:REGION_LSB]),
      .match_o(s1_match)
  );

  skh_l2tlb_sdmatch u_match_s2 (
      .cmd_i(inv_cmd_i),
      .virt_i(s2_virt_q),
      .vmid_i(s2_vmid_q),
      .asid_i(s2_asid_q),
      .region_i(s2_vpn_q[VPN_W-1:REGION_LSB]),
      .match_o(s2_match)
  );

  skh_l2tlb_sdmatch u_match_s3 (
      .cmd_i(inv_cmd_i),
      .virt_i(s3_virt_q),
      .vmid_i(s3_vmid_q),
      .asid_i(s3_asid_q),
      .region_i(s3_vpn_q[VPN_W-1:REGION_LSB]),
      .match_o(s3_match)
  );

  skh_l2tlb_sdmatch u_match_s4 (
      .cmd_i(inv_cmd_i),
      .virt_i(s4_virt_q),
      .vmid_i(s4_vmid_q),
      .asid_i(s4_asid_q),
      .region_i(s4_vpn_o[VPN_W-1:REGION_LSB]),
      .match_o(s4_match)
  );

  wire s1_stale = s1_stale_q || (inv_valid_i && s1_match);
  wire s2_stale = s2_stale_q || (inv_valid_i && s2_match);
  wire s3_stale = s3_stale_q || (inv_valid_i && s3_match);
  wire s4_stale = s4_stale_q || (inv_valid_i && s4_match);


  // Aborts by core number
  reg [MAX_CORES-1:0] abort_any;

  always @(*) begin
    abort_any = {MAX_CORES{1'b0}};
    abort_any[CORES-1:0] = tx_abort_i;
  end

  wire s0_dead = s0_dead_i || (s0_tx_i && abort_any[s0_core_i]);
  wire s1_dead = s1_dead_q || (s1_tx_q && abort_any[s1_core_q]);
  wire s2_dead = s2_dead_q || (s2_tx_q && abort_any[s2_core_q]);
  wire s3_dead = s3_dead_q || (s3_tx_q && abort_any[s3_core_q]);

  assign s4_dead_o = s4_dead_q || (s4_tx_o && abort_any[s4_core_o]);
  assign s4_hit_o  = s4_hit_q && !s4_stale;

  // RAM port. A probe wins over the lane, and the lane's lookup then leaves as
  // a miss. Fills never meet the lane, because arbitration holds the bank.
  wire s1_lost = pr_rd_i || fl_rd_i || fl_wr_i;
  wire fill_write = fl_wr_i && fl_ok_i && !pr_rd_i;
  wire ram_read = pr_rd_i || fl_rd_i || (s1_valid_q && !s1_lost);
  wire [SET_W-1:0] ram_addr = pr_rd_i ? pr_rd_set_i :
      ((fl_rd_i || fl_wr_i) ? fl_set_i : s1_vpn_q[BANK_W+:SET_W]);

  wire [ROW_W*PAIRS-1:0] ram_rdata;
  reg [WAY_W-1:0] fill_way;

  always @(*) begin
    fill_way = {WAY_W{1'b0}};
    fill_way[EN_TAG_LSB+:EN_TAG_W] = tag_of(fl_entry_i[L1E_VPN_LSB+VPN_W-1:L1E_VPN_LSB+TAG_LSB]);
    fill_way[EN_PPN_LSB+:PPN_W] = fl_entry_i[L1E_PPN_LSB+:PPN_W];
    fill_way[EN_GPPN_LSB+:GPPN_W] = fl_gppn_i;
    fill_way[EN_VIRT] = fl_entry_i[L1E_VIRT];
    fill_way[EN_GLOBAL] = fl_entry_i[L1E_GLOBAL];
    fill_way[EN_S1EN] = fl_entry_i[L1E_S1EN];
    fill_way[EN_S1PERM_LSB+:EN_S1PERM_W] = fl_entry_i[L1E_S1R+:EN_S1PERM_W];
    fill_way[EN_GPERM_LSB+:EN_GPERM_W] = fl_entry_i[L1E_GR+:EN_GPERM_W];
  end

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire write_pair = fill_write && (fl_way_i[WAY_IDX_W-1:1] == pair);
      wire [ROW_W-1:0] old_row = ram_rdata[pair*ROW_W+:ROW_W];
      wire [ROW_W-1:0] new_row = fl_way_i[0] ? {fill_way, old_row[WAY_W-1:0]} :
          {old_row[ROW_W-1:WAY_W], fill_way};

      skh_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk(clk),
          .ce_i(ram_read || write_pair),
          .we_i(write_pair),
          .addr_i(ram_addr),
          .wdata_i(new_row),
          .rdata_o(ram_rdata[pair*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // Valid bits and context numbers
  reg [L2_WAYS-1:0] valid_q[0:SETS-1];
  reg [CTXN_W-1:0] num_q[0:SETS*L2_WAYS-1];

  assign fl_row_valid_o = valid_q[fl_set_i];

  // Ways of the probed row in the command's scope, taken in the read cycle.
  // No fill writes the bank in that cycle, so the row's numbers hold.
  reg [L2_WAYS-1:0] probe_hit_q;
  integer probe_way;

  always @(posedge clk) begin
    for (probe_way = 0; probe_way < L2_WAYS; probe_way = probe_way + 1) begin
      probe_hit_q[probe_way] <= valid_q[pr_rd_set_i][probe_way] &&
          pr_scope_i[num_q[pr_rd_set_i*L2_WAYS+probe_way]];
    end
  end

  // Probe and duplicate matches on the row read one cycle earlier
  reg [L2_WAYS-1:0] probe_clear;
  reg [L2_WAYS-1:0] dup_clear;
  reg [WAY_W-1:0] row_way;
  wire [SET_W-1:0] probe_set = pr_cmp_page_i[SET_W-1:0];
  wire [EN_TAG_W-1:0] probe_tag = tag_of(pr_cmp_page_i[VPN_W-BANK_W-1:SET_W]);
  wire [EN_TAG_W-1:0] fill_tag = tag_of(fl_entry_i[L1E_VPN_LSB+VPN_W-1:L1E_VPN_LSB+TAG_LSB]);

  always @(*) begin
    for (w = 0; w < L2_WAYS; w = w + 1) begin
      row_way = ram_rdata[w*WAY_W+:WAY_W];
      probe_clear[w] = pr_cmp_i && probe_hit_q[w] && (row_way[EN_TAG_LSB+:EN_TAG_W] == probe_tag);
      dup_clear[w] = fill_write && (w[WAY_IDX_W-1:0] != fl_way_i) && valid_q[fl_set_i][w] &&
          (num_q[fl_set_i*L2_WAYS+w] == fl_num_i) && (row_way[EN_TAG_LSB+:EN_TAG_W] == fill_tag) &&
          (row_way[EN_S1EN] == fl_entry_i[L1E_S1EN]);
    end
  end

  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      reg [L2_WAYS-1:0] clear;
      integer way;

      always @(*) begin
        for (way = 0; way < L2_WAYS; way = way + 1) begin
          clear[way] = global_clr_i || (scrub_valid_i && (num_q[set*L2_WAYS+way] == scrub_num_i));
        end
        if (probe_set == set) begin
          clear = clear | probe_clear;
        end
        if (fl_set_i == set) begin
          clear = clear | dup_clear;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[set] <= {L2_WAYS{1'b0}};
        end else begin
          valid_q[set] <= valid_q[set] & ~clear;
          if (fill_write && (fl_set_i == set) && !global_clr_i) begin
            valid_q[set][fl_way_i] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (fill_write) begin
      num_q[{fl_set_i, fl_way_i}] <= fl_num_i;
    end
  end

  // Superpage key
  assign sp_valid_o = s1_valid_q;
  assign sp_vpn_o   = s1_vpn_q;
  assign sp_hit_a_o = s1_hit_a_q;
  assign sp_num_a_o = s1_num_a_q;
  assign sp_hit_g_o = s1_hit_g_q;
  assign sp_num_g_o = s1_num_g_q;
  assign sp_s1en_o  = s1_s1en_q;

  // S2 tag compare and way select
  reg [L2_WAYS-1:0] s2_row_valid_q;
  reg [CTXN_W*L2_WAYS-1:0] s2_row_num_q;
  reg [CTXN_W-1:0] way_num;
  reg [L2_WAYS-1:0] way_hit;
  reg [L2_WAYS-1:0] way_first;
  reg [WAY_W-1:0] way_entry;
  reg [WAY_W-1:0] s2_sel;

  always @(*) begin
    for (w = 0; w < L2_WAYS; w = w + 1) begin
      way_entry = ram_rdata[w*WAY_W+:WAY_W];
      way_num = s2_row_num_q[w*CTXN_W+:CTXN_W];
      way_hit[w] = s2_row_valid_q[w] &&
          ((s2_hit_a_q && (way_num == s2_num_a_q)) || (s2_hit_g_q && (way_num == s2_num_g_q))) &&
          (way_entry[EN_TAG_LSB+:EN_TAG_W] == tag_of(s2_vpn_q[VPN_W-1:TAG_LSB])) &&
          (way_entry[EN_S1EN] == s2_s1en_q);
    end
    way_first = way_hit & (~way_hit + {{(L2_WAYS - 1) {1'b0}}, 1'b1});
    s2_sel = {WAY_W{1'b0}};
    for (w = 0; w < L2_WAYS; w = w + 1) begin
      if (way_first[w]) begin
        s2_sel = s2_sel | ram_rdata[w*WAY_W+:WAY_W];
      end
    end
  end

  // S3 result
  reg s3_bank_hit_q;
  reg [WAY_W-1:0] s3_bank_q;
  reg s3_sp_hit_q;
  reg [L1E_W-1:0] s3_sp_entry_q;
  reg [GPPN_W-1:0] s3_sp_gppn_q;
  reg [L1E_W-1:0] s3_entry;
  reg [GPA_W-1:0] s3_gpa;

  always @(*) begin
    s3_entry = {L1E_W{1'b0}};
    s3_entry[L1E_VPN_LSB+:VPN_W] = s3_vpn_q;
    s3_entry[L1E_PPN_LSB+:PPN_W] = s3_bank_q[EN_PPN_LSB+:PPN_W];
    s3_entry[L1E_VIRT] = s3_bank_q[EN_VIRT];
    s3_entry[L1E_VMID_LSB+:VMID_W] = s3_virt_q ? s3_vmid_q : {VMID_W{1'b0}};
    s3_entry[L1E_ASID_LSB+:ASID_W] = s3_bank_q[EN_GLOBAL] ? {ASID_W{1'b0}} : s3_asid_q;
    s3_entry[L1E_GLOBAL] = s3_bank_q[EN_GLOBAL];
    s3_entry[L1E_SIZE_LSB+:PGSZ_W] = PGSZ_4K;
    s3_entry[L1E_S1SIZE_LSB+:PGSZ_W] = PGSZ_4K;
    s3_entry[L1E_S1EN] = s3_bank_q[EN_S1EN];
    s3_entry[L1E_S1R+:EN_S1PERM_W] = s3_bank_q[EN_S1PERM_LSB+:EN_S1PERM_W];
    s3_entry[L1E_GR+:EN_GPERM_W] = s3_bank_q[EN_GPERM_LSB+:EN_GPERM_W];
    s3_gpa = {s3_bank_q[EN_GPPN_LSB+:GPPN_W], 12'd0};
    if (!s3_bank_hit_q) begin
      s3_entry = s3_sp_entry_q;
      s3_gpa   = {s3_sp_gppn_q, 12'd0};
    end
  end

  // An entry that lacks A, or D for a store, in either stage is turned into a
  // miss whatever ADUE says. With ADUE set the walk sets the bit, and with it
  // clear the walk reads the PTE again, so a bit that software set in memory
  // is seen and a Svade fault comes from memory, never from this entry.
  wire s3_store = (s3_acc_q == ACC_STORE);
  wire s3_s1_update = !s3_entry[L1E_S1A] || (s3_store && !s3_entry[L1E_S1D]);
  wire s3_g_update = !s3_entry[L1E_GA] || (s3_store && !s3_entry[L1E_GD]);
  wire s3_ad_walk = s3_s1_update || s3_g_update;

  // An entry that denies the access in either stage is walked as well, so a
  // permission raised in memory is seen without a fence. An inactive stage
  // has all its bits set, U included, so stage 1 is checked only when active.
  wire s3_fetch = (s3_acc_q == ACC_FETCH);
  wire s3_load = !s3_fetch && !s3_store;
  wire s3_s1_mxr = s3_ctx_q[CTX_MXR] || (s3_ctx_q[CTX_VIRT] && s3_ctx_q[CTX_VMXR]);
  wire s3_s1_sum = s3_ctx_q[CTX_VIRT] ? s3_ctx_q[CTX_VSUM] : s3_ctx_q[CTX_SUM];
  wire s3_s1_rwx = (s3_fetch && s3_entry[L1E_S1X]) || (s3_store && s3_entry[L1E_S1W]) ||
      (s3_load && (s3_entry[L1E_S1R] || (s3_s1_mxr && s3_entry[L1E_S1X])));
  wire s3_s1_user = (s3_ctx_q[CTX_PRIV_LSB+:PRIV_W] == PRIV_U) ? s3_entry[L1E_S1U] :
      (!s3_entry[L1E_S1U] || (!s3_fetch && s3_s1_sum));
  wire s3_g_rwx = (s3_fetch && s3_entry[L1E_GX]) || (s3_store && s3_entry[L1E_GW]) ||
      (s3_load && (s3_entry[L1E_GR] || (s3_ctx_q[CTX_MXR] && s3_entry[L1E_GX])));
  wire s3_denied = (s3_entry[L1E_S1EN] && !(s3_s1_rwx && s3_s1_user)) || !s3_g_rwx;

  // Control of the stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_o <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_o <= s3_valid_q;
    end
  end

  // Payload of the stages
  always @(posedge clk) begin
    s1_core_q <= s0_core_i;
    s1_id_q <= s0_id_i;
    s1_acc_q <= s0_acc_i;
    s1_tx_q <= s0_tx_i;
    s1_vpn_q <= s0_vpn_i;
    s1_ctx_q <= s0_ctx_i;
    s1_virt_q <= s0_virt_i;
    s1_vmid_q <= s0_vmid_i;
    s1_asid_q <= s0_asid_i;
    s1_s1en_q <= s0_s1en_i;
    s1_hit_a_q <= s0_hit_a_i;
    s1_num_a_q <= s0_num_a_i;
    s1_hit_g_q <= s0_hit_g_i;
    s1_num_g_q <= s0_num_g_i;
    s1_stale_q <= s0_stale_i;
    s1_dead_q <= s0_dead;
    s1_replay_q <= s0_replay_i;

    s2_core_q <= s1_core_q;
    s2_id_q <= s1_id_q;
    s2_acc_q <= s1_acc_q;
    s2_tx_q <= s1_tx_q;
    s2_vpn_q <= s1_vpn_q;
    s2_ctx_q <= s1_ctx_q;
    s2_virt_q <= s1_virt_q;
    s2_vmid_q <= s1_vmid_q;
    s2_asid_q <= s1_asid_q;
    s2_s1en_q <= s1_s1en_q;
    s2_hit_a_q <= s1_hit_a_q;
    s2_num_a_q <= s1_num_a_q;
    s2_hit_g_q <= s1_hit_g_q;
    s2_num_g_q <= s1_num_g_q;
    s2_stale_q <= s1_stale || s1_lost;
    s2_dead_q <= s1_dead;
    s2_replay_q <= s1_replay_q;
    s2_row_valid_q <= valid_q[s1_vpn_q[BANK_W+:SET_W]];
    for (w = 0; w < L2_WAYS; w = w + 1) begin
      s2_row_num_q[w*CTXN_W+:CTXN_W] <= num_q[s1_vpn_q[BANK_W+:SET_W]*L2_WAYS+w];
    end

    s3_core_q <= s2_core_q;
    s3_id_q <= s2_id_q;
    s3_acc_q <= s2_acc_q;
    s3_tx_q <= s2_tx_q;
    s3_vpn_q <= s2_vpn_q;
    s3_ctx_q <= s2_ctx_q;
    s3_virt_q <= s2_virt_q;
    s3_vmid_q <= s2_vmid_q;
    s3_asid_q <= s2_asid_q;
    s3_stale_q <= s2_stale;
    s3_dead_q <= s2_dead;
    s3_replay_q <= s2_replay_q;
    s3_bank_hit_q <= |way_hit;
    s3_bank_q <= s2_sel;
    s3_sp_hit_q <= sp_hit_i;
    s3_sp_entry_q <= sp_entry_i;
    s3_sp_gppn_q <= sp_gppn_i;

    s4_core_o <= s3_core_q;
    s4_id_o <= s3_id_q;
    s4_acc_o <= s3_acc_q;
    s4_tx_o <= s3_tx_q;
    s4_vpn_o <= s3_vpn_q;
    s4_ctx_o <= s3_ctx_q;
    s4_virt_q <= s3_virt_q;
    s4_vmid_q <= s3_vmid_q;
    s4_asid_q <= s3_asid_q;
    s4_stale_q <= s3_stale;
    s4_dead_q <= s3_dead;
    s4_replay_o <= s3_replay_q;
    s4_hit_q <= (s3_bank_hit_q || s3_sp_hit_q) && !s3_ad_walk && !s3_denied;
    s4_entry_o <= s3_entry;
    s4_gpa_o <= s3_gpa;
  end

endmodule
