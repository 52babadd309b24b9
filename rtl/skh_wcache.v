// Walk caches
// A stage-1 non-leaf cache and a G-stage cache, shared by every walker.
// Each cache takes one lookup and one fill a cycle, round-robin over the
// walkers, and answers a lookup three cycles after taking it. The walker sees
// its grant from a register one cycle after the take and is passed over in
// that cycle. Fills pick their victim inside the walk-cache groups of the
// walk's partition, and a shootdown clears its entries in the apply cycle.
module skh_wcache (
    clk,
    rst_n,
    lk_valid_i,
    lk_gstage_i,
    lk_virt_i,
    lk_vmid_i,
    lk_asid_i,
    lk_sv48_i,
    lk_key_i,
    lk_grant_o,
    s1_rsp_valid_o,
    s1_rsp_hit_o,
    s1_rsp_level_o,
    s1_rsp_ppn_o,
    s1_rsp_global_o,
    g_rsp_valid_o,
    g_rsp_hit_o,
    g_rsp_level_o,
    g_rsp_leaf_o,
    g_rsp_ppn_o,
    g_rsp_perm_o,
    fl_valid_i,
    fl_gstage_i,
    fl_virt_i,
    fl_vmid_i,
    fl_asid_i,
    fl_sv48_i,
    fl_key_i,
    fl_level_i,
    fl_leaf_i,
    fl_ppn_i,
    fl_global_i,
    fl_perm_i,
    fl_part_i,
    fl_grant_o,
    cfg_i,
    inv_valid_i,
    inv_cmd_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o
);

  parameter WALKERS = 6;

  `include "skh_defs.vh"

  localparam WALKER_W = 3;
  localparam LVL_W = 2;
  localparam PERM_W = 5;
  localparam S1_DATA_W = GPPN_W + 1;
  localparam G_DATA_W = PPN_W + PERM_W;

  `include "skh_level_mask.vh"
  `include "skh_wcache_scope.vh"

  input wire clk;
  input wire rst_n;

  // Lookups
  input wire [WALKERS-1:0] lk_valid_i;
  input wire [WALKERS-1:0] lk_gstage_i;
  input wire [WALKERS-1:0] lk_virt_i;
  input wire [WALKERS*VMID_W-1:0] lk_vmid_i;
  input wire [WALKERS*ASID_W-1:0] lk_asid_i;
  input wire [WALKERS-1:0] lk_sv48_i;
  input wire [WALKERS*VPN_W-1:0] lk_key_i;
  output wire [WALKERS-1:0] lk_grant_o;

  // Stage-1 answers
  output wire [WALKERS-1:0] s1_rsp_valid_o;
  output wire s1_rsp_hit_o;
  output wire [LVL_W-1:0] s1_rsp_level_o;
  output wire [GPPN_W-1:0] s1_rsp_ppn_o;
  output wire s1_rsp_global_o;

  // G-stage answers
  output wire [WALKERS-1:0] g_rsp_valid_o;
  output wire g_rsp_hit_o;
  output wire [LVL_W-1:0] g_rsp_level_o;
  output wire g_rsp_leaf_o;
  output wire [PPN_W-1:0] g_rsp_ppn_o;
  output wire [PERM_W-1:0] g_rsp_perm_o;

  // Fills
  input wire [WALKERS-1:0] fl_valid_i;
  input wire [WALKERS-1:0] fl_gstage_i;
  input wire [WALKERS-1:0] fl_virt_i;
  input wire [WALKERS*VMID_W-1:0] fl_vmid_i;
  input wire [WALKERS*ASID_W-1:0] fl_asid_i;
  input wire [WALKERS-1:0] fl_sv48_i;
  input wire [WALKERS*VPN_W-1:0] fl_key_i;
  input wire [WALKERS*LVL_W-1:0] fl_level_i;
  input wire [WALKERS-1:0] fl_leaf_i;
  input wire [WALKERS*GPPN_W-1:0] fl_ppn_i;
  input wire [WALKERS-1:0] fl_global_i;
  input wire [WALKERS*PERM_W-1:0] fl_perm_i;
  input wire [WALKERS*PART_W-1:0] fl_part_i;
  output wire [WALKERS-1:0] fl_grant_o;

  // verilator lint_off UNUSEDSIGNAL
  // Only the walk-cache group masks are used here.
  input wire [CFG_W-1:0] cfg_i;
  // verilator lint_on UNUSEDSIGNAL

  // Shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire [SD_TAG_W-1:0] inv_tag_i;
  output wire inv_done_o;
  output wire [SD_TAG_W-1:0] inv_done_tag_o;

  integer w;

  // Round-robin grants, one walker a cycle for each cache
  reg [WALKERS-1:0] lk_grant_q;
  reg [WALKERS-1:0] fl_grant_q;
  wire [WALKERS-1:0] s1_lk_req = lk_valid_i & ~lk_gstage_i & ~lk_grant_q;
  wire [WALKERS-1:0] g_lk_req = lk_valid_i & lk_gstage_i & ~lk_grant_q;
  wire [WALKERS-1:0] s1_fl_req = fl_valid_i & ~fl_gstage_i & ~fl_grant_q;
  wire [WALKERS-1:0] g_fl_req = fl_valid_i & fl_gstage_i & ~fl_grant_q;
  wire [WALKERS-1:0] s1_lk_gnt;
  wire [WALKERS-1:0] g_lk_gnt;
  wire [WALKERS-1:0] s1_fl_gnt;
  wire [WALKERS-1:0] g_fl_gnt;

  skh_rr_arb #(
      .N(WALKERS)
  ) u_s1_lk_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(s1_lk_req),
      .advance_i(|s1_lk_req),
      .gnt_o(s1_lk_gnt)
  );

  skh_rr_arb #(
      .N(WALKERS)
  ) u_g_lk_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(g_lk_req),
      .advance_i(|g_lk_req),
      .gnt_o(g_lk_gnt)
  );

  skh_rr_arb #(
      .N(WALKERS)
  ) u_s1_fl_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(s1_fl_req),
      .advance_i(|s1_fl_req),
      .gnt_o(s1_fl_gnt)
  );

  skh_rr_arb #(
      .N(WALKERS)
  ) u_g_fl_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(g_fl_req),
      .advance_i(|g_fl_req),
      .gnt_o(g_fl_gnt)
  );

  wire [WALKERS-1:0] s1_lk_take = s1_lk_gnt & s1_lk_req;
  wire [WALKERS-1:0] g_lk_take = g_lk_gnt & g_lk_req;
  wire [WALKERS-1:0] s1_fl_take = s1_fl_gnt & s1_fl_req;
  wire [WALKERS-1:0] g_fl_take = g_fl_gnt & g_fl_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_grant_q <= {WALKERS{1'b0}};
      fl_grant_q <= {WALKERS{1'b0}};
    end else begin
      lk_grant_q <= s1_lk_take | g_lk_take;
      fl_grant_q <= s1_fl_take | g_fl_take;
    end
  end

  assign lk_grant_o = lk_grant_q;
  assign fl_grant_o = fl_grant_q;

  // Granted requests
  reg [WALKER_W-1:0] s1_lk_walker;
  reg [WALKER_W-1:0] g_lk_walker;
  reg s1_lk_virt;
  reg [VMID_W-1:0] s1_lk_vmid;
  reg [VMID_W-1:0] g_lk_vmid;
  reg [ASID_W-1:0] s1_lk_asid;
  reg s1_lk_sv48;
  reg g_lk_sv48;
  reg [VPN_W-1:0] s1_lk_key;
  reg [VPN_W-1:0] g_lk_key;

  reg s1_fl_virt;
  reg [VMID_W-1:0] s1_fl_vmid;
  reg [VMID_W-1:0] g_fl_vmid;
  reg [ASID_W-1:0] s1_fl_asid;
  reg s1_fl_sv48;
  reg g_fl_sv48;
  reg [VPN_W-1:0] s1_fl_key;
  reg [VPN_W-1:0] g_fl_key;
  reg [LVL_W-1:0] s1_fl_level;
  reg [LVL_W-1:0] g_fl_level;
  reg g_fl_leaf;
  reg [S1_DATA_W-1:0] s1_fl_data;
  reg [G_DATA_W-1:0] g_fl_data;
  reg [PART_W-1:0] s1_fl_part;
  reg [PART_W-1:0] g_fl_part;

  always @(*) begin
    s1_lk_walker = {WALKER_W{1'b0}};
    g_lk_walker = {WALKER_W{1'b0}};
    s1_lk_virt = 1'b0;
    s1_lk_vmid = {VMID_W{1'b0}};
    g_lk_vmid = {VMID_W{1'b0}};
    s1_lk_asid = {ASID_W{1'b0}};
    s1_lk_sv48 = 1'b0;
    g_lk_sv48 = 1'b0;
    s1_lk_key = {VPN_W{1'b0}};
    g_lk_key = {VPN_W{1'b0}};
    s1_fl_virt = 1'b0;
    s1_fl_vmid = {VMID_W{1'b0}};
    g_fl_vmid = {VMID_W{1'b0}};
    s1_fl_asid = {ASID_W{1'b0}};
    s1_fl_sv48 = 1'b0;
    g_fl_sv48 = 1'b0;
    s1_fl_key = {VPN_W{1'b0}};
    g_fl_key = {VPN_W{1'b0}};
    s1_fl_level = {LVL_W{1'b0}};
    g_fl_level = {LVL_W{1'b0}};
    g_fl_leaf = 1'b0;
    s1_fl_data = {S1_DATA_W{1'b0}};
    g_fl_data = {G_DATA_W{1'b0}};
    s1_fl_part = {PART_W{1'b0}};
    g_fl_part = {PART_W{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (s1_lk_gnt[w]) begin
        s1_lk_walker = w[WALKER_W-1:0];
        s1_lk_virt = lk_virt_i[w];
        s1_lk_vmid = lk_vmid_i[w*VMID_W+:VMID_W];
        s1_lk_asid = lk_asid_i[w*ASID_W+:ASID_W];
        s1_lk_sv48 = lk_sv48_i[w];
        s1_lk_key = lk_key_i[w*VPN_W+:VPN_W];
      end
      if (g_lk_gnt[w]) begin
        g_lk_walker = w[WALKER_W-1:0];
        g_lk_vmid = lk_vmid_i[w*VMID_W+:VMID_W];
        g_lk_sv48 = lk_sv48_i[w];
        g_lk_key = lk_key_i[w*VPN_W+:VPN_W];
      end
      if (s1_fl_gnt[w]) begin
        s1_fl_virt  = fl_virt_i[w];
        s1_fl_vmid  = fl_vmid_i[w*VMID_W+:VMID_W];
        s1_fl_asid  = fl_asid_i[w*ASID_W+:ASID_W];
        s1_fl_sv48  = fl_sv48_i[w];
        s1_fl_key   = fl_key_i[w*VPN_W+:VPN_W];
        s1_fl_level = fl_level_i[w*LVL_W+:LVL_W];
        s1_fl_data  = {fl_global_i[w], fl_ppn_i[w*GPPN_W+:GPPN_W]};
        s1_fl_part  = fl_part_i[w*PART_W+:PART_W];
      end
      if (g_fl_gnt[w]) begin
        g_fl_vmid  = fl_vmid_i[w*VMID_W+:VMID_W];
        g_fl_sv48  = fl_sv48_i[w];
        g_fl_key   = fl_key_i[w*VPN_W+:VPN_W];
        g_fl_level = fl_level_i[w*LVL_W+:LVL_W];
        g_fl_leaf  = fl_leaf_i[w];
        g_fl_data  = {fl_perm_i[w*PERM_W+:PERM_W], fl_ppn_i[w*GPPN_W+:PPN_W]};
        g_fl_part  = fl_part_i[w*PART_W+:PART_W];
      end
    end
  end

  // Request registers
  // A fill granted in an apply cycle of a command that reaches its context
  // is dropped, like one that reaches the array in a later apply cycle.
  reg s1_lk_valid_q;
  reg g_lk_valid_q;
  reg [WALKER_W-1:0] s1_lk_walker_q;
  reg [WALKER_W-1:0] g_lk_walker_q;
  reg s1_lk_virt_q;
  reg [VMID_W-1:0] s1_lk_vmid_q;
  reg [VMID_W-1:0] g_lk_vmid_q;
  reg [ASID_W-1:0] s1_lk_asid_q;
  reg s1_lk_sv48_q;
  reg g_lk_sv48_q;
  reg [VPN_W-1:0] s1_lk_key_q;
  reg [VPN_W-1:0] g_lk_key_q;

  reg s1_fl_valid_q;
  reg g_fl_valid_q;
  reg s1_fl_virt_q;
  reg [VMID_W-1:0] s1_fl_vmid_q;
  reg [VMID_W-1:0] g_fl_vmid_q;
  reg [ASID_W-1:0] s1_fl_asid_q;
  reg s1_fl_sv48_q;
  reg g_fl_sv48_q;
  reg [VPN_W-1:0] s1_fl_key_q;
  reg [VPN_W-1:0] g_fl_key_q;
  reg [LVL_W-1:0] s1_fl_level_q;
  reg [LVL_W-1:0] g_fl_level_q;
  reg g_fl_leaf_q;
  reg [S1_DATA_W-1:0] s1_fl_data_q;
  reg [G_DATA_W-1:0] g_fl_data_q;
  reg [GROUPS-1:0] s1_fl_groups_q;
  reg [GROUPS-1:0] g_fl_groups_q;


  wire [GROUPS-1:0] s1_fl_groups = cfg_i[CFG_PM_LSB+s1_fl_part*PM_W+PM_WC_LSB+:GROUPS];
  wire [GROUPS-1:0] g_fl_groups = cfg_i[CFG_PM_LSB+g_fl_part*PM_W+PM_WC_LSB+:GROUPS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_lk_valid_q <= 1'b0;
      g_lk_valid_q <= 1'b0;
      s1_lk_walker_q <= {WALKER_W{1'b0}};
      g_lk_walker_q <= {WALKER_W{1'b0}};
      s1_lk_virt_q <= 1'b0;
      s1_lk_vmid_q <= {VMID_W{1'b0}};
      g_lk_vmid_q <= {VMID_W{1'b0}};
      s1_lk_asid_q <= {ASID_W{1'b0}};
      s1_lk_sv48_q <= 1'b0;
      g_lk_sv48_q <= 1'b0;
      s1_lk_key_q <= {VPN_W{1'b0}};
      g_lk_key_q <= {VPN_W{1'b0}};
      s1_fl_valid_q <= 1'b0;
      g_fl_valid_q <= 1'b0;
      s1_fl_virt_q <= 1'b0;
      s1_fl_vmid_q <= {VMID_W{1'b0}};
      g_fl_vmid_q <= {VMID_W{1'b0}};
      s1_fl_asid_q <= {ASID_W{1'b0}};
      s1_fl_sv48_q <= 1'b0;
      g_fl_sv48_q <= 1'b0;
      s1_fl_key_q <= {VPN_W{1'b0}};
      g_fl_key_q <= {VPN_W{1'b0}};
      s1_fl_level_q <= {LVL_W{1'b0}};
      g_fl_level_q <= {LVL_W{1'b0}};
      g_fl_leaf_q <= 1'b0;
      s1_fl_data_q <= {S1_DATA_W{1'b0}};
      g_fl_data_q <= {G_DATA_W{1'b0}};
      s1_fl_groups_q <= {GROUPS{1'b0}};
      g_fl_groups_q <= {GROUPS{1'b0}};
    end else begin
      s1_lk_valid_q <= |s1_lk_req;
      g_lk_valid_q <= |g_lk_req;
      s1_lk_walker_q <= s1_lk_walker;
      g_lk_walker_q <= g_lk_walker;
      s1_lk_virt_q <= s1_lk_virt;
      s1_lk_vmid_q <= s1_lk_vmid;
      g_lk_vmid_q <= g_lk_vmid;
      s1_lk_asid_q <= s1_lk_asid;
      s1_lk_sv48_q <= s1_lk_sv48;
      g_lk_sv48_q <= g_lk_sv48;
      s1_lk_key_q <= s1_lk_key;
      g_lk_key_q <= g_lk_key;
      s1_fl_valid_q <= (|s1_fl_req) &&
          !(inv_valid_i && command_reaches(1'b0, inv_cmd_i, s1_fl_virt, s1_fl_vmid, s1_fl_asid));
      g_fl_valid_q <= (|g_fl_req) &&
          !(inv_valid_i && command_reaches(1'b1, inv_cmd_i, 1'b1, g_fl_vmid, {ASID_W{1'b0}}));
      s1_fl_virt_q <= s1_fl_virt;
      s1_fl_vmid_q <= s1_fl_vmid;
      g_fl_vmid_q <= g_fl_vmid;
      s1_fl_asid_q <= s1_fl_asid;
      s1_fl_sv48_q <= s1_fl_sv48;
      g_fl_sv48_q <= g_fl_sv48;
      s1_fl_key_q <= s1_fl_key & level_mask(s1_fl_level);
      g_fl_key_q <= g_fl_key & level_mask(g_fl_level);
      s1_fl_level_q <= s1_fl_level;
      g_fl_level_q <= g_fl_level;
      g_fl_leaf_q <= g_fl_leaf;
      s1_fl_data_q <= s1_fl_data;
      g_fl_data_q <= g_fl_data;
      s1_fl_groups_q <= s1_fl_groups;
      g_fl_groups_q <= g_fl_groups;
    end
  end

  // Stage-1 non-leaf cache
  wire s1_rsp_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Stage-1 fills are never leaves, so this is always clear.
  wire s1_rsp_leaf;
  // verilator lint_on UNUSEDSIGNAL
  wire [WALKER_W-1:0] s1_rsp_walker;
  wire [S1_DATA_W-1:0] s1_rsp_data;

  skh_wcache_array #(
      .G_STAGE (0),
      .DATA_W  (S1_DATA_W),
      .WALKER_W(WALKER_W)
  ) u_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid_i(s1_lk_valid_q),
      .lk_walker_i(s1_lk_walker_q),
      .lk_virt_i(s1_lk_virt_q),
      .lk_vmid_i(s1_lk_vmid_q),
      .lk_asid_i(s1_lk_asid_q),
      .lk_sv48_i(s1_lk_sv48_q),
      .lk_key_i(s1_lk_key_q),
      .rsp_valid_o(s1_rsp_valid),
      .rsp_walker_o(s1_rsp_walker),
      .rsp_hit_o(s1_rsp_hit_o),
      .rsp_level_o(s1_rsp_level_o),
      .rsp_leaf_o(s1_rsp_leaf),
      .rsp_data_o(s1_rsp_data),
      .fl_valid_i(s1_fl_valid_q),
      .fl_virt_i(s1_fl_virt_q),
      .fl_vmid_i(s1_fl_vmid_q),
      .fl_asid_i(s1_fl_asid_q),
      .fl_sv48_i(s1_fl_sv48_q),
      .fl_key_i(s1_fl_key_q),
      .fl_level_i(s1_fl_level_q),
      .fl_leaf_i(1'b0),
      .fl_data_i(s1_fl_data_q),
      .fl_groups_i(s1_fl_groups_q),
      .inv_valid_i(inv_valid_i),
      .inv_cmd_i(inv_cmd_i)
  );

  assign s1_rsp_ppn_o = s1_rsp_data[GPPN_W-1:0];
  assign s1_rsp_global_o = s1_rsp_data[GPPN_W];

  // G-stage cache of leaves and tables, where every entry is a guest one
  // without an ASID
  wire g_rsp_valid;
  wire [WALKER_W-1:0] g_rsp_walker;
  wire [G_DATA_W-1:0] g_rsp_data;

  skh_wcache_array #(
      .G_STAGE (1),
      .DATA_W  (G_DATA_W),
      .WALKER_W(WALKER_W)
  ) u_g (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid_i(g_lk_valid_q),
      .lk_walker_i(g_lk_walker_q),
      .lk_virt_i(1'b1),
      .lk_vmid_i(g_lk_vmid_q),
      .lk_asid_i({ASID_W{1'b0}}),
      .lk_sv48_i(g_lk_sv48_q),
      .lk_key_i(g_lk_key_q),
      .rsp_valid_o(g_rsp_valid),
      .rsp_walker_o(g_rsp_walker),
      .rsp_hit_o(g_rsp_hit_o),
      .rsp_level_o(g_rsp_level_o),
      .rsp_leaf_o(g_rsp_leaf_o),
      .rsp_data_o(g_rsp_data),
      .fl_valid_i(g_fl_valid_q),
      .fl_virt_i(1'b1),
      .fl_vmid_i(g_fl_vmid_q),
      .fl_asid_i({ASID_W{1'b0}}),
      .fl_sv48_i(g_fl_sv48_q),
      .fl_key_i(g_fl_key_q),
      .fl_level_i(g_fl_level_q),
      .fl_leaf_i(g_fl_leaf_q),
      .fl_data_i(g_fl_data_q),
      .fl_groups_i(g_fl_groups_q),
      .inv_valid_i(inv_valid_i),
      .inv_cmd_i(inv_cmd_i)
  );

  assign g_rsp_ppn_o  = g_rsp_data[PPN_W-1:0];
  assign g_rsp_perm_o = g_rsp_data[PPN_W+:PERM_W];

  // Answers to the walker named
  genvar walker;
  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_rsp
      assign s1_rsp_valid_o[walker] = s1_rsp_valid && (s1_rsp_walker == walker);
      assign g_rsp_valid_o[walker]  = g_rsp_valid && (g_rsp_walker == walker);
    end
  endgenerate

  // Shootdown answer, one cycle after the apply cycle
  reg inv_done_q;
  reg [SD_TAG_W-1:0] inv_done_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_done_q <= 1'b0;
      inv_done_tag_q <= {SD_TAG_W{1'b0}};
    end else begin
      inv_done_q <= inv_valid_i;
      inv_done_tag_q <= inv_tag_i;
    end
  end

  assign inv_done_o = inv_done_q;
  assign inv_done_tag_o = inv_done_tag_q;

endmodule
