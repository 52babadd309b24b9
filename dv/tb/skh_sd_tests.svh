// Shootdown and walk-cache tests, included in tb_top

// Guest physical pages of the walk-cache and GPA tests sit here, mapped by
// 4 KiB G-stage pages outside the one-to-one regions
localparam bit [63:0] SD_GPA_BASE = 64'h0000_0180_0000_0000;

// Until the walker's bound is in the interface specification
int sd_progress_bound = 2000;

bit [47:0] sd_tx_lines[MAX_CORES];
int unsigned sd_changes;
int unsigned sd_extra_commands;
bit sd_churn_on;
bit sd_churn_running;

task automatic run_sd_test(string name);
  case (name)
    "sd_types": test_sd_types();
    "sd_reserved": test_sd_reserved();
    "sd_latency": test_sd_latency();
    "sd_wcache_reads": test_sd_wcache_reads();
    "sd_wcache_modes": test_sd_wcache_modes();
    "sd_stale_walk_progress": test_sd_stale_walk_progress();
    "sd_walk_after_ack": test_sd_walk_after_ack();
    "sd_fill_race": test_sd_fill_race();
    "sd_tx_mark": test_sd_tx_mark();
    "sd_commit_race": test_sd_commit_race();
    "sd_reset": test_sd_reset();
    "sd_all_cores": test_sd_all_cores();
    "sd_random": test_sd_random();
    "sd_tx_random": test_sd_tx_random();
    "sd_token_holder": test_sd_token_holder();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

// Commands, changes and waits

function automatic skh_sd_cmd sd_post(int core, bit [2:0] kind, bit virt, bit [13:0] vmid,
                                      bit [15:0] asid, bit [63:0] addr, skh_sd_batch batch = null,
                                      string label = "");
  return cores[core%CORES].sd.post(kind, virt, vmid, asid, addr, batch, label);
endfunction

function automatic skh_sd_batch sd_change(bit [47:0] pa, bit [63:0] value);
  skh_sd_batch batch;
  batch = new();
  batch.changes.push_back(ref_model.change_pte(pa, value, cycle));
  sd_changes++;
  return batch;
endfunction

