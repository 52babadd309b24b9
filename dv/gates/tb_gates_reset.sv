// Reset of the synthesized netlist from unknown state
// Every flop and RAM word of the netlist starts at x. We hold the inputs idle,
// assert rst_n, and check that every valid, ready, acknowledge, credit and
// interrupt output is known during reset and for RESET_CHECK_CYCLES after it.
`timescale 1ns / 1ps

`ifndef GATES_CORES
`define GATES_CORES 2
`endif

module tb_gates_reset;
  `include "skh_defs.vh"

  localparam int CORES = `GATES_CORES;
  localparam int RESET_CYCLES = 8;
  localparam int RESET_CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n;

  // Inputs
  logic [CORES-1:0] itlb_req_valid = '0;
  logic [CORES*VA_W-1:0] itlb_req_vaddr = '0;
  logic [CORES-1:0] itlb_req_tx = '0;
  logic [CORES*TAG_W-1:0] itlb_req_tag = '0;
  logic [2*CORES-1:0] dtlb_req_valid = '0;
  logic [2*CORES*VA_W-1:0] dtlb_req_vaddr = '0;
  logic [2*CORES-1:0] dtlb_req_store = '0;
  logic [2*CORES-1:0] dtlb_req_tx = '0;
  logic [2*CORES*TAG_W-1:0] dtlb_req_tag = '0;
  logic [CORES*CTX_W-1:0] ctx = '0;
  logic [CORES-1:0] txop_valid = '0;
  logic [CORES*TXOP_W-1:0] txop_op = '0;
  logic [CORES*CODE_W-1:0] txop_code = '0;
  logic [2*CORES-1:0] txa_req_valid = '0;
  logic [2*CORES-1:0] txa_req_store = '0;
  logic [2*CORES*PA_W-1:0] txa_req_addr = '0;
  logic [2*CORES*TXA_SIZE_W-1:0] txa_req_size = '0;
  logic [2*CORES*TXA_DATA_W-1:0] txa_req_wdata = '0;
  logic [2*CORES*TXA_MASK_W-1:0] txa_req_mask = '0;
  logic [2*CORES*TXA_TAG_W-1:0] txa_req_tag = '0;
  logic [CORES-1:0] sd_req_valid = '0;
  logic [CORES*SDT_W-1:0] sd_req_type = '0;
  logic [CORES-1:0] sd_req_virt = '0;
  logic [CORES*VMID_W-1:0] sd_req_vmid = '0;
  logic [CORES*ASID_W-1:0] sd_req_asid = '0;
  logic [CORES*VA_W-1:0] sd_req_addr = '0;
  logic req_credit = 1'b0;
  logic wdat_credit = 1'b0;
  logic rsp_valid = 1'b0;
  logic [RSPOP_W-1:0] rsp_op = '0;
  logic [REQ_ID_W-1:0] rsp_txid = '0;
  logic [BEAT_W-1:0] rsp_data = '0;
  logic rsp_beat = 1'b0;
  logic rsp_err = 1'b0;
  logic snp_valid = 1'b0;
  logic [SNPOP_W-1:0] snp_op = '0;
  logic [LINE_W-1:0] snp_line = '0;
  logic [AGENT_W-1:0] snp_src = '0;
  logic [SNP_ID_W-1:0] snp_id = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_STRB_W-1:0] pstrb = '0;
  logic [APB_PROT_W-1:0] pprot = '0;

  // Control outputs, checked
  wire [CORES-1:0] itlb_req_ready;
  wire [CORES-1:0] itlb_rsp_valid;
  wire [2*CORES-1:0] dtlb_req_ready;
  wire [2*CORES-1:0] dtlb_rsp_valid;
  wire [CORES-1:0] txop_ready;
  wire [CORES-1:0] txop_rsp_valid;
  wire [CORES-1:0] txab_valid;
  wire [2*CORES-1:0] txa_req_ready;
  wire [2*CORES-1:0] txa_rsp_valid;
  wire [CORES-1:0] sd_req_ready;
  wire [CORES-1:0] sd_ack_valid;
  wire req_valid;
  wire wdat_valid;
  wire snp_credit;
  wire srsp_valid;
  wire link_active;
  wire pready;
  wire irq;

  // Payload outputs, left unchecked
  wire [CORES*TAG_W-1:0] itlb_rsp_tag;
  wire [CORES*PA_W-1:0] itlb_rsp_paddr;
  wire [CORES*FLT_W-1:0] itlb_rsp_fault;
  wire [CORES*GPA_W-1:0] itlb_rsp_gpa;
  wire [CORES-1:0] itlb_rsp_aborted;
  wire [2*CORES*TAG_W-1:0] dtlb_rsp_tag;
  wire [2*CORES*PA_W-1:0] dtlb_rsp_paddr;
  wire [2*CORES*FLT_W-1:0] dtlb_rsp_fault;
  wire [2*CORES*GPA_W-1:0] dtlb_rsp_gpa;
  wire [2*CORES-1:0] dtlb_rsp_aborted;
  wire [CORES*TXST_W-1:0] txop_rsp_status;
  wire [CORES*DEPTH_W-1:0] txop_rsp_depth;
  wire [CORES*ABR_W-1:0] txab_reason;
  wire [CORES*CODE_W-1:0] txab_code;
  wire [CORES-1:0] txab_retry;
  wire [CORES-1:0] txab_token;
  wire [2*CORES*TXA_TAG_W-1:0] txa_rsp_tag;
  wire [2*CORES*TXR_W-1:0] txa_rsp_status;
  wire [2*CORES*TXA_DATA_W-1:0] txa_rsp_rdata;
  wire [CORES-1:0] sd_ack_err;
  wire [REQOP_W-1:0] req_op;
  wire [PA_W-1:0] req_addr;
  wire [AGENT_W-1:0] req_src;
  wire [REQ_ID_W-1:0] req_txid;
  wire [BEAT_W-1:0] wdat_data;
  wire [BE_W-1:0] wdat_be;
  wire wdat_last;
  wire [SNP_ID_W-1:0] srsp_id;
  wire [SRSP_W-1:0] srsp_resp;
  wire [BEAT_W-1:0] srsp_data;
  wire srsp_beat;
  wire [APB_DATA_W-1:0] prdata;
  wire pslverr;

  skh_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .itlb_req_valid_i(itlb_req_valid),
      .itlb_req_ready_o(itlb_req_ready),
      .itlb_req_vaddr_i(itlb_req_vaddr),
      .itlb_req_tx_i(itlb_req_tx),
      .itlb_req_tag_i(itlb_req_tag),
      .itlb_rsp_valid_o(itlb_rsp_valid),
      .itlb_rsp_tag_o(itlb_rsp_tag),
      .itlb_rsp_paddr_o(itlb_rsp_paddr),
      .itlb_rsp_fault_o(itlb_rsp_fault),
      .itlb_rsp_gpa_o(itlb_rsp_gpa),
      .itlb_rsp_aborted_o(itlb_rsp_aborted),
      .dtlb_req_valid_i(dtlb_req_valid),
      .dtlb_req_ready_o(dtlb_req_ready),
      .dtlb_req_vaddr_i(dtlb_req_vaddr),
      .dtlb_req_store_i(dtlb_req_store),
      .dtlb_req_tx_i(dtlb_req_tx),
      .dtlb_req_tag_i(dtlb_req_tag),
      .dtlb_rsp_valid_o(dtlb_rsp_valid),
      .dtlb_rsp_tag_o(dtlb_rsp_tag),
      .dtlb_rsp_paddr_o(dtlb_rsp_paddr),
      .dtlb_rsp_fault_o(dtlb_rsp_fault),
      .dtlb_rsp_gpa_o(dtlb_rsp_gpa),
      .dtlb_rsp_aborted_o(dtlb_rsp_aborted),
      .ctx_i(ctx),
      .txop_valid_i(txop_valid),
      .txop_ready_o(txop_ready),
      .txop_op_i(txop_op),
      .txop_code_i(txop_code),
      .txop_rsp_valid_o(txop_rsp_valid),
      .txop_rsp_status_o(txop_rsp_status),
      .txop_rsp_depth_o(txop_rsp_depth),
      .txab_valid_o(txab_valid),
      .txab_reason_o(txab_reason),
      .txab_code_o(txab_code),
      .txab_retry_o(txab_retry),
      .txab_token_o(txab_token),
      .txa_req_valid_i(txa_req_valid),
      .txa_req_ready_o(txa_req_ready),
      .txa_req_store_i(txa_req_store),
      .txa_req_addr_i(txa_req_addr),
      .txa_req_size_i(txa_req_size),
      .txa_req_wdata_i(txa_req_wdata),
      .txa_req_mask_i(txa_req_mask),
      .txa_req_tag_i(txa_req_tag),
      .txa_rsp_valid_o(txa_rsp_valid),
      .txa_rsp_tag_o(txa_rsp_tag),
      .txa_rsp_status_o(txa_rsp_status),
      .txa_rsp_rdata_o(txa_rsp_rdata),
      .sd_req_valid_i(sd_req_valid),
      .sd_req_ready_o(sd_req_ready),
      .sd_req_type_i(sd_req_type),
      .sd_req_virt_i(sd_req_virt),
      .sd_req_vmid_i(sd_req_vmid),
      .sd_req_asid_i(sd_req_asid),
      .sd_req_addr_i(sd_req_addr),
      .sd_ack_valid_o(sd_ack_valid),
      .sd_ack_err_o(sd_ack_err),
      .req_valid_o(req_valid),
      .req_credit_i(req_credit),
      .req_op_o(req_op),
      .req_addr_o(req_addr),
      .req_src_o(req_src),
      .req_txid_o(req_txid),
      .wdat_valid_o(wdat_valid),
      .wdat_credit_i(wdat_credit),
      .wdat_data_o(wdat_data),
      .wdat_be_o(wdat_be),
      .wdat_last_o(wdat_last),
      .rsp_valid_i(rsp_valid),
      .rsp_op_i(rsp_op),
      .rsp_txid_i(rsp_txid),
      .rsp_data_i(rsp_data),
      .rsp_beat_i(rsp_beat),
      .rsp_err_i(rsp_err),
      .snp_valid_i(snp_valid),
      .snp_credit_o(snp_credit),
      .snp_op_i(snp_op),
      .snp_line_i(snp_line),
      .snp_src_i(snp_src),
      .snp_id_i(snp_id),
      .srsp_valid_o(srsp_valid),
      .srsp_id_o(srsp_id),
      .srsp_resp_o(srsp_resp),
      .srsp_data_o(srsp_data),
      .srsp_beat_o(srsp_beat),
      .link_active_o(link_active),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  always #0.9375 clk = ~clk;

  int errors = 0;
  int checks = 0;

  // Names of the control outputs that hold an x or z
  task automatic check_known(string phase, int cycle);
    string unknown;
    unknown = "";
    if ($isunknown(itlb_req_ready)) unknown = {unknown, " itlb_req_ready_o"};
    if ($isunknown(itlb_rsp_valid)) unknown = {unknown, " itlb_rsp_valid_o"};
    if ($isunknown(dtlb_req_ready)) unknown = {unknown, " dtlb_req_ready_o"};
    if ($isunknown(dtlb_rsp_valid)) unknown = {unknown, " dtlb_rsp_valid_o"};
    if ($isunknown(txop_ready)) unknown = {unknown, " txop_ready_o"};
    if ($isunknown(txop_rsp_valid)) unknown = {unknown, " txop_rsp_valid_o"};
    if ($isunknown(txab_valid)) unknown = {unknown, " txab_valid_o"};
    if ($isunknown(txa_req_ready)) unknown = {unknown, " txa_req_ready_o"};
    if ($isunknown(txa_rsp_valid)) unknown = {unknown, " txa_rsp_valid_o"};
    if ($isunknown(sd_req_ready)) unknown = {unknown, " sd_req_ready_o"};
    if ($isunknown(sd_ack_valid)) unknown = {unknown, " sd_ack_valid_o"};
    if ($isunknown(req_valid)) unknown = {unknown, " req_valid_o"};
    if ($isunknown(wdat_valid)) unknown = {unknown, " wdat_valid_o"};
    if ($isunknown(snp_credit)) unknown = {unknown, " snp_credit_o"};
    if ($isunknown(srsp_valid)) unknown = {unknown, " srsp_valid_o"};
    if ($isunknown(link_active)) unknown = {unknown, " link_active_o"};
    if ($isunknown(pready)) unknown = {unknown, " pready_o"};
    if ($isunknown(irq)) unknown = {unknown, " irq_o"};
    checks++;
    if (unknown != "") begin
      errors++;
      if (errors <= 10) $display("ERROR %s cycle %0d: unknown%s", phase, cycle, unknown);
    end
  endtask

  // Reset and release
  initial begin
    rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1;
      check_known("in reset", cycle);
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RESET_CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1;
      check_known("after reset", cycle);
    end
    if (errors == 0 && checks == RESET_CYCLES + RESET_CHECK_CYCLES) begin
      $display("PASS gates_reset: %0d checks, every control output known", checks);
    end else begin
      $error("FAIL gates_reset: %0d of %0d checks saw unknown control outputs", errors, checks);
    end
    $finish;
  end
endmodule
