// Unit test of skh_mport_err: failed responses reported once with their request
module tb_mport_err;

  `include "skh_defs.vh"

  localparam CYCLES = 40000;
  localparam OUTSTANDING = 63;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic req_valid;
  logic [REQOP_W-1:0] req_op;
  logic [PA_W-1:0] req_addr;
  logic [CORE_W-1:0] req_core;
  logic [REQ_ID_W-1:0] req_txid;
  logic rsp_valid;
  logic [RSPOP_W-1:0] rsp_op;
  logic [REQ_ID_W-1:0] rsp_txid;
  logic rsp_err;
  logic err_valid;
  logic [ERRK_W-1:0] err_kind;
  logic [CORE_W-1:0] err_core;
  logic [PA_W-1:0] err_addr;

  int errors = 0;
  int reports = 0;
  int requests = 0;

  skh_mport_err dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid_i(req_valid),
      .req_op_i(req_op),
      .req_addr_i(req_addr),
      .req_core_i(req_core),
      .req_txid_i(req_txid),
      .rsp_valid_i(rsp_valid),
      .rsp_op_i(rsp_op),
      .rsp_txid_i(rsp_txid),
      .rsp_err_i(rsp_err),
      .err_valid_o(err_valid),
      .err_kind_o(err_kind),
      .err_core_o(err_core),
      .err_addr_o(err_addr)
  );

  always #5 clk = ~clk;

  // Outstanding requests
  typedef struct {
    logic [REQ_ID_W-1:0] txid;
    logic [REQOP_W-1:0]  op;
    logic [PA_W-1:0]     addr;
    logic [CORE_W-1:0]   core;
    int                  beats;
    logic                failed;
  } request_t;

  request_t pending[$];
  logic [REQ_ID_W-1:0] used[$];

  // Expected report of the response beat in the previous cycle
  logic expect_valid;
  request_t expect_req;

  function automatic logic [ERRK_W-1:0] kind_of(logic [REQOP_W-1:0] op);
    case (op)
      REQ_CAS: return ERRK_CAS;
      REQ_READ_UNIQUE: return ERRK_READ_UNIQUE;
      REQ_WRITE_BACK: return ERRK_WRITE_BACK;
      default: return ERRK_PTE_READ;
    endcase
  endfunction

  function automatic logic txid_used(logic [REQ_ID_W-1:0] txid);
    foreach (pending[i]) if (pending[i].txid == txid) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid !== expect_valid) begin
        $error("report %b, expected %b", err_valid, expect_valid);
        errors++;
      end else if (err_valid) begin
        reports++;
        if (err_kind !== kind_of(expect_req.op) || err_core !== expect_req.core || err_addr !== expect_req.addr) begin
          $error("report kind %0d core %0d address %h, expected kind %0d core %0d address %h", err_kind,
                 err_core, err_addr, kind_of(expect_req.op), expect_req.core, expect_req.addr);
          errors++;
        end
      end
    end
  end

  initial begin
    req_valid = 1'b0;
    rsp_valid = 1'b0;
    expect_valid = 1'b0;
    req_op = '0;
    req_addr = '0;
    req_core = '0;
    req_txid = '0;
    rsp_op = '0;
    rsp_txid = '0;
    rsp_err = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic next_expect;
      request_t next_req;
      next_expect = 1'b0;

      // A new request
      req_valid = 1'b0;
      if (pending.size() < OUTSTANDING && $urandom_range(2) != 0) begin
        request_t item;
        do item.txid = REQ_ID_W'($urandom); while (txid_used(item.txid));
        case ($urandom_range(3))
          0: item.op = REQ_READ_ONCE;
          1: item.op = REQ_READ_UNIQUE;
          2: item.op = REQ_WRITE_BACK;
          default: item.op = REQ_CAS;
        endcase
        item.addr = {PA_W'($urandom), 16'($urandom)};
        item.addr[2:0] = 3'b000;
        if (item.op != REQ_CAS) item.addr[LINE_OFS_W-1:0] = '0;
        item.core = CORE_W'($urandom);
        item.beats = 0;
        item.failed = 1'b0;
        req_valid = 1'b1;
        req_op = item.op;
        req_addr = item.addr;
        req_core = item.core;
        req_txid = item.txid;
        pending.push_back(item);
        requests++;
      end

      // A response beat to an older request
      rsp_valid = 1'b0;
      if (pending.size() > 1 && $urandom_range(1)) begin
        int index;
        index = $urandom_range(pending.size() - 2);
        rsp_valid = 1'b1;
        rsp_txid = pending[index].txid;
        rsp_op = (pending[index].op == REQ_WRITE_BACK) ? RSP_WB_DONE :
            (pending[index].op == REQ_CAS) ? RSP_CAS : RSP_DATA;
        rsp_err = $urandom_range(7) == 0;
        if (rsp_err && !pending[index].failed) begin
          next_expect = 1'b1;
          next_req = pending[index];
        end
        pending[index].failed = pending[index].failed | rsp_err;
        pending[index].beats++;
        if (rsp_op != RSP_DATA || pending[index].beats == 2) pending.delete(index);
      end

      @(posedge clk);
      #1;
      expect_valid = next_expect;
      expect_req = next_req;
    end

    if (reports < 500 || requests < 10000) begin
      $error("too little traffic: %0d requests, %0d reports", requests, reports);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_mport_err: %0d requests, %0d reports", requests, reports);
    $finish;
  end

endmodule
