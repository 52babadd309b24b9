// A G-stage permission raised in memory with no fence, included in tb_top

function automatic bit is_raise_test(string name);
  return name == "gstage_raise" || name == "gstage_raise_alias" || name == "gstage_raise_read";
endfunction

task automatic run_raise_test(string name);
  if (name == "gstage_raise_read") test_gstage_raise_read();
  else test_gstage_raise(name == "gstage_raise_alias");
endtask

// Counts the block's ReadOnces of one line while armed
class skh_line_reads extends skh_home_watch;
  bit [47:0] watched;
  bit armed;
  int reads;

  function void arm(bit [47:0] pa);
    watched = {pa[47:6], 6'b0};
    armed = 1'b1;
    reads = 0;
  endfunction

  virtual function void block_read(int src, bit [47:0] line_pa);
    if (armed && line_pa == watched) reads++;
  endfunction
endclass

skh_lookup raise_items[$];

task automatic raise_settle();
  wait_all_idle();
  foreach (raise_items[i]) begin
    if (!raise_items[i].answered) fail($sformatf("not answered: %s", raise_items[i].describe()));
  end
  min_checks += raise_items.size();
  raise_items.delete();
endtask

// A guest load caches the G-stage leaf of its page with W clear, as during
// dirty logging. A store to the page then faults, the hypervisor sets W in
// memory with no shootdown, and the retried store must succeed. Both stores
// must read the G-stage leaf from memory, because a fault is never taken from
// a cache. With second_page set the load and the two stores go through three
// virtual pages mapped to the same guest page, so no store can hit a TLB entry
// and only the G-stage walk cache holds the old W.
task automatic test_gstage_raise(bit second_page);
  bit [3:0] modes[2] = '{ATP_SV39, ATP_SV48};
  skh_line_reads watch;
  watch = new();
  home.watchers.push_back(watch);
  min_checks = 0;

  foreach (modes[m]) begin
    skh_guest guest;
    skh_space vs;
    skh_ctx_t c;
    bit [63:0] gpa;
    bit [63:0] load_va;
    bit [63:0] store_va;
    bit [63:0] retry_va;
    bit [43:0] ppn;
    bit [47:0] pa;
    bit [47:0] leaf;
    bit [63:0] raised;
    int change;
    string tag;

    guest = new_guest(modes[m], 14'h061 + 14'(m));
    vs = new_space(ATP_SV39);
    c = guest.ctx(vs);
    tag = $sformatf("x%0d%s", guest.levels, second_page ? " alias" : "");

    // Final GPA far from the pool, so its G-stage leaf line holds no other PTE
    gpa = (guest.levels == 3 ? 64'h12_0000_0000 : 64'h5000_0000_0000) + 64'h3_7000;
    ppn = data_ppn(12);
    pa = page_pa(ppn, 12, gpa);
    guest.map(gpa, ppn, 12, (PF_RWXAD & ~PF_W) | PF_U);
    store_va = 64'h0000_0000_4800_0000 + 64'(m) * 64'h20_0000;
    load_va = second_page ? store_va + 64'h1000 : store_va;
    retry_va = second_page ? store_va + 64'h2000 : store_va;
    vs.map(store_va, 44'(gpa >> 12), 12, PF_RWXAD);
    if (second_page) begin
      vs.map(load_va, 44'(gpa >> 12), 12, PF_RWXAD);
      vs.map(retry_va, 44'(gpa >> 12), 12, PF_RWXAD);
    end
    leaf = guest.leaf_addr(gpa);

    raise_items.push_back(expect_pa(0, data_lane(), c, load_va + 64'h40, SKH_ACC_LOAD, pa + 64'h40,
                                    {tag, ", load with W clear"}));
    raise_settle();

    watch.arm(leaf);
    raise_items.push_back(expect_fault(0, data_lane(), c, store_va + 64'h48, SKH_ACC_STORE,
                                       FLT_GUEST_PAGE, {tag, ", store with W clear"}));
    raise_settle();
    if (watch.reads == 0) begin
      fail($sformatf("%s: the faulting store did not read its G-stage leaf %h", tag, leaf));
    end

    // A fault is never cached, so the raise counts as acknowledged at once
    raised = mem.read64(leaf) | 64'(PF_W);
    change = ref_model.change_pte(leaf, raised, cycle);
    ref_model.ack_change(change, cycle);
    wait_cycles(4);

    watch.arm(leaf);
    raise_items.push_back(expect_pa(0, data_lane(), c, retry_va + 64'h48, SKH_ACC_STORE,
                                    pa + 64'h48, {tag, ", store retried after W raised"}));
    raise_settle();
    if (watch.reads == 0) begin
      fail($sformatf("%s: the retried store did not read its G-stage leaf %h", tag, leaf));
    end
    watch.armed = 1'b0;
  end
endtask

// The same for a load. A fetch caches the G-stage leaf of an execute-only
// guest page, and a load of the page through a second virtual page must read
// that leaf from memory and fault. The hypervisor then sets R with no
// shootdown, and a load through a third virtual page must read the leaf again
// and succeed.
task automatic test_gstage_raise_read();
  skh_line_reads watch;
  skh_guest guest;
  skh_space vs;
  skh_ctx_t c;
  bit [63:0] gpa;
  bit [63:0] fetch_va;
  bit [43:0] ppn;
  bit [47:0] pa;
  bit [47:0] leaf;
  bit [63:0] raised;
  int change;

  watch = new();
  home.watchers.push_back(watch);
  min_checks = 0;
  guest = new_guest(ATP_SV39, 14'h071);
  vs = new_space(ATP_SV39);
  c = guest.ctx(vs);
  gpa = 64'h12_0000_0000 + 64'h5_3000;
  ppn = data_ppn(12);
  pa = page_pa(ppn, 12, gpa);
  guest.map(gpa, ppn, 12, PF_V | PF_X | PF_A | PF_D | PF_U);
  fetch_va = 64'h0000_0000_4a00_0000;
  for (int i = 0; i < 3; i++) vs.map(fetch_va + 64'(i) * 64'h1000, 44'(gpa >> 12), 12, PF_RWXAD);
  leaf = guest.leaf_addr(gpa);

  raise_items.push_back(expect_pa(0, LANE_ITLB, c, fetch_va + 64'h40, SKH_ACC_FETCH, pa + 64'h40,
                                  "fetch of an execute-only guest page"));
  raise_settle();

  watch.arm(leaf);
  raise_items.push_back(expect_fault(0, data_lane(), c, fetch_va + 64'h1048, SKH_ACC_LOAD,
                                     FLT_GUEST_PAGE, "load with R clear"));
  raise_settle();
  if (watch.reads == 0) fail($sformatf("the faulting load did not read its G-stage leaf %h", leaf));

  raised = mem.read64(leaf) | 64'(PF_R);
  change = ref_model.change_pte(leaf, raised, cycle);
  ref_model.ack_change(change, cycle);
  wait_cycles(4);

  watch.arm(leaf);
  raise_items.push_back(expect_pa(0, data_lane(), c, fetch_va + 64'h2048, SKH_ACC_LOAD, pa + 64'h48,
                                  "load retried after R raised"));
  raise_settle();
  if (watch.reads == 0) fail($sformatf("the retried load did not read its G-stage leaf %h", leaf));
  watch.armed = 1'b0;
endtask
