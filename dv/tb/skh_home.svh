// Coherent L2 and memory behind the cluster channels

typedef enum int {
  HOME_QUEUED,
  HOME_BUSY,
  HOME_RESPOND
} skh_home_state_e;

class skh_home_txn;
  bit from_block;
  bit [4:0] src;
  bit [2:0] op;
  bit [47:0] addr;
  bit [9:0] txid;
  skh_home_state_e state;
  longint unsigned arrive_cycle;
  longint unsigned not_before;
  longint unsigned ready_cycle;

  // Write data
  int wdat_needed;
  bit [255:0] wdat_data[$];
  bit [31:0] wdat_be[$];

  // Snoop of the block
  bit snoop_needed;
  bit snoop_sent;
  bit snoop_done;
  bit [5:0] snoop_id;
  longint unsigned snoop_cycle;
  bit snoop_queued;
  bit inval_pending;
  longint unsigned inval_at;
  int retries;

  // Response
  bit [511:0] data;
  bit err[2];
  int next_beat;
  int beats_left;
  longint unsigned beat_due;
  bit [1:0] rsp_op;

  skh_agent agent;

  // Failed by the error injector, and its first failed beat sent
  bit injected;
  bit reported;

  function bit [41:0] line();
    return addr[47:6];
  endfunction

  function string describe();
    return $sformatf("src %0d op %0d addr %h txid %h", src, op, addr, txid);
  endfunction
endclass

// Coherent bench agent of the home: the snooping agent and the L1 data caches
class skh_agent;
  int agent_id;

  // Called by the home every cycle
  virtual function void step();
  endfunction

  virtual function void granted(skh_home_txn txn);
  endfunction

  // The home takes the line back for another agent
  virtual function bit [511:0] snooped(bit [41:0] line, bit invalidate, output bit was_dirty);
    was_dirty = 1'b0;
    return '0;
  endfunction
endclass

// Observer of what the block writes to memory. Every call comes before the
// write, so memory still holds the old value.
class skh_home_watch;
  // A word the block changes by CAS, WriteBack or snoop data (op REQ_CAS,
  // REQ_WRITE_BACK, or REQ_READ_SHARED for snoop data)
  virtual function void block_write(bit [2:0] op, int src, bit [47:0] pa, bit [63:0] old,
                                    bit [63:0] value);
  endfunction

  // A ReadOnce of the block is performed
  virtual function void block_read(int src, bit [47:0] line_pa);
  endfunction

  // The link went down, so nothing outstanding will be performed
  virtual function void block_reset();
  endfunction
endclass

// Error injector of the home. It picks the block requests that fail as the
// home serves them, gives the data of each failed response, and hears when
// the first failed beat of each goes out and when the link goes down.
class skh_home_errors;
  virtual function bit pick(skh_home_txn txn);
    return 1'b0;
  endfunction

  virtual function bit [511:0] data(skh_home_txn txn);
    return txn.data;
  endfunction

  virtual function void reported(skh_home_txn txn);
  endfunction

  virtual function void link_down();
  endfunction
endclass

// One CAS of the block as the home performed it
typedef struct {
  longint unsigned cycle;
  int src;
  bit [47:0] pa;
  bit [63:0] compare;
  bit [63:0] value;
  bit [63:0] old;
  bit err;
  bit swapped;
} skh_cas_rec_t;

typedef struct {
  longint unsigned cycle;
  bit [2:0] op;
  bit [47:0] addr;
  bit [4:0] src;
  bit [9:0] txid;
} skh_req_rec_t;

