// Port groups of one core, and the cluster channels

interface skh_core_if (
    input logic clk,
    input logic rst_n
);
  // ITLB lane
  logic               itlb_req_valid;
  logic               itlb_req_ready;
  logic [ 63:0]       itlb_req_vaddr;
  logic               itlb_req_tx;
  logic [  5:0]       itlb_req_tag;
  logic               itlb_rsp_valid;
  logic [  5:0]       itlb_rsp_tag;
  logic [ 47:0]       itlb_rsp_paddr;
  logic [  1:0]       itlb_rsp_fault;
  logic [ 49:0]       itlb_rsp_gpa;
  logic               itlb_rsp_aborted;

  // DTLB lanes
  logic [  1:0]       dtlb_req_valid;
  logic [  1:0]       dtlb_req_ready;
  logic [  1:0][63:0] dtlb_req_vaddr;
  logic [  1:0]       dtlb_req_store;
  logic [  1:0]       dtlb_req_tx;
  logic [  1:0][ 5:0] dtlb_req_tag;
  logic [  1:0]       dtlb_rsp_valid;
  logic [  1:0][ 5:0] dtlb_rsp_tag;
  logic [  1:0][47:0] dtlb_rsp_paddr;
  logic [  1:0][ 1:0] dtlb_rsp_fault;
  logic [  1:0][49:0] dtlb_rsp_gpa;
  logic [  1:0]       dtlb_rsp_aborted;

  logic [200:0]       ctx;

  // Transaction operations and abort events
  logic               txop_valid;
  logic               txop_ready;
  logic [  2:0]       txop_op;
  logic [  7:0]       txop_code;
  logic               txop_rsp_valid;
  logic [  1:0]       txop_rsp_status;
  logic [  2:0]       txop_rsp_depth;
  logic               txab_valid;
  logic [  3:0]       txab_reason;
  logic [  7:0]       txab_code;
  logic               txab_retry;
  logic               txab_token;

  // Transactional accesses
  logic [  1:0]       txa_req_valid;
  logic [  1:0]       txa_req_ready;
  logic [  1:0]       txa_req_store;
  logic [  1:0][47:0] txa_req_addr;
  logic [  1:0][ 1:0] txa_req_size;
  logic [  1:0][63:0] txa_req_wdata;
  logic [  1:0][ 7:0] txa_req_mask;
  logic [  1:0][ 3:0] txa_req_tag;
  logic [  1:0]       txa_rsp_valid;
  logic [  1:0][ 3:0] txa_rsp_tag;
  logic [  1:0][ 1:0] txa_rsp_status;
  logic [  1:0][63:0] txa_rsp_rdata;

  // Shootdowns
  logic               sd_req_valid;
  logic               sd_req_ready;
  logic [  2:0]       sd_req_type;
  logic               sd_req_virt;
  logic [ 13:0]       sd_req_vmid;
  logic [ 15:0]       sd_req_asid;
  logic [ 63:0]       sd_req_addr;
  logic               sd_ack_valid;
  logic               sd_ack_err;
endinterface

interface skh_cluster_if (
    input logic clk,
    input logic rst_n
);
  logic         req_valid;
  logic         req_credit;
  logic [  2:0] req_op;
  logic [ 47:0] req_addr;
  logic [  4:0] req_src;
  logic [  9:0] req_txid;

  logic         wdat_valid;
  logic         wdat_credit;
  logic [255:0] wdat_data;
  logic [ 31:0] wdat_be;
  logic         wdat_last;

  logic         rsp_valid;
  logic [  1:0] rsp_op;
  logic [  9:0] rsp_txid;
  logic [255:0] rsp_data;
  logic         rsp_beat;
  logic         rsp_err;

  logic         snp_valid;
  logic         snp_credit;
  logic [  1:0] snp_op;
  logic [ 41:0] snp_line;
  logic [  4:0] snp_src;
  logic [  5:0] snp_id;

  logic         srsp_valid;
  logic [  5:0] srsp_id;
  logic [  1:0] srsp_resp;
  logic [255:0] srsp_data;
  logic         srsp_beat;

  logic         link_active;
endinterface
