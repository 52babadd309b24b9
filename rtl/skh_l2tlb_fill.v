// L2 TLB fill engine
// We take one fillable walk result at a time, resolve or allocate its context
// number, then write a superpage entry into the flop array or read and write
// back one bank row while lookups to that bank are held off. A probe can still
// take the RAM, and the fill is then dropped, as it is when the translation
// went stale or its number was retired.
module skh_l2tlb_fill #(
    parameter SETS = 64
) (
    clk,
    rst_n,
    start_i,
    entry_i,
    gppn_i,
    part_i,
    cfg_i,
    busy_o,
    ct_valid_o,
    ct_allowed_o,
    ct_ok_i,
    ct_num_i,
    live_i,
    inv_valid_i,
    inv_cmd_i,
    pr_rd_i,
    block_o,
    bk_set_o,
    bk_row_valid_i,
    bk_rd_o,
    bk_wr_o,
    bk_ok_o,
    bk_way_o,
    sp_valid_o,
    sp_ok_o,
    sp_group_mask_o,
    fl_entry_o,
    fl_gppn_o,
    fl_num_o
);

  `include "skh_defs.vh"

  localparam REGION_LSB = 18;

  localparam SET_W = $clog2(SETS);
  localparam BANK_W = 2;
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_SEARCH = 3'd1;
  localparam [ST_W-1:0] ST_CHOOSE = 3'd2;
  localparam [ST_W-1:0] ST_READ = 3'd3;
  localparam [ST_W-1:0] ST_WRITE = 3'd4;
  localparam WAY_IDX_W = $clog2(L2_WAYS);
  localparam NUMS = 1 << CTXN_W;
  localparam GROUP_SIZE = CTXT_ENTRIES / GROUPS;

  input wire clk;
  input wire rst_n;

  // Walk result
  input wire start_i;
  input wire [L1E_W-1:0] entry_i;
  input wire [GPPN_W-1:0] gppn_i;
  input wire [PART_W-1:0] part_i;
  input wire [CFG_W-1:0] cfg_i;
  output wire busy_o;

  // Context table
  output wire ct_valid_o;
  output wire [CTXT_ENTRIES-1:0] ct_allowed_o;
  input wire ct_ok_i;
  input wire [CTXN_W-1:0] ct_num_i;
  input wire [NUMS-1:0] live_i;

  // Shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire [L2_BANKS-1:0] pr_rd_i;

  // Bank access
  output wire [L2_BANKS-1:0] block_o;
  output wire [SET_W-1:0] bk_set_o;
  input wire [L2_WAYS-1:0] bk_row_valid_i;
  output wire [L2_BANKS-1:0] bk_rd_o;
  output wire [L2_BANKS-1:0] bk_wr_o;
  output wire bk_ok_o;
  output reg [WAY_IDX_W-1:0] bk_way_o;

  // Superpage array access
  output wire sp_valid_o;
  output wire sp_ok_o;
  output wire [GROUPS-1:0] sp_group_mask_o;

  // Payload for both
  output wire [L1E_W-1:0] fl_entry_o;
  output wire [GPPN_W-1:0] fl_gppn_o;
  output reg [CTXN_W-1:0] fl_num_o;

  reg [ST_W-1:0] state_q;
  reg [L1E_W-1:0] entry_q;
  reg [GPPN_W-1:0] gppn_q;
  reg [L2_WAYS-1:0] way_mask_q;
  reg [CTXT_ENTRIES-1:0] ct_allowed_q;
  reg [GROUPS-1:0] sp_mask_q;
  reg stale_q;
  reg lost_q;
  reg [WAY_IDX_W-1:0] next_way_q;

  wire [BANK_W-1:0] bank = entry_q[L1E_VPN_LSB+:BANK_W];
  wire superpage = (entry_q[L1E_S1SIZE_LSB+:PGSZ_W] != PGSZ_4K);
  wire match_now;
  wire stale = stale_q || (inv_valid_i && match_now);
  wire [L2_BANKS-1:0] bank_onehot = {{(L2_BANKS - 1) {1'b0}}, 1'b1} << bank;

  skh_l2tlb_sdmatch u_match (
      .cmd_i(inv_cmd_i),
      .virt_i(entry_q[L1E_VIRT]),
      .vmid_i(entry_q[L1E_VMID_LSB+:VMID_W]),
      .asid_i(entry_q[L1E_ASID_LSB+:ASID_W]),
      .region_i(entry_q[L1E_VPN_LSB+VPN_W-1:L1E_VPN_LSB+REGION_LSB]),
      .match_o(match_now)
  );

  assign busy_o = (state_q != ST_IDLE);
  assign ct_valid_o = (state_q == ST_SEARCH);
  assign ct_allowed_o = ct_allowed_q;
  assign sp_group_mask_o = sp_mask_q;
  assign fl_entry_o = entry_q;
  assign fl_gppn_o = gppn_q;
  assign bk_set_o = entry_q[L1E_VPN_LSB+BANK_W+:SET_W];

  // Superpages are written straight from the choose state
  assign sp_valid_o = (state_q == ST_CHOOSE) && superpage;
  assign sp_ok_o = live_i[fl_num_o] && !stale;

  // Way victim: a free way inside the mask, else the next masked way from a
  // rotating pointer
  reg [L2_WAYS-1:0] pool;
  reg [L2_WAYS-1:0] upper;
  reg [L2_WAYS-1:0] pick;
  integer w;

  always @(*) begin
    for (w = 0; w < L2_WAYS; w = w + 1) begin
      upper[w] = (w >= next_way_q);
    end
    if (|(way_mask_q & ~bk_row_valid_i)) begin
      pool = way_mask_q & ~bk_row_valid_i;
    end else if (|(way_mask_q & upper)) begin
      pool = way_mask_q & upper;
    end else begin
      pool = way_mask_q;
    end
    pick = pool & (~pool + {{(L2_WAYS - 1) {1'b0}}, 1'b1});
  end

  reg [WAY_IDX_W-1:0] pick_index;

  always @(*) begin
    pick_index = {WAY_IDX_W{1'b0}};
    for (w = 0; w < L2_WAYS; w = w + 1) begin
      if (pick[w]) begin
        pick_index = w[WAY_IDX_W-1:0];
      end
    end
  end

  wire in_bank = !superpage && ((state_q == ST_CHOOSE) || (state_q == ST_READ));

  assign block_o = in_bank ? bank_onehot : {L2_BANKS{1'b0}};
  assign bk_rd_o = (state_q == ST_READ) ? bank_onehot : {L2_BANKS{1'b0}};
  assign bk_wr_o = (state_q == ST_WRITE) ? bank_onehot : {L2_BANKS{1'b0}};
  assign bk_ok_o = live_i[fl_num_o] && !stale && !lost_q;

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      stale_q <= 1'b0;
      lost_q <= 1'b0;
      next_way_q <= {WAY_IDX_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_SEARCH;
          end
          stale_q <= 1'b0;
          lost_q  <= 1'b0;
        end
        ST_SEARCH: begin
          state_q <= (ct_ok_i && !stale) ? ST_CHOOSE : ST_IDLE;
        end
        ST_CHOOSE: begin
          if (superpage || stale || !(|way_mask_q)) begin
            state_q <= ST_IDLE;
          end else begin
            state_q <= ST_READ;
            next_way_q <= pick_index + {{(WAY_IDX_W - 1) {1'b0}}, 1'b1};
          end
        end
        ST_READ: begin
          state_q <= ST_WRITE;
          lost_q  <= |(pr_rd_i & bank_onehot);
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
      if (state_q != ST_IDLE) begin
        stale_q <= stale;
      end
    end
  end

  // Payload. The context groups are widened to one bit per table entry
  // here, so the victim search does not fan each group bit out itself.
  reg [GROUPS-1:0] ct_mask;
  integer g;

  always @(*) begin
    ct_mask = cfg_i[CFG_PM_LSB+part_i*PM_W+PM_CTX_LSB+:GROUPS];
  end

  always @(posedge clk) begin
    if ((state_q == ST_IDLE) && start_i) begin
      way_mask_q <= cfg_i[CFG_PM_LSB+part_i*PM_W+PM_WAY_LSB+:L2_WAYS];
      for (g = 0; g < CTXT_ENTRIES; g = g + 1) begin
        ct_allowed_q[g] <= ct_mask[g/GROUP_SIZE];
      end
      sp_mask_q <= cfg_i[CFG_PM_LSB+part_i*PM_W+PM_SP_LSB+:GROUPS];
      entry_q <= entry_i;
      gppn_q <= gppn_i;
    end
    if (state_q == ST_SEARCH) begin
      fl_num_o <= ct_num_i;
    end
    if (state_q == ST_CHOOSE) begin
      bk_way_o <= pick_index;
    end
  end

endmodule
