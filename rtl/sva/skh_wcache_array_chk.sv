// Shootdown checks of a walk-cache array
module skh_wcache_array_chk #(
    parameter G_STAGE = 0,
    parameter ENTRIES = 64
) (
    clk,
    rst_n,
    inv_valid_i,
    inv_cmd_i,
    valid_q,
    virt_q,
    vmid_q,
    asid_q,
    key_q,
    level_q,
    wr_target_q,
    lk_virt_i,
    lk_vmid_i,
    lk_asid_i,
    wr_virt_q,
    wr_vmid_q,
    wr_asid_q,
    fl_valid_i,
    fl_same,
    rsp_hit_o
);

  `include "skh_defs.vh"

  localparam LVL_W = 2;

  input logic clk;
  input logic rst_n;
  input logic inv_valid_i;
  input logic [SDC_W-1:0] inv_cmd_i;
  input logic [ENTRIES-1:0] valid_q;
  input logic [ENTRIES-1:0] virt_q;
  input logic [VMID_W-1:0] vmid_q[ENTRIES];
  input logic [ASID_W-1:0] asid_q[ENTRIES];
  input logic [VPN_W-1:0] key_q[ENTRIES];
  input logic [LVL_W-1:0] level_q[ENTRIES];
  input logic [ENTRIES-1:0] wr_target_q;
  input logic lk_virt_i;
  input logic [VMID_W-1:0] lk_vmid_i;
  input logic [ASID_W-1:0] lk_asid_i;
  input logic wr_virt_q;
  input logic [VMID_W-1:0] wr_vmid_q;
  input logic [ASID_W-1:0] wr_asid_q;
  input logic fl_valid_i;
  input logic [ENTRIES-1:0] fl_same;
  input logic rsp_hit_o;

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // The last two commands, and the context of the lookup whose answer shows
  logic [SDC_W-1:0] cmd_q;
  logic [SDC_W-1:0] cmd_2q;
  logic lk_virt_q;
  logic lk_virt_2q;
  logic [VMID_W-1:0] lk_vmid_q;
  logic [VMID_W-1:0] lk_vmid_2q;
  logic [ASID_W-1:0] lk_asid_q;
  logic [ASID_W-1:0] lk_asid_2q;

  always_ff @(posedge clk) begin
    cmd_q <= inv_cmd_i;
    cmd_2q <= cmd_q;
    lk_virt_q <= lk_virt_i;
    lk_virt_2q <= lk_virt_q;
    lk_vmid_q <= lk_vmid_i;
    lk_vmid_2q <= lk_vmid_q;
    lk_asid_q <= lk_asid_i;
    lk_asid_2q <= lk_asid_q;
  end

  // Whether a command can clear an entry of a context, its scope without the page
  function automatic logic reaches(input logic [SDC_W-1:0] cmd, input logic virt,
                                   input logic [VMID_W-1:0] vmid, input logic [ASID_W-1:0] asid);
    logic [SDT_W-1:0] kind;
    logic same_vmid;
    logic same_context;
    logic same_asid;
    kind = cmd[SDC_TYPE_LSB+:SDT_W];
    same_vmid = vmid == cmd[SDC_VMID_LSB+:VMID_W];
    same_context = virt == cmd[SDC_VIRT] && (!cmd[SDC_VIRT] || same_vmid);
    same_asid = asid == cmd[SDC_ASID_LSB+:ASID_W];
    if (kind == SDT_GLOBAL) return 1'b1;
    if (G_STAGE != 0) return (kind == SDT_VMID && cmd[SDC_VIRT] && same_vmid) || (kind == SDT_GPA && same_vmid);
    return same_context && (kind == SDT_ADDR || kind == SDT_VMID ||
                            ((kind == SDT_ADDR_ASID || kind == SDT_ASID) && same_asid));
  endfunction

  // Scope of the last command by the table of the interface specification.
  // An entry of level L keys the page number above its low 9*L bits.
  function automatic logic covered(input int e);
    logic same_context;
    logic holds_page;
    int shift;
    logic [SDT_W-1:0] kind;
    logic [VMID_W-1:0] vmid;
    kind = cmd_q[SDC_TYPE_LSB+:SDT_W];
    vmid = cmd_q[SDC_VMID_LSB+:VMID_W];
    shift = 9 * level_q[e];
    same_context = virt_q[e] == cmd_q[SDC_VIRT] && (!cmd_q[SDC_VIRT] || vmid_q[e] == vmid);
    holds_page = (key_q[e] >> shift) == (cmd_q[SDC_ADDR_LSB+12+:VPN_W] >> shift);
    if (G_STAGE != 0) begin
      case (kind)
        SDT_VMID: return cmd_q[SDC_VIRT] && vmid_q[e] == vmid;
        SDT_GPA: return vmid_q[e] == vmid && holds_page;
        SDT_GLOBAL: return 1'b1;
        default: return 1'b0;
      endcase
    end
    case (kind)
      SDT_ADDR_ASID: return same_context && asid_q[e] == cmd_q[SDC_ASID_LSB+:ASID_W] && holds_page;
      SDT_ADDR: return same_context && holds_page;
      SDT_ASID: return same_context && asid_q[e] == cmd_q[SDC_ASID_LSB+:ASID_W];
      SDT_VMID: return same_context;
      SDT_GLOBAL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  logic [ENTRIES-1:0] left_over;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) left_over[e] = valid_q[e] && covered(e);
  end

  a_cleared_in_apply :
  assert property (inv_valid_i |=> left_over == '0)
  else $error("entries %h still in scope after the apply cycle", left_over);

  // A fill of a context that the command reaches, requested up to the apply
  // cycle, never lands after it
  wire late_write_1 = wr_target_q != '0 && reaches(cmd_q, wr_virt_q, wr_vmid_q, wr_asid_q);
  wire late_write_2 = wr_target_q != '0 && reaches(cmd_2q, wr_virt_q, wr_vmid_q, wr_asid_q);

  a_no_late_write :
  assert property (inv_valid_i |=> !late_write_1 ##1 !late_write_2)
  else $error("walk-cache write landed after the apply cycle");

  // The fill uses its compare as the target, which needs one tag an entry
  a_fill_same_once :
  assert property (fl_valid_i |-> $onehot0(fl_same))
  else $error("fill tag held by entries %h", fl_same);

  // A lookup of a context that the command reaches, compared or selected in
  // the apply cycle, misses
  wire hit_over_1 = rsp_hit_o && reaches(cmd_q, lk_virt_2q, lk_vmid_2q, lk_asid_2q);
  wire hit_over_2 = rsp_hit_o && reaches(cmd_2q, lk_virt_2q, lk_vmid_2q, lk_asid_2q);

  a_miss_over_apply :
  assert property (inv_valid_i |=> !hit_over_1 ##1 !hit_over_2)
  else $error("walk-cache hit answered over an apply cycle");

endmodule

bind skh_wcache_array skh_wcache_array_chk #(
    .G_STAGE(G_STAGE),
    .ENTRIES(ENTRIES)
) u_skh_wcache_array_chk (
    .clk(clk),
    .rst_n(rst_n),
    .inv_valid_i(inv_valid_i),
    .inv_cmd_i(inv_cmd_i),
    .valid_q(valid_q),
    .virt_q(virt_q),
    .vmid_q(vmid_q),
    .asid_q(asid_q),
    .key_q(key_q),
    .level_q(level_q),
    .wr_target_q(wr_target_q),
    .lk_virt_i(lk_virt_i),
    .lk_vmid_i(lk_vmid_i),
    .lk_asid_i(lk_asid_i),
    .wr_virt_q(wr_virt_q),
    .wr_vmid_q(wr_vmid_q),
    .wr_asid_q(wr_asid_q),
    .fl_valid_i(fl_valid_i),
    .fl_same(fl_same),
    .rsp_hit_o(rsp_hit_o)
);
