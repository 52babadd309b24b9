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
    ctrl_write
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
    .ctrl_write(write_go && word == W_CTRL)
);