task automatic sd_wait(skh_sd_cmd command, int bound = 5000);
  longint unsigned start;
  start = cycle;
  while (!command.acked && !command.lost) begin
    @(posedge clk);
    if (cycle - start > longint'(bound)) begin
      fail($sformatf("shootdown not acknowledged within %0d cycles: %s", bound, command.describe()
           ));
      return;
    end
  end
endtask

task automatic sd_wait_lookup(skh_lookup item, int bound = 20000);
  longint unsigned start;
  start = cycle;
  while (!item.answered) begin
    @(posedge clk);
    if (cycle - start > longint'(bound)) begin
      fail($sformatf("lookup not answered within %0d cycles: %s", bound, item.describe()));
      return;
    end
  end
endtask

function automatic bit [63:0] sd_leaf(bit [43:0] ppn, bit [7:0] flags);
  return {10'b0, ppn, 2'b00, flags};
endfunction

function automatic bit [47:0] sd_table_of(bit [63:0] pte);
  bit [43:0] ppn;
  ppn = pte[PTE_PPN_LSB+:PTE_PPN_W];
  return {ppn[35:0], 12'b0};
endfunction

// Level of the leaf that maps va, or -1
function automatic int sd_leaf_level(bit [43:0] root, int levels, bit x4, bit [63:0] va);
  for (int level = levels - 1; level >= 0; level--) begin
    bit [47:0] addr;
    bit [63:0] pte;
    addr = pt.pte_addr(root, levels, x4, va, level);
    if (addr == '1) return -1;
    pte = mem.read64(addr);
    if (!pte[PTE_V]) return -1;
    if (pte[PTE_R] || pte[PTE_X]) return level;
  end
  return -1;
endfunction

// The leaf of va in a space, remapped to a fresh page of the same size
function automatic skh_sd_batch sd_remap(skh_space space, bit [63:0] va, int size_log2,
                                         output bit [43:0] ppn);
  bit [47:0] addr;
  bit [63:0] pte;
  addr = space.pte_addr(va, (size_log2 - 12) / 9);
  pte = mem.read64(addr);
  ppn = data_ppn(size_log2);
  pte[PTE_PPN_LSB+:PTE_PPN_W] = ppn;
  return sd_change(addr, pte);
endfunction

// The ADDR_ASID through GLOBAL commands that cover one address of a context
function automatic skh_sd_cmd sd_cover(int core, bit [2:0] kind, skh_ctx_t lookup_ctx,
                                       bit [63:0] va, skh_sd_batch batch, string label);
  bit [15:0] asid;
  bit [13:0] vmid;
  asid = lookup_ctx.virt ? lookup_ctx.vsatp[59:44] : lookup_ctx.satp[59:44];
  vmid = lookup_ctx.virt ? lookup_ctx.hgatp[57:44] : 14'd0;
  return sd_post(core, kind, lookup_ctx.virt, vmid, asid, va, batch, label);
endfunction

// Every type, host and guest: a leaf is remapped, the command acknowledged,
// and every core then sees the new page
task automatic test_sd_types();
  skh_space host_space;
  skh_space guest_space;
  skh_guest guest;
  bit [63:0] vas[2];
  int sizes[2];
  host_space = new_space(ATP_SV39);
  guest_space = new_space(ATP_SV48);
  vas[0] = 64'h0000_0000_1234_5000;
  vas[1] = 64'h0000_0000_2860_0000;
  sizes[0] = 12;
  sizes[1] = 21;
  foreach (vas[i]) begin
    host_space.map(vas[i], data_ppn(sizes[i]), sizes[i], PF_RWXAD);
    guest_space.map(vas[i], data_ppn(sizes[i]), sizes[i], PF_RWXAD | PF_U);
  end
  guest = new_guest(ATP_SV48, 14'h123);
  guest.identity(DATA_BASE, 48'h0000_4000_0000);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 10;

  for (int virt = 0; virt < 2; virt++) begin
    for (int kind = SDT_ADDR_ASID; kind <= SDT_GLOBAL; kind++) begin
      for (int page = 0; page < 2; page++) begin
        skh_ctx_t lookup_ctx;
        skh_space space;
        skh_sd_batch batch;
        skh_sd_cmd command;
        bit [43:0] ppn;
        bit [63:0] va;
        if (kind == SDT_GPA && virt == 0) continue;
        space = virt ? guest_space : host_space;
        lookup_ctx = virt ? guest.ctx(guest_space, PRIV_U) : host_space.ctx();
        va = vas[page] + 64'h80;

        // Fill every L1 and the L2
        for (int c = 1; c < CORES; c++) begin
          void'(expect_fault(
              c,
              c % 2 ? LANE_DTLB0 : LANE_ITLB,
              lookup_ctx,
              va,
              c % 2 ? SKH_ACC_LOAD : SKH_ACC_FETCH,
              FLT_NONE,
              "warm"
          ));
        end
        wait_all_idle();

        batch   = sd_remap(space, vas[page], sizes[page], ppn);
        command = sd_cover(0, 3'(kind), lookup_ctx, va, batch, "types");
        sd_wait(command);
        for (int c = 1; c < CORES; c++) begin
          void'(expect_pa(
              c,
              c % 2 ? LANE_DTLB0 : LANE_ITLB,
              lookup_ctx,
              va,
              c % 2 ? SKH_ACC_LOAD : SKH_ACC_FETCH,
              page_pa(
                  ppn, sizes[page], va
              ),
              $sformatf(
                  "after %s", skh_sd_type_name(3'(kind)))
          ));
        end
        wait_all_idle();
      end
    end
  end

  // GPA: a G-stage leaf of the guest is remapped
  begin
    skh_sd_batch batch;
    skh_sd_cmd command;
    bit [63:0] va;
    bit [63:0] gpa;
    bit [43:0] host_ppn;
    bit [47:0] g_addr;
    bit [63:0] g_pte;
    skh_ctx_t lookup_ctx;
    va  = 64'h0000_0000_3300_0000;
    gpa = SD_GPA_BASE + 64'h5000;
    guest_space.map(va, 44'(gpa >> 12), 12, PF_RWXAD | PF_U);
    guest.map(gpa, data_ppn(12), 12, PF_RWXAD | PF_U);
    lookup_ctx = guest.ctx(guest_space, PRIV_U);
    for (int c = 1; c < CORES; c++) begin
      void'(expect_fault(c, LANE_DTLB1, lookup_ctx, va + 64'h10, SKH_ACC_LOAD, FLT_NONE, "warm"));
    end
    wait_all_idle();
    g_addr = pt.pte_addr(guest.root, guest.levels, 1'b1, gpa, 0);
    g_pte = mem.read64(g_addr);
    host_ppn = data_ppn(12);
    g_pte[PTE_PPN_LSB+:PTE_PPN_W] = host_ppn;
    batch = sd_change(g_addr, g_pte);
    command = sd_post(0, SDT_GPA, 1'b1, guest.vmid, 16'h0, gpa, batch, "G-stage leaf");
    sd_wait(command);
    for (int c = 1; c < CORES; c++) begin
      void'(expect_pa(
          c,
          LANE_DTLB1,
          lookup_ctx,
          va + 64'h10,
          SKH_ACC_LOAD,
          page_pa(
              host_ppn, 12, va + 64'h10
          ),
          "after GPA"
      ));
    end
    wait_all_idle();
  end
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
  min_checks = (CORES - 1) * 42;
endtask

// The L1 entry of core 1 must still hit with the old page
task automatic sd_expect_kept(skh_space space, bit [63:0] va, bit [47:0] old_pa,
                              skh_sd_cmd command);
  skh_lookup item;
  item = cores[1].lookup(LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD);
  sd_wait_lookup(item);
  if (item.paddr != old_pa) begin
    fail($sformatf(
         "%s invalidated an entry it does not cover: pa %h after it, old %h",
         command.describe(),
         item.paddr,
         old_pa
         ));
  end else if (item.latency > 2) begin
    fail($sformatf(
         "%s: the L1 missed (%0d cycles) on an entry it must keep", command.describe(), item.latency
         ));
  end
endtask

// Reserved types and commands for other contexts invalidate nothing of the
// host's, so an L1 entry whose PTE changed keeps giving the old page
task automatic test_sd_reserved();
  skh_space space;
  skh_sd_batch batch;
  bit [63:0] va;
  bit [43:0] old_ppn;
  bit [43:0] new_ppn;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_0456_7000;
  old_ppn = data_ppn(12);
  space.map(va, old_ppn, 12, PF_RWXAD);
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  void'(expect_pa(1, LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD, page_pa(old_ppn, 12, va), "warm"));
  wait_all_idle();

  // The change has no covering command yet, so old and new are both allowed
  new_ppn = data_ppn(12);
  batch   = sd_change(space.pte_addr(va, 0), sd_leaf(new_ppn, PF_RWXAD));
  for (int kind = 6; kind < 8; kind++) begin
    skh_sd_cmd command;
    command = sd_post(0, 3'(kind), 1'b0, 14'h0, space.asid, va, null, "reserved");
    sd_wait(command);
    if (!command.err) fail($sformatf("reserved type %0d acknowledged without the error bit", kind));
    sd_expect_kept(space, va + 64'h8, page_pa(old_ppn, 12, va + 64'h8), command);
  end

  // Commands for other contexts leave the entry alone too
  begin
    skh_sd_cmd others[$];
    others.push_back(sd_post(0, SDT_ADDR_ASID, 1'b0, 14'h0, space.asid + 16'h1, va));
    others.push_back(sd_post(0, SDT_ASID, 1'b0, 14'h0, space.asid + 16'h1, 0));
    others.push_back(sd_post(0, SDT_ADDR_ASID, 1'b1, 14'h77, space.asid, va));
    others.push_back(sd_post(0, SDT_ADDR, 1'b1, 14'h77, 16'h0, va));
    others.push_back(sd_post(0, SDT_ASID, 1'b1, 14'h77, space.asid, 0));
    others.push_back(sd_post(0, SDT_VMID, 1'b1, 14'h77, 16'h0, 0));
    others.push_back(sd_post(0, SDT_GPA, 1'b1, 14'h77, 16'h0, {8'h0, old_ppn, 12'h0}));
    foreach (others[i]) begin
      sd_wait(others[i]);
      sd_expect_kept(space, va + 64'h10, page_pa(old_ppn, 12, va + 64'h10), others[i]);
    end
  end

  // Reserved commands from every core at once, then the real one
  for (int c = 0; c < CORES; c++) void'(sd_post(c, 3'(6 + c % 2), c % 2, 14'(c), 16'(c), 0));
  wait_all_idle();
  begin
    skh_sd_cmd command;
    command = sd_post(2, SDT_ADDR_ASID, 1'b0, 14'h0, space.asid, va, batch, "covering");
    sd_wait(command);
  end
  void'(expect_pa(
      1,
      LANE_DTLB1,
      space.ctx(),
      va,
      SKH_ACC_LOAD,
      page_pa(
          new_ppn, 12, va
      ),
      "after the covering command"
  ));
  wait_all_idle();
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 30;
  min_checks = 11;
endtask

// Latency at the issuer with every core translating at full rate against a
// 60-cycle memory
task automatic test_sd_latency();
  int run_cycles;
  int kinds[4];
  int targets[4];
  if (!$value$plusargs("SD_CYCLES=%d", run_cycles)) run_cycles = 6000;
  build_random_world(6, 40);
  home.latency = 60;
  home.rsp_gap_percent = 0;
  home.credit_gap = 0;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  kinds   = '{SDT_ADDR_ASID, SDT_ADDR, SDT_ASID, SDT_VMID};
  targets = '{48, 48, 120, 120};
  fork
    begin
      longint unsigned stop;
      stop = cycle + longint'(run_cycles);
      while (cycle < stop) begin
        for (int c = 0; c < CORES; c++) begin
          while (cores[c].lane_queue[0].size() + cores[c].lane_queue[1].size() +
                 cores[c].lane_queue[2].size() < 12) begin
            random_lookup(c);
          end
        end
        @(posedge clk);
      end
    end
    begin
      longint unsigned stop;
      stop = cycle + longint'(run_cycles) - 300;
      wait_cycles(300);
      while (cycle < stop) begin
        for (int c = 0; c < CORES; c++) begin
          if (cores[c].sd.pending() == 0 && chance(1)) begin
            skh_space space;
            int pick;
            space = random_spaces[$urandom_range(random_spaces.size()-1)];
            pick  = kinds[$urandom_range(3)];
            void'(sd_post(
                c,
                3'(pick),
                1'b0,
                14'h0,
                space.asid,
                space.page_va[$urandom_range(
                    space.page_va.size()-1
                )],
                null,
                "latency"
            ));
          end
        end
        @(posedge clk);
      end
    end
  join
  wait_all_idle();

  foreach (kinds[k]) begin
    int worst;
    int count;
    worst = 0;
    count = 0;
    for (int c = 0; c < CORES; c++) begin
      count += cores[c].sd.by_type[kinds[k]];
      if (cores[c].sd.max_latency[kinds[k]] > worst) worst = cores[c].sd.max_latency[kinds[k]];
    end
    $display("sd latency: %s commands %0d max %0d cycles target %0d", skh_sd_type_name(3'(kinds[k])
             ), count, worst, targets[k]);
    if (count == 0) fail($sformatf("no %s command completed", skh_sd_type_name(3'(kinds[k]))));
    if (worst > targets[k]) begin
      fail(
          $sformatf(
          "%s took %0d cycles, the target is %0d", skh_sd_type_name(3'(kinds[k])), worst, targets[k]
          ));
    end
  end
  min_checks = CORES * 20;
endtask

// ReadOnce requests per walk with the walk caches on, for repeated walks in
// one address space. A nested walk never needs more than 24.
function automatic int sd_reads_since(int first);
  int reads;
  reads = 0;
  for (int i = first; i < home.req_log.size(); i++) begin
    if (home.req_log[i].op == REQ_READ_ONCE) reads++;
  end
  return reads;
endfunction

task automatic sd_walks(string name, skh_ctx_t lookup_ctx, bit [63:0] vas[$], int full_reads,
                        int cap);
  int first_reads;
  int worst;
  int total;
  first_reads = 0;
  worst = 0;
  total = 0;
  foreach (vas[i]) begin
    skh_lookup item;
    int mark;
    mark = home.req_log.size();
    item = cores[0].lookup(LANE_DTLB0, lookup_ctx, vas[i], SKH_ACC_LOAD);
    item.want_fault = FLT_NONE;
    sd_wait_lookup(item);
    wait_cycles(4);
    if (i == 0) first_reads = sd_reads_since(mark);
    else begin
      int reads;
      reads = sd_reads_since(mark);
      total += reads;
      if (reads > worst) worst = reads;
    end
    if (sd_reads_since(mark) > cap) begin
      fail($sformatf(
           "%s walk %0d made %0d reads, at most %0d allowed", name, i, sd_reads_since(mark), cap));
    end
  end
  $display("wcache reads: %s first walk %0d repeated mean %0.2f max %0d without caches %0d", name,
           first_reads, real'(total) / real'(vas.size() - 1), worst, full_reads);
endtask

task automatic test_sd_wcache_reads();
  skh_space sv39;
  skh_space sv48;
  skh_space vs48;
  skh_guest guest;
  bit [63:0] vas39[$];
  bit [63:0] vas48[$];
  bit [63:0] vas_nested[$];
  bit [63:0] fresh[$];
  int pages = 24;
  sv39 = new_space(ATP_SV39);
  sv48 = new_space(ATP_SV48);
  vs48 = new_space(ATP_SV48);
  for (int p = 0; p < 2 * pages; p++) begin
    bit [63:0] va;
    va = 64'h0000_0000_6040_0000 + 64'(p) * 64'h1000;
    sv39.map(va, data_ppn(12), 12, PF_RWXAD);
    if (p < pages) vas39.push_back(va);
    va = 64'h0000_7f12_3440_0000 + 64'(p) * 64'h1000;
    sv48.map(va, data_ppn(12), 12, PF_RWXAD);
    if (p < pages) vas48.push_back(va);
    else fresh.push_back(va);
    va = 64'h0000_0abc_0020_0000 + 64'(p) * 64'h1000;
    vs48.map(va, 44'((SD_GPA_BASE >> 12) + 64'(p)), 12, PF_RWXAD | PF_U);
    vas_nested.push_back(va);
  end
  guest = new_guest(ATP_SV48, 14'h2a);
  for (int p = 0; p < 2 * pages; p++) begin
    guest.map(SD_GPA_BASE + 64'(p) * 64'h1000, data_ppn(12), 12, PF_RWXAD | PF_U);
  end
  home.rsp_gap_percent = 0;
  home.start_log();
  cores[0].gap_percent = 0;

  sd_walks("Sv39", sv39.ctx(), vas39, 3, 3);
  sd_walks("Sv48", sv48.ctx(), vas48, 4, 4);
  begin
    bit [63:0] first_half[$];
    for (int p = 0; p < pages; p++) first_half.push_back(vas_nested[p]);
    sd_walks("Sv48 over Sv48x4", guest.ctx(vs48, PRIV_U), first_half, 24, 24);
  end

  // A new level-1 table under the Sv48 pages. The ADDR_ASID of one address
  // covers the walk-cache entry for the whole 2 MiB, so fresh pages there
  // must come from the new table.
  begin
    bit [43:0] new_table;
    bit [47:0] pointer_addr;
    bit [47:0] old_table;
    skh_sd_batch batch;
    skh_sd_cmd command;
    pointer_addr = sv48.pte_addr(fresh[0], 1);
    old_table = sd_table_of(mem.read64(pointer_addr));
    new_table = pt.alloc(4096);
    for (int e = 0; e < 512; e++) begin
      bit [63:0] pte;
      pte = mem.read64(old_table + 48'(e * 8));
      if (pte[PTE_V]) pte[PTE_PPN_LSB+:PTE_PPN_W] = data_ppn(12);
      mem.write64({new_table, 12'b0} + 48'(e * 8), pte);
    end
    batch   = sd_change(pointer_addr, sd_leaf(new_table, PF_V));
    command = sd_post(1, SDT_ADDR_ASID, 1'b0, 14'h0, sv48.asid, fresh[0], batch, "new table");
    sd_wait(command);
    foreach (fresh[i]) begin
      skh_lookup item;
      item = cores[0].lookup(LANE_DTLB1, sv48.ctx(), fresh[i], SKH_ACC_LOAD);
      item.label = "fresh page under a new table";
      sd_wait_lookup(item);
    end
  end

  // A G-stage page remapped and shot down by GPA: the G-stage cache must
  // not give the old host page
  begin
    skh_sd_batch batch;
    skh_sd_cmd command;
    bit [63:0] gpa;
    bit [47:0] g_addr;
    bit [63:0] g_pte;
    gpa = SD_GPA_BASE + 64'(pages) * 64'h1000;
    for (int p = pages; p < 2 * pages; p++) begin
      skh_lookup item;
      item = cores[0].lookup(LANE_DTLB0, guest.ctx(vs48, PRIV_U), vas_nested[p], SKH_ACC_LOAD);
      sd_wait_lookup(item);
    end
    g_addr = pt.pte_addr(guest.root, guest.levels, 1'b1, gpa, 0);
    g_pte = mem.read64(g_addr);
    g_pte[PTE_PPN_LSB+:PTE_PPN_W] = data_ppn(12);
    batch = sd_change(g_addr, g_pte);
    command = sd_post(2, SDT_GPA, 1'b1, guest.vmid, 16'h0, gpa, batch, "G-stage page");
    sd_wait(command);
    for (int c = 0; c < 3; c++) begin
      skh_lookup item;
      item = cores[c].lookup(LANE_DTLB0, guest.ctx(vs48, PRIV_U), vas_nested[pages] + 64'h18,
                             SKH_ACC_LOAD);
      item.label = "after GPA";
      sd_wait_lookup(item);
    end
  end
  wait_all_idle();
  min_checks = 4 * pages + 3;
endtask

// Nested walks whose VS-stage and G-stage modes differ. G-stage entries are
// filled at the check of a G-stage PTE, outside any G-stage lookup, and must
// carry the G-stage mode to be found again. A walk of a page next to one
// already walked reads only its stage-1 leaf and its G-stage leaf.
task automatic sd_mode_walks(string name, bit [3:0] vs_mode, bit [3:0] g_mode, bit [13:0] vmid,
                             bit [63:0] va_base, int uncached);
  skh_space vs;
  skh_guest guest;
  int pages = 8;
  vs = new_space(vs_mode);
  guest = new_guest(g_mode, vmid);
  for (int p = 0; p < pages; p++) begin
    vs.map(va_base + 64'(p) * 64'h1000, 44'((SD_GPA_BASE >> 12) + 64'(p)), 12, PF_RWXAD | PF_U);
    guest.map(SD_GPA_BASE + 64'(p) * 64'h1000, data_ppn(12), 12, PF_RWXAD | PF_U);
  end
  for (int p = 0; p < pages; p++) begin
    skh_lookup item;
    int mark;
    int reads;
    mark = home.req_log.size();
    item = cores[0].lookup(LANE_DTLB0, guest.ctx(vs, PRIV_U), va_base + 64'(p) * 64'h1000,
                           SKH_ACC_LOAD);
    item.want_fault = FLT_NONE;
    sd_wait_lookup(item);
    wait_cycles(4);
    reads = sd_reads_since(mark);
    $display("wcache modes: %s walk %0d made %0d reads", name, p, reads);
    if (p == 0 && reads > uncached) begin
      fail($sformatf("%s first walk made %0d reads, at most %0d allowed", name, reads, uncached));
    end
    if (p > 0 && reads != 2) begin
      fail($sformatf("%s walk %0d made %0d reads, 2 expected", name, p, reads));
    end
  end
endtask

task automatic test_sd_wcache_modes();
  home.rsp_gap_percent = 0;
  home.start_log();
  cores[0].gap_percent = 0;
  sd_mode_walks("Sv39 over Sv48x4", ATP_SV39, ATP_SV48, 14'h0d1, 64'h0000_0000_6040_0000, 19);
  sd_mode_walks("Sv48 over Sv39x4", ATP_SV48, ATP_SV39, 14'h0d2, 64'h0000_0abc_0020_0000, 19);
  wait_all_idle();
  min_checks = 16;
endtask

// ADDR_ASID commands every 100 cycles into one 1 GiB region while another
// core misses on valid Sv48 pages there. Every miss must be answered within
// the bound, because a stale walk whose PTEs did not change carries on.
task automatic test_sd_stale_walk_progress();
  skh_space space;
  bit [63:0] region;
  int pages;
  int misses;
  bit stop;
  if (!$value$plusargs("PAGES=%d", pages)) pages = 300;
  if (!$value$plusargs("MISSES=%d", misses)) misses = 1;
  void'($value$plusargs("SD_BOUND=%d", sd_progress_bound));
  space  = new_space(ATP_SV48);
  region = 64'h0000_0042_8000_0000;
  for (int p = 0; p < pages; p++) begin
    space.map(region + 64'(p) * 64'h3000, data_ppn(12), 12, PF_RWXAD);
  end
  home.latency = 60;
  home.rsp_gap_percent = 0;
  cores[1].gap_percent = 0;
  stop = 1'b0;
  fork
    begin
      while (!stop) begin
        void'(sd_post(
            0,
            SDT_ADDR_ASID,
            1'b0,
            14'h0,
            space.asid,
            region + 64'($urandom_range(
                0, 32'h3fff_f000
            )) & ~64'hfff,
            null,
            "region"
        ));
        wait_cycles(100);
      end
    end
    begin
      for (int p = 0; p < pages; p++) begin
        skh_lookup item;
        item = cores[1].lookup(
            p % 2 ? LANE_DTLB0 : LANE_DTLB1,
            space.ctx(),
            region + 64'(p) * 64'h3000 + 64'h40,
            SKH_ACC_LOAD
        );
        item.max_latency = sd_progress_bound;
        item.want_fault = FLT_NONE;
        if (p % misses == misses - 1) sd_wait_lookup(item);
      end
      wait_all_idle();
      stop = 1'b1;
    end
  join
  wait_all_idle();
  $display("stale walk progress: %0d misses, slowest %0d cycles, bound %0d, %0d commands", pages,
           scoreboard.max_walk_latency, sd_progress_bound, cores[0].sd.acked);
  if (cores[0].sd.acked < 10) fail("fewer than ten commands acknowledged during the misses");
  min_checks = pages;
endtask

// A walk whose last PTE read was taken before the change and answered after
// the acknowledge. Its result must not be filled or used.
task automatic sd_walk_race(skh_space space, bit [63:0] va, bit [2:0] kind, bit hold_answer,
                            int delay);
  skh_lookup first;
  skh_sd_batch batch;
  skh_sd_cmd command;
  bit [43:0] ppn;
  bit [41:0] leaf_line;
  longint unsigned start;
  bit seen;
  leaf_line = space.pte_addr(va, 0) >> 6;
  first = cores[0].lookup(LANE_DTLB0, space.ctx(), va, SKH_ACC_LOAD);

  // Answers stop when the leaf read arrives, so the home reads the old leaf
  // and holds it
  start = cycle;
  seen = 1'b0;
  while (!seen && cycle - start < 5000) begin
    @(posedge clk);
    foreach (home.block_txns[id]) begin
      if (home.block_txns[id].op == REQ_READ_ONCE && home.block_txns[id].line() == leaf_line) begin
        seen = 1'b1;
      end
    end
  end
  if (!seen) begin
    fail($sformatf("walk for %h never read its leaf line", va));
    return;
  end
  home.rsp_gap_percent = 100;
  seen = 1'b0;
  while (!seen && cycle - start < 5000) begin
    @(posedge clk);
    foreach (home.rsp_ready[i]) if (home.rsp_ready[i].line() == leaf_line) seen = 1'b1;
  end
  batch = sd_remap(space, va, 12, ppn);
  if (!hold_answer) home.rsp_gap_percent = 0;
  wait_cycles(delay);
  command = sd_post(1 + delay % (CORES - 1), kind, 1'b0, 14'h0, space.asid, va, batch, "walk race");
  start = cycle;
  while (hold_answer && !command.acked && cycle - start < 400) @(posedge clk);
  if (hold_answer && !command.acked) begin
    fail($sformatf("%s not acknowledged while a walk's answer was held", command.describe()));
  end
  if (hold_answer && first.answered) fail("walk answered while its read was held");

  // A miss of another core that could merge with the stale walk
  if (hold_answer) begin
    void'(expect_pa(
        2 % CORES,
        LANE_DTLB1,
        space.ctx(),
        va + 64'h20,
        SKH_ACC_LOAD,
        page_pa(
            ppn, 12, va + 64'h20
        ),
        "merging with the stale walk"
    ));
    wait_cycles(20);
    home.rsp_gap_percent = 0;
  end
  sd_wait(command);
  sd_wait_lookup(first);
  for (int c = 0; c < CORES; c++) begin
    void'(expect_pa(
        c,
        c % 2 ? LANE_DTLB1 : LANE_ITLB,
        space.ctx(),
        va + 64'h40,
        c % 2 ? SKH_ACC_LOAD : SKH_ACC_FETCH,
        page_pa(
            ppn, 12, va + 64'h40
        ),
        "after the walk race"
    ));
  end
  wait_all_idle();
endtask

task automatic test_sd_walk_after_ack();
  skh_space space;
  bit [2:0] kinds[5];
  space = new_space(ATP_SV48);
  kinds = '{SDT_ADDR_ASID, SDT_ADDR, SDT_ASID, SDT_VMID, SDT_GLOBAL};
  for (int i = 0; i < 10; i++)
    space.map(64'h0000_1000_0000_0000 + 64'(i) * 64'h1000, data_ppn(12), 12, PF_RWXAD);
  home.rsp_gap_percent = 0;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  for (int i = 0; i < 10; i++) begin
    sd_walk_race(space, 64'h0000_1000_0000_0000 + 64'(i) * 64'h1000, kinds[i%5], 1'b1, 0);
  end
  min_checks = 10 * (CORES + 2);
endtask

// A command applied while the walk's answer comes back and fills the TLBs
task automatic test_sd_fill_race();
  skh_space space;
  bit [2:0] kinds[5];
  space = new_space(ATP_SV39);
  kinds = '{SDT_ADDR_ASID, SDT_ADDR, SDT_ASID, SDT_VMID, SDT_GLOBAL};
  for (int i = 0; i < 32; i++)
    space.map(64'h0000_0000_5000_0000 + 64'(i) * 64'h1000, data_ppn(12), 12, PF_RWXAD);
  home.rsp_gap_percent = 0;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  for (int i = 0; i < 32; i++) begin
    sd_walk_race(space, 64'h0000_0000_5000_0000 + 64'(i) * 64'h1000, kinds[i%5], 1'b0, i % 16);
  end
  min_checks = 32 * (CORES + 1);
endtask

// Transactional-use marks: a command that matches a marked translation aborts
// with reason 2, an unmarked or other context's does not, and a GPA command
// aborts every transaction of its VM only
task automatic sd_tx_lookup(int core, skh_ctx_t lookup_ctx, bit [63:0] va);
  skh_lookup item;
  item = cores[core].lookup(LANE_DTLB0, lookup_ctx, va, SKH_ACC_LOAD);
  item.tx = 1'b1;
  sd_wait_lookup(item);
endtask

task automatic test_sd_tx_mark();
  skh_space space_a;
  skh_space space_b;
  skh_guest guest_a;
  skh_guest guest_b;
  bit [63:0] va;
  bit [63:0] other_va;
  bit [47:0] line;
  bit [1:0] status;
  int events[MAX_CORES];
  space_a = new_space(ATP_SV39);
  space_b = new_space(ATP_SV39);
  va = 64'h0000_0000_0777_0000;
  other_va = 64'h0000_0000_0888_0000;
  space_a.map(va, data_ppn(12), 12, PF_RWXAD | PF_U);
  space_a.map(other_va, data_ppn(12), 12, PF_RWXAD | PF_U);
  space_b.map(va, data_ppn(12), 12, PF_RWXAD | PF_U);
  guest_a = new_guest(ATP_SV39, 14'h31);
  guest_b = new_guest(ATP_SV39, 14'h32);
  guest_a.identity(DATA_BASE, next_data_pa - DATA_BASE);
  guest_b.identity(DATA_BASE, next_data_pa - DATA_BASE);
  line = tx_area(4);

  // Marked entry of ADDR_ASID: abort; unmarked page and other ASID: none
  for (int c = 0; c < 3; c++) events[c] = tx_cores[c].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[1].begin_tx();
  tx_cores[2].begin_tx();
  sd_tx_lookup(0, space_a.ctx(PRIV_U), va);
  sd_tx_lookup(1, space_a.ctx(PRIV_U), other_va);
  sd_tx_lookup(2, space_b.ctx(PRIV_U), va);
  for (int c = 0; c < 3; c++) void'(tx_cores[c].post(1'b1, line + 48'(c * 64), 3, 64'(c)));
  sd_wait(sd_post(3, SDT_ADDR_ASID, 1'b0, 14'h0, space_a.asid, va, null, "marked"));
  wait_cycles(20);
  tx_cores[0].settle();
  expect_abort(0, events[0], ABR_SHOOTDOWN, "ADDR_ASID of its marked page");
  expect_no_abort(1, events[1], "ADDR_ASID of a page it did not mark");
  expect_no_abort(2, events[2], "ADDR_ASID of another ASID");
  tx_cores[0].end_tx(status);
  expect_status(0, status, TXST_NOT_IN_TX, "END after the shootdown abort");
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, "END of the unmarked transaction");
  tx_cores[2].end_tx(status);
  expect_status(2, status, TXST_OK, "END in the other ASID");

  // GPA: same VM aborts, other VM and the host do not
  for (int c = 0; c < 3; c++) events[c] = tx_cores[c].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[1].begin_tx();
  tx_cores[2].begin_tx();
  sd_tx_lookup(0, guest_a.ctx(space_a, PRIV_U), va);
  sd_tx_lookup(1, guest_b.ctx(space_a, PRIV_U), va);
  sd_tx_lookup(2, space_a.ctx(PRIV_U), va);
  sd_wait(sd_post(3, SDT_GPA, 1'b1, guest_a.vmid, 16'h0, 64'(DATA_BASE), null, "GPA"));
  wait_cycles(20);
  tx_cores[0].settle();
  expect_abort(0, events[0], ABR_SHOOTDOWN, "GPA of its VM");
  expect_no_abort(1, events[1], "GPA of another VM");
  expect_no_abort(2, events[2], "GPA while it runs in the host");
  tx_cores[0].end_tx(status);
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, "END in the other VM");
  tx_cores[2].end_tx(status);
  expect_status(2, status, TXST_OK, "END in the host");

  // Remapped page of a marked translation: the new page after the abort
  begin
    skh_sd_batch batch;
    bit [43:0] ppn;
    events[0] = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    sd_tx_lookup(0, space_a.ctx(PRIV_U), other_va);
    batch = sd_remap(space_a, other_va, 12, ppn);
    sd_wait(sd_post(4 % CORES, SDT_ASID, 1'b0, 14'h0, space_a.asid, 0, batch, "remap"));
    wait_cycles(20);
    tx_cores[0].settle();
    expect_abort(0, events[0], ABR_SHOOTDOWN, "ASID after a remap of its marked page");
    tx_cores[0].end_tx(status);
    void'(expect_pa(
        0,
        LANE_DTLB0,
        space_a.ctx(
            PRIV_U
        ),
        other_va,
        SKH_ACC_LOAD,
        page_pa(
            ppn, 12, other_va
        ),
        "after the remap"
    ));
  end
  drain_and_compare();
endtask

// A command for a marked page swept over END. Either the commit point came
// first and the transaction commits, or it aborts with reason 2.
task automatic test_sd_commit_race();
  skh_space space;
  bit [63:0] va;
  bit [47:0] line;
  int commits;
  int aborts;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_0999_0000;
  space.map(va, data_ppn(12), 12, PF_RWXAD);
  line = tx_area(1);
  commits = 0;
  aborts = 0;
  for (int offset = -12; offset <= 24; offset++) begin
    int events;
    bit [1:0] status;
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    sd_tx_lookup(0, space.ctx(), va);
    void'(tx_cores[0].post(1'b1, line, 3, 64'(offset + 100)));
    tx_cores[0].wait_accesses();

    // The written line is owned by now, so the commit follows END closely
    wait_cycles(200);
    fork
      begin
        wait_cycles(12);
        tx_cores[0].end_tx(status);
      end
      begin
        skh_sd_cmd command;
        wait_cycles(offset + 12);
        command = sd_post(
            1,
            offset % 2 ? SDT_ADDR_ASID : SDT_ASID,
            1'b0,
            14'h0,
            space.asid,
            va,
            null,
            $sformatf(
                "offset %0d", offset)
        );
        sd_wait(command);
      end
    join
    wait_cycles(20);
    if (status == TXST_OK) begin
      commits++;
      expect_no_abort(0, events, "committed transaction");
    end else begin
      aborts++;
      expect_abort(0, events, ABR_SHOOTDOWN, "END racing a shootdown");
    end
  end
  $display("commit race: %0d commits, %0d shootdown aborts over the sweep", commits, aborts);
  if (commits == 0 || aborts == 0) fail("the sweep did not see both a commit and an abort");
  drain_and_compare();
endtask

// Reset with commands outstanding on every core, then a command presented in
// the first cycle after reset
task automatic test_sd_reset();
  build_random_world(4, 24);
  for (int round = 0; round < 3; round++) begin
    longint unsigned start;
    bit any_out;
    for (int c = 0; c < CORES; c++) for (int i = 0; i < 20; i++) random_lookup(c);
    for (int c = 0; c < CORES; c++) begin
      skh_space space;
      space = random_spaces[c%random_spaces.size()];
      void'(sd_post(
          c, 3'((c + round) % 6), 1'b0, 14'h0, space.asid, space.page_va[0], null, "before reset"
      ));
      void'(sd_post(
          c, 3'((c + round + 3) % 6), 1'b0, 14'h0, space.asid, space.page_va[1], null, "after reset"
      ));
    end
    start   = cycle;
    any_out = 1'b0;
    while (!any_out && cycle - start < 2000) begin
      @(posedge clk);
      for (int c = 0; c < CORES; c++) if (cores[c].sd.outstanding != null) any_out = 1'b1;
    end
    if (!any_out) fail("no shootdown accepted before the reset");
    wait_cycles(round);
    for (int c = 0; c < CORES; c++) cores[c].hold = 1'b1;
    pulse_reset(round + 1);
    for (int c = 0; c < CORES; c++) cores[c].hold = 1'b0;
    @(posedge clk);
    @(posedge clk);
    for (int c = 0; c < CORES; c++) begin
      if (cores[c].sd.first_after_reset == null && cores[c].sd.queue.size() > 0) begin
        fail($sformatf("core %0d presented no shootdown in the first cycle after reset", c));
      end
    end
    wait_all_idle();
    for (int c = 0; c < CORES; c++) begin
      if (cores[c].sd.first_after_reset != null && !cores[c].sd.first_after_reset.acked) begin
        fail($sformatf(
             "command presented right after reset never acknowledged: %s",
             cores[c].sd.first_after_reset.describe()
             ));
      end
    end
  end
  min_checks = CORES * 30;
