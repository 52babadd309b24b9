// Fault order, L2 hit latency under load, and lane and snoop-pin tests, included in tb_top

function automatic bit is_fix_test(string name);
  case (name)
    "fault_order_gstage_final", "fault_order_gleaf_wide", "l2_hit_burst", "l2_cap_walks",
        "tx_lane_same_line", "tx_snoop_data_pin":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_fix_test(string name);
  case (name)
    "fault_order_gstage_final": test_fault_order_gstage_final();
    "fault_order_gleaf_wide": test_fault_order_gleaf_wide();
    "l2_hit_burst": test_l2_hit_burst();
    "l2_cap_walks": test_l2_cap_walks();
    "tx_lane_same_line": begin
      tx_setup();
      test_tx_lane_same_line();
    end
    default: begin
      tx_setup();
      test_tx_snoop_data_pin();
    end
  endcase
endtask

// Lookups of the fault-order tests, checked by the scoreboard as they come
skh_lookup fix_items[$];
int fix_next_core;

function automatic void fix_expect(skh_lane_e lane, skh_ctx_t c, bit [63:0] va, skh_acc_e acc,
                                   bit [1:0] fault, string tag, string what);
  string label;
  label = {tag, ", ", what};
  fix_items.push_back(expect_fault(fix_next_core % CORES, lane, c, va, acc, fault, label));
  fix_next_core++;
endfunction

