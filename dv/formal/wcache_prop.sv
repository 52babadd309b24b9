// Walk-cache clears in the apply cycle, bound into each array
module wcache_prop #(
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
  input logic [VMID_W-1:0] vmid_q[0:ENTRIES-1];
  input logic [ASID_W-1:0] asid_q[0:ENTRIES-1];
  input logic [VPN_W-1:0] key_q[0:ENTRIES-1];
  input logic [LVL_W-1:0] level_q[0:ENTRIES-1];
  input logic [ENTRIES-1:0] wr_target_q;
  input logic lk_virt_i;
  input logic [VMID_W-1:0] lk_vmid_i;
  input logic [ASID_W-1:0] lk_asid_i;
  input logic wr_virt_q;
  input logic [VMID_W-1:0] wr_vmid_q;
  input logic [ASID_W-1:0] wr_asid_q;
  input logic rsp_hit_o;

  // The last two commands applied
  logic started = 1'b0;
  logic applied_q = 1'b0;
  logic applied_2q = 1'b0;
  logic [SDC_W-1:0] cmd_q;
  logic [SDC_W-1:0] cmd_2q;
  logic lk_virt_q;
  logic lk_virt_2q;
  logic [VMID_W-1:0] lk_vmid_q;
  logic [VMID_W-1:0] lk_vmid_2q;
  logic [ASID_W-1:0] lk_asid_q;
  logic [ASID_W-1:0] lk_asid_2q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    applied_q <= rst_n && inv_valid_i;
    applied_2q <= rst_n && applied_q;
    cmd_q <= inv_cmd_i;
    cmd_2q <= cmd_q;
    lk_virt_q <= lk_virt_i;
    lk_virt_2q <= lk_virt_q;
    lk_vmid_q <= lk_vmid_i;
    lk_vmid_2q <= lk_vmid_q;
    lk_asid_q <= lk_asid_i;
    lk_asid_2q <= lk_asid_q;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  wire [SDT_W-1:0] cmd_type = cmd_q[SDC_TYPE_LSB+:SDT_W];
  wire cmd_virt = cmd_q[SDC_VIRT];
  wire [VMID_W-1:0] cmd_vmid = cmd_q[SDC_VMID_LSB+:VMID_W];
  wire [ASID_W-1:0] cmd_asid = cmd_q[SDC_ASID_LSB+:ASID_W];
  wire [VPN_W-1:0] cmd_page = cmd_q[SDC_ADDR_LSB+12+:VPN_W];

  // Scope of the command by the table of the interface specification. An
  // entry of level L keys the page number above its low 9*L bits.
  function automatic logic covered(input int e);
    logic same_context;
    logic holds_page;
    logic [VPN_W-1:0] differ;
    differ = key_q[e] ^ cmd_page;
    case (level_q[e])
      2'd0: holds_page = differ == '0;
      2'd1: holds_page = differ[VPN_W-1:9] == '0;
      2'd2: holds_page = differ[VPN_W-1:18] == '0;
      default: holds_page = differ[VPN_W-1:27] == '0;
    endcase
    same_context = (virt_q[e] == cmd_virt) && (!cmd_virt || vmid_q[e] == cmd_vmid);
    if (G_STAGE != 0) begin
      case (cmd_type)
        SDT_VMID: covered = cmd_virt && vmid_q[e] == cmd_vmid;
        SDT_GPA: covered = vmid_q[e] == cmd_vmid && holds_page;
        SDT_GLOBAL: covered = 1'b1;
        default: covered = 1'b0;
      endcase
    end else begin
      case (cmd_type)
        SDT_ADDR_ASID: covered = same_context && asid_q[e] == cmd_asid && holds_page;
        SDT_ADDR: covered = same_context && holds_page;
        SDT_ASID: covered = same_context && asid_q[e] == cmd_asid;
        SDT_VMID: covered = same_context;
        SDT_GLOBAL: covered = 1'b1;
        default: covered = 1'b0;
      endcase
    end
  endfunction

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

  logic [ENTRIES-1:0] left_over;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      left_over[e] = valid_q[e] && covered(e);
    end
  end

  // In the cycle after an apply cycle no entry in scope is valid, and no
  // fill of a context that the command reaches, requested before it, lands
  // then or in the cycle after. A lookup of such a context that met an
  // apply cycle in its compare or select answers a miss.
  wire write_reached_1 = wr_target_q != '0 && reaches(cmd_q, wr_virt_q, wr_vmid_q, wr_asid_q);
  wire write_reached_2 = wr_target_q != '0 && reaches(cmd_2q, wr_virt_q, wr_vmid_q, wr_asid_q);
  wire hit_reached_1 = rsp_hit_o && reaches(cmd_q, lk_virt_2q, lk_vmid_2q, lk_asid_2q);
  wire hit_reached_2 = rsp_hit_o && reaches(cmd_2q, lk_virt_2q, lk_vmid_2q, lk_asid_2q);

  always_comb begin
    if (started && rst_n) begin
      if (applied_q) begin
        p_cleared : assert (left_over == '0);
        p_no_write_after_apply : assert (!write_reached_1);
        p_miss_over_select : assert (!hit_reached_1);
      end
      if (applied_2q) begin
        p_no_write_two_after : assert (!write_reached_2);
        p_miss_over_compare : assert (!hit_reached_2);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_cleared : cover (applied_q && cmd_type == SDT_ADDR_ASID && valid_q != '0);
    end
  end

endmodule

bind skh_wcache_array wcache_prop #(
    .G_STAGE(G_STAGE),
    .ENTRIES(ENTRIES)
) u_wcache_prop (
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
    .rsp_hit_o(rsp_hit_o)
);
