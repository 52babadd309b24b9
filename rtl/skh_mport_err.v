// Error reports of the memory port
// Every request on REQ takes an entry with its id, opcode, core and address
// until its response has ended, so that a response with the error flag can be
// reported with the address it failed on. The home holds at most 63 REQ
// credits, so 64 entries never run out. Each failed response is reported once.
module skh_mport_err (
    clk,
    rst_n,
    req_valid_i,
    req_op_i,
    req_addr_i,
    req_core_i,
    req_txid_i,
    rsp_valid_i,
    rsp_op_i,
    rsp_txid_i,
    rsp_err_i,
    err_valid_o,
    err_kind_o,
    err_core_o,
    err_addr_o
);

  `include "skh_defs.vh"

  localparam ENTRIES = 64;
  localparam ADDR_LSB = 3;
  localparam ADDR_W = PA_W - ADDR_LSB;

  input wire clk;
  input wire rst_n;

  // Requests as they leave on REQ
  input wire req_valid_i;
  input wire [REQOP_W-1:0] req_op_i;
  input wire [PA_W-1:0] req_addr_i;
  input wire [CORE_W-1:0] req_core_i;
  input wire [REQ_ID_W-1:0] req_txid_i;

  // Registered response beats
  input wire rsp_valid_i;
  input wire [RSPOP_W-1:0] rsp_op_i;
  input wire [REQ_ID_W-1:0] rsp_txid_i;
  input wire rsp_err_i;

  // Error report
  output reg err_valid_o;
  output reg [ERRK_W-1:0] err_kind_o;
  output reg [CORE_W-1:0] err_core_o;
  output reg [PA_W-1:0] err_addr_o;

  integer e;

  reg [ENTRIES-1:0] valid_q;
  reg [ENTRIES-1:0] beat_q;
  reg [ENTRIES-1:0] failed_q;
  reg [REQ_ID_W-1:0] txid_q[0:ENTRIES-1];
  reg [REQOP_W-1:0] op_q[0:ENTRIES-1];
  reg [CORE_W-1:0] core_q[0:ENTRIES-1];
  reg [ADDR_W-1:0] addr_q[0:ENTRIES-1];

  // Free entry and response match
  reg [ENTRIES-1:0] free_pick;
  reg free_found;
  reg [ENTRIES-1:0] hit;
  reg hit_failed;
  reg hit_beat;
  reg [REQOP_W-1:0] hit_op;
  reg [CORE_W-1:0] hit_core;
  reg [ADDR_W-1:0] hit_addr;

  always @(*) begin
    free_pick = {ENTRIES{1'b0}};
    free_found = 1'b0;
    hit = {ENTRIES{1'b0}};
    hit_failed = 1'b0;
    hit_beat = 1'b0;
    hit_op = REQ_READ_ONCE;
    hit_core = {CORE_W{1'b0}};
    hit_addr = {ADDR_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (!valid_q[e] && !free_found) begin
        free_pick[e] = 1'b1;
        free_found   = 1'b1;
      end
      if (valid_q[e] && txid_q[e] == rsp_txid_i) begin
        hit[e] = 1'b1;
        hit_failed = hit_failed | failed_q[e];
        hit_beat = hit_beat | beat_q[e];
        hit_op = hit_op | op_q[e];
        hit_core = hit_core | core_q[e];
        hit_addr = hit_addr | addr_q[e];
      end
    end
  end

  // A data response ends with its second beat, any other with its first
  wire rsp_take = rsp_valid_i && (|hit);
  wire rsp_last = (rsp_op_i != RSP_DATA) || hit_beat;
  wire report = rsp_take && rsp_err_i && !hit_failed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {ENTRIES{1'b0}};
      beat_q   <= {ENTRIES{1'b0}};
      failed_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (req_valid_i && free_pick[e]) begin
          valid_q[e]  <= 1'b1;
          beat_q[e]   <= 1'b0;
          failed_q[e] <= 1'b0;
        end else if (rsp_take && hit[e]) begin
          valid_q[e]  <= !rsp_last;
          beat_q[e]   <= 1'b1;
          failed_q[e] <= failed_q[e] | rsp_err_i;
        end
      end
    end
  end

  // Entry fields are read only under their valid bits
  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (req_valid_i && free_pick[e]) begin
        txid_q[e] <= req_txid_i;
        op_q[e]   <= req_op_i;
        core_q[e] <= req_core_i;
        addr_q[e] <= req_addr_i[PA_W-1:ADDR_LSB];
      end
    end
  end

  wire offset_unused = ^req_addr_i[ADDR_LSB-1:0];

  // Report register
  reg [ERRK_W-1:0] kind;

  always @(*) begin
    case (hit_op)
      REQ_CAS: kind = ERRK_CAS;
      REQ_READ_UNIQUE: kind = ERRK_READ_UNIQUE;
      REQ_WRITE_BACK: kind = ERRK_WRITE_BACK;
      default: kind = ERRK_PTE_READ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_o <= 1'b0;
      err_kind_o  <= ERRK_PTE_READ;
      err_core_o  <= {CORE_W{1'b0}};
      err_addr_o  <= {PA_W{1'b0}};
    end else begin
      err_valid_o <= report;
      if (report) begin
        err_kind_o <= kind;
        err_core_o <= hit_core;
        err_addr_o <= {hit_addr, {ADDR_LSB{1'b0}}};
      end
    end
  end

endmodule
