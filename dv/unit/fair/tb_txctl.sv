// Unit test of skh_txctl: the operation table with suspended transactions
module tb_txctl;

  `include "skh_defs.vh"

  localparam WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic txop_valid;
  logic txop_ready;
  logic [TXOP_W-1:0] txop_op;
  logic [CODE_W-1:0] txop_code;
  logic txop_rsp_valid;
  logic [TXST_W-1:0] txop_rsp_status;
  logic [DEPTH_W-1:0] txop_rsp_depth;
  logic ctx_v;
  logic [VMID_W-1:0] ctx_vmid;
  logic txab_valid;
  logic [ABR_W-1:0] txab_reason;
  logic [CODE_W-1:0] txab_code;
  logic txab_retry;
  logic txab_token;
  logic l1_active;
  logic l1_susp;
  logic l1_abort_req;
  logic [ABR_W-1:0] l1_abort_reason;
  logic ts_active;
  logic ts_susp;
  logic ts_holder;
  logic ts_abort_req;
  logic [ABR_W-1:0] ts_abort_reason;
  logic ad_abort_req;
  logic [ABR_W-1:0] ad_abort_reason;
  logic tok_req;
  logic tok_grant;
  logic tok_withdraw;
  logic tok_release;
  logic [CFG_TOK_THR_W-1:0] threshold = '0;

  skh_txctl #(
      .CORE_ID(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .txop_valid_i(txop_valid),
      .txop_ready_o(txop_ready),
      .txop_op_i(txop_op),
      .txop_code_i(txop_code),
      .txop_rsp_valid_o(txop_rsp_valid),
      .txop_rsp_status_o(txop_rsp_status),
      .txop_rsp_depth_o(txop_rsp_depth),
      .ctx_v_i(ctx_v),
      .ctx_vmid_i(ctx_vmid),
      .txab_valid_o(txab_valid),
      .txab_reason_o(txab_reason),
      .txab_code_o(txab_code),
      .txab_retry_o(txab_retry),
      .txab_token_o(txab_token),
      .l1_active_o(l1_active),
      .l1_susp_o(l1_susp),
      .l1_hold_o(),
      .l1_commit_o(),
      .l1_abort_o(),
      .l1_abort_req_i(l1_abort_req),
      .l1_abort_reason_i(l1_abort_reason),
      .ts_active_o(ts_active),
      .ts_susp_o(ts_susp),
      .ts_abort_o(),
      .ts_hold_o(),
      .ts_commit_o(),
      .ts_holder_o(ts_holder),
      .ts_owned_i(1'b1),
      .ts_vrd_pending_i(1'b0),
      .ts_abort_req_i(ts_abort_req),
      .ts_abort_reason_i(ts_abort_reason),
      .ts_clear_done_i(1'b1),
      .ad_apply_o(),
      .ad_applied_i(1'b1),
      .ad_abort_req_i(ad_abort_req),
      .ad_abort_reason_i(ad_abort_reason),
      .tok_req_o(tok_req),
      .tok_grant_i(tok_grant),
      .tok_withdraw_i(tok_withdraw),
      .tok_release_o(tok_release),
      .cfg_tok_thr_i(threshold)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int rows = 0;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Abort events and releases seen
  int events = 0;
  logic [ABR_W-1:0] last_reason;
  logic [CODE_W-1:0] last_code;
  logic last_retry;
  int releases = 0;

  always @(posedge clk) begin
    if (rst_n && txab_valid) begin
      events++;
      last_reason = txab_reason;
      last_code = txab_code;
      last_retry = txab_retry;
    end
    if (rst_n && tok_release) releases++;
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Guest contexts
  localparam logic GUEST_V = 1'b1;
  localparam logic [VMID_W-1:0] GUEST_VMID = 14'h0123;
  localparam logic [VMID_W-1:0] OTHER_VMID = 14'h0124;

  task automatic guest();
    ctx_v = GUEST_V;
    ctx_vmid = GUEST_VMID;
  endtask

  // One operation, with abort requests raised in the cycle it is taken
  typedef enum int {
    SRC_NONE,
    SRC_TS,
    SRC_L1,
    SRC_AD
  } source_t;

  task automatic operate_meet(input logic [TXOP_W-1:0] op, input logic [CODE_W-1:0] code,
                              input logic [2:0] sources, input logic [ABR_W-1:0] reason,
                              output logic [TXST_W-1:0] status, output logic [DEPTH_W-1:0] depth);
    int waited = 0;
    while (!txop_ready && waited < 100) begin
      tick();
      waited++;
    end
    if (!txop_ready) fail($sformatf("operation %0d never taken", op));
    txop_valid = 1'b1;
    txop_op = op;
    txop_code = code;
    ts_abort_req = sources[0];
    ts_abort_reason = reason;
    l1_abort_req = sources[1];
    l1_abort_reason = (reason == ABR_CONFLICT) ? ABR_SHOOTDOWN : reason;
    ad_abort_req = sources[2];
    ad_abort_reason = ABR_AD_CONFLICT;
    tick();
    txop_valid = 1'b0;
    ts_abort_req = 1'b0;
    l1_abort_req = 1'b0;
    ad_abort_req = 1'b0;
    waited = 0;
    while (!txop_rsp_valid && waited < 100) begin
      tick();
      waited++;
    end
    if (!txop_rsp_valid) fail($sformatf("operation %0d never answered", op));
    status = txop_rsp_status;
    depth = txop_rsp_depth;
    tick();
  endtask

  task automatic operate(input logic [TXOP_W-1:0] op, output logic [TXST_W-1:0] status,
                         output logic [DEPTH_W-1:0] depth);
    operate_meet(op, 8'h00, 3'b000, ABR_NONE, status, depth);
  endtask

  function automatic string status_name(logic [TXST_W-1:0] status);
    case (status)
      TXST_OK: return "OK";
      TXST_NOT_IN_TX: return "not in a transaction";
      TXST_ABORTED: return "aborted";
      default: return "suspended";
    endcase
  endfunction

  // Operation and expected answer, with the events it must raise
  task automatic row(input string what, input logic [TXOP_W-1:0] op, input logic [TXST_W-1:0] status,
                     input logic [DEPTH_W-1:0] depth);
    logic [TXST_W-1:0] got_status;
    logic [DEPTH_W-1:0] got_depth;
    int prior;
    prior = events;
    operate(op, got_status, got_depth);
    if (got_status != status || got_depth != depth) begin
      fail($sformatf("%s: answered %s at depth %0d, expected %s at depth %0d", what,
                     status_name(got_status), got_depth, status_name(status), depth));
    end
    rows++;
  endtask

  task automatic expect_events(input string what, input int count, input logic [ABR_W-1:0] reason);
    if (events != count) fail($sformatf("%s: %0d abort events, expected %0d", what, events, count));
    else if (reason != ABR_NONE && last_reason != reason) begin
      fail($sformatf("%s: abort reason %0d, expected %0d", what, last_reason, reason));
    end
  endtask

  task automatic expect_flag(input string what, input logic expected);
    if (dut.flag_q !== expected) fail($sformatf("%s: suspended-abort flag %0d, expected %0d", what, dut.flag_q, expected));
  endtask

  task automatic expect_state(input string what, input logic active, input logic susp);
    if (l1_active !== active || ts_active !== active || l1_susp !== susp || ts_susp !== susp) begin
      fail($sformatf("%s: active %0d/%0d suspended %0d/%0d, expected %0d and %0d", what, l1_active,
                     ts_active, l1_susp, ts_susp, active, susp));
    end
  endtask

  // Abort request from a unit alone, for one cycle
  task automatic unit_abort(input source_t source, input logic [ABR_W-1:0] reason);
    case (source)
      SRC_TS: begin
        ts_abort_req = 1'b1;
        ts_abort_reason = reason;
      end
      SRC_L1: begin
        l1_abort_req = 1'b1;
        l1_abort_reason = reason;
      end
      default: begin
        ad_abort_req = 1'b1;
        ad_abort_reason = reason;
      end
    endcase
    tick();
    ts_abort_req = 1'b0;
    l1_abort_req = 1'b0;
    ad_abort_req = 1'b0;
    tick();
  endtask

  task automatic begin_to(input int depth);
    logic [TXST_W-1:0] status;
    logic [DEPTH_W-1:0] got;
    for (int level = 0; level < depth; level++) begin
      operate(TXOP_BEGIN, status, got);
      if (status != TXST_OK) fail($sformatf("BEGIN to depth %0d answered %s", level + 1, status_name(status)));
    end
  endtask

  task automatic finish_tx();
    logic [TXST_W-1:0] status;
    logic [DEPTH_W-1:0] got;
    operate_meet(TXOP_ABORT, 8'h00, 3'b000, ABR_NONE, status, got);
  endtask

  // Rows of the table without a transaction
  task automatic rows_idle();
    int count;
    guest();
    count = events;
    row("idle END", TXOP_END, TXST_NOT_IN_TX, 0);
    row("idle TEST", TXOP_TEST, TXST_OK, 0);
    row("idle code 6", 3'd6, TXST_OK, 0);
    row("idle code 7", 3'd7, TXST_OK, 0);
    row("idle SUSPEND", TXOP_SUSPEND, TXST_NOT_IN_TX, 0);
    row("idle RESUME, flag clear", TXOP_RESUME, TXST_NOT_IN_TX, 0);
    row("idle ABORT", TXOP_ABORT, TXST_NOT_IN_TX, 0);
    expect_events("idle rows", count, ABR_NONE);
    expect_state("idle rows", 1'b0, 1'b0);
    row("idle BEGIN", TXOP_BEGIN, TXST_OK, 1);
    finish_tx();
  endtask

  // Rows of a running transaction at depth 2
  task automatic rows_running();
    int count;
    guest();
    begin_to(2);
    count = events;
    row("running TEST", TXOP_TEST, TXST_OK, 2);
    row("running code 6", 3'd6, TXST_OK, 2);
    row("running code 7", 3'd7, TXST_OK, 2);
    row("running RESUME", TXOP_RESUME, TXST_NOT_IN_TX, 2);
    row("running BEGIN", TXOP_BEGIN, TXST_OK, 3);
    row("running END", TXOP_END, TXST_OK, 2);
    expect_events("running rows", count, ABR_NONE);
    expect_state("running rows", 1'b1, 1'b0);
    row("running ABORT", TXOP_ABORT, TXST_OK, 0);
    expect_events("running ABORT", count + 1, ABR_EXPLICIT);
    begin_to(1);
    row("running END at depth 1", TXOP_END, TXST_OK, 0);
    expect_events("commit", count + 1, ABR_NONE);
  endtask

  // Rows of a suspended transaction at depth 3
  task automatic rows_suspended();
    int count;
    guest();
    begin_to(3);
    count = events;
    row("running SUSPEND", TXOP_SUSPEND, TXST_OK, 3);
    expect_state("suspended", 1'b1, 1'b1);
    if (dut.rec_v_q !== GUEST_V || dut.rec_vmid_q !== GUEST_VMID) fail("SUSPEND recorded the wrong context");
    ctx_v = 1'b0;
    ctx_vmid = OTHER_VMID;
    row("suspended BEGIN", TXOP_BEGIN, TXST_SUSPENDED, 3);
    row("suspended END", TXOP_END, TXST_SUSPENDED, 3);
    row("suspended TEST", TXOP_TEST, TXST_SUSPENDED, 3);
    row("suspended code 6", 3'd6, TXST_SUSPENDED, 3);
    row("suspended code 7", 3'd7, TXST_SUSPENDED, 3);
    row("suspended SUSPEND", TXOP_SUSPEND, TXST_SUSPENDED, 3);
    expect_events("suspended rows", count, ABR_NONE);
    expect_state("suspended rows", 1'b1, 1'b1);
    if (dut.rec_v_q !== GUEST_V || dut.rec_vmid_q !== GUEST_VMID) fail("second SUSPEND changed the context");
    guest();
    row("suspended RESUME, same context", TXOP_RESUME, TXST_OK, 3);
    expect_state("resumed", 1'b1, 1'b0);
    row("resumed END", TXOP_END, TXST_OK, 2);
    expect_events("resume", count, ABR_NONE);
    row("running SUSPEND again", TXOP_SUSPEND, TXST_OK, 2);
    row("suspended ABORT", TXOP_ABORT, TXST_OK, 0);
    expect_events("suspended ABORT", count + 1, ABR_EXPLICIT);
    expect_flag("suspended ABORT", 1'b0);
    expect_state("after suspended ABORT", 1'b0, 1'b0);
  endtask

  // RESUME in another V or VMID aborts with the suspend rule
  task automatic rows_other_context();
    int count;
    for (int other = 0; other < 2; other++) begin
      guest();
      begin_to(2);
      row("SUSPEND before another context", TXOP_SUSPEND, TXST_OK, 2);
      count = events;
      if (other == 0) ctx_v = 1'b0;
      else ctx_vmid = OTHER_VMID;
      row(other == 0 ? "RESUME with another V" : "RESUME with another VMID", TXOP_RESUME,
          TXST_NOT_IN_TX, 0);
      expect_events("RESUME in another context", count + 1, ABR_SUSPEND);
      if (!last_retry || last_code != 0) fail("suspend-rule abort with the wrong hint or code");
      expect_flag("RESUME in another context", 1'b0);
      expect_state("RESUME in another context", 1'b0, 1'b0);
      guest();
      row("RESUME after the other context", TXOP_RESUME, TXST_NOT_IN_TX, 0);
    end
  endtask

  // A suspended transaction killed by a unit sets the flag. BEGIN, END, TEST
  // and SUSPEND of a later transaction leave it, and RESUME in the recorded
  // context reports the abort once.
  task automatic rows_flag();
    int count;
    guest();
    begin_to(1);
    row("SUSPEND before a conflict", TXOP_SUSPEND, TXST_OK, 1);
    count = events;
    unit_abort(SRC_TS, ABR_CONFLICT);
    expect_events("conflict while suspended", count + 1, ABR_CONFLICT);
    expect_flag("conflict while suspended", 1'b1);
    expect_state("after the conflict", 1'b0, 1'b0);

    ctx_v = 1'b0;
    ctx_vmid = 14'h0;
    row("hypervisor BEGIN with the flag set", TXOP_BEGIN, TXST_OK, 1);
    row("hypervisor TEST", TXOP_TEST, TXST_OK, 1);
    row("hypervisor RESUME while running", TXOP_RESUME, TXST_NOT_IN_TX, 1);
    row("hypervisor END", TXOP_END, TXST_OK, 0);
    row("hypervisor SUSPEND outside", TXOP_SUSPEND, TXST_NOT_IN_TX, 0);
    expect_flag("hypervisor work", 1'b1);
    row("RESUME in the hypervisor's context", TXOP_RESUME, TXST_NOT_IN_TX, 0);
    expect_flag("RESUME in another context", 1'b0);

    guest();
    begin_to(1);
    row("SUSPEND before a shootdown", TXOP_SUSPEND, TXST_OK, 1);
    unit_abort(SRC_L1, ABR_SHOOTDOWN);
    expect_flag("shootdown while suspended", 1'b1);
    row("RESUME in the guest's context", TXOP_RESUME, TXST_ABORTED, 0);
    expect_flag("RESUME", 1'b0);
    row("second RESUME", TXOP_RESUME, TXST_NOT_IN_TX, 0);

    begin_to(1);
    row("SUSPEND before an A/D abort", TXOP_SUSPEND, TXST_OK, 1);
    unit_abort(SRC_AD, ABR_ADLOG_CAP);
    expect_flag("A/D-log abort while suspended", 1'b1);
    row("ABORT with the flag set", TXOP_ABORT, TXST_NOT_IN_TX, 0);
    expect_flag("ABORT outside a transaction", 1'b0);
    row("RESUME after ABORT", TXOP_RESUME, TXST_NOT_IN_TX, 0);

    // ABORT inside a running transaction leaves the flag set
    begin_to(1);
    row("SUSPEND before a fault", TXOP_SUSPEND, TXST_OK, 1);
    unit_abort(SRC_L1, ABR_FAULT);
    begin_to(1);
    row("running ABORT with the flag set", TXOP_ABORT, TXST_OK, 0);
    expect_flag("running ABORT", 1'b1);
    row("RESUME reports the fault abort", TXOP_RESUME, TXST_ABORTED, 0);

    // A suspended transaction that a second SUSPEND left alone
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    ctx_v = 1'b0;
    row("SUSPEND of the hypervisor", TXOP_SUSPEND, TXST_SUSPENDED, 1);
    guest();
    row("RESUME", TXOP_RESUME, TXST_OK, 1);
    row("END", TXOP_END, TXST_OK, 0);
  endtask

  // Operations taken in the cycle of an abort
  task automatic rows_meet();
    logic [TXST_W-1:0] status;
    logic [DEPTH_W-1:0] depth;
    int count;

    // SUSPEND meets a conflict: aborted, flag set with the context of its cycle
    guest();
    begin_to(2);
    count = events;
    ctx_vmid = OTHER_VMID;
    operate_meet(TXOP_SUSPEND, 8'h00, 3'b001, ABR_CONFLICT, status, depth);
    if (status != TXST_ABORTED || depth != 0) fail("SUSPEND meeting a conflict not answered aborted at depth 0");
    expect_events("SUSPEND meeting a conflict", count + 1, ABR_CONFLICT);
    expect_flag("SUSPEND meeting a conflict", 1'b1);
    expect_state("SUSPEND meeting a conflict", 1'b0, 1'b0);
    guest();
    row("RESUME in the guest's VMID", TXOP_RESUME, TXST_NOT_IN_TX, 0);
    begin_to(1);
    ctx_vmid = OTHER_VMID;
    operate_meet(TXOP_SUSPEND, 8'h00, 3'b010, ABR_FAULT, status, depth);
    row("RESUME in the SUSPEND's VMID", TXOP_RESUME, TXST_ABORTED, 0);
    rows += 2;

    // RESUME meets a shootdown: aborted, flag clear
    guest();
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    count = events;
    operate_meet(TXOP_RESUME, 8'h00, 3'b010, ABR_SHOOTDOWN, status, depth);
    if (status != TXST_ABORTED || depth != 0) fail("RESUME meeting a shootdown not answered aborted at depth 0");
    expect_events("RESUME meeting a shootdown", count + 1, ABR_SHOOTDOWN);
    expect_flag("RESUME meeting a shootdown", 1'b0);
    row("RESUME after", TXOP_RESUME, TXST_NOT_IN_TX, 0);

    // RESUME in another context meets a conflict: the conflict is reported
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    count = events;
    ctx_v = 1'b0;
    operate_meet(TXOP_RESUME, 8'h00, 3'b001, ABR_CONFLICT, status, depth);
    if (status != TXST_ABORTED || depth != 0) fail("RESUME in another context meeting a conflict not answered aborted");
    expect_events("RESUME in another context meeting a conflict", count + 1, ABR_CONFLICT);
    expect_flag("RESUME in another context meeting a conflict", 1'b0);

    // RESUME meeting an abort of a running transaction
    guest();
    begin_to(1);
    operate_meet(TXOP_RESUME, 8'h00, 3'b100, ABR_NONE, status, depth);
    if (status != TXST_ABORTED || depth != 0) fail("running RESUME meeting an abort not answered aborted");
    expect_flag("running RESUME meeting an abort", 1'b0);

    // BEGIN, END, TEST and ABORT of a suspended transaction in an abort cycle
    for (int op = 0; op < 4; op++) begin
      logic [TXOP_W-1:0] code;
      logic [TXST_W-1:0] expected;
      code = (op == 0) ? TXOP_BEGIN : (op == 1) ? TXOP_END : (op == 2) ? TXOP_TEST : TXOP_ABORT;
      expected = (op < 2) ? TXST_ABORTED : TXST_OK;
      guest();
      begin_to(1);
      row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
      count = events;
      operate_meet(code, 8'h00, 3'b001, ABR_CONFLICT, status, depth);
      if (status != expected || depth != 0) begin
        fail($sformatf("suspended operation %0d meeting a conflict answered %s at %0d", code,
                       status_name(status), depth));
      end
      expect_events("suspended operation meeting a conflict", count + 1, ABR_CONFLICT);
      expect_flag("suspended operation meeting a conflict", code != TXOP_ABORT);
      row("RESUME reports it", TXOP_RESUME, (code != TXOP_ABORT) ? TXST_ABORTED : TXST_NOT_IN_TX, 0);
    end
  endtask

  // One reason when causes meet, the set's first and the core's own last
  task automatic rows_priority();
    logic [TXST_W-1:0] status;
    logic [DEPTH_W-1:0] depth;
    int count;
    logic [2:0] sources[4] = '{3'b111, 3'b110, 3'b100, 3'b000};
    logic [ABR_W-1:0] reasons[4] = '{ABR_READ_CAP, ABR_TLB_CAP, ABR_AD_CONFLICT, ABR_SUSPEND};
    for (int step = 0; step < 4; step++) begin
      guest();
      begin_to(1);
      row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
      count = events;
      ctx_vmid = OTHER_VMID;
      operate_meet(TXOP_RESUME, 8'h00, sources[step], (step == 1) ? ABR_TLB_CAP : ABR_READ_CAP, status,
                   depth);
      expect_events("causes that meet", count + 1, reasons[step]);
      if ((status == TXST_NOT_IN_TX) != (step == 3)) fail("RESUME in another context answered wrongly");
    end
    guest();
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    count = events;
    operate_meet(TXOP_ABORT, 8'h85, 3'b110, ABR_FAULT, status, depth);
    expect_events("shootdown and ABORT", count + 1, ABR_FAULT);
    operate_meet(TXOP_BEGIN, 8'h00, 3'b000, ABR_NONE, status, depth);
    count = events;
    operate_meet(TXOP_ABORT, 8'h85, 3'b000, ABR_NONE, status, depth);
    expect_events("ABORT", count + 1, ABR_EXPLICIT);
    if (last_code != 8'h85 || !last_retry) fail("explicit abort code or hint wrong");
  endtask

  // Suspend-rule aborts from the units, before and after RESUME
  task automatic rows_rule();
    int count;
    guest();
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    count = events;
    unit_abort(SRC_TS, ABR_SUSPEND);
    expect_events("refused access", count + 1, ABR_SUSPEND);
    if (!last_retry) fail("suspend-rule abort without the retry hint");
    expect_flag("refused access", 1'b1);
    row("RESUME", TXOP_RESUME, TXST_ABORTED, 0);

    // A lookup refused in the RESUME cycle aborts after RESUME
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    row("RESUME", TXOP_RESUME, TXST_OK, 1);
    unit_abort(SRC_L1, ABR_SUSPEND);
    expect_flag("refused lookup after RESUME", 1'b1);
    row("RESUME reports it", TXOP_RESUME, TXST_ABORTED, 0);

    // A shootdown applied in the RESUME cycle aborts the running transaction
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    row("RESUME", TXOP_RESUME, TXST_OK, 1);
    unit_abort(SRC_L1, ABR_SHOOTDOWN);
    expect_flag("shootdown after RESUME", 1'b0);
    expect_state("shootdown after RESUME", 1'b0, 1'b0);
  endtask

  // The susp flag rises the cycle after SUSPEND and falls the cycle after RESUME
  task automatic rows_timing();
    guest();
    begin_to(1);
    while (!txop_ready) tick();
    txop_valid = 1'b1;
    txop_op = TXOP_SUSPEND;
    if (l1_susp || ts_susp) fail("suspended in the SUSPEND cycle");
    tick();
    txop_valid = 1'b0;
    if (!l1_susp || !ts_susp || !l1_active || !ts_active) fail("not suspended the cycle after SUSPEND");
    tick();
    while (!txop_ready) tick();
    txop_valid = 1'b1;
    txop_op = TXOP_RESUME;
    if (!l1_susp || !ts_susp) fail("not suspended in the RESUME cycle");
    tick();
    txop_valid = 1'b0;
    if (l1_susp || ts_susp || !l1_active) fail("still suspended the cycle after RESUME");
    tick();
    finish_tx();
    rows++;
  endtask

  // The holder releases the token the cycle after SUSPEND, keeps its
  // conflict count, and a grant in the RESUME cycle makes it no holder
  task automatic rows_token();
    logic [TXST_W-1:0] status;
    logic [DEPTH_W-1:0] depth;
    int prior;
    logic [CFG_TOK_THR_W-1:0] count;
    guest();
    threshold = 2;
    begin_to(1);
    row("commit clears the count", TXOP_END, TXST_OK, 0);
    for (int step = 0; step < 2; step++) begin
      begin_to(1);
      unit_abort(SRC_TS, ABR_CONFLICT);
    end
    if (!tok_req) fail("no token request after two conflicts");
    tok_grant = 1'b1;
    begin_to(1);
    tick();
    if (!ts_holder) fail("BEGIN with the grant did not make the holder");
    count = dut.conflicts_q;
    prior = releases;
    while (!txop_ready) tick();
    txop_valid = 1'b1;
    txop_op = TXOP_SUSPEND;
    tick();
    txop_valid = 1'b0;
    if (!tok_release || ts_holder || tok_req) fail("token not released the cycle after SUSPEND");
    tick();
    if (tok_release) fail("release longer than one cycle");
    tok_grant = 1'b0;
    tick();
    if (releases != prior + 1) fail("one release expected at SUSPEND");
    if (dut.conflicts_q != count) fail("SUSPEND changed the conflict count");
    tok_grant = 1'b1;
    row("RESUME against a grant", TXOP_RESUME, TXST_OK, 1);
    if (ts_holder) fail("RESUME took the token");
    tok_grant = 1'b0;
    tick();
    prior = releases;
    unit_abort(SRC_TS, ABR_CONFLICT);
    if (dut.conflicts_q != count + 1) fail("conflict after RESUME not counted");
    if (releases != prior) fail("release without the token");

    // The request left by that conflict is dropped by a reset
    threshold = 0;
    #2 rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    tick();
  endtask

  // A conflict that kills the suspended former holder while its grant is
  // still falling raises a request that the falling grant must not drop
  task automatic rows_token_refresh();
    guest();
    threshold = 2;
    begin_to(1);
    row("commit clears the count", TXOP_END, TXST_OK, 0);
    for (int step = 0; step < 2; step++) begin
      begin_to(1);
      unit_abort(SRC_TS, ABR_CONFLICT);
    end
    tok_grant = 1'b1;
    begin_to(1);
    tick();
    if (!ts_holder) fail("refresh: BEGIN with the grant did not make the holder");
    while (!txop_ready) tick();
    txop_valid = 1'b1;
    txop_op = TXOP_SUSPEND;
    tick();
    txop_valid = 1'b0;
    ts_abort_req = 1'b1;
    ts_abort_reason = ABR_CONFLICT;
    tick();
    ts_abort_req = 1'b0;
    tok_grant = 1'b0;
    if (!txab_valid || !txab_token) fail("refresh: conflict of the suspended former holder asked for no token");
    repeat (6) tick();
    if (!tok_req) fail("refresh: request dropped by the fall of the released grant");
    expect_flag("refresh", 1'b1);
    tok_grant = 1'b1;
    tick();
    row("BEGIN with the new grant", TXOP_BEGIN, TXST_OK, 1);
    if (!ts_holder) fail("refresh: BEGIN with the new grant did not make the holder");
    row("END", TXOP_END, TXST_OK, 0);
    tok_grant = 1'b0;
    threshold = 0;
    tick();
    tick();
  endtask

  // Reset clears the flag and the suspension
  task automatic rows_reset();
    guest();
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    unit_abort(SRC_TS, ABR_CONFLICT);
    expect_flag("before reset", 1'b1);
    begin_to(1);
    row("SUSPEND", TXOP_SUSPEND, TXST_OK, 1);
    #2 rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    tick();
    expect_flag("after reset", 1'b0);
    expect_state("after reset", 1'b0, 1'b0);
    row("RESUME after reset", TXOP_RESUME, TXST_NOT_IN_TX, 0);
  endtask

  // Nesting stays within seven while suspended
  task automatic rows_depth();
    begin_to(7);
    row("SUSPEND at depth 7", TXOP_SUSPEND, TXST_OK, 7);
    row("suspended BEGIN at depth 7", TXOP_BEGIN, TXST_SUSPENDED, 7);
    row("RESUME", TXOP_RESUME, TXST_OK, 7);
    row("BEGIN at depth 7", TXOP_BEGIN, TXST_ABORTED, 0);
  endtask

  initial begin
    txop_valid = 1'b0;
    txop_op = TXOP_TEST;
    txop_code = '0;
    ctx_v = 1'b0;
    ctx_vmid = '0;
    ts_abort_req = 1'b0;
    ts_abort_reason = ABR_NONE;
    l1_abort_req = 1'b0;
    l1_abort_reason = ABR_NONE;
    ad_abort_req = 1'b0;
    ad_abort_reason = ABR_NONE;
    tok_grant = 1'b0;
    tok_withdraw = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    tick();

    row("RESUME in the first cycle after reset", TXOP_RESUME, TXST_NOT_IN_TX, 0);
    rows_idle();
    rows_running();
    rows_suspended();
    rows_other_context();
    rows_flag();
    rows_meet();
    rows_priority();
    rows_rule();
    rows_timing();
    rows_token();
    rows_token_refresh();
    rows_depth();
    rows_reset();

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_txctl: %0d rows, %0d abort events", rows, events);
    $finish;
  end

endmodule
