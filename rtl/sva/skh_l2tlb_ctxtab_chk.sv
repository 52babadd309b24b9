// Retirement checks of the L2 context table
module skh_l2tlb_ctxtab_chk #(
    parameter PORTS = 4,
    parameter NUMS  = 128
) (
    clk,
    rst_n,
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
  input logic [VMID_W-1:0] ent_vmid_q[CTXT_ENTRIES];
  input logic [ASID_W-1:0] ent_asid_q[CTXT_ENTRIES];
  input logic [CTXN_W-1:0] ent_num_q[CTXT_ENTRIES];
  input logic [NUMS-1:0] retired_q;

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  wire [SDT_W-1:0] cmd_type = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  wire cmd_virt = inv_cmd_i[SDC_VIRT];
  wire [VMID_W-1:0] cmd_vmid = inv_cmd_i[SDC_VMID_LSB+:VMID_W];
  wire [ASID_W-1:0] cmd_asid = inv_cmd_i[SDC_ASID_LSB+:ASID_W];
  wire retiring = inv_valid_i && (cmd_type == SDT_ASID || cmd_type == SDT_VMID ||
                                  cmd_type == SDT_GPA || cmd_type == SDT_GLOBAL);

  // Numbers of the entries in the scope of a retiring command, by the table
  // of the interface specification
  logic [NUMS-1:0] scope_nums;
  logic [NUMS-1:0] scope_nums_q;
  logic fill_q;
  logic [CTXN_W-1:0] fill_num_q;
  logic dead_entry;
  logic shared;
  logic lookup_dead;

  always_comb begin
    scope_nums = '0;
    dead_entry = 1'b0;
    shared = 1'b0;
    for (int e = 0; e < CTXT_ENTRIES; e++) begin
      logic same_context;
      logic in_scope;
      same_context = ent_virt_q[e] == cmd_virt && (!cmd_virt || ent_vmid_q[e] == cmd_vmid);
      case (cmd_type)
        SDT_ASID: in_scope = same_context && !ent_global_q[e] && ent_asid_q[e] == cmd_asid;
        SDT_VMID: in_scope = same_context;
        SDT_GPA: in_scope = ent_virt_q[e] && ent_vmid_q[e] == cmd_vmid;
        SDT_GLOBAL: in_scope = 1'b1;
        default: in_scope = 1'b0;
      endcase
      if (retiring && ent_valid_q[e] && in_scope) scope_nums[ent_num_q[e]] = 1'b1;
      if (ent_valid_q[e] && !live_o[ent_num_q[e]]) dead_entry = 1'b1;
      for (int f = e + 1; f < CTXT_ENTRIES; f++) begin
        if (ent_valid_q[e] && ent_valid_q[f] && (ent_num_q[e] == ent_num_q[f] ||
            (ent_global_q[e] == ent_global_q[f] && ent_virt_q[e] == ent_virt_q[f] &&
             ent_vmid_q[e] == ent_vmid_q[f] && (ent_global_q[e] || ent_asid_q[e] == ent_asid_q[f]))))
        begin
          shared = 1'b1;
        end
      end
    end
    lookup_dead = 1'b0;
    for (int l = 0; l < PORTS; l++) begin
      if (lk_hit_a_o[l] && !live_o[lk_num_a_o[l*CTXN_W+:CTXN_W]]) lookup_dead = 1'b1;
      if (lk_hit_g_o[l] && !live_o[lk_num_g_o[l*CTXN_W+:CTXN_W]]) lookup_dead = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else begin
      fill_q <= fl_valid_i && fl_ok_o;
    end
  end

  always_ff @(posedge clk) begin
    scope_nums_q <= scope_nums;
    fill_num_q   <= fl_num_o;
  end

  a_valid_live :
  assert property (!dead_entry)
  else $error("a valid context entry holds a number that is not live");

  a_unique :
  assert property (!shared)
  else $error("two valid context entries share a key or a number");

  a_retired_not_live :
  assert property ((live_o & retired_q) == '0)
  else $error("numbers %h both live and retired", live_o & retired_q);

  a_retired_in_apply :
  assert property (retiring |=> (live_o & scope_nums_q) == '0)
  else $error("numbers %h live after the apply cycle", live_o & scope_nums_q);

  a_global_empty :
  assert property (inv_valid_i && cmd_type == SDT_GLOBAL |=> live_o == '0 && ent_valid_q == '0)
  else $error("context table not empty after a GLOBAL command");

  a_lookup_live :
  assert property (!lookup_dead)
  else $error("a lookup resolved to a number that is not live");

  a_fill_not_retired :
  assert property (fl_valid_i && fl_ok_o |-> !retired_q[fl_num_o])
  else $error("a fill resolved to retired number %0d", fl_num_o);

  a_fill_live :
  assert property (fill_q && !$past(
      inv_valid_i && cmd_type == SDT_GLOBAL
  ) && !scope_nums_q[fill_num_q] |-> live_o[fill_num_q])
  else $error("the number %0d of a fill died without a command", fill_num_q);

endmodule

bind skh_l2tlb_ctxtab skh_l2tlb_ctxtab_chk #(
    .PORTS(PORTS),
    .NUMS (NUMS)
) u_skh_l2tlb_ctxtab_chk (
    .clk(clk),
    .rst_n(rst_n),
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
