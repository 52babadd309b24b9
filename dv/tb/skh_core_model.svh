// Core model: ITLB and DTLB lookups of one core

class skh_core_model;
  int core;
  virtual skh_core_if vif;
  skh_scoreboard scoreboard;
  skh_tx_model tx_model;
  skh_sd_driver sd;
  skh_sd_marks marks;

  // Knobs
  int gap_percent = 30;
  bit hold;
  int answer_bound = 50000;
  bit reuse_tags;
  bit poke_idle_groups;

  // Lookups waiting to be presented, per lane, and the one presented now
  skh_lookup lane_queue[3][$];
  skh_lookup presenting[3];
  skh_ctx_t ctx;
  bit ctx_valid;
  bit [200:0] ctx_driven;

  // A new context costs one cycle before its lookups, and every lookup after
  // it waits that cycle too, so lookups queued a cycle apart are still
  // presented a cycle apart. lag counts such cycles until the lanes drain.
  int lag;
  longint unsigned seen_cycle[longint unsigned];
  int seen_count[3];

  // Outstanding lookups by tag, ITLB and DTLB tags kept apart
  skh_lookup itlb_out[int];
  skh_lookup dtlb_out[int];
  bit itlb_dropped_tag[int];
  bit dtlb_dropped_tag[int];
  int itlb_next_tag;
  int dtlb_next_tag;
  longint unsigned seq;

  bit in_reset;
  longint unsigned reset_end_cycle;
  skh_lookup first_after_reset;
  int unsigned issued;
  int unsigned answered;
  int unsigned dropped;
  int unsigned tx_refused;
  bit last_token_hint;

  // Shootdown figures of the poke
  int sd_accepted;
  int sd_acked;
  int sd_latency_max;

  function new(int index, virtual skh_core_if port, skh_scoreboard board);
    core = index;
    vif = port;
    scoreboard = board;
    sd = new(index, port, board.ref_model);
    itlb_next_tag = $urandom_range(63);
    dtlb_next_tag = $urandom_range(63);
  endfunction

  function skh_lookup lookup(skh_lane_e lane, skh_ctx_t lookup_ctx, bit [63:0] va,
                             skh_acc_e acc = SKH_ACC_LOAD);
    skh_lookup item;
    item = new();
    item.core = core;
    item.lane = lane;
    item.ctx = lookup_ctx;
    item.va = va;
    item.acc = lane == LANE_ITLB ? SKH_ACC_FETCH : acc == SKH_ACC_FETCH ? SKH_ACC_LOAD : acc;
    item.seq = seq++;
    lane_queue[lane].push_back(item);
    return item;
  endfunction

  function int pending();
    int count;
    count = itlb_out.num() + dtlb_out.num();
    for (int lane = 0; lane < 3; lane++) begin
      count += lane_queue[lane].size();
      if (presenting[lane] != null) count++;
    end
    return count + sd.pending();
  endfunction

  task run();
    drive_idle_all();
    fork
      forever begin
        @(posedge vif.clk);
        step();
      end
    join_none
  endtask

  function void drive_idle_all();
    vif.itlb_req_valid <= 1'b0;
    vif.itlb_req_vaddr <= '0;
    vif.itlb_req_tx <= 1'b0;
    vif.itlb_req_tag <= '0;
    vif.dtlb_req_valid <= '0;
    vif.dtlb_req_vaddr <= '0;
    vif.dtlb_req_store <= '0;
    vif.dtlb_req_tx <= '0;
    vif.dtlb_req_tag <= '0;
    drive_ctx('0);
    sd.drive_idle();
  endfunction

  function void step();
    if (vif.rst_n !== 1'b1) begin
      reset_step();
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      reset_end_cycle = cycle;
      first_after_reset = null;
    end
    if (vif.txab_valid === 1'b1) last_token_hint = vif.txab_token === 1'b1;
    sample_answers();
    sample_accepts();
    sd.step();
    if (!poke_idle_groups) sd.stop_poke();
    sd_accepted = int'(sd.issued);
    sd_acked = int'(sd.acked);
    sd_latency_max = sd.worst_latency();
    check_bounds();
    present();
  endfunction

  // Reset: nothing is accepted or answered, and what was outstanding is lost
  function void reset_step();
    if (cycle == 0) begin
      in_reset = 1'b1;
      drive_idle_all();
      return;
    end
    if (vif.itlb_req_ready === 1'b1 || vif.dtlb_req_ready !== 2'b00) begin
      fail($sformatf("core %0d: lookup ready high in reset", core));
    end
    if (vif.itlb_rsp_valid === 1'b1 || vif.dtlb_rsp_valid !== 2'b00) begin
      fail($sformatf("core %0d: lookup answer in reset", core));
    end
    if (vif.txop_ready === 1'b1 || vif.txa_req_ready !== 2'b00 || vif.sd_req_ready === 1'b1) begin
      fail($sformatf("core %0d: transaction or shootdown ready high in reset", core));
    end
    if (vif.txop_rsp_valid === 1'b1 || vif.txab_valid === 1'b1 || vif.txa_rsp_valid !== 2'b00 ||
        vif.sd_ack_valid === 1'b1) begin
      fail($sformatf("core %0d: transaction or shootdown event in reset", core));
    end
    in_reset = 1'b1;
    lag = 0;

    // Lookups not yet taken go back to the front of their queue
    for (int lane = 0; lane < 3; lane++) begin
      if (presenting[lane] != null) begin
        release_tag(presenting[lane]);
        lane_queue[lane].push_front(presenting[lane]);
        seen_cycle[presenting[lane].seq] = 0;
        seen_count[lane]++;
        presenting[lane] = null;
      end
    end
    foreach (itlb_out[tag]) begin
      itlb_dropped_tag[tag] = 1'b1;
      dropped++;
    end
    foreach (dtlb_out[tag]) begin
      dtlb_dropped_tag[tag] = 1'b1;
      dropped++;
    end
    itlb_out.delete();
    dtlb_out.delete();
    drive_idle_all();
    sd.reset_step();

    // The context of the first lookup goes out in reset already, so that
    // lookup can be presented in the first cycle after reset
    pick_ctx();
    drive_ctx(skh_pack_ctx(ctx));
  endfunction

  function void sample_answers();
    if (vif.itlb_rsp_valid === 1'b1) begin
      take_answer(LANE_ITLB, int'(vif.itlb_rsp_tag), vif.itlb_rsp_paddr, vif.itlb_rsp_fault,
                  vif.itlb_rsp_gpa, vif.itlb_rsp_aborted);
    end
    for (int l = 0; l < 2; l++) begin
      if (vif.dtlb_rsp_valid[l] === 1'b1) begin
        take_answer(l == 0 ? LANE_DTLB0 : LANE_DTLB1, int'(vif.dtlb_rsp_tag[l]),
                    vif.dtlb_rsp_paddr[l], vif.dtlb_rsp_fault[l], vif.dtlb_rsp_gpa[l],
                    vif.dtlb_rsp_aborted[l]);
      end
    end
  endfunction

  function void take_answer(skh_lane_e lane, int tag, bit [47:0] paddr, bit [1:0] fault,
                            bit [49:0] gpa, bit aborted);
    skh_lookup item;
    bit itlb;
    itlb = lane == LANE_ITLB;
    if (itlb ? !itlb_out.exists(tag) : !dtlb_out.exists(tag)) begin
      if (itlb ? itlb_dropped_tag.exists(tag) : dtlb_dropped_tag.exists(tag)) begin
        fail($sformatf(
             "core %0d %s: answer for tag %0d, which was outstanding at reset",
             core,
             lane.name(),
             tag
             ));
      end else begin
        fail($sformatf(
             "core %0d %s: answer for tag %0d, which is not outstanding", core, lane.name(), tag));
      end
      return;
    end
    item = itlb ? itlb_out[tag] : dtlb_out[tag];
    if (itlb) itlb_out.delete(tag);
    else dtlb_out.delete(tag);
    if (item.lane != lane) begin
      fail(
          $sformatf(
          "answer on %s for a lookup made on %s: %s", lane.name(), item.lane.name(), item.describe()
          ));
    end
    item.answered = 1'b1;
    if (item.tx && marks != null) marks.lookup_answered(item);
    item.latency = int'(cycle - item.accept_cycle);
    item.paddr = paddr;
    item.fault = fault;
    item.gpa = gpa;
    item.aborted = aborted;
    answered++;
    if (item.tx && !tx_answer(item)) return;
    scoreboard.check(item);
    if (item.tx && item.fault == FLT_NONE && marks != null) marks.mark(item);
  endfunction

  // A transactional lookup is refused once its transaction is gone, and one
  // that faults aborts it. Returns 1 when the translation itself is to be checked.
  function bit tx_answer(skh_lookup item);
    if (!item.tx_alive) begin
      if (!item.aborted) begin
        fail($sformatf(
             "transactional lookup outside a transaction not answered aborted: %s", item.describe()
             ));
      end
      tx_refused++;
      return 1'b0;
    end
    tx_model.lookup_answered(core, item.tx_serial, item.lane == LANE_ITLB,
                             item.acc == SKH_ACC_STORE, item.va, item.tlb_claim, item.fault,
                             item.aborted, cycle);
    if (item.aborted) begin
      if (tx_model.alive(core) && !tx_model.racing(core)) begin
        fail($sformatf(
             "transactional lookup answered aborted in a live transaction: %s", item.describe()));
      end
      tx_refused++;
      return 1'b0;
    end
    if (item.fault != FLT_NONE) tx_model.lookup_fault(core, cycle, item.fault);
    return 1'b1;
  endfunction

  function void sample_accepts();
    for (int lane = 0; lane < 3; lane++) begin
      skh_lookup item;
      bit ready;
      item = presenting[lane];
      if (item == null) continue;
      ready = lane == LANE_ITLB ? vif.itlb_req_ready === 1'b1 : vif.dtlb_req_ready[lane-1] === 1'b1;
      if (!ready) continue;
      item.accept_cycle = cycle;
      if (item.tx && tx_model.refuses(core, cycle)) begin
        tx_model.refused(core, cycle);
        item.tx_alive = 1'b0;
      end else if (item.tx) begin
        item.tx_alive = tx_model.lookup(core, lane == LANE_ITLB, item.acc == SKH_ACC_STORE,
                                        item.va, cycle, item.tlb_claim) ||
            tx_model.abort_pending(core);
        if (tx_model.current[core] != null) item.tx_serial = tx_model.current[core].serial;
        if (marks != null) marks.lookup_accepted(item);
      end
      if (lane == LANE_ITLB) itlb_out[int'(item.tag)] = item;
      else dtlb_out[int'(item.tag)] = item;
      presenting[lane] = null;
      issued++;
      scoreboard.accepted(item);
    end
  endfunction

  function void check_bounds();
    foreach (itlb_out[tag]) begin
      if (cycle - itlb_out[tag].accept_cycle == longint'(answer_bound)) begin
        fail($sformatf("no answer after %0d cycles: %s", answer_bound, itlb_out[tag].describe()));
      end
    end
    foreach (dtlb_out[tag]) begin
      if (cycle - dtlb_out[tag].accept_cycle == longint'(answer_bound)) begin
        fail($sformatf("no answer after %0d cycles: %s", answer_bound, dtlb_out[tag].describe()));
      end
    end
  endfunction

  // Tags rotate so a late answer is caught, or with reuse_tags the lowest
  // free tag is taken again at once
  function bit take_tag(skh_lookup item);
    for (int i = 0; i < 64; i++) begin
      int tag;
      bit busy;
      tag = item.lane == LANE_ITLB ? (itlb_next_tag + i) % 64 : (dtlb_next_tag + i) % 64;
      if (reuse_tags) tag = i;
      busy = item.lane == LANE_ITLB ? itlb_out.exists(tag) : dtlb_out.exists(tag);
      for (int lane = 0; lane < 3; lane++) begin
        if (presenting[lane] != null && (presenting[lane].lane == LANE_ITLB) ==
            (item.lane == LANE_ITLB) && int'(presenting[lane].tag) == tag) begin
          busy = 1'b1;
        end
      end
      if (busy) continue;
      item.tag = 6'(tag);
      if (item.lane == LANE_ITLB) begin
        itlb_next_tag = (tag + 1) % 64;
        if (itlb_dropped_tag.exists(tag)) itlb_dropped_tag.delete(tag);
      end else begin
        dtlb_next_tag = (tag + 1) % 64;
        if (dtlb_dropped_tag.exists(tag)) dtlb_dropped_tag.delete(tag);
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void release_tag(skh_lookup item);
    if (item.lane == LANE_ITLB) itlb_next_tag = int'(item.tag);
    else dtlb_next_tag = int'(item.tag);
  endfunction

  // The context is shared by the lanes, so it changes only while no lane
  // presents. The block registers ctx_i and translates a lookup with the
  // value of the cycle before its acceptance, so a new context is driven for
  // a cycle before the first lookup that uses it.
  function void pick_ctx();
    skh_lookup oldest;
    for (int lane = 0; lane < 3; lane++) begin
      if (lane_queue[lane].size() > 0) begin
        if (oldest == null || lane_queue[lane][0].seq < oldest.seq) oldest = lane_queue[lane][0];
      end
    end
    if (oldest != null) begin
      ctx = oldest.ctx;
      ctx_valid = 1'b1;
    end
  endfunction

  function void present();
    bit any_presenting;
    bit any_queued;
    any_presenting = 1'b0;
    any_queued = 1'b0;
    for (int lane = 0; lane < 3; lane++) begin
      if (presenting[lane] != null) any_presenting = 1'b1;
      if (lane_queue[lane].size() > 0) any_queued = 1'b1;
      for (int i = seen_count[lane]; i < lane_queue[lane].size(); i++) begin
        seen_cycle[lane_queue[lane][i].seq] = cycle;
      end
      seen_count[lane] = lane_queue[lane].size();
    end
    if (!any_presenting && !any_queued) lag = 0;
    if (!any_presenting && !hold) begin
      pick_ctx();
      if (ctx_valid && any_queued && ctx_driven != skh_pack_ctx(ctx)) lag++;
    end

    for (int lane = 0; lane < 3; lane++) begin
      skh_lookup item;
      if (presenting[lane] != null || hold || lane_queue[lane].size() == 0) continue;
      item = lane_queue[lane][0];
      if (!ctx_valid || item.ctx != ctx || ctx_driven != skh_pack_ctx(ctx)) continue;
      if (cycle < seen_cycle[item.seq] + longint'(lag)) continue;
      if (cycle != reset_end_cycle && chance(gap_percent)) continue;
      if (!take_tag(item)) continue;
      void'(lane_queue[lane].pop_front());
      seen_cycle.delete(item.seq);
      seen_count[lane]--;
      item.present_cycle = cycle + 1;
      presenting[lane]   = item;
      if (first_after_reset == null && cycle == reset_end_cycle && reset_end_cycle != 0) begin
        first_after_reset = item;
      end
    end

    drive();
  endfunction

  // A trap or a return switches the context while no lookup is queued. It
  // holds for two cycles before the caller goes on, so an operation taken
  // next sees it whether the block reads ctx_i or its register.
  task switch_ctx(skh_ctx_t next);
    forever begin
      bit busy;
      busy = 1'b0;
      for (int lane = 0; lane < 3; lane++) begin
        if (presenting[lane] != null || lane_queue[lane].size() != 0) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge vif.clk);
    end
    ctx = next;
    ctx_valid = 1'b1;
    repeat (3) @(posedge vif.clk);
  endtask

  function void drive_ctx(bit [200:0] value);
    vif.ctx <= value;
    ctx_driven = value;
  endfunction

  // A lookup with present_ctx set shows that context while it is presented,
  // its own having been driven in the cycle before
  function void drive();
    skh_lookup item;
    bit [200:0] value;
    value = skh_pack_ctx(ctx);
    for (int lane = 0; lane < 3; lane++) begin
      if (presenting[lane] != null && presenting[lane].present_ctx_set) begin
        value = skh_pack_ctx(presenting[lane].present_ctx);
      end
    end
    drive_ctx(value);
    item = presenting[LANE_ITLB];
    vif.itlb_req_valid <= item != null;
    if (item != null) begin
      vif.itlb_req_vaddr <= item.va;
      vif.itlb_req_tx <= item.tx;
      vif.itlb_req_tag <= item.tag;
    end
    for (int l = 0; l < 2; l++) begin
      item = presenting[LANE_DTLB0+l];
      vif.dtlb_req_valid[l] <= item != null;
      if (item != null) begin
        vif.dtlb_req_vaddr[l] <= item.va;
        vif.dtlb_req_store[l] <= item.acc == SKH_ACC_STORE;
        vif.dtlb_req_tx[l] <= item.tx;
        vif.dtlb_req_tag[l] <= item.tag;
      end
    end
  endfunction

  // Shootdown commands presented one after another beside the lookups
  function void start_poke();
    poke_idle_groups = 1'b1;
    sd.poke();
  endfunction

  function void report();
    $display("core %0d: %0d lookups accepted, %0d answered, %0d lost at reset", core, issued,
             answered, dropped);
    sd.report();
  endfunction
endclass
