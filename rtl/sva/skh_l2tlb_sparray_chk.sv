// Clearing checks of the L2 superpage array
module skh_l2tlb_sparray_chk #(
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
  input logic [L1E_W-1:0] entry_q[L2_SP_ENTRIES];
  input logic fill_write;
  input logic [L2_SP_ENTRIES-1:0] slot;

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

  logic [VPN_W-1:0] probe_vpn_q;
  logic [NUMS-1:0] probe_scope_q;
  logic [CTXN_W-1:0] scrub_num_q;
  logic [L2_SP_ENTRIES-1:0] refilled_q;
  logic [L2_SP_ENTRIES-1:0] probe_left;
  logic [L2_SP_ENTRIES-1:0] scrub_left;

  always_ff @(posedge clk) begin
    probe_vpn_q <= pr_vpn_i;
    probe_scope_q <= pr_scope_i;
    scrub_num_q <= scrub_num_i;
    refilled_q <= fill_write ? slot : '0;
  end

  // An entry maps the probed address when it falls in its stage-1 page
  always_comb begin
    for (int e = 0; e < L2_SP_ENTRIES; e++) begin
      logic [CTXN_W-1:0] number;
      int shift;
      number = num_q[e*CTXN_W+:CTXN_W];
      shift = page_shift(entry_q[e][L1E_S1SIZE_LSB+:PGSZ_W]);
      probe_left[e] = valid_q[e] && !refilled_q[e] && probe_scope_q[number] &&
          (entry_q[e][L1E_VPN_LSB+:VPN_W] >> shift) == (probe_vpn_q >> shift);
      scrub_left[e] = valid_q[e] && !refilled_q[e] && number == scrub_num_q;
    end
  end

  a_probe_cleared :
  assert property (pr_valid_i |=> probe_left == '0)
  else $error("superpage entries %h in scope after their probe", probe_left);

  a_scrub_cleared :
  assert property (scrub_valid_i |=> scrub_left == '0)
  else $error("superpage entries %h keep a scrubbed number", scrub_left);

  a_global_cleared :
  assert property (global_clr_i |=> valid_q == '0)
  else $error("superpage entries left after a global clear");

endmodule

bind skh_l2tlb_sparray skh_l2tlb_sparray_chk #(
    .NUMS(NUMS)
) u_skh_l2tlb_sparray_chk (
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
