// Directed tests for corners of the transaction controller, included in tb_top

task automatic run_cov_test(string name);
  case (name)
    "cov_tx_depth": test_cov_tx_depth();
    "cov_tx_abort_cycle": test_cov_tx_abort_cycle();
    "cov_walk_faults": test_cov_walk_faults();
    "cov_swap_at_max": test_cov_swap_at_max();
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

// A PTE of one table, written where the table builder put it
function automatic bit [47:0] table_pte_addr(bit [43:0] root, int levels, bit x4, bit [63:0] va, int level);
  bit [47:0] addr;
  addr = pt.pte_addr(root, levels, x4, va, level);
  if (addr == '1) $fatal(1, "no table of level %0d above %h", level, va);
  return addr;
endfunction

int cov_lookups;

function automatic void cov_fault(int core, skh_lane_e lane, skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc,
                                  bit [1:0] fault, string label);
  void'(expect_fault(core, lane, ctx, va, acc, fault, label));
  cov_lookups++;
endfunction

// Faults of every kind at every level of one walk. Every case takes a root
// entry of its own (2^stride_log2 bytes apart), so that an invalid upper PTE
// of one case leaves the others alone.
task automatic cov_level_faults(bit [43:0] root, int levels, bit x4, skh_ctx_t ctx, bit [63:0] base,
                                int stride_log2, bit [1:0] fault, string stage);
  bit [63:0] va;
  bit [63:0] pte;
  bit [47:0] addr;
  bit [7:0] leaf_flags;
  int step;

  // The G-stage treats every access as a U-mode access
  leaf_flags = x4 ? PF_RWXAD | PF_U : PF_RWXAD;
  step = 0;

  for (int level = levels - 1; level >= 0; level--) begin
    // Invalid PTE on the path, with and without other flag bits
    for (int kind = 0; kind < 2; kind++) begin
      va = base + (64'(step++) << stride_log2);
      pt.set_pte(root, levels, x4, va, level, kind == 0 ? 64'h0 : {10'b0, 44'(data_ppn(12)), 2'b00, 8'hFE});
      cov_fault(step % CORES, data_lane(), ctx, va + 64'h18, SKH_ACC_LOAD, fault,
                $sformatf("%s invalid PTE at level %0d", stage, level));
      cov_fault(step % CORES, LANE_ITLB, ctx, va + 64'h40, SKH_ACC_FETCH, fault,
                $sformatf("%s invalid PTE at level %0d", stage, level));
    end

    // Reserved bits, PBMT and N in a pointer above the leaf
    if (level > 0) begin
      for (int b = 0; b < 5; b++) begin
        int bit_index;
        bit_index = b == 0 ? 54 : b == 1 ? 59 : b == 2 ? 61 : b == 3 ? 62 : 63;
        va = base + (64'(step++) << stride_log2);
        pt.map(root, levels, x4, va, data_ppn(12), 12, leaf_flags);
        addr = table_pte_addr(root, levels, x4, va, level);
        pte = mem.read64(addr);
        pte[bit_index] = 1'b1;
        mem.write64(addr, pte);
        cov_fault(step % CORES, data_lane(), ctx, va + 64'h8, b % 2 ? SKH_ACC_STORE : SKH_ACC_LOAD, fault,
                  $sformatf("%s pointer at level %0d with bit %0d", stage, level, bit_index));
      end

      // A, D or U set in a pointer, and for a single stage G alone, which is allowed
      for (int b = 0; b < (x4 ? 3 : 4); b++) begin
        bit [7:0] flag;
        flag = b == 0 ? PF_A : b == 1 ? PF_D : b == 2 ? PF_U : PF_G;
        va = base + (64'(step++) << stride_log2);
        pt.map(root, levels, x4, va, data_ppn(12), 12, leaf_flags);
        addr = table_pte_addr(root, levels, x4, va, level);
        pte = mem.read64(addr);
        pte[7:0] = pte[7:0] | flag;
        mem.write64(addr, pte);
        cov_fault(step % CORES, data_lane(), ctx, va + 64'h10, SKH_ACC_LOAD, flag == PF_G ? FLT_NONE : fault,
                  $sformatf("%s pointer at level %0d with flags %h", stage, level, flag));
      end
    end

    // A leaf at this level: valid, W without R, a reserved bit and a PPN
    // misaligned for the page size. A top-level Sv48 leaf faults whatever it
    // holds.
    for (int kind = 0; kind < 4; kind++) begin
      bit [43:0] ppn;
      bit [63:0] offset;
      bit top;
      top = levels == 4 && level == 3;
      va = base + (64'(step++) << stride_log2);
      ppn = level == 0 ? data_ppn(12) : level == 1 ? data_ppn(21) : level == 2 ? data_ppn(30) : 44'h0;
      offset = level == 0 ? 64'h238 : 64'h1238;
      case (kind)
        0: pte = {10'b0, ppn, 2'b00, leaf_flags};
        1: pte = {10'b0, ppn, 2'b00, leaf_flags & ~PF_R};
        2: pte = {10'b0000001000, ppn, 2'b00, leaf_flags};
        default: pte = {10'b0, ppn | 44'h1, 2'b00, leaf_flags};
      endcase
      pt.set_pte(root, levels, x4, va, level, pte);
      if (kind == 0 && !top) begin
        void'(expect_pa(step % CORES, data_lane(), ctx, va + offset, SKH_ACC_LOAD, {ppn, 12'h0} + 48'(offset),
                        $sformatf("%s leaf at level %0d", stage, level)));
        cov_lookups++;
      end else begin
        cov_fault(step % CORES, kind == 1 ? LANE_ITLB : data_lane(), ctx, va + offset,
                  kind == 1 ? SKH_ACC_FETCH : SKH_ACC_LOAD, kind == 3 && level == 0 ? FLT_NONE : fault,
                  $sformatf("%s leaf at level %0d, case %0d", stage, level, kind));
      end
    end

    // A pointer at the last level
    if (level == 0) begin
      va = base + (64'(step++) << stride_log2);
      pt.set_pte(root, levels, x4, va, 0, {10'b0, 44'(data_ppn(12)), 2'b00, PF_V});
      cov_fault(step % CORES, data_lane(), ctx, va, SKH_ACC_LOAD, fault, $sformatf("%s pointer at the last level", stage));
    end
  end
endtask

// Walk faults of Sv48 and of the G-stage of the final address in Sv39x4 and
// Sv48x4, at every level
task automatic test_cov_walk_faults();
  skh_space space48;
  skh_guest guest39;
  skh_guest guest48;

  space48 = new_space(ATP_SV48);
  guest39 = new_guest(ATP_SV39, 14'h031);
  guest48 = new_guest(ATP_SV48, 14'h2C4);
  cov_lookups = 0;

  cov_level_faults(space48.root, 4, 1'b0, space48.ctx(PRIV_S), 64'h0000_1000_0000_0000, 39, FLT_PAGE, "Sv48");
  cov_level_faults(guest39.root, 3, 1'b1, guest39.ctx(null), 64'h0000_0100_0000_0000, 30, FLT_GUEST_PAGE, "Sv39x4");
  cov_level_faults(guest48.root, 4, 1'b1, guest48.ctx(null), 64'h0001_0000_0000_0000, 39, FLT_GUEST_PAGE, "Sv48x4");
  wait_all_idle();
  min_checks = cov_lookups;
  $display("walk faults: %0d lookups", cov_lookups);
endtask

// A swap inside the host partition at its walker maximum, at eight cores,
// where a core holds at most two miss-queue entries. Core 0 takes both
// walkers of a maximum of 2 with CORE_QUOTA 1, so that its second walk is
// beyond its quota, and core 1's miss must then take that walk by a swap.
// Core 2's miss finds no walk beyond its core's quota and must wait.
task automatic test_cov_swap_at_max();
  skh_space host;
  skh_ctx_t host_ctx;
  bit [63:0] vas[$];
  int held[MAX_CORES];
  int first;
  skh_lookup item;
  string what;

  what = "swap at the host maximum";
  build_reg_table();
  follow_logging = 1'b1;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  ample_credits();
  alloc_monitor();
  host = new_space(ATP_SV39);
  host_ctx = host.ctx();
  reg_write(reg_offset("PART_QUOTA", 0), part_quota_value(8, 2), "host quota and maximum");
  reg_write(reg_offset("CORE_QUOTA", 0), 32'h1, "core 0 quota");

  // Core 0 alone takes the maximum
  vas = alloc_held_pages(host, 64'h0000_0000_5000_0000, 2);
  alloc_post_all(0, host_ctx, vas, what);
  alloc_settle(what);
  alloc_held({what, ", core 0 alone"}, held);
  alloc_expect(what, "core 0", held[0], 2);

  // Core 1 swaps with core 0's walk beyond its quota
  vas = alloc_held_pages(host, 64'h0000_0000_5100_0000, 1);
  first = follow_log.size();
  item = cores[1 % CORES].lookup(LANE_DTLB0, host_ctx, vas[0] + 64'h40, SKH_ACC_LOAD);
  item.label = what;
  alloc_expect_start(1, first, item, what);
  alloc_settle(what);
  alloc_held({what, ", after core 1"}, held);
  alloc_expect(what, "core 0", held[0], 1);
  alloc_expect(what, "core 1", held[1], 1);

  // Core 2 has nothing to swap with
  vas = alloc_held_pages(host, 64'h0000_0000_5200_0000, 1);
  item = cores[2].lookup(LANE_DTLB1, host_ctx, vas[0] + 64'h40, SKH_ACC_LOAD);
  item.label = what;
  alloc_settle(what);
  alloc_held({what, ", after core 2"}, held);
  alloc_expect(what, "core 0", held[0], 1);
  alloc_expect(what, "core 1", held[1], 1);
  alloc_expect(what, "core 2", held[2], 0);

  alloc_release_all();
  wait_all_idle();
  min_checks = 4;
endtask
