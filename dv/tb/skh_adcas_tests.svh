// A/D compare-and-set errors in walks that serve a store and a load, included in tb_top

localparam int ADCAS_ROUNDS = 14;

// Answers by access (0 load, 1 store) and fault code
int unsigned adcas_answers[2][4];
int unsigned adcas_pairs;
int unsigned adcas_same_cycle;
int unsigned adcas_wrong;
bit adcas_error_set[bit [44:0]];

// The last pair of adcas_round and the cores it used
skh_lookup adcas_last_store;
int adcas_store_core;
int adcas_load_core;

// Stores sent again once the home answers normally
int unsigned adcas_retries;
int unsigned adcas_retry_cas;

function automatic bit is_adcas_test(string name);
  return name == "adcas_s1" || name == "adcas_vs" || name == "adcas_gimp" ||
      name == "adcas_gfinal" || name == "adcas_both" || name == "adcas_gfinal_retry" ||
      name == "adcas_gimp_retry";
endfunction

task automatic run_adcas_test(string name);
  for (int k = 0; k < CORES; k++) cores[k].gap_percent = 0;
  min_checks = 0;
  case (name)
    "adcas_s1": test_adcas_s1();
    "adcas_vs": test_adcas_vs();
    "adcas_gimp": test_adcas_gimp();
    "adcas_gfinal": test_adcas_gfinal();
    "adcas_both": test_adcas_both();
    "adcas_gfinal_retry": test_adcas_gfinal_retry();
    "adcas_gimp_retry": test_adcas_gimp_retry();
    default: fail($sformatf("no A/D CAS error test named %s", name));
  endcase
  foreach (adcas_error_set[word]) begin
    home.cas_error_words.delete(word);
    ref_model.cas_error_words.delete(word);
  end

  $display("A/D CAS errors: %0d store and load pairs, %0d answered in one cycle, %0d answers wrong",
           adcas_pairs, adcas_same_cycle, adcas_wrong);
  $display("  stores: %0d translated, %0d page, %0d guest-page, %0d access faults",
           adcas_answers[1][FLT_NONE], adcas_answers[1][FLT_PAGE], adcas_answers[1][FLT_GUEST_PAGE],
           adcas_answers[1][FLT_ACCESS]);
  $display("  loads:  %0d translated, %0d page, %0d guest-page, %0d access faults",
           adcas_answers[0][FLT_NONE], adcas_answers[0][FLT_PAGE], adcas_answers[0][FLT_GUEST_PAGE],
           adcas_answers[0][FLT_ACCESS]);
  if (adcas_retries != 0) begin
    $display("  retried stores: %0d, %0d of them set D by a CAS of their own", adcas_retries,
             adcas_retry_cas);
  end
endtask

// Every CAS of this PTE is answered with the error flag
function automatic void adcas_error_at(bit [47:0] pa);
  home.cas_error_words[pa[47:3]] = 1'b1;
  ref_model.cas_error_words[pa[47:3]] = 1'b1;
  adcas_error_set[pa[47:3]] = 1'b1;
endfunction

function automatic void adcas_check(skh_lookup item, bit [1:0] fault, bit [47:0] pa, string label);
  if (!item.answered) begin
    fail($sformatf("%s: %s not answered", label, item.acc.name()));
    return;
  end
  adcas_answers[item.acc == SKH_ACC_STORE][item.fault]++;
  if (item.fault != fault) begin
    adcas_wrong++;
    fail($sformatf("%s: %s answered %s fault, wanted %s", label, item.acc.name(),
                   skh_fault_name(item.fault), skh_fault_name(fault)));
  end else if (fault == FLT_NONE && item.paddr != pa) begin
    adcas_wrong++;
    fail($sformatf("%s: %s translated to %h, wanted %h", label, item.acc.name(), item.paddr, pa));
  end
  min_checks++;
endfunction

