// Walk cache array
// One fully associative array of eight groups of eight entries, keyed by a
// page number masked at the entry's level and tagged by V, VMID, ASID and the
// table mode. A lookup compares every entry in one cycle and picks the deepest
// hit in the next, where a leaf counts deeper than any table entry. A fill
// checks for an entry with the same key in one cycle and writes it, or a
// victim from the allowed groups, in the next. Shootdown commands clear every
// matching entry in their apply cycle.
module skh_wcache_array (
    clk,
    rst_n,
    lk_valid_i,
    lk_walker_i,
    lk_virt_i,
    lk_vmid_i,
    lk_asid_i,
    lk_sv48_i,
    lk_key_i,
    rsp_valid_o,
    rsp_walker_o,
    rsp_hit_o,
    rsp_level_o,
    rsp_leaf_o,
    rsp_data_o,
    fl_valid_i,
    fl_virt_i,
    fl_vmid_i,
    fl_asid_i,
    fl_sv48_i,
    fl_key_i,
    fl_level_i,
    fl_leaf_i,
    fl_data_i,
    fl_groups_i,
    inv_valid_i,
    inv_cmd_i
);

  parameter G_STAGE = 0;
  parameter DATA_W = 8;
  parameter WALKER_W = 3;

  `include "skh_defs.vh"

  localparam ENTRIES = (G_STAGE != 0) ? WC_G_ENTRIES : WC_S1_ENTRIES;
  localparam GROUP_SIZE = ENTRIES / GROUPS;
  localparam INDEX_W = 6;
  localparam LVL_W = 2;
  localparam LEVELS = 4;

  `include "skh_level_mask.vh"
  `include "skh_wcache_scope.vh"

  input wire clk;
  input wire rst_n;

  // Lookup, one a cycle
  input wire lk_valid_i;
  input wire [WALKER_W-1:0] lk_walker_i;
  input wire lk_virt_i;
  input wire [VMID_W-1:0] lk_vmid_i;
  input wire [ASID_W-1:0] lk_asid_i;
  input wire lk_sv48_i;
  input wire [VPN_W-1:0] lk_key_i;
  output wire rsp_valid_o;
  output wire [WALKER_W-1:0] rsp_walker_o;
  output wire rsp_hit_o;
  output wire [LVL_W-1:0] rsp_level_o;
  output wire rsp_leaf_o;
  output wire [DATA_W-1:0] rsp_data_o;

  // Fill, one a cycle
  input wire fl_valid_i;
  input wire fl_virt_i;
  input wire [VMID_W-1:0] fl_vmid_i;
  input wire [ASID_W-1:0] fl_asid_i;
  input wire fl_sv48_i;
  input wire [VPN_W-1:0] fl_key_i;
  input wire [LVL_W-1:0] fl_level_i;
  input wire fl_leaf_i;
  input wire [DATA_W-1:0] fl_data_i;
  input wire [GROUPS-1:0] fl_groups_i;

  // Shootdown apply
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;

  integer e;
  integer l;


  // Lowest set bit of an entry vector, as {found, index}. Each group of eight
  // is searched on its own and the lowest group with a bit picks the result,
  // which keeps the search to a few gate levels instead of a carry chain.
  localparam GROUP_W = 3;

  function [INDEX_W:0] lowest;
    input [ENTRIES-1:0] bits;
    reg [GROUPS-1:0] group_any;
    reg [GROUPS*GROUP_W-1:0] group_low;
    reg [GROUP_W-1:0] group;
    integer g;
    integer b;
    begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_any[g] = |bits[g*GROUP_SIZE+:GROUP_SIZE];
        group_low[g*GROUP_W+:GROUP_W] = {GROUP_W{1'b0}};
        for (b = GROUP_SIZE - 1; b >= 0; b = b - 1) begin
          if (bits[g*GROUP_SIZE+b]) begin
            group_low[g*GROUP_W+:GROUP_W] = b[GROUP_W-1:0];
          end
        end
      end
      group = {GROUP_W{1'b0}};
      for (g = GROUPS - 1; g >= 0; g = g - 1) begin
        if (group_any[g]) begin
          group = g[GROUP_W-1:0];
        end
      end
      lowest = {|group_any, group, group_low[group*GROUP_W+:GROUP_W]};
    end
  endfunction

  // Entries above the lowest set bit, by a prefix OR in log steps
  function [ENTRIES-1:0] above_lowest;
    input [ENTRIES-1:0] bits;
    reg [ENTRIES-1:0] seen;
    integer step;
    begin
      seen = bits << 1;
      for (step = 1; step < ENTRIES; step = step * 2) begin
        seen = seen | (seen << step);
      end
      above_lowest = seen;
    end
  endfunction

  // Entries
  reg [ENTRIES-1:0] valid_q;
  reg [ENTRIES-1:0] virt_q;
  reg [VMID_W-1:0] vmid_q[0:ENTRIES-1];
  reg [ASID_W-1:0] asid_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] sv48_q;
  reg [VPN_W-1:0] key_q[0:ENTRIES-1];
  reg [LVL_W-1:0] level_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] leaf_q;
  reg [DATA_W-1:0] data_q[0:ENTRIES-1];

  // Depth rank for the select, 0 for a leaf, else the table entry's level
  reg [LVL_W-1:0] rank[0:ENTRIES-1];

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      rank[e] = leaf_q[e] ? {LVL_W{1'b0}} : level_q[e];
    end
  end

  // Entry written at the end of this cycle
  reg [ENTRIES-1:0] wr_target_q;

  // Lookup compare
  reg [ENTRIES-1:0] lk_match;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      lk_match[e] = valid_q[e] && (virt_q[e] == lk_virt_i) &&
          (!lk_virt_i || (vmid_q[e] == lk_vmid_i)) && (asid_q[e] == lk_asid_i) &&
          (sv48_q[e] == lk_sv48_i) && (((key_q[e] ^ lk_key_i) & level_mask(level_q[e])) ==
          {VPN_W{1'b0}});
    end
  end

  // A lookup whose compare or select meets an apply cycle of a command that
  // reaches its context answers a miss, because it may have matched an entry
  // that the command clears. Lookups of other contexts go on. An entry
  // rewritten at the end of the compare cycle is dropped from the hits too.
  // The lowest hit of each rank is found in the compare cycle, so the select
  // only picks the deepest rank and reads that entry.
  localparam PICK_W = INDEX_W + 1;

  reg sel_valid_q;
  reg [WALKER_W-1:0] sel_walker_q;
  reg [LEVELS*PICK_W-1:0] sel_match_q;
  reg sel_kill_q;
  reg sel_virt_q;
  reg [VMID_W-1:0] sel_vmid_q;
  reg [ASID_W-1:0] sel_asid_q;
  reg [ENTRIES-1:0] lk_rank_match;
  reg [LEVELS*PICK_W-1:0] lk_rank_pick;

  always @(*) begin
    for (l = 0; l < LEVELS; l = l + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        lk_rank_match[e] = lk_match[e] && !wr_target_q[e] && (rank[e] == l[LVL_W-1:0]);
      end
      lk_rank_pick[l*PICK_W+:PICK_W] = lowest(lk_rank_match);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q  <= 1'b0;
      sel_walker_q <= {WALKER_W{1'b0}};
      sel_match_q  <= {(LEVELS * PICK_W) {1'b0}};
      sel_kill_q   <= 1'b0;
      sel_virt_q   <= 1'b0;
      sel_vmid_q   <= {VMID_W{1'b0}};
      sel_asid_q   <= {ASID_W{1'b0}};
    end else begin
      sel_valid_q  <= lk_valid_i;
      sel_walker_q <= lk_walker_i;
      sel_match_q  <= lk_valid_i ? lk_rank_pick : {(LEVELS * PICK_W) {1'b0}};
      sel_kill_q   <= inv_valid_i && command_reaches(G_STAGE != 0, inv_cmd_i, lk_virt_i, lk_vmid_i,
                                                     lk_asid_i);
      sel_virt_q   <= lk_virt_i;
      sel_vmid_q   <= lk_vmid_i;
      sel_asid_q   <= lk_asid_i;
    end
  end

  // Deepest hit
  reg [INDEX_W:0] sel_pick;
  reg [LVL_W-1:0] sel_level;
  reg sel_leaf;
  reg [DATA_W-1:0] sel_data;
  reg sel_hit;
  wire sel_reached = inv_valid_i && command_reaches(G_STAGE != 0, inv_cmd_i, sel_virt_q, sel_vmid_q,
                                                    sel_asid_q);

  always @(*) begin
    sel_pick = {PICK_W{1'b0}};
    for (l = LEVELS - 1; l >= 0; l = l - 1) begin
      if (sel_match_q[l*PICK_W+INDEX_W]) begin
        sel_pick = sel_match_q[l*PICK_W+:PICK_W];
      end
    end
    sel_data  = data_q[sel_pick[INDEX_W-1:0]];
    sel_level = level_q[sel_pick[INDEX_W-1:0]];
    sel_leaf  = leaf_q[sel_pick[INDEX_W-1:0]];
    sel_hit   = sel_pick[INDEX_W] && !sel_kill_q && !sel_reached;
  end

  reg rsp_valid_q;
  reg [WALKER_W-1:0] rsp_walker_q;
  reg rsp_hit_q;
  reg [LVL_W-1:0] rsp_level_q;
  reg rsp_leaf_q;
  reg [DATA_W-1:0] rsp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_walker_q <= {WALKER_W{1'b0}};
      rsp_hit_q <= 1'b0;
      rsp_level_q <= {LVL_W{1'b0}};
      rsp_leaf_q <= 1'b0;
      rsp_data_q <= {DATA_W{1'b0}};
    end else begin
      rsp_valid_q <= sel_valid_q;
      rsp_walker_q <= sel_walker_q;
      rsp_hit_q <= sel_valid_q && sel_hit;
      rsp_level_q <= sel_level;
      rsp_leaf_q <= sel_leaf;
      rsp_data_q <= sel_data;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_walker_o = rsp_walker_q;
  assign rsp_hit_o = rsp_hit_q;
  assign rsp_level_o = rsp_level_q;
  assign rsp_leaf_o = rsp_leaf_q;
  assign rsp_data_o = rsp_data_q;

  // Fill write stage
  reg wr_valid_q;
  reg wr_moves_q;
  reg wr_virt_q;
  reg [VMID_W-1:0] wr_vmid_q;
  reg [ASID_W-1:0] wr_asid_q;
  reg wr_sv48_q;
  reg [VPN_W-1:0] wr_key_q;
  reg [LVL_W-1:0] wr_level_q;
  reg wr_leaf_q;
  reg [DATA_W-1:0] wr_data_q;
  reg [ENTRIES-1:0] pointer_mask_q;

  // Fill compare against the entries and the write in flight. The caller
  // gives the key masked at the fill's level.
  reg [ENTRIES-1:0] fl_same;
  reg [ENTRIES-1:0] allowed;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      fl_same[e] = valid_q[e] && !wr_target_q[e] && (virt_q[e] == fl_virt_i) &&
          (vmid_q[e] == fl_vmid_i) && (asid_q[e] == fl_asid_i) && (sv48_q[e] == fl_sv48_i) &&
          (level_q[e] == fl_level_i) && (leaf_q[e] == fl_leaf_i) && (key_q[e] == fl_key_i);
      allowed[e] = fl_groups_i[e/GROUP_SIZE] && !wr_target_q[e];
    end
  end

  wire fl_in_flight = wr_valid_q && (wr_virt_q == fl_virt_i) && (wr_vmid_q == fl_vmid_i) &&
      (wr_asid_q == fl_asid_i) && (wr_sv48_q == fl_sv48_i) && (wr_level_q == fl_level_i) &&
      (wr_leaf_q == fl_leaf_i) && (wr_key_q == fl_key_i);

  // Replacement pointer, kept as a mask of the entries at or above it. A fill
  // that took its victim at or after the pointer moves the pointer past the
  // victim in its write cycle, from the write target register. A fill picked
  // in that cycle still sees the pointer before the move, and skips the victim
  // only because the write in flight is never allowed.
  wire [ENTRIES-1:0] wr_above = above_lowest(wr_target_q);

  // Victim: a free allowed entry, else the next allowed one from the pointer,
  // picked from registers beside the key compare. Fills never leave two
  // entries with one tag, so the compare hits one entry at most and is used
  // as the target without a search.
  wire [ENTRIES-1:0] free = allowed & ~valid_q;
  wire [ENTRIES-1:0] from_pointer = allowed & pointer_mask_q;
  wire [ENTRIES-1:0] free_first = free & ~above_lowest(free);
  wire [ENTRIES-1:0] pointer_first = from_pointer & ~above_lowest(from_pointer);
  wire [ENTRIES-1:0] wrap_first = allowed & ~above_lowest(allowed);
  wire fl_same_any = |fl_same;
  wire free_any = |free;
  wire [ENTRIES-1:0] victim = free_any ? free_first : (|from_pointer) ? pointer_first : wrap_first;
  wire [ENTRIES-1:0] target = fl_same_any ? fl_same : victim;
  wire fl_reached = inv_valid_i && command_reaches(G_STAGE != 0, inv_cmd_i, fl_virt_i, fl_vmid_i,
                                                   fl_asid_i);
  wire fl_take = fl_valid_i && !fl_reached && !fl_in_flight && (fl_same_any || (|allowed));
  wire fl_moves = !fl_same_any && !free_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_moves_q <= 1'b0;
      wr_target_q <= {ENTRIES{1'b0}};
      wr_virt_q <= 1'b0;
      wr_vmid_q <= {VMID_W{1'b0}};
      wr_asid_q <= {ASID_W{1'b0}};
      wr_sv48_q <= 1'b0;
      wr_key_q <= {VPN_W{1'b0}};
      wr_level_q <= {LVL_W{1'b0}};
      wr_leaf_q <= 1'b0;
      wr_data_q <= {DATA_W{1'b0}};
      pointer_mask_q <= {ENTRIES{1'b1}};
    end else begin
      wr_valid_q  <= fl_take;
      wr_moves_q  <= fl_take && fl_moves;
      wr_target_q <= fl_take ? target : {ENTRIES{1'b0}};
      if (fl_take) begin
        wr_virt_q  <= fl_virt_i;
        wr_vmid_q  <= fl_vmid_i;
        wr_asid_q  <= fl_asid_i;
        wr_sv48_q  <= fl_sv48_i;
        wr_key_q   <= fl_key_i;
        wr_level_q <= fl_level_i;
        wr_leaf_q  <= fl_leaf_i;
        wr_data_q  <= fl_data_i;
      end
      if (wr_moves_q) begin
        pointer_mask_q <= (|wr_above) ? wr_above : {ENTRIES{1'b1}};
      end
    end
  end

  // Shootdown match
  wire [SDT_W-1:0] inv_type = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  wire inv_virt = inv_cmd_i[SDC_VIRT];
  wire [VMID_W-1:0] inv_vmid = inv_cmd_i[SDC_VMID_LSB+:VMID_W];
  wire [ASID_W-1:0] inv_asid = inv_cmd_i[SDC_ASID_LSB+:ASID_W];
  wire [VPN_W-1:0] inv_page = inv_cmd_i[SDC_ADDR_LSB+12+:VPN_W];
  reg [ENTRIES-1:0] inv_match;
  reg inv_context;
  reg inv_same_asid;
  reg inv_covers;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      inv_context = (virt_q[e] == inv_virt) && (!inv_virt || (vmid_q[e] == inv_vmid));
      inv_same_asid = (asid_q[e] == inv_asid);
      inv_covers = (((key_q[e] ^ inv_page) & level_mask(level_q[e])) == {VPN_W{1'b0}});
      if (G_STAGE != 0) begin
        case (inv_type)
          SDT_VMID: inv_match[e] = inv_virt && (vmid_q[e] == inv_vmid);
          SDT_GPA: inv_match[e] = (vmid_q[e] == inv_vmid) && inv_covers;
          SDT_GLOBAL: inv_match[e] = 1'b1;
          default: inv_match[e] = 1'b0;
        endcase
      end else begin
        case (inv_type)
          SDT_ADDR_ASID: inv_match[e] = inv_context && inv_same_asid && inv_covers;
          SDT_ADDR: inv_match[e] = inv_context && inv_covers;
          SDT_ASID: inv_match[e] = inv_context && inv_same_asid;
          SDT_VMID: inv_match[e] = inv_context;
          SDT_GLOBAL: inv_match[e] = 1'b1;
          default: inv_match[e] = 1'b0;
        endcase
      end
    end
  end

  // Entry state
  // A write that lands in an apply cycle of a command that reaches its
  // context is dropped, so no entry filled from a read made before the
  // command survives it.
  wire wr_reached = command_reaches(G_STAGE != 0, inv_cmd_i, wr_virt_q, wr_vmid_q, wr_asid_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (inv_valid_i && (inv_match[e] || (wr_target_q[e] && wr_reached))) begin
          valid_q[e] <= 1'b0;
        end else if (wr_target_q[e]) begin
          valid_q[e] <= 1'b1;
        end
      end
    end
  end

  // Entry fields are read only under their valid bits
  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (wr_target_q[e]) begin
        virt_q[e]  <= wr_virt_q;
        vmid_q[e]  <= wr_vmid_q;
        asid_q[e]  <= wr_asid_q;
        sv48_q[e]  <= wr_sv48_q;
        key_q[e]   <= wr_key_q;
        level_q[e] <= wr_level_q;
        leaf_q[e]  <= wr_leaf_q;
        data_q[e]  <= wr_data_q;
      end
    end
  end

endmodule
