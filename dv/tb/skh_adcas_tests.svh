// A/D compare-and-set errors in walks that serve a store and a load, included in tb_top

localparam int ADCAS_ROUNDS = 14;

// Answers by access (0 load, 1 store) and fault code
int unsigned adcas_answers[2][4];
int unsigned adcas_pairs;
int unsigned adcas_same_cycle;
int unsigned adcas_wrong;
bit adcas_error_set[bit [44:0]];

function automatic bit is_adcas_test(string name);
  return name == "adcas_s1" || name == "adcas_vs" || name == "adcas_gimp" ||
      name == "adcas_gfinal" || name == "adcas_both";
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
