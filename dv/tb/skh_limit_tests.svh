// Register and credit limits and failed fills, included in tb_top

localparam int LIMIT_OP_BOUND = 2000;
localparam int LIMIT_ACCESS_BOUND = 1000;
localparam int LIMIT_DRAIN_BOUND = 1000;
localparam int LIMIT_RANDOM_BOUND = 60000;

function automatic bit is_limit_test(string name);
  return name == "limit_grant_timeout0" || name == "limit_wdat_one" || name == "limit_fill_err";
endfunction

task automatic run_limit_test(string name);
  tx_setup();
  build_reg_table();
  case (name)
    "limit_grant_timeout0": test_limit_grant_timeout0();
    "limit_wdat_one": test_limit_wdat_one();
    "limit_fill_err": test_limit_fill_err();
    default: fail($sformatf("no limit test named %s", name));
  endcase
endtask

// A hung block leaves the bench processes waiting, so the test stops here
// with its errors instead of running into the watchdog
task automatic limit_give_up();
  home.dump();
  $fatal(1, "FAIL %s: %0d errors", test_name, error_count);
endtask

// Transaction operation with a bound on its answer
task automatic limit_op(int core, bit [TXOP_W-1:0] op, output bit [1:0] status,
                        output bit [2:0] depth, input string what);
  bit done;
  bit [1:0] got_status;
  bit [2:0] got_depth;
  longint unsigned start;
  done = 1'b0;
  start = cycle;
  fork
    begin
      tx_cores[core].txop(op, 8'h00, got_status, got_depth);
      done = 1'b1;
    end
  join_none
  while (!done && cycle - start < longint'(LIMIT_OP_BOUND)) @(posedge clk);
  if (!done) begin
    fail($sformatf("core %0d: %s not answered within %0d cycles", core, what, LIMIT_OP_BOUND));
    limit_give_up();
  end
  status = got_status;
  depth  = got_depth;
endtask

task automatic limit_access_wait(int core, skh_tx_access access, string what);
  longint unsigned start;
  start = cycle;
  while (!access.done && cycle - start < longint'(LIMIT_ACCESS_BOUND)) @(posedge clk);
  if (!access.done) begin
    fail($sformatf("core %0d: %s not answered within %0d cycles", core, what, LIMIT_ACCESS_BOUND));
    limit_give_up();
  end
endtask

task automatic limit_grant_timeout(int value);
  reg_write(reg_offset("GRANT_TIMEOUT"), 32'(value), "grant timeout");
  grant_timeout_now = longint'(value);
  tx_model.grant_timeout = value;
endtask

// Token request at GRANT_TIMEOUT 0

task automatic test_limit_grant_timeout0();
  set_token_threshold(1);
  token_threshold_now = 1;

  // BEGIN at every delay after the abort that requests the token
  limit_grant_timeout(0);
  for (int delay = 0; delay <= 12; delay++) limit_token_round(0, delay, -1);

  // GRANT_TIMEOUT lowered to 0 around the request, so that some writes land
  // while the grant is still young
  for (int lower_at = 0; lower_at <= 12; lower_at++) begin
    limit_grant_timeout(int'(DEF_GRANT_TO));
    limit_token_round(0, 0, lower_at);
  end
  drain_and_compare();
endtask

// A conflict abort from the probe's ReadUnique of a line in the read set,
// then a BEGIN delay cycles after the abort event. With lower_at not
// negative, GRANT_TIMEOUT is written 0 from lower_at cycles after the probe
// starts.
task automatic limit_token_round(int core, int delay, int lower_at);
  bit [47:0] x;
  bit [47:0] y;
  bit [63:0] word;
  bit [511:0] line_data;
  bit [1:0] status;
  bit [2:0] depth;
  int events;
  longint unsigned abort_at;
  skh_tx_access access;
  string what;
  what = lower_at < 0 ? $sformatf("delay %0d", delay) : $sformatf("lowered at %0d", lower_at);
  x = tx_area(1);
  y = tx_area(1);

  // Read of x, taken by the probe
  events = tx_cores[core].abort_events;
  limit_op(core, TXOP_BEGIN, status, depth, "BEGIN of the read");
  expect_status(core, status, TXST_OK, "BEGIN of the read");
  access = tx_cores[core].post(1'b0, x, 3);
  limit_access_wait(core, access, "load of the read set");
  fork
    probe.read(REQ_READ_UNIQUE, x, line_data);
    if (lower_at >= 0) begin
      wait_cycles(lower_at);
      limit_grant_timeout(0);
    end
  join
  tx_cores[core].settle();
  expect_abort(core, events, ABR_CONFLICT, $sformatf("probe's ReadUnique (%s)", what));
  if (!tx_cores[core].last_token) fail($sformatf("core %0d: no token hint at threshold 1 (%s)", core, what));
  abort_at = tx_cores[core].last_abort_cycle;

  // BEGIN runs without the token
  while (cycle < abort_at + longint'(delay)) @(posedge clk);
  limit_op(core, TXOP_BEGIN, status, depth, $sformatf("BEGIN after the token request (%s)", what));
  expect_status(core, status, TXST_OK, $sformatf("BEGIN after the token request (%s)", what));
  if (depth != 3'd1) fail($sformatf("core %0d: BEGIN after the token request (%s) answered depth %0d", core, what, depth));
  if (tx_cores[core].begin_wait > TOKEN_GRANT_SLACK) begin
    fail($sformatf("core %0d: BEGIN after the token request (%s) waited %0d cycles", core, what,
                   tx_cores[core].begin_wait));
  end

  // The transaction runs and commits
  word = random_word();
  access = tx_cores[core].post(1'b1, y, 3, word);
  limit_access_wait(core, access, "store after the token request");
  access = tx_cores[core].post(1'b0, y, 3);
  limit_access_wait(core, access, "load after the token request");
  if (access.status != TXR_ABORTED && skh_tx_core::loaded(access) != word) begin
    fail($sformatf("core %0d: load of its own store read %h, the test wants %h", core,
                   skh_tx_core::loaded(access), word));
  end
  limit_op(core, TXOP_END, status, depth, $sformatf("END after the token request (%s)", what));
  expect_status(core, status, TXST_OK, $sformatf("END after the token request (%s)", what));
endtask

// WriteBacks with one WDAT credit

task automatic test_limit_wdat_one();
  int wdat;
  int sections;
  bit [47:0] lines[$];
  longint unsigned start;
  wdat = 1;
  void'($value$plusargs("WDAT_CREDITS=%d", wdat));
  if (!$value$plusargs("SECTIONS=%d", sections)) sections = 6;
  home.req_credits = 4;
  home.wdat_credits = wdat;
  pulse_reset(3);
  start = cycle;
  while (!home.link_up && cycle - start < 100) @(posedge clk);
  if (!home.link_up) begin
    fail("link not up 100 cycles after reset");
    limit_give_up();
  end
  wait_cycles(10);
  if (home.block_wdat_credits != wdat || home.block_req_credits != 4) begin
    fail($sformatf("block holds %0d REQ and %0d WDAT credits after link-up, the home gave 4 and %0d",
                   home.block_req_credits, home.block_wdat_credits, wdat));
  end
  home.start_log();

  // Commits of one to four lines, each drained by its WriteBack
  for (int count = 1; count <= 4; count++) begin
    bit [47:0] base;
    base = tx_area(count);
    for (int i = 0; i < count; i++) lines.push_back(base + 48'(i * 64));
    limit_commit_lines(0, base, count, "first");
  end

  // New transactions store to the same lines
  for (int i = 0; i < lines.size(); i++) limit_commit_lines(0, lines[i], 1, "second");
  limit_commit_lines(0, lines[0], 2, "third");

  limit_random(sections);
  drain_and_compare();
endtask

// One transaction stores a word in each of count lines from base and
// commits. Each line's WriteBack must then go out and be answered.
task automatic limit_commit_lines(int core, bit [47:0] base, int count, string what);
  bit [1:0] status;
  bit [2:0] depth;
  int events;
  int logged;
  longint unsigned ended;
  skh_tx_access access;
  events = tx_cores[core].abort_events;
  logged = home.req_log.size();
  limit_op(core, TXOP_BEGIN, status, depth, $sformatf("BEGIN of the %s stores", what));
  for (int i = 0; i < count; i++) begin
    access = tx_cores[core].post(1'b1, base + 48'(i * 64 + 8 * (i % 8)), 3, random_word());
    limit_access_wait(core, access, $sformatf("%s store to line %0d of %0d", what, i, count));
    if (access.status != TXR_STORED) begin
      fail($sformatf("core %0d: %s store answered %0d", core, what, access.status));
    end
  end
  limit_op(core, TXOP_END, status, depth, $sformatf("END of the %s stores", what));
  expect_status(core, status, TXST_OK, $sformatf("END of the %s stores to %0d lines", what, count));
  expect_no_abort(core, events, $sformatf("%s stores to %0d lines", what, count));
  ended = cycle;

  // Every line written back and the home left with nothing of the block
  for (int i = 0; i < count; i++) begin
    bit [41:0] line;
    bit seen;
    line = base[47:6] + 42'(i);
    seen = 1'b0;
    while (!seen) begin
      for (int r = logged; r < home.req_log.size(); r++) begin
        if (home.req_log[r].op == REQ_WRITE_BACK && home.req_log[r].addr[47:6] == line) seen = 1'b1;
      end
      if (seen) break;
      if (cycle - ended > longint'(LIMIT_DRAIN_BOUND)) begin
        fail($sformatf("core %0d: no WriteBack of committed line %h within %0d cycles of END (%s stores, %0d WDAT credits)",
                       core, {line, 6'b0}, LIMIT_DRAIN_BOUND, what, home.wdat_credits));
        limit_give_up();
      end
      @(posedge clk);
    end
  end
  while (home.block_outstanding() != 0) begin
    if (cycle - ended > longint'(LIMIT_DRAIN_BOUND)) begin
      fail($sformatf("core %0d: %0d requests still at the home %0d cycles after END", core,
                     home.block_outstanding(), LIMIT_DRAIN_BOUND));
      limit_give_up();
    end
    @(posedge clk);
  end
endtask

// Elided sections on every core, as in the transaction random test
task automatic limit_random(int sections);
  longint unsigned start;
  longint total;
  longint sum;
  int commits_before[MAX_CORES];
  tx_model.strict = 1'b0;
  for (int c = 0; c < CORES; c++) begin
    dcaches[c].evict_percent = 1;
    dcaches[c].capacity = 12;
    tx_cores[c].gap_percent = $urandom_range(0, 30);
    commits_before[c] = int'(tx_cores[c].commits);
    elide_increments[c] = 0;
    elide_fallbacks[c] = 0;
  end
  elide_lines = tx_area(elide_line_count);
  elide_lock  = tx_area(1);
  for (int i = 0; i < elide_line_count * 8; i++) tx_model.preset(elide_lines + 48'(i * 8), 64'd0);
  tx_model.preset(elide_lock, 64'd0);

  readers_left = CORES;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        for (int s = 0; s < sections; s++) begin
          elide_section(core, 6);
          wait_cycles($urandom_range(0, 30));
        end
        readers_left--;
      end
    join_none
  end
  start = cycle;
  while (readers_left > 0 && cycle - start < longint'(LIMIT_RANDOM_BOUND)) @(posedge clk);
  if (readers_left > 0) begin
    fail($sformatf("%0d cores still in their random sections after %0d cycles with %0d WDAT credits",
                   readers_left, LIMIT_RANDOM_BOUND, home.wdat_credits));
    limit_give_up();
  end
  drain_and_compare();

  total = 0;
  sum = 0;
  for (int c = 0; c < CORES; c++) total += longint'(elide_increments[c]);
  for (int i = 0; i < elide_line_count * 8; i++) sum += longint'(mem.read64(elide_lines + 48'(i * 8)));
  if (sum != total) fail($sformatf("memory holds %0d increments, committed sections made %0d", sum, total));
  for (int c = 0; c < CORES; c++) begin
    int done;
    done = int'(tx_cores[c].commits) - commits_before[c] + elide_fallbacks[c];
    if (done != sections) fail($sformatf("core %0d finished %0d of %0d sections", c, done, sections));
  end
  $display("limit random: %0d sections a core, %0d increments, %0d WDAT credits", sections, total,
           home.wdat_credits);
endtask

// Transactional load waiting on a fill that fails

task automatic test_limit_fill_err();
  home.latency = 80;
  home.rsp_gap_percent = 0;
  for (int bad_beat = 0; bad_beat < 2; bad_beat++) begin
    for (int load_beat = 0; load_beat < 2; load_beat++) begin
      for (int gap = 0; gap <= 5; gap++) limit_fill_round(0, bad_beat, load_beat, gap);
    end
  end

  // The line reads back without the error
  home.rsp_gap_percent = 20;
  drain_and_compare();
endtask

// BEGIN, a store of 8 bytes at offset 8 of a fresh line, then a load of
// bytes the store did not write, in beat load_beat. The ReadUnique's beat
// bad_beat fails, and beat 1 goes out gap idle cycles after beat 0.
task automatic limit_fill_round(int core, int bad_beat, int load_beat, int gap);
  bit [47:0] x;
  bit [1:0] status;
  bit [2:0] depth;
  int events;
  skh_tx_access store;
  skh_tx_access load;
  string what;
  longint unsigned start;
  what = $sformatf("error on beat %0d, load in beat %0d, %0d cycles between beats", bad_beat,
                   load_beat, gap);
  x = tx_area(1);
  home.error_beats = bad_beat + 1;
  home.set_error_line(x, 1'b1);
  home.beat_gap_lines[x[47:6]] = gap;
  events = tx_cores[core].abort_events;

  limit_op(core, TXOP_BEGIN, status, depth, "BEGIN");
  expect_status(core, status, TXST_OK, "BEGIN");
  store = tx_cores[core].post(1'b1, x + 48'd8, 3, random_word());
  wait_cycles(10);
  load = tx_cores[core].post(1'b0, x + 48'(load_beat * 32 + (load_beat == 0 ? 0 : 8)), 3);
  limit_access_wait(core, load, $sformatf("load waiting for the fill (%s)", what));
  limit_access_wait(core, store, $sformatf("store (%s)", what));
  if (load.status != TXR_ABORTED) begin
    fail($sformatf("core %0d: load of %h answered %0d with %h, the test wants ABORTED (%s)", core,
                   load.pa, load.status, load.rdata, what));
  end

  // The memory-error abort follows
  start = cycle;
  while (tx_cores[core].abort_events == events && cycle - start < longint'(LIMIT_ACCESS_BOUND))
    @(posedge clk);
  expect_abort(core, events, ABR_MEM_ERROR, $sformatf("failed ReadUnique (%s)", what));
  limit_op(core, TXOP_END, status, depth, "END after the failed fill");
  if (status != TXST_ABORTED && status != TXST_NOT_IN_TX) begin
    fail($sformatf("core %0d: END after the failed fill answered %0d (%s)", core, status, what));
  end
  home.set_error_line(x, 1'b0);
  home.beat_gap_lines.delete(x[47:6]);
  wait_cycles(100);
endtask
