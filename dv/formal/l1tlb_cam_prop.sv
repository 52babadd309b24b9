// L1 TLB entry array: cleared in the apply cycle, marked entries reported
module l1tlb_cam_prop #(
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
    fill_valid_i,
    fill_entry_i,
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
  input logic [L1E_W-1:0] entry_q[0:ENTRIES-1];
  input logic fill_valid_i;
  input logic [L1E_W-1:0] fill_entry_i;
  input logic fill_write;
  input logic [ENTRIES-1:0] fill_target;

  logic started = 1'b0;
  logic applied_q = 1'b0;
  logic [SDC_W-1:0] cmd_q;
  logic [ENTRIES-1:0] refilled_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    applied_q <= rst_n && inv_valid_i;
    cmd_q <= inv_cmd_i;
    refilled_q <= fill_write ? fill_target : '0;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The L2 refills pages of 4 KiB, 2 MiB and 1 GiB only
  function automatic logic legal(input logic [L1E_W-1:0] entry);
    legal = entry[L1E_SIZE_LSB+:PGSZ_W] <= PGSZ_1G && entry[L1E_S1SIZE_LSB+:PGSZ_W] <= PGSZ_1G;
  endfunction

  always_comb begin
    if (fill_valid_i) assume (legal(fill_entry_i));
  end

  // Scope by the table of the interface specification. An entry maps an
  // address when the address falls in its stage-1 page.
  function automatic logic covered(input logic [L1E_W-1:0] entry, input logic [SDC_W-1:0] cmd);
    logic [SDT_W-1:0] kind;
    logic same_context;
    logic own_asid;
    logic maps;
    logic [VPN_W-1:0] differ;
    kind   = cmd[SDC_TYPE_LSB+:SDT_W];
    differ = entry[L1E_VPN_LSB+:VPN_W] ^ cmd[SDC_ADDR_LSB+12+:VPN_W];
    case (entry[L1E_S1SIZE_LSB+:PGSZ_W])
      PGSZ_2M: maps = differ[VPN_W-1:9] == '0;
      PGSZ_1G: maps = differ[VPN_W-1:18] == '0;
      default: maps = differ == '0;
    endcase
    same_context = entry[L1E_VIRT] == cmd[SDC_VIRT]
        && (!cmd[SDC_VIRT] || entry[L1E_VMID_LSB+:VMID_W] == cmd[SDC_VMID_LSB+:VMID_W]);
    own_asid = !entry[L1E_GLOBAL] && entry[L1E_ASID_LSB+:ASID_W] == cmd[SDC_ASID_LSB+:ASID_W];
    case (kind)
      SDT_ADDR_ASID: covered = same_context && own_asid && maps;
      SDT_ADDR: covered = same_context && maps;
      SDT_ASID: covered = same_context && own_asid;
      SDT_VMID: covered = same_context;
      SDT_GPA:
      covered = entry[L1E_VIRT] && entry[L1E_VMID_LSB+:VMID_W] == cmd[SDC_VMID_LSB+:VMID_W];
      SDT_GLOBAL: covered = 1'b1;
      default: covered = 1'b0;
    endcase
  endfunction

  logic [ENTRIES-1:0] left_over;
  logic [ENTRIES-1:0] marked_now;
  logic [ENTRIES-1:0] in_scope_now;
  logic [ENTRIES-1:0] odd_size;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      left_over[e] = valid_q[e] && covered(entry_q[e], cmd_q) && !refilled_q[e];
      in_scope_now[e] = valid_q[e] && covered(entry_q[e], inv_cmd_i);
      marked_now[e] = in_scope_now[e] && (mark_q[e] || mark_now[e]);
      odd_size[e] = valid_q[e] && !legal(entry_q[e]);
    end
  end

  // After the apply cycle only a refill written at its edge may be in scope,
  // because the L2 answered that refill after its own apply cycle
  always @(posedge clk) begin
    if (started && rst_n) begin
      p_legal_sizes : assert (odd_size == '0);
      p_cleared : assert (!applied_q || left_over == '0);
      p_marked_reported : assert (!inv_valid_i || marked_now == '0 || inv_marked_o);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_in_scope : cover (inv_valid_i && in_scope_now != '0);
      c_marked : cover (inv_valid_i && marked_now != '0);
    end
  end

endmodule

bind skh_l1tlb_cam l1tlb_cam_prop #(
    .ENTRIES(ENTRIES)
) u_l1tlb_cam_prop (
    .clk(clk),
    .rst_n(rst_n),
    .inv_valid_i(inv_valid_i),
    .inv_cmd_i(inv_cmd_i),
    .inv_marked_o(inv_marked_o),
    .valid_q(valid_q),
    .mark_q(mark_q),
    .mark_now(mark_now),
    .entry_q(entry_q),
    .fill_valid_i(fill_valid_i),
    .fill_entry_i(fill_entry_i),
    .fill_write(fill_write),
    .fill_target(fill_target)
);