endtask

// Page-table changes at a programmable rate, each followed by the commands
// that cover it in every context using the table
function automatic void sd_churn_step(bit guests);
  skh_space space;
  int index;
  int size_log2;
  int level;
  bit [63:0] va;
  bit [47:0] addr;
  bit [63:0] pte;
  bit nonleaf;
  skh_sd_batch batch;
  int pick;
  skh_ctx_t contexts[$];
  // A G-stage leaf of the data region, covered by GPA alone
  if (guests && chance(15)) begin
    skh_guest guest;
    bit [63:0] gpa;
    int g_level;
    guest = random_guests[$urandom_range(random_guests.size()-1)];
    gpa = 64'(DATA_BASE) + (64'($urandom) << 12) % 64'(next_data_pa - DATA_BASE);
    g_level = sd_leaf_level(guest.root, guest.levels, 1'b1, gpa);
    if (g_level < 0) return;
    addr = pt.pte_addr(guest.root, guest.levels, 1'b1, gpa, g_level);
    pte = mem.read64(addr);
    pte[PTE_PPN_LSB+:PTE_PPN_W] = data_ppn(12 + 9 * g_level);
    batch = sd_change(addr, pte);
    void'(sd_post(
        $urandom_range(
            CORES - 1
        ),
        SDT_GPA,
        1'b1,
        guest.vmid,
        16'h0,
        gpa | 64'($urandom_range(
            4095
        )),
        batch,
        "churn G-stage"
    ));
    return;
  end

  space = random_spaces[$urandom_range(random_spaces.size()-1)];
  index = $urandom_range(space.page_va.size() - 1);
  va = space.page_va[index];
  size_log2 = space.page_size_log2[index];
  level = (size_log2 - 12) / 9;
  addr = space.pte_addr(va, level);
  if (addr == '1) return;
  pte = mem.read64(addr);
  if (pte[PTE_G] || skh_pt_builder::is_pointer(pte)) return;
  nonleaf = size_log2 == 12 && chance(20);

  if (nonleaf) begin
    // A copy of the level-1 table with this page remapped
    bit [47:0] pointer_addr;
    bit [47:0] old_table;
    bit [43:0] new_table;
    pointer_addr = space.pte_addr(va, 1);
    old_table = sd_table_of(mem.read64(pointer_addr));
    new_table = pt.alloc(4096);
    for (int e = 0; e < 512; e++) begin
      mem.write64({new_table, 12'b0} + 48'(e * 8), mem.read64(old_table + 48'(e * 8)));
    end
    pte[PTE_PPN_LSB+:PTE_PPN_W] = data_ppn(12);
    mem.write64({new_table, 12'b0} + (addr & 48'hfff), pte);
    batch = sd_change(pointer_addr, sd_leaf(new_table, PF_V));
  end else begin
    pick = $urandom_range(99);
    if (pick < 50) pte[PTE_PPN_LSB+:PTE_PPN_W] = data_ppn(size_log2);
    else if (pick < 70) pte[PTE_V] = ~pte[PTE_V];
    else if (pick < 80) pte[PTE_W] = ~pte[PTE_W];
    else if (pick < 90) pte[PTE_X] = ~pte[PTE_X];
    else pte[PTE_U] = ~pte[PTE_U];
    batch = sd_change(addr, pte);
  end

  // The host, every guest and a guest with a Bare G-stage may use the table
  contexts.push_back(space.ctx());
  if (guests) begin
    foreach (random_guests[g]) contexts.push_back(random_guests[g].ctx(space));
    begin
      skh_ctx_t bare_g;
      bare_g = space.ctx();
      bare_g.virt = 1'b1;
      bare_g.vsatp = space.satp();
      bare_g.satp = '0;
      bare_g.hgatp = '0;
      contexts.push_back(bare_g);
    end
  end
  if (chance(5)) begin
    void'(sd_post($urandom_range(CORES - 1), SDT_GLOBAL, 1'b0, 14'h0, 16'h0, 0, batch, "churn"));
    return;
  end
  foreach (contexts[i]) begin
    bit [2:0] kind;
    pick = $urandom_range(99);
    if (nonleaf) kind = pick < 70 ? SDT_ASID : SDT_VMID;
    else kind = pick < 45 ? SDT_ADDR_ASID : pick < 65 ? SDT_ADDR : pick < 85 ? SDT_ASID : SDT_VMID;
    void'(sd_cover(
        $urandom_range(CORES - 1), kind, contexts[i], va | 64'($urandom_range(4095)), batch, "churn"
    ));
  end
