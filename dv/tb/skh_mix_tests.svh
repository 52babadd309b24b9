// Random mix of every kind of traffic under register rewrites, included in tb_top

function automatic bit is_mix_test(string name);
  return name == "mix_random";
endfunction

task automatic run_mix_test(string name);
  tx_setup();
  build_reg_table();
  case (name)
    "mix_random": test_mix_random();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask

// Register values as written, by offset
bit [31:0] mix_shadow[int];
int unsigned mix_writes[string];
bit mix_traffic_on;
bit mix_regs_running;
bit mix_phase_on;
bit mix_phase_running;

// SNOOP_LIMIT as it changes, and requests answered RETRY by line and agent.
// A snoop is judged at least three cycles ahead of its SRSP, and a core
// that holds its check over a commit delays the merged result a little
// more, so the value before a write still counts for eight cycles after it.
localparam longint MIX_JUDGE_CYCLES = 8;
longint unsigned mix_limit_now = longint'(DEF_SNP_LIM);
longint unsigned mix_limit_before = longint'(DEF_SNP_LIM);
longint unsigned mix_limit_cycle;
longint unsigned mix_retry_first[string];
longint unsigned mix_retry_limit[string];
longint unsigned mix_retry_last[string];
longint unsigned mix_resnoop_max;
longint unsigned mix_snoop_sent[int];
string mix_snoop_key[int];
int unsigned mix_retried;

// A core at CORE_QUOTA 0 takes no walker while other cores wait, and a
// partition at maximum 1 walks its misses one at a time, so under full
// traffic their misses wait as long as the value stays. The register
// process lifts such a value after this many cycles, so that the lookup
// bound measures progress rather than the rewrite pattern.
localparam longint MIX_LIFT_CYCLES = 4000;
longint unsigned mix_zero_quota_since[MAX_CORES];
longint unsigned mix_low_max_since[REG_PARTITIONS];
bit mix_keep_maxima;

// Token rewrites and holder checks
int mix_grant_serial;
longint unsigned mix_threshold_cycle;
int unsigned mix_holder_checks;

// Walker reads seen at the home, by the core they were sent for
int unsigned mix_walk_reads[MAX_CORES];

// Counter samples of the walk counters
bit [31:0] mix_count_last[MAX_CORES][REG_COUNTERS];
longint unsigned mix_sample_cycle;
int unsigned mix_samples;

