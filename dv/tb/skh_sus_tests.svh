// Suspended transactions and hypervisor traps, included in tb_top

import "DPI-C" function int skh_regs_ctrl();
import "DPI-C" function int skh_regs_count_suspend(int core);
import "DPI-C" function int unsigned skh_regs_ctrl_gpf_suspend();

localparam bit [63:0] SUS_GUEST_VA = 64'h0000_0000_3000_0000;
localparam bit [63:0] SUS_HOST_VA = 64'h0000_0000_5000_0000;
localparam int SUS_PAGES = 64;
localparam bit [13:0] SUS_VMID = 14'h151;

// Guest pages under two VMs that share one VS-stage space, a second space of
// the first VM for another vCPU, and the hypervisor's own space
skh_space sus_vs_space;
skh_space sus_vcpu_space;
skh_space sus_host_space;
skh_guest sus_vm[2];
bit sus_spaces_made;

// Lines that guest transactions read and only the hypervisor writes, and
// lines of the hypervisor alone
bit [47:0] sus_hyp_lines;
bit [47:0] sus_own_lines;
int sus_hyp_line_count = 32;

int unsigned sus_traps;
int unsigned sus_resumed;
int unsigned sus_resume_aborted;
int unsigned sus_host_lookups;
int unsigned sus_host_shootdowns;
int unsigned sus_guest_shootdowns;

task automatic run_sus_test(string name);
  tx_setup();
  build_reg_table();
  sus_spaces();
  case (name)
    "sus_random": test_sus_random();
    "sus_plain": test_sus_plain();
    "sus_pin": test_sus_pin();
    "sus_shootdown": test_sus_shootdown();
    "sus_conflict": test_sus_conflict();
    "sus_token": test_sus_token();
    "sus_context": test_sus_context();
    "sus_store_edge": test_sus_store_edge();
    "sus_abort_edge": test_sus_abort_edge();
    "sus_walk": test_sus_walk();
    "sus_gpf": test_sus_gpf();
    "sus_gpf_full": test_sus_gpf_full();
    "sus_refuse": test_sus_refuse();
    "sus_nested": test_sus_nested();
    "sus_reset": test_sus_reset();
    "sus_reserved": test_sus_reserved();
    default: $fatal(1, "unknown test %s", name);
  endcase
  if (sus_traps != 0) begin
    $display("traps: %0d, %0d resumed, %0d answered aborted, %0d host lookups, %0d host and %0d guest shootdowns",
             sus_traps, sus_resumed, sus_resume_aborted, sus_host_lookups, sus_host_shootdowns,
             sus_guest_shootdowns);
  end
endtask

// Address spaces

