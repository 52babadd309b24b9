// Following miss-queue entries, partition walker maxima and the A/D unit's
// per-core fixes, included in tb_top

// Block requests as the block sends them. The home's own log is emptied by
// the A/D monitor, so these tests keep their own.
typedef struct {
  longint unsigned cycle;
  bit [2:0] op;
  bit [47:0] addr;
  int src;
} follow_req_rec_t;

bit follow_logging;
follow_req_rec_t follow_log[$];
int follow_groups;

always @(posedge clk) begin
  if (follow_logging && rst_n === 1'b1 && cluster.req_valid === 1'b1) begin
    follow_req_rec_t record;
    record.cycle = cycle;
    record.op = cluster.req_op;
    record.addr = cluster.req_addr;
    record.src = int'(cluster.req_src);
    follow_log.push_back(record);
  end
end

function automatic bit is_follow_test(string name);
  case (name)
    "follow_plain", "follow_tx", "follow_store_after_load_ad", "follow_leader_events",
        "follow_leader_fault_stale_cancel", "follow_tx_behind_plain", "follow_token_holder",
        "follow_reset", "walk_max_share", "walk_max_host", "walk_max_lowered", "ad_cas_per_core",
        "adtx_restart_log", "sd_flood_other_ctx":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_follow_test(string name);
  tx_setup();
  adtx_setup();
  build_reg_table();
  follow_logging = 1'b1;
  for (int c = 0; c < CORES; c++) cores[c].gap_percent = 0;
  case (name)
    "follow_plain": test_follow_plain();
    "follow_tx": test_follow_tx();
    "follow_store_after_load_ad": test_follow_store_after_load_ad();
    "follow_leader_events": test_follow_leader_events();
    "follow_leader_fault_stale_cancel": test_follow_leader_fault_stale_cancel();
    "follow_tx_behind_plain": test_follow_tx_behind_plain();
    "follow_token_holder": test_follow_token_holder();
    "follow_reset": test_follow_reset();
    "walk_max_share": test_walk_max_share();
    "walk_max_host": test_walk_max_host();
    "walk_max_lowered": test_walk_max_lowered();
    "ad_cas_per_core": test_ad_cas_per_core();
    "adtx_restart_log": test_adtx_restart_log();
    default: test_sd_flood_other_ctx();
  endcase
  pte_guard.report();
  $display("follow: %0d groups, %0d block requests logged, %0d CASes seen", follow_groups,
           follow_log.size(), home.cas_seen);
endtask

function automatic int follow_reads(int first, int src = -1);
  int count;
  count = 0;
  for (int i = first; i < follow_log.size(); i++) begin
    if (follow_log[i].op == REQ_READ_ONCE && (src < 0 || follow_log[i].src == src)) count++;
  end
  return count;
endfunction

function automatic int follow_line_reads(int first, bit [47:0] pa);
  int count;
  count = 0;
  for (int i = first; i < follow_log.size(); i++) begin
    if (follow_log[i].op == REQ_READ_ONCE && follow_log[i].addr[47:6] == pa[47:6]) count++;
  end
  return count;
endfunction

// Cycle of the last read of a line since first, or 0
function automatic longint unsigned follow_last_read(int first, bit [47:0] pa);
  longint unsigned when;
  when = 0;
  for (int i = first; i < follow_log.size(); i++) begin
    if (follow_log[i].op == REQ_READ_ONCE && follow_log[i].addr[47:6] == pa[47:6]) when = follow_log[i].cycle;
  end
  return when;
endfunction

