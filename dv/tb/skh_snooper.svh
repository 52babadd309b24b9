// Bench agent that reads and writes lines through the home, so the block is snooped

class skh_snooper extends skh_agent;
  skh_home home;

  // Lines it may read or own, and the subset it may also change
  bit [47:0] lines[$];
  bit writable[bit [41:0]];

  bit enabled;
  int request_percent = 5;
  int unique_percent = 50;
  int once_percent = 20;
  int writeback_percent = 30;
  int max_outstanding = 4;

  int outstanding;
  bit [511:0] held[bit [41:0]];
  bit dirty[bit [41:0]];
  bit owned[bit [41:0]];
  bit in_flight[bit [41:0]];
  bit [511:0] shadow[bit [41:0]];
  int unsigned requests;
  int unsigned grants;
  int unsigned writebacks;
  int unsigned recalls;

  function new(skh_home owner_home, int id);
    home = owner_home;
    agent_id = id;
    home.add_agent(agent_id, this);
  endfunction

  function void add_lines(bit [47:0] base, int count, bit may_write);
    for (int i = 0; i < count; i++) begin
      bit [47:0] line_pa;
      line_pa = {base[47:6], 6'b0} + 48'(i * 64);
      lines.push_back(line_pa);
      if (may_write) writable[line_pa[47:6]] = 1'b1;
    end
  endfunction

  // Called by the home every cycle
  virtual function void step();
    bit [47:0] line_pa;
    bit [41:0] line;
    if (!enabled || lines.size() == 0 || outstanding >= max_outstanding) return;
    if (!chance(request_percent)) return;
    line_pa = lines[$urandom_range(lines.size()-1)];
    line = line_pa[47:6];
    if (in_flight.exists(line)) return;
    outstanding++;
    requests++;
    if (owned.exists(line)) begin
      if (!dirty.exists(line) || !chance(writeback_percent)) begin
        outstanding--;
        requests--;
        return;
      end
      in_flight[line] = 1'b1;
      writebacks++;
      home.submit(this, agent_id, REQ_WRITE_BACK, line_pa, held[line]);
    end else if (chance(once_percent)) begin
      in_flight[line] = 1'b1;
      home.submit(this, agent_id, REQ_READ_ONCE, line_pa, '0);
    end else if (chance(unique_percent)) begin
      in_flight[line] = 1'b1;
      home.submit(this, agent_id, REQ_READ_UNIQUE, line_pa, '0);
    end else begin
      in_flight[line] = 1'b1;
      home.submit(this, agent_id, REQ_READ_SHARED, line_pa, '0);
    end
  endfunction

  function void forget(bit [41:0] line);
    if (held.exists(line)) held.delete(line);
    if (dirty.exists(line)) dirty.delete(line);
    if (owned.exists(line)) owned.delete(line);
  endfunction

  virtual function void granted(skh_home_txn txn);
    bit [41:0] line;
    line = txn.line();
    outstanding--;
    grants++;
    in_flight.delete(line);
    case (txn.op)
      REQ_READ_UNIQUE: begin
        check_shadow(txn);
        held[line]  = txn.data;
        owned[line] = 1'b1;
        if (writable.exists(line)) begin
          int word;
          word = $urandom_range(7);
          held[line][word*64+:64] = {$urandom, $urandom};
          dirty[line] = 1'b1;
          shadow[line] = held[line];
        end
      end
      REQ_READ_SHARED, REQ_READ_ONCE: begin
        check_shadow(txn);
        if (txn.op == REQ_READ_SHARED && !owned.exists(line)) held[line] = txn.data;
      end
      REQ_WRITE_BACK: begin
        forget(line);
      end
      default: ;
    endcase
  endfunction

  // Only this agent writes its writable lines, so it knows what they hold
  function void check_shadow(skh_home_txn txn);
    if (shadow.exists(txn.line()) && txn.data != shadow[txn.line()]) begin
      fail($sformatf("home gave agent %0d stale data for line %h", agent_id, txn.addr));
    end
  endfunction

  // The home takes the line back for another agent. A line with its
  // WriteBack still queued answers from the copy it keeps until then, and
  // the home later ignores that WriteBack.
  virtual function bit [511:0] snooped(bit [41:0] line, bit invalidate, output bit was_dirty);
    bit [511:0] data;
    recalls++;
    was_dirty = dirty.exists(line);
    data = held.exists(line) ? held[line] : '0;
    if (invalidate) forget(line);
    else begin
      if (dirty.exists(line)) dirty.delete(line);
      if (owned.exists(line)) owned.delete(line);
    end
    return data;
  endfunction
endclass

// Bench agent that makes single requests for a test and keeps nothing
class skh_probe extends skh_agent;
  skh_home home;
  bit [511:0] answers[bit [41:0]];

  function new(skh_home owner_home, int id);
    home = owner_home;
    agent_id = id;
    home.add_agent(agent_id, this);
  endfunction

  virtual function void granted(skh_home_txn txn);
    answers[txn.line()] = txn.data;
  endfunction

  // ReadOnce or ReadShared of a line; the copy is dropped at once
  task read(bit [2:0] op, bit [47:0] pa, output bit [511:0] line_data);
    bit [41:0] line;
    line = pa[47:6];
    while (answers.exists(line)) @(posedge home.vif.clk);
    home.submit(this, agent_id, op, {line, 6'b0}, '0);
    while (!answers.exists(line)) @(posedge home.vif.clk);
    line_data = answers[line];
    answers.delete(line);
  endtask
endclass