function automatic void sus_spaces();
  bit [47:0] first;
  if (sus_spaces_made) return;
  sus_vs_space = new_space(ATP_SV39);
  sus_vcpu_space = new_space(ATP_SV39);
  sus_host_space = new_space(ATP_SV39);
  first = 48'(data_ppn(12)) << 12;
  sus_vs_space.map(SUS_GUEST_VA, 44'(first >> 12), 12, PF_RWXAD);
  sus_vcpu_space.map(SUS_GUEST_VA, 44'(first >> 12), 12, PF_RWXAD);
  for (int i = 1; i < SUS_PAGES; i++) begin
    bit [43:0] ppn;
    ppn = data_ppn(12);
    sus_vs_space.map(SUS_GUEST_VA + 64'(i) * 64'h1000, ppn, 12, PF_RWXAD);
    sus_vcpu_space.map(SUS_GUEST_VA + 64'(i) * 64'h1000, ppn, 12, PF_RWXAD);
  end
  for (int i = 0; i < SUS_PAGES; i++) begin
    sus_host_space.map(SUS_HOST_VA + 64'(i) * 64'h1000, data_ppn(12), 12, PF_RWXAD);
  end
  for (int vm = 0; vm < 2; vm++) begin
    sus_vm[vm] = new_guest(ATP_SV39, SUS_VMID + 14'(vm));
    sus_vm[vm].identity(first, (48'(next_data_pa) - first));
  end
  sus_hyp_lines = tx_area(sus_hyp_line_count);
  sus_own_lines = tx_area(8);
  sus_spaces_made = 1'b1;
endfunction

function automatic skh_ctx_t sus_guest_ctx(int vm = 0);
  return sus_vm[vm].ctx(sus_vs_space);
endfunction

function automatic skh_ctx_t sus_vcpu_ctx();
  return sus_vm[0].ctx(sus_vcpu_space);
endfunction

function automatic skh_ctx_t sus_host_ctx();
  return sus_host_space.ctx();
endfunction

function automatic bit [63:0] sus_guest_page(int i);
  return SUS_GUEST_VA + 64'(i) * 64'h1000;
endfunction

function automatic bit [63:0] sus_host_page(int i);
  return SUS_HOST_VA + 64'(i) * 64'h1000;
endfunction

// Operations with the answer the test wants

task automatic sus_op(int core, bit [TXOP_W-1:0] op, bit [1:0] want_status, bit [2:0] want_depth,
                      string what, input bit [7:0] code = 8'h00);
  bit [1:0] status;
  bit [2:0] depth;
  tx_cores[core].txop(op, code, status, depth);
  if (status != want_status || depth != want_depth) begin
    fail($sformatf("core %0d: %s (%s) answered status %0d depth %0d, the test wants %0d depth %0d",
                   core, what, skh_tx_core::op_name(op), status, depth, want_status, want_depth));
  end
endtask

task automatic sus_tx_lookup(int core, skh_ctx_t lookup_ctx, bit [63:0] va, skh_acc_e acc,
                             output skh_lookup item);
  item = cores[core].lookup(acc == SKH_ACC_FETCH ? LANE_ITLB : data_lane(), lookup_ctx, va, acc);
  item.tx = 1'b1;
  sd_wait_lookup(item);
endtask

// The hypervisor's work in a trap: plain lookups in its own context, plain
// loads and stores through the core's data cache, and shootdowns of its own
// context. With guest_shootdown set, one shootdown names a guest page.
task automatic sus_hyp_work(int core, bit [47:0] lines[$], int lookups, int accesses,
                            int shootdowns, bit guest_shootdown = 1'b0, int vm = 0);
  skh_ctx_t host;
  host = sus_host_ctx();
  cores[core].switch_ctx(host);
  fork
    begin
      skh_lookup items[$];
      for (int i = 0; i < lookups; i++) begin
        skh_lookup item;
        skh_acc_e acc;
        acc = chance(20) ? SKH_ACC_FETCH : chance(30) ? SKH_ACC_STORE : SKH_ACC_LOAD;
        item = cores[core].lookup(acc == SKH_ACC_FETCH ? LANE_ITLB : data_lane(), host,
                                  sus_host_page($urandom_range(SUS_PAGES - 1)) + 64'($urandom_range(511) * 8), acc);
        items.push_back(item);
      end
      foreach (items[i]) sd_wait_lookup(items[i]);
      sus_host_lookups += lookups;
    end
    begin
      for (int i = 0; i < accesses && lines.size() > 0; i++) begin
        bit [47:0] pa;
        bit [63:0] value;
        pa = lines[$urandom_range(lines.size() - 1)] + 48'($urandom_range(7) * 8);
        if (chance(50)) tx_cores[core].plain_load(pa, value);
        else tx_cores[core].plain_store(pa, random_word());
      end
    end
    begin
      for (int i = 0; i < shootdowns; i++) begin
        bit [63:0] va;
        va = sus_host_page($urandom_range(SUS_PAGES - 1));
        if (chance(50)) begin
          sd_wait(sd_post(core, SDT_ADDR_ASID, 1'b0, 14'h0, sus_host_space.asid, va, null, "host page"));
        end else begin
          sd_wait(sd_post(core, SDT_ASID, 1'b0, 14'h0, sus_host_space.asid, va, null, "host ASID"));
        end
        sus_host_shootdowns++;
      end
      if (guest_shootdown) begin
        sd_wait(sd_post(core, SDT_ADDR_ASID, 1'b1, sus_vm[vm].vmid, sus_vs_space.asid,
                        sus_guest_page($urandom_range(7)), null, "guest page"));
        sus_guest_shootdowns++;
      end
    end
  join
endtask

// A whole trap: SUSPEND in the guest's context, the hypervisor's work, and
// RESUME in the guest's context again
task automatic sus_trap(int core, skh_ctx_t guest, bit [47:0] lines[$], output bit [1:0] status,
                        output bit [2:0] depth, input int lookups = 4, input int accesses = 4,
                        input int shootdowns = 1, input bit guest_shootdown = 1'b0,
                        input int vm = 0);
  bit [1:0] suspend_status;
  bit [2:0] suspend_depth;
  sus_traps++;
  tx_cores[core].txop(TXOP_SUSPEND, 8'h00, suspend_status, suspend_depth);
  sus_hyp_work(core, lines, lookups, accesses, shootdowns, guest_shootdown, vm);
  cores[core].switch_ctx(guest);
  tx_cores[core].txop(TXOP_RESUME, 8'h00, status, depth);
  if (status == TXST_OK) sus_resumed++;
  if (status == TXST_ABORTED) sus_resume_aborted++;
endtask

function automatic bit [47:0] sus_lines(bit [47:0] base, int count);
  return base + 48'($urandom_range(count - 1) * 64);
endfunction

// Random sections with traps

task automatic sus_section(int core, int max_attempts);
  int ops;
  int line_pick[12];
  int word_pick[12];
  bit increment[12];
  int vm;
  skh_ctx_t guest;
  vm = core % 2;
  guest = sus_guest_ctx(vm);
  ops = $urandom_range(4, 12);
  for (int i = 0; i < ops; i++) begin
    line_pick[i] = $urandom_range(elide_line_count - 1);
    word_pick[i] = $urandom_range(7);
    increment[i] = chance(50);
  end
  cores[core].switch_ctx(guest);

  for (int attempt = 0; attempt < max_attempts; attempt++) begin
    bit [1:0] status;
    bit [2:0] depth;
    bit gone;
    int done_increments;
    int trap_at;
    skh_tx_access access;
    tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
    if (status != TXST_OK) continue;
    access = tx_cores[core].post(1'b0, elide_lock, 3);
    tx_cores[core].access_wait(access);
    if (access.status == TXR_ABORTED) continue;
    if (skh_tx_core::loaded(access) != 0) begin
      bit [63:0] lock;
      tx_cores[core].txop(TXOP_ABORT, 8'h81, status, depth);
      do begin
        wait_cycles($urandom_range(5, 30));
        tx_cores[core].plain_load(elide_lock, lock);
      end while (lock != 0);
      continue;
    end

    // Marked guest translations and a read of a line the hypervisor writes
    for (int i = $urandom_range(3); i > 0; i--) begin
      skh_lookup item;
      sus_tx_lookup(core, guest, sus_guest_page($urandom_range(7)) + 64'($urandom_range(511) * 8),
                    SKH_ACC_LOAD, item);
    end
    if (chance(60)) begin
      access = tx_cores[core].post(1'b0, sus_lines(sus_hyp_lines, sus_hyp_line_count), 3);
      tx_cores[core].access_wait(access);
    end

    gone = 1'b0;
    done_increments = 0;
    trap_at = chance(50) ? $urandom_range(ops) : -1;
    for (int i = 0; i <= ops && !gone; i++) begin
      bit [47:0] pa;
      if (i == trap_at) begin
        bit [47:0] lines[$];
        lines.push_back(sus_lines(sus_hyp_lines, sus_hyp_line_count));
        lines.push_back(sus_lines(sus_own_lines, 8));
        tx_cores[core].wait_accesses();

        // Short traps as well, so that suspended transactions also commit
        // when every core contends for the elided lines
        if (chance(40)) sus_trap(core, guest, lines, status, depth, 1, 0, 0, 1'b0, vm);
        else begin
          sus_trap(core, guest, lines, status, depth, $urandom_range(1, 6), $urandom_range(2),
                   $urandom_range(2), chance(10), vm);
        end
        if (status != TXST_OK) begin
          gone = 1'b1;
          break;
        end
      end
      if (i == ops) break;
      pa = elide_lines + 48'(line_pick[i] * 64 + word_pick[i] * 8);
      access = tx_cores[core].post(1'b0, pa, 3, 0, -1, "elided load");
      tx_cores[core].access_wait(access);
      if (access.status == TXR_ABORTED ||
          tx_cores[core].aborted_serial == tx_cores[core].tx_serial) begin
        gone = 1'b1;
      end else if (increment[i]) begin
        void'(tx_cores[core].post(1'b1, pa, 3, skh_tx_core::loaded(access) + 1));
        done_increments++;
      end
    end
    if (gone) continue;
    tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
    if (status == TXST_OK) begin
      elide_increments[core] += done_increments;
      return;
    end
    wait_cycles($urandom_range(0, 20 * (attempt + 1)));
  end

  // Fallback under the lock
  begin
    bit [63:0] old;
    forever begin
      dcaches[core].cas_word(elide_lock, 64'd0, 64'(core + 1), old);
      if (old == 0) break;
      do begin
        wait_cycles($urandom_range(5, 30));
        tx_cores[core].plain_load(elide_lock, old);
      end while (old != 0);
    end
    for (int i = 0; i < ops; i++) begin
      bit [47:0] pa;
      bit [63:0] value;
      pa = elide_lines + 48'(line_pick[i] * 64 + word_pick[i] * 8);
      tx_cores[core].plain_load(pa, value);
      if (increment[i]) begin
        tx_cores[core].plain_store(pa, value + 1);
        elide_increments[core]++;
      end
    end
    tx_cores[core].plain_store(elide_lock, 64'd0);
    elide_fallbacks[core]++;
  end
endtask

task automatic test_sus_random();
  int sections;
  longint total;
  longint sum;
  int unsigned suspended_commits;
  if (!$value$plusargs("SECTIONS=%d", sections)) sections = 10;
  tx_model.strict = 1'b0;
  home.latency = $urandom_range(20, 40);
  home.rsp_gap_percent = $urandom_range(0, 30);
  for (int c = 0; c < CORES; c++) begin
    dcaches[c].evict_percent = 1;
    dcaches[c].capacity = 12;
    tx_cores[c].gap_percent = $urandom_range(0, 30);
    cores[c].gap_percent = $urandom_range(0, 30);
  end
  elide_line_count = 32;
  elide_lines = tx_area(elide_line_count);
  elide_lock  = tx_area(1);
  for (int i = 0; i < elide_line_count * 8; i++) tx_model.preset(elide_lines + 48'(i * 8), 64'd0);
  tx_model.preset(elide_lock, 64'd0);
  $display("random with traps: %0d cores, %0d sections each, home latency %0d", CORES, sections,
           home.latency);

  readers_left = CORES;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        for (int s = 0; s < sections; s++) begin
          sus_section(core, 6);
          wait_cycles($urandom_range(0, 30));
        end
        readers_left--;
      end
    join_none
  end
  while (readers_left > 0) @(posedge clk);
  drain_and_compare();

  total = 0;
  sum   = 0;
  for (int c = 0; c < CORES; c++) total += longint'(elide_increments[c]);
  for (int i = 0; i < elide_line_count * 8; i++)
    sum += longint'(mem.read64(elide_lines + 48'(i * 8)));
  if (sum != total)
    fail($sformatf("memory holds %0d increments, committed sections made %0d", sum, total));
  if (mem.read64(elide_lock) != 0) fail("lock still taken at the end");
  suspended_commits = 0;
  for (int c = 0; c < CORES; c++) begin
    for (int i = 0; i < tx_model.committed_recs[c].size(); i++) begin
      if (tx_model.committed_recs[c][i].suspensions != 0) suspended_commits++;
    end
    if (tx_cores[c].commits + elide_fallbacks[c] != sections) begin
      fail($sformatf("core %0d finished %0d of %0d sections", c,
                     tx_cores[c].commits + elide_fallbacks[c], sections));
    end
  end
  $display("random with traps: %0d transactions committed after a suspension", suspended_commits);
  if (sus_traps == 0) fail("no trap was taken");
  if (suspended_commits == 0) fail("no suspended transaction committed");
  if (tx_model.checked_reads == 0) fail("no transactional read checked");
endtask

// Suspend and resume with nothing in between that touches the transaction

task automatic test_sus_plain();
  bit [47:0] x;
  bit [47:0] lines[$];
  bit [63:0] values[3];
  bit [63:0] loaded;
  bit [1:0] status;
  int core;
  int events;
  core = 1;
  x = tx_area(2);
  lines.push_back(sus_own_lines);
  lines.push_back(sus_own_lines + 64);
  foreach (values[i]) values[i] = random_word();
  cores[core].switch_ctx(sus_guest_ctx());
  for (int round = 0; round < 3; round++) begin
    skh_lookup item;
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    sus_tx_lookup(core, sus_guest_ctx(), sus_guest_page(round) + 64'h40, SKH_ACC_STORE, item);
    tx_cores[core].store(x + 48'(round * 8), 3, values[round]);
    tx_cores[core].load(x + 64, 3, loaded);
    sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND of a running transaction");
    sus_op(core, TXOP_TEST, TXST_SUSPENDED, 1, "TEST while suspended");
    sus_hyp_work(core, lines, 8, 4, 2);
    cores[core].switch_ctx(sus_guest_ctx());
    sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME with no event");
    sus_op(core, TXOP_TEST, TXST_OK, 1, "TEST after RESUME");
    tx_cores[core].store(x + 48'(round * 8 + 24), 3, ~values[round]);
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_OK, "END after a trap");
    expect_no_abort(core, events, "a trap with no event");
    expect_word(0, x + 48'(round * 8), values[round], "store before the trap");
    expect_word(0, x + 48'(round * 8 + 24), ~values[round], "store after the trap");
  end
  sus_op(core, TXOP_RESUME, TXST_NOT_IN_TX, 0, "RESUME with no transaction");
  sus_op(core, TXOP_SUSPEND, TXST_NOT_IN_TX, 0, "SUSPEND with no transaction");
  min_checks = 10;
  drain_and_compare();
endtask

// 48 marked DTLB entries stay while the hypervisor translates 60 other pages

task automatic test_sus_pin();
  skh_lookup item;
  skh_ctx_t guest;
  skh_ctx_t host;
  bit [1:0] status;
  int core;
  int events;
  int l1_hits;
  int worst;
  core = 5 % CORES;
  guest = sus_guest_ctx();
  host = sus_host_ctx();
  cores[core].switch_ctx(guest);
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  for (int i = 0; i < DTLB_ENTRIES; i++) begin
    sus_tx_lookup(core, guest, sus_guest_page(i) + 64'(i * 8 % 4096), SKH_ACC_LOAD, item);
  end
  sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND with a full DTLB of marked entries");
  cores[core].switch_ctx(host);

  // Twice over 60 pages: no plain refill may take a marked entry, so the
  // second pass misses the L1 as the first did
  l1_hits = 0;
  worst = 0;
  for (int pass = 0; pass < 2; pass++) begin
    for (int i = 0; i < 60; i++) begin
      item = cores[core].lookup(i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1, host,
                                sus_host_page(i) + 64'h20, SKH_ACC_LOAD);
      sd_wait_lookup(item);
      sus_host_lookups++;
      if (pass == 1 && item.latency <= 2) l1_hits++;
      if (pass == 1 && item.latency > worst) worst = item.latency;
    end
  end
  if (l1_hits != 0) begin
    fail($sformatf("%0d of 60 host lookups hit the L1 while every DTLB entry was marked", l1_hits));
  end
  expect_no_abort(core, events, "host lookups while the DTLB is pinned");

  cores[core].switch_ctx(guest);
  sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME after the host's lookups");
  for (int i = 0; i < DTLB_ENTRIES; i++) begin
    item = cores[core].lookup(i % 2 == 0 ? LANE_DTLB1 : LANE_DTLB0, guest,
                              sus_guest_page(i) + 64'(i * 8 % 4096), SKH_ACC_LOAD);
    item.tx = 1'b1;
    item.max_latency = 2;
    sd_wait_lookup(item);
  end
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, "END after the marked translations were used again");
  expect_no_abort(core, events, "the pinned transaction");
  $display("pin: host lookups of the second pass took up to %0d cycles", worst);
  min_checks = 2 * DTLB_ENTRIES + 120;
endtask

// A shootdown of a marked translation while suspended, beside one of the
// hypervisor's own context

task automatic test_sus_shootdown();
  skh_lookup item;
  skh_ctx_t guest;
  skh_sd_cmd command;
  bit [47:0] x;
  bit [47:0] none[$];
  bit [1:0] status;
  int core;
  int events;
  core = 2;
  guest = sus_guest_ctx();
  x = tx_area(1);
  for (int round = 0; round < 2; round++) begin
    cores[core].switch_ctx(guest);
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    for (int i = 0; i < 4; i++) sus_tx_lookup(core, guest, sus_guest_page(8 + i) + 64'h10, SKH_ACC_LOAD, item);
    tx_cores[core].store(x, 3, random_word());
    sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND with marked translations");
    sus_hyp_work(core, none, 6, 0, 0);

    // The host's own context first, then the guest's marked page
    sd_wait(sd_post(core, SDT_ASID, 1'b0, 14'h0, sus_host_space.asid, 64'h0, null, "host ASID"));
    sd_wait(sd_post(core, SDT_ADDR, 1'b0, 14'h0, 16'h0, sus_host_page(3), null, "host page"));
    sus_host_shootdowns += 2;
    wait_cycles(20);
    expect_no_abort(core, events, "shootdowns of the host's own context");
    if (round == 0) begin
      command = sd_post(core, SDT_ADDR_ASID, 1'b1, SUS_VMID, sus_vs_space.asid,
                        sus_guest_page(9), null, "marked guest page");
      sd_wait(command);
      sus_guest_shootdowns++;
      tx_cores[core].settle();
      expect_abort(core, events, ABR_SHOOTDOWN, "shootdown of a marked translation while suspended");
      if (tx_cores[core].abort_events != events) begin
        if (tx_cores[core].last_abort_cycle > command.ack_cycle) begin
          fail($sformatf("abort event in cycle %0d, after the shootdown's acknowledge in cycle %0d",
                         tx_cores[core].last_abort_cycle, command.ack_cycle));
        end
      end
    end
    cores[core].switch_ctx(guest);
    if (round == 0) begin
      sus_op(core, TXOP_RESUME, TXST_ABORTED, 0, "RESUME after the shootdown abort");
      sus_op(core, TXOP_TEST, TXST_OK, 0, "TEST after the aborted RESUME");
      expect_word(1, x, tx_model.gold_word(x), "store of the aborted transaction");
    end else begin
      sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME after host shootdowns only");
      tx_cores[core].end_tx(status);
      expect_status(core, status, TXST_OK, "END after host shootdowns only");
      expect_no_abort(core, events, "host shootdowns while suspended");
    end
  end
  drain_and_compare();
endtask

// Conflicts while suspended: the hypervisor's plain store to a read-set line,
// and another core's ReadUnique of a write-set line

task automatic test_sus_conflict();
  bit [47:0] x;
  bit [47:0] none[$];
  bit [63:0] value;
  bit [63:0] old;
  int events;
  x = tx_area(1);
  cores[0].switch_ctx(sus_guest_ctx());
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].load(x, 3, value);
  sus_op(0, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND after a load");
  sus_hyp_work(0, none, 2, 0, 0);
  tx_cores[0].plain_store(x, 64'h4859_0000_0000_0001);
  tx_cores[0].settle();
  expect_abort(0, events, ABR_CONFLICT, "the hypervisor's store to a read-set line");
  cores[0].switch_ctx(sus_guest_ctx());
  sus_op(0, TXOP_RESUME, TXST_ABORTED, 0, "RESUME after the conflict");
  sus_op(0, TXOP_RESUME, TXST_NOT_IN_TX, 0, "second RESUME");
  expect_word(2, x, 64'h4859_0000_0000_0001, "the hypervisor's store");

  x = tx_area(1);
  old = tx_model.gold_word(x);
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].store(x, 3, 64'h7a7a);
  wait_cycles(home.latency + 80);
  sus_op(0, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND after a store");
  cores[0].switch_ctx(sus_host_ctx());
  tx_cores[1].plain_store(x + 8, 64'h0b0b);
  tx_cores[0].settle();
  expect_abort(0, events, ABR_CONFLICT, "another core's ReadUnique of a write-set line");
  cores[0].switch_ctx(sus_guest_ctx());
  sus_op(0, TXOP_RESUME, TXST_ABORTED, 0, "RESUME after the conflict");
  expect_word(2, x, old, "store of the aborted transaction");
  expect_word(2, x + 8, 64'h0b0b, "the other core's store");
  drain_and_compare();
endtask

// The token holder suspends: the next grant goes to another core, and the
// suspended transaction commits later without the token

task automatic test_sus_token();
  int first;
  int second;
  int holder;
  int waiter;
  int finished;
  bit [47:0] base;
  bit [47:0] other;
  bit [47:0] none[$];
  bit [63:0] value;
  bit [31:0] token_status;
  longint unsigned suspend_cycle;
  bit [1:0] status;
  int events;
  first  = 0;
  second = CORES - 1;
  base   = tx_area(1);
  other  = tx_area(1);
  cores[first].switch_ctx(sus_guest_ctx(0));
  cores[second].switch_ctx(sus_guest_ctx(1));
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
  if (!tx_cores[holder].holder) fail($sformatf("core %0d began without the token", holder));

  events = tx_cores[holder].abort_events;
  tx_cores[holder].load(base, 3, value);
  tx_cores[holder].store(base + 8, 3, value + 1);
  sus_op(holder, TXOP_SUSPEND, TXST_OK, 1, "the holder's SUSPEND");
  suspend_cycle = tx_cores[holder].op_accept_cycle;
  while (finished < 2) begin
    @(posedge clk);
    if (cycle > suspend_cycle + TOKEN_GRANT_SLACK) begin
      fail($sformatf("core %0d's BEGIN not taken %0d cycles after the holder's SUSPEND", waiter,
                     TOKEN_GRANT_SLACK));
      break;
    end
  end
  if (!tx_cores[waiter].holder) fail($sformatf("core %0d was not granted the token", waiter));
  void'(tx_cores[waiter].post(1'b1, other, 3, 64'h00c0_ffee));
  tx_cores[waiter].end_tx(status);
  expect_status(waiter, status, TXST_OK, "second holder's END");
  reg_read(reg_offset("TOKEN_STATUS"), token_status, "token status");
  if (skh_regs_token_holder(token_status) != waiter) begin
    fail($sformatf("TOKEN_STATUS names core %0d as granted last, the test wants %0d",
                   skh_regs_token_holder(token_status), waiter));
  end

  sus_hyp_work(holder, none, 4, 0, 1);
  cores[holder].switch_ctx(sus_guest_ctx(holder == first ? 0 : 1));
  sus_op(holder, TXOP_RESUME, TXST_OK, 1, "the former holder's RESUME");
  reg_read(reg_offset("TOKEN_STATUS"), token_status, "token status");
  if (skh_regs_token_held(token_status) != 0) begin
    fail("a core holds the token after the former holder resumed");
  end
  tx_cores[holder].store(base + 16, 3, 64'h5e5e);
  tx_cores[holder].end_tx(status);
  expect_status(holder, status, TXST_OK, "END of the resumed former holder");
  expect_no_abort(holder, events, "the resumed former holder");
  expect_word(waiter, base + 8, value + 1, "store of the former holder");
  expect_plain_transaction(holder, "after its resumed transaction committed");
  drain_and_compare();
endtask

// RESUME in another context aborts with the suspend-rule reason. A vCPU
// switch within one VM keeps V and VMID, so the hypervisor aborts first.

task automatic test_sus_context();
  bit [47:0] x;
  bit [47:0] none[$];
  bit [63:0] old;
  int core;
  int events;
  core = 6 % CORES;
  x = tx_area(1);
  old = tx_model.gold_word(x);
  for (int round = 0; round < 2; round++) begin
    string where;
    where = round == 0 ? "another VMID" : "the host's context";
    cores[core].switch_ctx(sus_guest_ctx(0));
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(x, 3, random_word());
    sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND in the guest's context");
    sus_hyp_work(core, none, 3, 0, 1);
    cores[core].switch_ctx(round == 0 ? sus_guest_ctx(1) : sus_host_ctx());
    sus_op(core, TXOP_RESUME, TXST_NOT_IN_TX, 0, {"RESUME in ", where});
    tx_cores[core].settle();
    expect_abort(core, events, ABR_SUSPEND, {"RESUME in ", where});
    cores[core].switch_ctx(sus_guest_ctx(0));
    sus_op(core, TXOP_RESUME, TXST_NOT_IN_TX, 0, "RESUME in the guest's context afterwards");
    expect_no_abort(core, events + 1, "RESUME after the suspend-rule abort");
    expect_word((core + 1) % CORES, x, old, "store of the transaction resumed elsewhere");
  end

  // ABORT, then the other vCPU's RESUME finds nothing
  cores[core].switch_ctx(sus_guest_ctx(0));
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  tx_cores[core].store(x, 3, random_word());
  sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND of the first vCPU");
  sus_hyp_work(core, none, 2, 0, 0);
  sus_op(core, TXOP_ABORT, TXST_OK, 0, "ABORT of a suspended transaction", 8'h45);
  expect_abort(core, events, ABR_EXPLICIT, "ABORT of a suspended transaction");
  if (tx_cores[core].last_code != 8'h45) begin
    fail($sformatf("ABORT of a suspended transaction reported code %h", tx_cores[core].last_code));
  end
  cores[core].switch_ctx(sus_vcpu_ctx());
  sus_op(core, TXOP_RESUME, TXST_NOT_IN_TX, 0, "RESUME of the second vCPU");
  cores[core].switch_ctx(sus_guest_ctx(0));
  sus_op(core, TXOP_RESUME, TXST_NOT_IN_TX, 0, "RESUME of the first vCPU after the ABORT");
  expect_no_abort(core, events + 1, "RESUMEs after the ABORT");
  expect_word((core + 1) % CORES, x, old, "store of the aborted transaction");

  // Without the ABORT the second vCPU's RESUME takes the transaction on
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  tx_cores[core].store(x, 3, random_word());
  sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND of the first vCPU");
  cores[core].switch_ctx(sus_vcpu_ctx());
  sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME of the second vCPU of the same VM");
  sus_op(core, TXOP_ABORT, TXST_OK, 0, "ABORT of the taken-over transaction", 8'h46);
  expect_abort(core, events, ABR_EXPLICIT, "ABORT of the taken-over transaction");
  drain_and_compare();
endtask

// A store taken in the SUSPEND cycle belongs to the running transaction

task automatic test_sus_store_edge();
  bit [47:0] x;
  bit [47:0] none[$];
  bit [63:0] value;
  bit [1:0] status;
  bit [2:0] depth;
  int core;
  int events;
  int together;
  core = 3;
  tx_cores[core].gap_percent = 0;
  cores[core].switch_ctx(sus_guest_ctx());
  together = 0;
  for (int round = 0; round < 2; round++) begin
    skh_tx_access access;
    skh_tx_access late;
    x = tx_area(1);
    value = random_word();
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].load(x + 32, 3, value);
    @(posedge clk);
    access = tx_cores[core].post(1'b1, x, 3, value, 0);
    tx_cores[core].txop(TXOP_SUSPEND, 8'h00, status, depth);
    tx_cores[core].access_wait(access);
    if (access.accept_cycle != tx_cores[core].op_accept_cycle) begin
      $display("store and SUSPEND presented together were taken in cycles %0d and %0d",
               access.accept_cycle, tx_cores[core].op_accept_cycle);
      tx_cores[core].settle();
      cores[core].switch_ctx(sus_guest_ctx());
      tx_cores[core].txop(TXOP_RESUME, 8'h00, status, depth);
      continue;
    end
    together++;
    if (status != TXST_OK || depth != 1) begin
      fail($sformatf("SUSPEND beside a store answered %0d depth %0d", status, depth));
    end
    if (access.status != TXR_STORED) begin
      fail($sformatf("store in the SUSPEND cycle answered %0d, not STORED", access.status));
    end

    // The load after it is refused, as in the specification's example
    if (round == 1) begin
      late = tx_cores[core].post(1'b0, x, 3);
      tx_cores[core].access_wait(late);
      if (late.status != TXR_ABORTED) fail("load after SUSPEND not answered ABORTED");
      tx_cores[core].settle();
      expect_abort(core, events, ABR_SUSPEND, "load in the cycle after SUSPEND");
      sus_op(core, TXOP_RESUME, TXST_ABORTED, 0, "RESUME after the refused load");
      expect_word(0, x, tx_model.gold_word(x), "store of the refused transaction");
      continue;
    end
    sus_hyp_work(core, none, 3, 0, 1);
    cores[core].switch_ctx(sus_guest_ctx());
    sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME after the store in the SUSPEND cycle");
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_OK, "END of the store in the SUSPEND cycle");
    expect_no_abort(core, events, "store in the SUSPEND cycle");
    expect_word(0, x, value, "store taken in the SUSPEND cycle");
  end
  if (together == 0) fail("no store was taken in the SUSPEND cycle");
  drain_and_compare();
endtask

// A conflict swept over the SUSPEND cycle, then the hypervisor's own
// transaction while the flag is set

task automatic test_sus_abort_edge();
  bit [47:0] x;
  bit [47:0] y;
  bit [63:0] value;
  bit [1:0] status;
  bit [2:0] depth;
  int outcome[3];
  int events;
  int delay;
  longint unsigned start;
  cores[0].switch_ctx(sus_guest_ctx());
  foreach (outcome[i]) outcome[i] = 0;

  // The token is off, because a holder's RETRY would hold the store back
  // until SUSPEND releases the token
  set_token_threshold(0);

  // The store's abort comes a fixed delay after the store starts, measured
  // first, so the sweep can put it on either side of SUSPEND
  x = tx_area(1);
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].load(x, 3, value);
  start = cycle;
  tx_cores[1].plain_store(x, random_word());
  tx_cores[0].settle();
  expect_abort(0, events, ABR_CONFLICT, "store that sets the sweep's delay");
  delay = int'(tx_cores[0].last_abort_cycle - start);
  $display("abort edge: the abort comes %0d cycles after the store starts", delay);

  for (int offset = 0; offset < 32; offset++) begin
    x = tx_area(1);
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    tx_cores[0].load(x, 3, value);
    fork
      begin
        wait_cycles(offset);
        tx_cores[1].plain_store(x, random_word());
      end
      begin
        wait_cycles(delay + 16);
        tx_cores[0].txop(TXOP_SUSPEND, 8'h00, status, depth, 1'b0);
      end
    join
    tx_cores[0].settle();
    expect_abort(0, events, ABR_CONFLICT, $sformatf("store at offset %0d beside SUSPEND", offset));

    // Not in a transaction: the abort came first. ABORTED: it met SUSPEND.
    // OK: it came after. The flag is set in the last two cases only.
    case (status)
      TXST_NOT_IN_TX: outcome[0]++;
      TXST_ABORTED: outcome[1]++;
      default: outcome[2]++;
    endcase
    if (status == TXST_ABORTED && depth != 0) begin
      fail($sformatf("SUSPEND that met the abort answered depth %0d", depth));
    end
    sus_op(0, TXOP_RESUME, status == TXST_NOT_IN_TX ? TXST_NOT_IN_TX : TXST_ABORTED, 0,
           $sformatf("RESUME after a conflict at offset %0d", offset));
  end
  $display("abort edge: abort before SUSPEND %0d, in its cycle %0d, after it %0d", outcome[0],
           outcome[1], outcome[2]);
  if (outcome[1] == 0) fail("no conflict met SUSPEND in its cycle");
  if (outcome[0] == 0 || outcome[2] == 0) fail("the sweep did not reach both sides of SUSPEND");

  // The hypervisor's transaction begins and commits while the flag is set
  x = tx_area(1);
  y = tx_area(1);
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].load(x, 3, value);
  sus_op(0, TXOP_SUSPEND, TXST_OK, 1, "guest's SUSPEND");
  cores[0].switch_ctx(sus_host_ctx());
  tx_cores[0].plain_store(x, 64'h4859_5053);
  tx_cores[0].settle();
  expect_abort(0, events, ABR_CONFLICT, "the hypervisor's store to the guest's read set");
  sus_op(0, TXOP_BEGIN, TXST_OK, 1, "the hypervisor's BEGIN with the flag set");
  tx_cores[0].store(y, 3, 64'h4859_0001);
  sus_op(0, TXOP_END, TXST_OK, 0, "the hypervisor's END with the flag set");
  expect_no_abort(0, events + 1, "the hypervisor's transaction");
  expect_word(1, y, 64'h4859_0001, "the hypervisor's committed store");
  cores[0].switch_ctx(sus_guest_ctx());
  sus_op(0, TXOP_RESUME, TXST_ABORTED, 0, "guest's RESUME after the hypervisor's transaction");
  sus_op(0, TXOP_RESUME, TXST_NOT_IN_TX, 0, "second RESUME");
  drain_and_compare();
endtask

// A transactional walk in flight at SUSPEND fills a marked deferred entry,
// which the guest's store uses after RESUME

task automatic test_sus_walk();
  skh_space space;
  skh_lookup item;
  skh_ctx_t guest;
  bit [47:0] none[$];
  bit [63:0] va;
  bit [43:0] ppn;
  bit [47:0] pte;
  bit [63:0] start;
  bit [1:0] status;
  longint unsigned end_cycle;
  longint unsigned suspend_cycle;
  int core;
  int events;
  int reads;
  adtx_setup();
  core = 4 % CORES;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_6100_0000;
  ppn = data_ppn(12);
  space.map(va, ppn, 12, PF_RWX_CLEAN);
  sus_vm[0].identity(48'(ppn) << 12, 48'h1000);
  pte = space.pte_addr(va, 0);
  adtx_watch(pte);
  start = mem.read64(pte);
  guest = sus_vm[0].ctx(space);
  guest.adue = 1'b1;
  guest.hadue = 1'b1;
  cores[core].switch_ctx(guest);

  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  tx_model.ad_lookup(core, pte, cycle, 1'b1);
  item = adtx_post(core, guest, va + 64'h18, SKH_ACC_STORE, 1'b1, "store walk at SUSPEND");
  while (item.accept_cycle == 0 && !item.answered) @(posedge clk);
  sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND with a walk in flight");
  suspend_cycle = tx_cores[core].op_accept_cycle;
  sd_wait_lookup(item);
  if (item.accept_cycle + longint'(item.latency) <= suspend_cycle) begin
    fail($sformatf("the walk was answered in cycle %0d, before SUSPEND in cycle %0d",
                   item.accept_cycle + longint'(item.latency), suspend_cycle));
  end
  if (item.aborted || item.fault != FLT_NONE) begin
    fail($sformatf("lookup taken before SUSPEND answered %s%s", skh_fault_name(item.fault),
                   item.aborted ? " and aborted" : ""));
  end
  sus_hyp_work(core, none, 6, 0, 1);
  adtx_expect_unchanged(pte, "while suspended");

  cores[core].switch_ctx(guest);
  sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME after the walk");
  reads = adtx_reads[pte[47:6]];
  tx_model.ad_lookup(core, pte, cycle, 1'b1);
  item = adtx_post(core, guest, va + 64'h20, SKH_ACC_STORE, 1'b1, "store after RESUME");
  item.max_latency = 2;
  sd_wait_lookup(item);
  if (adtx_reads[pte[47:6]] != reads) fail("the store after RESUME walked again");
  if (item.aborted || item.fault != FLT_NONE) fail("the store after RESUME did not get its translation");
  tx_cores[core].store(item.paddr, 3, 64'h5157_0004);
  tx_cores[core].end_tx(status);
  end_cycle = tx_cores[core].op_accept_cycle;
  expect_status(core, status, TXST_OK, "END with the deferred update");
  expect_no_abort(core, events, "the transaction with the deferred update");
  adtx_wait_pte(pte, start | 64'(PF_A | PF_D), "deferred update of the walk at SUSPEND");
  adtx_expect_deferred(core, pte, start | 64'(PF_A | PF_D), end_cycle, "walk at SUSPEND");
  adtx_finish();
  min_checks = 2;
  drain_and_compare();
endtask

// CTRL.GPF_SUSPEND: a guest-page fault answered without an abort, the
// hypervisor raises the G-stage W with no fence, and the retried store walks

task automatic test_sus_gpf();
  int ctrl;
  int core;
  core = 7 % CORES;
  ctrl = skh_regs_ctrl();
  if (ctrl < 0) begin
    fail("the register header has no CTRL");
    return;
  end
  adtx_setup();
  for (int round = 0; round < 2; round++) begin
    skh_space space;
    skh_lookup item;
    skh_ctx_t guest;
    bit [47:0] none[$];
    bit [47:0] x;
    bit [63:0] va;
    bit [63:0] gpa;
    bit [47:0] g_leaf;
    bit [1:0] status;
    int events;
    int reads;
    space = new_space(ATP_SV39);
    va = 64'h0000_0000_6200_0000 + 64'(round) * 64'h10_0000;
    gpa = guest_gpa(12);
    space.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
    sus_vm[0].map(gpa, data_ppn(12), 12, PF_V | PF_R | PF_X | PF_A | PF_D | PF_U);
    g_leaf = adtx_gstage_leaf(sus_vm[0], gpa);
    if (g_leaf == '0) begin
      fail("no G-stage leaf for the faulting page");
      return;
    end
    adtx_watch(g_leaf);
    guest = sus_vm[0].ctx(space);
    x = tx_area(1);
    reg_write(12'(ctrl), round == 0 ? skh_regs_ctrl_gpf_suspend() : 32'h0, "CTRL");
    tx_model.gpf_suspend = round == 0;
    cores[core].switch_ctx(guest);

    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(x, 3, 64'h6770_0001);
    item = cores[core].lookup(LANE_DTLB0, guest, va + 64'h30, SKH_ACC_STORE);
    item.tx = 1'b1;
    item.want_fault = int'(FLT_GUEST_PAGE);
    sd_wait_lookup(item);
    if (item.aborted || item.fault != FLT_GUEST_PAGE) begin
      fail($sformatf("store to a G-stage page without W answered %s%s", skh_fault_name(item.fault),
                     item.aborted ? " and aborted" : ""));
    end
    if (round == 1) begin
      tx_cores[core].settle();
      expect_abort(core, events, ABR_FAULT, "guest-page fault with GPF_SUSPEND clear");
      tx_cores[core].end_tx(status);
      expect_status(core, status, TXST_NOT_IN_TX, "END after the fault abort");
      continue;
    end
    wait_cycles(20);
    expect_no_abort(core, events, "guest-page fault with GPF_SUSPEND set");
    sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND for the guest-page fault");
    sus_hyp_work(core, none, 4, 0, 0);
    ref_model.raise_pte(g_leaf, mem.read64(g_leaf) | 64'(PF_W), cycle);
    reads = adtx_reads[g_leaf[47:6]];
    cores[core].switch_ctx(guest);
    sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME after W was raised");
    item = cores[core].lookup(LANE_DTLB1, guest, va + 64'h30, SKH_ACC_STORE);
    item.tx = 1'b1;
    item.want_fault = int'(FLT_NONE);
    sd_wait_lookup(item);
    if (item.aborted || item.fault != FLT_NONE) begin
      fail($sformatf("retried store answered %s%s", skh_fault_name(item.fault),
                     item.aborted ? " and aborted" : ""));
    end
    if (adtx_reads[g_leaf[47:6]] == reads) fail("the retried store did not walk");
    tx_cores[core].store(item.paddr, 3, 64'h6770_0002);
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_OK, "END of the retried store");
    expect_no_abort(core, events, "the retried store");
    expect_word(0, item.paddr, 64'h6770_0002, "retried store");
    expect_word(0, x, 64'h6770_0001, "store before the fault");
  end
  reg_write(12'(ctrl), 32'h0, "CTRL");
  tx_model.gpf_suspend = 1'b0;
  adtx_finish();
  min_checks = 3;
  drain_and_compare();
endtask

// CTRL.GPF_SUSPEND with every DTLB entry marked. The guest-page fault of a
// VS-stage D update takes no entry, so it never meets the full DTLB.

localparam bit [63:0] SUS_FULL_VA = 64'h0000_0000_6400_0000;

task automatic sus_full_store(int core, skh_ctx_t guest, bit [63:0] va, bit [47:0] pte,
                              string what, output skh_lookup item);
  item = cores[core].lookup(LANE_DTLB0, guest, va, SKH_ACC_STORE);
  item.tx = 1'b1;
  item.label = what;
  item.want_fault = int'(FLT_GUEST_PAGE);
  sd_wait_lookup(item);
  if (item.aborted || item.fault != FLT_GUEST_PAGE || item.gpa != 50'(pte)) begin
    fail($sformatf("%s answered %s%s at gpa %h, the test wants a guest-page fault at the VS leaf %h",
                   what, skh_fault_name(item.fault), item.aborted ? " and aborted" : "", item.gpa,
                   pte));
  end
endtask

task automatic test_sus_gpf_full();
  int ctrl;
  int core;
  int other;
  core = 1;
  other = (core + 1) % CORES;
  ctrl = skh_regs_ctrl();
  if (ctrl < 0) begin
    fail("the register header has no CTRL");
    return;
  end
  adtx_setup();

  // Round 0 with GPF_SUSPEND set, round 1 with it clear
  for (int round = 0; round < 2; round++) begin
    skh_guest guest;
    skh_space space;
    skh_ctx_t guest_ctx;
    skh_lookup item;
    bit [63:0] va[DTLB_ENTRIES + 1];
    bit [43:0] ppn[DTLB_ENTRIES + 1];
    bit [47:0] leaf[DTLB_ENTRIES + 1];
    bit [47:0] table_leaf;
    bit [63:0] table_start;
    bit [63:0] marked_start;
    bit [63:0] raised;
    bit [47:0] none[$];
    bit [47:0] x;
    bit [47:0] store_pa;
    bit [63:0] old;
    bit [1:0] status;
    int marked;
    int beyond;
    int events;
    int reads;
    longint unsigned end_cycle;

    // The store pages are the last marked page and one page beyond the DTLB
    marked = DTLB_ENTRIES - 1;
    beyond = DTLB_ENTRIES;
    guest = new_guest(ATP_SV39, 14'h163 + 14'(round));
    space = new_space(ATP_SV39);
    guest_ctx = with_adue(guest.ctx(space), 1'b1, 1'b1);
    for (int i = 0; i <= DTLB_ENTRIES; i++) begin
      bit [63:0] gpa;
      va[i] = SUS_FULL_VA + 64'(i) * 64'h1000;
      gpa = guest_gpa(12);
      ppn[i] = data_ppn(12);
      guest.map(gpa, ppn[i], 12, PF_RWXAD | PF_U);
      space.map(va[i], 44'(gpa >> 12), 12, i >= marked ? PF_V | PF_R | PF_W | PF_A : PF_RWAD);
      leaf[i] = space.leaf_addr(va[i]);
      if (leaf[i][47:12] != leaf[0][47:12]) begin
        fail($sformatf("VS leaf %h of page %0d is not in the table page of %h", leaf[i], i, leaf[0]));
        return;
      end
    end

    // The VS leaf table is readable by the G-stage but not writable, D clear
    table_leaf = admerge_gstage_leaf(guest, {leaf[0][47:12], 12'h000}, PF_V | PF_R | PF_U | PF_A);
    adtx_watch(table_leaf);
    adtx_watch(leaf[marked]);
    adtx_watch(leaf[beyond]);
    table_start = mem.read64(table_leaf);
    marked_start = mem.read64(leaf[marked]);
    x = tx_area(1);
    old = tx_model.gold_word(x);
    reg_write(12'(ctrl), round == 0 ? skh_regs_ctrl_gpf_suspend() : 32'h0, "CTRL");
    tx_model.gpf_suspend = round == 0;
    cores[core].switch_ctx(guest_ctx);

    // Every DTLB entry marked by a load
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(x, 3, 64'h6766_0000 + 64'(round));
    for (int i = 0; i < DTLB_ENTRIES; i++) begin
      sus_tx_lookup(core, guest_ctx, va[i] + 64'(i * 8 % 4096), SKH_ACC_LOAD, item);
      if (item.aborted || item.fault != FLT_NONE) begin
        fail($sformatf("load of page %0d answered %s%s", i, skh_fault_name(item.fault),
                       item.aborted ? " and aborted" : ""));
      end
    end
    expect_no_abort(core, events, "a full DTLB of marked entries");

    sus_full_store(core, guest_ctx, va[beyond] + 64'h40, leaf[beyond],
                   "store to a page beyond the full DTLB", item);

    // Reason 9, never the TLB-capacity reason 6
    if (round == 1) begin
      tx_cores[core].settle();
      expect_abort(core, events, ABR_FAULT, "guest-page fault with GPF_SUSPEND clear and a full DTLB");
      tx_cores[core].end_tx(status);
      expect_status(core, status, TXST_NOT_IN_TX, "END after the fault abort");
      wait_cycles(100);
      adtx_expect_unchanged(leaf[beyond], "VS leaf of the aborted store");
      adtx_expect_unchanged(table_leaf, "G-stage leaf of the table page after the abort");
      expect_word(other, x, old, "store of the aborted transaction");
      continue;
    end

    wait_cycles(20);
    expect_no_abort(core, events, "guest-page fault beyond a full DTLB with GPF_SUSPEND set");
    sus_full_store(core, guest_ctx, va[marked] + 64'h48, leaf[marked],
                   "store to a marked page with D clear", item);
    wait_cycles(20);
    expect_no_abort(core, events, "guest-page fault of a marked page with GPF_SUSPEND set");

    // The trap: W raised in the G-stage leaf with no shootdown
    sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND for the guest-page fault");
    sus_hyp_work(core, none, 4, 0, 0);
    adtx_expect_unchanged(leaf[marked], "VS leaf of the faulting store");
    adtx_expect_unchanged(table_leaf, "G-stage leaf of the table page before W is raised");
    raised = mem.read64(table_leaf) | 64'(PF_W);
    ref_model.raise_pte(table_leaf, raised, cycle);
    wait_cycles(4);
    reads = adtx_reads[table_leaf[47:6]];
    cores[core].switch_ctx(guest_ctx);
    sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME after W was raised");

    // The retried store walks again, and its refill finds every entry marked
    tx_model.ad_lookup(core, table_leaf, cycle, 1'b1);
    tx_model.ad_lookup(core, leaf[marked], cycle, 1'b1);
    item = cores[core].lookup(LANE_DTLB1, guest_ctx, va[marked] + 64'h48, SKH_ACC_STORE);
    item.tx = 1'b1;
    item.label = "retried store in the full DTLB";
    sd_wait_lookup(item);
    if (item.fault != FLT_NONE) begin
      fail($sformatf("retried store in the full DTLB answered %s", skh_fault_name(item.fault)));
    end
    tx_cores[core].settle();
    expect_abort(core, events, ABR_TLB_CAP, "retried store with every DTLB entry marked");
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_NOT_IN_TX, "END after the TLB-capacity abort");
    wait_cycles(100);
    adtx_expect_unchanged(leaf[marked], "VS leaf after the TLB-capacity abort");
    if (mem.read64(table_leaf) != raised) begin
      fail($sformatf("G-stage leaf of the table page holds %h after the abort, the test wants %h",
                     mem.read64(table_leaf), raised));
    end
    expect_word(other, x, old, "store of the transaction that met the full DTLB");

    // The guest runs the transaction again with 47 pages marked before the
    // store, so the store's deferred refill takes the 48th entry
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].store(x, 3, 64'h6766_0001);
    for (int i = 0; i < marked; i++) begin
      sus_tx_lookup(core, guest_ctx, va[i] + 64'(i * 8 % 4096), SKH_ACC_LOAD, item);
    end
    tx_model.ad_lookup(core, table_leaf, cycle, 1'b1);
    tx_model.ad_lookup(core, leaf[marked], cycle, 1'b1);
    item = cores[core].lookup(LANE_DTLB0, guest_ctx, va[marked] + 64'h48, SKH_ACC_STORE);
    item.tx = 1'b1;
    item.label = "store of the transaction run again";
    item.want_fault = int'(FLT_NONE);
    sd_wait_lookup(item);
    store_pa = page_pa(ppn[marked], 12, va[marked] + 64'h48);
    if (item.aborted || item.fault != FLT_NONE || item.paddr != store_pa) begin
      fail($sformatf("store of the transaction run again answered %s%s pa %h, the test wants pa %h",
                     skh_fault_name(item.fault), item.aborted ? " and aborted" : "", item.paddr,
                     store_pa));
    end
    if (adtx_reads[table_leaf[47:6]] == reads) fail("no store walked after W was raised");
    tx_cores[core].store(store_pa, 3, 64'h6766_0002);

    // Every marked translation hits the L1
    for (int i = 0; i < DTLB_ENTRIES; i++) begin
      item = cores[core].lookup(i % 2 == 0 ? LANE_DTLB1 : LANE_DTLB0, guest_ctx,
                                va[i] + 64'(i * 8 % 4096), i == marked ? SKH_ACC_STORE : SKH_ACC_LOAD);
      item.tx = 1'b1;
      item.max_latency = 2;
      sd_wait_lookup(item);
      if (item.aborted || item.fault != FLT_NONE) begin
        fail($sformatf("marked page %0d answered %s%s", i, skh_fault_name(item.fault),
                       item.aborted ? " and aborted" : ""));
      end
    end

    if (mem.read64(table_leaf) != raised) begin
      fail($sformatf("G-stage leaf of the table page holds %h before END, the test wants %h",
                     mem.read64(table_leaf), raised));
    end
    tx_cores[core].end_tx(status);
    end_cycle = tx_cores[core].op_accept_cycle;
    expect_status(core, status, TXST_OK, "END of the transaction run again");
    expect_no_abort(core, events, "the transaction run again");
    adtx_wait_pte(leaf[marked], marked_start | 64'(PF_D), "D of the VS leaf");
    adtx_expect_deferred(core, leaf[marked], marked_start | 64'(PF_D), end_cycle,
                         "VS leaf of the store");
    adtx_wait_pte(table_leaf, raised | 64'(PF_D), "D of the table page's G-stage leaf");
    if (adtx_changes[table_leaf[47:3]] != 2) begin
      fail($sformatf("G-stage leaf of the table page changed %0d times, wanted the raise of W and then D",
                     adtx_changes[table_leaf[47:3]]));
    end
    if (adtx_cas_seen[table_leaf[47:3]] != 0) fail("CAS of the table page's G-stage leaf");
    adtx_expect_unchanged(leaf[beyond], "VS leaf of the store beyond the DTLB");
    expect_word(other, x, 64'h6766_0001, "store of the transaction run again");
    expect_word(other, store_pa, 64'h6766_0002, "store to the page that faulted");
  end
  reg_write(12'(ctrl), 32'h0, "CTRL");
  tx_model.gpf_suspend = 1'b0;
  adtx_finish();
  min_checks = 4 * DTLB_ENTRIES + 4;
  drain_and_compare();
endtask

// Transactional lookups and accesses while suspended are refused

task automatic test_sus_refuse();
  bit [47:0] x;
  bit [63:0] old;
  int core;
  core = 2;

  // DTLB miss, store then DTLB lookup, ITLB miss, DTLB hit
  for (int round = 0; round < 4; round++) begin
    skh_lookup item;
    skh_tx_access access;
    int events;
    x = tx_area(1);
    old = tx_model.gold_word(x);
    cores[core].switch_ctx(sus_guest_ctx());
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    sus_tx_lookup(core, sus_guest_ctx(), sus_guest_page(20) + 64'h8, SKH_ACC_LOAD, item);
    tx_cores[core].store(x, 3, random_word());
    sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND");
    wait_cycles(2);
    if (round == 1) begin
      access = tx_cores[core].post(1'b1, x + 8, 3, 64'h1);
      tx_cores[core].access_wait(access);
    end
    item = cores[core].lookup(round == 2 ? LANE_ITLB : LANE_DTLB1, sus_guest_ctx(),
                              sus_guest_page(round == 3 ? 20 : 21) + 64'h10,
                              round == 2 ? SKH_ACC_FETCH : SKH_ACC_LOAD);
    item.tx = 1'b1;
    sd_wait_lookup(item);
    if (round != 1) begin
      access = tx_cores[core].post(1'b0, x, 3);
      tx_cores[core].access_wait(access);
    end
    if (!item.aborted || item.paddr != '0 || item.fault != FLT_NONE || item.gpa != '0) begin
      fail($sformatf("transactional lookup while suspended answered aborted %0d pa %h fault %0d",
                     item.aborted, item.paddr, item.fault));
    end
    if (access.status != TXR_ABORTED) begin
      fail($sformatf("transactional %s while suspended answered %0d", access.store ? "store" : "load",
                     access.status));
    end
    tx_cores[core].settle();
    wait_cycles(40);
    expect_abort(core, events, ABR_SUSPEND, "transactional requests while suspended");
    sus_op(core, TXOP_TEST, TXST_OK, 0, "TEST after the suspend-rule abort");
    sus_op(core, TXOP_RESUME, TXST_ABORTED, 0, "RESUME after the suspend-rule abort");
    sus_op(core, TXOP_RESUME, TXST_NOT_IN_TX, 0, "second RESUME");
    expect_no_abort(core, events + 1, "RESUMEs after the suspend-rule abort");
    expect_word(0, x, old, "store of the refused transaction");
  end
  drain_and_compare();
endtask

// SUSPEND at depth 3, the nested ENDs after RESUME

task automatic test_sus_nested();
  bit [47:0] x;
  bit [47:0] none[$];
  bit [TXOP_W-1:0] held[5];
  int core;
  int events;
  core = 3;
  x = tx_area(1);
  held = '{TXOP_TEST, TXOP_BEGIN, TXOP_END, TXOP_SUSPEND, 3'd6};
  cores[core].switch_ctx(sus_guest_ctx());
  events = tx_cores[core].abort_events;
  for (int d = 1; d <= 3; d++) begin
    sus_op(core, TXOP_BEGIN, TXST_OK, 3'(d), "nested BEGIN");
    tx_cores[core].store(x + 48'(d * 8), 3, 64'(d));
  end
  sus_op(core, TXOP_SUSPEND, TXST_OK, 3, "SUSPEND at depth 3");
  foreach (held[i]) sus_op(core, held[i], TXST_SUSPENDED, 3, "operation while suspended at depth 3");
  sus_hyp_work(core, none, 4, 0, 1);
  cores[core].switch_ctx(sus_guest_ctx());
  sus_op(core, TXOP_RESUME, TXST_OK, 3, "RESUME at depth 3");
  sus_op(core, TXOP_TEST, TXST_OK, 3, "TEST after RESUME");
  for (int d = 2; d >= 0; d--) begin
    tx_cores[core].store(x + 48'((d + 4) * 8), 3, 64'(d + 10));
    sus_op(core, TXOP_END, TXST_OK, 3'(d), "nested END after RESUME");
  end
  expect_no_abort(core, events, "SUSPEND at depth 3");
  for (int d = 1; d <= 3; d++) expect_word(0, x + 48'(d * 8), 64'(d), "store before SUSPEND");
  for (int d = 0; d <= 2; d++) expect_word(0, x + 48'((d + 4) * 8), 64'(d + 10), "store after RESUME");
  drain_and_compare();
endtask

// Reset while suspended, with RESUME presented from the first cycle after it

task automatic test_sus_reset();
  bit [47:0] x;
  bit [63:0] old;
  bit [63:0] value;
  bit [1:0] status;
  bit [2:0] depth;
  int core;
  int events;
  core = 1;
  cores[core].switch_ctx(sus_guest_ctx());
  for (int round = 0; round < 2; round++) begin
    x = tx_area(1);
    old = tx_model.gold_word(x);
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    tx_cores[core].load(x + 8, 3, value);
    tx_cores[core].store(x, 3, random_word());
    sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND before the reset");

    // In the second round the flag is set before the reset
    if (round == 1) begin
      cores[core].switch_ctx(sus_host_ctx());
      tx_cores[(core + 1) % CORES].plain_store(x + 8, 64'h0e5e7);
      tx_cores[core].settle();
      expect_abort(core, events, ABR_CONFLICT, "store to the read set before the reset");
      events++;
      cores[core].switch_ctx(sus_guest_ctx());
    end

    fork
      pulse_reset(3);
    join_none
    while (!tx_cores[core].in_reset) @(posedge clk);
    tx_cores[core].txop(TXOP_RESUME, 8'h00, status, depth);
    if (status != TXST_NOT_IN_TX || depth != 0) begin
      fail($sformatf("RESUME right after reset answered %0d depth %0d, the test wants %0d depth 0",
                     status, depth, TXST_NOT_IN_TX));
    end
    if (cycles_since_reset > 12) begin
      fail($sformatf("RESUME after reset taken %0d cycles after rst_n rose", cycles_since_reset));
    end
    expect_no_abort(core, events, "reset while suspended");
    sus_op(core, TXOP_TEST, TXST_OK, 0, "TEST after the reset");
    expect_word(0, x, old, "store of the transaction cut by reset");
  end
  drain_and_compare();
endtask

// The reserved codes 6 and 7, CTRL and COUNT_SUSPEND over APB

task automatic test_sus_reserved();
  bit [47:0] x;
  bit [31:0] value;
  bit [1:0] status;
  int ctrl;
  int base[MAX_CORES];
  int core;
  int events;
  core = 0;
  x = tx_area(1);
  cores[core].switch_ctx(sus_guest_ctx());
  events = tx_cores[core].abort_events;
  sus_op(core, 3'd6, TXST_OK, 0, "reserved code outside a transaction");
  sus_op(core, 3'd7, TXST_OK, 0, "reserved code outside a transaction");
  tx_cores[core].begin_tx();
  tx_cores[core].store(x, 3, 64'h0607);
  sus_op(core, 3'd6, TXST_OK, 1, "reserved code in a transaction");
  sus_op(core, 3'd7, TXST_OK, 1, "reserved code in a transaction");
  sus_op(core, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND");
  sus_op(core, 3'd6, TXST_SUSPENDED, 1, "reserved code while suspended");
  sus_op(core, 3'd7, TXST_SUSPENDED, 1, "reserved code while suspended");
  sus_op(core, TXOP_RESUME, TXST_OK, 1, "RESUME");
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, "END after reserved codes");
  expect_no_abort(core, events, "reserved codes");
  expect_word(1, x, 64'h0607, "store beside reserved codes");

  ctrl = skh_regs_ctrl();
  if (ctrl < 0 || skh_regs_count_suspend(0) < 0) begin
    fail("the register header has no CTRL or COUNT_SUSPEND");
    return;
  end
  reg_read(12'(ctrl), value, "CTRL");
  if (value != 0) fail($sformatf("CTRL reads %h after reset", value));
  reg_write(12'(ctrl), 32'hffff_ffff, "CTRL");
  reg_read(12'(ctrl), value, "CTRL");
  if (value != skh_regs_ctrl_gpf_suspend()) fail($sformatf("CTRL reads %h after writing all ones", value));
  reg_write(12'(ctrl), 32'h0, "CTRL");
  reg_read(12'(ctrl), value, "CTRL");
  if (value != 0) fail($sformatf("CTRL reads %h after writing 0", value));

  // Suspend-rule aborts on cores 0 and 1, one of each kind, counted by core
  for (int c = 0; c < CORES; c++) reg_write(12'(skh_regs_count_suspend(c)), 32'h0, "COUNT_SUSPEND");
  for (int c = 0; c < CORES; c++) base[c] = int'(tx_model.aborts[c][ABR_SUSPEND]);
  for (int c = 0; c < 2; c++) begin
    for (int n = 0; n <= c; n++) begin
      skh_tx_access access;
      cores[c].switch_ctx(sus_guest_ctx());
      tx_cores[c].begin_tx();
      sus_op(c, TXOP_SUSPEND, TXST_OK, 1, "SUSPEND");
      if (n == 0) begin
        access = tx_cores[c].post(1'b0, x, 3);
        tx_cores[c].access_wait(access);
        tx_cores[c].settle();
        sus_op(c, TXOP_RESUME, TXST_ABORTED, 0, "RESUME after a refused load");
      end else begin
        cores[c].switch_ctx(sus_guest_ctx(1));
        sus_op(c, TXOP_RESUME, TXST_NOT_IN_TX, 0, "RESUME in another VMID");
        tx_cores[c].settle();
      end
    end
  end
  wait_cycles(10);
  for (int c = 0; c < CORES; c++) begin
    int want;
    want = int'(tx_model.aborts[c][ABR_SUSPEND]) - base[c];
    reg_read(12'(skh_regs_count_suspend(c)), value, "COUNT_SUSPEND");
    if (value != 32'(want)) begin
      fail($sformatf("COUNT_SUSPEND[%0d] reads %0d, the model counted %0d suspend-rule aborts", c,
                     value, want));
    end
  end
  if (tx_model.aborts[1][ABR_SUSPEND] - base[1] != 2) fail("core 1 did not abort twice by the suspend rule");
  reg_write(12'(skh_regs_count_suspend(1)), 32'h0, "COUNT_SUSPEND");
  reg_read(12'(skh_regs_count_suspend(1)), value, "COUNT_SUSPEND");
  if (value != 0) fail($sformatf("COUNT_SUSPEND[1] reads %0d after a write", value));
  drain_and_compare();
endtask
