// Top-level tests, included in tb_top

// Data pages are taken from here upward, aligned to their size. The region
// starts at 1 TiB so that Sv39x4 guests can map it one to one.
localparam bit [47:0] DATA_BASE = 48'h0100_0000_0000;
bit [47:0] next_data_pa = DATA_BASE;

function automatic bit [43:0] data_ppn(int size_log2);
  bit [47:0] size;
  bit [47:0] base;
  size = 48'd1 << size_log2;
  base = (next_data_pa + size - 1) & ~(size - 1);
  next_data_pa = base + size;
  return 44'(base >> 12);
endfunction

function automatic bit [47:0] page_pa(bit [43:0] ppn, int size_log2, bit [63:0] va);
  bit [47:0] mask;
  mask = (48'd1 << size_log2) - 1;
  return (48'(ppn) << 12) | (va[47:0] & mask);
endfunction

function automatic skh_lookup expect_fault(int core, skh_lane_e lane, skh_ctx_t lookup_ctx,
                                           bit [63:0] va, skh_acc_e acc, bit [1:0] fault,
                                           string label = "");
  skh_lookup item;
  item = cores[core].lookup(lane, lookup_ctx, va, acc);
  item.want_fault = int'(fault);
  item.label = label;
  return item;
endfunction

function automatic skh_lookup expect_pa(int core, skh_lane_e lane, skh_ctx_t lookup_ctx,
                                        bit [63:0] va, skh_acc_e acc, bit [47:0] pa,
                                        string label = "");
  skh_lookup item;
  item = cores[core].lookup(lane, lookup_ctx, va, acc);
  item.want_fault = int'(FLT_NONE);
  item.want_pa_set = 1'b1;
  item.want_pa = pa;
  item.label = label;
  return item;
endfunction

function automatic skh_lane_e data_lane();
  return chance(50) ? LANE_DTLB0 : LANE_DTLB1;
endfunction

task automatic run_test(string name);
  case (name)
    "xlate_sizes": test_xlate_sizes();
    "faults": test_faults();
    "bypass": test_bypass();
    "dual_lane": test_dual_lane();
    "refill_race": test_refill_race();
    "miss_merge": test_miss_merge();
    "walker_quota": test_walker_quota();
    "credit_starve": test_credit_starve();
    "reset_traffic": test_reset_traffic();
    "latency": test_latency();
    "idle_ports": test_idle_ports();
    "port_widths": test_port_widths();
    "snoop_ack": test_snoop_ack();
    "random": test_random();
    "two_stage": test_two_stage();
    "fault_order": test_fault_order();
    default: hand_test_to(TESTS_TX);
  endcase
endtask

// Sv39 and Sv48, every page size, every access kind, misses then hits
task automatic test_xlate_sizes();
  bit [3:0] modes[2] = '{ATP_SV39, ATP_SV48};
  foreach (modes[m]) begin
    skh_space space;
    bit [63:0] vas[$];
    int sizes[$];
    bit [43:0] ppns[$];
    bit [7:0] flags[$];
    space = new_space(modes[m]);
    if (modes[m] == ATP_SV39) begin
      vas = '{
          64'h0000_0000_1234_5000,
          64'h0000_0000_4060_0000,
          64'h0000_0000_8000_0000,
          64'hffff_ffc0_1234_5000,
          64'hffff_fffe_0020_0000,
          64'hffff_ffff_c000_0000,
          64'h0000_0000_0000_1000,
          64'h0000_0000_0220_0000
      };
    end else begin
      vas = '{
          64'h0000_7f12_3456_7000,
          64'h0000_0012_3460_0000,
          64'h0000_0040_8000_0000,
          64'hffff_8000_1234_5000,
          64'hffff_ff80_0060_0000,
          64'hffff_ffff_c000_0000,
          64'h0000_0000_0000_1000,
          64'h0000_4000_0020_0000
      };
    end
    sizes = '{12, 21, 30, 12, 21, 30, 12, 21};
    flags = '{
        PF_RWXAD,
        PF_RWXAD,
        PF_RWXAD,
        PF_RWXAD,
        PF_RWXAD,
        PF_RWXAD,
        PF_RWXAD | PF_U,
        PF_RWXAD | PF_U
    };
    foreach (vas[i]) begin
      ppns.push_back(data_ppn(sizes[i]));
      space.map(vas[i], ppns[i], sizes[i], flags[i]);
    end

    // Every core translates every page twice, so the second pass hits
    for (int pass = 0; pass < 2; pass++) begin
      for (int c = 0; c < CORES; c++) begin
        foreach (vas[i]) begin
          bit [1:0] priv;
          bit [63:0] va;
          bit [63:0] offset;
          skh_ctx_t lookup_ctx;
          priv = flags[i][4] ? PRIV_U : PRIV_S;
          lookup_ctx = space.ctx(priv);
          offset = {$urandom, $urandom} & ((64'd1 << sizes[i]) - 1);
          va = vas[i] | offset;
          void'(expect_pa(
              c, data_lane(), lookup_ctx, va, SKH_ACC_LOAD, page_pa(ppns[i], sizes[i], va), "load"
          ));
          va = vas[i] | (offset ^ 64'h8);
          void'(expect_pa(
              c, data_lane(), lookup_ctx, va, SKH_ACC_STORE, page_pa(ppns[i], sizes[i], va), "store"
          ));
          va = vas[i] | (offset & ~64'h3);
          void'(expect_pa(
              c, LANE_ITLB, lookup_ctx, va, SKH_ACC_FETCH, page_pa(ppns[i], sizes[i], va), "fetch"
          ));
        end
      end
      wait_all_idle();
    end
  end
  min_checks = 2 * 2 * 8 * 3 * CORES;
endtask

