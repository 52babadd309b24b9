// Merged walks whose VS-stage A/D update cannot be made, included in tb_top

localparam bit [63:0] ADMERGE_VA = 64'h0000_0000_3260_0000;
localparam int ADMERGE_ROUNDS = 13;
localparam int ADMERGE_BOUND = 20000;

skh_ctx_t admerge_ctx;
bit [47:0] admerge_table_leaf;
bit [63:0] admerge_table_pte;
int unsigned admerge_lookups;
int unsigned admerge_wrong;
int unsigned admerge_tally[string][string];

function automatic bit is_admerge_test(string name);
  return name == "admerge_gw" || name == "admerge_gd" || name == "admerge_ra" ||
      name == "admerge_rx" || name == "admerge_restart";
endfunction

task automatic run_admerge_test(string name);
  bit [7:0] leaf_rwa;
  leaf_rwa = PF_V | PF_R | PF_W | PF_A;
  case (name)
    "admerge_gw":
    admerge_test(PF_V | PF_R | PF_U | PF_A | PF_D, 1'b1, leaf_rwa, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 FLT_NONE);
    "admerge_gd":
    admerge_test(PF_V | PF_R | PF_W | PF_U | PF_A, 1'b0, leaf_rwa, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 FLT_NONE);
    "admerge_ra":
    admerge_test(PF_V | PF_R | PF_U | PF_A, 1'b1, PF_V | PF_R, SKH_ACC_LOAD, FLT_PAGE,
                 FLT_GUEST_PAGE);
    "admerge_rx":
    admerge_test(PF_V | PF_R | PF_U | PF_A, 1'b1, PF_V | PF_X, SKH_ACC_FETCH, FLT_PAGE,
                 FLT_GUEST_PAGE);
    "admerge_restart": begin
      test_admerge_restart();
      return;
    end
    default: fail($sformatf("no merged A/D test named %s", name));
  endcase
  admerge_report(name);
endtask

// The guest maps the page-table pool with 2 MiB leaves, so the region that
// holds the table page is remapped with 4 KiB leaves before that page gets
// its own flags. Every other page of the region keeps full access.
function automatic bit [47:0] admerge_gstage_leaf(skh_guest guest, bit [47:0] table_page,
                                                  bit [7:0] flags);
  bit [47:0] region;
  bit [47:0] leaf;
  int level;
  region = table_page & ~48'h1f_ffff;
  for (int p = 0; p < 512; p++) begin
    bit [47:0] page;
    page = region + 48'(p) * 48'h1000;
    guest.map(64'(page), 44'(page >> 12), 12, page == table_page ? flags : PF_RWXAD | PF_U);
  end
  leaf = pt.leaf_addr(guest.root, guest.levels, 1'b1, 64'(table_page), level);
  if (level != 0 || 8'(mem.read64(leaf)) != flags) begin
    fail($sformatf("table page %h: G-stage leaf %h at level %0d with flags %h, wanted a 4 KiB leaf with %h",
                   table_page, leaf, level, 8'(mem.read64(leaf)), flags));
  end
  return leaf;
endfunction

task automatic admerge_test(bit [7:0] table_flags, bit adue, bit [7:0] leaf_flags,
                            skh_acc_e other, bit [1:0] store_want, bit [1:0] other_want);
  skh_guest guest;
  skh_space vs;
  bit [63:0] va[3*ADMERGE_ROUNDS];
  bit [43:0] ppn[3*ADMERGE_ROUNDS];
  bit [47:0] leaf[3*ADMERGE_ROUNDS];
  string cases[3] = '{"a", "b", "c"};

  for (int i = 0; i < CORES; i++) cores[i].gap_percent = 0;
  guest = new_guest(ATP_SV39, 14'h0d4);
  vs = new_space(ATP_SV39);
  admerge_ctx = with_adue(guest.ctx(vs), adue, 1'b1);

  // Every round gets a fresh VS leaf in one leaf table
  foreach (va[r]) begin
    bit [63:0] gpa;
    va[r] = ADMERGE_VA + 64'(r) * 64'h1000;
    gpa = guest_gpa(12);
    ppn[r] = data_ppn(12);
    guest.map(gpa, ppn[r], 12, PF_RWXAD | PF_U);
    vs.map(va[r], 44'(gpa >> 12), 12, leaf_flags);
    leaf[r] = vs.leaf_addr(va[r]);
    if (leaf[r][47:12] != leaf[0][47:12]) begin
      fail($sformatf("VS leaf %h of round %0d is not in the table page of %h", leaf[r], r, leaf[0]));
    end
  end
  admerge_table_leaf = admerge_gstage_leaf(guest, {leaf[0][47:12], 12'h000}, table_flags);
  admerge_table_pte = mem.read64(admerge_table_leaf);
  $display("admerge: VS leaves from %h, table page G-stage leaf %h holds %h, menvcfg.ADUE %0d",
           leaf[0], admerge_table_leaf, admerge_table_pte, adue);

  // Context in place on both cores before the first lookup
  cores[0].switch_ctx(admerge_ctx);
  cores[1].switch_ctx(admerge_ctx);

  foreach (cases[n]) begin
    for (int k = 0; k < ADMERGE_ROUNDS; k++) begin
      int r;
      r = n * ADMERGE_ROUNDS + k;
      admerge_round(cases[n], k, va[r], ppn[r], leaf[r], other, store_want, other_want);
    end
  end
  min_checks = int'(admerge_lookups);
endtask

function automatic skh_lookup admerge_lookup(int core, skh_acc_e acc, bit [63:0] va,
                                             bit [43:0] ppn, bit [1:0] want, string tag);
  skh_lane_e lane;
  lane = acc == SKH_ACC_FETCH ? LANE_ITLB : acc == SKH_ACC_STORE ? LANE_DTLB0 : LANE_DTLB1;
  if (want == FLT_NONE) return expect_pa(core, lane, admerge_ctx, va, acc, page_pa(ppn, 12, va), tag);
  return expect_fault(core, lane, admerge_ctx, va, acc, want, tag);
endfunction

// Case a puts both lookups on core 0 in one cycle. Case b sends the store
// from core 0 and the other access from core 1 k cycles later, case c the
// other way round.
task automatic admerge_round(string which, int k, bit [63:0] va, bit [43:0] ppn, bit [47:0] leaf,
                             skh_acc_e other, bit [1:0] store_want, bit [1:0] other_want);
  skh_lookup store;
  skh_lookup access;
  skh_lookup first;
  skh_lookup second;
  bit [63:0] leaf_pte;
  int cas_before;
  int second_core;
  int gap;
  int waited;
  string tag;
  string store_answer;
  string other_answer;

  tag = which == "a" ? $sformatf("case a, round %0d", k) : $sformatf("case %s, k = %0d", which, k);
  gap = which == "a" ? 0 : k;
  second_core = which == "a" ? 0 : 1;
  leaf_pte = mem.read64(leaf);
  cas_before = home.cas_log.size();

  // Both lookups queued behind hold
  cores[0].hold = 1'b1;
  cores[second_core].hold = 1'b1;
  if (which == "c") begin
    access = admerge_lookup(0, other, va + 64'h80, ppn, other_want, tag);
    store = admerge_lookup(second_core, SKH_ACC_STORE, va + 64'h40, ppn, store_want, tag);
    first = access;
    second = store;
  end else begin
    store = admerge_lookup(0, SKH_ACC_STORE, va + 64'h40, ppn, store_want, tag);
    access = admerge_lookup(second_core, other, va + 64'h80, ppn, other_want, tag);
    first = store;
    second = access;
  end

  // Released on falling edges, clear of the core models' rising-edge steps
  @(negedge clk);
  cores[0].hold = 1'b0;
  repeat (gap) @(negedge clk);
  cores[second_core].hold = 1'b0;

  waited = 0;
  while (!(store.answered && access.answered) && waited < ADMERGE_BOUND) begin
    @(posedge clk);
    waited++;
  end
  wait_all_idle();
  admerge_lookups += 2;
  if (!first.answered || !second.answered) begin
    fail($sformatf("%s: lookups not answered within %0d cycles", tag, ADMERGE_BOUND));
  end else if (second.accept_cycle != first.accept_cycle + longint'(gap)) begin
    fail($sformatf("%s: lookups accepted at cycles %0d and %0d, the case wants %0d apart", tag,
                   first.accept_cycle, second.accept_cycle, gap));
  end

  store_answer = admerge_judge(store, store_want, page_pa(ppn, 12, va + 64'h40), leaf, tag);
  other_answer = admerge_judge(access, other_want, page_pa(ppn, 12, va + 64'h80), leaf, tag);
  $display("admerge %s: store %s, %s %s", tag, store_answer, admerge_kind(other), other_answer);

  // No update can be made in any of these settings
  if (mem.read64(leaf) != leaf_pte) begin
    fail($sformatf("%s: VS leaf %h changed from %h to %h", tag, leaf, leaf_pte, mem.read64(leaf)));
  end
  if (mem.read64(admerge_table_leaf) != admerge_table_pte) begin
    fail($sformatf("%s: G-stage leaf %h of the table page changed from %h to %h", tag,
                   admerge_table_leaf, admerge_table_pte, mem.read64(admerge_table_leaf)));
  end
  if (home.cas_log.size() != cas_before) begin
    fail($sformatf("%s: %0d CASes sent where no update can be made", tag,
                   home.cas_log.size() - cas_before));
  end
  wait_cycles(20);
endtask

function automatic string admerge_kind(skh_acc_e acc);
  case (acc)
    SKH_ACC_STORE: return "store";
    SKH_ACC_FETCH: return "fetch";
    default: return "load";
  endcase
endfunction

function automatic string admerge_answer_name(bit [1:0] fault);
  case (fault)
    FLT_NONE: return "translated";
    FLT_PAGE: return "page fault";
    FLT_GUEST_PAGE: return "guest-page fault at the PTE";
    default: return "access fault";
  endcase
endfunction

// Names the answer, counts it and fails a wrong one. The scoreboard checks
// the same answer against the translation model as well.
function automatic string admerge_judge(skh_lookup item, bit [1:0] want, bit [47:0] want_pa,
                                        bit [47:0] leaf, string tag);
  string answer;
  string kind;
  if (!item.answered) answer = "no answer";
  else if (item.fault == FLT_NONE && item.paddr != want_pa) answer = "translated to another page";
  else if (item.fault == FLT_GUEST_PAGE && item.gpa != 50'(leaf)) answer = "guest-page fault elsewhere";
  else answer = admerge_answer_name(item.fault);

  kind = admerge_kind(item.acc);
  if (!admerge_tally.exists(kind) || !admerge_tally[kind].exists(answer)) begin
    admerge_tally[kind][answer] = 0;
  end
  admerge_tally[kind][answer]++;

  if (answer != admerge_answer_name(want)) begin
    admerge_wrong++;
    fail($sformatf("%s: %s answered %s (pa %h, gpa %h), wanted %s (pa %h, gpa %h)", tag,
                   admerge_kind(item.acc), answer, item.paddr, item.gpa, admerge_answer_name(want),
                   want == FLT_NONE ? want_pa : 48'h0, want == FLT_GUEST_PAGE ? 50'(leaf) : 50'h0));
  end
  return answer;
endfunction

function automatic void admerge_report(string name);
  $display("%s: %0d lookups, %0d wrong answers", name, admerge_lookups, admerge_wrong);
  foreach (admerge_tally[kind, answer]) begin
    $display("%s: %0d of %0d %s %s", name, admerge_tally[kind][answer], admerge_lookups / 2,
             kind == "fetch" ? "fetches" : {kind, "s"}, answer);
  end
endfunction

// A GPA command that reaches a merged walk after it dropped the store

localparam bit [63:0] RESTART_VA = 64'h0000_0000_5000_0000;
localparam int RESTART_ROUNDS = 48;

int unsigned restart_tally[string];
bit restart_watching;
longint unsigned restart_last_beats[bit [9:0]][$];

// Last beats of the block's read responses, by transaction id
task automatic restart_watch();
  restart_watching = 1'b1;
  fork
    while (restart_watching) begin
      @(posedge clk);
      if (cluster.rsp_valid === 1'b1 && cluster.rsp_beat === 1'b1 && cluster.rsp_op == RSP_DATA) begin
        restart_last_beats[cluster.rsp_txid].push_back(cycle);
      end
    end
  join_none
endtask

// Cycles of the last beats of the block's reads of the line at pa sent from
// cycle from on
function automatic void restart_read_ends(bit [47:0] pa, longint unsigned from,
                                          ref longint unsigned ends[$]);
  ends.delete();
  foreach (home.req_log[i]) begin
    skh_req_rec_t request;
    longint unsigned beats[$];
    request = home.req_log[i];
    if (request.cycle < from || request.op != REQ_READ_ONCE || request.addr[47:6] != pa[47:6]) begin
      continue;
    end
    if (!restart_last_beats.exists(request.txid)) continue;
    beats = restart_last_beats[request.txid];
    foreach (beats[b]) begin
      if (beats[b] > request.cycle) begin
        ends.push_back(beats[b]);
        break;
      end
    end
  end
endfunction

function automatic void restart_count(string outcome);
  if (!restart_tally.exists(outcome)) restart_tally[outcome] = 0;
  restart_tally[outcome]++;
endfunction

// The store and the load go out in one cycle, from core 0 alone in even
// rounds and from cores 0 and 1 in odd ones. The command that raises W in
// the table page's G-stage leaf is posted delay cycles after the release, or
// after both answers when delay is negative.
task automatic admerge_restart_round(int round, int delay, bit [63:0] va, bit [43:0] ppn,
                                     bit [47:0] leaf, bit [7:0] leaf_flags, bit [47:0] table_page,
                                     bit [47:0] table_leaf, output int store_latency);
  skh_lookup store;
  skh_lookup load;
  skh_sd_batch batch;
  skh_sd_cmd command;
  int load_core;
  int waited;
  longint unsigned base;
  longint unsigned change_cycle;
  longint unsigned store_answer;
  longint unsigned apply_cycle;
  longint unsigned g_ends[$];
  longint unsigned leaf_ends[$];
  longint vs_cas;
  bit old_read;
  bit checked_early;
  string tag;
  string outcome;

  tag = delay < 0 ? $sformatf("restart round %0d, command after the answers", round) :
      $sformatf("restart round %0d, command %0d cycles after the misses", round, delay);
  load_core = round % 2;
  store_latency = 0;

  // Both misses in one cycle
  cores[0].hold = 1'b1;
  cores[load_core].hold = 1'b1;
  store = cores[0].lookup(LANE_DTLB0, admerge_ctx, va + 64'h40, SKH_ACC_STORE);
  store.label = tag;
  load = admerge_lookup(load_core, SKH_ACC_LOAD, va + 64'h80, ppn, FLT_NONE, tag);
  @(negedge clk);
  cores[0].hold = 1'b0;
  cores[load_core].hold = 1'b0;

  // W and D in the G-stage leaf, then the command
  waited = 0;
  if (delay >= 0) begin
    repeat (delay) @(negedge clk);
  end else begin
    while (!(store.answered && load.answered) && waited < ADMERGE_BOUND) begin
      @(negedge clk);
      waited++;
    end
  end
  change_cycle = cycle;
  batch = sd_change(table_leaf, mem.read64(table_leaf) | 64'(PF_W | PF_D));
  command = sd_post(CORES - 1, SDT_GPA, 1'b1, admerge_ctx.hgatp[57:44], 16'h0, 64'(table_page),
                    batch, tag);
  sd_wait(command);

  waited = 0;
  while (!(store.answered && load.answered) && waited < ADMERGE_BOUND) begin
    @(posedge clk);
    waited++;
  end
  wait_all_idle();
  admerge_lookups += 2;
  if (!store.answered || !load.answered || !command.acked) begin
    fail($sformatf("%s: store answered %0d, load answered %0d, command acknowledged %0d", tag,
                   store.answered, load.answered, command.acked));
    return;
  end
  store_latency = store.latency;
  store_answer = store.accept_cycle + longint'(store.latency);
  base = store.accept_cycle;

  // The walk saw the old G-stage leaf when a read of it came back before the
  // change. The store was judged against it when the VS leaf was also checked
  // (4 cycles after its last beat) before the walker pool applied the command
  // (3 cycles after it was taken). One cycle of margin each way covers the
  // bench's sampling.
  apply_cycle = command.accept_cycle + 3;
  restart_read_ends(table_leaf, base, g_ends);
  restart_read_ends(leaf, base, leaf_ends);
  old_read = 1'b0;
  checked_early = 1'b0;
  foreach (g_ends[i]) if (g_ends[i] + 1 < change_cycle) old_read = 1'b1;
  foreach (leaf_ends[i]) if (leaf_ends[i] + 4 + 1 < apply_cycle) checked_early = 1'b1;

  if (load.fault != FLT_NONE || load.paddr != page_pa(ppn, 12, va + 64'h80)) begin
    admerge_wrong++;
    fail($sformatf("%s: load answered %s fault, pa %h", tag, skh_fault_name(load.fault),
                   load.paddr));
  end

  if (store.fault == FLT_GUEST_PAGE && store.gpa == 50'(leaf)) begin
    outcome = "guest-page fault from the old G-stage leaf";
    if (store_answer >= command.ack_cycle) begin
      admerge_wrong++;
      fail($sformatf("%s: store got the old leaf's guest-page fault at cycle %0d, the command was acknowledged at %0d",
                     tag, store_answer, command.ack_cycle));
    end
    want_flags(leaf, leaf_flags, {tag, ", VS leaf after a fault"});
  end else if (store.fault == FLT_NONE && store.paddr == page_pa(ppn, 12, va + 64'h40)) begin
    if (!old_read) outcome = "translated, the walk read the new G-stage leaf";
    else if (checked_early) outcome = "translated after a restart that followed the drop";
    else outcome = "translated, the walk was made stale before its leaf check";
    vs_cas = adcas_d_set(leaf, base);
    if (vs_cas < 0 || vs_cas >= longint'(store_answer)) begin
      admerge_wrong++;
      fail($sformatf("%s: store translated at cycle %0d, CAS setting D of the VS leaf %h at %0d",
                     tag, store_answer, leaf, vs_cas));
    end
    want_flags(leaf, leaf_flags | PF_D, {tag, ", VS leaf after the store"});
  end else begin
    outcome = "wrong answer";
    admerge_wrong++;
    fail($sformatf("%s: store answered %s fault, pa %h, gpa %h", tag,
                   skh_fault_name(store.fault), store.paddr, store.gpa));
  end
  restart_count(outcome);

  $display("%s: change %0d, taken %0d, acked %0d, G leaf back %p, VS leaf back %p, store answered %0d: %s",
           tag, longint'(change_cycle) - longint'(base), command.accept_cycle - base,
           command.ack_cycle - base, restart_offsets(g_ends, base), restart_offsets(leaf_ends, base),
           store.latency, outcome);
  wait_cycles(20);
endtask

function automatic string restart_offsets(longint unsigned ends[$], longint unsigned base);
  string text;
  text = "";
  foreach (ends[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", longint'(ends[i]) - longint'(base))};
  return text == "" ? "none" : text;
endfunction

// V=1 with both ADUE bits set. Every round has a fresh VS leaf with R, W and
// A set and D clear, alone in its leaf table, whose G-stage leaf has W clear.
// Round 0 sends the command after the answers and measures the walk. The
// other rounds sweep the command from the misses to just past that length.
task automatic test_admerge_restart();
  skh_guest guest;
  skh_space vs;
  bit [63:0] va[RESTART_ROUNDS + 1];
  bit [43:0] ppn[RESTART_ROUNDS + 1];
  bit [47:0] leaf[RESTART_ROUNDS + 1];
  bit [47:0] table_pages[$];
  bit [47:0] table_leaves[$];
  bit [7:0] table_flags;
  bit [7:0] leaf_flags;
  int latency;
  int span;

  for (int i = 0; i < CORES; i++) cores[i].gap_percent = 0;
  table_flags = PF_V | PF_R | PF_U | PF_A | PF_D;
  leaf_flags = PF_V | PF_R | PF_W | PF_A;
  guest = new_guest(ATP_SV39, 14'h0d7);
  vs = new_space(ATP_SV39);
  admerge_ctx = with_adue(guest.ctx(vs), 1'b1, 1'b1);
  foreach (va[r]) begin
    bit [63:0] gpa;
    va[r] = RESTART_VA + 64'(r) * 64'h20_0000;
    gpa = guest_gpa(12);
    ppn[r] = data_ppn(12);
    guest.map(gpa, ppn[r], 12, PF_RWXAD | PF_U);
    vs.map(va[r], 44'(gpa >> 12), 12, leaf_flags);
    leaf[r] = vs.leaf_addr(va[r]);
    table_pages.push_back({leaf[r][47:12], 12'h000});
  end
  adcas_own_leaves(guest, table_pages, table_flags, table_leaves);

  home.start_log();
  restart_watch();
  cores[0].switch_ctx(admerge_ctx);
  cores[1].switch_ctx(admerge_ctx);

  admerge_restart_round(0, -1, va[0], ppn[0], leaf[0], leaf_flags, table_pages[0],
                        table_leaves[0], latency);
  span = latency + 8;
  $display("admerge_restart: the store of round 0 took %0d cycles, so the command sweeps 0 to %0d cycles",
           latency, span);
  for (int k = 0; k < RESTART_ROUNDS; k++) begin
    int r;
    r = k + 1;
    admerge_restart_round(r, k * span / (RESTART_ROUNDS - 1), va[r], ppn[r], leaf[r], leaf_flags,
                          table_pages[r], table_leaves[r], latency);
  end
  restart_watching = 1'b0;
  min_checks = int'(admerge_lookups);

  $display("admerge_restart: %0d rounds, %0d wrong answers", RESTART_ROUNDS + 1, admerge_wrong);
  foreach (restart_tally[outcome]) begin
    $display("admerge_restart: %0d rounds %s", restart_tally[outcome], outcome);
  end
  if (!restart_tally.exists("translated after a restart that followed the drop")) begin
    fail("no round restarted its walk after the store was dropped");
  end
endtask
