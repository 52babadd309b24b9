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
      name == "admerge_rx";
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
