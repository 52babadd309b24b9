// Bench agent that reads and writes lines through the home, so the block is snooped

class skh_snooper;
  skh_home home;
  int agent_id;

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
  function void step();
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

  function void granted(skh_home_txn txn);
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
  function bit [511:0] snooped(bit [41:0] line, bit invalidate, output bit was_dirty);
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
