// A/D updating tests of plain walks, included in tb_top

skh_pte_guard pte_guard;
int unsigned ad_steps;

// Every test checks that PTE writes reaching memory are predicted
function automatic void ad_watch_on();
  pte_guard = new(scoreboard);
  home.pt   = pt;
  home.watchers.push_back(pte_guard);
endfunction

function automatic bit is_ad_test(string name);
  return name.len() > 3 && name.substr(0, 2) == "ad_";
endfunction

task automatic run_ad_test(string name);
  case (name)
    "ad_sv39": test_ad_single(ATP_SV39);
    "ad_sv48": test_ad_single(ATP_SV48);
    "ad_nested": test_ad_nested();
    "ad_gstage_table": test_ad_gstage_table();
    "ad_cas_lost": test_ad_cas_lost();
    "ad_cas_error": test_ad_cas_error();
    "ad_store_merge": test_ad_store_merge();
    "ad_reset": test_ad_reset();
    "ad_random": test_ad_random();
    default: fail($sformatf("unknown test %s", name));
  endcase
  pte_guard.report();
  $display("A/D: %0d single-lookup steps, %0d CASes seen at the home, %0d swapped", ad_steps,
           home.cas_seen, home.cas_swapped);
endtask

function automatic skh_ctx_t with_adue(skh_ctx_t c, bit adue, bit hadue);
  c.adue  = adue;
  c.hadue = hadue;
  return c;
endfunction

function automatic skh_lane_e ad_lane(skh_acc_e acc);
  return acc == SKH_ACC_FETCH ? LANE_ITLB : data_lane();
endfunction

function automatic bit [7:0] pte_flags(bit [47:0] pa);
  return 8'(mem.read64(pa));
endfunction

function automatic void want_flags(bit [47:0] pa, bit [7:0] flags, string label);
  if (pte_flags(pa) != flags) begin
    fail($sformatf("%s: PTE %h has flags %h, wanted %h", label, pa, pte_flags(pa), flags));
  end
endfunction

// CASes performed since first against the model's writes, in order. One CAS
// may set the bits of consecutive writes of one PTE. Every PTE written ends
// with the last value wanted, unless its CAS was answered with an error.
function automatic void ad_match(string label, skh_ad_write_t want[$], int first, bit exact);
  skh_cas_rec_t seen[$];
  bit [63:0] final_value[bit [47:0]];
  int w;
  for (int i = first; i < home.cas_log.size(); i++) seen.push_back(home.cas_log[i]);
  foreach (seen[i]) begin
    if (!seen[i].swapped && !seen[i].err) begin
      fail($sformatf(
           "%s: CAS of %h failed (compare %h, memory %h) with no other writer",
           label,
           seen[i].pa,
           seen[i].compare,
           seen[i].old
           ));
    end
  end
  if (!exact) return;

  w = 0;
  foreach (seen[i]) begin
    int last;
    if (w >= want.size()) begin
      fail($sformatf(
           "%s: CAS of %h from %h to %h beyond the model's %0d writes",
           label,
           seen[i].pa,
           seen[i].compare,
           seen[i].value,
           want.size()
           ));
      return;
    end
    if (seen[i].pa != want[w].pa || seen[i].compare != want[w].old) begin
      fail($sformatf(
           "%s: CAS %0d of %h from %h, where the model writes %h from %h",
           label,
           i,
           seen[i].pa,
           seen[i].compare,
           want[w].pa,
           want[w].old
           ));
      return;
    end
    last = w;
    while (seen[i].value != want[last].value && last + 1 < want.size() &&
           want[last+1].pa == want[w].pa && want[last+1].old == want[last].value) begin
      last++;
    end
    if (seen[i].value != want[last].value) begin
      fail($sformatf(
           "%s: CAS of %h writes %h, the model %h",
           label,
           seen[i].pa,
           seen[i].value,
           want[last].value
           ));
      return;
    end
    w = last + 1;
  end
  if (w < want.size()) begin
    fail($sformatf(
         "%s: %0d CASes where the model writes %0d, first missing %h from %h to %h",
         label,
         seen.size(),
         want.size(),
         want[w].pa,
         want[w].old,
         want[w].value
         ));
  end

  foreach (want[i]) begin
    if (!ref_model.cas_error_words.exists(want[i].pa[47:3]))
      final_value[want[i].pa] = want[i].value;
  end
  foreach (final_value[pa]) begin
    if (mem.read64(pa) != final_value[pa]) begin
      fail($sformatf("%s: PTE %h holds %h, wanted %h", label, pa, mem.read64(pa), final_value[pa]));
    end
  end
endfunction

