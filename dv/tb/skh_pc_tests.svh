// Protocol cases around the token holder's RETRY and a walk's CAS, included in tb_top

function automatic bit is_pc_test(string name);
  case (name)
    "pc_retry_with_committed_data", "pc_retry_to_back", "pc_own_walker_cas": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_pc_test(string name);
  tx_setup();
  retry_monitor();
  case (name)
    "pc_retry_with_committed_data": test_pc_retry_with_committed_data();
    "pc_retry_to_back": test_pc_retry_to_back();
    default: test_pc_own_walker_cas();
  endcase
  $display("retry monitor: %0d retried requests, longest wait %0d cycles after the first RETRY",
           retried_requests, retried_wait_max);
endtask

// Cluster traffic of one line
typedef struct {
  longint unsigned cycle;
  bit [4:0] src;
  bit [1:0] op;
  bit [5:0] id;
  bit answered;
  bit [1:0] response;
  longint unsigned answer_cycle;
  bit [511:0] data;
} pc_snoop_t;

typedef struct {
  longint unsigned cycle;
  bit [2:0] op;
  bit [4:0] src;
  bit [9:0] txid;
  bit [47:0] addr;
  bit done;
  longint unsigned done_cycle;
} pc_request_t;

bit pc_watching;
bit [41:0] pc_line;
pc_snoop_t pc_snoops[$];
pc_request_t pc_requests[$];
int pc_data_snoop = -1;

function automatic void pc_watch(bit [47:0] pa);
  pc_line = pa[47:6];
  pc_snoops.delete();
  pc_requests.delete();
  pc_data_snoop = -1;
  pc_watching   = 1'b1;
endfunction