// A fully mapped page of a guest at va
function automatic void adcas_guest_page(skh_guest guest, skh_space vs, bit [63:0] va,
                                         bit [43:0] ppn);
  bit [63:0] gpa;
  gpa = guest_gpa(12);
  guest.map(gpa, ppn, 12, PF_RWXAD | PF_U);
  vs.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
endfunction

// One load from every core first, because a core spends a cycle on a new
// context and the rounds must start on time. The page is fully mapped, so
// these lookups make no CAS.
task automatic adcas_warm(skh_ctx_t c, bit [63:0] va, bit [47:0] pa);
  for (int k = 0; k < CORES; k++) begin
    void'(expect_pa(k, LANE_DTLB0, c, va + 64'(8 * k), SKH_ACC_LOAD, pa + 48'(8 * k),
                    "context warm-up"));
  end
  wait_all_idle();
  min_checks += CORES;
endtask

// One pair on one page. Round 0 puts both on one core, lanes 0 and 1 in the
// same cycle. Rounds 1 to 7 send the store first and the load 0 to 6 cycles
// later from the next core, rounds 8 to 13 the load first, 1 to 6 cycles
// ahead.
task automatic adcas_round(int round, skh_ctx_t c, bit [63:0] va, bit [47:0] pa,
                           bit [1:0] store_fault, bit [1:0] load_fault, string tag);
  skh_lookup store;
  skh_lookup load;
  skh_lookup first;
  skh_lookup second;
  int step;
  int delay;
  int first_core;
  int second_core;
  bit store_first;
  longint gap;
  string label;

  step = round % ADCAS_ROUNDS;
  store_first = step <= 7;
  delay = step == 0 ? 0 : step <= 7 ? step - 1 : step - 7;
  first_core = round % CORES;
  second_core = step == 0 ? first_core : (round + 1) % CORES;

  for (int k = 0; k < CORES; k++) cores[k].hold = 1'b1;
  if (load_fault == FLT_NONE) begin
    load = expect_pa(store_first ? second_core : first_core, store_first ? LANE_DTLB1 : LANE_DTLB0,
                     c, va + 64'h40, SKH_ACC_LOAD, pa + 48'h40, tag);
  end else begin
    load = expect_fault(store_first ? second_core : first_core,
                        store_first ? LANE_DTLB1 : LANE_DTLB0, c, va + 64'h40, SKH_ACC_LOAD,
                        load_fault, tag);
  end
  store = expect_fault(store_first ? first_core : second_core,
                       store_first ? LANE_DTLB0 : LANE_DTLB1, c, va + 64'h80, SKH_ACC_STORE,
                       store_fault, tag);
  first  = store_first ? store : load;
  second = store_first ? load : store;
  adcas_last_store = store;
  adcas_store_core = store_first ? first_core : second_core;
  adcas_load_core = store_first ? second_core : first_core;

  // Release the cores
  cores[first_core].hold = 1'b0;
  wait_cycles(delay);
  cores[second_core].hold = 1'b0;
  wait_all_idle();
  for (int k = 0; k < CORES; k++) cores[k].hold = 1'b0;

  gap = longint'(second.accept_cycle) - longint'(first.accept_cycle);
  label = $sformatf("%s, round %0d, %s on core %0d, %s on core %0d accepted %0d cycles later",
                    tag, round, first.acc.name(), first_core, second.acc.name(), second_core, gap);
  adcas_pairs++;
  if (store.answered && load.answered &&
      store.accept_cycle + longint'(store.latency) == load.accept_cycle + longint'(load.latency)) begin
    adcas_same_cycle++;
  end
  adcas_check(store, store_fault, pa + 48'h80, label);
  adcas_check(load, load_fault, pa + 48'h40, label);
endtask

// Single stage, leaf with R, W and A set and D clear. The CAS setting D errors.
task automatic test_adcas_s1();
  skh_space space;
  skh_ctx_t c;
  bit [63:0] va[ADCAS_ROUNDS];
  bit [43:0] ppn[ADCAS_ROUNDS];
  bit [47:0] leaf[ADCAS_ROUNDS];
  bit [43:0] warm_ppn;
  bit [7:0] flags;

  flags = PF_V | PF_R | PF_W | PF_A;
  space = new_space(ATP_SV39);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b1);
  foreach (va[r]) begin
    va[r] = 64'h0000_0000_7000_0000 + 64'(r) * 64'h8000;
    ppn[r] = data_ppn(12);
    space.map(va[r], ppn[r], 12, flags);
    leaf[r] = space.leaf_addr(va[r]);
    adcas_error_at(leaf[r]);
  end
  warm_ppn = data_ppn(12);
  space.map(64'h0000_0000_6f00_0000, warm_ppn, 12, PF_RWXAD);
  adcas_warm(c, 64'h0000_0000_6f00_0000, page_pa(warm_ppn, 12, 0));

  foreach (va[r]) begin
    adcas_round(r, c, va[r], page_pa(ppn[r], 12, va[r]), FLT_ACCESS, FLT_NONE, "single stage");
    want_flags(leaf[r], flags, $sformatf("single stage, round %0d, leaf", r));
  end
endtask

// V=1, VS leaf with A set and D clear in a guest page that is fully writable.
// The CAS of the VS leaf errors.
task automatic test_adcas_vs();
  skh_guest guest;
  skh_space vs;
  skh_ctx_t c;
  bit [63:0] va[ADCAS_ROUNDS];
  bit [43:0] ppn[ADCAS_ROUNDS];
  bit [47:0] leaf[ADCAS_ROUNDS];
  bit [43:0] warm_ppn;
  bit [7:0] flags;

  flags = PF_V | PF_R | PF_W | PF_A;
  guest = new_guest(ATP_SV39, 14'h0d1);
  vs = new_space(ATP_SV39);
  c = with_adue(guest.ctx(vs), 1'b1, 1'b1);
  foreach (va[r]) begin
    bit [63:0] gpa;
    va[r] = 64'h0000_0000_4000_0000 + 64'(r) * 64'h8000;
    gpa = guest_gpa(12);
    ppn[r] = data_ppn(12);
    guest.map(gpa, ppn[r], 12, PF_RWXAD | PF_U);
    vs.map(va[r], 44'(gpa >> 12), 12, flags);
    leaf[r] = vs.leaf_addr(va[r]);
    adcas_error_at(leaf[r]);
  end
  warm_ppn = data_ppn(12);
  adcas_guest_page(guest, vs, 64'h0000_0000_3f00_0000, warm_ppn);
  adcas_warm(c, 64'h0000_0000_3f00_0000, page_pa(warm_ppn, 12, 0));

  foreach (va[r]) begin
    adcas_round(r, c, va[r], page_pa(ppn[r], 12, va[r]), FLT_ACCESS, FLT_NONE, "VS leaf");
    want_flags(leaf[r], flags, $sformatf("VS leaf, round %0d", r));
  end
endtask

// V=1, VS leaf with A set and D clear in a guest page whose G-stage leaf has
// W and A set and D clear. The CAS setting D in that G-stage leaf errors.
task automatic test_adcas_gimp();
  skh_guest guest;
  skh_space vs;
  skh_ctx_t c;
  bit [63:0] va[ADCAS_ROUNDS];
  bit [43:0] ppn[ADCAS_ROUNDS];
  bit [47:0] leaf[ADCAS_ROUNDS];
  bit [47:0] table_leaf[ADCAS_ROUNDS];
  bit [43:0] warm_ppn;
  bit [7:0] flags;
  bit [7:0] table_flags;

  flags = PF_V | PF_R | PF_W | PF_A;
  table_flags = PF_V | PF_R | PF_W | PF_X | PF_A | PF_U;
  guest = new_guest(ATP_SV39, 14'h0d2);
  vs = new_space(ATP_SV39);
  c = with_adue(guest.ctx(vs), 1'b1, 1'b1);
  foreach (va[r]) begin
    bit [63:0] gpa;
    va[r] = 64'h0000_0000_4000_0000 + 64'(r) * 64'h8000;
    gpa = guest_gpa(12);
    ppn[r] = data_ppn(12);
    guest.map(gpa, ppn[r], 12, PF_RWXAD | PF_U);
    vs.map(va[r], 44'(gpa >> 12), 12, flags);
    leaf[r] = vs.leaf_addr(va[r]);
  end

  // The identity map uses large leaves, so several rounds can share one.
  // Every one is cleaned before the first lookup, because a leaf cached with
  // D set would hide the CAS.
  foreach (va[r]) begin
    table_leaf[r] = guest.leaf_addr(64'(leaf[r]));
    mem.write64(table_leaf[r], (mem.read64(table_leaf[r]) & ~64'hff) | 64'(table_flags));
    adcas_error_at(table_leaf[r]);
  end
  warm_ppn = data_ppn(12);
  adcas_guest_page(guest, vs, 64'h0000_0000_3f00_0000, warm_ppn);
  adcas_warm(c, 64'h0000_0000_3f00_0000, page_pa(warm_ppn, 12, 0));

  foreach (va[r]) begin
    adcas_round(r, c, va[r], page_pa(ppn[r], 12, va[r]), FLT_ACCESS, FLT_NONE,
                "G leaf of the table page");
    want_flags(leaf[r], flags, $sformatf("G leaf of the table page, round %0d, VS leaf", r));
    want_flags(table_leaf[r], table_flags,
               $sformatf("G leaf of the table page, round %0d, G leaf", r));
  end
endtask

// V=1, final G-stage leaf with W and A set and D clear. Its CAS errors.
task automatic test_adcas_gfinal();
  skh_guest guest;
  skh_space vs;
  skh_ctx_t c;
  bit [63:0] va[ADCAS_ROUNDS];
  bit [43:0] ppn[ADCAS_ROUNDS];
  bit [47:0] g_leaf[ADCAS_ROUNDS];
  bit [43:0] warm_ppn;
  bit [7:0] g_flags;

  g_flags = PF_V | PF_R | PF_W | PF_A | PF_U;
  guest = new_guest(ATP_SV39, 14'h0d3);
  vs = new_space(ATP_SV39);
  c = with_adue(guest.ctx(vs), 1'b1, 1'b1);
  foreach (va[r]) begin
    bit [63:0] gpa;
    va[r] = 64'h0000_0000_4000_0000 + 64'(r) * 64'h8000;
    gpa = guest_gpa(12);
    ppn[r] = data_ppn(12);
    guest.map(gpa, ppn[r], 12, g_flags);
    vs.map(va[r], 44'(gpa >> 12), 12, PF_RWXAD);
    g_leaf[r] = guest.leaf_addr(gpa);
    adcas_error_at(g_leaf[r]);
  end
  warm_ppn = data_ppn(12);
  adcas_guest_page(guest, vs, 64'h0000_0000_3f00_0000, warm_ppn);
  adcas_warm(c, 64'h0000_0000_3f00_0000, page_pa(warm_ppn, 12, 0));

  foreach (va[r]) begin
    adcas_round(r, c, va[r], page_pa(ppn[r], 12, va[r]), FLT_ACCESS, FLT_NONE, "final G leaf");
    want_flags(g_leaf[r], g_flags, $sformatf("final G leaf, round %0d", r));
  end
endtask

// Leaves with A and D clear, so the load needs the failing CAS as well. The
// first rounds are single stage, the rest VS-stage leaves.
task automatic test_adcas_both();
  skh_space space;
  skh_guest guest;
  skh_space vs;
  skh_ctx_t s_ctx;
  skh_ctx_t v_ctx;
  bit [63:0] va[2*ADCAS_ROUNDS];
  bit [43:0] ppn[2*ADCAS_ROUNDS];
  bit [47:0] leaf[2*ADCAS_ROUNDS];
  bit [43:0] warm_ppn;
  bit [7:0] flags;

  flags = PF_V | PF_R | PF_W;
  space = new_space(ATP_SV39);
  guest = new_guest(ATP_SV39, 14'h0d4);
  vs = new_space(ATP_SV39);
  s_ctx = with_adue(space.ctx(PRIV_S), 1'b1, 1'b1);
  v_ctx = with_adue(guest.ctx(vs), 1'b1, 1'b1);
  foreach (va[r]) begin
    va[r] = 64'h0000_0000_5000_0000 + 64'(r) * 64'h8000;
    ppn[r] = data_ppn(12);
    if (r < ADCAS_ROUNDS) begin
      space.map(va[r], ppn[r], 12, flags);
      leaf[r] = space.leaf_addr(va[r]);
    end else begin
      bit [63:0] gpa;
      gpa = guest_gpa(12);
      guest.map(gpa, ppn[r], 12, PF_RWXAD | PF_U);
      vs.map(va[r], 44'(gpa >> 12), 12, flags);
      leaf[r] = vs.leaf_addr(va[r]);
    end
    adcas_error_at(leaf[r]);
  end
  warm_ppn = data_ppn(12);
  space.map(64'h0000_0000_4f00_0000, warm_ppn, 12, PF_RWXAD);
  adcas_guest_page(guest, vs, 64'h0000_0000_4f00_0000, warm_ppn);

  foreach (va[r]) begin
    if (r == 0) adcas_warm(s_ctx, 64'h0000_0000_4f00_0000, page_pa(warm_ppn, 12, 0));
    if (r == ADCAS_ROUNDS) adcas_warm(v_ctx, 64'h0000_0000_4f00_0000, page_pa(warm_ppn, 12, 0));
    adcas_round(r, r < ADCAS_ROUNDS ? s_ctx : v_ctx, va[r], page_pa(ppn[r], 12, va[r]),
                FLT_ACCESS, FLT_ACCESS, r < ADCAS_ROUNDS ? "A clear, single stage" :
                "A clear, VS leaf");
    want_flags(leaf[r], flags, $sformatf("A clear, round %0d, leaf", r));
  end
endtask

// Cycle of the first CAS from cycle from on that set D in the PTE at pa, or -1
function automatic longint adcas_d_set(bit [47:0] pa, longint unsigned from);
  foreach (home.cas_log[i]) begin
    skh_cas_rec_t rec;
    rec = home.cas_log[i];
    if (rec.cycle < from || rec.pa[47:3] != pa[47:3] || !rec.swapped) continue;
    if (!rec.compare[PTE_D] && rec.value[PTE_D]) return longint'(rec.cycle);
  end
  return -1;
endfunction

function automatic longint adcas_answer_cycle(skh_lookup item);
  return longint'(item.accept_cycle) + longint'(item.latency);
endfunction

// Memory is the only place D of these leaves gets set, so a store translated
// before the CAS that set it was served from a cached copy that memory never
// held
function automatic void adcas_backed(skh_lookup store, bit [47:0] pa, string label);
  longint set_at;
  if (!store.answered || store.fault != FLT_NONE) return;
  set_at = adcas_d_set(pa, 0);
  if (set_at < 0 || set_at >= adcas_answer_cycle(store)) begin
    fail($sformatf("%s: store on core %0d translated at cycle %0d while D of %h was clear in memory (set at %0d)",
                   label, store.core, adcas_answer_cycle(store), pa, set_at));
  end
endfunction

// The pool is mapped with 2 MiB G-stage leaves. Every region that holds one of
// the pages is remapped with 4 KiB leaves of full access, and each page then
// gets a leaf of its own with flags.
function automatic void adcas_own_leaves(skh_guest guest, bit [47:0] pages[$], bit [7:0] flags,
                                         ref bit [47:0] leaves[$]);
  bit remapped[bit [47:0]];
  leaves.delete();
  foreach (pages[i]) begin
    bit [47:0] region;
    region = pages[i] & ~48'h1f_ffff;
    if (remapped.exists(region)) continue;
    remapped[region] = 1'b1;
    for (int p = 0; p < 512; p++) begin
      bit [47:0] page;
      page = region + 48'(p) * 48'h1000;
      guest.map(64'(page), 44'(page >> 12), 12, PF_RWXAD | PF_U);
    end
  end
  foreach (pages[i]) begin
    bit [47:0] leaf;
    int level;
    guest.map(64'(pages[i]), 44'(pages[i] >> 12), 12, flags);
    leaf = pt.leaf_addr(guest.root, guest.levels, 1'b1, 64'(pages[i]), level);
    if (level != 0 || 8'(mem.read64(leaf)) != flags) begin
      fail($sformatf("page %h: G-stage leaf %h at level %0d with flags %h, wanted a 4 KiB leaf with %h",
                     pages[i], leaf, level, 8'(mem.read64(leaf)), flags));
    end
    leaves.push_back(leaf);
  end
endfunction

// A pair whose D update fails, then the same store again from its own core
// and from another one. Odd rounds go to the other core first, whose L1 can
// hold the load's entry with D clear. The first store sent again must set D
// of d_leaf itself, and of vs_leaf after it when vs_leaf is given.
task automatic adcas_retry_round(int round, skh_ctx_t c, bit [63:0] va, bit [47:0] pa,
                                 bit [47:0] d_leaf, bit [7:0] d_flags, bit [47:0] vs_leaf,
                                 bit [7:0] vs_flags, string tag);
  skh_lookup stores[$];
  int order[2];
  string label;

  // Failed update
  adcas_error_at(d_leaf);
  adcas_round(round, c, va, pa, FLT_ACCESS, FLT_NONE, tag);
  stores.push_back(adcas_last_store);
  label = $sformatf("%s, round %0d", tag, round);
  want_flags(d_leaf, d_flags, {label, ", after the error"});
  if (vs_leaf != '0) want_flags(vs_leaf, vs_flags, {label, ", VS leaf after the error"});

  // The home answers normally again
  home.cas_error_words.delete(d_leaf[47:3]);
  ref_model.cas_error_words.delete(d_leaf[47:3]);
  adcas_error_set.delete(d_leaf[47:3]);

  order[0] = adcas_store_core;
  order[1] = adcas_load_core != adcas_store_core ? adcas_load_core : (adcas_store_core + 1) % CORES;
  if (round % 2 == 1) order = '{order[1], order[0]};

  foreach (order[i]) begin
    skh_lookup store;
    longint unsigned sent;
    longint d_at;
    longint vs_at;
    string step;

    step = $sformatf("%s, store again on core %0d", label, order[i]);
    sent = cycle;
    store = expect_pa(order[i], LANE_DTLB0, c, va + 64'h80, SKH_ACC_STORE, pa + 48'h80, step);
    wait_all_idle();
    adcas_check(store, FLT_NONE, pa + 48'h80, step);
    stores.push_back(store);
    adcas_retries++;
    d_at = adcas_d_set(d_leaf, sent);
    if (d_at >= 0) adcas_retry_cas++;
    if (i > 0 || !store.answered) continue;

    if (d_at < longint'(store.accept_cycle) || d_at >= adcas_answer_cycle(store)) begin
      fail($sformatf("%s: CAS setting D of %h at cycle %0d, wanted between acceptance at %0d and the answer at %0d",
                     step, d_leaf, d_at, store.accept_cycle, adcas_answer_cycle(store)));
    end
    if (vs_leaf != '0) begin
      vs_at = adcas_d_set(vs_leaf, sent);
      if (vs_at <= d_at || vs_at >= adcas_answer_cycle(store)) begin
        fail($sformatf("%s: CAS setting D of the VS leaf %h at cycle %0d, wanted after the G-stage one at %0d and before the answer at %0d",
                       step, vs_leaf, vs_at, d_at, adcas_answer_cycle(store)));
      end
    end
  end

  want_flags(d_leaf, d_flags | PF_D, {label, ", after the stores"});
  if (vs_leaf != '0) want_flags(vs_leaf, vs_flags | PF_D, {label, ", VS leaf after the stores"});
  foreach (stores[i]) adcas_backed(stores[i], d_leaf, label);
endtask

// V=1, final G-stage leaf with W and A set and D clear. Its CAS errors once,
// and the store is then sent again.
task automatic test_adcas_gfinal_retry();
  skh_guest guest;
  skh_space vs;
  skh_ctx_t c;
  bit [63:0] va[ADCAS_ROUNDS];
  bit [43:0] ppn[ADCAS_ROUNDS];
  bit [47:0] g_leaf[ADCAS_ROUNDS];
  bit [43:0] warm_ppn;
  bit [7:0] g_flags;

  g_flags = PF_V | PF_R | PF_W | PF_A | PF_U;
  guest = new_guest(ATP_SV39, 14'h0d5);
  vs = new_space(ATP_SV39);
  c = with_adue(guest.ctx(vs), 1'b1, 1'b1);
  foreach (va[r]) begin
    bit [63:0] gpa;
    va[r] = 64'h0000_0000_4000_0000 + 64'(r) * 64'h8000;
    gpa = guest_gpa(12);
    ppn[r] = data_ppn(12);
    guest.map(gpa, ppn[r], 12, g_flags);
    vs.map(va[r], 44'(gpa >> 12), 12, PF_RWXAD);
    g_leaf[r] = guest.leaf_addr(gpa);
  end
  warm_ppn = data_ppn(12);
  adcas_guest_page(guest, vs, 64'h0000_0000_3f00_0000, warm_ppn);
  adcas_warm(c, 64'h0000_0000_3f00_0000, page_pa(warm_ppn, 12, 0));

  foreach (va[r]) begin
    adcas_retry_round(r, c, va[r], page_pa(ppn[r], 12, va[r]), g_leaf[r], g_flags, '0, '0,
                      "final G leaf, retried");
  end
endtask

// V=1, VS leaf with A set and D clear in a guest page whose G-stage leaf has
// W and A set and D clear. Every round has a leaf table of its own, so that
// no round finds D already set by the one before.
task automatic test_adcas_gimp_retry();
  skh_guest guest;
  skh_space vs;
  skh_ctx_t c;
  bit [63:0] va[ADCAS_ROUNDS];
  bit [43:0] ppn[ADCAS_ROUNDS];
  bit [47:0] leaf[ADCAS_ROUNDS];
  bit [47:0] table_pages[$];
  bit [47:0] table_leaves[$];
  bit [43:0] warm_ppn;
  bit [7:0] flags;
  bit [7:0] table_flags;

  flags = PF_V | PF_R | PF_W | PF_A;
  table_flags = PF_V | PF_R | PF_W | PF_X | PF_A | PF_U;
  guest = new_guest(ATP_SV39, 14'h0d6);
  vs = new_space(ATP_SV39);
  c = with_adue(guest.ctx(vs), 1'b1, 1'b1);
  foreach (va[r]) begin
    bit [63:0] gpa;
    va[r] = 64'h0000_0000_4000_0000 + 64'(r) * 64'h20_0000;
    gpa = guest_gpa(12);
    ppn[r] = data_ppn(12);
    guest.map(gpa, ppn[r], 12, PF_RWXAD | PF_U);
    vs.map(va[r], 44'(gpa >> 12), 12, flags);
    leaf[r] = vs.leaf_addr(va[r]);
    table_pages.push_back({leaf[r][47:12], 12'h000});
  end
  adcas_own_leaves(guest, table_pages, table_flags, table_leaves);
  warm_ppn = data_ppn(12);
  adcas_guest_page(guest, vs, 64'h0000_0000_3f00_0000, warm_ppn);
  adcas_warm(c, 64'h0000_0000_3f00_0000, page_pa(warm_ppn, 12, 0));

  foreach (va[r]) begin
    adcas_retry_round(r, c, va[r], page_pa(ppn[r], 12, va[r]), table_leaves[r], table_flags,
                      leaf[r], flags, "G leaf of the table page, retried");
  end
endtask
