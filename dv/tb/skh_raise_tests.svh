// A G-stage permission raised in memory with no fence, included in tb_top

function automatic bit is_raise_test(string name);
  return name == "gstage_raise" || name == "gstage_raise_alias";
endfunction

task automatic run_raise_test(string name);
  test_gstage_raise(name == "gstage_raise_alias");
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
