// Stale walks of one walker: no fill or fillable answer before a re-read
module skh_walk_stale_chk (
    clk,
    rst_n,
    alloc_i,
    inv_valid_i,
    inv_cmd_i,
    state_q,
    virt_q,
    vmid_q,
    asid_q,
    vpn_q,
    s1_on_q,
    s1_issued_q,
    s1_level_q,
    s1_leaf_known,
    count_q,
    used_s1_q,
    used_g_q,
    req_valid_o,
    req_ready_i,
    fl_valid_o,
    fl_gstage_o,
    done_valid_o,
    done_fill_o,
    present_i,
    done_i,
    inv_context_q,
    inv_same_asid_q,
    inv_same_region_q,
    inv_same_vmid_q,
    inv_page_held_q
);

  `include "skh_defs.vh"

  localparam LVL_W = 2;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_START = 4'd2;
  localparam [3:0] ST_ISSUE = 4'd6;
  localparam [3:0] ST_WAIT = 4'd7;
  localparam [3:0] ST_CHECK = 4'd8;
  localparam [3:0] ST_UPDATE = 4'd10;

  input logic clk;
  input logic rst_n;
  input logic alloc_i;
  input logic inv_valid_i;
  input logic [SDC_W-1:0] inv_cmd_i;
  input logic [3:0] state_q;
  input logic virt_q;
  input logic [VMID_W-1:0] vmid_q;
  input logic [ASID_W-1:0] asid_q;
  input logic [VPN_W-1:0] vpn_q;
  input logic s1_on_q;
  input logic s1_issued_q;
  input logic [LVL_W-1:0] s1_level_q;
  input logic s1_leaf_known;
  input logic [4:0] count_q;
  input logic used_s1_q;
  input logic used_g_q;
  input logic req_valid_o;
  input logic req_ready_i;
  input logic fl_valid_o;
  input logic fl_gstage_o;
  input logic done_valid_o;
  input logic done_fill_o;
  input logic present_i;
  input logic done_i;
  input logic inv_context_q;
  input logic inv_same_asid_q;
  input logic inv_same_region_q;
  input logic inv_same_vmid_q;
  input logic [3:0] inv_page_held_q;

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Scope by the table of the interface specification. An address command
  // reaches a walk only while its deepest stage-1 PTE, read or in flight,
  // could be the leaf that maps the address.
  wire [SDT_W-1:0] kind = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  wire same_context = virt_q == inv_cmd_i[SDC_VIRT] &&
      (!virt_q || vmid_q == inv_cmd_i[SDC_VMID_LSB+:VMID_W]);
  wire own_asid = asid_q == inv_cmd_i[SDC_ASID_LSB+:ASID_W];
  wire same_region = vpn_q[VPN_W-1:18] == inv_cmd_i[SDC_ADDR_LSB+30+:VPN_W-18];
  wire [VPN_W-1:0] differ = vpn_q ^ inv_cmd_i[SDC_ADDR_LSB+12+:VPN_W];
  logic page_held;
  logic covered;

  always_comb begin
    case (s1_level_q)
      2'd0: page_held = differ == '0;
      2'd1: page_held = differ[VPN_W-1:9] == '0;
      default: page_held = differ[VPN_W-1:18] == '0;
    endcase
  end

  // Compares the walker made a cycle ahead
  a_early_compare :
  assert property (inv_context_q == same_context && inv_same_asid_q == own_asid &&
      inv_same_region_q == same_region &&
      inv_same_vmid_q == (virt_q && vmid_q == inv_cmd_i[SDC_VMID_LSB+:VMID_W]) &&
      inv_page_held_q == {differ[VPN_W-1:27] == '0, differ[VPN_W-1:18] == '0,
      differ[VPN_W-1:9] == '0, differ == '0})
  else $error("shootdown compare made a cycle ahead differs from the command's");

  wire may_map = s1_on_q && s1_issued_q && s1_level_q != 2'd3 && page_held &&
      !(state_q == ST_CHECK && !s1_leaf_known);

  always_comb begin
    case (kind)
      SDT_ADDR_ASID: covered = same_context && own_asid && same_region && may_map;
      SDT_ADDR: covered = same_context && same_region && may_map;
      SDT_ASID: covered = same_context && own_asid;
      SDT_VMID: covered = same_context;
      SDT_GPA: covered = virt_q && vmid_q == inv_cmd_i[SDC_VMID_LSB+:VMID_W];
      SDT_GLOBAL: covered = 1'b1;
      default: covered = 1'b0;
    endcase
  end

  // What a command could have changed
  wire clears_s1 = kind == SDT_ASID || kind == SDT_VMID || kind == SDT_GLOBAL;
  wire clears_g = kind == SDT_VMID || kind == SDT_GPA || kind == SDT_GLOBAL;
  wire reading = state_q == ST_ISSUE || state_q == ST_WAIT || state_q == ST_CHECK ||
      state_q == ST_UPDATE;
  wire holds = count_q != '0 || reading || (used_s1_q && clears_s1) || (used_g_q && clears_g);
  wire in_flight = state_q != ST_IDLE && state_q != ST_LOAD && state_q != ST_START;
  wire hit = inv_valid_i && in_flight && holds && covered;
  wire reread = (req_valid_o && req_ready_i) || state_q == ST_START || state_q == ST_IDLE;

  // Covered since an apply cycle, with no read issued after it. Address
  // commands order leaf PTEs only, so a walk-cache fill of a table PTE that
  // was in flight at their apply cycle is allowed. A command that leaves the
  // G-stage cache alone cannot have changed a G-stage PTE, so it allows a
  // G-stage fill too.
  wire address_kind = kind == SDT_ADDR_ASID || kind == SDT_ADDR;
  logic exposed_q;
  logic exposed_addr_q;
  logic exposed_g_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exposed_q <= 1'b0;
      exposed_addr_q <= 1'b0;
      exposed_g_q <= 1'b0;
    end else begin
      exposed_q <= !alloc_i && ((hit && !address_kind) || (exposed_q && !reread));
      exposed_addr_q <= !alloc_i && ((hit && address_kind) || (exposed_addr_q && !reread));
      exposed_g_q <= !alloc_i && ((hit && clears_g) || (exposed_g_q && !reread));
    end
  end

  a_stale_no_answer :
  assert property ((exposed_q || exposed_addr_q || hit) |-> !(done_valid_o && done_fill_o))
  else $error("fillable result from a walk that a command covered before its re-read");

  a_stale_no_fill :
  assert property (exposed_q && fl_valid_o |-> fl_gstage_o && !exposed_g_q)
  else $error("walk-cache fill from a walk that a command covered before its re-read");

  c_stale_answer :
  cover property ((exposed_q || exposed_addr_q) && done_valid_o);

  // The L2 watches a result from its first offer, which comes a cycle after
  // the L2's apply cycle at the earliest, so a covered walk never shows its
  // result for the first time in our apply cycle
  logic shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= 1'b0;
    end else begin
      shown_q <= present_i && !done_i && !alloc_i;
    end
  end

  a_stale_no_first_offer :
  assert property (hit && !shown_q |-> !done_valid_o)
  else $error("result of a covered walk offered first in the apply cycle");

  c_stale_reread :
  cover property (exposed_q && req_valid_o && req_ready_i);

  c_stale_g_fill :
  cover property (exposed_q && fl_valid_o && fl_gstage_o);

endmodule

bind skh_walk_engine skh_walk_stale_chk u_skh_walk_stale_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_i(alloc_i),
    .inv_valid_i(inv_valid_i),
    .inv_cmd_i(inv_cmd_i),
    .state_q(state_q),
    .virt_q(virt_q),
    .vmid_q(vmid_q),
    .asid_q(asid_q),
    .vpn_q(vpn_q),
    .s1_on_q(s1_on_q),
    .s1_issued_q(s1_issued_q),
    .s1_level_q(s1_level_q),
    .s1_leaf_known(s1_leaf_known),
    .count_q(count_q),
    .used_s1_q(used_s1_q),
    .used_g_q(used_g_q),
    .req_valid_o(req_valid_o),
    .req_ready_i(req_ready_i),
    .fl_valid_o(fl_valid_o),
    .fl_gstage_o(fl_gstage_o),
    .done_valid_o(done_valid_o),
    .done_fill_o(done_fill_o),
    .present_i(present_i),
    .done_i(done_i),
    .inv_context_q(inv_context_q),
    .inv_same_asid_q(inv_same_asid_q),
    .inv_same_region_q(inv_same_region_q),
    .inv_same_vmid_q(inv_same_vmid_q),
    .inv_page_held_q(inv_page_held_q)
);