class skh_home;
  virtual skh_cluster_if vif;
  skh_mem mem;
  skh_ref_model ref_model;
  skh_tx_model tx_model;
  int cores;

  // Knobs
  int latency = 60;
  int req_credits = 16;
  int wdat_credits = 8;
  int rsp_gap_percent = 20;
  int snoop_gap_percent = 10;
  int resnoop_interval = 16;
  bit credit_hold;
  int credit_gap;
  bit snoop_block = 1;
  bit snoop_own = 1;
  int inval_cycles;
  bit expect_ack_only = 1;
  int snoop_bound = 4000;
  int error_beats = 3;  // 1 beat 0, 2 beat 1, 3 one or both at random, 4 both

  // Credits as the home sees them
  bit link_up;
  int block_req_credits;
  int block_wdat_credits;
  int owed_req;
  int owed_wdat;
  bit wdat_beat_return;
  longint unsigned next_credit_cycle;
  int snp_credits;

  // Requests in flight, in per-line order
  skh_home_txn line_queue[bit [41:0]][$];
  skh_home_txn block_txns[bit [9:0]];
  skh_home_txn wdat_wait[$];
  bit [255:0] wdat_data_q[$];
  bit [31:0] wdat_be_q[$];
  bit wdat_last_q[$];
  skh_home_txn rsp_ready[$];
  skh_home_txn snoop_wait[$];
  skh_home_txn snoop_out[int];
  int srsp_data_id = -1;
  bit [255:0] srsp_low_beat;
  int internal_count;

  // Directory of the agents the home knows
  int owner[bit [41:0]];
  bit [31:0] sharers[bit [41:0]];
  skh_agent agents[int];

  bit error_lines[bit [41:0]];
  skh_home_errors errors;

  // Block requests for these lines wait here until the test lets them go
  bit hold_lines[bit [41:0]];

  // A WriteBack of these lines lets the next request of its line start once
  // it is performed, so a snoop can reach the block ahead of WriteBack done.
  // WriteBack-done beats of the held lines wait until the test lets them go.
  bit early_writeback_lines[bit [41:0]];
  bit hold_done_lines[bit [41:0]];

  // Responses to these lines send beat 1 the given number of idle cycles
  // after beat 0, and no sooner
  int beat_gap_lines[bit [41:0]];

  // A/D hooks: observers, the CASes performed, CASes answered with the error
  // flag by 8-byte word, values another writer puts in a PTE just before the
  // block's CAS of it is performed, and a hold on every CAS
  skh_home_watch watchers[$];
  skh_pt_builder pt;
  skh_cas_rec_t cas_log[$];
  bit cas_error_words[bit [44:0]];
  bit [63:0] cas_interfere[bit [44:0]];
  bit hold_cas;
  int unsigned cas_seen;
  int unsigned cas_swapped;

  // Request log
  bit log_reqs;
  skh_req_rec_t req_log[$];

  // Statistics
  int unsigned reqs_seen;
  int unsigned rsp_beats_sent;
  int unsigned snoops_sent;
  int unsigned snoops_by_op[3];
  int unsigned srsp_acks;
  int unsigned srsp_data;
  int unsigned srsp_retries;
  int unsigned dropped;
  int unsigned ignored_writebacks;
  int unsigned link_ups;
  int unsigned max_block_outstanding;
  longint unsigned wait_max[int];  // bench agent requests, arrival to grant

  function new(virtual skh_cluster_if cluster, skh_mem memory, skh_ref_model model, int core_count);
    vif = cluster;
    mem = memory;
    ref_model = model;
    cores = core_count;
  endfunction

  function void set_error_line(bit [47:0] pa, bit on);
    if (on) error_lines[pa[47:6]] = 1'b1;
    else if (error_lines.exists(pa[47:6])) error_lines.delete(pa[47:6]);
    ref_model.set_error_line(pa, on);
  endfunction

  function void add_agent(int id, skh_agent agent);
    agents[id] = agent;
  endfunction

  function int block_outstanding();
    return block_txns.num();
  endfunction

  function bit idle();
    return block_txns.num() == 0 && internal_count == 0 && snoop_out.num() == 0;
  endfunction

  // Request of a bench agent, served like a block request but answered by a call
  function void submit(skh_agent agent, int src, bit [2:0] op, bit [47:0] addr,
                       bit [511:0] wb_data);
    skh_home_txn txn;
    txn = new();
    txn.from_block = 1'b0;
    txn.src = 5'(src);
    txn.op = op;
    txn.addr = addr;
    txn.agent = agent;
    if (op == REQ_WRITE_BACK) begin
      txn.wdat_needed = 2;
      txn.wdat_data.push_back(wb_data[255:0]);
      txn.wdat_data.push_back(wb_data[511:256]);
      txn.wdat_be.push_back('1);
      txn.wdat_be.push_back('1);
    end
    internal_count++;
    enqueue(txn);
  endfunction

  function void enqueue(skh_home_txn txn);
    txn.state = HOME_QUEUED;
    txn.arrive_cycle = cycle;
    txn.not_before = cycle;
    line_queue[txn.line()].push_back(txn);
  endfunction

  task run();
    vif.req_credit <= 1'b0;
    vif.wdat_credit <= 1'b0;
    vif.rsp_valid <= 1'b0;
    vif.rsp_op <= '0;
    vif.rsp_txid <= '0;
    vif.rsp_data <= '0;
    vif.rsp_beat <= 1'b0;
    vif.rsp_err <= 1'b0;
    vif.snp_valid <= 1'b0;
    vif.snp_op <= '0;
    vif.snp_line <= '0;
    vif.snp_src <= '0;
    vif.snp_id <= '0;
    fork
      forever begin
        @(posedge vif.clk);
        step();
      end
    join_none
  endtask

  function void step();
    bit link;
    link = vif.link_active === 1'b1;
    if (!link) begin
      if (link_up) link_down();
      if (vif.req_valid === 1'b1) fail("REQ while link_active is low");
      if (vif.wdat_valid === 1'b1) fail("WDAT while link_active is low");
      if (vif.srsp_valid === 1'b1) fail("SRSP while link_active is low");
      if (vif.snp_credit === 1'b1) fail("SNP credit while link_active is low");
      agents_step();
      advance();
      drive_idle();
      return;
    end
    if (!link_up) begin
      if (req_credits < 1 || req_credits > 63 || wdat_credits < 1 || wdat_credits > 63) begin
        $fatal(1, "home credit counts %0d and %0d must lie in 1 to 63", req_credits, wdat_credits);
      end
      link_up = 1'b1;
      link_ups++;
      owed_req = req_credits;
      owed_wdat = wdat_credits;
      // With one WDAT buffer a WriteBack could never finish unless its first
      // beat frees the buffer, so such a home returns credits beat by beat.
      wdat_beat_return = wdat_credits == 1;
      block_req_credits = 0;
      block_wdat_credits = 0;
      snp_credits = 0;
      next_credit_cycle = cycle;
    end
    sample_req();
    sample_wdat();
    sample_srsp();
    sample_snp_credit();
    agents_step();
    advance();
    drive();
  endfunction

  // Link reset rule: drop the block's requests, count its snoops as ACK
  function void link_down();
    skh_home_txn keep[$];
    foreach (block_txns[id]) begin
      skh_home_txn txn;
      txn = block_txns[id];
      remove_from_line(txn);
      dropped++;
    end
    block_txns.delete();
    foreach (rsp_ready[i]) if (!rsp_ready[i].from_block) keep.push_back(rsp_ready[i]);
    rsp_ready = keep;
    wdat_wait.delete();
    wdat_data_q.delete();
    wdat_be_q.delete();
    wdat_last_q.delete();
    foreach (snoop_out[id]) snoop_out[id].snoop_done = 1'b1;
    snoop_out.delete();
    foreach (snoop_wait[i]) snoop_wait[i].snoop_done = 1'b1;
    snoop_wait.delete();
    srsp_data_id = -1;
    snp_credits = 0;
    block_req_credits = 0;
    block_wdat_credits = 0;
    owed_req = 0;
    owed_wdat = 0;
    link_up = 1'b0;

    // The block's reset empties its write set, so it owns nothing now and
    // committed lines that had not drained are lost
    foreach (owner[line]) begin
      if (owner[line] >= 0 && owner[line] < AGENT_DCACHE_BASE) begin
        if (tx_model != null) tx_model.line_lost(line, mem.read_line({line, 6'b0}));
        owner[line] = -1;
      end
    end
    if (tx_model != null) tx_model.block_reset(cycle);
    foreach (watchers[i]) watchers[i].block_reset();
    if (errors != null) errors.link_down();
  endfunction

  // Memory writes of the block go through here, so the reference model keeps
  // every value a PTE has held
  function bit is_pte(bit [47:0] pa);
    return pt != null && pa >= pt.pool_base && pa < pt.next_free;
  endfunction

  function void block_write64(bit [2:0] op, int src, bit [47:0] pa, bit [63:0] value);
    bit [63:0] old;
    old = mem.read64(pa);
    if (old == value) return;
    if (op != REQ_CAS && !is_pte(pa)) begin
      mem.write64(pa, value);
      return;
    end
    foreach (watchers[i]) watchers[i].block_write(op, src, {pa[47:3], 3'b000}, old, value);
    ref_model.block_write(pa, value, cycle);
  endfunction

  function void block_write_line(bit [2:0] op, int src, bit [47:0] line_pa, bit [511:0] data);
    for (int word = 0; word < 8; word++) begin
      block_write64(op, src, {line_pa[47:6], 3'(word), 3'b000}, data[word*64+:64]);
    end
  endfunction

  function void remove_from_line(skh_home_txn txn);
    bit [41:0] line;
    line = txn.line();
    if (!line_queue.exists(line)) return;
    for (int i = 0; i < line_queue[line].size(); i++) begin
      if (line_queue[line][i] == txn) begin
        line_queue[line].delete(i);
        break;
      end
    end
  endfunction

  function void sample_req();
    skh_home_txn txn;
    int reserved;
    if (vif.req_valid !== 1'b1) return;
    reqs_seen++;
    txn = new();
    txn.from_block = 1'b1;
    txn.src = vif.req_src;
    txn.op = vif.req_op;
    txn.addr = vif.req_addr;
    txn.txid = vif.req_txid;
    if (block_req_credits == 0) fail($sformatf("REQ without a credit (%s)", txn.describe()));
    else block_req_credits--;
    if (log_reqs) req_log.push_back('{cycle, txn.op, txn.addr, txn.src, txn.txid});
    case (txn.op)
      REQ_READ_ONCE, REQ_READ_UNIQUE, REQ_WRITE_BACK: begin
        if (txn.addr[5:0] != 0)
          fail($sformatf("REQ line address with offset (%s)", txn.describe()));
      end
      REQ_CAS: begin
        if (txn.addr[2:0] != 0)
          fail($sformatf("CAS address not 8-byte aligned (%s)", txn.describe()));
      end
      default: fail($sformatf("REQ opcode the block must not send (%s)", txn.describe()));
    endcase
    if (int'(txn.src) >= cores) fail($sformatf("REQ source beyond the cores (%s)", txn.describe()));
    if (block_txns.exists(txn.txid)) begin
      fail($sformatf("REQ txid already outstanding (%s)", txn.describe()));
    end
    block_txns[txn.txid] = txn;
    if (block_txns.num() > max_block_outstanding) max_block_outstanding = block_txns.num();
    txn.wdat_needed = txn.op == REQ_WRITE_BACK ? 2 : txn.op == REQ_CAS ? 1 : 0;
    reserved = 0;
    foreach (wdat_wait[i]) reserved += wdat_wait[i].wdat_needed - wdat_wait[i].wdat_data.size();
    if (txn.wdat_needed > 0 && block_wdat_credits - reserved + wdat_data_q.size() < 1) begin
      fail($sformatf("REQ sent without a free WDAT credit (%s)", txn.describe()));
    end
    if (txn.wdat_needed > 0) wdat_wait.push_back(txn);
    enqueue(txn);
    match_wdat();
  endfunction

  function void sample_wdat();
    if (vif.wdat_valid !== 1'b1) return;
    if (block_wdat_credits == 0) fail("WDAT beat without a credit");
    else block_wdat_credits--;
    wdat_data_q.push_back(vif.wdat_data);
    wdat_be_q.push_back(vif.wdat_be);
    wdat_last_q.push_back(vif.wdat_last);
    match_wdat();
  endfunction

  function void match_wdat();
    while (wdat_wait.size() > 0 && wdat_data_q.size() > 0) begin
      skh_home_txn txn;
      bit last;
      bit [31:0] be;
      txn  = wdat_wait[0];
      be   = wdat_be_q.pop_front();
      last = wdat_last_q.pop_front();
      txn.wdat_data.push_back(wdat_data_q.pop_front());
      txn.wdat_be.push_back(be);
      if (wdat_beat_return) owed_wdat++;
      if (last != (txn.wdat_data.size() == txn.wdat_needed)) begin
        fail($sformatf(
             "WDAT last flag wrong on beat %0d (%s)", txn.wdat_data.size() - 1, txn.describe()));
      end
      if (txn.op == REQ_WRITE_BACK && be != '1) begin
        fail($sformatf("WriteBack beat with byte enables %h", be));
      end
      if (txn.op == REQ_CAS && be != 32'h0000_ffff) begin
        fail($sformatf("CAS beat with byte enables %h", be));
      end
      if (txn.wdat_data.size() == txn.wdat_needed) void'(wdat_wait.pop_front());
    end
  endfunction

  function void sample_srsp();
    int id;
    if (vif.srsp_valid !== 1'b1) begin
      if (srsp_data_id >= 0) begin
        fail($sformatf("ACK_DATA for snoop %0d without its second beat", srsp_data_id));
        srsp_data_id = -1;
      end
      return;
    end
    id = int'(vif.srsp_id);

    // Second beat of ACK_DATA
    if (srsp_data_id >= 0) begin
      if (id != srsp_data_id || vif.srsp_resp != SRSP_ACK_DATA || vif.srsp_beat !== 1'b1) begin
        fail($sformatf(
             "ACK_DATA second beat wrong (id %0d resp %0d beat %0d, wanted id %0d)",
             id,
             vif.srsp_resp,
             vif.srsp_beat,
             srsp_data_id
             ));
      end else if (snoop_out.exists(id)) begin
        skh_home_txn txn;
        txn = snoop_out[id];
        block_write_line(REQ_READ_SHARED, int'(txn.src), {txn.line(), 6'b0}, {
                         vif.srsp_data, srsp_low_beat});
        snoop_finished(txn, 1'b1);
        snoop_out.delete(id);
      end
      srsp_data_id = -1;
      return;
    end

    if (!snoop_out.exists(id)) begin
      fail($sformatf("SRSP for snoop id %0d, which is not outstanding", id));
      return;
    end
    case (vif.srsp_resp)
      SRSP_ACK: begin
        srsp_acks++;
        snoop_finished(snoop_out[id], 1'b0);
        snoop_out.delete(id);
      end
      SRSP_ACK_DATA: begin
        srsp_data++;
        if (expect_ack_only) fail($sformatf("snoop %0d answered ACK_DATA", id));
        if (vif.srsp_beat !== 1'b0)
          fail($sformatf("ACK_DATA for snoop %0d starts with beat 1", id));
        srsp_low_beat = vif.srsp_data;
        srsp_data_id  = id;
      end
      SRSP_RETRY: begin
        skh_home_txn txn;
        srsp_retries++;
        if (expect_ack_only) fail($sformatf("snoop %0d answered RETRY", id));
        txn = snoop_out[id];
        snoop_out.delete(id);
        txn.retries++;
        txn.snoop_sent = 1'b0;
        txn.state = HOME_QUEUED;
        txn.not_before = cycle + longint'(resnoop_interval);
        remove_from_line(txn);
        line_queue[txn.line()].push_back(txn);
      end
      default: fail($sformatf("SRSP response code %0d", vif.srsp_resp));
    endcase
  endfunction

  // The core whose write set the home knows as the line's owner, or -1
  function int block_holder(bit [41:0] line);
    if (!owner.exists(line) || owner[line] < 0 || owner[line] >= AGENT_DCACHE_BASE) return -1;
    return owner[line];
  endfunction

  // The snoop of a core's own write-set ReadUnique
  static function bit own_unique(skh_home_txn txn);
    return txn.from_block && txn.op == REQ_READ_UNIQUE && txn.txid[9:8] == RID_TXSET;
  endfunction

  // A SnpOnce leaves the block's line in place. Other snoops free a committed
  // line (answered with data) and abort a speculative owner, except that a
  // core's own write-set ReadUnique never takes its speculative line away.
  function void snoop_finished(skh_home_txn txn, bit with_data);
    bit [41:0] line;
    int holder;
    txn.snoop_done = 1'b1;
    line = txn.line();
    if (!owner.exists(line) || owner[line] < 0 || owner[line] >= AGENT_DCACHE_BASE) return;
    if (txn.op == REQ_READ_ONCE) return;
    holder = owner[line];
    if (with_data || int'(txn.src) != holder || !own_unique(txn)) owner[line] = -1;
  endfunction

  function void sample_snp_credit();
    if (vif.snp_credit !== 1'b1) return;
    snp_credits++;
    if (snp_credits > SNP_CREDITS) fail($sformatf("block returned SNP credit %0d", snp_credits));
  endfunction

  function void agents_step();
    foreach (agents[id]) agents[id].step();
  endfunction

  // Move the request at the head of every line
  function void advance();
    bit [41:0] empty_lines[$];
    foreach (line_queue[line]) begin
      skh_home_txn txn;
      bit held;
      if (line_queue[line].size() == 0) begin
        empty_lines.push_back(line);
        continue;
      end
      yield_retried(line);
      txn = line_queue[line][0];
      case (txn.state)
        HOME_QUEUED: begin
          if (cycle >= txn.not_before) start(txn);
        end
        HOME_BUSY: begin
          if (!txn.snoop_queued && cycle >= txn.inval_at) invalidate(txn);
          held = txn.from_block && (hold_lines.exists(line) || hold_cas && txn.op == REQ_CAS);
          if (cycle >= txn.ready_cycle && (!txn.snoop_needed || txn.snoop_done) &&
              txn.wdat_data.size() == txn.wdat_needed && !held) begin
            perform(txn);
          end
        end
        default: ;
      endcase
    end
    foreach (empty_lines[i]) line_queue.delete(empty_lines[i]);
    foreach (snoop_out[id]) begin
      if (cycle - snoop_out[id].snoop_cycle == longint'(snoop_bound)) begin
        fail($sformatf("snoop %0d unanswered after %0d cycles", id, snoop_bound));
      end
    end
  endfunction

  // A retried request waits at the head only while nothing fresh is queued
  // behind it. Requests that arrived after its RETRY, the holder's own reads
  // among them, are served first, so the holder can finish inside its RETRY
  // window. Retried requests never yield to each other, to avoid a livelock.
  function void yield_retried(bit [41:0] line);
    int fresh;
    fresh = 0;
    for (int i = 0; i < line_queue[line].size(); i++) if (line_queue[line][i].retries == 0) fresh++;
    while (fresh > 0 && line_queue[line][0].state == HOME_QUEUED &&
           line_queue[line][0].retries > 0) begin
      line_queue[line].push_back(line_queue[line].pop_front());
    end
  endfunction

  function void start(skh_home_txn txn);
    txn.state = HOME_BUSY;
    txn.ready_cycle = cycle + longint'(latency);
    txn.snoop_needed = snoop_block && (snoop_own || !txn.from_block) && txn.op != REQ_WRITE_BACK;
    txn.snoop_done = 1'b0;

    // Every data cache gives up the line before the block sees the SnpUnique.
    // With inval_cycles set, the caches keep their copies that long first.
    txn.inval_pending = txn.op == REQ_READ_UNIQUE || txn.op == REQ_CAS;
    txn.inval_at = cycle + longint'(inval_cycles);
    txn.snoop_queued = 1'b0;
    if (inval_cycles == 0) invalidate(txn);
  endfunction

  function void invalidate(skh_home_txn txn);
    if (txn.inval_pending) recall(txn, 1'b1);
    txn.inval_pending = 1'b0;
    txn.snoop_queued  = 1'b1;
    if (txn.snoop_needed) begin
      if (link_up) snoop_wait.push_back(txn);
      else txn.snoop_done = 1'b1;
    end
  endfunction

  // Take a line back from the bench agents that hold it
  function void recall(skh_home_txn txn, bit invalidate);
    bit [41:0] line;
    line = txn.line();
    if (owner.exists(
            line
        ) && owner[line] >= AGENT_DCACHE_BASE && owner[line] != int'(txn.src)) begin
      if (agents.exists(owner[line])) begin
        bit dirty;
        bit [511:0] data;
        data = agents[owner[line]].snooped(line, invalidate, dirty);
        if (dirty) mem.write_line({line, 6'b0}, data, '1);
      end
      if (invalidate) owner[line] = -1;
      else begin
        if (!sharers.exists(line)) sharers[line] = '0;
        sharers[line][owner[line]] = 1'b1;
        owner[line] = -1;
      end
    end
    if (invalidate && sharers.exists(line)) begin
      foreach (agents[id]) begin
        if (id != int'(txn.src) && sharers[line][id]) begin
          bit dirty;
          void'(agents[id].snooped(line, 1'b1, dirty));
        end
      end
      sharers[line] = '0;
    end
  endfunction

  function void perform(skh_home_txn txn);
    bit [41:0] line;
    bit err;
    line = txn.line();
    txn.injected = txn.from_block && errors != null && errors.pick(txn);
    err = error_lines.exists(line) || txn.injected;
    txn.data = '0;
    case (txn.op)
      REQ_READ_ONCE, REQ_READ_SHARED, REQ_READ_UNIQUE: begin
        recall(txn, txn.op == REQ_READ_UNIQUE);
        if (txn.from_block && txn.op == REQ_READ_ONCE) begin
          foreach (watchers[i]) watchers[i].block_read(int'(txn.src), {line, 6'b0});
        end
        txn.data = mem.read_line({line, 6'b0});
        if (err && txn.from_block && txn.op == REQ_READ_UNIQUE && tx_model != null) begin
          tx_model.unique_error(int'(txn.src), line, txn.arrive_cycle);
        end
        txn.rsp_op = RSP_DATA;
        txn.beats_left = 2;
        if (!err) begin
          if (txn.op == REQ_READ_SHARED) begin
            if (!sharers.exists(line)) sharers[line] = '0;
            sharers[line][txn.src] = 1'b1;
          end else if (txn.op == REQ_READ_UNIQUE) begin
            owner[line] = int'(txn.src);
          end
        end
      end
      REQ_WRITE_BACK: begin
        bit [511:0] data;
        bit [ 63:0] byte_en;
        data = {txn.wdat_data[1], txn.wdat_data[0]};
        byte_en = '1;
        if (owner.exists(line) && owner[line] == int'(txn.src)) begin
          if (txn.from_block) block_write_line(REQ_WRITE_BACK, int'(txn.src), {line, 6'b0}, data);
          mem.write_line({line, 6'b0}, data, byte_en);
          owner[line] = -1;
        end else begin
          ignored_writebacks++;
        end
        txn.rsp_op = RSP_WB_DONE;
        txn.beats_left = 1;
        err = txn.injected;
        if (txn.from_block && early_writeback_lines.exists(line)) remove_from_line(txn);
      end
      REQ_CAS: begin
        bit [63:0] old;
        skh_cas_rec_t rec;
        recall(txn, 1'b1);
        if (cas_interfere.exists(txn.addr[47:3])) begin
          void'(ref_model.change_pte(txn.addr, cas_interfere[txn.addr[47:3]], cycle));
          cas_interfere.delete(txn.addr[47:3]);
        end
        err = err || cas_error_words.exists(txn.addr[47:3]);
        old = mem.read64(txn.addr);
        rec.cycle = cycle;
        rec.src = int'(txn.src);
        rec.pa = txn.addr;
        rec.compare = txn.wdat_data[0][63:0];
        rec.value = txn.wdat_data[0][127:64];
        rec.old = old;
        rec.err = err;
        rec.swapped = !err && old == rec.compare;
        cas_log.push_back(rec);
        cas_seen++;
        if (rec.swapped) begin
          cas_swapped++;
          block_write64(REQ_CAS, int'(txn.src), txn.addr, rec.value);
          mem.write64(txn.addr, rec.value);
        end
        txn.data[63:0] = old;
        txn.rsp_op = RSP_CAS;
        txn.beats_left = 1;
      end
      default: begin
        txn.rsp_op = RSP_DATA;
        txn.beats_left = 2;
      end
    endcase

    if (txn.injected) txn.data = errors.data(txn);
    txn.err[0] = 1'b0;
    txn.err[1] = 1'b0;
    if (err) begin
      int pick;
      pick = error_beats == 3 ? $urandom_range(2, 0) : error_beats == 4 ? 2 : error_beats - 1;
      if (txn.beats_left == 1) pick = 0;
      if (pick != 1) txn.err[0] = 1'b1;
      if (pick != 0) txn.err[1] = 1'b1;
    end

    txn.next_beat = 0;
    if (!txn.from_block) begin
      if (!wait_max.exists(int'(txn.src)) || cycle - txn.arrive_cycle > wait_max[int'(txn.src)])
        wait_max[int'(txn.src)] = cycle - txn.arrive_cycle;
    end
    if (txn.from_block) begin
      txn.state = HOME_RESPOND;
      rsp_ready.push_back(txn);
    end else begin
      txn.agent.granted(txn);
      complete(txn);
    end
  endfunction

  function void complete(skh_home_txn txn);
    remove_from_line(txn);
    if (txn.from_block) begin
      if (block_txns.exists(txn.txid) && block_txns[txn.txid] == txn) block_txns.delete(txn.txid);
      owed_req++;
      if (!wdat_beat_return) owed_wdat += txn.wdat_needed;
    end else begin
      internal_count--;
    end
  endfunction

  function void drive_idle();
    vif.rsp_valid   <= 1'b0;
    vif.snp_valid   <= 1'b0;
    vif.req_credit  <= 1'b0;
    vif.wdat_credit <= 1'b0;
  endfunction

  function void drive();
    int sendable[$];
    drive_idle();

    // One response beat, picked at random so responses interleave
    foreach (rsp_ready[i]) begin
      if (rsp_ready[i].rsp_op == RSP_WB_DONE && hold_done_lines.exists(rsp_ready[i].line()))
        continue;
      if (cycle < rsp_ready[i].beat_due) continue;
      sendable.push_back(i);
    end
    if (sendable.size() > 0 && !chance(rsp_gap_percent)) begin
      int pick;
      int beat;
      skh_home_txn txn;
      pick = sendable[$urandom_range(sendable.size()-1)];
      txn  = rsp_ready[pick];
      beat = txn.next_beat;
      vif.rsp_valid <= 1'b1;
      vif.rsp_op <= txn.rsp_op;
      vif.rsp_txid <= txn.txid;
      vif.rsp_data <= txn.data[beat*256+:256];
      vif.rsp_beat <= beat[0];
      vif.rsp_err <= txn.err[beat];
      if (txn.err[beat] && !txn.reported) begin
        txn.reported = 1'b1;
        if (errors != null) errors.reported(txn);
      end
      rsp_beats_sent++;
      txn.next_beat++;
      txn.beats_left--;
      if (txn.beats_left == 0) begin
        rsp_ready.delete(pick);
        complete(txn);
      end else if (beat_gap_lines.exists(txn.line())) begin
        txn.beat_due = cycle + 1 + longint'(beat_gap_lines[txn.line()]);
      end
    end

    // One snoop of the block
    if (snoop_wait.size() > 0 && snp_credits > 0 && !chance(snoop_gap_percent)) begin
      skh_home_txn txn;
      int id;
      bit [1:0] op;
      txn = snoop_wait.pop_front();
      foreach (snoop_out[other]) begin
        if (snoop_out[other].line() == txn.line()) begin
          fail($sformatf("home: second snoop for line %h while one is outstanding", txn.addr));
        end
      end
      id = $urandom_range(63);
      while (snoop_out.exists(id)) id = (id + 1) % 64;
      txn.snoop_id = 6'(id);
      txn.snoop_sent = 1'b1;
      txn.snoop_cycle = cycle;
      snoop_out[id] = txn;
      snp_credits--;
      snoops_sent++;
      vif.snp_valid <= 1'b1;
      op = txn.op == REQ_READ_ONCE ? SNP_ONCE : txn.op == REQ_READ_SHARED ? SNP_SHARED : SNP_UNIQUE;
      snoops_by_op[op]++;
      vif.snp_op   <= op;
      vif.snp_line <= txn.line();
      vif.snp_src  <= txn.src;
      vif.snp_id   <= 6'(id);
      if (tx_model != null) begin
        tx_model.snoop(op, txn.line(), int'(txn.src), own_unique(txn), block_holder(txn.line()),
                       cycle);
      end
    end

    // Credits back to the block
    if (!credit_hold && cycle >= next_credit_cycle && (owed_req > 0 || owed_wdat > 0)) begin
      if (owed_req > 0) begin
        vif.req_credit <= 1'b1;
        owed_req--;
        block_req_credits++;
      end
      if (owed_wdat > 0) begin
        vif.wdat_credit <= 1'b1;
        owed_wdat--;
        block_wdat_credits++;
      end
      next_credit_cycle = cycle + 1 + longint'(credit_gap);
    end
  endfunction

  function void start_log();
    req_log.delete();
    log_reqs = 1'b1;
  endfunction

  // Everything still in flight, for a hung test
  function void dump();
    foreach (line_queue[line]) begin
      for (int i = 0; i < line_queue[line].size(); i++) begin
        skh_home_txn txn;
        txn = line_queue[line][i];
        $display(
            "home: line %h #%0d %s state %0d arrived %0d snoop needed %0d sent %0d done %0d retries %0d beats left %0d",
            {line, 6'b0}, i, txn.describe(), txn.state, txn.arrive_cycle, txn.snoop_needed,
            txn.snoop_sent, txn.snoop_done, txn.retries, txn.beats_left);
      end
    end
    $display(
        "home: block credits REQ %0d WDAT %0d, owed REQ %0d WDAT %0d, SNP credits %0d, link %0d",
        block_req_credits, block_wdat_credits, owed_req, owed_wdat, snp_credits, link_up);
  endfunction

  function void report();
    $display(
        "home: %0d requests, %0d response beats, %0d dropped at link reset, %0d link-ups, at most %0d outstanding, %0d WriteBacks ignored",
        reqs_seen, rsp_beats_sent, dropped, link_ups, max_block_outstanding, ignored_writebacks);
    $display(
        "home: %0d snoops (once %0d, shared %0d, unique %0d), answered %0d ACK, %0d ACK_DATA, %0d RETRY",
        snoops_sent, snoops_by_op[SNP_ONCE], snoops_by_op[SNP_SHARED], snoops_by_op[SNP_UNIQUE],
        srsp_acks, srsp_data, srsp_retries);
  endfunction
endclass
