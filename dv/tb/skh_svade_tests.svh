// Svade faults retried after software sets A or D, included in tb_top

// Retry delays after the fault is answered, in cycles
int svade_delays[8] = '{0, 1, 2, 3, 5, 8, 17, 40};
skh_line_reads svade_watch;
int unsigned svade_retries;
int unsigned svade_translated;

function automatic bit is_svade_test(string name);
  return name == "svade_load" || name == "svade_store" || name == "svade_vs" ||
      name == "svade_gstage";
endfunction

task automatic run_svade_test(string name);
  case (name)
    "svade_load": test_svade_load();
    "svade_store": test_svade_store();
    "svade_vs": test_svade_vs();
    "svade_gstage": test_svade_gstage();
    default: fail($sformatf("no Svade test named %s", name));
  endcase
  $display("Svade: %0d faults retried, %0d retries translated", svade_retries, svade_translated);
endtask

function automatic void svade_setup();
  svade_watch = new();
  home.watchers.push_back(svade_watch);
  for (int k = 0; k < CORES; k++) cores[k].gap_percent = 0;
  min_checks = 0;
endfunction

task automatic svade_wait(skh_lookup item);
  int waited;
  waited = 0;
  while (!item.answered && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (!item.answered) fail($sformatf("not answered: %s", item.describe()));
  min_checks++;
endtask

// An access faults on leaf, software sets the bits in memory with no
// shootdown, and the same access is retried delay cycles after the fault.
// The retry must walk to the leaf and translate to pa.
task automatic svade_retry(skh_ctx_t c, bit [63:0] va, skh_acc_e acc, bit [1:0] fault,
                           bit [47:0] leaf, bit [7:0] set_bits, bit [47:0] pa, int first_core,
                           int retry_core, int delay, string label);
  skh_lookup first;
  skh_lookup retry;
  longint unsigned answer_cycle;
  string tag;

  tag = $sformatf("%s, retry on core %0d after %0d cycles", label, retry_core, delay);

  // The fault
  svade_watch.arm(leaf);
  first = expect_fault(first_core, data_lane(), c, va, acc, fault, {tag, ", first"});
  svade_wait(first);
  if (!first.answered) return;
  if (first.fault != fault) begin
    fail($sformatf("%s: first access answered %s, wanted %s fault", tag,
                   skh_fault_name(first.fault), skh_fault_name(fault)));
  end
  if (svade_watch.reads == 0) begin
    fail($sformatf("%s: the first access faulted without reading its leaf %h", tag, leaf));
  end

  // Software sets the bits, and a fault is never cached
  ref_model.raise_pte(leaf, mem.read64(leaf) | 64'(set_bits), cycle);
  answer_cycle = first.accept_cycle + longint'(first.latency);
  while (cycle < answer_cycle + longint'(delay)) @(posedge clk);

  // The retry
  svade_watch.arm(leaf);
  retry = expect_pa(retry_core, data_lane(), c, va + 64'h8, acc, pa + 48'h8, {tag, ", retry"});
  svade_wait(retry);
  svade_retries++;
  if (!retry.answered) return;
  if (retry.fault != FLT_NONE) begin
    fail($sformatf("%s: retry answered %s fault after %0d cycles with %0d reads of leaf %h",
                   tag, skh_fault_name(retry.fault), retry.latency, svade_watch.reads, leaf));
  end else if (retry.paddr != pa + 48'h8) begin
    fail($sformatf("%s: retry translated to %h, wanted %h", tag, retry.paddr, pa + 48'h8));
  end else begin
    svade_translated++;
  end
  if (svade_watch.reads == 0) begin
    fail($sformatf("%s: retry did not read its leaf %h", tag, leaf));
  end
  svade_watch.armed = 1'b0;
  wait_all_idle();
endtask

// Single-stage Sv39 loads of 4 KiB, 2 MiB and 1 GiB pages with A clear
task automatic test_svade_load();
  skh_space space;
  skh_ctx_t c;
  int sizes[3] = '{12, 21, 30};
  bit [63:0] bases[3] = '{64'h0000_0004_0000_0000, 64'h0000_0008_0000_0000,
                          64'h0000_0010_0000_0000};

  svade_setup();
  space = new_space(ATP_SV39);
  c = with_adue(space.ctx(PRIV_S), 1'b0, 1'b0);

  foreach (sizes[s]) begin
    for (int k = 0; k < 2 * $size(svade_delays); k++) begin
      bit [63:0] va;
      bit [63:0] offset;
      bit [43:0] ppn;
      int first_core;
      int retry_core;

      // Pages eight apart, so no two leaves share a line
      va = bases[s] + 64'(k) * (64'd8 << sizes[s]);
      offset = 64'h0000_0000_0001_2340 & ((64'd1 << sizes[s]) - 1);
      ppn = data_ppn(sizes[s]);
      space.map(va, ppn, sizes[s], PF_V | PF_R | PF_W | PF_X);
      first_core = (k + s) % CORES;
      retry_core = k % 2 == 0 ? first_core : (first_core + 3) % CORES;
      svade_retry(c, va + offset, SKH_ACC_LOAD, FLT_PAGE, space.leaf_addr(va), PF_A,
                  page_pa(ppn, sizes[s], va + offset), first_core, retry_core,
                  svade_delays[k/2], $sformatf("load, %0d-bit page %0d", sizes[s], k));
    end
  end
endtask

// Single-stage stores to pages with A set and D clear. The store faults on
// its own, after a load has cached the page, or after a load under ADUE set
// had the walk set A in a page that had A clear.
task automatic test_svade_store();
  skh_space space;
  skh_ctx_t c;
  skh_ctx_t c_adue;
  string ways[3] = '{"store alone", "store after a load", "store after an ADUE load"};

  svade_setup();
  space = new_space(ATP_SV39);
  c = with_adue(space.ctx(PRIV_S), 1'b0, 1'b0);
  c_adue = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);

  foreach (ways[w]) begin
    for (int k = 0; k < 2 * $size(svade_delays); k++) begin
      bit [63:0] va;
      bit [43:0] ppn;
      bit [47:0] leaf;
      int size_log2;
      int first_core;
      int retry_core;
      skh_lookup load;

      size_log2 = k % 4 == 3 ? 21 : 12;
      va = 64'h0000_0020_0000_0000 + 64'(w) * 64'h1_0000_0000 + 64'(k) * 64'h100_0000;
      ppn = data_ppn(size_log2);
      space.map(va, ppn, size_log2, w == 2 ? PF_V | PF_R | PF_W : PF_V | PF_R | PF_W | PF_A);
      leaf = space.leaf_addr(va);
      first_core = (k + 2 * w) % CORES;
      retry_core = k % 2 == 0 ? first_core : (first_core + 5) % CORES;

      // Cache the page with D clear
      if (w != 0) begin
        load = expect_pa(first_core, data_lane(), w == 2 ? c_adue : c, va + 64'h40,
                         SKH_ACC_LOAD, page_pa(ppn, size_log2, va + 64'h40),
                         $sformatf("%s %0d, load", ways[w], k));
        svade_wait(load);
        wait_all_idle();
        if (w == 2) want_flags(leaf, PF_V | PF_R | PF_W | PF_A, {ways[w], ", after the load"});
      end

      svade_retry(c, va + 64'h80, SKH_ACC_STORE, FLT_PAGE, leaf, PF_D,
                  page_pa(ppn, size_log2, va + 64'h80), first_core, retry_core, svade_delays[k/2],
                  $sformatf("%s %0d", ways[w], k));
    end
  end
endtask

// A VS-stage leaf under henvcfg.ADUE clear, with menvcfg.ADUE either way
task automatic test_svade_vs();
  skh_guest guest;
  skh_space vs;

  svade_setup();
  guest = new_guest(ATP_SV39, 14'h0b1);
  vs = new_space(ATP_SV39);

  for (int k = 0; k < 4 * $size(svade_delays); k++) begin
    skh_ctx_t c;
    bit [63:0] va;
    bit [63:0] gpa;
    bit [43:0] ppn;
    bit store;
    int first_core;
    int retry_core;

    store = k % 4 >= 2;
    c = with_adue(guest.ctx(vs), k % 8 >= 4, 1'b0);
    va = 64'h0000_0000_4000_0000 + 64'(k) * 64'h20_0000;
    gpa = guest_gpa(21);
    ppn = data_ppn(12);
    guest.map(gpa, ppn, 12, PF_RWXAD | PF_U);
    vs.map(va, 44'(gpa >> 12), 12, store ? PF_V | PF_R | PF_W | PF_A : PF_V | PF_R | PF_W | PF_X);
    first_core = k % CORES;
    retry_core = k % 2 == 0 ? first_core : (first_core + 1) % CORES;
    svade_retry(c, va + 64'h100, store ? SKH_ACC_STORE : SKH_ACC_LOAD, FLT_PAGE,
                vs.leaf_addr(va), store ? PF_D : PF_A, page_pa(ppn, 12, va + 64'h100),
                first_core, retry_core, svade_delays[k/4],
                $sformatf("VS leaf %0d, %s, menvcfg.ADUE %0d", k, store ? "store" : "load", c.adue));
  end
endtask

// A final G-stage leaf under menvcfg.ADUE clear, with henvcfg.ADUE either
// way, behind a VS-stage space or with vsatp Bare
task automatic test_svade_gstage();
  skh_guest guest;
  skh_space vs;

  svade_setup();
  guest = new_guest(ATP_SV48, 14'h0b2);
  vs = new_space(ATP_SV39);

  for (int k = 0; k < 4 * $size(svade_delays); k++) begin
    skh_ctx_t c;
    bit [63:0] va;
    bit [63:0] gpa;
    bit [43:0] ppn;
    bit store;
    bit bare;
    int first_core;
    int retry_core;

    store = k % 2 == 1;
    bare = k % 8 >= 6;
    c = with_adue(guest.ctx(bare ? null : vs), 1'b0, k % 4 >= 2);
    gpa = guest_gpa(21);
    ppn = data_ppn(12);
    guest.map(gpa, ppn, 12, store ? PF_V | PF_R | PF_W | PF_A | PF_U : PF_V | PF_R | PF_W | PF_U);
    va = gpa;
    if (!bare) begin
      va = 64'h0000_0000_8000_0000 + 64'(k) * 64'h20_0000;
      vs.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
    end
    first_core = (k + 1) % CORES;
    retry_core = k % 4 < 2 ? first_core : (first_core + 6) % CORES;
    svade_retry(c, va + 64'h200, store ? SKH_ACC_STORE : SKH_ACC_LOAD, FLT_GUEST_PAGE,
                guest.leaf_addr(gpa), store ? PF_D : PF_A, page_pa(ppn, 12, gpa + 64'h200),
                first_core, retry_core, svade_delays[k/4],
                $sformatf("G leaf %0d, %s%s, henvcfg.ADUE %0d", k, store ? "store" : "load",
                          bare ? ", vsatp Bare" : "", c.hadue));
  end
endtask
