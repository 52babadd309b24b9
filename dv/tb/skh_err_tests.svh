// Error responses, credit droughts, slow responses and resets under full traffic, included in tb_top

function automatic bit is_err_test(string name);
  return name == "err_random";
endfunction

task automatic run_err_test(string name);
  case (name)
    "err_random": test_err_random();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

// ERR_STATUS bit of each error kind of ERR_INFO
function automatic bit [31:0] err_status_bit(int kind);
  case (kind)
    ERRK_PTE_READ: return 32'h04;
    ERRK_CAS: return 32'h08;
    ERRK_READ_UNIQUE: return 32'h10;
    default: return 32'h01;
  endcase
endfunction

localparam bit [31:0] ERR_STATUS_ERRORS = 32'h1D;
localparam bit [31:0] ERR_STATUS_OVERFLOW = 32'h02;

// One ReadUnique of the block as the home served it
typedef struct {
  longint unsigned cycle;
  bit failed;
} skh_unique_rec_t;

// Fails a random share of the block's requests, keeps the error log as the
// register block must hold it, and tells the reference model which PTE reads
// and CASes failed
class skh_err_injector extends skh_home_errors;
  skh_ref_model ref_model;
  bit enabled;
  bit debug;
  bit real_data;
  int percent[8];

  // Picked and not yet reported by a failed beat, by request opcode
  int pending[8];
  int unsigned picked[8];
  int unsigned reported_errors[8];

  // Error log
  bit [31:0] status;
  bit logged;
  bit [47:0] log_addr;
  bit [31:0] log_info;
  int unsigned logged_errors;
  int unsigned overflows;

  // ReadUniques by core and line, oldest first
  skh_unique_rec_t uniques[bit [46:0]][$];

  function new(skh_ref_model model);
    ref_model = model;
  endfunction

  static function int kind_of(bit [2:0] op);
    case (op)
      REQ_READ_ONCE: return ERRK_PTE_READ;
      REQ_CAS: return ERRK_CAS;
      REQ_READ_UNIQUE: return ERRK_READ_UNIQUE;
      default: return ERRK_WRITE_BACK;
    endcase
  endfunction

  function int pending_total();
    int total;
    total = 0;
    foreach (pending[op]) total += pending[op];
    return total;
  endfunction

  // Bits of ERR_STATUS that the block may have set by now
  function bit [31:0] possible_status();
    bit [31:0] bits;
    bits = status;
    foreach (pending[op]) begin
      if (pending[op] > 0) bits |= err_status_bit(kind_of(3'(op))) | ERR_STATUS_OVERFLOW;
    end
    return bits;
  endfunction

  virtual function bit pick(skh_home_txn txn);
    bit failed;
    failed = enabled && chance(percent[txn.op]);
    if (txn.op == REQ_READ_UNIQUE) uniques[{txn.src, txn.line()}].push_back('{cycle, failed});
    if (!failed) return 1'b0;
    if (debug) begin
      $display("cycle %0d: home fails op %0d of %h for core %0d, txid %h", cycle, txn.op, txn.addr,
               txn.src, txn.txid);
    end
    picked[txn.op]++;
    pending[txn.op]++;
    if (txn.op == REQ_READ_ONCE) note_read_error(txn.line());
    if (txn.op == REQ_CAS) note_cas_error(txn.addr[47:3]);
    return 1'b1;
  endfunction

  // Copied out and back, because Verilator cannot push onto a queue inside
  // another object's associative array
  function void note_read_error(bit [41:0] line);
    longint unsigned cycles[$];
    if (ref_model.read_error_cycles.exists(line)) cycles = ref_model.read_error_cycles[line];
    cycles.push_back(cycle);
    ref_model.read_error_cycles[line] = cycles;
  endfunction

  function void note_cas_error(bit [44:0] word);
    longint unsigned cycles[$];
    if (ref_model.cas_error_cycles.exists(word)) cycles = ref_model.cas_error_cycles[word];
    cycles.push_back(cycle);
    ref_model.cas_error_cycles[word] = cycles;
  endfunction

  // A failed response carries random data, so a block that used it would
  // translate wrongly. Half the failed CASes return the compare value as the
  // old value, which a block that missed the flag would take for success.
  virtual function bit [511:0] data(skh_home_txn txn);
    bit [511:0] value;
    if (txn.op == REQ_WRITE_BACK || real_data) return txn.data;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom;
    if (txn.op == REQ_CAS) begin
      if (chance(50)) value[63:0] = txn.wdat_data[0][63:0];
      else if (value[63:0] == txn.wdat_data[0][63:0]) value[0] = ~value[0];
      value[511:64] = '0;
    end
    return value;
  endfunction

  // The first failed beat of a response reaches the memory port, which
  // reports it once
  virtual function void reported(skh_home_txn txn);
    int kind;
    kind = kind_of(txn.op);
    if (txn.injected) pending[txn.op]--;
    reported_errors[txn.op]++;
    if ((status & ERR_STATUS_ERRORS) == 0) begin
      logged = 1'b1;
      log_addr = txn.addr;
      log_info = 32'(kind) | 32'(txn.src) << 4;
      logged_errors++;
      status |= err_status_bit(kind);
    end else begin
      if ((status & ERR_STATUS_OVERFLOW) == 0) overflows++;
      status |= err_status_bit(kind) | ERR_STATUS_OVERFLOW;
    end
  endfunction

  // Reset clears the log, and nothing outstanding is answered
  virtual function void link_down();
    foreach (pending[op]) pending[op] = 0;
    status = '0;
    logged = 1'b0;
  endfunction

  // The last ReadUnique of a line by a core served up to a cycle
  function bit last_unique(int core, bit [41:0] line, longint unsigned limit,
                           output skh_unique_rec_t rec);
    bit [46:0] key;
    key = {5'(core), line};
    if (!uniques.exists(key)) return 1'b0;
    for (int i = uniques[key].size() - 1; i >= 0; i--) begin
      if (uniques[key][i].cycle <= limit) begin
        rec = uniques[key][i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass

skh_err_injector err_injector;
bit err_running;
bit err_stress_running;
bit err_control_running;
bit err_reg_busy;
bit [31:0] err_irq_enable;
int err_max_percent[8];
bit [47:0] err_lines[MAX_CORES];
int err_sections_done;
int err_resets_made;
int unsigned err_checkpoints;

// Lookups that need no entry are answered in cycle 2, except that one taken
// in the first cycle of a commit is parked until the commit's clears have
// landed. These are checked against the END windows of their core.
typedef struct {
  longint unsigned from;
  longint unsigned to;
} skh_err_window_t;

skh_lookup err_fast[MAX_CORES][$];
skh_err_window_t err_end_windows[MAX_CORES][$];
int unsigned err_fast_checked;
int unsigned err_fast_parked;

// Counts of the bench at the last reset, which clears the block's counters
longint unsigned err_reset_cycle;
int unsigned err_base_commits[MAX_CORES];
int unsigned err_base_aborts[MAX_CORES][ABR_COUNT];
int unsigned err_base_commands[MAX_CORES];

function automatic void err_snapshot();
  err_reset_cycle = cycle;
  for (int c = 0; c < CORES; c++) begin
    err_base_commits[c] = tx_cores[c].commits;
    for (int r = 0; r < ABR_COUNT; r++) err_base_aborts[c][r] = tx_cores[c].abort_by_reason[r];
    err_base_commands[c] = cores[c].sd.issued;
  end
endfunction

// Reset asserted between clock edges. The bench counts taken up to the edge
// before it belong to the old run of the counters.
task automatic err_reset(int cycles);
  @(posedge clk);
  #2 rst_n = 1'b0;
  err_snapshot();
  for (int c = 0; c < CORES; c++) err_fast[c].delete();
  err_irq_enable = '0;
  repeat (cycles) @(posedge clk);
  #3 rst_n = 1'b1;
  err_resets_made++;
endtask

// The oldest lookup still out, or the slowest answered, bounds how long
// before its acceptance a lookup's walk can have started
task automatic err_lookback_watch();
  forever begin
    longint unsigned age;
    @(posedge clk);
    age = longint'(scoreboard.max_walk_latency);
    for (int c = 0; c < CORES; c++) begin
      foreach (cores[c].itlb_out[tag]) begin
        if (cycle - cores[c].itlb_out[tag].accept_cycle > age)
          age = cycle - cores[c].itlb_out[tag].accept_cycle;
      end
      foreach (cores[c].dtlb_out[tag]) begin
        if (cycle - cores[c].dtlb_out[tag].accept_cycle > age)
          age = cycle - cores[c].dtlb_out[tag].accept_cycle;
      end
    end
    if (age + 16 > ref_model.error_lookback) ref_model.error_lookback = age + 16;
  end
endtask

// irq_o may be high only while an enabled bit can be set
task automatic err_irq_watch();
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1 || cycles_since_reset < 4 || err_reg_busy) continue;
    if (irq !== 1'b0 && irq !== 1'b1) fail($sformatf("irq_o is %b", irq));
    else if (irq === 1'b1 && (err_injector.possible_status() & err_irq_enable) == 0) begin
      fail($sformatf("irq_o high with IRQ_ENABLE %h and no enabled error possible (ERR_STATUS %h)",
                     err_irq_enable, err_injector.status));
    end
  end
endtask

// Error rates, response latency and gaps, and REQ and WDAT credits, changed
// at random moments. A drought holds every credit back for a stretch.
task automatic err_home_stress();
  err_stress_running = 1'b1;
  while (err_running) begin
    foreach (err_max_percent[op]) begin
      err_injector.percent[op] = $urandom_range(err_max_percent[op] / 3, err_max_percent[op]);
    end
    home.latency = chance(60) ? $urandom_range(20, 60) : $urandom_range(8, 160);
    home.rsp_gap_percent = $urandom_range(0, 70);
    home.snoop_gap_percent = $urandom_range(0, 30);
    home.credit_gap = chance(30) ? $urandom_range(4, 30) : $urandom_range(0, 3);
    if (chance(30)) begin
      home.credit_hold = 1'b1;
      wait_cycles($urandom_range(40, 400));
      home.credit_hold = 1'b0;
    end
    wait_cycles($urandom_range(100, 600));
  end
  home.credit_hold = 1'b0;
  home.credit_gap = 0;
  home.latency = 40;
  home.rsp_gap_percent = 10;
  err_stress_running = 1'b0;
endtask

task automatic err_fast_watch();
  bit in_end[MAX_CORES];
  longint unsigned end_from[MAX_CORES];
  forever begin
    @(posedge clk);
    for (int c = 0; c < CORES; c++) begin
      skh_lookup keep[$];
      bit ending;
      ending = tx_cores[c].op_waiting && tx_cores[c].op_op == TXOP_END;
      if (ending && !in_end[c]) end_from[c] = tx_cores[c].op_accept_cycle;
      if (!ending && in_end[c]) err_end_windows[c].push_back('{end_from[c], cycle});
      in_end[c] = ending;
      for (int i = 0; i < err_fast[c].size(); i++) begin
        skh_lookup item;
        bit parked;
        item = err_fast[c][i];
        if (!item.answered) begin
          keep.push_back(item);
          continue;
        end
        err_fast_checked++;
        if (item.latency <= 2) continue;
        parked = ending && item.accept_cycle >= end_from[c];
        for (int w = 0; w < err_end_windows[c].size(); w++) begin
          if (item.accept_cycle >= err_end_windows[c][w].from &&
              item.accept_cycle <= err_end_windows[c][w].to) begin
            parked = 1'b1;
          end
        end
        if (parked) err_fast_parked++;
        else begin
          fail($sformatf("answered %0d cycles after acceptance outside any commit, bound 2: %s",
                         item.latency, item.describe()));
        end
      end
      err_fast[c] = keep;
    end
  end
endtask

// Plain lookups of host and guests, a few outstanding on every core
task automatic err_lookup_stream(int core);
  while (err_running) begin
    int queued;
    queued = cores[core].pending() - cores[core].sd.pending();
    if (queued < 6) begin
      skh_lookup item;
      ad_random_lookup(core, 60);
      for (int lane = 0; lane < 3; lane++) begin
        if (cores[core].lane_queue[lane].size() == 0) continue;
        if (item == null || cores[core].lane_queue[lane][$].seq > item.seq) begin
          item = cores[core].lane_queue[lane][$];
        end
      end
      if (item != null && item.max_latency == 2) begin
        item.max_latency = 0;
        err_fast[core].push_back(item);
      end
    end
    wait_cycles($urandom_range(0, 8));
  end
endtask

// A transaction that translates pages whose tables change and stores to the
// core's own lines
task automatic err_tx_section(int core);
  bit [1:0] status;
  bit [2:0] depth;
  skh_space space;
  int lookups;
  tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
  if (status != TXST_OK) return;
  space = random_spaces[$urandom_range(random_spaces.size()-1)];
  lookups = $urandom_range(0, 5);
  for (int i = 0; i < lookups; i++) begin
    skh_lookup item;
    item = cores[core].lookup(chance(30) ? LANE_ITLB : data_lane(), space.ctx(PRIV_S, 1'b1),
                              space.page_va[6+$urandom_range(9)] | 64'($urandom_range(4095)),
                              SKH_ACC_LOAD);
    item.tx = 1'b1;
    err_wait_lookup(item);
    if (tx_cores[core].aborted_serial == tx_cores[core].tx_serial) break;
  end
  for (int i = $urandom_range(1, 6); i > 0; i--) begin
    void'(tx_cores[core].post(chance(65), err_lines[core] + 48'($urandom_range(5) * 64 +
                                                             $urandom_range(7) * 8), 3,
                              random_word()));
  end
  if (chance(8)) tx_cores[core].txop(TXOP_ABORT, 8'($urandom), status, depth);
  else tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
endtask

task automatic err_section_stream(int core, int sections);
  for (int s = 0; s < sections && err_running; s++) begin
    if (chance(55)) elide_section(core, 4);
    else err_tx_section(core);
    wait_cycles($urandom_range(0, 40));
  end
  err_sections_done++;
endtask

// The error log at a quiet moment: no failure is picked, and every failure
// picked earlier has reached the block, so the log must match the model.
// Then some bits are cleared and the enables change.
task automatic err_checkpoint(string what);
  bit [31:0] value;
  bit [31:0] high;
  bit [31:0] info;
  bit [31:0] clear;
  longint unsigned start;
  err_injector.enabled = 1'b0;
  start = cycle;
  while (err_injector.pending_total() != 0) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail($sformatf("%0d failed responses still unsent after %0d cycles",
                     err_injector.pending_total(), cycle - start));
      break;
    end
  end
  wait_cycles(8);
  err_reg_busy = 1'b1;
  err_checkpoints++;

  reg_read(reg_offset("ERR_STATUS"), value);
  if (value != err_injector.status) begin
    fail($sformatf("ERR_STATUS reads %h %s, the log model holds %h", value, what,
                   err_injector.status));
  end
  if (err_injector.logged) begin
    reg_read(reg_offset("ERR_ADDR_LO"), value);
    reg_read(reg_offset("ERR_ADDR_HI"), high);
    reg_read(reg_offset("ERR_INFO"), info);
    if (value != err_injector.log_addr[31:0] || high != 32'(err_injector.log_addr[47:32]) ||
        info != err_injector.log_info) begin
      fail($sformatf("error log reads address %h_%h info %h %s, the first error was %h info %h",
                     high[15:0], value, info, what, err_injector.log_addr,
                     err_injector.log_info));
    end
  end
  if (irq !== ((err_injector.status & err_irq_enable) != 0)) begin
    fail($sformatf("irq_o is %b %s with ERR_STATUS %h and IRQ_ENABLE %h", irq, what,
                   err_injector.status, err_irq_enable));
  end

  // Clear every error bit most of the time, so the log takes a new error
  clear = chance(70) ? 32'h1F : 32'($urandom_range(31));
  reg_write(reg_offset("ERR_STATUS"), clear);
  err_injector.status &= ~clear;
  reg_read(reg_offset("ERR_STATUS"), value);
  if (value != err_injector.status) begin
    fail($sformatf("ERR_STATUS reads %h after clearing %h %s, the log model holds %h", value,
                   clear, what, err_injector.status));
  end
  err_irq_enable = 32'($urandom_range(31));
  reg_write(reg_offset("IRQ_ENABLE"), err_irq_enable);
  wait_cycles(3);
  if (irq !== ((err_injector.status & err_irq_enable) != 0)) begin
    fail($sformatf("irq_o is %b after the clear %s, ERR_STATUS %h and IRQ_ENABLE %h", irq, what,
                   err_injector.status, err_irq_enable));
  end
  err_reg_busy = 1'b0;
  err_injector.enabled = err_running;
endtask

// Checkpoints of the error log, and the resets of the reset variant, at
// random moments
task automatic err_control(int resets);
  err_control_running = 1'b1;
  while (err_running) begin
    wait_cycles($urandom_range(600, 1800));
    if (!err_running) break;
    if (err_resets_made < resets && chance(50)) err_reset($urandom_range(1, 4));
    else err_checkpoint("under traffic");
  end
  err_control_running = 1'b0;
endtask

// A lookup is answered, unless a reset came first and dropped it
task automatic err_wait_lookup(skh_lookup item);
  int resets;
  longint unsigned start;
  resets = err_resets_made;
  start = cycle;
  while (!item.answered && err_resets_made == resets && rst_n === 1'b1) begin
    @(posedge clk);
    if (cycle - start > 120000) begin
      fail($sformatf("lookup not answered within 120000 cycles: %s", item.describe()));
      return;
    end
  end
endtask

// A committed transaction's lines were each owned after a ReadUnique of its
// own that did not fail
function automatic int err_check_commits();
  int checked;
  checked = 0;
  for (int c = 0; c < CORES; c++) begin
    for (int i = 0; i < tx_model.committed_recs[c].size(); i++) begin
      skh_tx_rec rec;
      rec = tx_model.committed_recs[c][i];
      foreach (rec.wdata[line]) begin
        skh_unique_rec_t owned;
        checked++;
        if (!err_injector.last_unique(c, line, rec.commit_cycle, owned) ||
            owned.cycle < rec.begin_cycle) begin
          fail($sformatf("core %0d transaction %0d committed line %h with no ReadUnique of it",
                         c, rec.serial, {line, 6'b0}));
        end else if (owned.failed) begin
          fail($sformatf(
               "core %0d transaction %0d committed at cycle %0d although its ReadUnique of %h failed at cycle %0d",
               c, rec.serial, rec.commit_cycle, {line, 6'b0}, owned.cycle));
        end
      end
    end
  end
  return checked;
endfunction

// Counters since the last reset against the bench's own counts
function automatic int err_reads_since_reset(int core);
  int reads;
  reads = 0;
  foreach (home.req_log[i]) begin
    if (home.req_log[i].op == REQ_READ_ONCE && int'(home.req_log[i].src) == core &&
        home.req_log[i].cycle > err_reset_cycle) begin
      reads++;
    end
  end
  return reads;
endfunction

task automatic err_check_counters();
  for (int c = 0; c < CORES; c++) begin
    bit [31:0] value[REG_COUNTERS];
    int expected[REG_COUNTERS];
    string text;
    for (int k = 0; k < REG_COUNTERS; k++) begin
      reg_read(count_offset(c, k), value[k], $sformatf("COUNT[%0d][%0d]", c, k));
    end
    expected[COUNT_COMMITS] = int'(tx_cores[c].commits - err_base_commits[c]);
    for (int r = 1; r < ABR_SUSPEND; r++) begin
      expected[r] = int'(tx_cores[c].abort_by_reason[r] - err_base_aborts[c][r]);
    end
    expected[COUNT_WALK_READS] = err_reads_since_reset(c);
    expected[COUNT_SHOOTDOWNS] = int'(cores[c].sd.issued - err_base_commands[c]);
    text = "";
    for (int k = 0; k < REG_COUNTERS; k++) text = {text, $sformatf(" %0d", value[k])};
    $display("err random: core %0d counters%s", c, text);
    for (int k = 0; k < ABR_SUSPEND; k++) begin
      if (value[k] != 32'(expected[k])) begin
        fail($sformatf("COUNT[%0d][%0d] reads %0d, the bench counts %0d", c, k, value[k],
                       expected[k]));
      end
    end
    foreach (expected[k]) begin
      if ((k == COUNT_WALK_READS || k == COUNT_SHOOTDOWNS) && value[k] != 32'(expected[k])) begin
        fail($sformatf("COUNT[%0d][%0d] reads %0d, the bench counts %0d", c, k, value[k],
                       expected[k]));
      end
    end

    // A PTE read comes from a walk, and a walk is busy for a cycle at least
    if (expected[COUNT_WALK_READS] > 0 && value[COUNT_WALKS] == 0) begin
      fail($sformatf("COUNT[%0d][%0d] reads 0 after %0d PTE reads", c, COUNT_WALKS,
                     expected[COUNT_WALK_READS]));
    end
    if (value[COUNT_WALK_CYCLES] < value[COUNT_WALKS]) begin
      fail($sformatf("COUNT[%0d][%0d] reads %0d walk cycles for %0d walks", c, COUNT_WALK_CYCLES,
                     value[COUNT_WALK_CYCLES], value[COUNT_WALKS]));
    end
  end
endtask

// Until the home has been idle for a long stretch, because the block sends a
// WriteBack only when WDAT credits come back and the home is idle in
// between, then every touched line must be in memory
task automatic err_drain_and_compare();
  int quiet;
  wait_all_idle();
  for (int c = 0; c < CORES; c++) dcaches[c].flush();
  quiet = 0;
  while (quiet < 400) begin
    @(posedge clk);
    quiet = home.idle() ? quiet + 1 : 0;
  end
  void'(tx_model.compare_memory(mem));
endtask

// At the end the block must still fill its whole REQ credit count: every
// core stores to enough fresh lines that their ReadUniques outnumber the
// credits, against a slow home
task automatic err_credit_probe();
  int lines;
  int done_cores;
  home.max_block_outstanding = 0;
  home.latency = 400;
  home.rsp_gap_percent = 0;
  home.credit_gap = 0;
  lines = (home.req_credits + CORES - 1) / CORES + 2;
  if (lines > 24) lines = 24;
  done_cores = 0;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      automatic bit [47:0] base = tx_area(lines);
      begin
        bit [1:0] status;
        bit [2:0] depth;
        tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
        for (int i = 0; i < lines; i++) begin
          void'(tx_cores[core].post(1'b1, base + 48'(i * 64), 3, random_word()));
        end
        tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
        done_cores++;
      end
    join_none
  end
  while (done_cores < CORES) @(posedge clk);
  $display("err random: %0d requests outstanding at most with %0d REQ credits",
           home.max_block_outstanding, home.req_credits);
  if (home.max_block_outstanding < home.req_credits) begin
    fail($sformatf("the block had at most %0d requests outstanding at the end, with %0d REQ credits",
                   home.max_block_outstanding, home.req_credits));
  end
  home.latency = 40;
  home.rsp_gap_percent = 10;
endtask

task automatic test_err_random();
  int sections;
  int resets;
  int guest_count;
  int commits_checked;
  longint total;
  longint sum;
  int unsigned picked_total;
  int unsigned reported_total;
  int mem_error_aborts;
  int fault_aborts;
  int budget;
  int churn_every;
  longint unsigned start;
  if (!$value$plusargs("SECTIONS=%d", sections)) sections = 25;
  if (!$value$plusargs("TRAFFIC_CYCLES=%d", budget)) budget = 80000;
  if (!$value$plusargs("RESETS=%d", resets)) resets = 0;
  if (!$value$plusargs("GUESTS=%d", guest_count)) guest_count = 2;
  err_max_percent[REQ_READ_ONCE] = 6;
  err_max_percent[REQ_CAS] = 40;
  err_max_percent[REQ_READ_UNIQUE] = 10;
  err_max_percent[REQ_WRITE_BACK] = 10;
  void'($value$plusargs("ERR_READ=%d", err_max_percent[REQ_READ_ONCE]));
  void'($value$plusargs("ERR_CAS=%d", err_max_percent[REQ_CAS]));
  void'($value$plusargs("ERR_UNIQUE=%d", err_max_percent[REQ_READ_UNIQUE]));
  void'($value$plusargs("ERR_WB=%d", err_max_percent[REQ_WRITE_BACK]));

  // The home's credit counts take effect at the next link-up
  home.req_credits = chance(15) ? 1 : $urandom_range(2, 12);
  home.wdat_credits = $urandom_range(2, 8);
  void'($value$plusargs("REQ_CREDITS=%d", home.req_credits));
  void'($value$plusargs("WDAT_CREDITS=%d", home.wdat_credits));
  pulse_reset(3);
  err_snapshot();

  // Snoops queue behind each other in the block while the home sends up to
  // four at once and the cores hold their checks in commits, so a load can be
  // inserted well after the snoop to its line left the home and still meet it
  tx_model.strict = 1'b0;
  tx_model.race_cycles = 48;
  home.expect_ack_only = 1'b0;
  home.start_log();
  build_reg_table();
  for (int c = 0; c < CORES; c++) begin
    dcaches[c].evict_percent = 1;
    dcaches[c].capacity = 12;
    tx_cores[c].gap_percent = $urandom_range(0, 30);
    cores[c].gap_percent = $urandom_range(0, 40);
    cores[c].answer_bound = 100000;
    tx_cores[c].answer_bound = 100000;
    err_lines[c] = tx_area(6);
  end
  elide_lines = tx_area(elide_line_count);
  elide_lock  = tx_area(1);
  for (int i = 0; i < elide_line_count * 8; i++) tx_model.preset(elide_lines + 48'(i * 8), 64'd0);
  tx_model.preset(elide_lock, 64'd0);

  build_random_world(4, 24);
  add_random_guests(guest_count);
  ad_clean_world(50);
  snooper_on(POOL_BASE);
  snooper.request_percent = 3;

  err_injector = new(ref_model);
  err_injector.debug = $test$plusargs("ERRDEBUG");
  err_injector.real_data = $test$plusargs("ERR_REAL_DATA");
  void'($value$plusargs("ERR_BEATS=%d", home.error_beats));
  home.errors = err_injector;
  irq_checked_by_test = 1'b1;
  err_irq_enable = '0;
  err_running = 1'b1;
  err_injector.enabled = 1'b1;
  $display(
      "err random: %0d sections a core within %0d cycles, %0d resets, %0d guests, %0d REQ and %0d WDAT credits, error rates up to %0d%% of PTE reads, %0d%% of CASes, %0d%% of ReadUniques, %0d%% of WriteBacks",
      sections, budget, resets, random_guests.size(), home.req_credits, home.wdat_credits,
      err_max_percent[REQ_READ_ONCE], err_max_percent[REQ_CAS], err_max_percent[REQ_READ_UNIQUE],
      err_max_percent[REQ_WRITE_BACK]);

  fork
    err_lookback_watch();
    err_irq_watch();
    err_fast_watch();
  join_none
  fork
    err_home_stress();
    err_control(resets);
  join_none
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      err_lookup_stream(core);
      err_section_stream(core, sections);
    join_none
  end
  // Commands come less often with few REQ credits, because a walk whose
  // re-reads take longer than the gap between matching commands never ends
  if (!$value$plusargs("SD_EVERY=%d", churn_every)) churn_every = 300 + 2400 / home.req_credits;
  sd_churn_on = 1'b1;
  fork
    sd_churn(churn_every);
  join_none
  start = cycle;
  while ((err_sections_done < CORES || err_resets_made < resets) && cycle - start < budget) begin
    @(posedge clk);
  end

  // Wind down. A flood of commands may hold a walk back without bound, so
  // only once the commands and droughts have stopped must everything finish.
  err_running = 1'b0;
  sd_churn_on = 1'b0;
  start = cycle;
  while (err_sections_done < CORES || err_stress_running || err_control_running ||
         sd_churn_running) begin
    @(posedge clk);
    if (cycle - start > 60000) begin
      fail($sformatf("%0d of %0d cores still in a section 60000 cycles after the commands stopped",
                     CORES - err_sections_done, CORES));
      break;
    end
  end
  if (err_resets_made != resets) begin
    fail($sformatf("only %0d of %0d resets were made in %0d cycles", err_resets_made, resets, budget));
  end
  sd_churn_stop();
  err_checkpoint("at the end");
  snooper.enabled = 1'b0;
  err_drain_and_compare();
  commits_checked = err_check_commits();
  err_credit_probe();
  err_drain_and_compare();
  err_checkpoint("after the credit probe");
  err_check_counters();

  // The home got every credit and snoop credit back
  if (home.snp_credits != SNP_CREDITS) begin
    fail($sformatf("home holds %0d SNP credits at the end, the block returns %0d",
                   home.snp_credits, SNP_CREDITS));
  end

  // Elided increments reach memory exactly once, unless a reset lost lines
  total = 0;
  sum = 0;
  for (int c = 0; c < CORES; c++) total += longint'(elide_increments[c]);
  for (int i = 0; i < elide_line_count * 8; i++) sum += longint'(mem.read64(elide_lines + 48'(i * 8)));
  if (err_resets_made == 0 && sum != total) begin
    fail($sformatf("memory holds %0d increments, committed sections made %0d", sum, total));
  end

  // Every kind of failure was made and showed
  picked_total = 0;
  reported_total = 0;
  foreach (err_injector.picked[op]) begin
    picked_total += err_injector.picked[op];
    reported_total += err_injector.reported_errors[op];
  end
  mem_error_aborts = 0;
  fault_aborts = 0;
  for (int c = 0; c < CORES; c++) begin
    mem_error_aborts += tx_cores[c].abort_by_reason[ABR_MEM_ERROR];
    fault_aborts += tx_cores[c].abort_by_reason[ABR_FAULT];
  end
  $display(
      "err random: failed %0d PTE reads, %0d CASes, %0d ReadUniques, %0d WriteBacks (%0d reported), %0d answers only a PTE read error explains, %0d only a CAS error, %0d logged, %0d overflows, %0d checkpoints, %0d resets",
      err_injector.picked[REQ_READ_ONCE], err_injector.picked[REQ_CAS],
      err_injector.picked[REQ_READ_UNIQUE], err_injector.picked[REQ_WRITE_BACK], reported_total,
      scoreboard.error_answers[0], scoreboard.error_answers[1], err_injector.logged_errors,
      err_injector.overflows, err_checkpoints, err_resets_made);
  $display("err random: %0d commits checked line by line, %0d memory-error aborts, %0d fault aborts, lookback %0d cycles",
           commits_checked, mem_error_aborts, fault_aborts, ref_model.error_lookback);
  $display("err random: %0d lookups without an entry timed, %0d of them parked by a commit",
           err_fast_checked, err_fast_parked);
  foreach (err_max_percent[op]) begin
    if (err_max_percent[op] > 0 && err_injector.picked[op] == 0) begin
      fail($sformatf("no request of opcode %0d was failed", op));
    end
  end
  if (err_injector.picked[REQ_READ_ONCE] >= 10 && scoreboard.error_answers[0] == 0) begin
    fail($sformatf("%0d PTE reads failed and no answer needed one of them",
                   err_injector.picked[REQ_READ_ONCE]));
  end
  if (err_injector.picked[REQ_CAS] >= 10 && scoreboard.error_answers[1] == 0) begin
    fail($sformatf("%0d CASes failed and no answer needed one of them", err_injector.picked[REQ_CAS]));
  end
  if (err_injector.picked[REQ_READ_UNIQUE] >= 10 && mem_error_aborts == 0) begin
    fail($sformatf("%0d ReadUniques failed and no transaction aborted for it",
                   err_injector.picked[REQ_READ_UNIQUE]));
  end
  if (resets > 0 && home.dropped == 0) fail("no home request was outstanding at any reset");
  min_checks = CORES * 20;
endtask