endfunction

// Commands that cover no change: GPA, reserved and other contexts
function automatic void sd_extra_step();
  int pick;
  bit [63:0] addr;
  pick = $urandom_range(99);
  addr = {$urandom, $urandom};
  if (pick < 40 && random_guests.size() > 0) begin
    void'(sd_post(
        $urandom_range(
            CORES - 1
        ),
        SDT_GPA,
        1'b1,
        random_guests[$urandom_range(
            random_guests.size()-1
        )].vmid,
        16'h0,
        addr & 64'h0000_03ff_ffff_f000,
        null,
        "extra"
    ));
  end else if (pick < 50) begin
    void'(sd_post(
        $urandom_range(
            CORES - 1
        ),
        3'($urandom_range(
            6, 7
        )),
        1'($urandom),
        14'($urandom),
        16'($urandom),
        addr,
        null,
        "extra"
    ));
  end else begin
    void'(sd_post(
        $urandom_range(
            CORES - 1
        ),
        3'($urandom_range(
            0, 3
        )),
        1'b1,
        14'h3ff0,
        16'($urandom),
        addr,
        null,
        "other context"
    ));
  end
  sd_extra_commands++;
endfunction

task automatic sd_churn(int every);
  sd_churn_running = 1'b1;
  while (random_spaces.size() == 0 && sd_churn_on) @(posedge clk);
  while (sd_churn_on) begin
    wait_cycles($urandom_range(every / 2, every + every / 2));
    if (!sd_churn_on) break;
    if (rst_n !== 1'b1) continue;
    if (chance(75)) sd_churn_step(random_guests.size() > 0);
    else sd_extra_step();
  end
  sd_churn_running = 1'b0;
endtask

task automatic sd_churn_start();
  int every;
  if (!$value$plusargs("SD_EVERY=%d", every)) every = 300;
  sd_churn_on = 1'b1;
  fork
    sd_churn(every);
  join_none
endtask

task automatic sd_churn_stop();
  sd_churn_on = 1'b0;
  while (sd_churn_running) @(posedge clk);
  wait_all_idle();
  $display("churn: %0d page-table changes, %0d other commands, %0d changes settled", sd_changes,
           sd_extra_commands, ref_model.changes_acked);
  if (sd_changes == 0) fail("no page-table change was made");
endtask

// The random translation test with page-table changes and shootdowns
task automatic test_sd_random();
  sd_churn_start();
  test_random();
  sd_churn_stop();
endtask

// Every core issuing commands of mixed types at once under full translation load
task automatic test_sd_all_cores();
  build_random_world(6, 40);
  add_random_guests(2);
  home.latency = 60;
  home.rsp_gap_percent = 0;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  sd_churn_on = 1'b1;
  for (int round = 0; round < 12; round++) begin
    for (int c = 0; c < CORES; c++) for (int i = 0; i < 24; i++) random_lookup(c);
    wait_cycles(40);

    // One command from every core in the same cycle
    for (int c = 0; c < CORES; c++) begin
      if (c % 3 == 0) sd_churn_step(1'b1);
      else sd_extra_step();
    end
    wait_all_idle();
  end
  sd_churn_on = 1'b0;
  $display("all cores: %0d page-table changes, %0d other commands", sd_changes, sd_extra_commands);
  min_checks = CORES * 12 * 24;
endtask

// Transactions that translate pages whose tables keep changing. The first
// six pages of a random space are global and never change, so lookups use
// the shared pages and the first random ones.
task automatic sd_tx_section(int core, int lookups, int stores, output bit committed);
  bit [1:0] status;
  bit [2:0] depth;
  skh_space space;
  committed = 1'b0;
  tx_cores[core].txop(TXOP_BEGIN, 8'h00, status, depth);
  if (status != TXST_OK) return;
  space = random_spaces[$urandom_range(random_spaces.size()-1)];
  for (int i = 0; i < lookups; i++) begin
    skh_lookup item;
    int index;
    index = 6 + $urandom_range(9);
    item = cores[core].lookup(
        chance(
            30
        ) ? LANE_ITLB : data_lane(),
        space.ctx(
            PRIV_S, 1'b1
        ),
        space.page_va[index] | 64'($urandom_range(
            4095
        )),
        SKH_ACC_LOAD
    );
    item.tx = 1'b1;
    sd_wait_lookup(item);
    if (tx_cores[core].aborted_serial == tx_cores[core].tx_serial) break;
  end
  for (int i = 0; i < stores; i++) begin
    void'(tx_cores[core].post(
        chance(
            50
        ),
        sd_tx_lines[core] + 48'($urandom_range(
            3
        ) * 64 + $urandom_range(
            7
        ) * 8),
        3,
        random_word()
    ));
  end
  tx_cores[core].txop(TXOP_END, 8'h00, status, depth);
  committed = status == TXST_OK;
endtask

task automatic test_sd_tx_random();
  int sections;
  int done_cores;
  int shootdown_aborts;
  int total_commits;
  if (!$value$plusargs("SECTIONS=%d", sections)) sections = 40;
  tx_model.strict = 1'b0;
  // A snoop that meets a committed line still draining is answered with its
  // data, so the home must take ACK_DATA here
  home.expect_ack_only = 1'b0;
  build_random_world(3, 16);
  for (int c = 0; c < CORES; c++) sd_tx_lines[c] = tx_area(4);
  home.latency = $urandom_range(20, 40);
  sd_churn_start();
  done_cores = 0;
  for (int c = 0; c < CORES; c++) begin
    fork
      automatic int core = c;
      begin
        for (int s = 0; s < sections; s++) begin
          bit committed;
          sd_tx_section(core, $urandom_range(1, 6), $urandom_range(0, 4), committed);
          wait_cycles($urandom_range(0, 30));
        end
        done_cores++;
      end
    join_none
  end
  while (done_cores < CORES) @(posedge clk);
  sd_churn_stop();
  drain_and_compare();
  shootdown_aborts = 0;
  total_commits = 0;
  for (int c = 0; c < CORES; c++) begin
    shootdown_aborts += tx_cores[c].abort_by_reason[ABR_SHOOTDOWN];
    total_commits += tx_cores[c].commits;
  end
  $display("tx random: %0d commits, %0d shootdown aborts, %0d marks", total_commits,
           shootdown_aborts, sd_marks.marks_seen);
  if (total_commits == 0) fail("no transaction committed");
  if (shootdown_aborts == 0) fail("no transaction aborted for a shootdown");
  min_checks = CORES * sections / 2;
endtask

// The token holder shot down on its own marked entry: it aborts with reason
// 2 and releases the token, and the next requester is granted
task automatic test_sd_token_holder();
  skh_space space;
  bit [63:0] va;
  bit [47:0] line;
  bit [1:0] status;
  int events;
  bit holder_found;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_0aaa_0000;
  space.map(va, data_ppn(12), 12, PF_RWXAD);
  line = tx_area(2);
  tx_model.strict = 1'b0;

  // Conflict aborts on cores 0 and 1 until both have asked for the token
  holder_found = 1'b0;
  for (int attempt = 0; attempt < 12 && !holder_found; attempt++) begin
    for (int c = 0; c < 2; c++) begin
      bit [63:0] value;
      events = tx_cores[c].abort_events;
      tx_cores[c].begin_tx();
      tx_cores[c].load(line, 3, value);
      tx_cores[2].plain_store(line, 64'(attempt));
      wait_cycles(40);
      tx_cores[c].end_tx(status);
      if (c == 0 && tx_cores[c].abort_events > events && tx_cores[c].last_reason == ABR_CONFLICT &&
          cores[c].last_token_hint) begin
        holder_found = 1'b1;
      end
    end
  end
  if (!holder_found) begin
    fail("core 0 never asked for the serialization token");
    return;
  end

  // Core 0 holds the token, marks the page and is shot down
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  sd_tx_lookup(0, space.ctx(), va);
  sd_wait(sd_post(3, SDT_ADDR_ASID, 1'b0, 14'h0, space.asid, va, null, "holder"));
  wait_cycles(20);
  tx_cores[0].settle();
  expect_abort(0, events, ABR_SHOOTDOWN, "shootdown of the holder's marked page");
  tx_cores[0].end_tx(status);

  // Core 1 must now be granted and commit
  events = tx_cores[1].abort_events;
  tx_cores[1].begin_tx();
  void'(tx_cores[1].post(1'b1, line + 48'd64, 3, 64'h55));
  tx_cores[1].end_tx(status);
  expect_status(1, status, TXST_OK, "END of the next requester");
  drain_and_compare();
endtask