// Responses are taken before requests, so a CAS sent in the cycle of a
// ReadUnique's last beat finds that ReadUnique done
function automatic void pc_sample();
  if (cluster.rsp_valid === 1'b1 && (cluster.rsp_op != RSP_DATA || cluster.rsp_beat === 1'b1)) begin
    foreach (pc_requests[i]) begin
      if (!pc_requests[i].done && pc_requests[i].txid == cluster.rsp_txid) begin
        pc_requests[i].done = 1'b1;
        pc_requests[i].done_cycle = cycle;
      end
    end
  end

  if (cluster.req_valid === 1'b1 && cluster.req_addr[47:6] == pc_line) begin
    pc_request_t request;
    request.cycle = cycle;
    request.op = cluster.req_op;
    request.src = cluster.req_src;
    request.txid = cluster.req_txid;
    request.addr = cluster.req_addr;
    request.done = 1'b0;
    request.done_cycle = 0;
    pc_requests.push_back(request);
  end

  if (cluster.srsp_valid === 1'b1) begin
    if (cluster.srsp_beat === 1'b1 && pc_data_snoop >= 0) begin
      pc_snoops[pc_data_snoop].data[511:256] = cluster.srsp_data;
      pc_data_snoop = -1;
    end else if (cluster.srsp_beat !== 1'b1) begin
      foreach (pc_snoops[i]) begin
        if (pc_snoops[i].answered || pc_snoops[i].id != cluster.srsp_id) continue;
        pc_snoops[i].answered = 1'b1;
        pc_snoops[i].response = cluster.srsp_resp;
        pc_snoops[i].answer_cycle = cycle;
        if (cluster.srsp_resp == SRSP_ACK_DATA) begin
          pc_snoops[i].data[255:0] = cluster.srsp_data;
          pc_data_snoop = i;
        end
        break;
      end
    end
  end

  if (cluster.snp_valid === 1'b1 && cluster.snp_line == pc_line) begin
    pc_snoop_t snoop;
    snoop.cycle = cycle;
    snoop.src = cluster.snp_src;
    snoop.op = cluster.snp_op;
    snoop.id = cluster.snp_id;
    snoop.answered = 1'b0;
    snoop.response = SRSP_ACK;
    snoop.answer_cycle = 0;
    snoop.data = '0;
    pc_snoops.push_back(snoop);
  end
endfunction

always @(posedge clk) begin
  if (pc_watching && rst_n === 1'b1 && cluster.link_active === 1'b1) pc_sample();
end

function automatic void pc_report(string what);
  string responses[3] = '{"ACK", "ACK_DATA", "RETRY"};
  foreach (pc_snoops[i]) begin
    $display("%s: snoop op %0d of agent %0d in cycle %0d answered %s in cycle %0d", what,
             pc_snoops[i].op, pc_snoops[i].src, pc_snoops[i].cycle,
             pc_snoops[i].answered ? responses[pc_snoops[i].response] : "never",
             pc_snoops[i].answer_cycle);
  end
  foreach (pc_requests[i]) begin
    $display("%s: request op %0d of core %0d txid %h in cycle %0d answered in cycle %0d", what,
             pc_requests[i].op, pc_requests[i].src, pc_requests[i].txid, pc_requests[i].cycle,
             pc_requests[i].done_cycle);
  end
endfunction

// Index of the first snoop of an agent from index start on, or -1
function automatic int pc_find_snoop(int src, int start = 0);
  for (int i = start; i < pc_snoops.size(); i++) if (int'(pc_snoops[i].src) == src) return i;
  return -1;
endfunction

function automatic int pc_find_request(bit [2:0] op, int src, int start = 0);
  for (int i = start; i < pc_requests.size(); i++) begin
    if (pc_requests[i].op == op && int'(pc_requests[i].src) == src) return i;
  end
  return -1;
endfunction

task automatic pc_wait_snoop_answer(int src, int bound, output int index);
  longint unsigned start;
  start = cycle;
  index = -1;
  while (cycle - start < longint'(bound)) begin
    index = pc_find_snoop(src);
    if (index >= 0 && pc_snoops[index].answered) return;
    @(posedge clk);
  end
  index = -1;
endtask

task automatic pc_wait_request(bit [2:0] op, int src, int bound, output int index);
  longint unsigned start;
  start = cycle;
  index = pc_find_request(op, src);
  while (index < 0 && cycle - start < longint'(bound)) begin
    @(posedge clk);
    index = pc_find_request(op, src);
  end
endtask

// Whether a bench agent's request for the line has reached the head of the home's queue
function automatic bit pc_agent_started(bit [41:0] line, int src);
  if (!home.line_queue.exists(line) || home.line_queue[line].size() == 0) return 1'b0;
  return !home.line_queue[line][0].from_block && int'(home.line_queue[line][0].src) == src &&
      home.line_queue[line][0].state == HOME_BUSY;
endfunction

function automatic bit pc_block_unique_started(bit [41:0] line);
  if (!home.line_queue.exists(line) || home.line_queue[line].size() == 0) return 1'b0;
  return home.line_queue[line][0].from_block && home.line_queue[line][0].op == REQ_READ_UNIQUE &&
      home.line_queue[line][0].state == HOME_BUSY;
endfunction

function automatic bit [511:0] pc_gold_line(bit [47:0] pa);
  bit [511:0] line_data;
  for (int w = 0; w < 8; w++)
  line_data[w*64+:64] = tx_model.gold_word({pa[47:6], 6'b0} + 48'(w * 8));
  return line_data;
endfunction

// DR-6. The committer holds X committed behind a WriteBack that has no WDAT
// credits, the holder has stored X with its ReadUnique queued at the home,
// and the holder and the reader have read X. We delay the probe's SnpUnique
// with late invalidation answers so that all of this is in place first.
task automatic test_pc_retry_with_committed_data();
  int holder;
  int committer;
  int reader;
  bit [47:0] x;
  bit [47:0] y;
  bit [47:0] spend;
  bit [47:0] pas[$];
  bit [63:0] values[$];
  bit [511:0] committed_line;
  bit [511:0] last_line;
  bit [63:0] holder_word;
  bit [63:0] value;
  bit [1:0] status;
  bit [1:0] committer_status;
  int holder_events;
  int reader_events;
  int committer_events;
  int probe_snoop;
  int own_snoop;
  int index;
  longint unsigned first_retry;
  longint unsigned commit_cycle;
  skh_tx_access reader_load;
  skh_tx_access holder_load;

  if (CORES < 3) begin
    fail("the case needs three cores");
    return;
  end
  holder = CORES - 1;
  committer = 0;
  reader = 1;
  x = tx_area(1);
  y = tx_area(1);
  holder_word = 64'h0000_6eed_0000_0001;

  // Spend every WDAT credit on drains of the committer and keep the returns
  while (!home.idle() || home.block_wdat_credits != home.wdat_credits ||
         home.block_req_credits != home.req_credits)
    @(posedge clk);
  home.credit_hold = 1'b1;
  spend = tx_area(home.wdat_credits / 2);
  for (int i = 0; i < home.wdat_credits / 2; i++) begin
    pas.push_back(spend + 48'(i * 64));
    values.push_back(random_word());
  end
  commit_words(committer, pas, values);
  while (!home.idle()) @(posedge clk);
  if (home.block_wdat_credits != 0) begin
    fail($sformatf("the block still holds %0d WDAT credits", home.block_wdat_credits));
  end

  // The committer's line X, then a transaction of its own on Y that stays open
  pc_watch(x);
  commit_words(committer, '{x, x + 48'd16}, '{random_word(), random_word()});
  committed_line = pc_gold_line(x);
  wait_cycles(home.latency + 40);
  if (pc_find_request(REQ_WRITE_BACK, committer) >= 0)
    fail("the WriteBack of X left without WDAT credits");
  committer_events = tx_cores[committer].abort_events;
  tx_cores[committer].begin_tx();
  tx_cores[committer].load(y, 3, value);

  request_token(holder);

  // The probe's request waits at the head of X for the invalidation answers
  home.inval_cycles = 150;
  probe_unique(x);
  while (!pc_agent_started(x[47:6], AGENT_PROBE)) @(posedge clk);

  holder_events = tx_cores[holder].abort_events;
  tx_cores[holder].begin_tx();
  if (!tx_cores[holder].holder) fail("BEGIN after the token hint is not the holder's");
  tx_cores[holder].store(x + 48'd8, 3, holder_word);
  pc_wait_request(REQ_READ_UNIQUE, holder, 200, index);
  if (index < 0) fail("the holder's ReadUnique of X never reached the home");
  holder_load = tx_cores[holder].post(1'b0, x + 48'd8, 3, 0, -1, "holder reads its own store");
  tx_cores[holder].access_wait(holder_load);
  if (holder_load.status != TXR_DATA || skh_tx_core::loaded(holder_load) != holder_word) begin
    fail($sformatf(
         "holder's load of its own store answered %0d with %h",
         holder_load.status,
         skh_tx_core::loaded(
             holder_load
         )
         ));
  end

  reader_events = tx_cores[reader].abort_events;
  tx_cores[reader].begin_tx();
  reader_load = tx_cores[reader].post(1'b0, x, 3, 0, -1, "reader of X");
  while (!reader_load.answered) @(posedge clk);
  if (pc_find_snoop(AGENT_PROBE) >= 0)
    fail("the probe's snoop went before the reads were in place");

  // One snoop, three verdicts: retry, conflict and committed data
  for (int waited = 0; waited < 400 && pc_find_snoop(AGENT_PROBE) < 0; waited++) @(posedge clk);
  home.inval_cycles = 0;
  pc_wait_snoop_answer(AGENT_PROBE, 400, probe_snoop);
  if (probe_snoop < 0) begin
    fail("the probe's SnpUnique of X was never answered");
    return;
  end
  first_retry = pc_snoops[probe_snoop].answer_cycle;
  if (pc_snoops[probe_snoop].response != SRSP_RETRY) begin
    fail($sformatf(
         "the probe's SnpUnique of X answered %0d, the holder must retry it",
         pc_snoops[probe_snoop].response
         ));
  end

  tx_cores[holder].end_tx(status);
  commit_cycle = cycle;
  expect_status(holder, status, TXST_OK, "holder's END");
  expect_no_abort(holder, holder_events, "holder retrying the probe");
  if (commit_cycle - first_retry >= longint'(snoop_limit_now)) begin
    fail($sformatf(
         "holder committed %0d cycles after its first RETRY, the limit is %0d",
         commit_cycle - first_retry,
         snoop_limit_now
         ));
  end
  last_line = pc_gold_line(x);
  home.credit_hold = 1'b0;

  tx_cores[reader].settle();
  expect_abort(reader, reader_events, ABR_CONFLICT, "reader of X in the retried snoop");
  tx_cores[reader].end_tx(status);
  expect_status(reader, status, TXST_NOT_IN_TX, "reader's END after its abort");

  // The committed line stayed in the block and went to the holder's ReadUnique
  own_snoop = probe_snoop + 1;
  if (own_snoop >= pc_snoops.size() || int'(pc_snoops[own_snoop].src) != holder) begin
    fail("the snoop after the RETRY was not the holder's own ReadUnique");
  end else if (pc_snoops[own_snoop].response != SRSP_ACK_DATA) begin
    fail($sformatf(
         "the holder's own snoop answered %0d, the committed line must give its data",
         pc_snoops[own_snoop].response
         ));
  end else if (pc_snoops[own_snoop].data != committed_line) begin
    fail($sformatf(
         "the holder's own snoop gave %h, the committed line holds %h",
         pc_snoops[own_snoop].data,
         committed_line
         ));
  end
  while (!probe_finished(
      x
  )) begin
    @(posedge clk);
    if (cycle > first_retry + longint'(snoop_limit_now) + 1000) begin
      fail("the retried ReadUnique of the probe never completed");
      break;
    end
  end
  if (probe_finished(x) && probe_data[x[47:6]] != last_line) begin
    fail($sformatf("the probe got %h, the last committed line is %h", probe_data[x[47:6]], last_line
         ));
  end

  tx_cores[committer].end_tx(committer_status);
  expect_status(committer, committer_status, TXST_OK, "committer's END on Y");
  expect_no_abort(committer, committer_events, "committer holding X committed in the snoop");
  $display(
      "retry with committed data: RETRY in cycle %0d, holder committed %0d cycles later, probe done %0d cycles after its first RETRY",
      first_retry, commit_cycle - first_retry, probe_finished(x
      ) ? probe_done_cycle[x[47:6]] - first_retry : 0);
  drain_and_compare();

  // The snoop that took the committed line withdrew its waiting WriteBack
  if (pc_find_request(REQ_WRITE_BACK, committer) >= 0) begin
    fail("the committer's WriteBack of X reached the home after its line was taken");
  end
  pc_report("retry with committed data");
  pc_watching = 1'b0;
endtask

// DR-7. The holder has read the lock word of X, and another core's plain
// store to the lock is retried. The holder then stores its data word of X,
// and its ReadUnique must be served before the home snoops again for the
// store. In the first round the holder's ReadUnique arrives after the RETRY,
// in the second it is already queued behind the store when the RETRY comes.
task automatic test_pc_retry_to_back();
  int holder;
  int writer;
  holder = CORES - 1;
  writer = 0;
  for (int round = 0; round < 2; round++) begin
    bit [47:0] x;
    bit [63:0] lock;
    bit [63:0] data_word;
    bit [63:0] lock_word;
    bit [1:0] status;
    bit stored;
    int events;
    int first;
    int own;
    int again;
    int unique_index;
    longint unsigned first_retry;
    longint unsigned commit_cycle;
    string what;
    what = round == 0 ? "ReadUnique after the RETRY" : "ReadUnique queued before the RETRY";
    x = tx_area(1);
    data_word = 64'h0000_da7a_0000_0000 + 64'(round);
    lock_word = 64'h0000_10c6_0000_0000 + 64'(round);

    // A longer re-snoop interval leaves room for the holder's ReadUnique to arrive
    home.resnoop_interval = round == 0 ? 40 : 16;
    request_token(holder);
    events = tx_cores[holder].abort_events;
    tx_cores[holder].begin_tx();
    if (!tx_cores[holder].holder) fail("BEGIN after the token hint is not the holder's");
    tx_cores[holder].load(x, 3, lock);
    pc_watch(x);

    if (round == 1) home.inval_cycles = 60;
    stored = 1'b0;
    fork
      begin
        tx_cores[writer].plain_store(x, lock_word);
        stored = 1'b1;
      end
    join_none
    if (round == 1) begin
      while (!pc_agent_started(x[47:6], AGENT_DCACHE_BASE + writer)) @(posedge clk);
      void'(tx_cores[holder].post(1'b1, x + 48'd8, 3, data_word, -1, "holder's data word"));
      pc_wait_request(REQ_READ_UNIQUE, holder, 200, unique_index);
      if (unique_index < 0)
        fail($sformatf("%s: the holder's ReadUnique never reached the home", what));
    end
    pc_wait_snoop_answer(AGENT_DCACHE_BASE + writer, 400, first);
    home.inval_cycles = 0;
    if (first < 0) begin
      fail($sformatf("%s: the store's SnpUnique was never answered", what));
      return;
    end
    first_retry = pc_snoops[first].answer_cycle;
    if (pc_snoops[first].response != SRSP_RETRY) begin
      fail($sformatf(
           "%s: the store's SnpUnique answered %0d, the holder must retry it",
           what,
           pc_snoops[first].response
           ));
    end
    if (round == 0) begin
      void'(tx_cores[holder].post(1'b1, x + 48'd8, 3, data_word, -1, "holder's data word"));
    end
    tx_cores[holder].end_tx(status);
    commit_cycle = cycle;
    expect_status(holder, status, TXST_OK, {what, ", holder's END"});
    expect_no_abort(holder, events, {what, ", holder retrying the store"});
    if (commit_cycle - first_retry >= longint'(snoop_limit_now)) begin
      fail($sformatf(
           "%s: holder committed %0d cycles after its first RETRY, the limit is %0d",
           what,
           commit_cycle - first_retry,
           snoop_limit_now
           ));
    end
    while (!stored) begin
      @(posedge clk);
      if (cycle > first_retry + longint'(snoop_limit_now) + 1000) begin
        fail($sformatf("%s: the retried store never completed", what));
        break;
      end
    end

    // The holder's own ReadUnique went between the RETRY and the next snoop for the store
    own = pc_find_snoop(holder, first + 1);
    again = pc_find_snoop(AGENT_DCACHE_BASE + writer, first + 1);
    unique_index = pc_find_request(REQ_READ_UNIQUE, holder);
    if (own < 0 || unique_index < 0) begin
      fail($sformatf("%s: no snoop for the holder's ReadUnique seen", what));
    end else if (again >= 0 && again < own) begin
      fail($sformatf(
           "%s: the home snooped again for the retried store in cycle %0d, before the holder's ReadUnique",
           what,
           pc_snoops[again].cycle
           ));
    end else if (again >= 0 && (!pc_requests[unique_index].done ||
                                pc_requests[unique_index].done_cycle > pc_snoops[again].cycle)) begin
      fail($sformatf(
           "%s: the home snooped again for the retried store in cycle %0d, before the holder's ReadUnique was answered",
           what,
           pc_snoops[again].cycle
           ));
    end
    $display(
        "retry to back, %s: RETRY in cycle %0d, own snoop %0d cycles later, holder committed %0d cycles after the RETRY",
        what, first_retry, own >= 0 ? pc_snoops[own].cycle - first_retry : 0,
        commit_cycle - first_retry);
    pc_report(what);
    pc_watching = 1'b0;
    expect_word((writer + 1) % CORES, x, lock_word, {what, ", retried store"});
    expect_word((writer + 1) % CORES, x + 48'd8, data_word, {what, ", holder's data word"});
  end
  home.resnoop_interval = 16;
  drain_and_compare();
endtask

// A plain walk of a core must set A in a PTE whose line the core's running
// transaction has written. The home holds the walk's read of the PTE line
// until the transaction's ReadUnique has queued behind it, then holds that
// ReadUnique, and no CAS of the core to the line may go out meanwhile.
task automatic test_pc_own_walker_cas();
  skh_space space;
  skh_ctx_t walk_context;
  skh_lookup item;
  bit [63:0] va;
  bit [43:0] ppn;
  bit [47:0] pte_pa;
  bit [47:0] beside;
  bit [63:0] pte_old;
  bit [63:0] beside_old;
  bit [63:0] value;
  bit [41:0] line;
  int core;
  int events;
  int index;
  int cas_count;
  longint unsigned released;
  core = 0;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_7400_0010;
  ppn = data_ppn(12);
  space.map(va, ppn, 12, PF_V | PF_R | PF_W);
  pte_pa = space.pte_addr(va, 0);
  beside = pte_pa ^ 48'h8;
  pte_old = mem.read64(pte_pa);
  beside_old = mem.read64(beside);
  line = pte_pa[47:6];
  walk_context = space.ctx();
  walk_context.adue = 1'b1;
  min_checks = 1;
  pc_watch(pte_pa);

  // The walk's read of the PTE line waits at the home
  home.hold_lines[line] = 1'b1;
  item = expect_pa(
      core,
      LANE_DTLB0,
      walk_context,
      va,
      SKH_ACC_LOAD,
      page_pa(
          ppn, 12, va
      ),
      "plain walk that sets A"
  );
  pc_wait_request(REQ_READ_ONCE, core, 2000, index);
  if (index < 0) begin
    fail("the walk never read the PTE line");
    home.hold_lines.delete(line);
    return;
  end

  // The transaction writes the invalid PTE beside it, in the same line, and
  // reads it back, so the line is in its read set as well
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  tx_cores[core].store(beside, 3, 64'h0000_0bad_0000_0000);
  tx_cores[core].load(beside, 3, value);
  pc_wait_request(REQ_READ_UNIQUE, core, 200, index);
  if (index < 0) fail("the transaction's ReadUnique of the PTE line never reached the home");

  // Let the read go and hold the ReadUnique in its place. Its own snoop comes
  // 200 cycles late, so that a CAS sent too early is out when it arrives.
  home.inval_cycles = 200;
  home.hold_lines.delete(line);
  while (!pc_block_unique_started(line)) @(posedge clk);
  home.hold_lines[line] = 1'b1;
  home.inval_cycles = 0;
  wait_cycles(300);
  if (pc_find_request(REQ_CAS, core) >= 0) begin
    fail("the walk's CAS went out while the ReadUnique of its line was outstanding");
  end
  released = cycle;
  home.hold_lines.delete(line);

  while (!item.answered && cycle - released < 3000) @(posedge clk);
  if (!item.answered) fail("the walk was not answered 3000 cycles after the ReadUnique was let go");
  tx_cores[core].settle();
  expect_abort(core, events, ABR_CONFLICT, "the walk's CAS to a line of the own write set");

  // No CAS of the core while its ReadUnique of the line was outstanding
  cas_count = 0;
  foreach (pc_requests[i]) begin
    if (pc_requests[i].op != REQ_CAS || int'(pc_requests[i].src) != core) continue;
    cas_count++;
    if (pc_requests[i].addr != pte_pa) begin
      fail($sformatf("CAS to %h, the PTE is at %h", pc_requests[i].addr, pte_pa));
    end
    foreach (pc_requests[j]) begin
      if (pc_requests[j].op == REQ_READ_UNIQUE && int'(pc_requests[j].src) == core &&
          pc_requests[j].cycle < pc_requests[i].cycle &&
          (!pc_requests[j].done || pc_requests[j].done_cycle > pc_requests[i].cycle)) begin
        fail($sformatf(
             "CAS in cycle %0d while the ReadUnique sent in cycle %0d was outstanding",
             pc_requests[i].cycle,
             pc_requests[j].cycle
             ));
      end
    end
  end
  if (cas_count == 0) fail("the walk sent no CAS for the A bit");

  // Memory holds the CAS result and never the aborted store
  wait_cycles(100);
  if (mem.read64(pte_pa) != (pte_old | 64'(PF_A))) begin
    fail($sformatf(
         "the PTE holds %h, the CAS should have left %h", mem.read64(pte_pa), pte_old | 64'(PF_A)));
  end
  if (mem.read64(beside) != beside_old) begin
    fail($sformatf(
         "the aborted store reached memory: %h beside the PTE, was %h",
         mem.read64(
             beside
         ),
         beside_old
         ));
  end
  tx_model.plain_store(core, pte_pa, pte_old | 64'(PF_A), 8'hff, cycle);
  $display(
      "own walker CAS: %0d CAS requests, walk answered in cycle %0d, ReadUnique let go in cycle %0d",
      cas_count, item.accept_cycle + longint'(item.latency), released);
  pc_report("own walker CAS");
  pc_watching = 1'b0;
  drain_and_compare();
endtask