// A store on DTLB0 and a load on DTLB1 of one core in one cycle, one walk
task automatic fix_same_walk(int core, skh_ctx_t c, bit [63:0] va, bit [1:0] store_fault,
                             bit [1:0] load_fault, string tag);
  string store_label;
  string load_label;
  store_label = {tag, ", same walk, store"};
  load_label  = {tag, ", same walk, load"};
  for (int k = 0; k < CORES; k++) cores[k].hold = 1'b1;
  fix_items.push_back(expect_fault(core, LANE_DTLB0, c, va, SKH_ACC_STORE, store_fault, store_label
                      ));
  fix_items.push_back(expect_fault(
                      core, LANE_DTLB1, c, va + 64'h8, SKH_ACC_LOAD, load_fault, load_label));
  for (int k = 0; k < CORES; k++) cores[k].hold = 1'b0;
  fix_settle();
endtask

task automatic fix_settle();
  wait_all_idle();
  foreach (fix_items[i]) begin
    if (!fix_items[i].answered) fail($sformatf("not answered: %s", fix_items[i].describe()));
  end
  min_checks += fix_items.size();
  fix_items.delete();
endtask

// Root entries of final GPAs sit eight apart from everything else, so that a
// read error on their lines hits no implicit G-stage read of the VS tables
function automatic bit [63:0] fix_final_gpa(skh_guest guest, int variant, bit [63:0] offset);
  bit [63:0] region;
  region = guest.levels == 3 ? 64'h2_0000_0000 : 64'h400_0000_0000;
  return region * 64'(8 + variant) + offset;
endfunction

// A read error or a table beyond 48 bits in the G-stage walk of the final GPA
// comes after the stage-1 permission and A/D checks
task automatic test_fault_order_gstage_final();
  skh_guest guests[2];
  skh_space spaces[2];
  bit [63:0] wide_table;
  wide_table = {10'b0, 44'h10_0000_0000, 10'(PF_V)};
  guests[0]  = new_guest(ATP_SV39, 14'h031);
  guests[1]  = new_guest(ATP_SV48, 14'h032);
  spaces[0]  = new_space(ATP_SV39);
  spaces[1]  = new_space(ATP_SV39);
  min_checks = 0;

  for (int g = 0; g < 2; g++) begin
    skh_guest guest;
    skh_space vs;
    int variant;
    guest   = guests[g];
    vs      = spaces[g];
    variant = 0;
    for (int level = guest.levels - 1; level >= 0; level--) begin
      for (int kind = 0; kind < 2; kind++) begin
        bit [63:0] gpa;
        bit [63:0] va;
        bit [47:0] line;
        skh_ctx_t c;
        string tag;
        if (kind == 1 && level == 0) continue;
        variant++;
        gpa = fix_final_gpa(guest, variant, 64'h5_3000);
        va = 64'h0000_0000_5000_0000 + 64'(variant) * 64'h10_0000;
        tag = $sformatf("x%0d level %0d %s", guest.levels, level,
                        kind == 0 ? "read error" : "wide table");
        guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
        vs.map(va, 44'(gpa >> 12), 12, PF_RA);
        vs.map(va + 64'h1000, 44'(gpa >> 12), 12, PF_V | PF_R | PF_W);
        vs.map(va + 64'h2000, 44'(gpa >> 12), 12, PF_RWAD & ~PF_D);
        vs.map(va + 64'h3000, 44'(gpa >> 12), 12, PF_RWXAD);
        line = guest.pt.pte_addr(guest.root, guest.levels, 1'b1, gpa, level);
        if (kind == 0) home.set_error_line(line, 1'b1);
        else guest.pt.set_pte(guest.root, guest.levels, 1'b1, gpa, level, wide_table);

        c = guest.ctx(vs);
        fix_expect(data_lane(), c, va + 64'h10, SKH_ACC_STORE, FLT_PAGE, tag, "RO page, store");
        fix_expect(data_lane(), c, va + 64'h18, SKH_ACC_LOAD, FLT_ACCESS, tag, "RO page, load");
        fix_expect(LANE_ITLB, c, va + 64'h20, SKH_ACC_FETCH, FLT_PAGE, tag, "RO page, fetch");
        fix_expect(data_lane(), c, va + 64'h1010, SKH_ACC_LOAD, FLT_PAGE, tag, "A clear, load");
        fix_expect(data_lane(), c, va + 64'h2010, SKH_ACC_STORE, FLT_PAGE, tag, "D clear, store");
        fix_expect(data_lane(), c, va + 64'h2018, SKH_ACC_LOAD, FLT_ACCESS, tag, "D clear, load");
        fix_expect(data_lane(), guest.ctx(vs, PRIV_U), va + 64'h3010, SKH_ACC_LOAD, FLT_PAGE, tag,
                   "S page, U load");
        fix_expect(data_lane(), c, va + 64'h3018, SKH_ACC_STORE, FLT_ACCESS, tag,
                   "S page, S store");
        fix_expect(data_lane(), guest.ctx(null), gpa + 64'h28, SKH_ACC_STORE, FLT_ACCESS, tag,
                   "vsatp Bare");
        fix_settle();

        fix_same_walk(variant % CORES, c, va + 64'h30, FLT_PAGE, FLT_ACCESS, tag);
      end
    end
  end
endtask

// A G-stage leaf beyond 48 bits whose own permission or A/D check fails gives
// a guest-page fault, and only a passing leaf gives the access fault
task automatic test_fault_order_gleaf_wide();
  skh_guest guests[2];
  skh_space spaces[2];
  bit [43:0] wide_ppn;
  bit [7:0] leaf_flags[6];
  wide_ppn = 44'h10_0000_0000;
  guests[0] = new_guest(ATP_SV39, 14'h041);
  guests[1] = new_guest(ATP_SV48, 14'h042);
  spaces[0] = new_space(ATP_SV39);
  spaces[1] = new_space(ATP_SV48);
  leaf_flags = '{
      PF_RA | PF_D | PF_U,
      PF_RWXAD,
      PF_V | PF_R | PF_W | PF_U | PF_D,
      PF_RWAD & ~PF_D | PF_U,
      PF_XA | PF_D | PF_U,
      PF_RWXAD | PF_U
  };
  min_checks = 0;

  for (int g = 0; g < 2; g++) begin
    skh_guest guest;
    skh_space vs;
    int variant;
    guest   = guests[g];
    vs      = spaces[g];
    variant = 0;
    for (int size = 0; size < 2; size++) begin
      foreach (leaf_flags[f]) begin
        bit [63:0] page;
        bit [63:0] gpa;
        bit [63:0] va;
        skh_ctx_t c;
        string tag;
        variant++;
        page = fix_final_gpa(guest, variant, size == 0 ? 64'h6_1000 : 64'h60_0000);
        gpa = page + (size == 0 ? 64'h0 : 64'h1_2000);
        va = vs.canonical(64'h0000_0000_6000_0000 + 64'(variant) * 64'h10_0000);
        tag = $sformatf("x%0d wide %s G leaf %h", guest.levels, size == 0 ? "4K" : "2M",
                        leaf_flags[f]);
        guest.map(page, wide_ppn | (size == 0 ? 44'h123 : 44'h400), size == 0 ? 12 : 21,
                  leaf_flags[f]);
        vs.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
        vs.map(va + 64'h1000, 44'(gpa >> 12), 12, PF_RA);
        c = guest.ctx(vs);
        case (f)
          0: begin
            fix_expect(data_lane(), c, va + 64'h28, SKH_ACC_STORE, FLT_GUEST_PAGE, tag,
                       "no W, store");
            fix_expect(data_lane(), c, va + 64'h30, SKH_ACC_LOAD, FLT_ACCESS, tag, "no W, load");
            fix_expect(LANE_ITLB, c, va + 64'h34, SKH_ACC_FETCH, FLT_GUEST_PAGE, tag,
                       "no X, fetch");
          end
          1: begin
            fix_expect(data_lane(), c, va + 64'h38, SKH_ACC_LOAD, FLT_GUEST_PAGE, tag,
                       "U clear, load");
          end
          2: begin
            fix_expect(data_lane(), c, va + 64'h40, SKH_ACC_LOAD, FLT_GUEST_PAGE, tag,
                       "A clear, load");
          end
          3: begin
            fix_expect(data_lane(), c, va + 64'h48, SKH_ACC_STORE, FLT_GUEST_PAGE, tag,
                       "D clear, store");
            fix_expect(data_lane(), c, va + 64'h50, SKH_ACC_LOAD, FLT_ACCESS, tag, "D clear, load");
          end
          4: begin
            fix_expect(data_lane(), c, va + 64'h58, SKH_ACC_LOAD, FLT_GUEST_PAGE, tag,
                       "X only, load");
            fix_expect(data_lane(), guest.ctx(vs, PRIV_S, 1'b0, 1'b0, 1'b1), va + 64'h60,
                       SKH_ACC_LOAD, FLT_ACCESS, tag, "X only, load with MXR");
            fix_expect(LANE_ITLB, c, va + 64'h64, SKH_ACC_FETCH, FLT_ACCESS, tag, "X only, fetch");
          end
          default: begin
            fix_expect(data_lane(), c, va + 64'h68, SKH_ACC_STORE, FLT_ACCESS, tag,
                       "all bits, store");
          end
        endcase
        fix_expect(data_lane(), c, va + 64'h1070, SKH_ACC_STORE, FLT_PAGE, tag,
                   "RO VS page, store");
        fix_expect(data_lane(), guest.ctx(null), gpa + 64'h78, SKH_ACC_STORE,
                   f == 5 ? FLT_ACCESS : FLT_GUEST_PAGE, tag, "vsatp Bare, store");
        fix_settle();

        if (f == 0) fix_same_walk(variant % CORES, c, va + 64'h80, FLT_GUEST_PAGE, FLT_ACCESS, tag);
      end
    end
  end
endtask

// Every miss buffer of one core misses the L1 and hits the L2. Another core
// warms the L2, so the measuring core's L1 has never held these pages.
task automatic test_l2_hit_burst();
  skh_space space;
  int latest;
  int hits;
  space = new_space(ATP_SV39);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  latest = 0;
  hits = 0;
  min_checks = 0;

  for (int round = 0; round < 4; round++) begin
    int core;
    int warm_core;
    bit [63:0] base;
    skh_lookup items[6];
    skh_lane_e lanes[6];
    core = round % 2 == 0 ? 0 : CORES - 1;
    warm_core = (core + 1) % CORES;
    base = 64'h0000_0000_7000_0000 + 64'(round) * 64'h10_0000;
    if (round < 2) lanes = '{LANE_DTLB0, LANE_DTLB1, LANE_ITLB, LANE_DTLB0, LANE_DTLB1, LANE_ITLB};
    else lanes = '{LANE_ITLB, LANE_DTLB1, LANE_DTLB0, LANE_ITLB, LANE_DTLB0, LANE_DTLB1};

    // Walks fill the L2
    for (int i = 0; i < 6; i++) space.map(base + 64'(i) * 64'h1000, data_ppn(12), 12, PF_RWXAD);
    for (int i = 0; i < 6; i++) begin
      void'(expect_fault(
          warm_core,
          i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1,
          space.ctx(),
          base + 64'(i) * 64'h1000,
          SKH_ACC_LOAD,
          FLT_NONE,
          "warm the L2"
      ));
    end
    wait_all_idle();
    wait_cycles(20);

    // One lookup a cycle, so no two of them meet in a bank in one cycle
    for (int i = 0; i < 6; i++) begin
      items[i] = expect_fault(
          core,
          lanes[i],
          space.ctx(),
          base + 64'(i) * 64'h1000 + 64'h40,
          lanes[i] == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD,
          FLT_NONE,
          "L2 hit"
      );
      items[i].max_latency = 8;
      @(posedge clk);
    end
    wait_all_idle();
    for (int i = 0; i < 6; i++) begin
      $display("l2_hit_burst: core %0d round %0d lookup %0d %s latency %0d cycles (bound 8)", core,
               round, i, lanes[i].name(), items[i].latency);
      if (items[i].latency <= 2) begin
        fail($sformatf(
             "answered in %0d cycles, so not an L1 miss: %s", items[i].latency, items[i].describe()
             ));
      end
      if (items[i].latency > latest) latest = items[i].latency;
      hits++;
    end
    min_checks += 12;
  end
  $display("l2_hit_burst: %0d L2 hits from six miss buffers at once, latest %0d cycles (bound 8)",
           hits, latest);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
endtask

// One core keeps every miss buffer busy with walks well past its miss-queue
// cap, beside lighter traffic of the others. Every lookup is answered once.
task automatic test_l2_cap_walks();
  skh_space spaces[2];
  bit [63:0] pages[$];
  int lookups[CORES];
  spaces[0] = new_space(ATP_SV39);
  spaces[1] = new_space(ATP_SV48);
  home.latency = 150;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  for (int i = 0; i < 48; i++) begin
    bit [63:0] va;
    va = 64'h0000_0000_2000_0000 + 64'(i) * 64'h3000;
    if (i % 8 != 7) spaces[i%2].map(va, data_ppn(12), 12, i % 5 == 0 ? PF_RA : PF_RWXAD);
    pages.push_back(va);
  end

  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 96; i++) begin
      int page;
      skh_lane_e lane;
      skh_acc_e acc;
      page = (i * 7 + round * 5) % pages.size();
      lane = skh_lane_e'(i % 3);
      acc  = lane == LANE_ITLB ? SKH_ACC_FETCH : i % 4 == 1 ? SKH_ACC_STORE : SKH_ACC_LOAD;
      void'(cores[0].lookup(lane, spaces[page%2].ctx(), pages[page] + 64'(i % 64) * 8, acc));
      lookups[0]++;
    end
    for (int c = 1; c < CORES; c++) begin
      for (int i = 0; i < 12; i++) begin
        int page;
        page = (i * 11 + c * 3 + round) % pages.size();
        void'(cores[c].lookup(
            i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1,
            spaces[page%2].ctx(),
            pages[page] + 64'(c) * 64,
            SKH_ACC_LOAD
        ));
        lookups[c]++;
      end
    end
    wait_all_idle();
  end

  for (int c = 0; c < CORES; c++) begin
    if (cores[c].issued != lookups[c] || cores[c].answered != lookups[c]) begin
      fail($sformatf(
           "core %0d: %0d lookups made, %0d accepted, %0d answered",
           c,
           lookups[c],
           cores[c].issued,
           cores[c].answered
           ));
    end
  end
  $display("l2_cap_walks: core 0 made %0d lookups, %0d answered, slowest answer %0d cycles",
           lookups[0], cores[0].answered, scoreboard.max_walk_latency);
  home.latency = 60;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
  min_checks = 0;
  for (int c = 0; c < CORES; c++) min_checks += lookups[c];
endtask

// Two accesses accepted in one cycle take effect lane 0 first
int lane_pairs;
int lane_pairs_together;

task automatic lane_pair(int core, bit store0, bit [47:0] pa0, bit [63:0] value0, bit store1,
                         bit [47:0] pa1, bit [63:0] value1, output skh_tx_access first,
                         output skh_tx_access second);
  first  = tx_cores[core].post(store0, pa0, 3, value0, 0, "lane 0 of a pair");
  second = tx_cores[core].post(store1, pa1, 3, value1, 1, "lane 1 of a pair");
  tx_cores[core].access_wait(first);
  tx_cores[core].access_wait(second);
  lane_pairs++;
  if (first.accepted && second.accepted && first.accept_cycle == second.accept_cycle) begin
    lane_pairs_together++;
  end
endtask

task automatic drain_quietly();
  wait_all_idle();
  wait_cycles(200);
  while (!home.idle()) @(posedge clk);
endtask

// Stores to whole words on lane 0 of a new line and lane 1 of the same or
// the next line, count lines of the write set
task automatic lane_fill(int core, bit [47:0] base, int lines, int split_at, int split_lines);
  skh_tx_access first;
  skh_tx_access second;
  for (int i = 0; i < lines; i++) begin
    bit [47:0] line;
    int word;
    line = base + 48'(i * 64);
    word = i % 4;
    lane_pair(core, 1'b1, line + 48'(8 * word), random_word(), 1'b1, line + 48'(32 + 8 * word),
              random_word(), first, second);
  end
  for (int i = 0; i < split_lines; i += 2) begin
    bit [47:0] line;
    int index;
    index = split_at + i;
    line  = base + 48'(index * 64);
    lane_pair(core, 1'b1, line + 48'(16), random_word(), 1'b1, line + 48'(64 + 40), random_word(),
              first, second);
  end
endtask

task automatic test_tx_lane_same_line();
  int core;
  core = 0;
  lane_pairs = 0;
  lane_pairs_together = 0;
  home.rsp_gap_percent = 0;
  tx_cores[core].gap_percent = 0;
  tx_cores[core].pair_lanes = 1'b1;

  // A lane-0 load answered CACHE reads the data cache while the lane-1 store's
  // ReadUnique is out. The caches keep their copies a while, so that read
  // does not go to the home and conflict with the core's own speculative line.
  home.inval_cycles = 16;

  // Every pair of loads and stores, to one word, to one line and to two lines
  for (int kinds = 0; kinds < 4; kinds++) begin
    for (int placement = 0; placement < 3; placement++) begin
      bit store0;
      bit store1;
      bit [47:0] base;
      bit [47:0] pa0;
      bit [47:0] pa1;
      bit [63:0] value0;
      bit [63:0] value1;
      bit [63:0] old0;
      bit [63:0] old1;
      bit [63:0] final0;
      bit [63:0] final1;
      bit [1:0] status;
      int events;
      string what;
      skh_tx_access first;
      skh_tx_access second;
      skh_tx_access check0;
      skh_tx_access check1;
      store0 = kinds[1];
      store1 = kinds[0];
      base = tx_area(2);
      pa0 = base + 48'(8 * kinds + 8);
      pa1 = placement == 0 ? pa0 : placement == 1 ? pa0 + 48'(32) : base + 48'(64 + 8 * kinds);
      old0 = tx_model.gold_word(pa0);
      old1 = tx_model.gold_word(pa1);
      value0 = random_word();
      value1 = random_word();
      what = $sformatf(
          "%s on lane 0, %s on lane 1, %s",
          store0 ? "store" : "load",
          store1 ? "store" : "load",
          placement == 0 ? "one word" : placement == 1 ? "one line" : "two lines"
      );
      tx_cores[core].plain_load(pa0, old0);
      tx_cores[core].plain_load(pa1, old1);
      events = tx_cores[core].abort_events;
      tx_cores[core].begin_tx();
      lane_pair(core, store0, pa0, value0, store1, pa1, value1, first, second);

      // Lane 0 takes effect first
      if (!store0 && tx_core_value(first) != old0) begin
        fail($sformatf("%s: lane-0 load read %h, the word held %h", what, tx_core_value(first), old0
             ));
      end
      if (store0 && !store1 && placement < 2) begin
        if (second.status != TXR_DATA) begin
          fail($sformatf(
               "%s: lane-1 load of a written line answered %0d, not DATA", what, second.status));
        end
        if (tx_core_value(second) != (placement == 0 ? value0 : old1)) begin
          fail($sformatf(
               "%s: lane-1 load read %h, the test wants %h",
               what,
               tx_core_value(
                   second
               ),
               placement == 0 ? value0 : old1
               ));
        end
      end
      if (!store1 && placement == 2 && tx_core_value(second) != old1) begin
        fail($sformatf(
             "%s: lane-1 load read %h, the word held %h", what, tx_core_value(second), old1));
      end

      // Read back inside the transaction, then commit
      final0 = store0 ? value0 : old0;
      if (store1 && placement == 0) final0 = value1;
      final1 = placement == 0 ? final0 : store1 ? value1 : old1;
      lane_pair(core, 1'b0, pa0, 0, 1'b0, pa1, 0, check0, check1);
      if (tx_core_value(check0) != final0 || tx_core_value(check1) != final1) begin
        fail($sformatf(
             "%s: read back %h and %h, the test wants %h and %h",
             what,
             tx_core_value(
                 check0
             ),
             tx_core_value(
                 check1
             ),
             final0,
             final1
             ));
      end
      tx_cores[core].end_tx(status);
      expect_status(core, status, TXST_OK, {"END after ", what});
      expect_no_abort(core, events, what);
      expect_word(1, pa0, final0, {what, ", lane-0 word"});
      expect_word(2 % CORES, pa1, final1, {what, ", lane-1 word"});
    end
  end
  home.inval_cycles = 0;
  drain_quietly();

  // Two stores to one new line take one write-set line, so 32 lines fit
  begin
    bit [47:0] base;
    bit [1:0] status;
    int events;
    base   = tx_area(32);
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    lane_fill(core, base, 32, 0, 0);
    tx_cores[core].end_tx(status);
    expect_status(core, status, TXST_OK, "END with 32 lines written by pairs");
    expect_no_abort(core, events, "32 lines written by pairs");
    for (int i = 0; i < 32; i += 5) begin
      bit [47:0] pa;
      int offset;
      offset = i * 64 + 8 * (i % 4);
      pa = base + 48'(offset);
      expect_word(1, pa, tx_model.gold_word(pa), "lane-0 word of a pair");
      expect_word(1, pa + 48'd32, tx_model.gold_word(pa + 48'd32), "lane-1 word of a pair");
    end
    drain_quietly();
  end

  // Two stores to two new lines in one cycle take two: 30 + 2 fit, 31 + 2 do not
  for (int shared = 30; shared <= 31; shared++) begin
    bit [47:0] base;
    bit [1:0] status;
    int events;
    base   = tx_area(33);
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    lane_fill(core, base, shared, shared, 2);
    if (shared == 30) begin
      tx_cores[core].end_tx(status);
      expect_status(core, status, TXST_OK, "END with 30 lines and a pair of new lines");
      expect_no_abort(core, events, "30 lines and a pair of new lines");
      expect_word(1, base + 48'(30 * 64 + 16), tx_model.gold_word(base + 48'(30 * 64 + 16)),
                  "lane-0 word of a pair of new lines");
      expect_word(1, base + 48'(31 * 64 + 40), tx_model.gold_word(base + 48'(31 * 64 + 40)),
                  "lane-1 word of a pair of new lines");
    end else begin
      tx_cores[core].settle();
      expect_abort(core, events, ABR_WRITE_CAP, "31 lines and a pair of new lines");
      expect_word(1, base + 48'(31 * 64 + 16), tx_model.gold_word(base + 48'(31 * 64 + 16)),
                  "line of the aborted pair");
    end
    drain_quietly();
  end

  // A pair of a held line and a new one after 32 lines
  begin
    bit [47:0] base;
    skh_tx_access first;
    skh_tx_access second;
    int events;
    base   = tx_area(33);
    events = tx_cores[core].abort_events;
    tx_cores[core].begin_tx();
    lane_fill(core, base, 32, 0, 0);
    lane_pair(core, 1'b1, base + 48'(56), random_word(), 1'b1, base + 48'(32 * 64), random_word(),
              first, second);
    tx_cores[core].settle();
    expect_abort(core, events, ABR_WRITE_CAP, "a held line and a 33rd line in one pair");
  end

  $display("tx_lane_same_line: %0d pairs, %0d accepted in one cycle", lane_pairs,
           lane_pairs_together);
  if (lane_pairs_together * 10 < lane_pairs * 9) begin
    fail($sformatf(
         "only %0d of %0d pairs were accepted in one cycle", lane_pairs_together, lane_pairs));
  end
  tx_cores[core].pair_lanes = 1'b0;
  home.rsp_gap_percent = 20;
  drain_and_compare();
endtask

function automatic bit [63:0] tx_core_value(skh_tx_access access);
  return skh_tx_core::loaded(access);
endfunction

// One line watched on the cluster channels: the probe's snoop and its
// answer, the block's WriteBack and its completion, and the core's ReadUnique
bit pin_watch;
bit pin_writeback_watch;
bit [41:0] pin_line;
int pin_core;
int pin_snoops;
int pin_writebacks;
int pin_uniques;
int pin_beats;
bit [5:0] pin_snoop_id;
bit [9:0] pin_writeback_id;
bit [1:0] pin_response;
bit [511:0] pin_data;
longint unsigned pin_snoop_cycle;
longint unsigned pin_answer_cycle;
longint unsigned pin_last_beat_cycle;
longint unsigned pin_writeback_cycle;
longint unsigned pin_done_cycle;
longint unsigned pin_unique_cycle;

function automatic void pin_start(bit [47:0] pa, int core);
  pin_line = pa[47:6];
  pin_core = core;
  pin_snoops = 0;
  pin_writebacks = 0;
  pin_uniques = 0;
  pin_beats = 0;
  pin_response = SRSP_RETRY;
  pin_data = '0;
  pin_snoop_cycle = 0;
  pin_answer_cycle = 0;
  pin_writeback_cycle = 0;
  pin_done_cycle = 0;
  pin_unique_cycle = 0;
  pin_writeback_watch = 1'b1;
  pin_watch = 1'b1;
endfunction

always @(posedge clk) begin
  if (pin_watch && rst_n === 1'b1) begin
    if (cluster.req_valid === 1'b1 && cluster.req_addr[47:6] == pin_line) begin
      if (cluster.req_op == REQ_WRITE_BACK && pin_writeback_watch) begin
        pin_writebacks++;
        if (pin_writebacks == 1) begin
          pin_writeback_cycle = cycle;
          pin_writeback_id = cluster.req_txid;
        end
      end
      if (cluster.req_op == REQ_READ_UNIQUE && int'(cluster.req_src) == pin_core) begin
        pin_uniques++;
        if (pin_uniques == 1) pin_unique_cycle = cycle;
      end
    end
    if (cluster.rsp_valid === 1'b1 && cluster.rsp_op == RSP_WB_DONE && pin_writebacks > 0 &&
        pin_done_cycle == 0 && cluster.rsp_txid == pin_writeback_id) begin
      pin_done_cycle = cycle;
    end
    if (cluster.snp_valid === 1'b1 && cluster.snp_line == pin_line &&
        int'(cluster.snp_src) == AGENT_PROBE) begin
      pin_snoops++;
      pin_snoop_cycle = cycle;
      pin_snoop_id = cluster.snp_id;
    end
    if (cluster.srsp_valid === 1'b1 && pin_snoops == 1 && cluster.srsp_id == pin_snoop_id &&
        (pin_beats == 0 || pin_response == SRSP_ACK_DATA && pin_beats < 2)) begin
      if (pin_beats == 0) begin
        pin_response = cluster.srsp_resp;
        pin_answer_cycle = cycle;
      end
      if (cluster.srsp_resp == SRSP_ACK_DATA) begin
        pin_data[int'(cluster.srsp_beat)*256+:256] = cluster.srsp_data;
      end
      pin_last_beat_cycle = cycle;
      pin_beats++;
    end
  end
end

// A snoop to a committed line while a store of the next transaction waits
// for that entry. The probe's request reaches the home ahead of the
// WriteBack, which then goes out freely, has its completion held, or cannot go
// for want of WDAT credits. In late rounds the request comes after the
// WriteBack. In overlap rounds it comes after the WriteBack is performed but
// before WriteBack done, which is let go while the snoop is in the block. In
// crowded rounds three more committed lines of the core are snooped just
// ahead of it, so its data waits for theirs on SRSP.
localparam int PIN_EARLY = 0;
localparam int PIN_HELD = 1;
localparam int PIN_LATE = 2;
localparam int PIN_STARVED = 3;
localparam int PIN_OVERLAP = 4;
localparam int PIN_CROWD = 5;

int pin_freed_at_answer[3];
int pin_freed_at_done  [3];

task automatic pin_round(int core, bit [1:0] snoop, int timing, int delay, int hold);
  bit [47:0] x;
  bit [47:0] crowd;
  bit [63:0] crowd_words[3];
  bit [511:0] crowd_data[3];
  int crowd_done;
  bit [47:0] pas[$];
  bit [63:0] values[$];
  bit [63:0] committed[8];
  bit [63:0] stored[2];
  bit [511:0] probe_data;
  bit probe_done;
  bit [2:0] request;
  bit [1:0] status;
  bit freed_at_answer;
  int events;
  int waited;
  string what;
  skh_tx_access stores[2];
  string timings[6] = '{
      "queued ahead of the WriteBack",
      "queued ahead of the WriteBack",
      "after the WriteBack",
      "queued ahead of a WriteBack without WDAT credits",
      "between the WriteBack and its completion",
      "between the WriteBack and its completion, behind three other snoops"
  };

  // The crowd lines sit below x, so the home snoops them first
  crowd = tx_area(3);
  x = tx_area(1);
  crowd_done = 0;
  request = snoop == SNP_ONCE ? REQ_READ_ONCE : snoop == SNP_SHARED ? REQ_READ_SHARED :
      REQ_READ_UNIQUE;
  what = $sformatf(
      "%s, %s, delay %0d%s",
      snoop == SNP_ONCE ? "SnpOnce" : snoop == SNP_SHARED ? "SnpShared" : "SnpUnique",
      timings[timing],
      delay,
      timing == PIN_HELD ? $sformatf(
          ", completion held %0d cycles after the snoop answer", hold
      ) : timing >= PIN_OVERLAP ? $sformatf(
          ", WriteBack done %0d cycles after the snoop", hold
      ) : ""
  );
  for (int w = 0; w < 8; w += 2) begin
    pas.push_back(x + 48'(8 * w + (w == 6 ? 8 : 0)));
    values.push_back(random_word());
  end
  stored[0]  = random_word();
  stored[1]  = random_word();
  probe_done = 1'b0;

  // Spend the block's WDAT credits on another core's drain and hold the returns
  if (timing == PIN_STARVED) begin
    bit [47:0] other;
    while (!home.idle() || home.block_wdat_credits != home.wdat_credits ||
           home.block_req_credits != home.req_credits)
    @(posedge clk);
    home.credit_hold = 1'b1;
    other = tx_area(home.wdat_credits / 2);
    pas.delete();
    for (int i = 0; i < home.wdat_credits / 2; i++) pas.push_back(other + 48'(i * 64));
    values.delete();
    for (int i = 0; i < home.wdat_credits / 2; i++) values.push_back(random_word());
    commit_words((core + 3) % CORES, pas, values);
    while (!home.idle()) @(posedge clk);
    if (home.block_wdat_credits != 0)
      fail($sformatf("%s: block still holds %0d WDAT credits", what, home.block_wdat_credits));
    pas.delete();
    values.delete();
    for (int w = 0; w < 8; w += 2) begin
      pas.push_back(x + 48'(8 * w + (w == 6 ? 8 : 0)));
      values.push_back(random_word());
    end
  end

  // The first transaction owns the line, then the probe's request and END go together
  events = tx_cores[core].abort_events;
  tx_cores[core].begin_tx();
  foreach (pas[i]) void'(tx_cores[core].post(1'b1, pas[i], 3, values[i]));
  if (timing == PIN_CROWD) begin
    for (int i = 0; i < 3; i++) begin
      crowd_words[i] = random_word();
      void'(tx_cores[core].post(1'b1, crowd + 48'(72 * i), 3, crowd_words[i]));
    end
  end
  tx_cores[core].wait_accesses();
  wait_cycles(home.latency + 40);
  pin_start(x, core);
  if (timing >= PIN_OVERLAP) begin
    home.early_writeback_lines[x[47:6]] = 1'b1;
    home.hold_done_lines[x[47:6]] = 1'b1;
    for (int i = 0; i < 3; i++) begin
      home.early_writeback_lines[crowd[47:6]+42'(i)] = 1'b1;
      home.hold_done_lines[crowd[47:6]+42'(i)] = 1'b1;
    end
  end
  if (timing != PIN_LATE && timing < PIN_OVERLAP) begin
    home.inval_cycles = delay;
    if (timing == PIN_HELD) home.hold_lines[x[47:6]] = 1'b1;
    fork
      begin
        probe.read(request, x, probe_data);
        probe_done = 1'b1;
      end
    join_none
    wait_cycles(2);
    home.inval_cycles = 0;
  end
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, {"END of the first transaction, ", what});
  expect_no_abort(core, events, {"first transaction, ", what});
  for (int w = 0; w < 8; w++) committed[w] = tx_model.gold_word(x + 48'(8 * w));
  for (int i = 0; i < 3; i++) crowd_words[i] = tx_model.gold_word(crowd + 48'(72 * i));

  // The next transaction stores to both halves of the line and waits for the entry
  tx_cores[core].begin_tx();
  stores[0] = tx_cores[core].post(1'b1, x + 48'(8), 3, stored[0], 0, "waiting store, beat 0");
  stores[1] = tx_cores[core].post(1'b1, x + 48'(48), 3, stored[1], 1, "waiting store, beat 1");
  case (timing)
    PIN_LATE, PIN_OVERLAP, PIN_CROWD: begin
      while (pin_writebacks == 0) @(posedge clk);
      wait_cycles(delay);
      if (timing == PIN_CROWD) begin
        wait_cycles(home.latency + 10);
        for (int i = 0; i < 3; i++) begin
          fork
            automatic int index = i;
            begin
              probe.read(request, crowd + 48'(64 * index), crowd_data[index]);
              crowd_done++;
            end
          join_none
        end
      end
      fork
        begin
          probe.read(request, x, probe_data);
          probe_done = 1'b1;
        end
      join_none
      if (timing >= PIN_OVERLAP) begin
        while (pin_snoops == 0) @(posedge clk);
        wait_cycles(hold);
        home.hold_done_lines.delete(x[47:6]);
        for (int i = 0; i < 3; i++) home.hold_done_lines.delete(crowd[47:6] + 42'(i));
      end
    end
    PIN_HELD: begin
      while (pin_beats == 0) @(posedge clk);
      wait_cycles(hold);
      home.hold_lines.delete(x[47:6]);
    end
    PIN_STARVED: begin
      while (pin_beats == 0) @(posedge clk);
      waited = 0;
      while (snoop != SNP_ONCE && pin_uniques == 0 && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      if (snoop == SNP_ONCE) wait_cycles(40);
      else if (pin_uniques == 0)
        fail($sformatf("%s: no ReadUnique %0d cycles after the snoop answer", what, waited));
      home.credit_hold = 1'b0;
    end
    default: ;
  endcase
  while (!probe_done || timing == PIN_CROWD && crowd_done < 3) @(posedge clk);
  tx_cores[core].wait_accesses();
  pin_writeback_watch = 1'b0;
  tx_cores[core].end_tx(status);
  expect_status(core, status, TXST_OK, {"END of the second transaction, ", what});
  expect_no_abort(core, events, {"second transaction, ", what});
  wait_all_idle();
  while (!home.idle()) @(posedge clk);
  pin_watch = 1'b0;
  home.early_writeback_lines.delete(x[47:6]);
  for (int i = 0; i < 3; i++) home.early_writeback_lines.delete(crowd[47:6] + 42'(i));

  // The snoop: exactly one, with the committed line when it came ahead of the drain
  if (pin_snoops != 1) fail($sformatf("%s: %0d probe snoops seen", what, pin_snoops));
  if (timing != PIN_LATE) begin
    if (pin_response != SRSP_ACK_DATA || pin_beats != 2 || pin_last_beat_cycle !=
        pin_answer_cycle + 1) begin
      fail($sformatf(
           "%s: snoop answered %0d in %0d beats, the test wants ACK_DATA in two",
           what,
           pin_response,
           pin_beats
           ));
    end
    for (int w = 0; w < 8; w++) begin
      if (pin_data[w*64+:64] != committed[w]) begin
        fail($sformatf(
             "%s: ACK_DATA word %0d is %h, the committed line holds %h",
             what,
             w,
             pin_data[w*64+:64],
             committed[w]
             ));
      end
    end
  end else if (pin_response != SRSP_ACK) begin
    fail($sformatf("%s: snoop after the drain answered %0d, not ACK", what, pin_response));
  end
  for (int w = 0; w < 8; w++) begin
    if (probe_data[w*64+:64] != committed[w]) begin
      fail($sformatf(
           "%s: probe read word %0d as %h, the committed line holds %h",
           what,
           w,
           probe_data[w*64+:64],
           committed[w]
           ));
    end
  end

  // The waiting stores take a new entry once the old one is freed, and only then
  if (pin_uniques != 1) fail($sformatf("%s: %0d ReadUniques for the line", what, pin_uniques));
  if (timing == PIN_CROWD) begin
    for (int i = 0; i < 3; i++) begin
      if (crowd_data[i][64*i+:64] != crowd_words[i]) begin
        fail($sformatf(
             "%s: probe read %h from crowd line %0d, the committed word is %h",
             what,
             crowd_data[i][64*i+:64],
             i,
             crowd_words[i]
             ));
      end
    end
  end
  freed_at_answer = pin_done_cycle == 0 || pin_unique_cycle < pin_done_cycle;
  if (timing >= PIN_OVERLAP) begin
    if (pin_done_cycle == 0 || pin_unique_cycle <= pin_done_cycle) begin
      fail($sformatf(
           "%s: ReadUnique at cycle %0d, WriteBack completion at %0d",
           what,
           pin_unique_cycle,
           pin_done_cycle
           ));
    end
  end else if (timing == PIN_LATE || snoop == SNP_ONCE) begin
    if (pin_done_cycle == 0 || pin_unique_cycle <= pin_done_cycle) begin
      fail($sformatf(
           "%s: ReadUnique at cycle %0d, WriteBack completion at %0d",
           what,
           pin_unique_cycle,
           pin_done_cycle
           ));
    end
    foreach (stores[i]) begin
      if (stores[i].answer_cycle <= pin_done_cycle) begin
        fail($sformatf(
             "%s: %s answered at cycle %0d, before the WriteBack completion at %0d",
             what,
             stores[i].describe(),
             stores[i].answer_cycle,
             pin_done_cycle
             ));
      end
    end
  end else begin
    if (pin_unique_cycle <= pin_answer_cycle + 1) begin
      fail($sformatf(
           "%s: ReadUnique at cycle %0d, with the snoop answer at %0d",
           what,
           pin_unique_cycle,
           pin_answer_cycle
           ));
    end
    foreach (stores[i]) begin
      if (stores[i].answer_cycle <= pin_answer_cycle) begin
        fail($sformatf(
             "%s: %s answered at cycle %0d, before the snoop answer at %0d",
             what,
             stores[i].describe(),
             stores[i].answer_cycle,
             pin_answer_cycle
             ));
      end
    end
    if (timing == PIN_STARVED && !freed_at_answer) begin
      fail($sformatf("%s: the waiting stores waited for a WriteBack that could not be sent", what));
    end
    if (timing != PIN_STARVED) begin
      if (freed_at_answer) pin_freed_at_answer[snoop]++;
      else pin_freed_at_done[snoop]++;
    end
  end

  // Memory holds the committed line with the second transaction on top
  committed[1] = stored[0];
  committed[6] = stored[1];
  for (int w = 0; w < 8; w++) begin
    expect_word((core + 1 + w) % CORES, x + 48'(8 * w), committed[w], {what, ", final word"});
  end
  $display(
      "tx_snoop_data_pin: %s: snoop %0d, answer %0d, first WriteBack %0d (%0d sent), done %0d, ReadUnique %0d, stores %0d and %0d%s",
      what, pin_snoop_cycle, pin_answer_cycle, pin_writeback_cycle, pin_writebacks, pin_done_cycle,
      pin_unique_cycle, stores[0].answer_cycle, stores[1].answer_cycle,
      stores[0].accept_cycle < pin_snoop_cycle ? "" : ", stores came after the snoop");
endtask

task automatic test_tx_snoop_data_pin();
  home.rsp_gap_percent = 0;
  for (int snoop = int'(SNP_ONCE); snoop <= int'(SNP_UNIQUE); snoop++) begin
    for (int delay = 8; delay <= 32; delay += 2) pin_round(3, 2'(snoop), PIN_STARVED, delay, 0);
    for (int delay = 4; delay <= 40; delay += 4)
    pin_round(delay % CORES, 2'(snoop), PIN_EARLY, delay, 0);
    for (int hold = 0; hold <= 200; hold += 100) pin_round(1, 2'(snoop), PIN_HELD, 24, hold);
    for (int delay = 0; delay <= 8; delay += 4) pin_round(2, 2'(snoop), PIN_LATE, delay, 0);
    for (int done = 0; done <= 14; done++) pin_round(done % CORES, 2'(snoop), PIN_OVERLAP, 0, done);
    for (int done = 0; done <= 20; done += 2)
    pin_round(done % CORES, 2'(snoop), PIN_CROWD, 0, done);
  end

  // Whether a snoop frees an entry whose WriteBack is already out is left open
  for (int snoop = int'(SNP_SHARED); snoop <= int'(SNP_UNIQUE); snoop++) begin
    $display(
        "tx_snoop_data_pin: snoop type %0d with the WriteBack out: entry freed at the snoop answer %0d times, at the WriteBack completion %0d times",
        snoop, pin_freed_at_answer[snoop], pin_freed_at_done[snoop]);
  end
  home.rsp_gap_percent = 20;
  drain_and_compare();
endtask
