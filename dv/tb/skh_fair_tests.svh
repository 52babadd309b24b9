// Serialization token and fairness tests, included in tb_top

// Slack over the spec's figures. The abort at the delay limit waits for the
// home's next snoop, and a grant reaches the BEGIN answer in a few cycles.
localparam longint TOKEN_SNOOP_SLACK = 64;
localparam longint TOKEN_GRANT_SLACK = 40;
localparam longint BEGIN_NO_WAIT = 8;

// The END answer may trail the commit point, and so the release, by a few cycles
localparam longint HANDOVER_SLACK = 4;

int token_threshold_now = int'(DEF_TOK_THR);
longint snoop_limit_now = longint'(DEF_SNP_LIM);
longint grant_timeout_now = longint'(DEF_GRANT_TO);

// Every request answered RETRY gets another response within L + S + P
// cycles of its first RETRY: the snoop-delay limit, the home's longest
// re-snoop interval and the latency of the snoop that ends it.
typedef struct {
  bit [41:0] line;
  bit [4:0] src;
  longint unsigned sent;
} skh_snoop_seen_t;

skh_snoop_seen_t snoops_seen[int];
longint unsigned retry_first[string];
longint unsigned retry_last[string];
longint unsigned resnoop_max;
longint unsigned retried_wait_max;
int unsigned retried_requests;

function automatic string retry_key(bit [41:0] line, bit [4:0] src);
  return $sformatf("%h/%0d", line, src);
endfunction

