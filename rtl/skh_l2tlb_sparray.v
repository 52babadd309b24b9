// L2 TLB superpage array
// Holds the translations whose stage-1 leaf is 2 MiB or 1 GiB, fully
// associative in flops, in eight groups of four. Every lane searches it in its
// RAM read cycle and takes the entry one cycle later. Lookups match at the
// combined size and address probes at the stage-1 size, so one search still
// catches a guest superpage that the G-stage split into 4 KiB pieces.
module skh_l2tlb_sparray (
    clk,
    rst_n,
    lk_valid_i,
    lk_vpn_i,
    lk_hit_a_i,
    lk_num_a_i,
    lk_hit_g_i,
    lk_num_g_i,
    lk_s1en_i,
    rs_hit_o,
    rs_entry_o,
    rs_gppn_o,
    pr_valid_i,
    pr_vpn_i,
    pr_scope_i,
    fl_valid_i,
    fl_ok_i,
    fl_entry_i,
    fl_gppn_i,
    fl_num_i,
    fl_group_mask_i,
    scrub_valid_i,
    scrub_num_i,
    global_clr_i
);

  `include "skh_defs.vh"

  localparam LANES = L2_BANKS;
  localparam SP_W = $clog2(L2_SP_ENTRIES);
  localparam GROUP_SIZE = L2_SP_ENTRIES / GROUPS;
  localparam LOW_2M = 9;
  localparam LOW_1G = 18;
  localparam NUMS = 1 << CTXN_W;

  input wire clk;
  input wire rst_n;

  // Lookup search in the read cycle
  input wire [LANES-1:0] lk_valid_i;
  input wire [LANES*VPN_W-1:0] lk_vpn_i;
  input wire [LANES-1:0] lk_hit_a_i;
  input wire [LANES*CTXN_W-1:0] lk_num_a_i;
  input wire [LANES-1:0] lk_hit_g_i;
  input wire [LANES*CTXN_W-1:0] lk_num_g_i;
  input wire [LANES-1:0] lk_s1en_i;

  // Selected entry one cycle later
  output reg [LANES-1:0] rs_hit_o;
  output reg [LANES*L1E_W-1:0] rs_entry_o;
  output reg [LANES*GPPN_W-1:0] rs_gppn_o;

  // Address shootdown
  input wire pr_valid_i;
  input wire [VPN_W-1:0] pr_vpn_i;
  input wire [NUMS-1:0] pr_scope_i;

  // Fill
  input wire fl_valid_i;
  input wire fl_ok_i;
  input wire [L1E_W-1:0] fl_entry_i;
  input wire [GPPN_W-1:0] fl_gppn_i;
  input wire [CTXN_W-1:0] fl_num_i;
  input wire [GROUPS-1:0] fl_group_mask_i;

  // Clearing
  input wire scrub_valid_i;
  input wire [CTXN_W-1:0] scrub_num_i;
  input wire global_clr_i;

  integer e;
  integer l;

  reg [L2_SP_ENTRIES-1:0] valid_q;
  reg [L2_SP_ENTRIES*CTXN_W-1:0] num_q;
  reg [L1E_W-1:0] entry_q[0:L2_SP_ENTRIES-1];
  reg [GPPN_W-1:0] gppn_q[0:L2_SP_ENTRIES-1];
  reg [SP_W-1:0] next_q;

  // Page number with the offset bits of a page size cleared
  function automatic [VPN_W-1:0] page_base;
    input [VPN_W-1:0] vpn;
    input [PGSZ_W-1:0] size;
    begin
      case (size)
        PGSZ_2M: page_base = {vpn[VPN_W-1:LOW_2M], {LOW_2M{1'b0}}};
        PGSZ_1G: page_base = {vpn[VPN_W-1:LOW_1G], {LOW_1G{1'b0}}};
        default: page_base = vpn;
      endcase
    end
  endfunction

  // Lookup match
  reg [L2_SP_ENTRIES-1:0] lk_match[0:LANES-1];
  reg [CTXN_W-1:0] ent_num;
  reg [L1E_W-1:0] ent;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
        ent_num = num_q[e*CTXN_W+:CTXN_W];
        ent = entry_q[e];
        lk_match[l][e] = lk_valid_i[l] && valid_q[e] &&
            ((lk_hit_a_i[l] && (ent_num == lk_num_a_i[l*CTXN_W+:CTXN_W])) ||
             (lk_hit_g_i[l] && (ent_num == lk_num_g_i[l*CTXN_W+:CTXN_W]))) &&
            (ent[L1E_S1EN] == lk_s1en_i[l]) &&
            (page_base(lk_vpn_i[l*VPN_W+:VPN_W], ent[L1E_SIZE_LSB+:PGSZ_W]) ==
            ent[L1E_VPN_LSB+:VPN_W]);
      end
    end
  end

  // Probe match at the stage-1 size
  reg [L2_SP_ENTRIES-1:0] pr_match;

  always @(*) begin
    for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
      pr_match[e] = pr_valid_i && valid_q[e] && pr_scope_i[num_q[e*CTXN_W+:CTXN_W]] &&
          (page_base(pr_vpn_i, entry_q[e][L1E_S1SIZE_LSB+:PGSZ_W]) ==
           page_base(entry_q[e][L1E_VPN_LSB+:VPN_W], entry_q[e][L1E_S1SIZE_LSB+:PGSZ_W]));
    end
  end

  `include "skh_first_set.vh"

  // Page compare of the fill, one cycle early. The fill engine holds its
  // entry from the context search to the write, and only it writes the array,
  // so the compare made in the search cycle still holds when the fill comes.
  reg [L2_SP_ENTRIES-1:0] same_vpn_q;

  always @(posedge clk) begin
    for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
      same_vpn_q[e] <= (entry_q[e][L1E_VPN_LSB+:VPN_W] == fl_entry_i[L1E_VPN_LSB+:VPN_W]) &&
          (entry_q[e][L1E_SIZE_LSB+:PGSZ_W] == fl_entry_i[L1E_SIZE_LSB+:PGSZ_W]);
    end
  end

  // Fill slot: the same page of the same context, else a free entry, else the
  // next entry from the rotating pointer, all inside the allowed groups. The
  // first of each pool is found in parallel, and only the same-page pool waits
  // for the context number.
  reg [L2_SP_ENTRIES-1:0] allowed;
  reg [L2_SP_ENTRIES-1:0] same_page;
  reg [L2_SP_ENTRIES-1:0] free;
  reg [L2_SP_ENTRIES-1:0] later;
  reg [L2_SP_ENTRIES-1:0] slot;
  // Padded pick, of which only the low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FIRST_SET_W-1:0] slot_first;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SP_W-1:0] slot_index;

  always @(*) begin
    for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
      allowed[e] = fl_group_mask_i[e/GROUP_SIZE];
      same_page[e] = valid_q[e] && same_vpn_q[e] && (num_q[e*CTXN_W+:CTXN_W] == fl_num_i);
      later[e] = allowed[e] && (e >= next_q);
    end
    free = allowed & ~valid_q;
    if (|same_page) begin
      slot_first = first_set({{(FIRST_SET_W - L2_SP_ENTRIES) {1'b0}}, same_page});
    end else if (|free) begin
      slot_first = first_set({{(FIRST_SET_W - L2_SP_ENTRIES) {1'b0}}, free});
    end else if (|later) begin
      slot_first = first_set({{(FIRST_SET_W - L2_SP_ENTRIES) {1'b0}}, later});
    end else begin
      slot_first = first_set({{(FIRST_SET_W - L2_SP_ENTRIES) {1'b0}}, allowed});
    end
    slot = slot_first[L2_SP_ENTRIES-1:0];
    slot_index = {SP_W{1'b0}};
    for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
      if (slot[e]) begin
        slot_index = slot_index | e[SP_W-1:0];
      end
    end
  end

  wire fill_write;

  assign fill_write = fl_valid_i && fl_ok_i && ((|same_page) || (|allowed));

  // Valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {L2_SP_ENTRIES{1'b0}};
      next_q  <= {SP_W{1'b0}};
    end else begin
      for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
        if (fill_write && !global_clr_i && slot[e]) begin
          valid_q[e] <= 1'b1;
        end else if (global_clr_i || pr_match[e] ||
                     (scrub_valid_i && (num_q[e*CTXN_W+:CTXN_W] == scrub_num_i))) begin
          valid_q[e] <= 1'b0;
        end
      end
      if (fill_write && !global_clr_i) begin
        next_q <= slot_index + {{(SP_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Entry contents
  always @(posedge clk) begin
    for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
      if (fill_write && slot[e]) begin
        num_q[e*CTXN_W+:CTXN_W] <= fl_num_i;
        entry_q[e] <= fl_entry_i;
        gppn_q[e] <= fl_gppn_i;
      end
    end
  end

  // Hits held for the select cycle. We drop an entry refilled under a held
  // hit, because the select would read the new contents.
  reg [L2_SP_ENTRIES-1:0] hit_q[0:LANES-1];
  reg [L2_SP_ENTRIES-1:0] overwrite;

  always @(*) begin
    overwrite = {L2_SP_ENTRIES{1'b0}};
    if (fill_write) begin
      overwrite = slot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < LANES; l = l + 1) begin
        hit_q[l] <= {L2_SP_ENTRIES{1'b0}};
      end
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        hit_q[l] <= lk_match[l] & ~overwrite;
      end
    end
  end

  // Select
  reg [L2_SP_ENTRIES-1:0] first;

  always @(*) begin
    rs_hit_o   = {LANES{1'b0}};
    rs_entry_o = {LANES * L1E_W{1'b0}};
    rs_gppn_o  = {LANES * GPPN_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      first = hit_q[l] & (~hit_q[l] + {{(L2_SP_ENTRIES - 1) {1'b0}}, 1'b1});
      rs_hit_o[l] = |hit_q[l];
      for (e = 0; e < L2_SP_ENTRIES; e = e + 1) begin
        if (first[e]) begin
          rs_entry_o[l*L1E_W+:L1E_W]  = rs_entry_o[l*L1E_W+:L1E_W] | entry_q[e];
          rs_gppn_o[l*GPPN_W+:GPPN_W] = rs_gppn_o[l*GPPN_W+:GPPN_W] | gppn_q[e];
        end
      end
    end
  end

endmodule