// One lookup alone in the block, with the fault the test expects
task automatic ad_step(int core, skh_ctx_t c, bit [63:0] va, skh_acc_e acc, bit [1:0] fault,
                       string label, bit exact = 1'b1, output skh_lookup item);
  skh_ad_write_t want[$];
  int first;
  void'(ref_model.translate(c, va, acc));
  want  = ref_model.walk_writes;
  first = home.cas_log.size();
  item  = expect_fault(core % CORES, ad_lane(acc), c, va, acc, fault, label);
  wait_all_idle();
  ad_match(label, want, first, exact);
  ad_steps++;
endtask

task automatic ad_expect(int core, skh_ctx_t c, bit [63:0] va, skh_acc_e acc, bit [1:0] fault,
                         string label, bit exact = 1'b1);
  skh_lookup item;
  ad_step(core, c, va, acc, fault, label, exact, item);
endtask

// Single stage: every page size, A and D set only for a permitted access,
// and Svade faults with menvcfg.ADUE clear whatever henvcfg.ADUE says
task automatic test_ad_single(bit [3:0] mode);
  skh_space space;
  int sizes[6] = '{12, 21, 30, 12, 12, 12};
  bit [7:0] flags[6];
  flags = '{
      PF_V | PF_R | PF_W | PF_X,
      PF_V | PF_R | PF_W | PF_X | PF_A,
      PF_V | PF_R,
      PF_V | PF_X,
      PF_V | PF_R | PF_W | PF_U,
      PF_V | PF_R | PF_W | PF_X | PF_D
  };
  space = new_space(mode);

  for (int adue = 0; adue < 2; adue++) begin
    bit [63:0] va[6];
    bit [47:0] leaf[6];
    skh_ctx_t s_ctx;
    skh_ctx_t s_sum;
    skh_ctx_t s_mxr;
    skh_ctx_t u_ctx;
    int first;
    int core;
    string phase;

    foreach (va[i]) begin
      va[i] = 64'h0000_0010_0000_0000 + 64'(adue) * 64'h4_0000_0000 + 64'(i) * 64'h4000_0000;
      space.map(va[i], data_ppn(sizes[i]), sizes[i], flags[i]);
      leaf[i] = space.leaf_addr(va[i]);
    end
    s_ctx = with_adue(space.ctx(PRIV_S), adue[0], !adue[0]);
    s_sum = with_adue(space.ctx(PRIV_S, 1'b1), adue[0], !adue[0]);
    s_mxr = with_adue(space.ctx(PRIV_S, 1'b0, 1'b1), adue[0], !adue[0]);
    u_ctx = with_adue(space.ctx(PRIV_U), adue[0], !adue[0]);
    first = home.cas_log.size();
    core  = adue * 3;
    phase = adue != 0 ? "ADUE" : "no ADUE";

    if (adue != 0) begin
      ad_expect(core++, s_ctx, va[0] + 64'h10, SKH_ACC_LOAD, FLT_NONE, "clean 4 KiB, load");
      ad_expect(core++, s_ctx, va[0] + 64'h18, SKH_ACC_LOAD, FLT_NONE, "clean 4 KiB, load again");
      ad_expect(core++, s_ctx, va[0] + 64'h20, SKH_ACC_STORE, FLT_NONE, "clean 4 KiB, store");
      ad_expect(core++, s_ctx, va[0] + 64'h24, SKH_ACC_FETCH, FLT_NONE, "clean 4 KiB, fetch");
      ad_expect(core++, s_ctx, va[1] + 64'h1_2340, SKH_ACC_FETCH, FLT_NONE, "A set 2 MiB, fetch");
      ad_expect(core++, s_ctx, va[1] + 64'h1_2348, SKH_ACC_STORE, FLT_NONE, "A set 2 MiB, store");
      ad_expect(core++, s_ctx, va[1] + 64'h5_0000, SKH_ACC_STORE, FLT_NONE,
                "A set 2 MiB, store again");
      ad_expect(core++, s_ctx, va[2] + 64'h123_4560, SKH_ACC_STORE, FLT_PAGE,
                "read-only 1 GiB, store");
      ad_expect(core++, s_ctx, va[2] + 64'h123_4568, SKH_ACC_LOAD, FLT_NONE,
                "read-only 1 GiB, load");
      ad_expect(core++, s_ctx, va[2] + 64'h2000_0000, SKH_ACC_STORE, FLT_PAGE,
                "read-only 1 GiB, store after the load");
      ad_expect(core++, s_ctx, va[3] + 64'h40, SKH_ACC_LOAD, FLT_PAGE, "X only, load");
      ad_expect(core++, s_mxr, va[3] + 64'h48, SKH_ACC_LOAD, FLT_NONE, "X only, load with MXR");
      ad_expect(core++, s_ctx, va[3] + 64'h50, SKH_ACC_FETCH, FLT_NONE, "X only, fetch");
      ad_expect(core++, s_ctx, va[4] + 64'h60, SKH_ACC_LOAD, FLT_PAGE, "U page, S load");
      ad_expect(core++, s_sum, va[4] + 64'h68, SKH_ACC_STORE, FLT_NONE, "U page, S store with SUM");
      ad_expect(core++, u_ctx, va[4] + 64'h70, SKH_ACC_LOAD, FLT_NONE, "U page, U load");
      ad_expect(core++, s_ctx, va[5] + 64'h80, SKH_ACC_STORE, FLT_NONE, "D without A, store");
      ad_expect(core++, s_ctx, va[5] + 64'h88, SKH_ACC_LOAD, FLT_NONE, "D without A, load");

      want_flags(leaf[0], flags[0] | PF_A | PF_D, "clean 4 KiB");
      want_flags(leaf[1], flags[1] | PF_D, "A set 2 MiB");
      want_flags(leaf[2], flags[2] | PF_A, "read-only 1 GiB");
      want_flags(leaf[3], flags[3] | PF_A, "X only");
      want_flags(leaf[4], flags[4] | PF_A | PF_D, "U page");
      want_flags(leaf[5], flags[5] | PF_A, "D without A");
    end else begin
      ad_expect(core++, s_ctx, va[0] + 64'h10, SKH_ACC_LOAD, FLT_PAGE, "clean 4 KiB, load");
      ad_expect(core++, s_ctx, va[0] + 64'h20, SKH_ACC_STORE, FLT_PAGE, "clean 4 KiB, store");
      ad_expect(core++, s_ctx, va[0] + 64'h24, SKH_ACC_FETCH, FLT_PAGE, "clean 4 KiB, fetch");
      ad_expect(core++, s_ctx, va[1] + 64'h1_2340, SKH_ACC_FETCH, FLT_NONE, "A set 2 MiB, fetch");
      ad_expect(core++, s_ctx, va[1] + 64'h1_2348, SKH_ACC_STORE, FLT_PAGE, "A set 2 MiB, store");
      ad_expect(core++, s_ctx, va[2] + 64'h123_4568, SKH_ACC_LOAD, FLT_PAGE,
                "read-only 1 GiB, load");
      ad_expect(core++, s_ctx, va[3] + 64'h50, SKH_ACC_FETCH, FLT_PAGE, "X only, fetch");
      ad_expect(core++, s_sum, va[4] + 64'h68, SKH_ACC_STORE, FLT_PAGE, "U page, S store with SUM");
      ad_expect(core++, s_ctx, va[5] + 64'h88, SKH_ACC_LOAD, FLT_PAGE, "D without A, load");
      foreach (leaf[i]) want_flags(leaf[i], flags[i], "no ADUE");
    end
    $display("A/D %s: %0d CASes", phase, home.cas_log.size() - first);
  end
  min_checks = ad_steps;
endtask

// Sv39 over Sv48x4 with each ADUE setting. henvcfg.ADUE covers the VS-stage
// leaf and menvcfg.ADUE the G-stage leaf of the final address.
task automatic test_ad_nested();
  skh_guest guest;
  skh_space vs;
  bit [7:0] full_vs;
  bit [7:0] full_g;
  full_vs = PF_RWXAD;
  full_g  = PF_RWXAD | PF_U;
  guest   = new_guest(ATP_SV48, 14'h0a1);
  vs      = new_space(ATP_SV39);

  for (int combo = 0; combo < 4; combo++) begin
    bit adue;
    bit hadue;
    bit [63:0] va[4];
    bit [63:0] gpa[4];
    bit [47:0] vs_leaf[4];
    bit [47:0] g_leaf[4];
    bit [7:0] vs_flags[4];
    bit [7:0] g_flags[4];
    skh_ctx_t c;
    skh_ctx_t g_only;
    bit [63:0] g_only_gpa;
    bit [47:0] g_only_leaf;
    int core;
    string tag;

    adue = combo[0];
    hadue = combo[1];
    tag = $sformatf("menvcfg.ADUE %0d henvcfg.ADUE %0d", adue, hadue);
    vs_flags = '{full_vs & ~(PF_A | PF_D), full_vs, full_vs & ~(PF_A | PF_D), full_vs & ~PF_D};
    g_flags = '{full_g, full_g & ~(PF_A | PF_D), full_g & ~(PF_A | PF_D), full_g & ~PF_D};
    foreach (va[i]) begin
      int size_log2;
      size_log2 = i == 3 ? 21 : 12;
      va[i] = 64'h0000_0000_4000_0000 + 64'(combo) * 64'h400_0000 + 64'(i) * 64'h20_0000;
      gpa[i] = guest_gpa(size_log2);
      vs.map(va[i], 44'(gpa[i] >> 12), size_log2, vs_flags[i]);
      guest.map(gpa[i], data_ppn(size_log2), size_log2, g_flags[i]);
      vs_leaf[i] = vs.leaf_addr(va[i]);
      g_leaf[i]  = guest.leaf_addr(gpa[i]);
    end
    c = with_adue(guest.ctx(vs), adue, hadue);
    core = combo;

    ad_expect(core++, c, va[0] + 64'h100, SKH_ACC_LOAD, hadue ? FLT_NONE : FLT_PAGE, {
              tag, ", clean VS leaf, load"});
    ad_expect(core++, c, va[0] + 64'h108, SKH_ACC_STORE, hadue ? FLT_NONE : FLT_PAGE, {
              tag, ", clean VS leaf, store"});
    ad_expect(core++, c, va[1] + 64'h200, SKH_ACC_LOAD, adue ? FLT_NONE : FLT_GUEST_PAGE, {
              tag, ", clean G leaf, load"});
    ad_expect(core++, c, va[1] + 64'h208, SKH_ACC_STORE, adue ? FLT_NONE : FLT_GUEST_PAGE, {
              tag, ", clean G leaf, store"});

    // Whether the VS leaf is written before a G-stage fault of the final
    // address is left open, so only the invariant checks those CASes
    ad_expect(core++, c, va[2] + 64'h300, SKH_ACC_STORE,
              !hadue ? FLT_PAGE : !adue ? FLT_GUEST_PAGE : FLT_NONE, {tag, ", both clean, store"},
              adue || !hadue);
    ad_expect(core++, c, va[3] + 64'h1_0400, SKH_ACC_FETCH, FLT_NONE, {tag, ", D clear, fetch"});
    ad_expect(core++, c, va[3] + 64'h1_0408, SKH_ACC_STORE,
              !hadue ? FLT_PAGE : !adue ? FLT_GUEST_PAGE : FLT_NONE, {tag, ", D clear, store"},
              adue || !hadue);

    want_flags(vs_leaf[0], hadue ? full_vs : vs_flags[0], {tag, ", clean VS leaf"});
    want_flags(g_leaf[1], adue ? full_g : g_flags[1], {tag, ", clean G leaf"});
    if (adue && hadue) begin
      want_flags(vs_leaf[2], full_vs, {tag, ", both clean, VS leaf"});
      want_flags(g_leaf[2], full_g, {tag, ", both clean, G leaf"});
      want_flags(vs_leaf[3], full_vs, {tag, ", D clear, VS leaf"});
      want_flags(g_leaf[3], full_g, {tag, ", D clear, G leaf"});
    end
    if (!hadue) begin
      want_flags(vs_leaf[2], vs_flags[2], {tag, ", both clean, VS leaf"});
      want_flags(g_leaf[2], g_flags[2], {tag, ", both clean, G leaf"});
    end

    // vsatp Bare, G-stage alone
    g_only_gpa = guest_gpa(12);
    guest.map(g_only_gpa, data_ppn(12), 12, full_g & ~(PF_A | PF_D));
    g_only_leaf = guest.leaf_addr(g_only_gpa);
    g_only = with_adue(guest.ctx(null), adue, hadue);
    ad_expect(core++, g_only, g_only_gpa + 64'h30, SKH_ACC_LOAD, adue ? FLT_NONE : FLT_GUEST_PAGE, {
              tag, ", vsatp Bare, load"});
    ad_expect(core++, g_only, g_only_gpa + 64'h38, SKH_ACC_STORE, adue ? FLT_NONE : FLT_GUEST_PAGE,
              {tag, ", vsatp Bare, store"});
    want_flags(g_only_leaf, adue ? full_g : full_g & ~(PF_A | PF_D), {tag, ", vsatp Bare"});
  end
  min_checks = ad_steps;
endtask

// The G-stage leaf of the guest page that holds a VS-stage leaf. Each case
// takes a guest of its own, so that no walk cache or TLB holds its flags.
int unsigned next_ad_vmid = 'h0c0;

task automatic ad_table_case(string label, bit [7:0] table_flags, bit adue, bit hadue,
                             bit [7:0] leaf_flags, skh_acc_e acc, bit [1:0] fault,
                             bit [7:0] table_want, bit [7:0] leaf_want);
  skh_guest guest;
  skh_space vs;
  skh_lookup item;
  bit [63:0] va;
  bit [63:0] gpa;
  bit [47:0] vs_leaf;
  bit [47:0] table_leaf;
  guest = new_guest(ATP_SV48, 14'(next_ad_vmid));
  next_ad_vmid++;
  vs  = new_space(ATP_SV39);
  va  = 64'h0000_0000_7654_3000;
  gpa = guest_gpa(12);
  vs.map(va, 44'(gpa >> 12), 12, leaf_flags);
  guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
  vs_leaf = vs.leaf_addr(va);
  table_leaf = guest.leaf_addr(64'(vs_leaf));
  mem.write64(table_leaf, (mem.read64(table_leaf) & ~64'hff) | 64'(table_flags));

  ad_step(next_ad_vmid, with_adue(guest.ctx(vs), adue, hadue), va + 64'h28, acc, fault, label, 1'b1,
          item);
  if (fault == FLT_GUEST_PAGE && item.answered && item.gpa != 50'(vs_leaf)) begin
    fail($sformatf(
         "%s: guest-page fault at %h, wanted the VS leaf's address %h", label, item.gpa, vs_leaf));
  end
  want_flags(table_leaf, table_want, {label, ", G leaf of the table page"});
  want_flags(vs_leaf, leaf_want, {label, ", VS leaf"});
endtask

task automatic test_ad_gstage_table();
  bit [7:0] full_g;
  bit [7:0] clean_vs;
  full_g   = PF_RWXAD | PF_U;
  clean_vs = PF_V | PF_R | PF_W | PF_X;

  ad_table_case("table page D clear", full_g & ~PF_D, 1'b1, 1'b1, clean_vs, SKH_ACC_LOAD, FLT_NONE,
                full_g, clean_vs | PF_A);
  ad_table_case("table page A and D clear, store", full_g & ~(PF_A | PF_D), 1'b1, 1'b1, clean_vs,
                SKH_ACC_STORE, FLT_NONE, full_g, clean_vs | PF_A | PF_D);
  ad_table_case("table page D clear, VS leaf A set", full_g & ~PF_D, 1'b1, 1'b1, clean_vs | PF_A,
                SKH_ACC_LOAD, FLT_NONE, full_g & ~PF_D, clean_vs | PF_A);
  ad_table_case("table page D clear, menvcfg.ADUE clear", full_g & ~PF_D, 1'b0, 1'b1, clean_vs,
                SKH_ACC_LOAD, FLT_GUEST_PAGE, full_g & ~PF_D, clean_vs);
  ad_table_case("read-only table page", full_g & ~PF_W, 1'b1, 1'b1, clean_vs, SKH_ACC_LOAD,
                FLT_GUEST_PAGE, full_g & ~PF_W, clean_vs);
  ad_table_case("read-only table page, store", full_g & ~PF_W, 1'b1, 1'b1, clean_vs | PF_A,
                SKH_ACC_STORE, FLT_GUEST_PAGE, full_g & ~PF_W, clean_vs | PF_A);
  ad_table_case("read-only table page, VS leaf A and D set", full_g & ~PF_W, 1'b1, 1'b1, PF_RWXAD,
                SKH_ACC_STORE, FLT_NONE, full_g & ~PF_W, PF_RWXAD);
  ad_table_case("read-only table page, henvcfg.ADUE clear", full_g & ~PF_W, 1'b1, 1'b0, clean_vs,
                SKH_ACC_LOAD, FLT_PAGE, full_g & ~PF_W, clean_vs);
  min_checks = ad_steps;
endtask

// Bench agent that takes a PTE's line as soon as the block has read it and
// writes the PTE, so the walk's CAS finds another value
class skh_pte_writer extends skh_agent;
  skh_home cluster_home;
  bit armed;
  bit [47:0] pte_pa;
  bit [63:0] value;
  bit [511:0] data;
  bit owned;
  bit done;

  function new(skh_home owner_home, int id);
    cluster_home = owner_home;
    agent_id = id;
    cluster_home.add_agent(agent_id, this);
  endfunction

  function void arm(bit [47:0] pa, bit [63:0] new_value);
    pte_pa = pa;
    value  = new_value;
    armed  = 1'b1;
    done   = 1'b0;
  endfunction

  function void line_read(bit [47:0] line_pa);
    if (!armed || line_pa[47:6] != pte_pa[47:6]) return;
    armed = 1'b0;
    cluster_home.submit(this, agent_id, REQ_READ_UNIQUE, line_pa, '0);
  endfunction

  virtual function void granted(skh_home_txn txn);
    if (txn.op != REQ_READ_UNIQUE) return;
    data = txn.data;
    data[pte_pa[5:3]*64+:64] = value;
    void'(cluster_home.ref_model.change_pte(pte_pa, value, cycle));
    owned = 1'b1;
    done  = 1'b1;
  endfunction

  virtual function bit [511:0] snooped(bit [41:0] line, bit invalidate, output bit was_dirty);
    was_dirty = owned;
    if (invalidate) owned = 1'b0;
    return data;
  endfunction
endclass

class skh_read_tap extends skh_home_watch;
  skh_pte_writer writer;

  virtual function void block_read(int src, bit [47:0] line_pa);
    writer.line_read(line_pa);
  endfunction
endclass

// The failed CAS and the CAS after the walk has read the PTE again
function automatic void cas_lost_check(string label, int first, bit [47:0] leaf, bit [63:0] old,
                                       bit [63:0] changed, bit [63:0] final_value);
  skh_cas_rec_t seen[$];
  for (int i = first; i < home.cas_log.size(); i++) seen.push_back(home.cas_log[i]);
  if (seen.size() == 0 || seen[0].pa != leaf || seen[0].compare != old || seen[0].swapped) begin
    fail($sformatf("%s: the first CAS is not a failed one of %h from %h", label, leaf, old));
    return;
  end
  if (old != changed && final_value != changed) begin
    if (seen.size() != 2 || seen[1].pa != leaf || seen[1].compare != changed ||
        seen[1].value != final_value || !seen[1].swapped) begin
      fail($sformatf(
           "%s: %0d CASes, wanted a failed one and one of %h from %h to %h",
           label,
           seen.size(),
           leaf,
           changed,
           final_value
           ));
    end
  end else if (seen.size() != 1) begin
    fail($sformatf("%s: %0d CASes after the PTE was changed, wanted none", label, seen.size() - 1));
  end
  if (mem.read64(leaf) != final_value) begin
    fail($sformatf("%s: PTE %h holds %h, wanted %h", label, leaf, mem.read64(leaf), final_value));
  end
endfunction

task automatic test_ad_cas_lost();
  skh_space space;
  skh_pte_writer writer;
  skh_read_tap tap;
  skh_ctx_t c;
  bit [7:0] clean;
  clean = PF_V | PF_R | PF_W;
  space = new_space(ATP_SV39);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
  writer = new(home, AGENT_SNOOPER + 1);
  tap = new();
  tap.writer = writer;
  home.watchers.push_back(tap);
  home.start_log();

  for (int round = 0; round < 4; round++) begin
    bit [63:0] va;
    bit [43:0] old_ppn;
    bit [43:0] new_ppn;
    bit [47:0] leaf;
    bit [63:0] old;
    bit [63:0] changed;
    bit [63:0] final_value;
    skh_lookup item;
    int first;
    int reads_before;
    bit reread;
    string label;

    va = 64'h0000_0000_5000_0000 + 64'(round) * 64'h1000;
    old_ppn = data_ppn(12);
    new_ppn = data_ppn(12);
    space.map(va, old_ppn, 12, clean);
    leaf = space.leaf_addr(va);
    old = mem.read64(leaf);
    first = home.cas_log.size();
    reads_before = home.req_log.size();

    // Rounds 0 and 1 remap the page from the home, rounds 2 and 3 set A or
    // A and D from a snooping agent that takes the line
    case (round)
      0: begin
        changed = {10'b0, new_ppn, 2'b00, clean | PF_A};
        home.cas_interfere[leaf[47:3]] = changed;
        label = "home remaps the page";
      end
      1: begin
        changed = {10'b0, new_ppn, 2'b00, clean};
        home.cas_interfere[leaf[47:3]] = changed;
        label = "home remaps the page, A clear";
      end
      2: begin
        changed = old | 64'(PF_A);
        writer.arm(leaf, changed);
        label = "agent sets A";
      end
      default: begin
        changed = old | 64'(PF_A | PF_D);
        writer.arm(leaf, changed);
        label = "agent sets A and D";
      end
    endcase
    final_value = changed | 64'(PF_A | PF_D);
    item = expect_pa(
        round % CORES,
        data_lane(),
        c,
        va + 64'h38,
        SKH_ACC_STORE,
        page_pa(
            changed[53:10], 12, va + 64'h38
        ),
        label
    );
    wait_all_idle();
    ad_steps++;
    if (round >= 2 && !writer.done) fail($sformatf("%s: the agent never took the line", label));
    cas_lost_check(label, first, leaf, old, changed, final_value);

    // The walk reads the leaf again after its CAS failed
    reread = 1'b0;
    if (home.cas_log.size() > first) begin
      for (int i = reads_before; i < home.req_log.size(); i++) begin
        if (home.req_log[i].op == REQ_READ_ONCE && home.req_log[i].addr[47:6] == leaf[47:6] &&
            home.req_log[i].cycle > home.cas_log[first].cycle) begin
          reread = 1'b1;
        end
      end
    end
    if (!reread) fail($sformatf("%s: the leaf was not read again after the failed CAS", label));
  end
  min_checks = ad_steps;
endtask

// A CAS answered with the error flag: an access fault and the error log
task automatic test_ad_cas_error();
  skh_space space;
  skh_ctx_t c;
  bit [63:0] va;
  bit [47:0] leaf;
  bit [63:0] old;
  bit [31:0] value;
  int core;
  space = new_space(ATP_SV48);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
  va = 64'h0000_1234_5678_9000;
  space.map(va, data_ppn(12), 12, PF_V | PF_R | PF_W);
  leaf = space.leaf_addr(va);
  old = mem.read64(leaf);
  core = 3 % CORES;
  home.cas_error_words[leaf[47:3]] = 1'b1;
  ref_model.cas_error_words[leaf[47:3]] = 1'b1;
  build_reg_table();
  reg_write(reg_offset("IRQ_ENABLE"), 32'h08);
  irq_checked_by_test = 1'b1;

  ad_expect(core, c, va + 64'h10, SKH_ACC_STORE, FLT_ACCESS, "CAS error, store");
  if (mem.read64(leaf) != old)
    fail($sformatf("CAS error: PTE %h changed to %h", leaf, mem.read64(leaf)));
  reg_read(reg_offset("ERR_STATUS"), value);
  if (value != 32'h08) fail($sformatf("CAS error: ERR_STATUS %h, wanted 08", value));
  reg_read(reg_offset("ERR_ADDR_LO"), value);
  if (value != leaf[31:0])
    fail($sformatf("CAS error: ERR_ADDR_LO %h, wanted %h", value, leaf[31:0]));
  reg_read(reg_offset("ERR_ADDR_HI"), value);
  if (value != 32'(leaf[47:32])) begin
    fail($sformatf("CAS error: ERR_ADDR_HI %h, wanted %h", value, leaf[47:32]));
  end
  reg_read(reg_offset("ERR_INFO"), value);
  if (value != (32'(core) << 4 | 32'd1)) begin
    fail($sformatf("CAS error: ERR_INFO %h, wanted kind CAS of core %0d", value, core));
  end
  wait_cycles(2);
  if (irq !== 1'b1) fail("CAS error: irq_o low with the CAS error enabled");

  // A second error sets the overflow bit and keeps the log
  ad_expect(core + 1, c, va + 64'h18, SKH_ACC_LOAD, FLT_ACCESS, "CAS error, load");
  reg_read(reg_offset("ERR_STATUS"), value);
  if (value != 32'h0a)
    fail($sformatf("CAS error: ERR_STATUS %h after a second error, wanted 0a", value));
  reg_read(reg_offset("ERR_INFO"), value);
  if (value != (32'(core) << 4 | 32'd1)) fail($sformatf("CAS error: ERR_INFO %h changed", value));

  reg_write(reg_offset("ERR_STATUS"), 32'h0a);
  reg_read(reg_offset("ERR_STATUS"), value);
  if (value != 0) fail($sformatf("CAS error: ERR_STATUS %h after the clear", value));
  wait_cycles(2);
  if (irq !== 1'b0) fail("CAS error: irq_o high after the clear");
  reg_write(reg_offset("IRQ_ENABLE"), 32'h00);
  irq_checked_by_test = 1'b0;

  // The same PTE without the error
  home.cas_error_words.delete(leaf[47:3]);
  ref_model.cas_error_words.delete(leaf[47:3]);
  ad_expect(core + 2, c, va + 64'h20, SKH_ACC_LOAD, FLT_NONE, "after the error, load");
  ad_expect(core + 3, c, va + 64'h28, SKH_ACC_STORE, FLT_NONE, "after the error, store");
  want_flags(leaf, PF_V | PF_R | PF_W | PF_A | PF_D, "after the error");
  min_checks = ad_steps;
endtask

// A store close behind a load miss of the same clean page, on the other lane
// or another core. The store must get D set, never a Svade fault.
task automatic test_ad_store_merge();
  skh_space space;
  skh_ctx_t c;
  for (int k = 0; k < CORES; k++) cores[k].gap_percent = 0;
  space = new_space(ATP_SV39);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);

  for (int k = 0; k < 24; k++) begin
    bit [63:0] va;
    bit [47:0] leaf;
    bit read_only;
    int size_log2;
    int delay;
    int load_core;
    int store_core;
    skh_lookup loads[$];
    skh_lookup store;
    string label;

    size_log2 = k % 3 == 2 ? 21 : 12;
    read_only = k % 8 == 7;
    delay = (k / 2) * 3;
    load_core = k % CORES;
    store_core = k % 2 == 0 ? load_core : (k + 1) % CORES;
    va = 64'h0000_0000_6000_0000 + 64'(k) * 64'h20_0000;
    space.map(va, data_ppn(size_log2), size_log2, read_only ? PF_V | PF_R : PF_V | PF_R | PF_W);
    leaf = space.leaf_addr(va);
    label = $sformatf(
        "load on core %0d, store on core %0d %0d cycles later%s",
        load_core,
        store_core,
        delay,
        read_only ? ", read-only" : ""
    );

    if (delay == 0) for (int i = 0; i < CORES; i++) cores[i].hold = 1'b1;
    loads.push_back(expect_fault(
                    load_core, LANE_DTLB0, c, va + 64'h40, SKH_ACC_LOAD, FLT_NONE, label));
    if (k % 4 == 3) begin
      loads.push_back(
          expect_fault(
          (load_core + 2) % CORES, LANE_DTLB1, c, va + 64'h48, SKH_ACC_LOAD, FLT_NONE, label));
    end
    wait_cycles(delay);
    store = expect_fault(
        store_core,
        LANE_DTLB1,
        c,
        va + 64'h80,
        SKH_ACC_STORE,
        read_only ? FLT_PAGE : FLT_NONE,
        label
    );
    for (int i = 0; i < CORES; i++) cores[i].hold = 1'b0;
    wait_all_idle();
    ad_steps++;
    if (!store.answered) continue;
    if (!read_only && store.fault != FLT_NONE) begin
      fail($sformatf("%s: store answered with a %s fault", label, skh_fault_name(store.fault)));
    end
    want_flags(leaf, read_only ? PF_V | PF_R | PF_A : PF_V | PF_R | PF_W | PF_A | PF_D, label);
  end
  min_checks = ad_steps;
endtask

// Reset with CASes held at the home, then at random points of A/D traffic
function automatic int cas_waiting();
  int count;
  count = 0;
  foreach (home.block_txns[id]) if (home.block_txns[id].op == REQ_CAS) count++;
  return count;
endfunction

task automatic test_ad_reset();
  skh_space space;
  skh_ctx_t c;
  bit [63:0] va[16];
  bit [47:0] leaf[16];
  bit stored[16];
  int waited;
  int held;
  space = new_space(ATP_SV48);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b1);
  foreach (va[i]) begin
    va[i] = 64'h0000_0040_0000_0000 + 64'(i) * 64'h8000;
    space.map(va[i], data_ppn(12), 12, PF_V | PF_R | PF_W);
    leaf[i] = space.leaf_addr(va[i]);
  end

  // CASes held, so the reset drops them unperformed. Each leaf is in a line
  // of its own, because a held CAS also holds the reads of its line.
  home.hold_cas = 1'b1;
  for (int i = 0; i < 4; i++) begin
    void'(cores[i%CORES].lookup(LANE_DTLB0, c, va[i] + 64'h8, SKH_ACC_STORE));
  end
  // A walker keeps its walk until the CAS is answered, so at most WALKERS of
  // the four get as far as their CAS
  held   = WALKERS < 4 ? WALKERS : 4;
  waited = 0;
  while (cas_waiting() < held && waited < 5000) begin
    wait_cycles(1);
    waited++;
  end
  if (cas_waiting() < held) begin
    fail($sformatf("only %0d of %0d CASes reached the home", cas_waiting(), held));
  end
  pulse_reset(3);
  home.hold_cas = 1'b0;
  wait_cycles(10);
  for (int i = 0; i < 4; i++) want_flags(leaf[i], PF_V | PF_R | PF_W, "CAS dropped at reset");

  for (int i = 0; i < 4; i++) begin
    ad_expect(i, c, va[i] + 64'h10, SKH_ACC_STORE, FLT_NONE, "store after the reset");
    want_flags(leaf[i], PF_V | PF_R | PF_W | PF_A | PF_D, "store after the reset");
  end

  // Reset at random points while walks update
  for (int round = 0; round < 6; round++) begin
    for (int n = 0; n < 3 * CORES; n++) begin
      int i;
      i = $urandom_range(4, 15);
      stored[i] = stored[i] || chance(50);
      void'(cores[n%CORES].lookup(
          data_lane(), c, va[i] + 64'(8 * n), stored[i] ? SKH_ACC_STORE : SKH_ACC_LOAD
      ));
    end
    wait_cycles($urandom_range(10, 150));
    pulse_reset($urandom_range(1, 4));
  end
  wait_all_idle();

  // Every page is stored to once more, so each ends with A and D
  for (int i = 4; i < 16; i++) begin
    ad_expect(i, c, va[i] + 64'h20, SKH_ACC_STORE, FLT_NONE, "store after the resets", 1'b1);
    want_flags(leaf[i], PF_V | PF_R | PF_W | PF_A | PF_D, "store after the resets");
  end
  min_checks = ad_steps;
endtask

// Random lookups over clean pages with ADUE mostly set. Global pages keep
// their flags, because every space maps them alike and a TLB entry of one
// space serves the others.
function automatic void ad_clean_world(int percent);
  int cleaned;
  cleaned = 0;
  foreach (random_spaces[s]) begin
    skh_space space;
    space = random_spaces[s];
    foreach (space.page_va[p]) begin
      bit global_page;
      global_page = 1'b0;
      foreach (global_vas[g]) if (global_vas[g] == space.page_va[p]) global_page = 1'b1;
      if (global_page || !chance(percent)) continue;
      void'(space.clean(space.page_va[p], chance(60) ? PF_A | PF_D : chance(50) ? PF_D : PF_A));
      cleaned++;
    end
  end

  // G-stage leaves of data pages and of table pages
  foreach (random_guests[g]) begin
    for (int n = 0; n < 6; n++) begin
      skh_space space;
      bit [63:0] gpa;
      space = random_spaces[$urandom_range(random_spaces.size()-1)];
      gpa   = 64'(space.leaf_addr(space.page_va[$urandom_range(space.page_va.size()-1)]));
      if (n % 2 == 0) begin
        bit [63:0] pte;
        pte = mem.read64(48'(gpa));
        gpa = 64'({pte[53:10], 12'b0});
        if (gpa < 64'(DATA_BASE) || gpa >= 64'(next_data_pa)) continue;
      end
      void'(random_guests[g].clean(gpa, chance(50) ? PF_A | PF_D : PF_D));
      cleaned++;
    end
  end
  $display("A/D random: %0d leaves cleaned", cleaned);
endfunction

function automatic void ad_random_lookup(int core, int adue_percent);
  if (!core_run.exists(core) || core_run[core] == 0) begin
    pick_context(core);
    core_ctx[core].adue  = chance(adue_percent);
    core_ctx[core].hadue = chance(adue_percent);
  end
  random_lookup(core);
endfunction

task automatic test_ad_random();
  int lookups;
  int space_count;
  int pages;
  int guest_count;
  int adue_percent;
  if (!$value$plusargs("LOOKUPS=%d", lookups)) lookups = 250;
  if (!$value$plusargs("SPACES=%d", space_count)) space_count = 6;
  if (!$value$plusargs("PAGES=%d", pages)) pages = 40;
  if (!$value$plusargs("ADUE=%d", adue_percent)) adue_percent = 80;
  build_random_world(space_count, pages);
  if ($value$plusargs("GUESTS=%d", guest_count)) add_random_guests(guest_count);
  ad_clean_world(60);
  snooper_on(POOL_BASE);
  home.rsp_gap_percent = $urandom_range(0, 50);
  home.credit_gap = $urandom_range(0, 3);
  $display("A/D random: %0d spaces of %0d pages, %0d guests, %0d lookups a core, ADUE %0d%%",
           space_count, pages, random_guests.size(), lookups, adue_percent);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = $urandom_range(0, 60);
  for (int round = 0; round < 5; round++) begin
    for (int c = 0; c < CORES; c++)
    for (int i = 0; i < lookups / 5; i++) ad_random_lookup(c, adue_percent);
    wait_all_idle();
  end
  snooper.enabled = 1'b0;
  if (home.cas_swapped == 0) fail("A/D random: no CAS swapped a PTE");
  min_checks = CORES * (lookups / 5) * 5;
endtask