// Home requests and watched PTE words, every cycle. The adtx monitor would
// consume the request log on its own, so this one does its work as well.
task automatic mix_monitor();
  forever begin
    @(posedge clk);
    foreach (home.req_log[i]) begin
      if (home.req_log[i].op == REQ_READ_ONCE && int'(home.req_log[i].src) < CORES) begin
        mix_walk_reads[int'(home.req_log[i].src)]++;
      end
    end
    adtx_scan_requests();
    foreach (adtx_seen[word]) begin
      bit [63:0] value;
      value = mem.read64({word, 3'b000});
      if (value != adtx_seen[word]) adtx_note_change(word, value);
    end
  end
endtask

// The larger SNOOP_LIMIT of a snoop answered now
function automatic longint unsigned mix_limit_judged();
  if (cycle <= mix_limit_cycle + MIX_JUDGE_CYCLES && mix_limit_before > mix_limit_now) begin
    return mix_limit_before;
  end
  return mix_limit_now;
endfunction

// A request gets RETRY only within SNOOP_LIMIT cycles of its first RETRY,
// as the value stands when the snoop is judged, and another response within
// L + S + P cycles of it, with L the largest value since then
function automatic void mix_retry_step();
  if (cluster.srsp_valid === 1'b1 && cluster.srsp_beat === 1'b0 &&
      mix_snoop_key.exists(int'(cluster.srsp_id))) begin
    string key;
    longint unsigned sent;
    key = mix_snoop_key[int'(cluster.srsp_id)];
    sent = mix_snoop_sent[int'(cluster.srsp_id)];
    mix_snoop_key.delete(int'(cluster.srsp_id));
    mix_snoop_sent.delete(int'(cluster.srsp_id));
    if (cluster.srsp_resp == SRSP_RETRY) begin
      if (!mix_retry_first.exists(key)) begin
        mix_retry_first[key] = cycle;
        mix_retry_limit[key] = mix_limit_judged();
      end
      if (cycle - mix_retry_first[key] >= mix_limit_judged()) begin
        fail($sformatf("request %s answered RETRY %0d cycles after its first RETRY, SNOOP_LIMIT is %0d",
                       key, cycle - mix_retry_first[key], mix_limit_judged()));
      end
      mix_retry_last[key] = cycle;
    end else if (mix_retry_first.exists(key)) begin
      longint unsigned waited;
      longint unsigned bound;
      waited = cycle - mix_retry_first[key];
      bound = mix_retry_limit[key] + mix_resnoop_max + (cycle - sent);
      if (waited > bound) begin
        fail($sformatf("request %s answered %0d cycles after its first RETRY, L + S + P is %0d", key,
                       waited, bound));
      end
      mix_retried++;
      mix_retry_first.delete(key);
      mix_retry_limit.delete(key);
      mix_retry_last.delete(key);
    end
  end
  if (cluster.snp_valid === 1'b1) begin
    string key;
    key = $sformatf("%h/%0d", cluster.snp_line, cluster.snp_src);
    mix_snoop_key[int'(cluster.snp_id)] = key;
    mix_snoop_sent[int'(cluster.snp_id)] = cycle;
    if (mix_retry_last.exists(key) && cycle - mix_retry_last[key] > mix_resnoop_max) begin
      mix_resnoop_max = cycle - mix_retry_last[key];
    end
  end
endfunction

// Lookups taken and answered and shootdowns taken on one core's ports
function automatic void mix_debug_lookups(int c);
  virtual skh_core_if port;
  skh_ctx_t lookup_ctx;
  port = core_vif[c];
  lookup_ctx = skh_unpack_ctx(port.ctx);
  if (port.itlb_req_valid === 1'b1 && port.itlb_req_ready === 1'b1) begin
    $display("cycle %0d core %0d: ITLB tag %0d va %h tx %0d v %0d vsatp %h hgatp %h satp %h", cycle,
             c, port.itlb_req_tag, port.itlb_req_vaddr, port.itlb_req_tx, lookup_ctx.virt,
             lookup_ctx.vsatp, lookup_ctx.hgatp, lookup_ctx.satp);
  end
  if (port.itlb_rsp_valid === 1'b1) begin
    $display("cycle %0d core %0d: ITLB tag %0d answered pa %h fault %0d gpa %h aborted %0d", cycle, c,
             port.itlb_rsp_tag, port.itlb_rsp_paddr, port.itlb_rsp_fault, port.itlb_rsp_gpa,
             port.itlb_rsp_aborted);
  end
  for (int l = 0; l < 2; l++) begin
    if (port.dtlb_req_valid[l] === 1'b1 && port.dtlb_req_ready[l] === 1'b1) begin
      $display("cycle %0d core %0d: DTLB%0d tag %0d va %h store %0d tx %0d v %0d vsatp %h hgatp %h satp %h",
               cycle, c, l, port.dtlb_req_tag[l], port.dtlb_req_vaddr[l], port.dtlb_req_store[l],
               port.dtlb_req_tx[l], lookup_ctx.virt, lookup_ctx.vsatp, lookup_ctx.hgatp,
               lookup_ctx.satp);
    end
    if (port.dtlb_rsp_valid[l] === 1'b1) begin
      $display("cycle %0d core %0d: DTLB%0d tag %0d answered pa %h fault %0d gpa %h aborted %0d", cycle,
               c, l, port.dtlb_rsp_tag[l], port.dtlb_rsp_paddr[l], port.dtlb_rsp_fault[l],
               port.dtlb_rsp_gpa[l], port.dtlb_rsp_aborted[l]);
    end
  end
  if (port.sd_req_valid === 1'b1 && port.sd_req_ready === 1'b1) begin
    $display("cycle %0d core %0d: shootdown type %0d virt %0d vmid %h asid %h addr %h", cycle, c,
             port.sd_req_type, port.sd_req_virt, port.sd_req_vmid, port.sd_req_asid, port.sd_req_addr);
  end
endfunction

// No error is injected, so the log stays empty and irq_o low whatever the enables
task automatic mix_port_watch();
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1) continue;
    if (irq !== 1'b0) fail($sformatf("irq_o is %b with no error logged", irq));
    mix_retry_step();

    // Snoops, their answers and abort events for a failing seed
    if ($test$plusargs("MIX_DEBUG")) begin
      if (cluster.snp_valid === 1'b1) begin
        $display("cycle %0d: snoop %0d op %0d line %h from agent %0d", cycle, cluster.snp_id,
                 cluster.snp_op, {cluster.snp_line, 6'b0}, cluster.snp_src);
      end
      if (cluster.srsp_valid === 1'b1 && cluster.srsp_beat === 1'b0) begin
        $display("cycle %0d: snoop %0d answered %0d", cycle, cluster.srsp_id, cluster.srsp_resp);
      end
      for (int c = 0; c < CORES; c++) mix_debug_lookups(c);
      for (int c = 0; c < CORES; c++) begin
        if (core_vif[c].txab_valid === 1'b1) begin
          $display("cycle %0d core %0d: abort reason %0d token %0d, model count %0d run %0d", cycle,
                   c, core_vif[c].txab_reason, core_vif[c].txab_token, tx_model.conflict_count[c],
                   tx_model.conflict_run[c]);
        end
      end
    end
  end
endtask

// Write a register, then read it back against what the write must leave
task automatic mix_write(string name, int index, bit [31:0] data);
  skh_reg_spec reg_spec;
  bit [31:0] want;
  bit [31:0] value;
  bit error;
  reg_spec = reg_find(name, index);
  want = reg_stored(reg_spec, mix_shadow[int'(reg_spec.offset)], data, 4'hf);
  apb_write(reg_spec.offset, data, error);
  if (error) begin
    fail($sformatf("write of %h to %s ended with an error", data, reg_spec.describe()));
    return;
  end
  mix_shadow[int'(reg_spec.offset)] = want;
  if ($test$plusargs("MIX_DEBUG")) $display("cycle %0d: %s written %h", cycle, reg_spec.describe(), want);
  mix_written(name, index, want);
  reg_read(reg_spec.offset, value, reg_spec.describe());
  if (value != mix_shadow[int'(reg_spec.offset)]) begin
    fail($sformatf("%s reads %h after a write of %h, the write leaves %h", reg_spec.describe(),
                   value, data, mix_shadow[int'(reg_spec.offset)]));
  end
  if (mix_writes.exists(name)) mix_writes[name]++;
  else mix_writes[name] = 1;
  mix_check_holder({"a write to ", reg_spec.describe()});
endtask

// The core whose answered BEGIN surely met the grant, or -1
function automatic int mix_holder();
  for (int c = 0; c < CORES; c++) begin
    if (tx_model.alive(c) && tx_model.current[c].holder && !tx_model.current[c].ending &&
        tx_cores[c].begin_answer_cycle >= tx_model.current[c].begin_cycle) begin
      return c;
    end
  end
  return -1;
endfunction

// A holder keeps the token for its whole transaction whatever is rewritten
// meanwhile, so TOKEN_STATUS must name it. A write of TOKEN_THRESHOLD during
// its transaction leaves the check out, because the specification does not
// say whether turning the token off ends the holder's tenure. The abort
// event trails the release by a cycle or two, so the holder must still be
// live a few cycles after the read.
task automatic mix_check_holder(string after);
  skh_tx_rec rec;
  int holder;
  bit [31:0] status;
  holder = mix_holder();
  if (holder < 0) return;
  rec = tx_model.current[holder];
  if (mix_threshold_cycle >= rec.begin_cycle) return;
  reg_read(reg_offset("TOKEN_STATUS"), status, "TOKEN_STATUS");
  wait_cycles(4);
  if (tx_model.current[holder] != rec || !tx_model.alive(holder) || rec.ending) return;
  mix_holder_checks++;
  if (!status[0] || int'(status[6:4]) != holder) begin
    fail($sformatf("TOKEN_STATUS reads %h after %s, while core %0d holds the token (BEGIN answered in cycle %0d)",
                   status, after, holder, tx_cores[holder].begin_answer_cycle));
  end
endtask

// What the models must know once a write has completed in this cycle. The
// new value holds from the next cycle.
task automatic mix_written(string name, int index, bit [31:0] value);
  case (name)
    "CORE_QUOTA": begin
      if (value == 0 && mix_zero_quota_since[index] == 0) mix_zero_quota_since[index] = cycle;
      if (value != 0) mix_zero_quota_since[index] = 0;
    end
    "PART_QUOTA": begin
      if (value[11:8] <= 1 && mix_low_max_since[index] == 0) mix_low_max_since[index] = cycle;
      if (value[11:8] > 1) mix_low_max_since[index] = 0;
    end
    "TOKEN_THRESHOLD": begin
      tx_model.threshold_written(int'(value[7:0]), cycle, 12);
      mix_threshold_cycle = cycle;
    end
    "SNOOP_LIMIT": begin
      mix_limit_before = mix_limit_now;
      mix_limit_now = longint'(value[9:0]);
      mix_limit_cycle = cycle;
      foreach (mix_retry_limit[key]) begin
        if (mix_retry_limit[key] < mix_limit_now) mix_retry_limit[key] = mix_limit_now;
      end
    end
    "GRANT_TIMEOUT": begin
      int old;
      old = tx_model.grant_timeout;
      mix_grant_serial++;
      if (int'(value[15:0]) < old) begin
        tx_model.grant_timeout = int'(value[15:0]);
        tx_model.grant_timeout_lowered_now();
      end
      fork
        mix_grant_settle(mix_grant_serial, int'(value[15:0]), old);
      join_none
    end
    default: ;
  endcase
endtask

// A request made before a raise was granted under the old value, so the
// model keeps the smaller one until such a grant is gone
task automatic mix_grant_settle(int serial, int value, int old);
  wait_cycles((value > old ? value : old) + 50);
  if (serial == mix_grant_serial) tx_model.grant_timeout = value;
endtask

// VMIDs that the contexts use, and one that none uses
function automatic bit [13:0] mix_vmid();
  int pick;
  pick = $urandom_range(random_guests.size() + 1);
  if (pick < random_guests.size()) return random_guests[pick].vmid;
  if (pick == random_guests.size()) return 14'h3c1;
  return 14'($urandom);
endfunction

// Masks of the L2 are never all clear, because the specification gives no
// meaning to a partition without ways or groups there. A walk-cache fill of
// a partition without groups is dropped, so that mask may be clear.
function automatic bit [7:0] mix_mask();
  bit [7:0] mask;
  if (chance(40)) return 8'hff;
  do mask = 8'($urandom); while (mask == 0);
  return mask;
endfunction

// One random rewrite
task automatic mix_rewrite();
  int pick;
  pick = $urandom_range(99);
  if (pick < 16) begin
    bit [31:0] value;
    value = {15'h0, 2'($urandom), mix_vmid(), 1'(chance(80))};
    mix_write("PART_MAP", $urandom_range(REG_PART_MAP_ENTRIES - 1), value);
  end else if (pick < 30) begin
    mix_write("PART_MASK", $urandom_range(REG_PARTITIONS - 1),
              {chance(15) ? 8'h00 : 8'($urandom), mix_mask(), mix_mask(), mix_mask()});
  end else if (pick < 46) begin
    bit [3:0] quota;
    bit [3:0] maximum;
    quota = 4'($urandom_range(0, 9));
    maximum = chance(10) ? 4'($urandom) : 4'($urandom_range(1, WALKERS));
    mix_write("PART_QUOTA", $urandom_range(REG_PARTITIONS - 1), {20'h0, maximum, 4'h0, quota});
  end else if (pick < 60) begin
    mix_write("CORE_QUOTA", $urandom_range(CORES - 1), 32'($urandom_range(0, WALKERS + 1)));
  end else if (pick < 70) begin
    mix_write("CORE_WEIGHT", $urandom_range(CORES - 1), 32'($urandom_range(0, 15)));
  end else if (pick < 80) begin
    mix_write("TOKEN_THRESHOLD", -1, chance(20) ? 32'h0 : 32'($urandom_range(1, 8)));
  end else if (pick < 88) begin
    mix_write("SNOOP_LIMIT", -1, chance(25) ? 32'h0 : 32'($urandom_range(1, 700)));
  end else if (pick < 95) begin
    int holder;
    bit [31:0] value;
    // Mostly below the age of a holder's grant, which is no longer a
    // grant that the timeout can withdraw
    holder = mix_holder();
    value = chance(10) ? 32'h0 : 32'($urandom_range(20, 2000));
    if (holder >= 0 && chance(70)) begin
      value = 32'($urandom_range(0, int'(cycle - tx_cores[holder].begin_answer_cycle) / 2));
    end
    mix_write("GRANT_TIMEOUT", -1, value);
  end else begin
    mix_write("IRQ_ENABLE", -1, 32'($urandom_range(0, 31)));
  end
endtask

// The walk counters of every core, read one after the other. Each walker
// serves one core at a time and the pool starts at most one walk every two
// cycles, so the sums over all cores are bounded by the cycles from the
// first read of the last sample to the last read of this one.
task automatic mix_sample_counters(bit check);
  longint unsigned start;
  longint unsigned span;
  longint unsigned walks;
  longint unsigned walk_cycles;
  start = cycle;
  walks = 0;
  walk_cycles = 0;
  for (int c = 0; c < CORES; c++) begin
    for (int k = 0; k < REG_COUNTERS; k++) begin
      bit [31:0] value;
      if (k != COUNT_COMMITS && k != COUNT_WALKS && k != COUNT_WALK_READS &&
          k != COUNT_SHOOTDOWNS && k != COUNT_WALK_CYCLES) continue;
      reg_read(count_offset(c, k), value, $sformatf("COUNT[%0d][%0d]", c, k));
      if (check && value < mix_count_last[c][k]) begin
        fail($sformatf("COUNT[%0d][%0d] went down from %0d to %0d with no clear", c, k,
                       mix_count_last[c][k], value));
      end
      if (k == COUNT_WALKS) walks += longint'(value - mix_count_last[c][k]);
      if (k == COUNT_WALK_CYCLES) walk_cycles += longint'(value - mix_count_last[c][k]);
      mix_count_last[c][k] = value;
    end
  end
  span = cycle - mix_sample_cycle;
  if (check && walks > span / 2 + 1) begin
    fail($sformatf("%0d walks started in at most %0d cycles", walks, span));
  end
  if (check && walk_cycles > span * longint'(WALKERS)) begin
    fail($sformatf("%0d walk cycles counted in at most %0d cycles of %0d walkers", walk_cycles, span,
                   WALKERS));
  end
  mix_sample_cycle = start;
  mix_samples++;
endtask

// The maxima of the maximum phase stay as they are
task automatic mix_lift_quotas();
  for (int c = 0; c < CORES; c++) begin
    if (mix_zero_quota_since[c] != 0 && cycle - mix_zero_quota_since[c] > MIX_LIFT_CYCLES) begin
      mix_write("CORE_QUOTA", c, 32'($urandom_range(1, WALKERS + 1)));
    end
  end
  for (int p = 0; p < REG_PARTITIONS; p++) begin
    if (!mix_phase_on && !mix_keep_maxima && WALKERS > 1 && mix_low_max_since[p] != 0 &&
        cycle - mix_low_max_since[p] > MIX_LIFT_CYCLES) begin
      bit [31:0] value;
      value = mix_shadow[int'(reg_offset("PART_QUOTA", p))];
      value[11:8] = 4'($urandom_range(2, WALKERS));
      mix_write("PART_QUOTA", p, value);
    end
  end
endtask

// Rewrites at random moments while the traffic runs, with the walk counters
// sampled between them
task automatic mix_regs(int every);
  int rewrites;
  mix_regs_running = 1'b1;
  rewrites = 0;
  while (mix_traffic_on) begin
    wait_cycles($urandom_range(every / 4, every + every / 2));
    if (!mix_traffic_on) break;
    mix_rewrite();
    mix_lift_quotas();
    rewrites++;
    if (rewrites % 8 == 0) mix_sample_counters(1'b1);
    if (rewrites % 5 == 0) begin
      bit [31:0] status;
      reg_read(reg_offset("ERR_STATUS"), status, "ERR_STATUS");
      if (status != 0) fail($sformatf("ERR_STATUS reads %h with no error injected", status));
    end
  end
  mix_regs_running = 1'b0;
endtask

// Plain lookups of the random spaces, host and guests, ADUE mostly set
task automatic mix_plain_burst(int core);
  int count;
  count = $urandom_range(4, 16);
  for (int i = 0; i < count; i++) ad_random_lookup(core, 70);
  if (chance(40)) adtx_random_plain(core);
  while (cores[core].pending() > 24) @(posedge clk);
endtask

// One core's sections: lock elision on shared lines, transactions that
// translate churned pages, transactions that log A/D updates, plain lookups
task automatic mix_core(int core, int sections);
  for (int s = 0; s < sections; s++) begin
    int pick;
    pick = $urandom_range(99);
    if (pick < 30) begin
      elide_section(core, 5);
    end else if (pick < 50) begin
      bit committed;
      sd_tx_section(core, $urandom_range(1, 6), $urandom_range(0, 4), committed);
    end else if (pick < 75) begin
      adtx_random_tx(core);
    end else begin
      mix_plain_burst(core);
    end
    wait_cycles($urandom_range(0, 30));
  end
endtask

// The spaces, pages and lines of the adtx random test, built the same way
function automatic void mix_adtx_world();
  skh_guest guest;
  adtx_spaces.push_back(new_space(ATP_SV39));
  adtx_spaces.push_back(new_space(ATP_SV48));
  adtx_spaces.push_back(new_space(ATP_SV39));
  guest = new_guest(ATP_SV39, 14'h3c1);
  foreach (adtx_spaces[s]) begin
    skh_ctx_t c;
    c = s == 2 ? guest.ctx(adtx_spaces[s]) : adtx_spaces[s].ctx();
    c.adue = 1'b1;
    c.hadue = 1'b1;
    adtx_space_ctx.push_back(c);
    for (int i = 0; i < 14; i++) begin
      bit [63:0] va;
      bit [7:0] flags;
      va = 64'h0000_0000_0a00_0000 + (i < 6 ? 64'(i) * 64'h1000 : 64'(i) * 64'h8000);
      flags = chance(70) ? PF_RWX_CLEAN : chance(50) ? PF_RWX_CLEAN | PF_A : PF_RWXAD;
      if (s == 2) begin
        bit [63:0] gpa;
        gpa = guest_gpa(12);
        adtx_spaces[s].map(va, 44'(gpa >> 12), 12, flags);
        guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
      end else begin
        adtx_spaces[s].map(va, data_ppn(12), 12, flags);
      end
      adtx_va.push_back(va);
      adtx_pte.push_back(adtx_spaces[s].pte_addr(va, 0));
      adtx_space_of.push_back(s);
      adtx_want_a.push_back(flags[PTE_A]);
      adtx_want_d.push_back(flags[PTE_D]);
      adtx_watch(adtx_pte[$]);
    end
  end
endfunction

// End state: registers as written, no error, no holder, and every counter
// against what the bench counted
task automatic mix_end_checks();
  bit [31:0] value;
  foreach (mix_shadow[offset]) begin
    skh_reg_spec reg_spec;
    reg_spec = reg_at[offset];
    reg_read(12'(offset), value, reg_spec.describe());
    if (value != mix_shadow[offset]) begin
      fail($sformatf("%s reads %h at the end, the last write left %h", reg_spec.describe(), value,
                     mix_shadow[offset]));
    end
  end
  reg_read(reg_offset("ERR_STATUS"), value, "ERR_STATUS");
  if (value != 0) fail($sformatf("ERR_STATUS reads %h at the end with no error injected", value));
  reg_read(reg_offset("TOKEN_STATUS"), value, "TOKEN_STATUS");
  if (value[0]) fail($sformatf("TOKEN_STATUS reads %h with every core idle", value));

  for (int c = 0; c < CORES; c++) begin
    bit [31:0] counts[REG_COUNTERS];
    string text;
    text = "";
    for (int k = 0; k < REG_COUNTERS; k++) begin
      reg_read(count_offset(c, k), counts[k], $sformatf("COUNT[%0d][%0d]", c, k));
      text = {text, $sformatf(" %0d", counts[k])};
    end
    $display("mix: core %0d counters:%s", c, text);
    if (counts[COUNT_COMMITS] != tx_cores[c].commits) begin
      fail($sformatf("COUNT[%0d][%0d] reads %0d, core %0d committed %0d times", c, COUNT_COMMITS,
                     counts[COUNT_COMMITS], c, tx_cores[c].commits));
    end
    for (int r = 1; r < ABR_SUSPEND; r++) begin
      if (counts[r] != tx_cores[c].abort_by_reason[r]) begin
        fail($sformatf("COUNT[%0d][%0d] reads %0d, core %0d saw %0d aborts with reason %0d", c, r,
                       counts[r], c, tx_cores[c].abort_by_reason[r], r));
      end
    end
    if (counts[COUNT_WALK_READS] != mix_walk_reads[c]) begin
      fail($sformatf("COUNT[%0d][%0d] reads %0d, the home took %0d walker reads for core %0d", c,
                     COUNT_WALK_READS, counts[COUNT_WALK_READS], mix_walk_reads[c], c));
    end
    if (counts[COUNT_SHOOTDOWNS] != cores[c].sd.issued) begin
      fail($sformatf("COUNT[%0d][%0d] reads %0d, core %0d had %0d shootdowns accepted", c,
                     COUNT_SHOOTDOWNS, counts[COUNT_SHOOTDOWNS], c, cores[c].sd.issued));
    end
    if (counts[COUNT_WALK_CYCLES] < counts[COUNT_WALKS]) begin
      fail($sformatf("COUNT[%0d]: %0d walk cycles for %0d walks", c, counts[COUNT_WALK_CYCLES],
                     counts[COUNT_WALKS]));
    end
    if (mix_walk_reads[c] != 0 && counts[COUNT_WALKS] == 0) begin
      fail($sformatf("COUNT[%0d][%0d] reads 0 after %0d walker reads", c, COUNT_WALKS,
                     mix_walk_reads[c]));
    end
    if (tx_model.commits[c] != tx_cores[c].commits) begin
      fail($sformatf("core %0d: the model counts %0d commits, the core %0d", c, tx_model.commits[c],
                     tx_cores[c].commits));
    end
  end
endtask

// Walk counters of every core, and the cycle the reads began
task automatic mix_walk_counts(output longint unsigned walks[MAX_CORES],
                               output longint unsigned walk_cycles[MAX_CORES],
                               output longint unsigned start);
  start = cycle;
  for (int c = 0; c < CORES; c++) begin
    bit [31:0] value;
    reg_read(count_offset(c, COUNT_WALKS), value);
    walks[c] = longint'(value);
    reg_read(count_offset(c, COUNT_WALK_CYCLES), value);
    walk_cycles[c] = longint'(value);
  end
endtask

// Rewrites that leave the partition table and the maxima alone
task automatic mix_phase_rewrites();
  mix_phase_running = 1'b1;
  while (mix_phase_on) begin
    int pick;
    wait_cycles($urandom_range(20, 150));
    if (!mix_phase_on) break;
    pick = $urandom_range(99);
    if (pick < 35) begin
      mix_write("CORE_QUOTA", $urandom_range(CORES - 1), 32'($urandom_range(0, WALKERS + 1)));
    end else if (pick < 60) begin
      mix_write("CORE_WEIGHT", $urandom_range(CORES - 1), 32'($urandom_range(0, 15)));
    end else if (pick < 80) begin
      mix_write("PART_MASK", $urandom_range(REG_PARTITIONS - 1),
                {chance(15) ? 8'h00 : 8'($urandom), mix_mask(), mix_mask(), mix_mask()});
    end else begin
      int p;
      bit [31:0] value;
      p = $urandom_range(REG_PARTITIONS - 1);
      value = mix_shadow[int'(reg_offset("PART_QUOTA", p))];
      value[3:0] = 4'($urandom_range(0, 9));
      mix_write("PART_QUOTA", p, value);
    end
    mix_lift_quotas();
  end
  mix_phase_running = 1'b0;
endtask

// Walker maxima under a burst of misses. From idle, partition 0 (the host)
// and partition 1 (one guest) get maxima below WALKERS, even cores miss as
// the host and odd cores as the guest, in contexts that nothing has cached,
// while quotas, weights and masks keep changing. Neither partition may ever
// hold more walkers than its maximum, so its cores' walk cycles over the
// burst stay within the maximum times its length.
task automatic mix_max_phase();
  skh_space host_space;
  skh_space guest_space;
  skh_guest guest;
  skh_ctx_t guest_ctx;
  bit [63:0] vas[MAX_CORES][$];
  int maximum[2];
  longint unsigned walks_before[MAX_CORES];
  longint unsigned cycles_before[MAX_CORES];
  longint unsigned walks_after[MAX_CORES];
  longint unsigned cycles_after[MAX_CORES];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned sum_walks[2];
  longint unsigned sum_cycles[2];
  int pages;

  pages = CORES > 2 ? 12 : 40;
  host_space = new_space(ATP_SV48);
  guest_space = new_space(ATP_SV39);
  for (int c = 0; c < CORES; c++) begin
    for (int i = 0; i < pages; i++) begin
      bit [63:0] va;
      va = 64'h0000_0000_4000_0000 * 64'(c % 2 == 0 ? 4 + c / 2 : 1 + c / 2 % 2) +
          64'h0000_0000_0020_0000 * 64'(i + (c / 4) * 64) + 64'h3000;
      if (c % 2 == 0) host_space.map(va, data_ppn(12), 12, PF_RWXAD);
      else guest_space.map(va, data_ppn(12), 12, PF_RWXAD);
      vas[c].push_back(va);
    end
  end
  guest = new_guest(ATP_SV39, 14'h2a5);
  guest.identity(DATA_BASE, next_data_pa - DATA_BASE);
  guest_ctx = guest.ctx(guest_space);

  // Partition 1 holds the guest alone
  for (int e = 0; e < REG_PART_MAP_ENTRIES; e++) begin
    mix_write("PART_MAP", e, e == 0 ? {15'h0, 2'd1, 14'h2a5, 1'b1} : 32'h0);
  end
  foreach (maximum[p]) begin
    bit [31:0] value;
    maximum[p] = $urandom_range(1, WALKERS > 2 ? WALKERS - 2 : 1);
    value = {20'h0, 4'(maximum[p]), 4'h0, 4'($urandom_range(0, 9))};
    mix_write("PART_QUOTA", p, value);
  end
  $display("mix maxima: host maximum %0d, guest maximum %0d, %0d misses a core", maximum[0],
           maximum[1], pages);

  mix_walk_counts(walks_before, cycles_before, start);
  mix_phase_on = 1'b1;
  fork
    mix_phase_rewrites();
  join_none
  for (int c = 0; c < CORES; c++) begin
    cores[c].gap_percent = 0;
    for (int i = 0; i < vas[c].size(); i++) begin
      skh_acc_e acc;
      acc = chance(30) ? SKH_ACC_STORE : SKH_ACC_LOAD;
      void'(cores[c].lookup(i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1,
                            c % 2 == 0 ? host_space.ctx() : guest_ctx, vas[c][i] + 64'h40, acc));
    end
  end
  wait_all_idle();
  mix_phase_on = 1'b0;
  while (mix_phase_running) @(posedge clk);
  wait_cycles(200);
  mix_walk_counts(walks_after, cycles_after, finish);
  finish = cycle;
  min_checks += CORES * pages;

  foreach (sum_walks[p]) begin
    sum_walks[p] = 0;
    sum_cycles[p] = 0;
  end
  for (int c = 0; c < CORES; c++) begin
    sum_walks[c % 2] += walks_after[c] - walks_before[c];
    sum_cycles[c % 2] += cycles_after[c] - cycles_before[c];
  end
  foreach (maximum[p]) begin
    $display("mix maxima: partition %0d, %0d walks, %0d walk cycles in %0d cycles, maximum %0d", p,
             sum_walks[p], sum_cycles[p], finish - start, maximum[p]);
    if (sum_walks[p] == 0) fail($sformatf("partition %0d walked nothing in the maximum phase", p));
    if (sum_cycles[p] > longint'(maximum[p]) * (finish - start)) begin
      fail($sformatf("partition %0d: %0d walk cycles in %0d cycles, more than its maximum of %0d walkers allows",
                     p, sum_cycles[p], finish - start, maximum[p]));
    end
  end
endtask

task automatic test_mix_random();
  int sections;
  int every;
  int done_cores;
  int bound;
  int commits;
  int total_increments;
  longint sum;
  string text;

  if (!$value$plusargs("SECTIONS=%d", sections)) sections = 60;
  if (!$value$plusargs("REG_EVERY=%d", every)) every = 200;
  if (!$value$plusargs("ANSWER_BOUND=%d", bound)) bound = 20000;
  mix_keep_maxima = $test$plusargs("KEEP_MAXIMA");
  tx_model.strict = 1'b0;

  // RETRY traffic keeps snoops queued in the block, as in the fairness runs
  tx_model.race_cycles = 64;
  tx_model.grant_slack = 8;
  home.start_log();
  home.latency = $urandom_range(20, 40);
  home.rsp_gap_percent = $urandom_range(0, 30);
  irq_checked_by_test = 1'b1;
  foreach (reg_table[i]) begin
    if (reg_table[i].access == REG_RW) mix_shadow[int'(reg_table[i].offset)] = reg_table[i].reset_value;
  end

  // Host spaces and guests for plain and churned traffic, the adtx pages
  // for transactional A/D, and lines for elision and tx stores
  build_random_world(4, 24);
  add_random_guests(2);
  ad_clean_world(30);
  mix_adtx_world();
  for (int c = 0; c < CORES; c++) begin
    adtx_data[c] = tx_area(4);
    sd_tx_lines[c] = tx_area(4);
    cores[c].gap_percent = $urandom_range(0, 40);
    cores[c].answer_bound = bound;
    tx_cores[c].gap_percent = $urandom_range(0, 30);
    dcaches[c].evict_percent = 1;
    dcaches[c].capacity = 12;
  end
  elide_lines = tx_area(elide_line_count);
  elide_lock = tx_area(1);
  for (int i = 0; i < elide_line_count * 8; i++) tx_model.preset(elide_lines + 48'(i * 8), 64'd0);
  tx_model.preset(elide_lock, 64'd0);

  // The snooping agent reads the page tables and owns the elided lines
  // without writing them, so its ReadUniques abort the transactions that read them
  snooper_on(POOL_BASE);
  snooper.add_lines(elide_lines, elide_line_count, 1'b0);
  snooper.request_percent = 8;
  $display(
      "mix random: %0d cores, %0d sections each, a rewrite every %0d cycles or so, home latency %0d, lookup bound %0d",
      CORES, sections, every, home.latency, bound);

  fork
    mix_monitor();
    mix_port_watch();
  join_none
  mix_sample_counters(1'b0);
  mix_traffic_on = 1'b1;
  fork
    mix_regs(every);
  join_none
  sd_churn_start();

  done_cores = 0;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        mix_core(core, sections);
        done_cores++;
      end
    join_none
  end
  while (done_cores < CORES) @(posedge clk);
  mix_traffic_on = 1'b0;
  while (mix_regs_running) @(posedge clk);
  sd_churn_stop();
  snooper.enabled = 1'b0;
  drain_and_compare();
  mix_sample_counters(1'b1);
  mix_max_phase();
  mix_sample_counters(1'b1);

  // Elided increments and A/D bits in memory
  total_increments = 0;
  sum = 0;
  for (int c = 0; c < CORES; c++) total_increments += elide_increments[c];
  for (int i = 0; i < elide_line_count * 8; i++) sum += longint'(mem.read64(elide_lines + 48'(i * 8)));
  if (sum != longint'(total_increments)) begin
    fail($sformatf("memory holds %0d increments, committed sections made %0d", sum, total_increments));
  end
  if (mem.read64(elide_lock) != 0) fail("lock still taken at the end");
  foreach (adtx_pte[i]) begin
    bit [63:0] want;
    want = adtx_start[adtx_pte[i][47:3]] | (adtx_want_a[i] ? 64'(PF_A) : 64'h0) |
        (adtx_want_d[i] ? 64'(PF_D) : 64'h0);
    if (mem.read64(adtx_pte[i]) != want) begin
      fail($sformatf("page %0d (va %h, space %0d): PTE %h holds %h, the lookups answered want %h", i,
                     adtx_va[i], adtx_space_of[i], adtx_pte[i], mem.read64(adtx_pte[i]), want));
    end
  end
  mix_end_checks();

  commits = 0;
  for (int c = 0; c < CORES; c++) commits += tx_cores[c].commits;
  text = "";
  foreach (mix_writes[name]) text = {text, $sformatf(" %s %0d", name, mix_writes[name])};
  $display("mix random: rewrites%s", text);
  $display(
      "mix random: %0d commits, %0d CASes swapped, %0d deferred updates credited, %0d snooper requests, %0d RETRY, %0d retried requests closed, %0d counter samples, %0d holder checks, %0d token hints taken either way",
      commits, home.cas_swapped, adtx_judge.credited.size(), snooper.requests, home.srsp_retries,
      mix_retried, mix_samples, mix_holder_checks, tx_model.token_hints_either);
  if (commits == 0) fail("no transaction committed");
  if (home.cas_swapped == 0) fail("no plain walk set A or D");
  if (mix_writes.num() < 6) fail($sformatf("only %0d registers were rewritten", mix_writes.num()));
  min_checks += CORES * sections;
endtask
