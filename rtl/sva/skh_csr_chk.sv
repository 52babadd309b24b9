// Assertions for skh_csr
module skh_csr_chk #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    psel_i,
    penable_i,
    pwrite_i,
    pready_o,
    pslverr_o,
    prdata_o,
    irq_o,
    cfg_o,
    err_status_q,
    irq_en_q,
    gpf_susp_q,
    ctrl_write,
    word_q,
    write_q,
    plain_read_q,
    quota_read_q,
    weight_read_q,
    map_read_q,
    mask_read_q,
    part_read_q,
    count_read_q,
    plain_merge_q,
    quota_merge_q,
    weight_merge_q,
    map_merge_q,
    mask_merge_q,
    part_merge_q,
    fault
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;

  input logic psel_i;
  input logic penable_i;
  input logic pwrite_i;
  input logic pready_o;
  input logic pslverr_o;
  input logic [APB_DATA_W-1:0] prdata_o;
  input logic irq_o;
  input logic [CFG_W-1:0] cfg_o;

  input logic [4:0] err_status_q;
  input logic [4:0] irq_en_q;
  input logic gpf_susp_q;
  input logic ctrl_write;

  localparam COUNTERS = 17;
  localparam [11:0] PLAIN_RO = 12'b0101_1010_0011;
  localparam [11:0] PLAIN_RW = 12'b1010_0001_1100;

  input logic [9:0] word_q;
  input logic write_q;
  input logic [11:0] plain_read_q;
  input logic [CORES-1:0] quota_read_q;
  input logic [CORES-1:0] weight_read_q;
  input logic [PT_ENTRIES-1:0] map_read_q;
  input logic [PARTS-1:0] mask_read_q;
  input logic [PARTS-1:0] part_read_q;
  input logic [CORES*COUNTERS-1:0] count_read_q;
  input logic [11:0] plain_merge_q;
  input logic [CORES-1:0] quota_merge_q;
  input logic [CORES-1:0] weight_merge_q;
  input logic [PT_ENTRIES-1:0] map_merge_q;
  input logic [PARTS-1:0] mask_merge_q;
  input logic [PARTS-1:0] part_merge_q;
  input logic fault;


  // Reset
  // The property reads the reset as data, sampled on the falling edge, to
  // check the ready output while it is asserted.
  // verilator lint_off SYNCASYNCNET
  // First rising edge in reset
  // Before it the flops still hold their random start values, so the check
  // begins only once one has been seen.
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  a_reset_not_ready :
  assert property (@(negedge clk) reset_seen_q && !rst_n |-> !pready_o)
  else $error("APB ready in reset");
  // verilator lint_on SYNCASYNCNET

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Transfers
  a_ready_in_access :
  assert property (pready_o |-> $past(psel_i && penable_i))
  else $error("ready without an access in the cycle before");

  a_one_wait_state :
  assert property (psel_i && penable_i && !pready_o |=> pready_o || !(psel_i && penable_i))
  else $error("access not completed after its wait state");

  a_first_cycle_waits :
  assert property (psel_i && !penable_i |=> !pready_o)
  else $error("ready in the first access cycle");

  a_error_with_ready :
  assert property (pslverr_o |-> pready_o)
  else $error("error without ready");

  a_read_data_held :
  assert property (!pready_o |-> $stable(prdata_o))
  else $error("read data changed outside the completion of a transfer");

  a_write_reads_zero :
  assert property (pready_o && pwrite_i |-> prdata_o == '0)
  else $error("read data driven for a write");

  // Interrupt and configuration
  a_irq_level :
  assert property (irq_o == (|(err_status_q & irq_en_q)))
  else $error("interrupt does not follow the enabled error bits");

  a_snoop_limit_cap :
  assert property (cfg_o[CFG_SNP_LIM_LSB+:CFG_SNP_LIM_W] <= 512)
  else $error("snoop-delay limit above 512");

  a_ctrl_cfg :
  assert property (cfg_o[CFG_GPF_SUSP] == gpf_susp_q)
  else $error("GPF_SUSPEND not on the configuration bundle");

  a_ctrl_written :
  assert property (gpf_susp_q != $past(gpf_susp_q) |-> $past(ctrl_write))
  else $error("CTRL changed without a write to it");

  // Setup-phase selects against the address of the transfer
  logic [2:0] low;
  logic core_ok;
  logic in_plain;
  logic in_count;
  logic in_susp;
  logic [11:0] plain_want;
  logic [CORES-1:0] quota_want;
  logic [CORES-1:0] weight_want;
  logic [PT_ENTRIES-1:0] map_want;
  logic [PARTS-1:0] mask_want;
  logic [PARTS-1:0] part_want;
  logic [CORES*COUNTERS-1:0] count_want;
  logic mapped;
  logic read_only;

  always_comb begin
    low = word_q[2:0];
    core_ok = 32'(low) < CORES;
    in_plain = word_q < 10'd12;
    in_count = word_q[9:7] == 3'b010 && 32'(word_q[6:4]) < CORES;
    in_susp = word_q[9:3] == 7'h05 && core_ok;
    plain_want = in_plain ? 12'(1) << word_q : '0;
    quota_want = (word_q[9:3] == 7'h02 && core_ok) ? CORES'(1) << low : '0;
    weight_want = (word_q[9:3] == 7'h03 && core_ok) ? CORES'(1) << low : '0;
    map_want = (word_q[9:3] == 7'h04) ? PT_ENTRIES'(1) << low : '0;
    mask_want = (word_q[9:3] == 7'h06 && !word_q[0]) ? PARTS'(1) << word_q[2:1] : '0;
    part_want = (word_q[9:3] == 7'h06 && word_q[0]) ? PARTS'(1) << word_q[2:1] : '0;
    count_want = '0;
    if (in_count) count_want[32'(word_q[6:4])*COUNTERS+32'(word_q[3:0])] = 1'b1;
    if (in_susp) count_want[32'(low)*COUNTERS+COUNTERS-1] = 1'b1;
    mapped = in_plain || in_count || in_susp || (|{quota_want, weight_want, map_want, mask_want, part_want});
    read_only = |(plain_want & PLAIN_RO);
  end

  a_read_selects :
  assert property (psel_i && penable_i |->
      {plain_read_q, quota_read_q, weight_read_q, map_read_q, mask_read_q, part_read_q, count_read_q}
      == (write_q ? '0 : {plain_want, quota_want, weight_want, map_want, mask_want, part_want, count_want}))
  else $error("read selects disagree with the address of the transfer");

  a_merge_selects :
  assert property (psel_i && penable_i |->
      {plain_merge_q, quota_merge_q, weight_merge_q, map_merge_q, mask_merge_q, part_merge_q}
      == {plain_want & PLAIN_RW, quota_want, weight_want, map_want, mask_want, part_want})
  else $error("merge selects disagree with the address of the transfer");

  a_fault :
  assert property (psel_i && penable_i |-> fault == (!mapped || (write_q && read_only)))
  else $error("error decode disagrees with the address of the transfer");

  for (genvar core = CORES; core < MAX_CORES; core++) begin : g_absent
    a_absent_core :
    assert property (cfg_o[CFG_CQ_LSB+core*QUOTA_W+:QUOTA_W] == '0
        && cfg_o[CFG_WT_LSB+core*WEIGHT_W+:WEIGHT_W] == '0)
    else $error("quota or weight for absent core %0d", core);
  end

endmodule

bind skh_csr skh_csr_chk #(
    .CORES(CORES)
) u_skh_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .prdata_o(prdata_o),
    .irq_o(irq_o),
    .cfg_o(cfg_o),
    .err_status_q(err_status_q),
    .irq_en_q(irq_en_q),
    .gpf_susp_q(gpf_susp_q),
    .ctrl_write(write_go && word == W_CTRL),
    .word_q(word_q),
    .write_q(write_q),
    .plain_read_q(plain_read_q),
    .quota_read_q(quota_read_q),
    .weight_read_q(weight_read_q),
    .map_read_q(map_read_q),
    .mask_read_q(mask_read_q),
    .part_read_q(part_read_q),
    .count_read_q(count_read_q),
    .plain_merge_q(plain_merge_q),
    .quota_merge_q(quota_merge_q),
    .weight_merge_q(weight_merge_q),
    .map_merge_q(map_merge_q),
    .mask_merge_q(mask_merge_q),
    .part_merge_q(part_merge_q),
    .fault(fault)
);