task automatic follow_wait_read(int first, int src, int bound, output bit seen);
  longint unsigned start;
  start = cycle;
  while (follow_reads(first, src) == 0 && cycle - start < longint'(bound)) @(posedge clk);
  seen = follow_reads(first, src) != 0;
endtask

// A block request of a line that waits at the head of the home's queue
function automatic bit follow_held_at_home(bit [47:0] pa, bit [2:0] op);
  if (!home.line_queue.exists(pa[47:6]) || home.line_queue[pa[47:6]].size() == 0) return 1'b0;
  return home.line_queue[pa[47:6]][0].from_block && home.line_queue[pa[47:6]][0].op == op;
endfunction

task automatic follow_wait_held(bit [47:0] pa, string what, int bound = 3000);
  longint unsigned start;
  start = cycle;
  while (!follow_held_at_home(pa, REQ_READ_ONCE) && cycle - start < longint'(bound)) @(posedge clk);
  if (!follow_held_at_home(pa, REQ_READ_ONCE)) begin
    fail($sformatf("%s: no read of line %h reached the home in %0d cycles", what, pa, bound));
  end
endtask

function automatic void follow_expect_reads(string label, int first, int want);
  int seen;
  seen = follow_reads(first);
  if (seen == want) return;
  fail($sformatf("%s: %0d walker reads, one walk of the page makes %0d", label, seen, want));
  for (int i = first; i < follow_log.size(); i++) begin
    if (follow_log[i].op != REQ_READ_ONCE) continue;
    $display("  read in cycle %0d for core %0d of line %h", follow_log[i].cycle, follow_log[i].src,
             follow_log[i].addr);
  end
endfunction

// One miss of a group
typedef struct {
  int core;
  skh_lane_e lane;
  skh_acc_e acc;
  skh_ctx_t ctx;
  bit tx;
  int want_fault;
} follow_req_t;

function automatic follow_req_t follow_req(int core, skh_lane_e lane, skh_acc_e acc, skh_ctx_t c,
                                           bit tx = 1'b0, int want_fault = FLT_NONE);
  follow_req_t request;
  request.core = core % CORES;
  request.lane = lane;
  request.acc = acc;
  request.ctx = c;
  request.tx = tx;
  request.want_fault = want_fault;
  return request;
endfunction

function automatic skh_lookup follow_post(follow_req_t request, bit [63:0] va, string label);
  skh_lookup item;
  item = cores[request.core].lookup(request.lane, request.ctx, va, request.acc);
  item.tx = request.tx;
  item.want_fault = request.want_fault;
  item.label = label;
  return item;
endfunction

// The leader goes alone, and the others are posted once its walk has sent
// its first read, so each of them joins that walk or follows it
task automatic follow_group(bit [63:0] va, follow_req_t requests[$], string label, int delay,
                            output skh_lookup items[$]);
  int first;
  bit seen;
  first = follow_log.size();
  items.delete();
  items.push_back(follow_post(requests[0], va, label));
  follow_wait_read(first, requests[0].core, 3000, seen);
  if (!seen) fail($sformatf("%s: the leader's walk sent no read", label));
  wait_cycles(delay);
  for (int i = 1; i < requests.size(); i++) begin
    items.push_back(follow_post(requests[i], va + 64'(i * 8), label));
  end
  foreach (items[i]) sd_wait_lookup(items[i]);
  follow_groups++;
endtask

function automatic bit [63:0] follow_page_va(int round);
  return 64'h0000_0000_3450_0000 + 64'(round) * 64'h20_0000 + 64'h7000;
endfunction

// Plain misses of several cores to one page. Under ADUE a miss of another
// privilege, SUM, MXR or access kind follows the leader and is answered by
// the L2 after it. Without ADUE they merge. Either way one walk is made,
// because the leader is a store whenever the group holds one, except for the
// U-mode load behind a load leader under ADUE. Its L2 lookup hits an entry
// that denies it, which counts as a miss, so it walks again and reads the
// leaf once more below the stage-1 walk cache's entries.
task automatic test_follow_plain();
  int round;
  round = 0;
  for (int adue = 1; adue >= 0; adue--) begin
    for (int kind = 0; kind < 2; kind++) begin
      skh_space space;
      bit [63:0] va;
      bit [47:0] leaf;
      bit [7:0] flags;
      skh_ctx_t s_ctx;
      skh_ctx_t sum_ctx;
      skh_ctx_t mxr_ctx;
      skh_ctx_t u_ctx;
      follow_req_t requests[$];
      skh_lookup items[$];
      skh_walk_t walk;
      skh_ad_write_t want[$];
      int first;
      int first_cas;
      string label;

      space = new_space(ATP_SV39);
      va = follow_page_va(round++);
      flags = adue != 0 ? PF_RWX_CLEAN : PF_RWXAD;
      space.map(va, data_ppn(12), 12, flags);
      leaf = space.leaf_addr(va);
      s_ctx = with_adue(space.ctx(PRIV_S), adue[0], 1'b0);
      sum_ctx = with_adue(space.ctx(PRIV_S, 1'b1), adue[0], 1'b0);
      mxr_ctx = with_adue(space.ctx(PRIV_S, 1'b0, 1'b1), adue[0], 1'b0);
      u_ctx = with_adue(space.ctx(PRIV_U), adue[0], 1'b0);
      label = $sformatf("plain group, %s leader, ADUE %0d", kind == 0 ? "load" : "store", adue);
      if (kind == 0) begin
        requests = '{
            follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, s_ctx),
            follow_req(1, LANE_ITLB, SKH_ACC_FETCH, s_ctx),
            follow_req(2, LANE_DTLB1, SKH_ACC_LOAD, sum_ctx),
            follow_req(3, LANE_DTLB0, SKH_ACC_LOAD, mxr_ctx),
            follow_req(4, LANE_DTLB1, SKH_ACC_LOAD, u_ctx, 1'b0, FLT_PAGE),
            follow_req(5, LANE_DTLB0, SKH_ACC_LOAD, s_ctx)
        };
      end else begin
        requests = '{
            follow_req(0, LANE_DTLB0, SKH_ACC_STORE, s_ctx),
            follow_req(1, LANE_DTLB1, SKH_ACC_LOAD, s_ctx),
            follow_req(2, LANE_DTLB0, SKH_ACC_STORE, sum_ctx),
            follow_req(3, LANE_ITLB, SKH_ACC_FETCH, s_ctx),
            follow_req(4, LANE_DTLB1, SKH_ACC_STORE, s_ctx),
            follow_req(5, LANE_DTLB0, SKH_ACC_LOAD, mxr_ctx)
        };
      end
      walk = ref_model.walk(s_ctx, va);
      void'(ref_model.translate(s_ctx, va, requests[0].acc));
      want = ref_model.walk_writes;
      first = follow_log.size();
      first_cas = home.cas_log.size();
      follow_group(va, requests, label, 2, items);
      wait_all_idle();
      follow_expect_reads(label, first, int'(walk.reads) + ((adue != 0 && kind == 0) ? 1 : 0));
      ad_match(label, want, first_cas, 1'b1);
      want_flags(leaf, adue == 0 ? flags : kind == 0 ? flags | PF_A : flags | PF_A | PF_D, label);
      $display("%s: %0d misses, %0d reads, %0d CASes", label, items.size(), follow_reads(first),
               home.cas_log.size() - first_cas);
    end
  end
  min_checks = 4 * 6;
endtask

// Transactional misses of several cores never merge with each other, so all
// but the leader follow and are answered from the L2 after its walk. The pages
// need no update, since a walk that logs one is filled into no TLB but its
// own core's L1. A plain miss follows the transactional leader too.
task automatic test_follow_tx();
  int round;
  bit [47:0] lines;
  round = 0;
  lines = tx_area(8);
  for (int adue = 1; adue >= 0; adue--) begin
    for (int kind = 0; kind < 2; kind++) begin
      skh_space space;
      bit [63:0] va;
      skh_ctx_t s_ctx;
      skh_ctx_t sum_ctx;
      follow_req_t requests[$];
      skh_lookup items[$];
      skh_walk_t walk;
      skh_ad_write_t none[$];
      int first;
      int first_cas;
      int events[MAX_CORES];
      string label;

      space = new_space(ATP_SV39);
      va = follow_page_va(8 + round++);
      space.map(va, data_ppn(12), 12, PF_RWXAD);
      s_ctx = with_adue(space.ctx(PRIV_S), adue[0], adue[0]);
      sum_ctx = with_adue(space.ctx(PRIV_S, 1'b1), adue[0], adue[0]);
      label = $sformatf("transactional group, %s leader, ADUE %0d", kind == 0 ? "load" : "store", adue);
      if (kind == 0) begin
        requests = '{
            follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, s_ctx, 1'b1),
            follow_req(1, LANE_ITLB, SKH_ACC_FETCH, s_ctx, 1'b1),
            follow_req(2, LANE_DTLB1, SKH_ACC_LOAD, s_ctx, 1'b1),
            follow_req(3, LANE_DTLB0, SKH_ACC_LOAD, sum_ctx, 1'b1),
            follow_req(4, LANE_DTLB1, SKH_ACC_LOAD, s_ctx, 1'b1),
            follow_req(6, LANE_DTLB0, SKH_ACC_LOAD, s_ctx)
        };
      end else begin
        requests = '{
            follow_req(0, LANE_DTLB0, SKH_ACC_STORE, s_ctx, 1'b1),
            follow_req(1, LANE_DTLB1, SKH_ACC_LOAD, s_ctx, 1'b1),
            follow_req(2, LANE_DTLB0, SKH_ACC_STORE, s_ctx, 1'b1),
            follow_req(3, LANE_ITLB, SKH_ACC_FETCH, s_ctx, 1'b1),
            follow_req(4, LANE_DTLB1, SKH_ACC_STORE, sum_ctx, 1'b1),
            follow_req(6, LANE_DTLB1, SKH_ACC_STORE, s_ctx)
        };
      end
      foreach (requests[i]) begin
        if (!requests[i].tx) continue;
        events[requests[i].core] = tx_cores[requests[i].core].abort_events;
        tx_cores[requests[i].core].begin_tx();
      end
      walk = ref_model.walk(s_ctx, va);
      first = follow_log.size();
      first_cas = home.cas_log.size();
      follow_group(va, requests, label, 2, items);
      foreach (requests[i]) begin
        bit [1:0] status;
        int core;
        core = requests[i].core;
        if (!requests[i].tx) continue;
        void'(tx_cores[core].post(1'b1, lines + 48'(core * 64), 3, 64'(round)));
        tx_cores[core].end_tx(status);
        expect_status(core, status, TXST_OK, {label, ", END"});
        expect_no_abort(core, events[core], label);
        if (items[i].aborted) fail($sformatf("%s: lookup answered aborted: %s", label, items[i].describe()));
      end
      wait_all_idle();
      follow_expect_reads(label, first, int'(walk.reads));
      ad_match(label, none, first_cas, 1'b1);
      $display("%s: %0d misses, %0d reads", label, items.size(), follow_reads(first));
    end
  end
  drain_and_compare();
  min_checks = 4 * 6;
endtask

// A store behind a load walk of a clean page under ADUE follows it and then
// waits for a walker of its own. The load's walk sets A, the store's walk
// sets D on top, and no CAS fails. The store's read of the leaf comes after
// the load's CAS.
task automatic test_follow_store_after_load_ad();
  for (int round = 0; round < 5; round++) begin
    skh_space space;
    bit [63:0] va;
    bit [47:0] leaf;
    bit [63:0] old;
    skh_ctx_t c;
    follow_req_t requests[$];
    skh_lookup items[$];
    skh_walk_t walk;
    skh_ad_write_t want[$];
    int first;
    int first_cas;
    int store_core;
    int delay;
    string label;

    space = new_space(ATP_SV39);
    va = follow_page_va(16 + round);
    space.map(va, data_ppn(12), 12, PF_RWX_CLEAN);
    leaf = space.leaf_addr(va);
    old = mem.read64(leaf);
    c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
    store_core = round % 2 == 0 ? 1 : 0;
    delay = round * 50;
    label = $sformatf("store on core %0d, %0d cycles after the load's first read", store_core, delay);
    requests = '{
        follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, c),
        follow_req(store_core, LANE_DTLB1, SKH_ACC_STORE, c),
        follow_req(2, LANE_DTLB0, SKH_ACC_LOAD, c)
    };
    want.push_back('{leaf, old, old | 64'(PF_A)});
    want.push_back('{leaf, old | 64'(PF_A), old | 64'(PF_A | PF_D)});
    walk = ref_model.walk(c, va);
    first = follow_log.size();
    first_cas = home.cas_log.size();
    follow_group(va, requests, label, delay, items);
    wait_all_idle();

    // The load's walk, and one read of the leaf by the store's walk, whose
    // tables the walk caches hold
    follow_expect_reads(label, first, int'(walk.reads) + 1);
    ad_match(label, want, first_cas, 1'b1);
    if (home.cas_log.size() > first_cas && follow_last_read(first, leaf) <= home.cas_log[first_cas].cycle) begin
      fail($sformatf("%s: the leaf was last read in cycle %0d, before the load's CAS in cycle %0d",
                     label, follow_last_read(first, leaf), home.cas_log[first_cas].cycle));
    end
    want_flags(leaf, PF_RWX_CLEAN | PF_A | PF_D, label);
  end

  // Both stages clean in a guest: the store's hit lacks D in each stage
  begin
    skh_guest guest;
    skh_space vs;
    bit [63:0] va;
    bit [63:0] gpa;
    bit [47:0] vs_leaf;
    bit [47:0] g_leaf;
    skh_ctx_t c;
    follow_req_t requests[$];
    skh_lookup items[$];
    int first_cas;
    skh_ad_write_t none[$];
    string label;
    guest = new_guest(ATP_SV39, 14'h0f1);
    vs = new_space(ATP_SV39);
    va = follow_page_va(24);
    gpa = guest_gpa(12);
    vs.map(va, 44'(gpa >> 12), 12, PF_RWX_CLEAN);
    guest.map(gpa, data_ppn(12), 12, PF_RWX_CLEAN | PF_U);
    vs_leaf = vs.leaf_addr(va);
    g_leaf = guest.leaf_addr(gpa);
    c = with_adue(guest.ctx(vs), 1'b1, 1'b1);
    label = "guest, store behind a load, both stages clean";
    requests = '{follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, c), follow_req(1, LANE_DTLB1, SKH_ACC_STORE, c)};
    first_cas = home.cas_log.size();
    follow_group(va, requests, label, 20, items);
    wait_all_idle();
    ad_match(label, none, first_cas, 1'b0);
    want_flags(vs_leaf, PF_RWX_CLEAN | PF_A | PF_D, {label, ", VS leaf"});
    want_flags(g_leaf, PF_RWX_CLEAN | PF_U | PF_A | PF_D, {label, ", G leaf"});
  end
  min_checks = 5 * 3 + 2;
endtask

// An event between the leader's fill and the followers' lookups: an
// ADDR_ASID command with the page remapped, an ASID command that retires the
// context number, or a fill of another page into the one way the host may
// use. The event is swept over the cycles after the leader's leaf read is let
// go. Every answer is checked against the model. A first round with no event
// must read the leaf once, since the followers hit the L2, and some round of
// each kind must make the page's leaf be read again.
task automatic test_follow_leader_events();
  string names[4] = '{"ADDR_ASID with a remap", "ASID", "eviction", "no event"};
  int again[4];
  bit [11:0] mask_reg;
  mask_reg = reg_offset("PART_MASK", 0);
  for (int kind = 3; kind >= 0; kind--) begin
    again[kind] = 0;
    if (kind == 2) reg_write(mask_reg, skh_regs_part_mask(32'h01, 32'hFF, 32'hFF, 32'hFF), "way mask");
    for (int offset = 0; offset < (kind == 3 ? 1 : 16); offset++) begin
      skh_space space;
      bit [63:0] va;
      bit [63:0] other_va;
      bit [47:0] leaf;
      bit [47:0] other_leaf;
      skh_ctx_t c;
      skh_lookup items[$];
      skh_lookup other;
      skh_sd_cmd command;
      bit [43:0] ppn;
      bit seen;
      int first;
      string label;

      space = new_space(ATP_SV39);
      va = follow_page_va(32 + offset);
      other_va = va + 64'h100_0000;
      space.map(va, data_ppn(12), 12, PF_RWXAD);
      space.map(other_va, data_ppn(12), 12, PF_RWXAD);
      leaf = space.leaf_addr(va);
      other_leaf = space.leaf_addr(other_va);
      c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
      label = kind == 2 ? $sformatf("%s, other page's read let go %0d cycles before the leaf read", names[kind], 48 - offset) :
          $sformatf("%s, %0d cycles after the leaf read is let go", names[kind], offset);
      first = follow_log.size();
      home.hold_lines[leaf[47:6]] = 1'b1;
      if (kind == 2) home.hold_lines[other_leaf[47:6]] = 1'b1;

      items.push_back(follow_post(follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, c), va, label));
      follow_wait_read(first, 0, 3000, seen);
      items.push_back(follow_post(follow_req(1, LANE_ITLB, SKH_ACC_FETCH, c), va + 64'h10, label));
      items.push_back(follow_post(follow_req(2, LANE_DTLB1, SKH_ACC_LOAD,
                                             with_adue(space.ctx(PRIV_S, 1'b1), 1'b1, 1'b0)),
                                  va + 64'h18, label));
      items.push_back(follow_post(follow_req(3, LANE_DTLB0, SKH_ACC_LOAD,
                                             with_adue(space.ctx(PRIV_S, 1'b0, 1'b1), 1'b1, 1'b0)),
                                  va + 64'h20, label));
      if (kind == 2) begin
        other = follow_post(follow_req(4, LANE_DTLB0, SKH_ACC_LOAD, c), other_va, label);
        follow_wait_held(other_leaf, label);
      end
      follow_wait_held(leaf, label);
      wait_cycles(20);

      // For the eviction the other page's read is let go 48 to 33 cycles
      // before the leaf read, so that its fill comes close after the leader's
      if (kind == 2) begin
        home.hold_lines.delete(other_leaf[47:6]);
        wait_cycles(48 - offset);
      end
      home.hold_lines.delete(leaf[47:6]);
      if (kind != 2) wait_cycles(offset);
      case (kind)
        0: command = sd_cover(5, SDT_ADDR_ASID, c, va, sd_remap(space, va, 12, ppn), label);
        1: command = sd_cover(5, SDT_ASID, c, va, null, label);
        default: ;
      endcase
      foreach (items[i]) sd_wait_lookup(items[i]);
      if (kind < 2) sd_wait(command);
      wait_all_idle();
      if (follow_line_reads(first, leaf) > 1) again[kind]++;
      follow_groups++;
    end
    if (kind == 2) reg_write(mask_reg, '1, "way mask");
    $display("leader events: %s, the leaf was read again in %0d rounds", names[kind], again[kind]);
    if (kind == 3 && again[kind] != 0) fail("leader events: with no event the followers walked the page again");
    if (kind < 3 && again[kind] == 0) begin
      fail($sformatf("leader events: %s never made the page be walked again, so no round put it between the fill and the lookups",
                     names[kind]));
    end
  end
  min_checks = (3 * 16 + 1) * 4;
endtask

// The leader faults, goes stale, or is cancelled by a lowered core quota.
// Its followers are then walked as usual and answered correctly.
task automatic test_follow_leader_fault_stale_cancel();
  skh_space space;
  skh_space flood_space;
  bit [63:0] va;
  bit [47:0] leaf;
  skh_ctx_t c;
  skh_ctx_t sum_ctx;
  skh_ctx_t mxr_ctx;
  follow_req_t requests[$];
  skh_lookup items[$];
  skh_walk_t walk;
  int first;
  int released;
  bit seen;

  // Faults are never cached, so each follower walks again and faults too
  space = new_space(ATP_SV39);
  va = follow_page_va(48);
  space.map(va, data_ppn(12), 12, PF_V | PF_W);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
  sum_ctx = with_adue(space.ctx(PRIV_S, 1'b1), 1'b1, 1'b0);
  mxr_ctx = with_adue(space.ctx(PRIV_S, 1'b0, 1'b1), 1'b1, 1'b0);
  requests = '{
      follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, c, 1'b0, FLT_PAGE),
      follow_req(1, LANE_ITLB, SKH_ACC_FETCH, c, 1'b0, FLT_PAGE),
      follow_req(2, LANE_DTLB1, SKH_ACC_LOAD, sum_ctx, 1'b0, FLT_PAGE),
      follow_req(3, LANE_DTLB0, SKH_ACC_STORE, mxr_ctx, 1'b0, FLT_PAGE)
  };
  walk = ref_model.walk(c, va);
  first = follow_log.size();
  follow_group(va, requests, "leader faults", 2, items);
  wait_all_idle();
  if (follow_reads(first) < int'(walk.reads) + 3) begin
    fail($sformatf("leader faults: %0d reads, the leader's walk makes %0d and each of three followers walks again",
                   follow_reads(first), walk.reads));
  end

  // The leaf is remapped while the leader's read of it waits at the home
  space = new_space(ATP_SV39);
  va = follow_page_va(49);
  space.map(va, data_ppn(12), 12, PF_RWXAD);
  leaf = space.leaf_addr(va);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
  sum_ctx = with_adue(space.ctx(PRIV_S, 1'b1), 1'b1, 1'b0);
  first = follow_log.size();
  home.hold_lines[leaf[47:6]] = 1'b1;
  items.delete();
  items.push_back(follow_post(follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, c), va, "leader stale"));
  follow_wait_read(first, 0, 3000, seen);
  items.push_back(follow_post(follow_req(1, LANE_ITLB, SKH_ACC_FETCH, c), va + 64'h40, "leader stale"));
  items.push_back(follow_post(follow_req(2, LANE_DTLB1, SKH_ACC_LOAD, sum_ctx), va + 64'h48,
                              "leader stale"));
  items.push_back(follow_post(follow_req(3, LANE_DTLB0, SKH_ACC_STORE, c), va + 64'h50,
                              "leader stale"));
  follow_wait_held(leaf, "leader stale");
  begin
    skh_sd_cmd command;
    bit [43:0] ppn;
    command = sd_cover(5, SDT_ADDR_ASID, c, va, sd_remap(space, va, 12, ppn), "leader stale");
    sd_wait(command);
    home.hold_lines.delete(leaf[47:6]);
    foreach (items[i]) sd_wait_lookup(items[i]);
    items.push_back(follow_post(follow_req(4, LANE_DTLB0, SKH_ACC_LOAD, c), va + 64'h58,
                                "after the leader went stale"));
    sd_wait_lookup(items[$]);
    if (items[$].paddr[47:12] != 36'(ppn)) begin
      fail($sformatf("after the leader went stale: page %h, the remap gave %h", items[$].paddr[47:12], ppn));
    end
  end
  if (follow_line_reads(first, leaf) < 2) fail("leader stale: the leaf was not read again after the command");
  wait_all_idle();

  // Core 0's quota drops to 0 while other cores' misses wait, which cancels
  // the leader's walk. The followers wait for a walker of their own.
  if (!walker_monitor_on) walker_monitor();
  space = new_space(ATP_SV39);
  flood_space = new_space(ATP_SV48);
  va = follow_page_va(50);
  space.map(va, data_ppn(12), 12, PF_RWXAD);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
  sum_ctx = with_adue(space.ctx(PRIV_S, 1'b1), 1'b1, 1'b0);
  mxr_ctx = with_adue(space.ctx(PRIV_S, 1'b0, 1'b1), 1'b1, 1'b0);
  first = follow_log.size();
  items.delete();
  items.push_back(follow_post(follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, c), va, "leader cancelled"));
  follow_wait_read(first, 0, 3000, seen);
  items.push_back(follow_post(follow_req(1, LANE_ITLB, SKH_ACC_FETCH, c), va + 64'h40,
                              "leader cancelled"));
  items.push_back(follow_post(follow_req(2, LANE_DTLB1, SKH_ACC_LOAD, sum_ctx), va + 64'h48,
                              "leader cancelled"));
  items.push_back(follow_post(follow_req(3, LANE_DTLB0, SKH_ACC_LOAD, mxr_ctx), va + 64'h50,
                              "leader cancelled"));
  for (int k = 4; k < CORES; k++) begin
    flood(k, flood_space.ctx(), fresh_pages(flood_space, 64'h0000_0050_0000_0000 + 64'(k) * 64'h1_0000_0000, 12));
  end
  wait_cycles(40);
  reg_write(reg_offset("CORE_QUOTA", 0), 32'h0, "core quota");
  released = 0;
  repeat (600) begin
    @(posedge clk);
    if (!items[0].answered && walk_reads_out[0] == 0) released++;
  end
  reg_write(reg_offset("CORE_QUOTA", 0), 32'(DEF_CORE_QUOTA), "core quota");
  foreach (items[i]) sd_wait_lookup(items[i]);
  wait_all_idle();
  $display("leader cancelled: core 0 had no read out for %0d of 600 cycles with its miss unanswered, leader answered after %0d cycles",
           released, items[0].latency);
  if (released < 200) begin
    fail($sformatf("leader cancelled: core 0 kept a walker through a quota of 0 (%0d cycles without a read)", released));
  end
  min_checks = 4 + 5 + 4 + 12 * (CORES - 4);
endtask

// A transactional miss behind a plain entry of its page follows it, is
// answered from the L2 with the plain walk's A and D, logs nothing, and its
// transaction commits. A transactional store behind a plain load walks for
// D itself and commits.
task automatic test_follow_tx_behind_plain();
  bit [47:0] lines;
  lines = tx_area(4);
  for (int round = 0; round < 4; round++) begin
    skh_space space;
    bit [63:0] va;
    bit [47:0] leaf;
    bit [63:0] old;
    skh_ctx_t c;
    follow_req_t requests[$];
    skh_lookup items[$];
    skh_walk_t walk;
    skh_ad_write_t want[$];
    bit plain_store;
    bit tx_store;
    bit [1:0] status;
    int first;
    int first_cas;
    int events;
    longint unsigned end_cycle;
    string label;

    plain_store = round < 2;
    tx_store = round % 2 == 1;
    space = new_space(ATP_SV39);
    va = follow_page_va(56 + round);
    space.map(va, data_ppn(12), 12, PF_RWX_CLEAN);
    leaf = space.leaf_addr(va);
    adtx_watch(leaf);
    old = mem.read64(leaf);
    c = adtx_ctx(space);
    label = $sformatf("transactional %s behind a plain %s", tx_store ? "store" : "load",
                      plain_store ? "store" : "load");
    requests = '{
        follow_req(0, LANE_DTLB0, plain_store ? SKH_ACC_STORE : SKH_ACC_LOAD, c),
        follow_req(1, LANE_DTLB1, tx_store ? SKH_ACC_STORE : SKH_ACC_LOAD, c, 1'b1)
    };
    want.delete();
    want.push_back('{leaf, old, old | 64'(plain_store ? PF_A | PF_D : PF_A)});
    walk = ref_model.walk(c, va);
    events = tx_cores[1].abort_events;
    tx_cores[1].begin_tx();
    tx_model.ad_lookup(1, leaf, cycle, tx_store);
    first = follow_log.size();
    first_cas = home.cas_log.size();
    follow_group(va, requests, label, 10, items);
    void'(tx_cores[1].post(1'b1, lines + 48'(round * 64), 3, 64'(round)));
    tx_cores[1].end_tx(status);
    end_cycle = tx_cores[1].op_accept_cycle;
    expect_status(1, status, TXST_OK, {label, ", END"});
    expect_no_abort(1, events, label);
    wait_all_idle();
    ad_match(label, want, first_cas, 1'b1);
    if (!plain_store && tx_store) begin
      follow_expect_reads(label, first, int'(walk.reads) + 1);
      adtx_wait_pte(leaf, old | 64'(PF_A | PF_D), label);
    end else begin
      follow_expect_reads(label, first, int'(walk.reads));
      want_flags(leaf, PF_RWX_CLEAN | (plain_store ? PF_A | PF_D : PF_A), label);
    end
  end
  drain_and_compare();
  min_checks = 8;
endtask

// The token holder's transactional miss never follows. With the walk caches
// warm, another core's plain store walk of a clean page reads the leaf and
// sends its CAS, and the holder's miss of the page, posted after that read,
// must be answered before the plain store, which it would trail if it
// followed. The holder then commits, or aborts for the A/D conflict the
// plain CAS causes, and its retry commits.
task automatic test_follow_token_holder();
  skh_space space;
  bit [63:0] va;
  bit [47:0] leaf;
  bit [63:0] old;
  bit [47:0] lines;
  skh_ctx_t c;
  skh_lookup plain;
  skh_lookup held;
  bit [1:0] status;
  int first;
  int events;
  bit seen;
  tx_model.strict = 1'b0;
  lines = tx_area(2);
  space = new_space(ATP_SV39);
  va = follow_page_va(64);
  space.map(va, data_ppn(12), 12, PF_RWX_CLEAN);
  space.map(va + 64'h1000, data_ppn(12), 12, PF_RWXAD);
  leaf = space.leaf_addr(va);
  adtx_watch(leaf);
  old = mem.read64(leaf);
  c = adtx_ctx(space);

  adtx_plain_lookup(2, c, va + 64'h1000, SKH_ACC_LOAD, int'(FLT_NONE), "walk caches warmed");
  request_token(0);
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  if (!tx_cores[0].holder) fail("core 0 did not take the token at its BEGIN");

  home.latency = 200;
  first = follow_log.size();
  plain = follow_post(follow_req(1, LANE_DTLB0, SKH_ACC_STORE, c), va + 64'h80, "plain store walk");
  follow_wait_read(first, 1, 3000, seen);
  tx_model.ad_lookup(0, leaf, cycle, 1'b0);
  held = follow_post(follow_req(0, LANE_DTLB1, SKH_ACC_LOAD, c, 1'b1), va + 64'h88, "token holder");
  sd_wait_lookup(held);
  sd_wait_lookup(plain);
  home.latency = 60;
  $display("token holder: answered in cycle %0d, the plain store in cycle %0d",
           held.accept_cycle + longint'(held.latency), plain.accept_cycle + longint'(plain.latency));
  if (held.accept_cycle + longint'(held.latency) >= plain.accept_cycle + longint'(plain.latency)) begin
    fail("token holder: its miss was answered after the plain store's, so it followed that entry");
  end

  void'(tx_cores[0].post(1'b1, lines, 3, 64'h77));
  tx_cores[0].end_tx(status);
  if (status == TXST_ABORTED) begin
    if (tx_cores[0].last_reason != ABR_AD_CONFLICT) begin
      fail($sformatf("token holder: aborted with reason %0d, only an A/D conflict is expected",
                     tx_cores[0].last_reason));
    end
    events = tx_cores[0].abort_events;
    tx_cores[0].begin_tx();
    void'(follow_post(follow_req(0, LANE_DTLB1, SKH_ACC_LOAD, c, 1'b1), va + 64'h90, "retry"));
    void'(tx_cores[0].post(1'b1, lines, 3, 64'h78));
    wait_all_idle();
    tx_cores[0].end_tx(status);
    expect_status(0, status, TXST_OK, "token holder's retry");
    expect_no_abort(0, events, "token holder's retry");
  end else begin
    expect_status(0, status, TXST_OK, "token holder's END");
  end
  wait_all_idle();
  adtx_wait_pte(leaf, old | 64'(PF_A | PF_D), "page after the plain store");
  drain_and_compare();
  min_checks = 3;
endtask

// Reset while followers wait behind a leader whose leaf read the home holds.
// Lookups posted during reset are presented in the first cycle after it.
task automatic test_follow_reset();
  skh_space space;
  bit [63:0] va;
  bit [47:0] leaf;
  skh_ctx_t c;
  skh_lookup items[$];
  skh_lookup after[$];
  follow_req_t requests[$];
  skh_walk_t walk;
  int first;
  bit seen;

  space = new_space(ATP_SV39);
  va = follow_page_va(72);
  space.map(va, data_ppn(12), 12, PF_RWXAD);
  leaf = space.leaf_addr(va);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
  tx_cores[4].begin_tx();
  home.hold_lines[leaf[47:6]] = 1'b1;
  first = follow_log.size();
  items.push_back(follow_post(follow_req(0, LANE_DTLB0, SKH_ACC_LOAD, c), va, "before reset"));
  follow_wait_read(first, 0, 3000, seen);
  items.push_back(follow_post(follow_req(1, LANE_ITLB, SKH_ACC_FETCH, c), va + 64'h10, "before reset"));
  items.push_back(follow_post(follow_req(2, LANE_DTLB1, SKH_ACC_LOAD,
                                         with_adue(space.ctx(PRIV_S, 1'b1), 1'b1, 1'b0)),
                              va + 64'h18, "before reset"));
  items.push_back(follow_post(follow_req(3, LANE_DTLB0, SKH_ACC_STORE, c), va + 64'h20, "before reset"));
  items.push_back(follow_post(follow_req(4, LANE_DTLB1, SKH_ACC_LOAD, c, 1'b1), va + 64'h28,
                              "before reset, transactional"));
  follow_wait_held(leaf, "before reset");
  wait_cycles(30);

  fork
    pulse_reset(3);
  join_none
  while (rst_n !== 1'b0) @(posedge clk);
  for (int k = 0; k < 4; k++) begin
    after.push_back(follow_post(follow_req(k, k == 1 ? LANE_ITLB : LANE_DTLB0,
                                           k == 1 ? SKH_ACC_FETCH : k == 3 ? SKH_ACC_STORE : SKH_ACC_LOAD,
                                           k == 2 ? with_adue(space.ctx(PRIV_S, 1'b1), 1'b1, 1'b0) : c),
                                va + 64'(k * 8 + 64'h100), "first cycle after reset"));
  end
  while (rst_n !== 1'b1) @(posedge clk);
  home.hold_lines.delete(leaf[47:6]);
  foreach (after[i]) sd_wait_lookup(after[i]);
  wait_all_idle();
  foreach (items[i]) if (items[i].answered) fail($sformatf("lookup outstanding at reset was answered: %s", items[i].describe()));
  for (int k = 0; k < 4; k++) begin
    if (cores[k].first_after_reset == null) fail($sformatf("core %0d presented nothing in the first cycle after reset", k));
  end

  // Following works again after the reset
  space = new_space(ATP_SV39);
  va = follow_page_va(73);
  space.map(va, data_ppn(12), 12, PF_RWX_CLEAN);
  c = with_adue(space.ctx(PRIV_S), 1'b1, 1'b0);
  requests = '{
      follow_req(0, LANE_DTLB0, SKH_ACC_STORE, c),
      follow_req(1, LANE_ITLB, SKH_ACC_FETCH, c),
      follow_req(2, LANE_DTLB1, SKH_ACC_LOAD, with_adue(space.ctx(PRIV_S, 1'b1), 1'b1, 1'b0))
  };
  walk = ref_model.walk(c, va);
  first = follow_log.size();
  follow_group(va, requests, "after reset", 2, items);
  wait_all_idle();
  follow_expect_reads("after reset", first, int'(walk.reads));
  min_checks = 4 + 3;
endtask

// Walker maxima. A partition holds the walkers whose walks serve misses of
// its cores, as the walker pool shows them to the register block's counters.
// Reads out at the home no longer stand for walkers held here, because a
// nested walk that finds its G-stage translations in the walk cache spends
// long stretches between two reads.
typedef struct {
  skh_guest guest;
  skh_space space;
  int cores[$];
} walk_max_vm_t;

walk_max_vm_t walk_max_vms[3];

function automatic int walk_max_held(int vm);
  int held;
  held = 0;
`ifdef TB_NETLIST
  $fatal(1, "the walker maximum tests read the top's walker wires, which a netlist does not keep");
`else
  for (int w = 0; w < WALKERS; w++) begin
    if (dut.walk_busy[w] !== 1'b1) continue;
    foreach (walk_max_vms[vm].cores[i]) begin
      if (int'(dut.walk_core[w*CORE_W+:CORE_W]) == walk_max_vms[vm].cores[i]) held++;
    end
  end
`endif
  return held;
endfunction

// Misses that can hold a miss-queue entry: a core holds at most 16 / CORES
function automatic int walk_max_entries(int vm);
  int entries;
  int share;
  share = 16 / CORES;
  entries = 0;
  foreach (walk_max_vms[vm].cores[i]) begin
    int out;
    int core;
    core = walk_max_vms[vm].cores[i];
    out = cores[core].itlb_out.num() + cores[core].dtlb_out.num();
    entries += out < share ? out : share;
  end
  return entries;
endfunction

// Guests in partitions 1 to 3, each on its cores, with core quotas out of the way
task automatic walk_max_setup(int vm_cores[3][$]);
  ample_credits();
  if (!walker_monitor_on) walker_monitor();
  for (int vm = 0; vm < 3; vm++) begin
    walk_max_vms[vm].guest = new_guest(ATP_SV48, 14'('h0d0 + vm));
    walk_max_vms[vm].space = new_space(ATP_SV39);
    walk_max_vms[vm].cores = vm_cores[vm];
    program_partition(vm, walk_max_vms[vm].guest.vmid, vm + 1);
  end
  for (int c = 0; c < CORES; c++) reg_write(reg_offset("CORE_QUOTA", c), 32'hF, "core quota");
endtask

task automatic walk_max_flood(int vm, int pages);
  foreach (walk_max_vms[vm].cores[i]) begin
    int core;
    core = walk_max_vms[vm].cores[i];
    flood(core, walk_max_vms[vm].guest.ctx(walk_max_vms[vm].space),
          guest_pages(walk_max_vms[vm].guest, walk_max_vms[vm].space,
                      64'h0000_0010_0000_0000 + 64'(core) * 64'h1_0000_0000 + 64'(follow_groups) * 64'h100_0000,
                      pages));
  end
  follow_groups++;
endtask

function automatic bit walk_max_busy(int vm);
  foreach (walk_max_vms[vm].cores[i]) if (cores[walk_max_vms[vm].cores[i]].pending() != 0) return 1'b1;
  return 1'b0;
endfunction

// Partition 1 sits at a maximum of two walkers while partition 2 floods and
// partition 3 is idle, then partition 3 floods too. Partition 1 never holds
// more than two, and no walker stays idle while partition 2 or 3 has a miss
// waiting below its maximum.
task automatic test_walk_max_share();
  int vm_cores[3][$];
  int over;
  int idle_run;
  int idle_max;
  int top[3];
  int grace;
  vm_cores[0] = '{0, 1};
  vm_cores[1] = '{2, 3, 4, 5};
  vm_cores[2] = '{6, 7};
  walk_max_setup(vm_cores);
  reg_write(reg_offset("PART_QUOTA", 1), part_quota_value(8, 2), "partition 1 maximum 2");
  reg_write(reg_offset("PART_QUOTA", 2), part_quota_value(8, WALKERS), "partition 2");
  reg_write(reg_offset("PART_QUOTA", 3), part_quota_value(8, WALKERS), "partition 3");
  grace = home.latency + 40;
  walk_max_flood(0, 40);
  walk_max_flood(1, 30);
  over = 0;
  idle_run = 0;
  idle_max = 0;
  top = '{0, 0, 0};
  for (int n = 0; n < 60000; n++) begin
    int held[3];
    bit eligible;
    @(posedge clk);
    if (n == 1500) walk_max_flood(2, 20);
    for (int vm = 0; vm < 3; vm++) begin
      held[vm] = walk_max_held(vm);
      if (held[vm] > top[vm]) top[vm] = held[vm];
    end
    if (held[0] > 2) over++;
    else over = 0;
    if (over == 8) fail($sformatf("partition 1 holds %0d walkers above its maximum of 2", held[0]));
    eligible = walk_max_entries(1) > held[1] || walk_max_entries(2) > held[2];
    if (eligible && held[0] + held[1] + held[2] < WALKERS) idle_run++;
    else idle_run = 0;
    if (idle_run > idle_max) idle_max = idle_run;
    if (idle_run == grace) begin
      fail($sformatf("%0d of %0d walkers busy for %0d cycles while partition 2 or 3 has a miss waiting",
                     held[0] + held[1] + held[2], WALKERS, grace));
    end
    if (!walk_max_busy(0) && !walk_max_busy(1) && !walk_max_busy(2) && n > 1500) break;
  end
  wait_all_idle();
  $display("walker maxima shared: partitions 1, 2 and 3 held up to %0d, %0d and %0d walkers, longest idle walker with a miss waiting %0d cycles",
           top[0], top[1], top[2], idle_max);
  if (top[0] < 2) fail("partition 1 never reached its maximum, so the maximum was not put to work");
  if (top[1] < WALKERS - 2) fail($sformatf("partition 2 held at most %0d walkers of the %0d left to it", top[1], WALKERS - 2));
  if (top[2] == 0) fail("partition 3 never got a walker");
  min_checks = 2 * 40 + 4 * 30 + 2 * 20;
endtask

// Tenants at maxima equal to their quotas, which together take every walker,
// and the host partition at its reset quota and maximum. The host's misses
// still get a walker within one tenant walk. Then the host's quota and
// maximum are written as 0, which stores maximum 1, and its next misses must
// still be answered. With quota 0 the host starts no walk while a tenant
// below its quota waits, so only their answer is checked, not its time.
task automatic test_walk_max_host();
  int vm_cores[3][$];
  skh_space host;
  int baseline;
  int worst;
  int bound;
  int over[2];
  int top[2];
  int quota[2];
  bit done;
  skh_lookup host_zero[$];
  vm_cores[0] = '{0, 1, 2};
  vm_cores[1] = '{3, 4, 5};
  walk_max_setup(vm_cores);
  quota = '{WALKERS - 4, 4};

  for (int vm = 0; vm < 2; vm++) begin
    reg_write(reg_offset("PART_QUOTA", vm + 1), part_quota_value(quota[vm], quota[vm]),
              "tenant quota and maximum");
  end
  host = new_space(ATP_SV48);

  baseline = 0;
  for (int i = 0; i < 4; i++) begin
    skh_lookup item;
    bit [63:0] va;
    va = 64'h0000_0070_0000_0000 + 64'(i) * 64'h4000_0000;
    host.map(va, data_ppn(12), 12, PF_RWXAD);
    item = expect_fault(6, LANE_DTLB0, host.ctx(), va, SKH_ACC_LOAD, FLT_NONE, "host alone");
    sd_wait_lookup(item);
    if (item.latency > baseline) baseline = item.latency;
  end
  bound = 2 * baseline + 100;

  walk_max_flood(0, 40);
  walk_max_flood(1, 40);
  done = 1'b0;
  over = '{0, 0};
  top = '{0, 0};
  fork
    begin
      while (!done) begin
        @(posedge clk);
        for (int vm = 0; vm < 2; vm++) begin
          int held;
          held = walk_max_held(vm);
          if (held > top[vm]) top[vm] = held;
          if (held > quota[vm]) over[vm]++;
          else over[vm] = 0;
          if (over[vm] == 8) fail($sformatf("tenant %0d holds %0d walkers above its maximum of %0d", vm, held, quota[vm]));
        end
      end
    end
    begin
      // The tenants' first walks are cold nested walks of over a thousand
      // cycles, so the host is measured once their walk caches are warm
      wait_cycles(3000);
      worst = 0;
      for (int i = 4; i < 16; i++) begin
        skh_lookup item;
        bit [63:0] va;
        va = 64'h0000_0070_0000_0000 + 64'(i) * 64'h4000_0000;
        host.map(va, data_ppn(12), 12, PF_RWXAD);
        item = expect_fault(6 + i % 2, i % 2 == 0 ? LANE_DTLB1 : LANE_ITLB, host.ctx(), va,
                            i % 2 == 0 ? SKH_ACC_LOAD : SKH_ACC_FETCH, FLT_NONE, "host under tenants");
        item.max_latency = bound;
        sd_wait_lookup(item);
        if (item.latency > worst) worst = item.latency;
      end
      if (!walk_max_busy(0) || !walk_max_busy(1)) fail("the tenants' floods ended before the host was measured");
      reg_write(reg_offset("PART_QUOTA", 0), part_quota_value(0, 0), "host quota 0 and maximum 0");
      for (int i = 16; i < 18; i++) begin
        bit [63:0] va;
        va = 64'h0000_0070_0000_0000 + 64'(i) * 64'h4000_0000;
        host.map(va, data_ppn(12), 12, PF_RWXAD);
        host_zero.push_back(expect_fault(6 + i % 2, LANE_DTLB0, host.ctx(), va, SKH_ACC_LOAD, FLT_NONE,
                                         "host at quota 0"));
      end
      wait_all_idle();
      done = 1'b1;
    end
  join
  $display("walker maxima, host: host miss %0d cycles alone, at most %0d with the tenants at their maxima (bound %0d), tenants held up to %0d and %0d",
           baseline, worst, bound, top[0], top[1]);
  foreach (host_zero[i]) begin
    $display("walker maxima, host at quota 0: miss answered %0d after %0d cycles", host_zero[i].answered, host_zero[i].latency);
    if (!host_zero[i].answered) fail("a host miss at quota 0 was never answered");
  end
  if (top[0] < quota[0] || top[1] < quota[1]) fail("a tenant never reached its maximum, so the host did not compete for the last walker");
  min_checks = 18 + 6 * 40;
endtask

// Partition 1 floods alone and takes the walkers, then its maximum is
// written down to two while partition 2 starts. Nothing is cancelled here, so
// partition 1 must never hold more walkers than it held at the write, and must
// hold two or fewer over the last 1,000 of 4,000 cycles while it still floods.
// Partition 2 takes the freed walkers, and partition 1 grows again once its
// maximum is raised back to WALKERS. A walk judged before the write can still
// start just after it, so what partition 1 held at the write is taken as the
// most it held in the last 64 cycles.
task automatic test_walk_max_lowered();
  int vm_cores[3][$];
  int window[$];
  int at_write;
  int settled;
  int top_after;
  int top_other;
  int regrow;
  vm_cores[0] = '{0, 1, 2, 3};
  vm_cores[1] = '{4, 5, 6, 7};
  walk_max_setup(vm_cores);
  walk_max_flood(0, 60);
  at_write = 0;
  repeat (600) begin
    @(posedge clk);
    window.push_back(walk_max_held(0));
    if (window.size() > 64) void'(window.pop_front());
  end
  foreach (window[i]) if (window[i] > at_write) at_write = window[i];
  walk_max_flood(1, 30);
  reg_write(reg_offset("PART_QUOTA", 1), part_quota_value(8, 2), "partition 1 maximum lowered to 2");
  if (at_write <= 2) fail($sformatf("partition 1 held only %0d walkers when its maximum was lowered", at_write));

  settled = 0;
  top_after = 0;
  top_other = 0;
  for (int n = 0; n < 4000; n++) begin
    int held;
    @(posedge clk);
    held = walk_max_held(0);
    if (held > top_after) top_after = held;
    if (walk_max_held(1) > top_other) top_other = walk_max_held(1);
    if (held > at_write) fail($sformatf("partition 1 went up to %0d walkers after its maximum was lowered below the %0d it held", held, at_write));
    if (n >= 3000 && held > settled) settled = held;
  end
  if (!walk_max_busy(0)) fail("partition 1's flood ended before it had settled under its new maximum");
  regrow = 0;
  reg_write(reg_offset("PART_QUOTA", 1), part_quota_value(8, WALKERS), "partition 1 maximum raised");
  repeat (2000) begin
    @(posedge clk);
    if (walk_max_held(0) > regrow) regrow = walk_max_held(0);
  end
  wait_all_idle();
  $display("walker maximum lowered: partition 1 held %0d at the write, at most %0d after it and %0d over its last 1,000 cycles, partition 2 up to %0d, partition 1 up to %0d after raising it again",
           at_write, top_after, settled, top_other, regrow);
  if (settled > 2) fail($sformatf("partition 1 still held %0d walkers 3,000 cycles after its maximum was lowered to 2", settled));
  if (top_other < WALKERS - 2) fail($sformatf("partition 2 held at most %0d walkers beside partition 1's two", top_other));
  if (regrow <= 2) fail("partition 1 did not grow past two walkers after its maximum was raised");
  min_checks = 4 * 60 + 4 * 30;
endtask

// Core 1's plain walk needs a CAS while core 0's CAS waits behind core 0's
// own write-set ReadUnique of its PTE line. Core 1's walk must take about as
// long as the same walk with no hold. The margin is a tenth of that time and
// 20 cycles.
task automatic follow_cas_walk(string label, output skh_lookup item);
  skh_space space;
  bit [63:0] va;
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_7800_0040 + 64'(follow_groups) * 64'h20_0000;
  space.map(va, data_ppn(12), 12, PF_V | PF_R | PF_W);
  item = follow_post(follow_req(1, LANE_DTLB0, SKH_ACC_STORE, with_adue(space.ctx(), 1'b1, 1'b0)), va, label);
  follow_groups++;
endtask

task automatic test_ad_cas_per_core();
  skh_space space;
  skh_ctx_t walk_context;
  skh_lookup item;
  skh_lookup other;
  bit [63:0] va;
  bit [43:0] ppn;
  bit [47:0] pte_pa;
  bit [47:0] beside;
  bit [63:0] pte_old;
  bit [63:0] value;
  bit [41:0] line;
  int events;
  int index;
  int alone;
  int margin;
  longint unsigned released;
  home.rsp_gap_percent = 0;

  // Core 1's walk alone
  follow_cas_walk("core 1 alone", other);
  sd_wait_lookup(other);
  wait_all_idle();
  alone = other.latency;
  margin = alone / 10 + 20;

  // Core 0's walk reads a clean PTE, and its transaction stores beside the
  // PTE, so the walk's CAS must wait for the ReadUnique that the home holds
  space = new_space(ATP_SV39);
  va = 64'h0000_0000_7400_0010;
  ppn = data_ppn(12);
  space.map(va, ppn, 12, PF_V | PF_R | PF_W);
  pte_pa = space.pte_addr(va, 0);
  beside = pte_pa ^ 48'h8;
  pte_old = mem.read64(pte_pa);
  line = pte_pa[47:6];
  walk_context = with_adue(space.ctx(), 1'b1, 1'b0);
  pc_watch(pte_pa);
  home.hold_lines[line] = 1'b1;
  item = expect_pa(0, LANE_DTLB0, walk_context, va, SKH_ACC_LOAD, page_pa(ppn, 12, va),
                   "core 0's walk behind its own ReadUnique");
  pc_wait_request(REQ_READ_ONCE, 0, 2000, index);
  if (index < 0) fail("core 0's walk never read the PTE line");
  events = tx_cores[0].abort_events;
  tx_cores[0].begin_tx();
  tx_cores[0].store(beside, 3, 64'h0000_0bad_0000_0000);
  pc_wait_request(REQ_READ_UNIQUE, 0, 200, index);
  if (index < 0) fail("core 0's ReadUnique of the PTE line never reached the home");
  home.hold_lines.delete(line);
  while (!pc_block_unique_started(line)) @(posedge clk);
  home.hold_lines[line] = 1'b1;
  wait_cycles(150);
  if (pc_find_request(REQ_CAS, 0) >= 0) fail("core 0's CAS went out while its ReadUnique of the line was outstanding");

  // Core 1's walk while core 0's CAS is held
  follow_cas_walk("core 1 beside core 0's held CAS", other);
  sd_wait_lookup(other, alone + 3000);
  released = cycle;
  home.hold_lines.delete(line);
  $display("CAS per core: core 1's walk took %0d cycles alone and %0d beside core 0's held CAS (margin %0d)",
           alone, other.latency, margin);
  if (other.latency > alone + margin) begin
    fail($sformatf("core 1's walk took %0d cycles beside core 0's held CAS, %0d alone, margin %0d",
                   other.latency, alone, margin));
  end
  if (pc_find_request(REQ_CAS, 0) >= 0 && pc_requests[pc_find_request(REQ_CAS, 0)].cycle < released) begin
    fail("core 0's CAS went out before its ReadUnique was let go");
  end

  // Core 0 finishes as in the own-walker case: its CAS aborts its transaction
  sd_wait_lookup(item);
  tx_cores[0].settle();
  expect_abort(0, events, ABR_CONFLICT, "core 0's CAS to a line of its own write set");
  wait_cycles(100);
  if (mem.read64(pte_pa) != (pte_old | 64'(PF_A))) begin
    fail($sformatf("the PTE holds %h, core 0's CAS should have left %h", mem.read64(pte_pa), pte_old | 64'(PF_A)));
  end
  tx_model.plain_store(0, pte_pa, pte_old | 64'(PF_A), 8'hff, cycle);
  pc_watching = 1'b0;
  drain_and_compare();
  min_checks = 3;
endtask

// A transactional walk of a guest logs A of its VS leaf and waits at the
// home for the G-stage leaf of the final address. The VS leaf is then
// remapped and shot down, so the walk re-reads it, finds it changed and
// restarts, and logs the new value. END must commit, and the VS leaf must end
// as the new value with A (and D for a store), with nothing left of the first
// log entry.
task automatic test_adtx_restart_log();
  for (int round = 0; round < 2; round++) begin
    skh_guest guest;
    skh_space vs;
    bit [63:0] va;
    bit [63:0] gpa[2];
    bit [43:0] ppn[2];
    bit [47:0] vs_leaf;
    bit [47:0] g_leaf;
    bit [63:0] moved;
    bit [63:0] want;
    bit [1:0] status;
    skh_ctx_t c;
    skh_lookup item;
    skh_sd_cmd command;
    bit store;
    int events;
    int cas_before;
    string label;

    store = round == 1;
    label = store ? "restarted store walk" : "restarted load walk";
    guest = new_guest(ATP_SV39, 14'('h0e0 + round));
    vs = new_space(ATP_SV39);
    va = 64'h0000_0000_5600_0000 + 64'(round) * 64'h20_0000;
    for (int i = 0; i < 2; i++) begin
      gpa[i] = guest_gpa(12);
      ppn[i] = data_ppn(12);
      guest.map(gpa[i], ppn[i], 12, PF_RWXAD | PF_U);
    end
    vs.map(va, 44'(gpa[0] >> 12), 12, PF_RWX_CLEAN);
    vs_leaf = vs.leaf_addr(va);
    g_leaf = guest.leaf_addr(gpa[0]);
    adtx_watch(vs_leaf);
    moved = sd_leaf(44'(gpa[1] >> 12), PF_RWX_CLEAN);
    want = moved | 64'(store ? PF_A | PF_D : PF_A);
    c = guest.ctx(vs);
    c.adue = 1'b1;
    c.hadue = 1'b1;

    events = tx_cores[0].abort_events;
    cas_before = home.cas_log.size();
    tx_cores[0].begin_tx();
    tx_model.ad_lookup(0, vs_leaf, cycle, store);
    home.hold_lines[g_leaf[47:6]] = 1'b1;
    item = follow_post(follow_req(0, LANE_DTLB0, store ? SKH_ACC_STORE : SKH_ACC_LOAD, c, 1'b1), va + 64'h30, label);
    follow_wait_held(g_leaf, label);
    command = sd_cover(3, SDT_ADDR_ASID, c, va, sd_change(vs_leaf, moved), label);
    sd_wait(command);
    home.hold_lines.delete(g_leaf[47:6]);
    sd_wait_lookup(item);
    if (item.aborted || item.fault != FLT_NONE) begin
      fail($sformatf("%s: answered %s%s", label, skh_fault_name(item.fault), item.aborted ? " and aborted" : ""));
    end
    tx_cores[0].end_tx(status);
    expect_status(0, status, TXST_OK, {label, ", END"});
    expect_no_abort(0, events, label);
    adtx_wait_pte(vs_leaf, want, label);
    for (int i = cas_before; i < home.cas_log.size(); i++) begin
      if (home.cas_log[i].pa == vs_leaf) fail($sformatf("%s: CAS of the VS leaf from a transactional walk", label));
    end
    if (mem.read64(g_leaf) != sd_leaf(ppn[0], PF_RWXAD | PF_U)) begin
      fail($sformatf("%s: the first G-stage leaf changed to %h", label, mem.read64(g_leaf)));
    end
  end
  drain_and_compare();
  min_checks = 2;
endtask

// ASID and VMID commands for one guest context, at the command rate of the
// shootdown latency test, must not slow lookups of another VMID, nor, with
// ASID commands alone, lookups of another ASID of the same VMID. A VMID
// command matches every ASID of its VMID, so the other ASID sits out the
// phase with VMID commands. Each group replays the same lookups with and
// without the flood, and its p99 latency may rise by at most 25%. By
// default the flooded context makes no lookups. With +FLOOD_WALKS, cores 0
// and 1 also walk in the flooded context, as every core translates in the
// shootdown latency test, and their stale walks hold walkers meanwhile.
skh_guest flood_guests[2];
skh_space flood_spaces[3];
skh_iso_lookup_t flood_stream[$];
skh_lookup flood_measured[$];
int flood_finished;
bit flood_on;
bit flood_vmid_too;
bit flood_stop;

task automatic flood_lookups(int core);
  skh_lookup items[$];
  foreach (flood_stream[s]) begin
    skh_ctx_t c;
    if (flood_stream[s].core != core) continue;
    while (items.size() >= 4) begin
      while (items.size() > 0 && items[0].answered) void'(items.pop_front());
      if (items.size() >= 4) @(posedge clk);
    end
    c = core < 5 ? flood_guests[0].ctx(flood_spaces[1]) : flood_guests[1].ctx(flood_spaces[2]);
    items.push_back(cores[core].lookup(flood_stream[s].lane, c, flood_stream[s].va,
                                       flood_stream[s].lane == LANE_ITLB ? SKH_ACC_FETCH : SKH_ACC_LOAD));
    flood_measured.push_back(items[$]);
  end
  flood_finished++;
endtask

// The flooded context's own walks, one at a time on fresh pages
task automatic flood_own_walks(int core);
  int page;
  page = 0;
  while (!flood_stop) begin
    skh_lookup item;
    item = cores[core].lookup(LANE_DTLB0, flood_guests[0].ctx(flood_spaces[0]),
                              64'h0000_0020_0000_0000 + 64'(core) * 64'h1000_0000 + 64'(page % 256) * 64'h1000,
                              SKH_ACC_LOAD);
    page++;
    while (!item.answered) @(posedge clk);
  end
endtask

task automatic flood_commands();
  while (!flood_stop) begin
    for (int c = 0; c < CORES; c++) begin
      if (flood_on && cores[c].sd.pending() == 0 && chance(1)) begin
        bit vmid_command;
        vmid_command = flood_vmid_too && chance(50);
        void'(sd_post(c, vmid_command ? SDT_VMID : SDT_ASID, 1'b1, flood_guests[0].vmid,
                      flood_spaces[0].asid, '0, null, "flood"));
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_sd_flood_other_ctx();
  bit [63:0] pages[2][$];
  int lat[4][2][$];
  int p99[4][2];
  int commands;
  int lookups;
  bit own_walks;
  if (!$value$plusargs("FLOOD_LOOKUPS=%d", lookups)) lookups = 300;
  own_walks = $test$plusargs("FLOOD_WALKS");
  home.latency = 60;
  home.rsp_gap_percent = 0;
  home.credit_gap = 0;
  flood_guests[0] = new_guest(ATP_SV39, 14'h0a5);
  flood_guests[1] = new_guest(ATP_SV39, 14'h0b6);
  for (int s = 0; s < 3; s++) flood_spaces[s] = new_space(ATP_SV39);
  if (own_walks) begin
    for (int core = 0; core < 2; core++) begin
      void'(fresh_pages(flood_spaces[0], 64'h0000_0020_0000_0000 + 64'(core) * 64'h1000_0000, 256));
    end
  end else begin
    void'(fresh_pages(flood_spaces[0], 64'h0000_0020_0000_0000, 16));
  end
  pages[0] = fresh_pages(flood_spaces[1], 64'h0000_0010_0000_0000, 64);
  pages[1] = fresh_pages(flood_spaces[2], 64'h0000_0010_0000_0000, 64);
  for (int g = 0; g < 2; g++) flood_guests[g].identity(DATA_BASE, next_data_pa - DATA_BASE);

  // Cores 2 to 4 in the other ASID of the flooded VMID, cores 5 to 7 in the other VMID
  for (int core = 2; core < CORES; core++) begin
    for (int n = 0; n < lookups; n++) begin
      skh_iso_lookup_t item;
      int g;
      g = core < 5 ? 0 : 1;
      item.core = core;
      item.lane = n % 3 == 0 ? LANE_ITLB : n % 3 == 1 ? LANE_DTLB0 : LANE_DTLB1;
      item.va = pages[g][chance(80) ? $urandom_range(15) : $urandom_range(63)] + 64'($urandom_range(511) * 8);
      item.tx = 1'b0;
      flood_stream.push_back(item);
    end
  end

  // Phases 0 and 1 run the other VMID's cores alone, without commands and
  // with ASID and VMID commands. Phases 2 and 3 add the other ASID's cores,
  // without commands and with ASID commands alone. Each pair has the same load.
  commands = 0;
  for (int phase = 0; phase < 4; phase++) begin
    int sent;
    int first_core;
    first_core = phase < 2 ? 5 : 2;
    pulse_reset(3);
    wait_cycles(10);
    flood_on = phase % 2 == 1;
    flood_vmid_too = phase == 1;
    flood_stop = 1'b0;
    flood_finished = 0;
    flood_measured.delete();
    sent = 0;
    for (int c = 0; c < CORES; c++) sent -= int'(cores[c].sd.issued);
    fork
      flood_commands();
    join_none
    if (own_walks) begin
      fork
        flood_own_walks(0);
        flood_own_walks(1);
      join_none
    end
    wait_cycles(200);
    for (int core = first_core; core < CORES; core++) begin
      fork
        automatic int measured_core = core;
        flood_lookups(measured_core);
      join_none
    end
    while (flood_finished < CORES - first_core) @(posedge clk);
    flood_stop = 1'b1;
    wait_all_idle();
    for (int c = 0; c < CORES; c++) sent += int'(cores[c].sd.issued);
    commands += sent;
    foreach (flood_measured[i]) lat[phase][flood_measured[i].core < 5 ? 0 : 1].push_back(flood_measured[i].latency);
    for (int g = 0; g < 2; g++) p99[phase][g] = percentile_99(lat[phase][g]);
    $display("flood phase %0d: %0d commands, p99 %0d cycles in the other ASID of the VMID, %0d in the other VMID",
             phase, sent, p99[phase][0], p99[phase][1]);
    if (flood_on && sent == 0) fail($sformatf("phase %0d sent no command", phase));
  end

  begin
    int rise_vmid;
    int rise_asid;
    rise_vmid = p99[0][1] == 0 ? 0 : (p99[1][1] - p99[0][1]) * 1000 / p99[0][1];
    rise_asid = p99[2][0] == 0 ? 0 : (p99[3][0] - p99[2][0]) * 1000 / p99[2][0];
    $display("flood: other VMID p99 %0d to %0d cycles under ASID and VMID commands (rise %0d permille), other ASID p99 %0d to %0d under ASID commands (rise %0d permille), target 250",
             p99[0][1], p99[1][1], rise_vmid, p99[2][0], p99[3][0], rise_asid);
    if (rise_vmid > 250) fail($sformatf("the other VMID's p99 rose by %0d permille under the flood", rise_vmid));
    if (rise_asid > 250) fail($sformatf("the other ASID's p99 rose by %0d permille under ASID commands", rise_asid));
  end
  min_checks = 2 * (CORES - 2) * lookups + 2 * (CORES - 5) * lookups;
endtask