// Every walk fault, each asked twice because faults are never cached
task automatic test_faults();
  skh_space space;
  skh_space space48;
  skh_space error_space;
  skh_ctx_t s_ctx;
  skh_ctx_t s_sum;
  skh_ctx_t s_mxr;
  skh_ctx_t u_ctx;
  bit [63:0] va;
  bit [63:0] pte;
  int core;

  space   = new_space(ATP_SV39);
  space48 = new_space(ATP_SV48);
  s_ctx   = space.ctx(PRIV_S);
  s_sum   = space.ctx(PRIV_S, 1'b1, 1'b0);
  s_mxr   = space.ctx(PRIV_S, 1'b0, 1'b1);
  u_ctx   = space.ctx(PRIV_U);

  for (int pass = 0; pass < 2; pass++) begin
    core = pass % CORES;

    // Invalid leaf and invalid pointer
    va   = 64'h0000_0000_0010_0000;
    if (pass == 0) space.set_pte(va, 0, {10'b0, 44'(data_ppn(12)), 2'b00, PF_RWXAD & ~PF_V});
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_PAGE, "invalid leaf"));
    void'(expect_fault(core, LANE_ITLB, s_ctx, va, SKH_ACC_FETCH, FLT_PAGE, "invalid leaf"));
    va = 64'h0000_0000_0620_0000;
    if (pass == 0) space.set_pte(va, 1, 64'h0);
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_STORE, FLT_PAGE, "invalid pointer"));

    // W without R
    va = 64'h0000_0000_0010_1000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_V | PF_W | PF_A | PF_D);
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_PAGE, "W without R"));
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_STORE, FLT_PAGE, "W without R"));
    va = 64'h0000_0000_0010_2000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_V | PF_W | PF_X | PF_A | PF_D);
    void'(expect_fault(core, LANE_ITLB, s_ctx, va, SKH_ACC_FETCH, FLT_PAGE, "WX without R"));

    // Reserved bits, PBMT and N
    for (int b = 0; b < 4; b++) begin
      int bit_index;
      bit_index = b == 0 ? 54 : b == 1 ? 60 : b == 2 ? 61 : 63;
      va = 64'h0000_0000_0011_0000 + 64'(b) * 64'h1000;
      if (pass == 0) begin
        pte = {10'b0, 44'(data_ppn(12)), 2'b00, PF_RWXAD};
        pte[bit_index] = 1'b1;
        space.set_pte(va, 0, pte);
      end
      void'(expect_fault(
          core,
          data_lane(),
          s_ctx,
          va,
          SKH_ACC_LOAD,
          FLT_PAGE,
          $sformatf(
              "PTE bit %0d set", bit_index)
      ));
    end
    va = 64'h0000_0000_0c00_0000;
    if (pass == 0) begin
      pte = {10'b0, 44'(data_ppn(21)), 2'b00, PF_RWXAD};
      pte[55] = 1'b1;
      space.set_pte(va, 1, pte);
    end
    void'(expect_fault(
        core,
        data_lane(),
        s_ctx,
        va + 64'h1_2340,
        SKH_ACC_LOAD,
        FLT_PAGE,
        "reserved bit in a superpage"
    ));

    // Misaligned superpages
    va = 64'h0000_0000_0a00_0000;
    if (pass == 0) space.map(va, data_ppn(21) | 44'h1, 21, PF_RWXAD);
    void'(expect_fault(
        core, data_lane(), s_ctx, va + 64'h1_0000, SKH_ACC_LOAD, FLT_PAGE, "misaligned 2 MiB page"
    ));
    va = 64'h0000_0001_c000_0000;
    if (pass == 0) space.map(va, data_ppn(30) | 44'h200, 30, PF_RWXAD);
    void'(expect_fault(
        core, LANE_ITLB, s_ctx, va + 64'h30_0000, SKH_ACC_FETCH, FLT_PAGE, "misaligned 1 GiB page"
    ));

    // Pointer at the last level, pointer with A, D or U
    va = 64'h0000_0000_0012_0000;
    if (pass == 0) space.set_pte(va, 0, {10'b0, 44'(data_ppn(12)), 2'b00, PF_V});
    void'(expect_fault(
        core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_PAGE, "pointer at the last level"
    ));
    for (int b = 0; b < 3; b++) begin
      bit [47:0] addr;
      bit [ 7:0] flag;
      va = 64'h0000_0000_1000_0000 + 64'(b) * 64'h20_0000;
      if (pass == 0) begin
        flag = b == 0 ? PF_A : b == 1 ? PF_D : PF_U;
        space.map(va, data_ppn(12), 12, PF_RWXAD);
        addr = space.pte_addr(va, 1);
        pte = mem.read64(addr);
        pte[7:0] = pte[7:0] | flag;
        mem.write64(addr, pte);
      end
      void'(expect_fault(
          core,
          data_lane(),
          s_ctx,
          va,
          SKH_ACC_LOAD,
          FLT_PAGE,
          $sformatf(
              "pointer with flag %0d", b)
      ));
    end

    // U and S pages, with and without SUM
    va = 64'h0000_0000_0013_0000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_RWXAD | PF_U);
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_PAGE, "S load of U page"));
    void'(expect_fault(core, data_lane(), s_sum, va, SKH_ACC_LOAD, FLT_NONE, "S load with SUM"));
    void'(expect_fault(core, data_lane(), s_sum, va, SKH_ACC_STORE, FLT_NONE, "S store with SUM"));
    void'(expect_fault(core, LANE_ITLB, s_sum, va, SKH_ACC_FETCH, FLT_PAGE, "S fetch of U page"));
    void'(expect_fault(core, data_lane(), u_ctx, va, SKH_ACC_STORE, FLT_NONE, "U store"));
    void'(expect_fault(core, LANE_ITLB, u_ctx, va, SKH_ACC_FETCH, FLT_NONE, "U fetch"));
    va = 64'h0000_0000_0013_1000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_RWXAD);
    void'(expect_fault(core, data_lane(), u_ctx, va, SKH_ACC_LOAD, FLT_PAGE, "U load of S page"));
    void'(expect_fault(core, LANE_ITLB, u_ctx, va, SKH_ACC_FETCH, FLT_PAGE, "U fetch of S page"));
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_NONE, "S load of S page"));

    // MXR and fetch without X
    va = 64'h0000_0000_0014_0000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_XA);
    void'(expect_fault(
        core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_PAGE, "load of X-only page"
    ));
    void'(expect_fault(core, data_lane(), s_mxr, va, SKH_ACC_LOAD, FLT_NONE, "load with MXR"));
    void'(expect_fault(
        core, data_lane(), s_mxr, va, SKH_ACC_STORE, FLT_PAGE, "store to X-only page"
    ));
    void'(expect_fault(core, LANE_ITLB, s_ctx, va, SKH_ACC_FETCH, FLT_NONE, "fetch of X page"));
    va = 64'h0000_0000_0014_1000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_RWAD);
    void'(expect_fault(core, LANE_ITLB, s_ctx, va, SKH_ACC_FETCH, FLT_PAGE, "fetch without X"));
    va = 64'h0000_0000_0014_2000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_RA | PF_D);
    void'(expect_fault(
        core, data_lane(), s_ctx, va, SKH_ACC_STORE, FLT_PAGE, "store to read-only page"
    ));
  end
  wait_all_idle();

  // A clear, and D clear: the load fills the L1, the store must still fault
  for (int pass = 0; pass < 2; pass++) begin
    core = (pass + 1) % CORES;
    va   = 64'h0000_0000_0015_0000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_V | PF_R | PF_W | PF_X | PF_D);
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_PAGE, "A clear"));
    void'(expect_fault(core, LANE_ITLB, s_ctx, va, SKH_ACC_FETCH, FLT_PAGE, "A clear"));
    va = 64'h0000_0000_0015_1000;
    if (pass == 0) space.map(va, data_ppn(12), 12, PF_V | PF_R | PF_W | PF_A);
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_NONE, "D clear load"));
    wait_all_idle();
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_STORE, FLT_PAGE, "D clear store"));
    void'(expect_fault(core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_NONE, "D clear load"));
    wait_all_idle();
  end

  // Non-canonical addresses, answered without a walk
  for (int pass = 0; pass < 2; pass++) begin
    skh_lookup item;
    core = (pass + 2) % CORES;
    item = expect_fault(
        core,
        data_lane(),
        s_ctx,
        64'h0000_0040_0000_0000,
        SKH_ACC_LOAD,
        FLT_PAGE,
        "Sv39 bit 38 without 63:39"
    );
    item.max_latency = 2;
    item = expect_fault(
        core,
        LANE_ITLB,
        s_ctx,
        64'hffff_ff80_0000_0000,
        SKH_ACC_FETCH,
        FLT_PAGE,
        "Sv39 bits 63:39 without 38"
    );
    item.max_latency = 2;
    item = expect_fault(
        core,
        data_lane(),
        s_ctx,
        64'h8000_0000_0000_1000,
        SKH_ACC_STORE,
        FLT_PAGE,
        "Sv39 bit 63 alone"
    );
    item.max_latency = 2;
    item = expect_fault(
        core,
        data_lane(),
        space48.ctx(),
        64'h0000_8000_0000_0000,
        SKH_ACC_LOAD,
        FLT_PAGE,
        "Sv48 bit 47 without 63:48"
    );
    item.max_latency = 2;
    item = expect_fault(
        core,
        data_lane(),
        space48.ctx(),
        64'h0001_0000_0000_0000,
        SKH_ACC_LOAD,
        FLT_PAGE,
        "Sv48 bit 48"
    );
    item.max_latency = 2;
  end

  // Leaf PPN beyond 48 bits
  for (int pass = 0; pass < 2; pass++) begin
    core = (pass + 3) % CORES;
    va   = 64'h0000_0000_0016_0000;
    if (pass == 0) space.map(va, 44'h10_0000_0000 | 44'h123, 12, PF_RWXAD);
    void'(expect_fault(
        core, data_lane(), s_ctx, va, SKH_ACC_LOAD, FLT_ACCESS, "PPN bit 36 of the 4 KiB leaf"
    ));
    va = 64'h0000_0000_0e00_0000;
    if (pass == 0) space.map(va, 44'h800_0000_0000, 21, PF_RWXAD);
    void'(expect_fault(
        core, LANE_ITLB, s_ctx, va, SKH_ACC_FETCH, FLT_ACCESS, "PPN bit 43 of the 2 MiB leaf"
    ));
    va = 64'h0000_7000_0000_0000;
    if (pass == 0) space48.map(va, 44'h10_0000_0000, 30, PF_RWXAD);
    void'(expect_fault(
        core,
        data_lane(),
        space48.ctx(),
        va + 64'h1234,
        SKH_ACC_STORE,
        FLT_ACCESS,
        "PPN bit 36 of the 1 GiB leaf"
    ));
  end
  wait_all_idle();

  // A fault leaves nothing cached, so a PTE made valid afterwards is seen
  for (int step = 0; step < 2; step++) begin
    bit [63:0] leaf_va;
    bit [63:0] table_va;
    core = (step + 5) % CORES;
    leaf_va = 64'h0000_0000_0017_0000;
    table_va = 64'h0000_0000_1400_0000;
    if (step == 0) begin
      space.set_pte(leaf_va, 0, {10'b0, 44'(data_ppn(12)), 2'b00, PF_RWXAD & ~PF_V});
      space.set_pte(table_va, 1, 64'h0);
      space.set_pte(leaf_va + 64'h1000, 0, {10'b0, 44'(data_ppn(12
                    )), 2'b00, PF_RWXAD} | 64'h0040_0000_0000_0000);
    end else begin
      space.map(leaf_va, data_ppn(12), 12, PF_RWXAD);
      space.map(table_va, data_ppn(12), 12, PF_RWXAD);
      space.map(leaf_va + 64'h1000, data_ppn(12), 12, PF_RWXAD);
    end
    void'(expect_fault(
        core,
        data_lane(),
        s_ctx,
        leaf_va + 64'h10,
        SKH_ACC_LOAD,
        step == 0 ? FLT_PAGE : FLT_NONE,
        "leaf made valid after a fault"
    ));
    void'(expect_fault(
        core,
        LANE_ITLB,
        s_ctx,
        table_va + 64'h20,
        SKH_ACC_FETCH,
        step == 0 ? FLT_PAGE : FLT_NONE,
        "pointer made valid after a fault"
    ));
    void'(expect_fault(
        core,
        data_lane(),
        s_ctx,
        leaf_va + 64'h1030,
        SKH_ACC_STORE,
        step == 0 ? FLT_PAGE : FLT_NONE,
        "reserved bit cleared after a fault"
    ));
    wait_all_idle();
  end

  // RSP error on a leaf PTE and on a root PTE of a space never walked before
  error_space = new_space(ATP_SV48);
  va = 64'h0000_0123_4560_0000;
  error_space.map(va, data_ppn(12), 12, PF_RWXAD);
  error_space.map(va + 64'h20_0000, data_ppn(12), 12, PF_RWXAD);
  error_space.map(64'h0000_7f00_0000_0000, data_ppn(12), 12, PF_RWXAD);
  home.set_error_line(error_space.pte_addr(va, 0), 1'b1);
  home.set_error_line(error_space.pte_addr(64'h0000_7f00_0000_0000, 3), 1'b1);
  for (int pass = 0; pass < 2; pass++) begin
    core = (pass + 4) % CORES;
    void'(expect_fault(
        core,
        data_lane(),
        error_space.ctx(),
        va + 64'h10,
        SKH_ACC_LOAD,
        FLT_ACCESS,
        "RSP error on the leaf PTE"
    ));
    void'(expect_fault(
        core,
        LANE_ITLB,
        error_space.ctx(),
        va + 64'h10,
        SKH_ACC_FETCH,
        FLT_ACCESS,
        "RSP error on the leaf PTE"
    ));
    void'(expect_fault(
        core,
        data_lane(),
        error_space.ctx(),
        64'h0000_7f00_0000_0008,
        SKH_ACC_LOAD,
        FLT_ACCESS,
        "RSP error on the root PTE"
    ));
    wait_all_idle();
    void'(expect_fault(
        core,
        data_lane(),
        error_space.ctx(),
        va + 64'h20_0010,
        SKH_ACC_LOAD,
        FLT_NONE,
        "neighbour of the failing line"
    ));
  end
  wait_all_idle();
  min_checks = 80;
endtask

