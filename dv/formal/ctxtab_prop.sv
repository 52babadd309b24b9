// L2 context table: retirement in the apply cycle, lookups and fills that
// resolve only to live numbers, and lookups that the table's change leaves
// alone
module ctxtab_prop #(
    parameter PORTS = 2,
    parameter NUMS  = 128
) (
    clk,
    rst_n,
    lk_valid_i,
    lk_virt_i,
    lk_vmid_i,
    lk_asid_i,
    lk_stale_o,
    lk_hit_a_o,
    lk_num_a_o,
    lk_hit_g_o,
    lk_num_g_o,
    fl_valid_i,
    fl_ok_o,
    fl_num_o,
    inv_valid_i,
    inv_cmd_i,
    live_o,
    ent_valid_q,
    ent_global_q,
    ent_virt_q,
    ent_vmid_q,
    ent_asid_q,
    ent_num_q,
    retired_q
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PORTS-1:0] lk_valid_i;
  input logic [PORTS-1:0] lk_virt_i;
  input logic [PORTS*VMID_W-1:0] lk_vmid_i;
  input logic [PORTS*ASID_W-1:0] lk_asid_i;
  input logic [PORTS-1:0] lk_stale_o;
  input logic [PORTS-1:0] lk_hit_a_o;
  input logic [PORTS*CTXN_W-1:0] lk_num_a_o;
  input logic [PORTS-1:0] lk_hit_g_o;
  input logic [PORTS*CTXN_W-1:0] lk_num_g_o;
  input logic fl_valid_i;
  input logic fl_ok_o;
  input logic [CTXN_W-1:0] fl_num_o;
  input logic inv_valid_i;
  input logic [SDC_W-1:0] inv_cmd_i;
  input logic [NUMS-1:0] live_o;
  input logic [CTXT_ENTRIES-1:0] ent_valid_q;
  input logic [CTXT_ENTRIES-1:0] ent_global_q;
  input logic [CTXT_ENTRIES-1:0] ent_virt_q;
  input logic [VMID_W-1:0] ent_vmid_q[0:CTXT_ENTRIES-1];
  input logic [ASID_W-1:0] ent_asid_q[0:CTXT_ENTRIES-1];
  input logic [CTXN_W-1:0] ent_num_q[0:CTXT_ENTRIES-1];
  input logic [NUMS-1:0] retired_q;

  wire [SDT_W-1:0] cmd_type = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  wire cmd_virt = inv_cmd_i[SDC_VIRT];
  wire [VMID_W-1:0] cmd_vmid = inv_cmd_i[SDC_VMID_LSB+:VMID_W];
  wire [ASID_W-1:0] cmd_asid = inv_cmd_i[SDC_ASID_LSB+:ASID_W];

  // Entries whose translations the command removes, by the table of the
  // interface specification. Address commands leave the numbers live.
  wire retiring = inv_valid_i && (cmd_type == SDT_ASID || cmd_type == SDT_VMID ||
                                  cmd_type == SDT_GPA || cmd_type == SDT_GLOBAL);
  logic [CTXT_ENTRIES-1:0] in_scope;

  logic started = 1'b0;
  logic retired_now_q = 1'b0;
  logic global_q = 1'b0;
  logic [CTXT_ENTRIES-1:0] in_scope_q;
  logic [CTXN_W-1:0] num_at_apply_q[CTXT_ENTRIES];
  logic fill_q = 1'b0;
  logic [CTXN_W-1:0] fill_num_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    retired_now_q <= rst_n && retiring;
    global_q <= rst_n && inv_valid_i && cmd_type == SDT_GLOBAL;
    in_scope_q <= retiring ? in_scope : '0;
    fill_q <= rst_n && fl_valid_i && fl_ok_o;
    fill_num_q <= fl_num_o;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Last cycle's searches, for the rule that one the change of the table
  // leaves alone gives the same result again
  logic running_q = 1'b0;
  logic [PORTS-1:0] kept_q;
  logic [PORTS-1:0] virt_q;
  logic [PORTS*VMID_W-1:0] vmid_q;
  logic [PORTS*ASID_W-1:0] asid_q;
  logic [PORTS-1:0] hit_a_q;
  logic [PORTS*CTXN_W-1:0] num_a_q;
  logic [PORTS-1:0] hit_g_q;
  logic [PORTS*CTXN_W-1:0] num_g_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
    kept_q <= ~lk_stale_o;
    virt_q <= lk_virt_i;
    vmid_q <= lk_vmid_i;
    asid_q <= lk_asid_i;
    hit_a_q <= lk_hit_a_o;
    num_a_q <= lk_num_a_o;
    hit_g_q <= lk_hit_g_o;
    num_g_q <= lk_num_g_o;
  end

  // State invariants: a valid entry holds a live number of its own, a key
  // is held once, and a retired number is not live
  logic [CTXT_ENTRIES-1:0] dead_entry;
  logic [CTXT_ENTRIES-1:0] shared;
  logic [CTXT_ENTRIES-1:0] still_live;
  logic [CTXT_ENTRIES-1:0] fill_retired;

  for (genvar e = 0; e < CTXT_ENTRIES; e++) begin : g_entry
    wire same_context = ent_virt_q[e] == cmd_virt && (!cmd_virt || ent_vmid_q[e] == cmd_vmid);
    logic [CTXT_ENTRIES-1:0] twin;

    always_comb begin
      case (cmd_type)
        SDT_ASID: in_scope[e] = same_context && !ent_global_q[e] && ent_asid_q[e] == cmd_asid;
        SDT_VMID: in_scope[e] = same_context;
        SDT_GPA: in_scope[e] = ent_virt_q[e] && ent_vmid_q[e] == cmd_vmid;
        SDT_GLOBAL: in_scope[e] = 1'b1;
        default: in_scope[e] = 1'b0;
      endcase
      in_scope[e] = in_scope[e] && ent_valid_q[e];
    end

    always_ff @(posedge clk) num_at_apply_q[e] <= ent_num_q[e];

    for (genvar f = 0; f < CTXT_ENTRIES; f++) begin : g_pair
      if (f > e) begin : g_after
        assign twin[f] = ent_valid_q[e] && ent_valid_q[f] && (ent_num_q[e] == ent_num_q[f] ||
            (ent_global_q[e] == ent_global_q[f] && ent_virt_q[e] == ent_virt_q[f] &&
             ent_vmid_q[e] == ent_vmid_q[f] &&
             (ent_global_q[e] || ent_asid_q[e] == ent_asid_q[f])));
      end else begin : g_before
        assign twin[f] = 1'b0;
      end
    end

    assign dead_entry[e] = ent_valid_q[e] && !live_o[ent_num_q[e]];
    assign shared[e] = |twin;
    assign still_live[e] = in_scope_q[e] && live_o[num_at_apply_q[e]];
    assign fill_retired[e] = in_scope_q[e] && num_at_apply_q[e] == fill_num_q;
  end

  always_comb begin
    if (started && rst_n) begin
      p_valid_live : assert (dead_entry == '0);
      p_unique : assert (shared == '0);
      p_retired_not_live : assert ((live_o & retired_q) == '0);

      // Retirement in one cycle
      if (retired_now_q) begin
        p_retired : assert (still_live == '0);
      end
      if (global_q) begin
        p_global_empty : assert (live_o == '0 && ent_valid_q == '0);
      end

      // Lookups resolve to live numbers only, and a fill's number stays live
      // unless a command applied in the fill's cycle retired it
      for (int l = 0; l < PORTS; l++) begin
        if (lk_hit_a_o[l]) assert (live_o[lk_num_a_o[l*CTXN_W+:CTXN_W]]);
        if (lk_hit_g_o[l]) assert (live_o[lk_num_g_o[l*CTXN_W+:CTXN_W]]);
      end
      if (fl_valid_i && fl_ok_o) begin
        p_fill_not_retired : assert (!retired_q[fl_num_o]);
      end

      // A search left alone by the change of the table holds a cycle later
      for (int l = 0; l < PORTS; l++) begin
        if (running_q && kept_q[l] && lk_virt_i[l] == virt_q[l] &&
            lk_vmid_i[l*VMID_W+:VMID_W] == vmid_q[l*VMID_W+:VMID_W] &&
            lk_asid_i[l*ASID_W+:ASID_W] == asid_q[l*ASID_W+:ASID_W]) begin
          assert (lk_hit_a_o[l] == hit_a_q[l] && lk_hit_g_o[l] == hit_g_q[l]);
          if (hit_a_q[l]) assert (lk_num_a_o[l*CTXN_W+:CTXN_W] == num_a_q[l*CTXN_W+:CTXN_W]);
          if (hit_g_q[l]) assert (lk_num_g_o[l*CTXN_W+:CTXN_W] == num_g_q[l*CTXN_W+:CTXN_W]);
        end
      end
      if (fill_q && !global_q && fill_retired == '0) begin
        p_fill_live : assert (live_o[fill_num_q]);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_retire_live : cover (retiring && in_scope != '0 && cmd_type == SDT_ASID);
    end
  end

endmodule

bind skh_l2tlb_ctxtab ctxtab_prop #(
    .PORTS(PORTS),
    .NUMS (NUMS)
) u_ctxtab_prop (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid_i(lk_valid_i),
    .lk_virt_i(lk_virt_i),
    .lk_vmid_i(lk_vmid_i),
    .lk_asid_i(lk_asid_i),
    .lk_stale_o(lk_stale_o),
    .lk_hit_a_o(lk_hit_a_o),
    .lk_num_a_o(lk_num_a_o),
    .lk_hit_g_o(lk_hit_g_o),
    .lk_num_g_o(lk_num_g_o),
    .fl_valid_i(fl_valid_i),
    .fl_ok_o(fl_ok_o),
    .fl_num_o(fl_num_o),
    .inv_valid_i(inv_valid_i),
    .inv_cmd_i(inv_cmd_i),
    .live_o(live_o),
    .ent_valid_q(ent_valid_q),
    .ent_global_q(ent_global_q),
    .ent_virt_q(ent_virt_q),
    .ent_vmid_q(ent_vmid_q),
    .ent_asid_q(ent_asid_q),
    .ent_num_q(ent_num_q),
    .retired_q(retired_q)
);
