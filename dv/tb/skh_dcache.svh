// L1 data cache of one core, a coherent agent of the home

class skh_dcache extends skh_agent;
  int core;
  skh_home home;
  skh_tx_model model;

  // Knobs
  int capacity = 48;
  int evict_percent = 2;
  bit enabled = 1'b1;

  // Lines held: shared copies, and owned ones that may be dirty
  bit [511:0] data[bit [41:0]];
  bit owned[bit [41:0]];
  bit dirty[bit [41:0]];

  // A request in flight for the line, and WriteBacks whose copy is kept until done
  bit busy[bit [41:0]];
  bit [511:0] wb_copy[bit [41:0]];
  bit wb_copy_dirty[bit [41:0]];

  // Last fill of each line. A waiting load takes its word from the fill, because
  // the home can start a retried ReadUnique and take the line back in the very
  // next cycle, before the load has looked.
  bit [511:0] fill_data[bit [41:0]];
  int unsigned fill_serial[bit [41:0]];
  int unsigned fills;

  int unsigned loads;
  int unsigned stores;
  int unsigned misses;
  int unsigned writebacks;
  int unsigned recalls;

  function new(skh_home owner_home, int index, skh_tx_model tx_model);
    home = owner_home;
    core = index;
    model = tx_model;
    agent_id = AGENT_DCACHE_BASE + index;
    home.add_agent(agent_id, this);
  endfunction

  function bit holds(bit [47:0] pa);
    return data.exists(pa[47:6]);
  endfunction

  function bit holds_owned(bit [47:0] pa);
    return owned.exists(pa[47:6]);
  endfunction

  function void request(bit [41:0] line, bit [2:0] op, bit [511:0] wb_data);
    busy[line] = 1'b1;
    home.submit(this, agent_id, op, {line, 6'b0}, wb_data);
  endfunction

  // Eviction in the background, dirty lines by WriteBack
  virtual function void step();
    bit [41:0] lines[$];
    bit [41:0] line;
    if (!enabled || data.num() == 0) return;
    if (data.num() <= capacity && !chance(evict_percent)) return;
    foreach (data[l]) if (!busy.exists(l)) lines.push_back(l);
    if (lines.size() == 0) return;
    line = lines[$urandom_range(lines.size()-1)];
    evict(line);
  endfunction

  function void evict(bit [41:0] line);
    if (dirty.exists(line)) begin
      wb_copy[line] = data[line];
      wb_copy_dirty[line] = 1'b1;
      writebacks++;
      request(line, REQ_WRITE_BACK, data[line]);
    end
    forget(line);
  endfunction

  function void forget(bit [41:0] line);
    if (data.exists(line)) data.delete(line);
    if (owned.exists(line)) owned.delete(line);
    if (dirty.exists(line)) dirty.delete(line);
  endfunction

  virtual function void granted(skh_home_txn txn);
    bit [41:0] line;
    line = txn.line();
    if (busy.exists(line)) busy.delete(line);
    case (txn.op)
      REQ_READ_SHARED: begin
        if (!owned.exists(line)) data[line] = txn.data;
        note_fill(line);
      end
      REQ_READ_UNIQUE: begin
        data[line]  = txn.data;
        owned[line] = 1'b1;
        note_fill(line);
      end
      REQ_WRITE_BACK: begin
        if (wb_copy.exists(line)) wb_copy.delete(line);
        if (wb_copy_dirty.exists(line)) wb_copy_dirty.delete(line);
      end
      default: ;
    endcase
  endfunction

  function void note_fill(bit [41:0] line);
    fills++;
    fill_serial[line] = fills;
    fill_data[line]   = data[line];
  endfunction

  // A line whose WriteBack is still queued answers from the copy kept for it,
  // and the home then ignores that WriteBack
  virtual function bit [511:0] snooped(bit [41:0] line, bit invalidate, output bit was_dirty);
    bit [511:0] value;
    recalls++;
    was_dirty = 1'b0;
    value = '0;
    if (data.exists(line)) begin
      value = data[line];
      was_dirty = dirty.exists(line);
      if (invalidate) forget(line);
      else begin
        if (dirty.exists(line)) dirty.delete(line);
        if (owned.exists(line)) owned.delete(line);
      end
    end else if (wb_copy.exists(line)) begin
      value = wb_copy[line];
      was_dirty = wb_copy_dirty[line];
      wb_copy_dirty[line] = 1'b0;
    end
    return value;
  endfunction

  // Plain load of the aligned 8-byte word that holds pa
  task load_word(bit [47:0] pa, output bit [63:0] word);
    bit [41:0] line;
    int unsigned fills_seen;
    line = pa[47:6];
    loads++;
    if (!data.exists(line)) misses++;
    fills_seen = fills;
    while (!data.exists(
        line
    )) begin
      if (!busy.exists(line)) request(line, REQ_READ_SHARED, '0);
      @(posedge home.vif.clk);
      if (!data.exists(line) && fill_serial.exists(line) && fill_serial[line] > fills_seen) begin
        word = fill_data[line][pa[5:3]*64+:64];
        return;
      end
    end
    word = data[line][pa[5:3]*64+:64];
  endtask

  // Takes the line in ownership; the caller then changes it in the same time step
  task own(bit [47:0] pa);
    bit [41:0] line;
    line = pa[47:6];
    if (!owned.exists(line)) misses++;
    while (!owned.exists(
        line
    )) begin
      if (!busy.exists(line)) request(line, REQ_READ_UNIQUE, '0);
      @(posedge home.vif.clk);
    end
  endtask

  function void write_owned(bit [47:0] pa, bit [63:0] wdata, bit [7:0] mask);
    bit [41:0] line;
    line = pa[47:6];
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) data[line][(pa[5:3]*8+b)*8+:8] = wdata[b*8+:8];
    end
    dirty[line] = 1'b1;
    if (model != null) model.plain_store(core, {pa[47:3], 3'b000}, wdata, mask, cycle);
  endfunction

  task store_word(bit [47:0] pa, bit [63:0] wdata, bit [7:0] mask);
    stores++;
    own(pa);
    write_owned(pa, wdata, mask);
  endtask

  // Compare-and-swap of an aligned 8-byte word, atomic because the line is owned
  task cas_word(bit [47:0] pa, bit [63:0] compare, bit [63:0] value, output bit [63:0] old);
    stores++;
    own(pa);
    old = data[pa[47:6]][pa[5:3]*64+:64];
    if (old == compare) write_owned(pa, value, 8'hff);
  endtask

  // Writes every dirty line back and drops every line
  task flush();
    bit [41:0] lines[$];
    foreach (data[l]) lines.push_back(l);
    foreach (lines[i]) begin
      while (busy.exists(lines[i])) @(posedge home.vif.clk);
      if (data.exists(lines[i])) evict(lines[i]);
    end
    while (busy.num() != 0) @(posedge home.vif.clk);
  endtask

  function void report();
    $display("dcache %0d: %0d loads, %0d stores, %0d misses, %0d WriteBacks, %0d recalls", core,
             loads, stores, misses, writebacks, recalls);
  endfunction
endclass