// Bare and M-mode: no walk, answered in cycle 2
task automatic test_bypass();
  skh_space space;
  skh_ctx_t m_ctx;
  space = new_space(ATP_SV39);
  space.map(64'h0000_0000_1234_5000, data_ppn(12), 12, PF_RWXAD);
  m_ctx = space.ctx(PRIV_M);
  for (int c = 0; c < CORES; c++) begin
    for (int i = 0; i < 6; i++) begin
      skh_lookup item;
      bit [63:0] va;
      skh_ctx_t lookup_ctx;
      skh_lane_e lane;
      lookup_ctx = i % 3 == 0 ? skh_bare_ctx(PRIV_S) : i % 3 == 1 ? skh_bare_ctx(PRIV_U) : m_ctx;
      lane = i % 2 == 0 ? LANE_ITLB : data_lane();
      va = {16'h0, $urandom, 16'($urandom)};
      if (i == 2) va = 64'h0000_0000_1234_5678;
      item = expect_pa(c, lane, lookup_ctx, va, i == 4 ? SKH_ACC_STORE : SKH_ACC_LOAD, va[47:0],
                       "no translation");
      item.max_latency = 2;
      va[48+i] = 1'b1;
      item = expect_fault(c, lane, lookup_ctx, va, SKH_ACC_LOAD, FLT_ACCESS,
                          "no translation, bits 63:48 set");
      item.max_latency = 2;
    end
    begin
      skh_lookup item;
      skh_ctx_t  lookup_ctx;
      lookup_ctx = skh_bare_ctx(PRIV_S);
      item = expect_fault(
          c,
          data_lane(),
          lookup_ctx,
          64'h8000_0000_0000_0000,
          SKH_ACC_STORE,
          FLT_ACCESS,
          "Bare, bit 63"
      );
      item.max_latency = 2;
      item = expect_fault(
          c,
          LANE_ITLB,
          m_ctx,
          64'hffff_ffff_ffff_f000,
          SKH_ACC_FETCH,
          FLT_ACCESS,
          "M-mode, sign-extended address"
      );
      item.max_latency = 2;
    end
  end
  wait_all_idle();
  min_checks = 14 * CORES;
endtask

// Both DTLB lanes on one page in the same cycle, as a miss and as a hit
task automatic test_dual_lane();
  skh_space space;
  bit [63:0] va;
  bit [43:0] ppn;
  skh_lookup pairs[$];
  space = new_space(ATP_SV48);
  for (int round = 0; round < 4; round++) begin
    va  = 64'h0000_0000_4000_0000 + 64'(round) * 64'h20_0000;
    ppn = data_ppn(round == 3 ? 21 : 12);
    space.map(va, ppn, round == 3 ? 21 : 12, PF_RWXAD);
    for (int pass = 0; pass < 2; pass++) begin
      for (int c = 0; c < CORES; c++) begin
        skh_lookup first;
        skh_lookup second;
        cores[c].hold = 1'b1;
        cores[c].gap_percent = 0;
        first = expect_pa(
            c,
            LANE_DTLB0,
            space.ctx(),
            va + 64'h08,
            round[0] ? SKH_ACC_STORE : SKH_ACC_LOAD,
            page_pa(
                ppn, round == 3 ? 21 : 12, va + 64'h08
            ),
            "lane 0"
        );
        second = expect_pa(
            c,
            LANE_DTLB1,
            space.ctx(),
            va + 64'h100,
            round[1] ? SKH_ACC_STORE : SKH_ACC_LOAD,
            page_pa(
                ppn, round == 3 ? 21 : 12, va + 64'h100
            ),
            "lane 1"
        );
        pairs.push_back(first);
        pairs.push_back(second);
      end
      @(posedge clk);
      for (int c = 0; c < CORES; c++) cores[c].hold = 1'b0;
      wait_all_idle();
    end
  end
  for (int i = 0; i < pairs.size(); i += 2) begin
    if (pairs[i].present_cycle != pairs[i+1].present_cycle) begin
      fail($sformatf("lanes not presented together: %s", pairs[i].describe()));
    end else if (pairs[i].accept_cycle != pairs[i+1].accept_cycle) begin
      fail($sformatf(
           "lanes presented together were accepted in cycles %0d and %0d: %s",
           pairs[i].accept_cycle,
           pairs[i+1].accept_cycle,
           pairs[i].describe()
           ));
    end
  end
  min_checks = 4 * 2 * 2 * CORES;
endtask

// Guest physical pages for the two-stage tests, below the 41 bits of Sv39x4
bit [63:0] next_gpa = 64'h0000_0001_0000_0000;

function automatic bit [63:0] guest_gpa(int size_log2);
  bit [63:0] size;
  bit [63:0] base;
  size = 64'd1 << size_log2;
  base = (next_gpa + size - 1) & ~(size - 1);
  next_gpa = base + size;
  return base;
endfunction

function automatic skh_guest new_guest(bit [3:0] mode, bit [13:0] vmid);
  skh_guest guest;
  guest = new(pt, mode, vmid, POOL_BASE, POOL_BYTES);
  return guest;
endfunction

// VS-stage and G-stage together: every size pairing, guest-page faults, and the Bare cases
task automatic test_two_stage();
  skh_guest guests[2];
  skh_space vs_spaces[2];
  skh_pt_builder outside;
  skh_space unreachable;
  skh_guest twin;
  skh_space twin_space;
  int core;

  guests[0] = new_guest(ATP_SV39, 14'h005);
  guests[1] = new_guest(ATP_SV48, 14'h1a6);
  vs_spaces[0] = new_space(ATP_SV39);
  vs_spaces[1] = new_space(ATP_SV48);

  for (int g = 0; g < 2; g++) begin
    skh_guest guest;
    skh_space space;
    bit [63:0] vas[$];
    bit [63:0] gpa;
    bit [63:0] base;
    guest = guests[g];
    space = vs_spaces[g];
    base  = g == 0 ? 64'h0000_0000_1000_0000 : 64'h0000_4000_0000_0000;

    // VS 4 KiB over G 4 KiB, VS 2 MiB over G 2 MiB, VS 2 MiB over G 4 KiB pieces,
    // VS 4 KiB inside a G 2 MiB page, VS 1 GiB over G 1 GiB
    gpa   = guest_gpa(12);
    space.map(base, 44'(gpa >> 12), 12, PF_RWXAD);
    guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
    vas.push_back(base + 64'h123);
    gpa = guest_gpa(21);
    space.map(base + 64'h20_0000, 44'(gpa >> 12), 21, PF_RWXAD);
    guest.map(gpa, data_ppn(21), 21, PF_RWXAD | PF_U);
    vas.push_back(base + 64'h21_2345);
    gpa = guest_gpa(21);
    space.map(base + 64'h40_0000, 44'(gpa >> 12), 21, PF_RWXAD);
    guest.map(gpa + 64'h3_0000, data_ppn(12), 12, PF_RWXAD | PF_U);
    guest.map(gpa + 64'h1f_f000, data_ppn(12), 12, PF_RWXAD | PF_U);
    vas.push_back(base + 64'h43_0008);
    vas.push_back(base + 64'h5f_fff0);
    gpa = guest_gpa(21);
    space.map(base + 64'h60_0000, 44'((gpa + 64'h5000) >> 12), 12, PF_RWXAD);
    guest.map(gpa, data_ppn(21), 21, PF_RWXAD | PF_U);
    vas.push_back(base + 64'h60_0abc);
    gpa = guest_gpa(30);
    space.map(base + 64'h8000_0000, 44'(gpa >> 12), 30, PF_RWXAD);
    guest.map(gpa, data_ppn(30), 30, PF_RWXAD | PF_U);
    vas.push_back(base + 64'h8123_4567);

    for (int pass = 0; pass < 2; pass++) begin
      for (int c = 0; c < CORES; c++) begin
        foreach (vas[i]) begin
          void'(expect_fault(
              c, data_lane(), guest.ctx(space), vas[i], SKH_ACC_LOAD, FLT_NONE, "two-stage load"
          ));
          void'(expect_fault(
              c,
              data_lane(),
              guest.ctx(
                  space
              ),
              vas[i] ^ 64'h8,
              SKH_ACC_STORE,
              FLT_NONE,
              "two-stage store"
          ));
          void'(expect_fault(
              c,
              LANE_ITLB,
              guest.ctx(
                  space, PRIV_S
              ),
              vas[i] & ~64'h3,
              SKH_ACC_FETCH,
              FLT_NONE,
              "two-stage fetch"
          ));
        end
      end
      wait_all_idle();
    end

    // Guest-page faults from the G-stage of the final address
    for (int pass = 0; pass < 2; pass++) begin
      bit [63:0] va;
      core = (g * 2 + pass) % CORES;
      va   = base + 64'h100_0000;
      if (pass == 0) space.map(va, 44'(guest_gpa(12) >> 12), 12, PF_RWXAD);
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space
          ),
          va + 64'h44,
          SKH_ACC_LOAD,
          FLT_GUEST_PAGE,
          "G-stage unmapped"
      ));
      va = base + 64'h100_1000;
      if (pass == 0) begin
        gpa = guest_gpa(12);
        space.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
        guest.map(gpa, data_ppn(12), 12, PF_RWXAD);
      end
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space
          ),
          va + 64'h48,
          SKH_ACC_LOAD,
          FLT_GUEST_PAGE,
          "G-stage leaf without U"
      ));
      va = base + 64'h100_2000;
      if (pass == 0) begin
        gpa = guest_gpa(12);
        space.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
        guest.map(gpa, data_ppn(12), 12, PF_RA | PF_X | PF_D | PF_U);
      end
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space
          ),
          va + 64'h50,
          SKH_ACC_STORE,
          FLT_GUEST_PAGE,
          "G-stage read-only, store"
      ));
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space
          ),
          va + 64'h50,
          SKH_ACC_LOAD,
          FLT_NONE,
          "G-stage read-only, load"
      ));
      va = base + 64'h100_3000;
      if (pass == 0) begin
        gpa = guest_gpa(12);
        space.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
        guest.map(gpa, data_ppn(12), 12, PF_RWAD | PF_U);
      end
      void'(expect_fault(
          core,
          LANE_ITLB,
          guest.ctx(
              space
          ),
          va + 64'h54,
          SKH_ACC_FETCH,
          FLT_GUEST_PAGE,
          "G-stage without X"
      ));

      // MXR: the G-stage takes sstatus.MXR alone, the VS-stage either
      va = base + 64'h100_4000;
      if (pass == 0) begin
        gpa = guest_gpa(12);
        space.map(va, 44'(gpa >> 12), 12, PF_RWXAD);
        guest.map(gpa, data_ppn(12), 12, PF_XA | PF_U);
      end
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space
          ),
          va,
          SKH_ACC_LOAD,
          FLT_GUEST_PAGE,
          "G-stage X-only, no MXR"
      ));
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space, PRIV_S, 1'b0, 1'b1, 1'b0
          ),
          va,
          SKH_ACC_LOAD,
          FLT_GUEST_PAGE,
          "G-stage X-only, vsstatus.MXR"
      ));
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space, PRIV_S, 1'b0, 1'b0, 1'b1
          ),
          va,
          SKH_ACC_LOAD,
          FLT_NONE,
          "G-stage X-only, sstatus.MXR"
      ));
      va = base + 64'h100_5000;
      if (pass == 0) begin
        gpa = guest_gpa(12);
        space.map(va, 44'(gpa >> 12), 12, PF_XA);
        guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
      end
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space, PRIV_S, 1'b0, 1'b1, 1'b0
          ),
          va,
          SKH_ACC_LOAD,
          FLT_NONE,
          "VS X-only, vsstatus.MXR"
      ));
      void'(expect_fault(
          core, data_lane(), guest.ctx(space), va, SKH_ACC_LOAD, FLT_PAGE, "VS X-only, no MXR"
      ));

      // VS-stage faults stay page faults, SUM comes from vsstatus
      va = base + 64'h100_6000;
      if (pass == 0) begin
        gpa = guest_gpa(12);
        space.map(va, 44'(gpa >> 12), 12, PF_RWXAD | PF_U);
        guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
        space.set_pte(va + 64'h1000, 0, {10'b0, 44'(gpa >> 12), 2'b00, PF_RWXAD & ~PF_V});
      end
      void'(expect_fault(
          core, data_lane(), guest.ctx(space), va, SKH_ACC_LOAD, FLT_PAGE, "VS U page, no SUM"
      ));
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space, PRIV_S, 1'b1
          ),
          va,
          SKH_ACC_LOAD,
          FLT_NONE,
          "VS U page, vsstatus.SUM"
      ));
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space, PRIV_U
          ),
          va,
          SKH_ACC_STORE,
          FLT_NONE,
          "VU store to U page"
      ));
      void'(expect_fault(
          core,
          data_lane(),
          guest.ctx(
              space
          ),
          va + 64'h1000,
          SKH_ACC_LOAD,
          FLT_PAGE,
          "VS leaf invalid"
      ));
      wait_all_idle();
    end
  end

  // VS tables the G-stage does not map: the implicit access faults at the root PTE
  outside = new(mem, 48'h0000_7000_0000, 48'h0010_0000);
  unreachable = new(outside, ATP_SV39, 16'h0042);
  unreachable.map(64'h0000_0000_0040_0000, 44'(guest_gpa(12) >> 12), 12, PF_RWXAD);
  for (int c = 0; c < 2; c++) begin
    void'(expect_fault(
        c % CORES,
        data_lane(),
        guests[0].ctx(
            unreachable
        ),
        64'h0040_0010,
        SKH_ACC_LOAD,
        FLT_GUEST_PAGE,
        "VS root outside the G-stage"
    ));
    void'(expect_fault(
        c % CORES,
        LANE_ITLB,
        guests[1].ctx(
            unreachable
        ),
        64'h0040_0010,
        SKH_ACC_FETCH,
        FLT_GUEST_PAGE,
        "VS root outside the G-stage"
    ));
  end
  wait_all_idle();

  // vsatp Bare: the address is a guest physical address
  begin
    bit [63:0] gpa;
    gpa = guest_gpa(12);
    guests[0].map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
    guests[1].map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
    for (int c = 0; c < CORES; c++) begin
      void'(expect_fault(
          c, data_lane(), guests[c%2].ctx(null), gpa + 64'h18, SKH_ACC_LOAD, FLT_NONE, "vsatp Bare"
      ));
      void'(expect_fault(
          c, LANE_ITLB, guests[c%2].ctx(null), gpa + 64'h20, SKH_ACC_FETCH, FLT_NONE, "vsatp Bare"
      ));
    end
    void'(expect_fault(
        0,
        data_lane(),
        guests[0].ctx(
            null
        ),
        64'h0000_0200_0000_0000,
        SKH_ACC_LOAD,
        FLT_GUEST_PAGE,
        "GPA beyond 41 bits"
    ));
    void'(expect_fault(
        0,
        data_lane(),
        guests[1].ctx(
            null
        ),
        64'h0004_0000_0000_0000,
        SKH_ACC_LOAD,
        FLT_GUEST_PAGE,
        "GPA beyond 50 bits"
    ));
    void'(expect_fault(
        1 % CORES,
        LANE_ITLB,
        guests[0].ctx(
            null
        ),
        64'h8000_0000_0000_1000,
        SKH_ACC_FETCH,
        FLT_GUEST_PAGE,
        "GPA with bit 63"
    ));
    wait_all_idle();
  end

  // hgatp Bare: the VS-stage alone, on host tables; both Bare: no translation
  begin
    skh_ctx_t vs_only;
    skh_ctx_t neither;
    bit [43:0] ppn;
    ppn = data_ppn(12);
    vs_spaces[0].map(64'h0000_0000_2000_0000, ppn, 12, PF_RWXAD);
    vs_only = guests[0].ctx(vs_spaces[0]);
    vs_only.hgatp = {4'(ATP_BARE), 2'b00, 14'h005, 44'h0};
    neither = guests[0].ctx(null);
    neither.hgatp = '0;
    for (int c = 0; c < CORES; c++) begin
      void'(expect_pa(
          c,
          data_lane(),
          vs_only,
          64'h2000_0ab0,
          SKH_ACC_LOAD,
          page_pa(
              ppn, 12, 64'h2000_0ab0
          ),
          "hgatp Bare"
      ));
      void'(expect_pa(
          c,
          data_lane(),
          neither,
          64'h0000_1234_5678,
          SKH_ACC_STORE,
          48'h0000_1234_5678,
          "both Bare"
      ));
    end
    wait_all_idle();
  end

  // One ASID in two VMIDs, one address, two different pages
  twin = new_guest(ATP_SV39, 14'h006);
  twin_space = new(pt, ATP_SV39, vs_spaces[0].asid);
  begin
    bit [63:0] gpa;
    gpa = guest_gpa(12);
    twin_space.map(64'h0000_0000_1000_0000, 44'(gpa >> 12), 12, PF_RWXAD);
    twin.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
  end
  for (int pass = 0; pass < 3; pass++) begin
    for (int c = 0; c < CORES; c++) begin
      void'(expect_fault(
          c,
          data_lane(),
          c % 2 == pass % 2 ? twin.ctx(
              twin_space
          ) : guests[0].ctx(
              vs_spaces[0]
          ),
          64'h0000_0000_1000_0040,
          SKH_ACC_LOAD,
          FLT_NONE,
          "one ASID in two VMIDs"
      ));
    end
    wait_all_idle();
  end
  min_checks = 2 * 2 * 6 * 3 * CORES;
