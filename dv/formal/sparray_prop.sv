// L2 superpage array: probes, scrubs and global clears
module sparray_prop #(
    parameter NUMS = 128
) (
    clk,
    rst_n,
    pr_valid_i,
    pr_vpn_i,
    pr_scope_i,
    scrub_valid_i,
    scrub_num_i,
    global_clr_i,
    valid_q,
    num_q,
    entry_q,
    fill_write,
    slot
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic pr_valid_i;
  input logic [VPN_W-1:0] pr_vpn_i;
  input logic [NUMS-1:0] pr_scope_i;
  input logic scrub_valid_i;
  input logic [CTXN_W-1:0] scrub_num_i;
  input logic global_clr_i;
  input logic [L2_SP_ENTRIES-1:0] valid_q;
  input logic [L2_SP_ENTRIES*CTXN_W-1:0] num_q;
  input logic [L1E_W-1:0] entry_q[0:L2_SP_ENTRIES-1];
  input logic fill_write;
  input logic [L2_SP_ENTRIES-1:0] slot;

  logic started = 1'b0;
  logic probe_q = 1'b0;
  logic [VPN_W-1:0] probe_vpn_q;
  logic [NUMS-1:0] probe_scope_q;
  logic scrub_q = 1'b0;
  logic [CTXN_W-1:0] scrub_num_q;
  logic global_q = 1'b0;
  logic [L2_SP_ENTRIES-1:0] refilled_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    probe_q <= rst_n && pr_valid_i;
    probe_vpn_q <= pr_vpn_i;
    probe_scope_q <= pr_scope_i;
    scrub_q <= rst_n && scrub_valid_i;
    scrub_num_q <= scrub_num_i;
    global_q <= rst_n && global_clr_i;
    refilled_q <= fill_write ? slot : '0;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // An entry maps the probed address when the address falls in its stage-1
  // page
  function automatic logic maps(input logic [L1E_W-1:0] entry, input logic [VPN_W-1:0] vpn);
    logic [VPN_W-1:0] differ;
    differ = entry[L1E_VPN_LSB+:VPN_W] ^ vpn;
    case (entry[L1E_S1SIZE_LSB+:PGSZ_W])
      PGSZ_2M: maps = differ[VPN_W-1:9] == '0;
      PGSZ_1G: maps = differ[VPN_W-1:18] == '0;
      default: maps = differ == '0;
    endcase
  endfunction

  logic [L2_SP_ENTRIES-1:0] probe_left;
  logic [L2_SP_ENTRIES-1:0] scrub_left;

  always_comb begin
    for (int e = 0; e < L2_SP_ENTRIES; e++) begin
      logic [CTXN_W-1:0] number;
      number = num_q[e*CTXN_W+:CTXN_W];
      probe_left[e] = valid_q[e] && !refilled_q[e] && probe_scope_q[number] &&
          maps(entry_q[e], probe_vpn_q);
      scrub_left[e] = valid_q[e] && !refilled_q[e] && number == scrub_num_q;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      if (probe_q) begin
        p_probe_cleared : assert (probe_left == '0);
      end
      if (scrub_q) begin
        p_scrub_cleared : assert (scrub_left == '0);
      end
      if (global_q) begin
        p_global_cleared : assert (valid_q == '0);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_probe : cover (probe_q && valid_q != '0);
    end
  end

endmodule

bind skh_l2tlb_sparray sparray_prop #(
    .NUMS(NUMS)
) u_sparray_prop (
    .clk(clk),
    .rst_n(rst_n),
    .pr_valid_i(pr_valid_i),
    .pr_vpn_i(pr_vpn_i),
    .pr_scope_i(pr_scope_i),
    .scrub_valid_i(scrub_valid_i),
    .scrub_num_i(scrub_num_i),
    .global_clr_i(global_clr_i),
    .valid_q(valid_q),
    .num_q(num_q),
    .entry_q(entry_q),
    .fill_write(fill_write),
    .slot(slot)
);