task automatic retry_monitor();
  fork
    forever begin
      @(posedge clk);
      if (cluster.link_active !== 1'b1) begin
        snoops_seen.delete();
        retry_first.delete();
        retry_last.delete();
        continue;
      end
      if (cluster.srsp_valid === 1'b1 && cluster.srsp_beat === 1'b0 &&
          snoops_seen.exists(int'(cluster.srsp_id))) begin
        skh_snoop_seen_t seen;
        string key;
        seen = snoops_seen[int'(cluster.srsp_id)];
        snoops_seen.delete(int'(cluster.srsp_id));
        key = retry_key(seen.line, seen.src);
        if (cluster.srsp_resp == SRSP_RETRY) begin
          if (!retry_first.exists(key)) retry_first[key] = cycle;
          if (cycle - retry_first[key] >= longint'(snoop_limit_now)) begin
            fail($sformatf("request of agent %0d for line %h answered RETRY %0d cycles after its first RETRY, the limit is %0d",
                           seen.src, {seen.line, 6'b0}, cycle - retry_first[key], snoop_limit_now));
          end
          retry_last[key] = cycle;
        end else if (retry_first.exists(key)) begin
          longint unsigned waited;
          longint unsigned bound;
          waited = cycle - retry_first[key];
          bound = longint'(snoop_limit_now) + resnoop_max + (cycle - seen.sent);
          retried_requests++;
          if (waited > retried_wait_max) retried_wait_max = waited;
          if (waited > bound) begin
            fail($sformatf("request of agent %0d for line %h answered %0d cycles after its first RETRY, L + S + P is %0d",
                           seen.src, {seen.line, 6'b0}, waited, bound));
          end
          retry_first.delete(key);
          retry_last.delete(key);
        end
      end
      if (cluster.snp_valid === 1'b1) begin
        string key;
        key = retry_key(cluster.snp_line, cluster.snp_src);
        snoops_seen[int'(cluster.snp_id)] = '{cluster.snp_line, cluster.snp_src, cycle};
        if (retry_last.exists(key) && cycle - retry_last[key] > resnoop_max) begin
          resnoop_max = cycle - retry_last[key];
        end
      end
    end
  join_none
endtask

task automatic run_fair_test(string name);
  bit monitored;
  int value;
  monitored = name.substr(0, 4) == "token" || name == "fair_target";
  if (monitored) retry_monitor();
  if ($value$plusargs("SNOOP_LIMIT=%d", value)) begin
    reg_write(reg_offset("SNOOP_LIMIT"), 32'(value), "snoop-delay limit");
    snoop_limit_now = longint'(value);
  end
  if ($value$plusargs("GRANT_TIMEOUT=%d", value)) begin
    reg_write(reg_offset("GRANT_TIMEOUT"), 32'(value), "grant timeout");
    grant_timeout_now = longint'(value);
    tx_model.grant_timeout = value;
  end
  case (name)
    "fair_target": test_fair_target();
    "token_all": test_token_all();
    "token_capacity": test_token_capacity();
    "token_delay_limit": test_token_delay_limit();
    "token_grant_timeout": test_token_grant_timeout();
    "token_reset": test_token_reset();
    "token_successive": test_token_successive();
    default: hand_test_to(TESTS_ISO);
  endcase
  if (monitored) begin
    $display("retry monitor: %0d retried requests, longest wait %0d cycles after the first RETRY, longest re-snoop %0d cycles",
             retried_requests, retried_wait_max, resnoop_max);
  end
endtask

// One conflict abort: the core reads a fresh line and the probe takes it
// with a ReadUnique. Returns the token hint of the abort.
task automatic conflict_abort(int core, output bit token);
  bit [47:0] x;
  bit [63:0] value;
  bit [511:0] line_data;
  int events;
  x = tx_area(1);
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  tx_cores[core].load(x, 3, value);
  probe.read(REQ_READ_UNIQUE, x, line_data);
  tx_cores[core].settle();
  expect_abort(core, events, ABR_CONFLICT, "read line taken by the probe");
  token = tx_cores[core].last_token;
endtask

// A commit clears the count, then the threshold-th conflict abort requests
// the token. With aborts given, the core stops after that many.
task automatic request_token(int core, int aborts = 0);
  bit [1:0] status;
  bit token;
  tx_cores[core].begin_tx();
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, "empty transaction");
  if (aborts == 0) aborts = token_threshold_now;
  for (int n = 1; n <= aborts; n++) begin
    conflict_abort(core, token);
    if (token != (n == token_threshold_now)) begin
      fail($sformatf("core %0d: conflict abort %0d of %0d gave token hint %0d", core, n,
                     token_threshold_now, token));
    end
  end
endtask

// The probe's ReadUnique of a line, run in the background
bit [511:0] probe_data[bit [41:0]];
longint unsigned probe_done_cycle[bit [41:0]];

task automatic probe_unique(bit [47:0] pa);
  fork
    begin
      bit [511:0] line_data;
      probe.read(REQ_READ_UNIQUE, pa, line_data);
      probe_data[pa[47:6]] = line_data;
      probe_done_cycle[pa[47:6]] = cycle;
    end
  join_none
endtask

function automatic bit probe_finished(bit [47:0] pa);
  return probe_done_cycle.exists(pa[47:6]);
endfunction

// The first RETRY from a given count on
task automatic wait_retry(int unsigned retries_before, int bound, output longint unsigned when);
  longint unsigned start;
  start = cycle;
  while (home.srsp_retries == retries_before && cycle - start < longint'(bound)) @(posedge clk);
  when = cycle;
  if (home.srsp_retries == retries_before) fail($sformatf("no RETRY within %0d cycles", bound));
endtask

// A BEGIN that needs no grant is taken at once, and a conflict then aborts
// the transaction without any RETRY
task automatic expect_plain_transaction(int core, string what);
  bit [47:0] x;
  bit [63:0] value;
  bit [511:0] line_data;
  int unsigned retries;
  int events;
  x = tx_area(1);
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  if (tx_cores[core].begin_wait > BEGIN_NO_WAIT) begin
    fail($sformatf("core %0d: BEGIN %s waited %0d cycles", core, what, tx_cores[core].begin_wait));
  end
  tx_cores[core].load(x, 3, value);
  retries = home.srsp_retries;
  probe.read(REQ_READ_UNIQUE, x, line_data);
  tx_cores[core].settle();
  expect_abort(core, events, ABR_CONFLICT, what);
  if (home.srsp_retries != retries) begin
    fail($sformatf("core %0d: a snoop was retried %s", core, what));
  end
endtask

// Every core requests at once, then holds the token in turn
task automatic test_token_all();
  longint unsigned granted[MAX_CORES];
  longint unsigned ended[MAX_CORES];
  int order[$];
  int finished;
  bit [47:0] lines;
  int unsigned retries;
  lines = tx_area(CORES);

  finished = 0;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        request_token(core);
        finished++;
      end
    join_none
  end
  while (finished < CORES) @(posedge clk);
  wait_cycles(20);

  // Every BEGIN waits for its grant. The holder reads its line, the probe
  // asks for it and is retried, and the holder commits.
  retries = home.srsp_retries;
  finished = 0;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        bit [1:0] status;
        bit [63:0] value;
        int events;
        events = tx_cores[core].abort_events;
        tx_cores[core].begin_tx();
        granted[core] = tx_cores[core].begin_answer_cycle;
        order.push_back(core);
        if (!tx_cores[core].holder) fail($sformatf("core %0d: BEGIN after the token hint is not the holder's", core));
        tx_cores[core].load(lines + 48'(core * 64), 3, value);
        probe_unique(lines + 48'(core * 64));
        wait_cycles(80);
        tx_cores[core].end_tx(status);
        ended[core] = cycle;
        expect_status(core, status, TXST_OK, "holder's END");
        expect_no_abort(core, events, "holder retrying the probe");
        finished++;
      end
    join_none
  end
  while (finished < CORES) @(posedge clk);
  for (int c = 0; c < CORES; c++) while (!probe_finished(lines + 48'(c * 64))) @(posedge clk);

  // One holder at a time, granted round-robin
  for (int i = 1; i < order.size(); i++) begin
    if (granted[order[i]] + HANDOVER_SLACK < ended[order[i-1]]) begin
      fail($sformatf("core %0d's BEGIN was answered in cycle %0d, before core %0d's END answer in %0d",
                     order[i], granted[order[i]], order[i-1], ended[order[i-1]]));
    end
    if (order[i] != (order[i-1] + 1) % CORES) begin
      fail($sformatf("grant %0d went to core %0d after core %0d, not round-robin", i, order[i],
                     order[i-1]));
    end
  end
  if (home.srsp_retries - retries < CORES) begin
    fail($sformatf("%0d RETRY answers for %0d holders", home.srsp_retries - retries, CORES));
  end
  $display("token: grant order %p, %0d RETRY answers", order, home.srsp_retries - retries);
  for (int c = 0; c < CORES; c++) begin
    if (probe_data[42'((lines + 48'(c * 64)) >> 6)][63:0] != tx_model.gold_word(lines + 48'(c * 64))) begin
      fail($sformatf("probe read of core %0d's line did not get the committed data", c));
    end
  end
  drain_and_compare();
endtask

// The holder aborts for read capacity, the token moves on at once
task automatic test_token_capacity();
  int first;
  int second;
  int holder;
  int waiter;
  int finished;
  bit [47:0] base;
  bit [47:0] other;
  longint unsigned abort_cycle;
  bit [1:0] status;
  int events;
  first  = 0;
  second = CORES - 1;
  base   = tx_area(1);
  other  = tx_area(1);
  fork
    request_token(first);
    request_token(second);
  join
  wait_cycles(20);

  finished = 0;
  holder = -1;
  fork
    begin
      tx_cores[first].begin_tx();
      if (holder < 0) holder = first;
      finished++;
    end
    begin
      tx_cores[second].begin_tx();
      if (holder < 0) holder = second;
      finished++;
    end
  join_none
  while (holder < 0) @(posedge clk);
  waiter = holder == first ? second : first;
  wait_cycles(30);
  if (finished != 1) fail("both BEGINs were taken while one core holds the token");

  // A ninth line in one read-set set
  events = tx_cores[holder].abort_events;
  for (int i = 0; i < RSET_WAYS + 1; i++) void'(tx_cores[holder].post(1'b0, base + 48'(i) * 48'h10_0000, 3));
  tx_cores[holder].wait_accesses();
  tx_cores[holder].settle();
  if (tx_cores[holder].abort_events != events + 1) begin
    fail($sformatf("holder core %0d gave %0d abort events for a ninth line in one set", holder,
                   tx_cores[holder].abort_events - events));
  end else if (tx_cores[holder].last_reason != ABR_READ_CAP) begin
    fail($sformatf("holder core %0d aborted with reason %0d, the test wants %0d", holder,
                   tx_cores[holder].last_reason, ABR_READ_CAP));
  end
  if (tx_cores[holder].last_token) fail("the holder's capacity abort requested the token again");
  abort_cycle = tx_cores[holder].last_abort_cycle;
  tx_cores[holder].end_tx(status);
  while (finished < 2) begin
    @(posedge clk);
    if (cycle > abort_cycle + TOKEN_GRANT_SLACK) begin
      fail($sformatf("core %0d's BEGIN not taken %0d cycles after the holder's abort", waiter,
                     TOKEN_GRANT_SLACK));
      break;
    end
  end
  if (!tx_cores[waiter].holder) fail($sformatf("core %0d was not granted the token", waiter));
  void'(tx_cores[waiter].post(1'b1, other, 3, 64'h00c0_ffee));
  tx_cores[waiter].end_tx(status);
  expect_status(waiter, status, TXST_OK, "second holder's END");
  expect_plain_transaction(holder, "after its held transaction aborted for capacity");
  $display("token: core %0d aborted for capacity, core %0d granted %0d cycles later", holder,
           waiter, tx_cores[waiter].begin_answer_cycle - abort_cycle);
  drain_and_compare();
endtask

// RETRY until the snoop-delay limit, then the next conflicting snoop aborts the holder
task automatic test_token_delay_limit();
  int holder;
  bit [47:0] x;
  bit [63:0] value;
  bit [1:0] status;
  int unsigned retries;
  longint unsigned first_retry;
  longint unsigned aborted_at;
  longint unsigned round_trip;
  int events;
  holder = CORES - 1;
  x = tx_area(1);
  round_trip = longint'(home.latency) + longint'(home.resnoop_interval) + 20;
  request_token(holder);
  events = tx_cores[holder].abort_events;
  tx_cores[holder].begin_tx();
  if (!tx_cores[holder].holder) fail("BEGIN after the token hint is not the holder's");
  tx_cores[holder].load(x, 3, value);
  retries = home.srsp_retries;
  probe_unique(x);
  wait_retry(retries, 2 * home.latency + 100, first_retry);

  // The holder keeps its transaction open
  while (tx_cores[holder].abort_events == events) begin
    @(posedge clk);
    if (cycle > first_retry + longint'(snoop_limit_now + TOKEN_SNOOP_SLACK)) break;
  end
  aborted_at = tx_cores[holder].last_abort_cycle;
  if (tx_cores[holder].abort_events == events) begin
    fail($sformatf("holder not aborted %0d cycles after its first RETRY (limit %0d)",
                   snoop_limit_now + TOKEN_SNOOP_SLACK, snoop_limit_now));
  end else begin
    if (tx_cores[holder].last_reason != ABR_CONFLICT) begin
      fail($sformatf("holder aborted with reason %0d at the delay limit", tx_cores[holder].last_reason));
    end
    if (aborted_at < first_retry + longint'(snoop_limit_now)) begin
      fail($sformatf("holder aborted %0d cycles after its first RETRY, before the limit of %0d",
                     aborted_at - first_retry, snoop_limit_now));
    end
    if (tx_cores[holder].last_token) fail("the holder's own conflict abort requested the token");
  end
  while (!probe_finished(x)) begin
    @(posedge clk);
    if (cycle > first_retry + longint'(snoop_limit_now) + 2 * round_trip) begin
      fail($sformatf("retried ReadUnique not done %0d cycles after its first RETRY",
                     longint'(snoop_limit_now) + 2 * round_trip));
      break;
    end
  end
  tx_cores[holder].end_tx(status);
  expect_status(holder, status, TXST_NOT_IN_TX, "END after the holder's abort");
  $display("token: holder retried %0d snoops, aborted %0d cycles after the first RETRY (limit %0d), request done after %0d",
           home.srsp_retries - retries, aborted_at - first_retry, snoop_limit_now,
           probe_done_cycle[x[47:6]] - first_retry);
  expect_plain_transaction(holder, "after the delay limit");
  drain_and_compare();
endtask

// A grant that no BEGIN uses is withdrawn after the grant timeout
task automatic test_token_grant_timeout();
  int idle;
  int busy;
  bit token;
  longint unsigned requested;
  longint unsigned busy_requested;
  longint unsigned due;
  bit [1:0] status;
  idle = 0;
  busy = CORES - 1;

  // Both cores one abort short of the threshold, then the idle core asks
  // first and the busy core right after it
  fork
    request_token(idle, token_threshold_now - 1);
    request_token(busy, token_threshold_now - 1);
  join
  conflict_abort(idle, token);
  if (!token) fail($sformatf("core %0d: no token hint at the threshold", idle));
  requested = tx_cores[idle].last_abort_cycle;
  conflict_abort(busy, token);
  if (!token) fail($sformatf("core %0d: no token hint at the threshold", busy));
  busy_requested = tx_cores[busy].last_abort_cycle;

  // The idle core was granted first and never begins, so the busy core waits
  // out the rest of the grant timeout
  tx_cores[busy].begin_tx();
  if (!tx_cores[busy].holder) fail("BEGIN after the token hint is not the holder's");
  due = requested + longint'(grant_timeout_now);
  if (busy_requested > due) due = busy_requested;
  if (tx_cores[busy].begin_answer_cycle > due + TOKEN_GRANT_SLACK) begin
    fail($sformatf("core %0d's BEGIN answered %0d cycles after core %0d's request, the grant timeout is %0d",
                   busy, tx_cores[busy].begin_answer_cycle - requested, idle, grant_timeout_now));
  end
  if (tx_cores[busy].begin_answer_cycle + TOKEN_GRANT_SLACK < requested + longint'(grant_timeout_now)) begin
    fail($sformatf("core %0d's BEGIN answered %0d cycles after core %0d's request, inside the grant timeout of %0d",
                   busy, tx_cores[busy].begin_answer_cycle - requested, idle, grant_timeout_now));
  end
  tx_cores[busy].end_tx(status);
  expect_status(busy, status, TXST_OK, "END of the busy core");
  $display("token: unused grant withdrawn, the next BEGIN answered %0d cycles after the idle core's request and %0d after its own (timeout %0d)",
           tx_cores[busy].begin_answer_cycle - requested,
           tx_cores[busy].begin_answer_cycle - busy_requested, grant_timeout_now);

  // The idle core's request went with its grant
  expect_plain_transaction(idle, "after its grant was withdrawn");
  drain_and_compare();
endtask

// Reset while one core holds the token and another waits for it
task automatic test_token_reset();
  int holder;
  int waiter;
  bit [47:0] x;
  bit [63:0] value;
  bit waiter_lost;
  holder = 0;
  waiter = CORES - 1;
  x = tx_area(1);
  request_token(holder);
  tx_cores[holder].begin_tx();
  if (!tx_cores[holder].holder) fail("BEGIN after the token hint is not the holder's");
  tx_cores[holder].load(x, 3, value);
  request_token(waiter);
  waiter_lost = 1'b0;
  fork
    begin
      bit [1:0] status;
      bit [2:0] depth;
      tx_cores[waiter].txop(TXOP_BEGIN, 8'h00, status, depth);
      waiter_lost = tx_cores[waiter].op_lost;
    end
  join_none
  wait_cycles(60);
  if (tx_cores[waiter].op_done) fail("the waiter's BEGIN was answered while the token was held");
  pulse_reset(3);
  wait_cycles(4);
  if (!waiter_lost) fail("the waiter's BEGIN was not lost at reset");
  expect_plain_transaction(waiter, "after reset, with the request it had before");
  expect_plain_transaction(holder, "after reset, as the former holder");
  drain_and_compare();
endtask

// A request that one holder retried meets the next holder, which has read
// its line. The next holder aborts instead of retrying it again.
task automatic test_token_successive();
  int first;
  int second;
  bit [47:0] x;
  bit [63:0] value;
  bit [1:0] status;
  int unsigned retries;
  int unsigned retries_at_release;
  longint unsigned first_retry;
  int events;
  first = 0;
  second = CORES - 1;
  x = tx_area(1);

  // A longer re-snoop interval leaves room for the second holder to read X
  home.resnoop_interval = 40;
  request_token(first);
  tx_cores[first].begin_tx();
  if (!tx_cores[first].holder) fail("BEGIN after the token hint is not the holder's");
  tx_cores[first].load(x, 3, value);
  request_token(second);
  events = tx_cores[second].abort_events;
  fork
    begin
      tx_cores[second].begin_tx();
      void'(tx_cores[second].post(1'b0, x, 3));
    end
  join_none

  // The first holder commits right after its third RETRY of the probe
  retries = home.srsp_retries;
  probe_unique(x);
  wait_retry(retries, 4 * home.latency + 200, first_retry);
  while (home.srsp_retries < retries + 3) @(posedge clk);
  tx_cores[first].end_tx(status);
  expect_status(first, status, TXST_OK, "first holder's END");
  retries_at_release = home.srsp_retries;

  while (!probe_finished(x)) begin
    @(posedge clk);
    if (cycle > first_retry + longint'(snoop_limit_now) + 4 * (longint'(home.latency) + 40)) break;
  end
  if (!probe_finished(x)) fail("the retried ReadUnique never completed");
  wait_cycles(20);
  if (!tx_cores[second].holder) fail("the second core's BEGIN did not take the token");
  if (tx_cores[second].abort_events != events + 1 || tx_cores[second].last_reason != ABR_CONFLICT) begin
    fail($sformatf("the second holder gave %0d abort events (last reason %0d), the test wants one conflict abort",
                   tx_cores[second].abort_events - events, tx_cores[second].last_reason));
  end
  if (home.srsp_retries != retries_at_release) begin
    fail($sformatf("%0d more RETRY answers after the first holder released the token",
                   home.srsp_retries - retries_at_release));
  end
  tx_cores[second].end_tx(status);
  $display("token: request retried %0d times by the first holder, done %0d cycles after its first RETRY (limit %0d, longest re-snoop %0d)",
           retries_at_release - retries,
           probe_finished(x) ? probe_done_cycle[x[47:6]] - first_retry : 0, snoop_limit_now,
           resnoop_max);
  home.resnoop_interval = 16;
  drain_and_compare();
endtask

// Fairness target: eight cores on 16 shared lines, retried until each commits
int fair_sections[MAX_CORES];
int fair_attempts[MAX_CORES];
int fair_increments[MAX_CORES];

task automatic fair_core(int core, bit [47:0] lines, longint unsigned stop);
  while (cycle < stop) begin
    int accesses;
    int picks;
    bit [47:0] pas[$];
    bit increment[$];
    accesses = $urandom_range(4, 12);
    picks = 0;
    while (picks < accesses) begin
      pas.push_back(lines + 48'($urandom_range(15) * 64 + $urandom_range(7) * 8));
      increment.push_back(accesses - picks >= 2 && chance(50));
      picks += increment[$] ? 2 : 1;
    end

    // Retried until it commits or the run ends
    forever begin
      bit [1:0] status;
      bit [2:0] depth;
      bit gone;
      int done_increments;
      if (cycle >= stop) break;
      fair_attempts[core]++;
      tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
      gone = status != TXST_OK;
      done_increments = 0;
      foreach (pas[i]) begin
        skh_tx_access access;
        if (gone) break;
        access = tx_cores[core].post(1'b0, pas[i], 3);
        tx_cores[core].access_wait(access);
        if (access.status == TXR_ABORTED ||
            tx_cores[core].aborted_serial == tx_cores[core].tx_serial) begin
          gone = 1'b1;
        end else if (increment[i]) begin
          void'(tx_cores[core].post(1'b1, pas[i], 3, skh_tx_core::loaded(access) + 1));
          done_increments++;
        end
      end
      if (!gone) begin
        tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
        if (status == TXST_OK) begin
          if (cycle <= stop) fair_sections[core]++;
          fair_increments[core] += done_increments;
          break;
        end
      end
      wait_cycles($urandom_range(0, 16));
    end
  end
endtask

task automatic test_fair_target();
  int cycles;
  int threshold;
  int finished;
  int total;
  int lowest;
  int lowest_core;
  longint sum;
  longint increments;
  longint unsigned stop;
  bit [47:0] lines;
  string counts;
  int share_permille;
  if (!$value$plusargs("FAIR_CYCLES=%d", cycles)) cycles = 200000;
  threshold = int'(DEF_TOK_THR);
  if ($value$plusargs("TOKEN_THRESHOLD=%d", threshold)) begin
    set_token_threshold(threshold);
    token_threshold_now = threshold;
  end
  watchdog_limit = cycle + longint'(cycles) + 150000;
  tx_model.strict = 1'b0;

  // RETRY traffic queues snoops in the block for well over the usual eight
  // cycles, and an insert that meets a snoop still in flight may conflict
  tx_model.race_cycles = 64;
  for (int c = 0; c < CORES; c++) begin
    dcaches[c].evict_percent = 1;
    dcaches[c].capacity = 12;
  end
  lines = tx_area(16);
  for (int i = 0; i < 16 * 8; i++) tx_model.preset(lines + 48'(i * 8), 64'd0);

  stop = cycle + longint'(cycles);
  finished = 0;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        fair_core(core, lines, stop);
        finished++;
      end
    join_none
  end
  while (finished < CORES) @(posedge clk);
  drain_and_compare();

  // Every increment of a committed section is in memory exactly once
  increments = 0;
  sum = 0;
  for (int c = 0; c < CORES; c++) increments += longint'(fair_increments[c]);
  for (int i = 0; i < 16 * 8; i++) sum += longint'(mem.read64(lines + 48'(i * 8)));
  if (sum != increments) begin
    fail($sformatf("memory holds %0d increments, committed sections made %0d", sum, increments));
  end

  total = 0;
  lowest = fair_sections[0];
  lowest_core = 0;
  counts = "";
  for (int c = 0; c < CORES; c++) begin
    total += fair_sections[c];
    counts = {counts, $sformatf(" %0d", fair_sections[c])};
    if (fair_sections[c] < lowest) begin
      lowest = fair_sections[c];
      lowest_core = c;
    end
    $display("fairness: core %0d %0d sections in %0d attempts, %0d token requests, %0d as holder",
             c, fair_sections[c], fair_attempts[c], tx_model.token_requests[c],
             tx_model.holder_attempts[c]);
  end
  share_permille = total == 0 ? 0 : lowest * CORES * 1000 / total;
  $display("fairness: threshold %0d, %0d cycles, sections by core%s", threshold, cycles, counts);
  $display("fairness: total %0d, equal share %0d.%0d, lowest core %0d with %0d, lowest share %0d.%0d%% (target 60%%)",
           total, total / CORES, (total * 10 / CORES) % 10, lowest_core, lowest,
           share_permille / 10, share_permille % 10);
  if ($test$plusargs("REPORT_ONLY")) begin
    $display("fairness: figure reported only");
  end else if (total == 0 || share_permille < 600) begin
    fail($sformatf("core %0d completed %0d.%0d%% of its equal share, below 60%%", lowest_core,
                   share_permille / 10, share_permille % 10));
  end
endtask