endtask

// Back-to-back lookups of a page while its walk returns, so one meets the refill
task automatic test_refill_race();
  skh_space space;
  space = new_space(ATP_SV48);
  for (int round = 0; round < 3; round++) begin
    bit [63:0] va;
    int size_log2;
    size_log2 = round == 2 ? 21 : 12;
    va = 64'h0000_0012_0000_0000 + 64'(round) * 64'h40_0000;
    space.map(va, data_ppn(size_log2), size_log2, PF_RWXAD);
    for (int c = 0; c < CORES; c++) begin
      cores[c].gap_percent = 0;
      for (int i = 0; i < 120; i++) begin
        void'(expect_fault(
            c,
            i % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1,
            space.ctx(),
            va + 64'(i * 8),
            i % 5 == 4 ? SKH_ACC_STORE : SKH_ACC_LOAD,
            FLT_NONE,
            "refill race"
        ));
        if (i % 3 == 0) begin
          void'(expect_fault(c, LANE_ITLB, space.ctx(), va + 64'(i * 4), SKH_ACC_FETCH, FLT_NONE,
                             "refill race"));
        end
      end
    end
    wait_all_idle();
  end
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
  min_checks = 3 * 160 * CORES;
endtask

// Several cores miss one page at once: the home must see one walk's reads
task automatic test_miss_merge();
  for (int round = 0; round < 4; round++) begin
    skh_space space;
    bit [63:0] va;
    int size_log2;
    skh_walk_t walk;
    int expected[bit [41:0]];
    int seen[bit [41:0]];
    space = new_space(round % 2 == 0 ? ATP_SV39 : ATP_SV48);
    size_log2 = round == 3 ? 21 : 12;
    va = round == 3 ? 64'h0000_0000_8060_0000 : 64'h0000_0000_0345_6000;
    space.map(va, data_ppn(size_log2), size_log2, PF_RWXAD);
    walk = ref_model.walk(space.ctx(), va);
    for (int r = 0; r < int'(walk.reads); r++) expected[walk.read_pa[r][47:6]]++;

    for (int c = 0; c < CORES; c++) begin
      cores[c].hold = 1'b1;
      cores[c].gap_percent = 0;
      void'(expect_fault(
          c,
          c % 2 == 0 ? LANE_DTLB0 : LANE_DTLB1,
          space.ctx(),
          va + 64'(c * 64),
          SKH_ACC_LOAD,
          FLT_NONE,
          "merged miss"
      ));
      if (c % 3 == 1) begin
        void'(expect_fault(
            c,
            LANE_ITLB,
            space.ctx(),
            va + 64'(c * 64 + 4),
            SKH_ACC_FETCH,
            FLT_NONE,
            "merged fetch miss"
        ));
      end
    end
    @(posedge clk);
    home.start_log();
    for (int c = 0; c < CORES; c++) cores[c].hold = 1'b0;
    wait_all_idle();
    wait_cycles(20);
    home.log_reqs = 1'b0;

    foreach (home.req_log[i]) begin
      seen[home.req_log[i].addr[47:6]]++;
      if (home.req_log[i].op != REQ_READ_ONCE) begin
        fail($sformatf("miss merge: request op %0d at %h", home.req_log[i].op, home.req_log[i].addr
             ));
      end
    end
    foreach (seen[line]) begin
      if (!expected.exists(line)) begin
        fail($sformatf(
             "miss merge round %0d: read of line %h, which the walk does not need",
             round,
             {
               line, 6'b0
             }
             ));
      end else if (seen[line] != expected[line]) begin
        fail($sformatf(
             "miss merge round %0d: line %h read %0d times, one walk reads it %0d",
             round,
             {
               line, 6'b0
             },
             seen[line],
             expected[line]
             ));
      end
    end
    foreach (expected[line]) begin
      if (!seen.exists(line)) begin
        fail($sformatf("miss merge round %0d: walk line %h never read", round, {line, 6'b0}));
      end
    end
    $display("miss merge round %0d: %0d cores, %0d reads seen, one walk needs %0d", round, CORES,
             home.req_log.size(), walk.reads);
    if (home.req_log.size() != int'(walk.reads)) begin
      foreach (home.req_log[i]) begin
        $display("  read at cycle %0d for core %0d, line %h, txid %h", home.req_log[i].cycle,
                 home.req_log[i].src, home.req_log[i].addr, home.req_log[i].txid);
      end
    end
  end
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
  min_checks = 4 * CORES;
endtask

// One core floods misses, another core's misses must still finish in bounded time
task automatic test_walker_quota();
  skh_space flood_space;
  skh_space victim_space;
  int baseline;
  int bound;
  int worst;
  int flood_count;
  int victim = 1;
  flood_space  = new_space(ATP_SV48);
  victim_space = new_space(ATP_SV48);
  flood_count  = 120;
  for (int i = 0; i < flood_count; i++) begin
    flood_space.map(64'(i) << 30, data_ppn(12), 12, PF_RWXAD);
  end
  for (int i = 0; i < 12; i++) begin
    victim_space.map(64'h0000_0100_0000_0000 + (64'(i) << 30), data_ppn(12), 12, PF_RWXAD);
  end

  // Baseline: the victim alone
  baseline = 0;
  for (int i = 0; i < 4; i++) begin
    skh_lookup item;
    item = expect_fault(
        victim,
        LANE_DTLB0,
        victim_space.ctx(),
        64'h0000_0100_0000_0000 + (64'(i) << 30),
        SKH_ACC_LOAD,
        FLT_NONE,
        "victim alone"
    );
    wait_all_idle();
    if (item.latency > baseline) baseline = item.latency;
  end
  // Room for one flood walk that holds the last free walker, and arbitration
  bound = 2 * baseline + 100;

  // Flood from core 0 on all three lanes
  cores[0].gap_percent = 0;
  for (int i = 0; i < flood_count; i++) begin
    bit [63:0] va;
    va = (64'(i) << 30) + 64'h40;
    if (i % 3 == 0) void'(cores[0].lookup(LANE_ITLB, flood_space.ctx(), va, SKH_ACC_FETCH));
    else
      void'(cores[0].lookup(
          i % 3 == 1 ? LANE_DTLB0 : LANE_DTLB1, flood_space.ctx(), va, SKH_ACC_LOAD
      ));
  end
  wait_cycles(300);
  worst = 0;
  for (int i = 4; i < 12; i++) begin
    skh_lookup item;
    item = expect_fault(
        victim,
        i % 2 == 0 ? LANE_DTLB1 : LANE_ITLB,
        victim_space.ctx(),
        64'h0000_0100_0000_0000 + (64'(i) << 30),
        i % 2 == 0 ? SKH_ACC_LOAD : SKH_ACC_FETCH,
        FLT_NONE,
        "victim under flood"
    );
    item.max_latency = bound;
    while (!item.answered) @(posedge clk);
    if (item.latency > worst) worst = item.latency;
  end
  if (cores[0].pending() == 0) fail("the flood ended before the victim's misses were measured");
  $display("walker quota: victim miss %0d cycles alone, at most %0d under flood (bound %0d)",
           baseline, worst, bound);
  wait_all_idle();
  cores[0].gap_percent = 30;
  min_checks = flood_count + 12;
endtask

// REQ and WDAT credits withheld, then returned slowly
task automatic test_credit_starve();
  skh_space space;
  bit [63:0] vas[$];
  int answered_before;
  space = new_space(ATP_SV39);
  for (int i = 0; i < 48; i++) begin
    vas.push_back(64'h0000_0000_0000_0000 + (64'(i) << 21) + 64'h3000);
    space.map(vas[i], data_ppn(12), 12, PF_RWXAD);
  end

  home.req_credits  = 2;
  home.wdat_credits = 2;
  home.credit_hold  = 1'b1;
  pulse_reset(4);
  for (int c = 0; c < CORES; c++) begin
    for (int i = 0; i < 4; i++) begin
      void'(expect_fault(c, data_lane(), space.ctx(), vas[(c*4+i)%vas.size()], SKH_ACC_LOAD,
                         FLT_NONE, "starved"));
    end
  end
  wait_cycles(400);
  if (home.reqs_seen != 0) fail($sformatf("%0d requests sent with no credit", home.reqs_seen));
  answered_before = scoreboard.checked;
  if (answered_before != 0) fail("misses answered while no request could be sent");

  // Slow trickle
  home.credit_gap  = 40;
  home.credit_hold = 1'b0;
  wait_all_idle();

  // Credits held and released at random under traffic
  fork
    begin
      for (int round = 0; round < 12; round++) begin
        home.credit_hold = 1'b1;
        wait_cycles($urandom_range(50, 200));
        home.credit_hold = 1'b0;
        home.credit_gap  = $urandom_range(0, 20);
        wait_cycles($urandom_range(50, 200));
      end
    end
    begin
      for (int c = 0; c < CORES; c++) begin
        for (int i = 0; i < 12; i++) begin
          void'(expect_fault(
              c,
              i % 3 == 0 ? LANE_ITLB : data_lane(),
              space.ctx(),
              vas[$urandom_range(
                  vas.size()-1
              )] + 64'h18,
              i % 3 == 0 ? SKH_ACC_FETCH : SKH_ACC_LOAD,
              FLT_NONE,
              "credit toggling"
          ));
        end
      end
    end
  join
  home.credit_hold = 1'b0;
  home.credit_gap  = 0;
  wait_all_idle();
  min_checks = CORES * 16;
