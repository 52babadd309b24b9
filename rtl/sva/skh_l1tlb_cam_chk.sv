// Shootdown checks of an L1 TLB entry array
module skh_l1tlb_cam_chk #(
    parameter ENTRIES = 48
) (
    clk,
    rst_n,
    inv_valid_i,
    inv_cmd_i,
    inv_marked_o,
    valid_q,
    mark_q,
    mark_now,
    entry_q,
    fill_write,
    fill_target
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic inv_valid_i;
  input logic [SDC_W-1:0] inv_cmd_i;
  input logic inv_marked_o;
  input logic [ENTRIES-1:0] valid_q;
  input logic [ENTRIES-1:0] mark_q;
  input logic [ENTRIES-1:0] mark_now;
  input logic [L1E_W-1:0] entry_q[ENTRIES];
  input logic fill_write;
  input logic [ENTRIES-1:0] fill_target;

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  function automatic int page_shift(input logic [PGSZ_W-1:0] size);
    case (size)
      PGSZ_2M: return 9;
      PGSZ_1G: return 18;
      default: return 0;
    endcase
  endfunction

  // Scope of a command by the table of the interface specification. An
  // entry maps an address when the address falls in its stage-1 page.
  function automatic logic covered(input logic [L1E_W-1:0] entry, input logic [SDC_W-1:0] cmd);
    logic same_context;
    logic own_asid;
    logic maps;
    int   shift;
    shift = page_shift(entry[L1E_S1SIZE_LSB+:PGSZ_W]);
    same_context = entry[L1E_VIRT] == cmd[SDC_VIRT]
        && (!cmd[SDC_VIRT] || entry[L1E_VMID_LSB+:VMID_W] == cmd[SDC_VMID_LSB+:VMID_W]);
    own_asid = !entry[L1E_GLOBAL] && entry[L1E_ASID_LSB+:ASID_W] == cmd[SDC_ASID_LSB+:ASID_W];
    maps = (entry[L1E_VPN_LSB+:VPN_W] >> shift) == (cmd[SDC_ADDR_LSB+12+:VPN_W] >> shift);
    case (cmd[SDC_TYPE_LSB+:SDT_W])
      SDT_ADDR_ASID: return same_context && own_asid && maps;
      SDT_ADDR: return same_context && maps;
      SDT_ASID: return same_context && own_asid;
      SDT_VMID: return same_context;
      SDT_GPA: return entry[L1E_VIRT] && entry[L1E_VMID_LSB+:VMID_W] == cmd[SDC_VMID_LSB+:VMID_W];
      SDT_GLOBAL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  logic [  SDC_W-1:0] cmd_q;
  logic [ENTRIES-1:0] refilled_q;
  logic [ENTRIES-1:0] left_over;
  logic [ENTRIES-1:0] marked_now;

  always_ff @(posedge clk) begin
    cmd_q <= inv_cmd_i;
    refilled_q <= fill_write ? fill_target : '0;
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      left_over[e]  = valid_q[e] && covered(entry_q[e], cmd_q) && !refilled_q[e];
      marked_now[e] = valid_q[e] && (mark_q[e] || mark_now[e]) && covered(entry_q[e], inv_cmd_i);
    end
  end

  // Only a refill written at the apply edge may be in scope after it, because
  // the L2 answered that refill after its own apply cycle
  a_cleared_in_apply :
  assert property (inv_valid_i |=> left_over == '0)
  else $error("entries %h still in scope after the apply cycle", left_over);

  a_marked_reported :
  assert property (inv_valid_i && marked_now != '0 |-> inv_marked_o)
  else $error("marked entries %h in scope not reported", marked_now);

endmodule

bind skh_l1tlb_cam skh_l1tlb_cam_chk #(
    .ENTRIES(ENTRIES)
) u_skh_l1tlb_cam_chk (
    .clk(clk),
    .rst_n(rst_n),
    .inv_valid_i(inv_valid_i),
    .inv_cmd_i(inv_cmd_i),
    .inv_marked_o(inv_marked_o),
    .valid_q(valid_q),
    .mark_q(mark_q),
    .mark_now(mark_now),
    .entry_q(entry_q),
    .fill_write(fill_write),
    .fill_target(fill_target)
);
