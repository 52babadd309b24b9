// Directed tests for corners of the transaction controller, included in tb_top

task automatic run_cov_test(string name);
  case (name)
    "cov_tx_depth": test_cov_tx_depth();
    "cov_tx_abort_cycle": test_cov_tx_abort_cycle();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

task automatic expect_op(int core, bit [1:0] op, bit [7:0] code, bit [1:0] want_status,
                         bit [2:0] want_depth, string what);
  bit [1:0] status;
  bit [2:0] depth;
  tx_cores[core].txop(op, code, status, depth);
  if (status != want_status || depth != want_depth) begin
    fail($sformatf("core %0d: %s answered status %0d depth %0d, the test wants %0d depth %0d", core,
                   what, status, depth, want_status, want_depth));
  end
endtask

// ABORT at every depth, operations after each abort, and nesting past seven
// after a level was closed
task automatic test_cov_tx_depth();
  bit [47:0] x;
  int core;
  int other;
  int events;

  x = tx_area(MAX_DEPTH + 2);
  core = 3 % CORES;
  other = (core + 1) % CORES;

  for (int c = 0; c < CORES; c++) begin
    expect_op(c, TXOP_END, 8'h00, TXST_NOT_IN_TX, 3'd0, "END with nothing open");
    expect_op(c, TXOP_ABORT, 8'h3C, TXST_NOT_IN_TX, 3'd0, "ABORT with nothing open");
    expect_op(c, TXOP_TEST, 8'h00, TXST_OK, 3'd0, "TEST with nothing open");
    if (tx_cores[c].abort_events != 0) fail($sformatf("core %0d: abort event with nothing open", c));
  end

  // ABORT at each depth from one to seven
  for (int d = 1; d <= MAX_DEPTH; d++) begin
    bit [7:0] code;
    bit [47:0] line;
    code = {d[0], 7'(d * 13)};
    line = x + 48'(d * 64);
    events = tx_cores[core].abort_events;
    for (int level = 1; level <= d; level++) begin
      expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'(level), $sformatf("BEGIN to depth %0d", level));
      expect_op(core, TXOP_TEST, 8'h00, TXST_OK, 3'(level), $sformatf("TEST at depth %0d", level));
      tx_cores[core].store(line + 48'(level * 8 - 8), 3, random_word());
    end
    expect_op(core, TXOP_ABORT, code, TXST_OK, 3'd0, $sformatf("ABORT at depth %0d", d));
    expect_abort(core, events, ABR_EXPLICIT, $sformatf("ABORT at depth %0d", d));
    if (tx_cores[core].last_code != code)
      fail($sformatf("ABORT at depth %0d: code %h reported as %h", d, code, tx_cores[core].last_code));
    if (tx_cores[core].last_retry != code[7])
      fail($sformatf("ABORT at depth %0d: code %h with retry hint %0d", d, code, tx_cores[core].last_retry));
    expect_op(core, TXOP_TEST, 8'h00, TXST_OK, 3'd0, "TEST after ABORT");
    expect_op(core, TXOP_END, 8'h00, TXST_NOT_IN_TX, 3'd0, "END after ABORT");
    expect_op(core, TXOP_ABORT, 8'hFF, TXST_NOT_IN_TX, 3'd0, "ABORT after ABORT");
    expect_no_abort(core, events + 1, "operations after ABORT");
    for (int level = 1; level <= d; level++) begin
      expect_word(other, line + 48'(level * 8 - 8), tx_model.gold_word(line + 48'(level * 8 - 8)),
                  $sformatf("store of a transaction aborted at depth %0d", d));
    end
  end

  // Down from seven to six and back, then an eighth level
  nest_past_seven(core, x);
  expect_op(core, TXOP_TEST, 8'h00, TXST_OK, 3'd0, "TEST after the nesting abort");
  expect_op(core, TXOP_END, 8'h00, TXST_NOT_IN_TX, 3'd0, "END after the nesting abort");

  // A fresh transaction right after the nesting abort commits
  expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'd1, "BEGIN after the nesting abort");
  expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'd2, "second BEGIN after the nesting abort");
  tx_cores[core].store(x + 48'((MAX_DEPTH + 1) * 64), 3, 64'hC0DE_0000_0000_0007);
  expect_op(core, TXOP_END, 8'h00, TXST_OK, 3'd1, "inner END");
  expect_op(core, TXOP_END, 8'h00, TXST_OK, 3'd0, "outer END");
  expect_word(other, x + 48'((MAX_DEPTH + 1) * 64), 64'hC0DE_0000_0000_0007, "store of the committed transaction");
  drain_and_compare();
endtask

task automatic nest_past_seven(int core, bit [47:0] x);
  int events;
  events = tx_cores[core].abort_events;
  for (int level = 1; level <= MAX_DEPTH; level++) begin
    expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'(level), $sformatf("BEGIN to depth %0d", level));
  end
  tx_cores[core].store(x, 3, random_word());
  expect_op(core, TXOP_END, 8'h00, TXST_OK, 3'(MAX_DEPTH - 1), "END from depth seven");
  expect_op(core, TXOP_TEST, 8'h00, TXST_OK, 3'(MAX_DEPTH - 1), "TEST at depth six");
  expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'(MAX_DEPTH), "BEGIN back to depth seven");
  expect_op(core, TXOP_BEGIN, 8'h00, TXST_ABORTED, 3'd0, "BEGIN at depth seven");
  expect_abort(core, events, ABR_NESTING, "BEGIN at depth seven");
  if (tx_cores[core].last_retry != 1'b0) fail("nesting abort with the retry hint");
  if (tx_cores[core].last_code != 8'h00) fail("nesting abort with a code");
  expect_word((core + 1) % CORES, x, tx_model.gold_word(x), "store of the transaction that nested too deep");
endtask

// Presents an operation without first waiting for a predicted abort, so it
// can meet the abort in any cycle. The core model judges the answer.
task automatic present_op(int core, bit [1:0] op, bit [7:0] code, output bit [1:0] status,
                          output bit [2:0] depth, output longint unsigned accepted);
  skh_tx_core tc;
  tc = tx_cores[core];
  while (tc.op_presenting || tc.op_waiting) @(posedge clk);
  tc.op_op = op;
  tc.op_code = code;
  tc.op_done = 1'b0;
  tc.op_lost = 1'b0;
  tc.op_presenting = 1'b1;
  tc.op_present_cycle = cycle;
  if (op == TXOP_END) tx_model.end_presented[core] = 1'b1;
  while (!tc.op_done && !tc.op_lost) @(posedge clk);
  status = tc.got_status;
  depth = tc.got_depth;
  accepted = tc.op_accept_cycle;
endtask

// END, ABORT and TEST swept over the read-capacity abort of a transaction
// at depth two, from the cycle its ninth line is presented to well after the
// abort event. The model predicts that abort from the ninth line, and allows
// both answers to an operation taken before the abort event.
task automatic test_cov_tx_abort_cycle();
  localparam int SWEEP = 24;
  bit [1:0] ops[3] = '{TXOP_END, TXOP_ABORT, TXOP_TEST};
  bit [47:0] base;
  int core;
  int early[3];
  int late[3];
  int meets[3];

  // Nine lines of one read-set set, 1 KiB apart
  base = tx_area(16 * 9);
  core = 6 % CORES;
  foreach (ops[o]) begin
    early[o] = 0;
    late[o] = 0;
    meets[o] = 0;
    for (int delay = 0; delay < SWEEP; delay++) begin
      bit [1:0] status;
      bit [2:0] depth;
      bit [63:0] value;
      longint unsigned accepted;
      int events;

      events = tx_cores[core].abort_events;
      expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'd1, "outer BEGIN");
      expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'd2, "inner BEGIN");
      for (int line = 0; line < 8; line++) tx_cores[core].load(base + 48'(line * 1024), 3, value);
      void'(tx_cores[core].post(1'b0, base + 48'(8 * 1024), 3));
      repeat (delay) @(posedge clk);
      present_op(core, ops[o], 8'h5A, status, depth, accepted);
      tx_cores[core].wait_accesses();
      tx_cores[core].settle();
      tx_cores[core].settle_event();

      // The abort is the capacity abort unless an ABORT got in first
      if (tx_cores[core].abort_events != events + 1) begin
        fail($sformatf("%s %0d cycles after the ninth line: %0d abort events", skh_tx_core::op_name(ops[o]),
                       delay, tx_cores[core].abort_events - events));
      end else if (tx_cores[core].last_reason == ABR_EXPLICIT && ops[o] == TXOP_ABORT) begin
        early[o]++;
      end else if (tx_cores[core].last_reason != ABR_READ_CAP) begin
        fail($sformatf("%s %0d cycles after the ninth line: abort reason %0d", skh_tx_core::op_name(ops[o]),
                       delay, tx_cores[core].last_reason));
      end else if (accepted < tx_cores[core].last_abort_cycle) begin
        early[o]++;
      end else begin
        late[o]++;
      end
      if (accepted == tx_cores[core].last_abort_cycle) meets[o]++;
      expect_op(core, TXOP_TEST, 8'h00, TXST_OK, 3'd0, "TEST after the abort");
    end
    $display("%s over the read-capacity abort: %0d before, %0d after, %0d in the abort event's cycle",
             skh_tx_core::op_name(ops[o]), early[o], late[o], meets[o]);
    if (early[o] == 0 || late[o] == 0)
      fail($sformatf("the sweep of %s did not straddle the abort", skh_tx_core::op_name(ops[o])));
  end

  cov_begin_over_conflict();
  drain_and_compare();
endtask

// BEGIN at depth two swept over a conflict abort, which another core's plain
// store to the transaction's read line causes. The model is made lenient so
// that it allows the conflict at any time, and the bench judges the BEGIN by
// the cycle it was taken in.
task automatic cov_begin_over_conflict();
  localparam int WINDOW = 12;
  int core;
  int other;
  int latency;
  int nested;
  int refused;
  int fresh;

  core = 6 % CORES;
  other = (core + 2) % CORES;
  tx_model.strict = 1'b0;

  // Cycles from the other core's store to the abort event
  latency = 0;
  for (int step = -1; step < 2 * WINDOW; step++) begin
    bit [47:0] line;
    bit [1:0] status;
    bit [2:0] depth;
    bit [63:0] value;
    bit stored;
    longint unsigned start;
    longint unsigned accepted;
    int events;

    line = tx_area(1);
    events = tx_cores[core].abort_events;
    expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'd1, "outer BEGIN");
    expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'd2, "inner BEGIN");
    tx_cores[core].load(line, 3, value);
    stored = 1'b0;
    start = cycle;
    fork
      begin
        tx_cores[other].plain_store(line, random_word());
        stored = 1'b1;
      end
    join_none
    if (step < 0) begin
      while (tx_cores[core].abort_events == events && cycle - start < 3000) @(posedge clk);
      latency = int'(tx_cores[core].last_abort_cycle - start);
      $display("conflict abort %0d cycles after the other core's store", latency);
    end else begin
      repeat (latency - WINDOW + step) @(posedge clk);
      present_op(core, TXOP_BEGIN, 8'h00, status, depth, accepted);
      while (tx_cores[core].abort_events == events && cycle - start < 3000) @(posedge clk);
      if (tx_cores[core].abort_events != events + 1) begin
        fail("no conflict abort after the other core's store");
      end else if (accepted > tx_cores[core].last_abort_cycle) begin
        if (status != TXST_OK || depth != 3'd1)
          fail($sformatf("BEGIN after the abort event answered status %0d depth %0d", status, depth));
        fresh++;
      end else if (status == TXST_OK && depth == 3'd3) begin
        nested++;
      end else if (status == TXST_ABORTED && depth == 3'd0) begin
        refused++;
      end else begin
        fail($sformatf("BEGIN %0d cycles before the abort event answered status %0d depth %0d",
                       tx_cores[core].last_abort_cycle - accepted, status, depth));
      end
      if (tx_cores[core].last_reason != ABR_CONFLICT)
        fail($sformatf("abort reason %0d, the test wants a conflict", tx_cores[core].last_reason));
    end
    wait (stored);
    tx_cores[core].settle();
    while (tx_model.depth[core] != 0) begin
      bit [1:0] end_status;
      tx_cores[core].end_tx(end_status);
    end

    // A commit clears the core's count of conflict aborts, which would
    // otherwise reach the token threshold and stop the conflicts
    expect_op(core, TXOP_BEGIN, 8'h00, TXST_OK, 3'd1, "BEGIN of an empty transaction");
    expect_op(core, TXOP_END, 8'h00, TXST_OK, 3'd0, "END of an empty transaction");
  end
  tx_model.strict = 1'b1;
  $display("BEGIN over the conflict abort: %0d nested, %0d refused, %0d after it", nested, refused, fresh);
  if (nested == 0 || fresh == 0) fail("the BEGIN sweep did not straddle the conflict abort");
endtask