endtask

// Random address spaces shared by the random and reset tests
skh_space random_spaces[$];
bit [63:0] global_vas[$];
int global_sizes[$];
bit [63:0] shared_vas[$];

skh_guest random_guests[$];

// Each core keeps a context for a run of lookups, so its lanes can present together
skh_space core_space[int];
skh_ctx_t core_ctx[int];
int core_run[int];

function automatic void build_random_world(int space_count, int pages_per_space);
  bit [43:0] global_ppns[$];
  random_spaces.delete();
  core_run.delete();
  global_vas.delete();
  global_sizes.delete();
  shared_vas = '{
      64'h0000_0000_0000_2000,
      64'h0000_0000_0000_3000,
      64'h0000_0000_8765_4000,
      64'h0000_0000_3fff_f000
  };

  // Global pages sit in the 1 GiB region at 0x4000_0000 of every space
  for (int g = 0; g < 6; g++) begin
    int size_log2;
    size_log2 = g < 4 ? 12 : 21;
    global_sizes.push_back(size_log2);
    global_vas.push_back(
        64'h0000_0000_4000_0000 + 64'(g) * 64'h20_0000 + (size_log2 == 12 ?
                         64'(g) * 64'h1000 : 64'h0));
    global_ppns.push_back(data_ppn(size_log2));
  end

  for (int s = 0; s < space_count; s++) begin
    skh_space space;
    space = new_space(s % 2 == 0 ? ATP_SV39 : ATP_SV48);
    random_spaces.push_back(space);
    foreach (global_vas[g]) begin
      space.map(global_vas[g], global_ppns[g], global_sizes[g], PF_RWXAD | PF_G);
    end

    // Addresses every space maps, each to its own page
    foreach (shared_vas[v]) space.map(shared_vas[v], data_ppn(12), 12, PF_RWXAD | PF_U);
    for (int p = 0; p < pages_per_space; p++) begin
      int size_log2;
      int pick;
      bit [63:0] va;
      bit [7:0] flags;
      pick = $urandom_range(99);
      size_log2 = pick < 65 ? 12 : pick < 92 ? 21 : 30;
      do begin
        va = {$urandom, $urandom};
        va = va & ~((64'd1 << size_log2) - 1);
        if (space.mode == ATP_SV39) va[63:30] = {25'h0, 9'($urandom_range(511))};
        else va[63:30] = {16'h0, 18'($urandom)};
        va[63:30] = chance(30) ? ~va[63:30] : va[63:30];
        va = space.canonical(va);
      end while (space.canonical(
          va
      ) [47:30] == 18'h1 || space.canonical(
          va
      ) [38:30] == 9'h1);

      // Mostly good pages, with some of every permission and fault kind
      pick = $urandom_range(99);
      if (pick < 55) flags = PF_RWXAD;
      else if (pick < 62) flags = PF_RA | PF_D;
      else if (pick < 68) flags = PF_XA;
      else if (pick < 73) flags = PF_RWAD;
      else if (pick < 78) flags = PF_V | PF_R | PF_W | PF_A;
      else if (pick < 82) flags = PF_V | PF_R | PF_W | PF_X | PF_D;
      else if (pick < 85) flags = PF_V | PF_W | PF_A | PF_D;
      else if (pick < 88) flags = PF_RWXAD & ~PF_V;
      else flags = PF_RWXAD;
      if (chance(20)) flags |= PF_U;
      space.map(va, data_ppn(size_log2) | (size_log2 > 12 && chance(3
                ) ? 44'h1 << (size_log2 - 13) : 44'h0), size_log2, flags);
    end
  end
endfunction

function automatic void pick_context(int core);
  skh_space space;
  int pick;
  space = random_spaces[$urandom_range(random_spaces.size()-1)];
  pick = $urandom_range(99);
  core_space[core] = space;
  core_ctx[core] =
      space.ctx(pick < 60 ? PRIV_S : pick < 94 ? PRIV_U : PRIV_M, chance(40), chance(30));
  if (chance(4)) core_ctx[core] = skh_bare_ctx(chance(50) ? PRIV_S : PRIV_U);
  core_run[core] = $urandom_range(1, 24);

  // Guests run the same spaces as VS-stage tables, sometimes with a stage Bare
  if (random_guests.size() > 0 && chance(35)) begin
    skh_guest guest;
    guest = random_guests[$urandom_range(random_guests.size()-1)];
    pick = $urandom_range(99);
    core_ctx[core] = guest.ctx(
        pick < 8 ? null : space,
        $urandom_range(
            99
        ) < 70 ? PRIV_S : PRIV_U,
        chance(
            40
        ),
        chance(
            30
        ),
        chance(
            20)
    );
    if (pick >= 8 && pick < 16) core_ctx[core].hgatp = '0;
  end
endfunction

// Guests that map the page-table pool and every data page one to one
function automatic void add_random_guests(int count);
  for (int g = 0; g < count; g++) begin
    random_guests.push_back(new_guest(g % 2 == 0 ? ATP_SV48 : ATP_SV39, 14'(g * 97 + 3)));
    random_guests[g].identity(DATA_BASE, next_data_pa - DATA_BASE);
  end
endfunction

// A random lookup on a random lane of one core
function automatic void random_lookup(int core);
  skh_ctx_t lookup_ctx;
  skh_space space;
  bit [63:0] va;
  int pick;
  skh_lane_e lane;
  skh_acc_e acc;
  skh_lookup item;
  if (!core_run.exists(core) || core_run[core] == 0) pick_context(core);
  core_run[core]--;
  space = core_space[core];
  lookup_ctx = core_ctx[core];

  pick = $urandom_range(99);
  if (pick < 75) begin
    int index;
    index = $urandom_range(space.page_va.size() - 1);
    if (chance(65)) index = index % 8;
    va = space.page_va[index] | ({$urandom, $urandom} & ((64'd1 << space.page_size_log2[index]) - 1));
  end else if (pick < 84) begin
    int index;
    index = $urandom_range(global_vas.size() - 1);
    va = global_vas[index] | 64'($urandom_range((1 << global_sizes[index]) - 1));
  end else if (pick < 92) begin
    va = shared_vas[$urandom_range(shared_vas.size()-1)] | 64'($urandom_range(4095));
  end else if (pick < 97) begin
    va = space.canonical({$urandom, $urandom});
  end else begin
    va = {$urandom, $urandom};
  end

  pick = $urandom_range(99);
  lane = pick < 30 ? LANE_ITLB : pick < 65 ? LANE_DTLB0 : LANE_DTLB1;
  acc  = lane == LANE_ITLB ? SKH_ACC_FETCH : chance(40) ? SKH_ACC_STORE : SKH_ACC_LOAD;
  item = cores[core].lookup(lane, lookup_ctx, va, acc);

  // Lookups that need no entry are answered in cycle 2, whatever else is going on
  if (!skh_ref_model::translated(
          lookup_ctx
      ) || !skh_ref_model::canonical(
          lookup_ctx.satp[63:60], va
      )) begin
    item.max_latency = 2;
  end
endfunction

task automatic snooper_on(bit [47:0] pte_lines_base);
  snooper.lines.delete();
  snooper.add_lines(48'h0000_2000_0000, 64, 1'b1);
  snooper.add_lines(pte_lines_base, 64, 1'b0);
  snooper.enabled = 1'b1;
endtask

// Reset in mid-traffic, and lookups presented in the first cycle after it
task automatic test_reset_traffic();
  int lost_lookups;
  build_random_world(4, 24);
  add_random_guests(2);
  snooper_on(POOL_BASE);
  snooper.request_percent = 10;
  for (int round = 0; round < 4; round++) begin
    int dropped_before;
    dropped_before = home.dropped;
    for (int c = 0; c < CORES; c++) begin
      cores[c].gap_percent = round == 3 ? 0 : 20;
      for (int i = 0; i < 40; i++) random_lookup(c);
    end
    wait_cycles($urandom_range(150, 500));
    lost_lookups = 0;
    for (int c = 0; c < CORES; c++)
    lost_lookups += cores[c].itlb_out.num() + cores[c].dtlb_out.num();

    // Every core keeps lookups queued through reset
    for (int c = 0; c < CORES; c++) begin
      cores[c].hold = 1'b1;
      for (int i = 0; i < 3; i++) random_lookup(c);
    end
    pulse_reset(round + 1);
    for (int c = 0; c < CORES; c++) cores[c].hold = 1'b0;
    $display("reset round %0d: %0d lookups outstanding at reset, %0d home requests dropped", round,
             lost_lookups, home.dropped - dropped_before);
    @(posedge clk);
    @(posedge clk);
    for (int c = 0; c < CORES; c++) begin
      if (cores[c].first_after_reset == null) begin
        fail($sformatf("core %0d presented nothing in the first cycle after reset", c));
      end
    end
    wait_all_idle();
    for (int c = 0; c < CORES; c++) begin
      if (cores[c].first_after_reset != null && !cores[c].first_after_reset.answered) begin
        fail($sformatf(
             "lookup presented in the first cycle after reset never answered: %s",
             cores[c].first_after_reset.describe()
             ));
      end
    end
  end

  // A lone lookup waiting through reset
  cores[0].hold = 1'b1;
  void'(expect_fault(
      0,
      LANE_DTLB0,
      skh_bare_ctx(
          PRIV_S
      ),
      64'h1234_5000,
      SKH_ACC_LOAD,
      FLT_NONE,
      "lone lookup after reset"
  ));
  pulse_reset(3);
  cores[0].hold = 1'b0;
  wait_all_idle();
  if (cores[0].first_after_reset == null) fail("lone lookup not presented right after reset");
  snooper.enabled = 1'b0;
  if (home.dropped == 0) fail("no home request was outstanding at any reset");
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
  min_checks = CORES * 100;
endtask

// L1 hit in 2 cycles and L2 hit in 8, measured and bounded
task automatic test_latency();
  skh_space space;
  bit [63:0] va;
  bit [63:0] va_big;
  skh_lookup item;
  int l1_hit;
  int l2_hit;
  int l2_super;
  int itlb_l2;
  int itlb_l1;
  int bare;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_0123_4000;
  va_big = 64'h0000_0000_0260_0000;
  space.map(va, data_ppn(12), 12, PF_RWXAD);
  space.map(va_big, data_ppn(21), 21, PF_RWXAD);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;

  // Walks fill the L2
  void'(expect_fault(0, LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD, FLT_NONE, "walk"));
  void'(expect_fault(0, LANE_DTLB1, space.ctx(), va_big, SKH_ACC_LOAD, FLT_NONE, "walk"));
  wait_all_idle();
  wait_cycles(20);

  item = expect_fault(0, LANE_DTLB0, space.ctx(), va + 64'h80, SKH_ACC_LOAD, FLT_NONE, "L1 hit");
  item.max_latency = 2;
  wait_all_idle();
  l1_hit = item.latency;

  item = expect_fault(1, LANE_DTLB1, space.ctx(), va + 64'h100, SKH_ACC_STORE, FLT_NONE, "L2 hit");
  item.max_latency = 8;
  wait_all_idle();
  l2_hit = item.latency;

  item = expect_fault(1, LANE_DTLB0, space.ctx(), va_big + 64'h1_0000, SKH_ACC_LOAD, FLT_NONE,
                      "L2 superpage hit");
  item.max_latency = 8;
  wait_all_idle();
  l2_super = item.latency;

  item =
      expect_fault(0, LANE_ITLB, space.ctx(), va + 64'h40, SKH_ACC_FETCH, FLT_NONE, "ITLB L2 hit");
  item.max_latency = 8;
  wait_all_idle();
  itlb_l2 = item.latency;

  item =
      expect_fault(0, LANE_ITLB, space.ctx(), va + 64'h44, SKH_ACC_FETCH, FLT_NONE, "ITLB L1 hit");
  item.max_latency = 2;
  wait_all_idle();
  itlb_l1 = item.latency;

  item = expect_fault(0, LANE_DTLB1, skh_bare_ctx(PRIV_S), 64'h5555_0000, SKH_ACC_LOAD, FLT_NONE,
                      "Bare");
  item.max_latency = 2;
  wait_all_idle();
  bare = item.latency;

  $display(
      "latency: L1 hit %0d cycles (bound 2), L2 hit %0d (bound 8), L2 superpage hit %0d (bound 8), ITLB L2 hit %0d, ITLB L1 hit %0d, Bare %0d",
      l1_hit, l2_hit, l2_super, itlb_l2, itlb_l1, bare);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
  min_checks = 8;
endtask

// Shootdown commands are taken and acknowledged, and APB reads the ID register
task automatic test_idle_ports();
  skh_space space;
  space = new_space(ATP_SV39);
  space.map(64'h0000_0000_0001_0000, data_ppn(12), 12, PF_RWXAD);
  for (int c = 0; c < CORES; c++) cores[c].start_poke();
  for (int c = 0; c < CORES; c++) begin
    for (int i = 0; i < 4; i++) begin
      void'(expect_fault(
          c,
          i == 0 ? LANE_ITLB : data_lane(),
          space.ctx(),
          64'h0000_0000_0001_0000 + 64'(i * 8),
          i == 0 ? SKH_ACC_FETCH : SKH_ACC_LOAD,
          FLT_NONE,
          "beside idle groups"
      ));
    end
  end
  begin
    bit error;
    bit answered;
    bit [31:0] rdata;
    apb_access(1'b0, 12'h000, 32'h0, error, rdata, answered);
    if (!answered) fail("APB read of ID not answered");
    else if (error || rdata != 32'h534B_4801) begin
      fail($sformatf("APB read of ID: error %0d data %h", error, rdata));
    end
  end
  wait_cycles(400);
  for (int c = 0; c < CORES; c++) cores[c].poke_idle_groups = 1'b0;
  wait_cycles(200);
  wait_all_idle();
  for (int c = 0; c < CORES; c++) begin
    if (cores[c].sd_acked == 0 || cores[c].sd_acked != cores[c].sd_accepted) begin
      fail($sformatf("core %0d: %0d shootdowns taken and %0d acknowledged", c,
                     cores[c].sd_accepted, cores[c].sd_acked));
    end
    if (cores[c].sd_latency_max > CORES + 5) begin
      fail($sformatf("core %0d: shootdown acknowledged %0d cycles after it was taken, bound %0d",
                     c, cores[c].sd_latency_max, CORES + 5));
    end
    $display("core %0d: %0d shootdowns acknowledged, at most %0d cycles after acceptance", c,
             cores[c].sd_acked, cores[c].sd_latency_max);
  end
  min_checks = 4 * CORES;
endtask

// Port widths of skh_top
int ports_checked;

function automatic void port_width(string port, int width, int specified);
  ports_checked++;
  if (width != specified) begin
    fail($sformatf("port %s is %0d bits wide, specified %0d", port, width, specified));
  end
endfunction

`define CHECK_PORT_WIDTH(port, specified) port_width(`"port`", $bits(dut.port), specified)

task automatic test_port_widths();
  int lanes;
  lanes = 2 * CORES;

  // Clock and reset
  `CHECK_PORT_WIDTH(clk, 1);
  `CHECK_PORT_WIDTH(rst_n, 1);

  // ITLB, one lane a core
  `CHECK_PORT_WIDTH(itlb_req_valid_i, 1 * CORES);
  `CHECK_PORT_WIDTH(itlb_req_ready_o, 1 * CORES);
  `CHECK_PORT_WIDTH(itlb_req_vaddr_i, 64 * CORES);
  `CHECK_PORT_WIDTH(itlb_req_tx_i, 1 * CORES);
  `CHECK_PORT_WIDTH(itlb_req_tag_i, 6 * CORES);
  `CHECK_PORT_WIDTH(itlb_rsp_valid_o, 1 * CORES);
  `CHECK_PORT_WIDTH(itlb_rsp_tag_o, 6 * CORES);
  `CHECK_PORT_WIDTH(itlb_rsp_paddr_o, 48 * CORES);
  `CHECK_PORT_WIDTH(itlb_rsp_fault_o, 2 * CORES);
  `CHECK_PORT_WIDTH(itlb_rsp_gpa_o, 50 * CORES);
  `CHECK_PORT_WIDTH(itlb_rsp_aborted_o, 1 * CORES);

  // DTLB, two lanes a core
  `CHECK_PORT_WIDTH(dtlb_req_valid_i, 1 * lanes);
  `CHECK_PORT_WIDTH(dtlb_req_ready_o, 1 * lanes);
  `CHECK_PORT_WIDTH(dtlb_req_vaddr_i, 64 * lanes);
  `CHECK_PORT_WIDTH(dtlb_req_store_i, 1 * lanes);
  `CHECK_PORT_WIDTH(dtlb_req_tx_i, 1 * lanes);
  `CHECK_PORT_WIDTH(dtlb_req_tag_i, 6 * lanes);
  `CHECK_PORT_WIDTH(dtlb_rsp_valid_o, 1 * lanes);
  `CHECK_PORT_WIDTH(dtlb_rsp_tag_o, 6 * lanes);
  `CHECK_PORT_WIDTH(dtlb_rsp_paddr_o, 48 * lanes);
  `CHECK_PORT_WIDTH(dtlb_rsp_fault_o, 2 * lanes);
  `CHECK_PORT_WIDTH(dtlb_rsp_gpa_o, 50 * lanes);
  `CHECK_PORT_WIDTH(dtlb_rsp_aborted_o, 1 * lanes);

  // Translation context
  `CHECK_PORT_WIDTH(ctx_i, 201 * CORES);

  // Transaction operations and abort events
  `CHECK_PORT_WIDTH(txop_valid_i, 1 * CORES);
  `CHECK_PORT_WIDTH(txop_ready_o, 1 * CORES);
  `CHECK_PORT_WIDTH(txop_op_i, 3 * CORES);
  `CHECK_PORT_WIDTH(txop_code_i, 8 * CORES);
  `CHECK_PORT_WIDTH(txop_rsp_valid_o, 1 * CORES);
  `CHECK_PORT_WIDTH(txop_rsp_status_o, 2 * CORES);
  `CHECK_PORT_WIDTH(txop_rsp_depth_o, 3 * CORES);
  `CHECK_PORT_WIDTH(txab_valid_o, 1 * CORES);
  `CHECK_PORT_WIDTH(txab_reason_o, 4 * CORES);
  `CHECK_PORT_WIDTH(txab_code_o, 8 * CORES);
  `CHECK_PORT_WIDTH(txab_retry_o, 1 * CORES);
  `CHECK_PORT_WIDTH(txab_token_o, 1 * CORES);

  // Transactional accesses, two lanes a core
  `CHECK_PORT_WIDTH(txa_req_valid_i, 1 * lanes);
  `CHECK_PORT_WIDTH(txa_req_ready_o, 1 * lanes);
  `CHECK_PORT_WIDTH(txa_req_store_i, 1 * lanes);
  `CHECK_PORT_WIDTH(txa_req_addr_i, 48 * lanes);
  `CHECK_PORT_WIDTH(txa_req_size_i, 2 * lanes);
  `CHECK_PORT_WIDTH(txa_req_wdata_i, 64 * lanes);
  `CHECK_PORT_WIDTH(txa_req_mask_i, 8 * lanes);
  `CHECK_PORT_WIDTH(txa_req_tag_i, 4 * lanes);
  `CHECK_PORT_WIDTH(txa_rsp_valid_o, 1 * lanes);
  `CHECK_PORT_WIDTH(txa_rsp_tag_o, 4 * lanes);
  `CHECK_PORT_WIDTH(txa_rsp_status_o, 2 * lanes);
  `CHECK_PORT_WIDTH(txa_rsp_rdata_o, 64 * lanes);

  // Shootdown commands
  `CHECK_PORT_WIDTH(sd_req_valid_i, 1 * CORES);
  `CHECK_PORT_WIDTH(sd_req_ready_o, 1 * CORES);
  `CHECK_PORT_WIDTH(sd_req_type_i, 3 * CORES);
  `CHECK_PORT_WIDTH(sd_req_virt_i, 1 * CORES);
  `CHECK_PORT_WIDTH(sd_req_vmid_i, 14 * CORES);
  `CHECK_PORT_WIDTH(sd_req_asid_i, 16 * CORES);
  `CHECK_PORT_WIDTH(sd_req_addr_i, 64 * CORES);
  `CHECK_PORT_WIDTH(sd_ack_valid_o, 1 * CORES);
  `CHECK_PORT_WIDTH(sd_ack_err_o, 1 * CORES);

  // Cluster channels
  `CHECK_PORT_WIDTH(req_valid_o, 1);
  `CHECK_PORT_WIDTH(req_credit_i, 1);
  `CHECK_PORT_WIDTH(req_op_o, 3);
  `CHECK_PORT_WIDTH(req_addr_o, 48);
  `CHECK_PORT_WIDTH(req_src_o, 5);
  `CHECK_PORT_WIDTH(req_txid_o, 10);
  `CHECK_PORT_WIDTH(wdat_valid_o, 1);
  `CHECK_PORT_WIDTH(wdat_credit_i, 1);
  `CHECK_PORT_WIDTH(wdat_data_o, 256);
  `CHECK_PORT_WIDTH(wdat_be_o, 32);
  `CHECK_PORT_WIDTH(wdat_last_o, 1);
  `CHECK_PORT_WIDTH(rsp_valid_i, 1);
  `CHECK_PORT_WIDTH(rsp_op_i, 2);
  `CHECK_PORT_WIDTH(rsp_txid_i, 10);
  `CHECK_PORT_WIDTH(rsp_data_i, 256);
  `CHECK_PORT_WIDTH(rsp_beat_i, 1);
  `CHECK_PORT_WIDTH(rsp_err_i, 1);
  `CHECK_PORT_WIDTH(snp_valid_i, 1);
  `CHECK_PORT_WIDTH(snp_credit_o, 1);
  `CHECK_PORT_WIDTH(snp_op_i, 2);
  `CHECK_PORT_WIDTH(snp_line_i, 42);
  `CHECK_PORT_WIDTH(snp_src_i, 5);
  `CHECK_PORT_WIDTH(snp_id_i, 6);
  `CHECK_PORT_WIDTH(srsp_valid_o, 1);
  `CHECK_PORT_WIDTH(srsp_id_o, 6);
  `CHECK_PORT_WIDTH(srsp_resp_o, 2);
  `CHECK_PORT_WIDTH(srsp_data_o, 256);
  `CHECK_PORT_WIDTH(srsp_beat_o, 1);
  `CHECK_PORT_WIDTH(link_active_o, 1);

  // APB and interrupt
  `CHECK_PORT_WIDTH(psel_i, 1);
  `CHECK_PORT_WIDTH(penable_i, 1);
  `CHECK_PORT_WIDTH(pwrite_i, 1);
  `CHECK_PORT_WIDTH(paddr_i, 12);
  `CHECK_PORT_WIDTH(pwdata_i, 32);
  `CHECK_PORT_WIDTH(pstrb_i, 4);
  `CHECK_PORT_WIDTH(pprot_i, 3);
  `CHECK_PORT_WIDTH(prdata_o, 32);
  `CHECK_PORT_WIDTH(pready_o, 1);
  `CHECK_PORT_WIDTH(pslverr_o, 1);
  `CHECK_PORT_WIDTH(irq_o, 1);

  $display("port widths: %0d ports checked at %0d cores", ports_checked, CORES);
  min_checks = 0;
endtask

`undef CHECK_PORT_WIDTH

// The snooping agent's requests make the home snoop the block, which answers ACK
task automatic test_snoop_ack();
  build_random_world(3, 16);
  wait_cycles(50);
  if (home.snp_credits != SNP_CREDITS) begin
    fail($sformatf(
         "home holds %0d SNP credits after link-up, the block returns %0d",
         home.snp_credits,
         SNP_CREDITS
         ));
  end
  snooper_on(POOL_BASE);
  snooper.request_percent = 40;
  snooper.max_outstanding = 8;
  for (int round = 0; round < 6; round++) begin
    for (int c = 0; c < CORES; c++) for (int i = 0; i < 10; i++) random_lookup(c);
    wait_cycles(400);
  end
  snooper.enabled = 1'b0;
  wait_all_idle();
  while (!home.idle()) @(posedge clk);
  wait_cycles(10);
  if (home.snoops_sent < 50) fail($sformatf("only %0d snoops sent", home.snoops_sent));
  if (home.srsp_acks != home.snoops_sent) begin
    fail($sformatf("%0d snoops sent, %0d answered ACK", home.snoops_sent, home.srsp_acks));
  end
  if (home.snp_credits != SNP_CREDITS) begin
    fail($sformatf(
         "home holds %0d SNP credits when idle, expected %0d", home.snp_credits, SNP_CREDITS));
  end
  $display("snoops: %0d sent, %0d ACK, %0d agent requests", home.snoops_sent, home.srsp_acks,
           snooper.requests);
  min_checks = CORES * 30;
endtask

// Random contexts, addresses and page tables
task automatic test_random();
  int lookups;
  int space_count;
  int pages;
  int guest_count;
  if (!$value$plusargs("LOOKUPS=%d", lookups)) lookups = 250;
  if (!$value$plusargs("SPACES=%d", space_count)) space_count = 6;
  if (!$value$plusargs("PAGES=%d", pages)) pages = 40;
  build_random_world(space_count, pages);
  if ($value$plusargs("GUESTS=%d", guest_count)) add_random_guests(guest_count);
  snooper_on(POOL_BASE);
  home.rsp_gap_percent = $urandom_range(0, 50);
  home.credit_gap = $urandom_range(0, 3);
  if ($value$plusargs("REQ_CREDITS=%d", home.req_credits)) begin
    pulse_reset(3);
    for (int c = 0; c < CORES; c++) cores[c].answer_bound = 100000;
  end
  void'($value$plusargs("RSP_GAP=%d", home.rsp_gap_percent));
  void'($value$plusargs("CREDIT_GAP=%d", home.credit_gap));
  if ($test$plusargs("REUSE_TAGS")) for (int c = 0; c < CORES; c++) cores[c].reuse_tags = 1'b1;
  $display(
      "random: %0d spaces of %0d pages, %0d guests, %0d lookups a core, response gaps %0d%%, credit gap %0d, %0d REQ credits",
      space_count, pages, random_guests.size(), lookups, home.rsp_gap_percent, home.credit_gap,
      home.req_credits);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = $urandom_range(0, 60);
  for (int round = 0; round < 5; round++) begin
    for (int c = 0; c < CORES; c++) for (int i = 0; i < lookups / 5; i++) random_lookup(c);
    wait_all_idle();
  end
  snooper.enabled = 1'b0;
  min_checks = CORES * (lookups / 5) * 5;
endtask


// Fault order on the final address, 512 GiB leaves
skh_lookup order_items[$];
bit [49:0] order_gpas[$];

function automatic void order_expect(int core, skh_lane_e lane, skh_ctx_t c, bit [63:0] va,
                                   skh_acc_e acc, bit [1:0] fault, bit [49:0] gpa, string label);
  skh_lookup item;
  item = expect_fault(core % CORES, lane, c, va, acc, fault, label);
  order_items.push_back(item);
  order_gpas.push_back(fault == FLT_GUEST_PAGE ? gpa : 50'd0);
endfunction

task automatic order_check();
  wait_all_idle();
  foreach (order_items[i]) begin
    skh_lookup item;
    item = order_items[i];
    if (!item.answered) fail($sformatf("scratch: not answered: %s", item.describe()));
    else if (int'(item.fault) != item.want_fault || item.gpa != order_gpas[i])
      fail($sformatf("scratch: %s got fault %0d gpa %h, want %0d gpa %h: %s", item.label,
                     item.fault, item.gpa, item.want_fault, order_gpas[i], item.describe()));
    else $display("scratch ok: %-44s fault %0d gpa %h", item.label, item.fault, item.gpa);
  end
  order_items.delete();
  order_gpas.delete();
endtask

function automatic bit [63:0] order_leaf_gpa(skh_space space, bit [63:0] va, int level);
  bit [63:0] pte;
  pte = space.pt.get_pte(space.root, space.levels, 1'b0, va, level);
  return {8'h0, pte[53:10], 12'h0};
endfunction

task automatic test_fault_order();
  skh_guest guest;
  skh_guest guest48;
  skh_space vs;
  skh_space vs48;
  skh_space host;
  skh_space host48;
  skh_ctx_t c;
  bit [63:0] va;
  bit [63:0] gpa;
  bit [43:0] wide_ppn;
  int core;

  guest = new_guest(ATP_SV39, 14'h011);
  guest48 = new_guest(ATP_SV48, 14'h012);
  vs = new_space(ATP_SV39);
  vs48 = new_space(ATP_SV48);
  host = new_space(ATP_SV39);
  host48 = new_space(ATP_SV48);
  wide_ppn = 44'h10_0000_0000;

  for (int pass = 0; pass < 2; pass++) begin
    core = pass * 3;

    // 1. Stage-1 leaf checks ahead of an unmapped final GPA
    va = 64'h0000_0000_3000_0000;
    if (pass == 0) begin
      gpa = guest_gpa(12);
      vs.map(va, 44'(gpa >> 12), 12, PF_RA | PF_D);
    end
    gpa = order_leaf_gpa(vs, va, 0);
    order_expect(core, data_lane(), guest.ctx(vs), va + 64'h40, SKH_ACC_STORE, FLT_PAGE, 0,
               "RO VS page, unmapped GPA, store");
    order_expect(core + 1, data_lane(), guest.ctx(vs), va + 64'h48, SKH_ACC_LOAD, FLT_GUEST_PAGE,
               50'(gpa + 64'h48), "RO VS page, unmapped GPA, load");
    order_expect(core + 2, LANE_ITLB, guest.ctx(vs), va + 64'h4c, SKH_ACC_FETCH, FLT_PAGE, 0,
               "RO VS page, unmapped GPA, fetch");
    order_expect(core + 3, data_lane(), guest.ctx(vs, PRIV_U), va + 64'h50, SKH_ACC_LOAD, FLT_PAGE,
               0, "S VS page, unmapped GPA, U load");
    order_check();

    // Both DTLB lanes in one cycle, one walk, two answers
    for (int k = 0; k < CORES; k++) cores[k].hold = 1'b1;
    order_expect(core + 4, LANE_DTLB0, guest.ctx(vs), va + 64'h60, SKH_ACC_STORE, FLT_PAGE, 0,
               "same walk, store");
    order_expect(core + 4, LANE_DTLB1, guest.ctx(vs), va + 64'h68, SKH_ACC_LOAD, FLT_GUEST_PAGE,
               50'(gpa + 64'h68), "same walk, load");
    for (int k = 0; k < CORES; k++) cores[k].hold = 1'b0;
    order_check();

    // A and D clear (Svade), U page and SUM, 2 MiB VS page
    va = 64'h0000_0000_3000_1000;
    if (pass == 0) vs.map(va, 44'(guest_gpa(12) >> 12), 12, PF_V | PF_R | PF_W);
    gpa = order_leaf_gpa(vs, va, 0);
    order_expect(core, data_lane(), guest.ctx(vs), va + 64'h8, SKH_ACC_LOAD, FLT_PAGE, 0,
               "A clear, unmapped GPA, load");
    va = 64'h0000_0000_3000_2000;
    if (pass == 0) vs.map(va, 44'(guest_gpa(12) >> 12), 12, PF_V | PF_R | PF_W | PF_A);
    gpa = order_leaf_gpa(vs, va, 0);
    order_expect(core + 1, data_lane(), guest.ctx(vs), va + 64'h8, SKH_ACC_STORE, FLT_PAGE, 0,
               "D clear, unmapped GPA, store");
    order_expect(core + 2, data_lane(), guest.ctx(vs), va + 64'h10, SKH_ACC_LOAD, FLT_GUEST_PAGE,
               50'(gpa + 64'h10), "D clear, unmapped GPA, load");
    va = 64'h0000_0000_3000_3000;
    if (pass == 0) vs.map(va, 44'(guest_gpa(12) >> 12), 12, PF_RWXAD | PF_U);
    gpa = order_leaf_gpa(vs, va, 0);
    order_expect(core + 3, data_lane(), guest.ctx(vs), va + 64'h18, SKH_ACC_LOAD, FLT_PAGE, 0,
               "U page no SUM, unmapped GPA");
    order_expect(core + 4, data_lane(), guest.ctx(vs, PRIV_S, 1'b1), va + 64'h18, SKH_ACC_LOAD,
               FLT_GUEST_PAGE, 50'(gpa + 64'h18), "U page vsstatus.SUM, unmapped GPA");
    order_expect(core + 5, LANE_ITLB, guest.ctx(vs, PRIV_S, 1'b1), va + 64'h18, SKH_ACC_FETCH,
               FLT_PAGE, 0, "S fetch of U page, unmapped GPA");
    va = 64'h0000_0000_3020_0000;
    if (pass == 0) vs.map(va, 44'(guest_gpa(21) >> 12), 21, PF_RA | PF_D | PF_X);
    gpa = order_leaf_gpa(vs, va, 1);
    order_expect(core + 6, data_lane(), guest.ctx(vs), va + 64'h1_2340, SKH_ACC_STORE, FLT_PAGE, 0,
               "RO 2 MiB VS page, unmapped GPA, store");
    order_expect(core + 7, data_lane(), guest.ctx(vs), va + 64'h1_2348, SKH_ACC_LOAD,
               FLT_GUEST_PAGE, 50'(gpa + 64'h1_2348), "RO 2 MiB VS page, unmapped GPA, load");
    order_check();

    // Implicit faults are not behind the stage-1 check
    c = guest.ctx(vs);
    c.vsatp = {4'(ATP_SV39), 16'h0777, 44'h7_0000};
    order_expect(core, data_lane(), c, 64'h0000_0000_4080_0010, SKH_ACC_STORE, FLT_GUEST_PAGE,
               50'h7000_0008, "VS root GPA unmapped, store");

    // 2. 512 GiB leaves
    va = 64'h0000_5000_0000_0000;
    if (pass == 0) host48.set_pte(va, 3, {10'b0, 44'h800_0000, 2'b00, PF_RWXAD});
    order_expect(core, data_lane(), host48.ctx(), va + 64'h123, SKH_ACC_LOAD, FLT_PAGE, 0,
               "Sv48 level-3 leaf, load");
    order_expect(core + 1, data_lane(), host48.ctx(), va + 64'h1_0000_0128, SKH_ACC_STORE,
               FLT_PAGE, 0, "Sv48 level-3 leaf, store");
    order_expect(core + 2, LANE_ITLB, host48.ctx(), va + 64'h40_0000_0000, SKH_ACC_FETCH, FLT_PAGE,
               0, "Sv48 level-3 leaf, fetch");
    if (pass == 0) vs48.set_pte(va, 3, {10'b0, 44'h800_0000, 2'b00, PF_RWXAD});
    order_expect(core + 3, data_lane(), guest48.ctx(vs48), va + 64'h123, SKH_ACC_LOAD, FLT_PAGE, 0,
               "VS Sv48 level-3 leaf, load");
    gpa = 64'h0200_0000_0000;
    if (pass == 0) guest48.pt.set_pte(guest48.root, 4, 1'b1, gpa, 3,
                                      {10'b0, 44'h800_0000, 2'b00, PF_RWXAD | PF_U});
    va = 64'h0000_0000_3100_0000;
    if (pass == 0) vs.map(va, 44'((gpa + 64'h5_6000) >> 12), 12, PF_RA);
    order_expect(core + 4, data_lane(), guest48.ctx(vs), va + 64'h20, SKH_ACC_LOAD, FLT_GUEST_PAGE,
               50'(gpa + 64'h5_6020), "Sv48x4 level-3 leaf, final, load");
    order_expect(core + 5, data_lane(), guest48.ctx(vs), va + 64'h28, SKH_ACC_STORE, FLT_PAGE, 0,
               "Sv48x4 level-3 leaf, final, RO store");
    c = guest48.ctx(vs);
    c.vsatp = {4'(ATP_SV39), 16'h0778, 44'((gpa + 64'h10_0000) >> 12)};
    order_expect(core + 6, data_lane(), c, 64'h0000_0000_4080_0010, SKH_ACC_STORE, FLT_GUEST_PAGE,
               50'(gpa + 64'h10_0008), "Sv48x4 level-3 leaf, implicit");
    order_check();

    // 3. Leaf beyond 48 bits
    va = 64'h0000_0000_0123_4000;
    if (pass == 0) host.map(va, wide_ppn | 44'h123, 12, PF_RA | PF_D);
    order_expect(core, data_lane(), host.ctx(), va + 64'h8, SKH_ACC_STORE, FLT_PAGE, 0,
               "wide leaf, RO, store");
    order_expect(core + 1, data_lane(), host.ctx(), va + 64'h10, SKH_ACC_LOAD, FLT_ACCESS, 0,
               "wide leaf, RO, load");
    order_expect(core + 2, LANE_ITLB, host.ctx(), va + 64'h14, SKH_ACC_FETCH, FLT_PAGE, 0,
               "wide leaf, no X, fetch");
    order_expect(core + 3, data_lane(), host.ctx(PRIV_U), va + 64'h18, SKH_ACC_LOAD, FLT_PAGE, 0,
               "wide leaf, S page, U load");
    va = 64'h0000_0000_0123_5000;
    if (pass == 0) host.map(va, wide_ppn | 44'h124, 12, PF_V | PF_R | PF_W);
    order_expect(core + 4, data_lane(), host.ctx(), va + 64'h8, SKH_ACC_LOAD, FLT_PAGE, 0,
               "wide leaf, A clear, load");
    va = 64'h0000_0000_3200_0000;
    if (pass == 0) begin
      gpa = guest_gpa(12);
      vs.map(va, 44'(gpa >> 12), 12, PF_RA | PF_D);
      guest.map(gpa, wide_ppn | 44'h125, 12, PF_RWXAD | PF_U);
    end
    order_expect(core + 5, data_lane(), guest.ctx(vs), va + 64'h8, SKH_ACC_STORE, FLT_PAGE, 0,
               "wide G leaf, RO VS page, store");
    order_expect(core + 6, data_lane(), guest.ctx(vs), va + 64'h10, SKH_ACC_LOAD, FLT_ACCESS, 0,
               "wide G leaf, RO VS page, load");
    va = 64'h0000_0000_4000_0000;
    if (pass == 0) host.set_pte(va, 1, {10'b0, wide_ppn, 2'b00, PF_V});
    order_expect(core + 7, data_lane(), host.ctx(), va + 64'h8, SKH_ACC_STORE, FLT_ACCESS, 0,
               "wide table pointer, store");
    order_check();
  end
  min_checks = 2 * 30;
endtask
