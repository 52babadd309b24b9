// Transaction side of one core: operations, abort events and transactional accesses

class skh_tx_access;
  int lane;
  longint unsigned seq;
  bit [3:0] tag;
  bit store;
  bit [47:0] pa;
  int size_log2;
  bit [63:0] wdata;
  bit [7:0] mask;
  string label;

  skh_tx_read read;
  bit in_tx;
  bit outside;
  bit must_forward;
  int serial;
  longint unsigned accept_cycle;
  longint unsigned answer_cycle;
  bit accepted;
  bit refused;
  bit answered;
  bit done;
  bit lost;
  bit [1:0] status;
  bit [63:0] rdata;
  bit [63:0] value;

  function string describe();
    return $sformatf(
        "%s %h size %0d tag %0d lane %0d%s%s",
        store ? "store" : "load",
        pa,
        1 << size_log2,
        tag,
        lane,
        label == "" ? "" : " ",
        label
    );
  endfunction
endclass

class skh_tx_core;
  int core;
  virtual skh_core_if vif;
  skh_dcache dcache;
  skh_tx_model model;

  // Knobs
  bit debug;
  int gap_percent;
  int answer_bound = 20000;
  int abort_wait = 3000;
  int late_abort_cycles = 2;

  // Directed tests of the lane order: both lanes present together, and an
  // access does not wait for an older one of its line on the other lane
  bit pair_lanes;

  // Operation channel, one operation outstanding
  bit op_presenting;
  bit op_driven;
  bit [TXOP_W-1:0] op_op;
  bit [7:0] op_code;
  bit op_waiting;
  bit op_done;
  bit op_lost;
  longint unsigned op_accept_cycle;
  bit [1:0] want_status;
  bit [2:0] want_depth;
  bit want_alt;
  bit [1:0] alt_status;
  bit [2:0] alt_depth;
  bit want_nested_end;
  bit [2:0] nested_end_depth;
  bit [1:0] got_status;
  bit [2:0] got_depth;
  bit [2:0] depth_before;
  bit pending_abort;
  bit was_suspended;
  longint unsigned op_present_cycle;

  // Token requests and the wait of the BEGIN after one
  bit last_token;
  int unsigned token_hints;
  longint unsigned begin_wait;
  longint unsigned begin_wait_max;
  longint unsigned begin_answer_cycle;
  bit holder;

  // Abort events
  int unsigned abort_events;
  int unsigned abort_by_reason[ABR_COUNT];
  bit [3:0] last_reason;
  bit [7:0] last_code;
  bit last_retry;
  longint unsigned last_abort_cycle;
  int tx_serial;
  int aborted_serial = -1;

  // Accesses: queued per lane, presented, outstanding by tag, waiting for the cache
  skh_tx_access lane_queue[2][$];
  skh_tx_access presenting[2];
  skh_tx_access outstanding[int];
  skh_tx_access cache_reads[$];
  skh_tx_access in_flight[$];
  int next_tag;
  int next_lane;
  longint unsigned next_seq;
  int pending_count;
  int unsigned aborted_answers;

  bit in_reset;
  int unsigned ops_done;
  int unsigned accesses_done;
  int unsigned commits;
  int unsigned lost;

  function new(int index, virtual skh_core_if port, skh_dcache cache, skh_tx_model tx_model);
    core = index;
    vif = port;
    dcache = cache;
    model = tx_model;
  endfunction

  task run();
    drive_idle();
    fork
      forever begin
        @(posedge vif.clk);
        step();
      end
      forever begin
        skh_tx_access access;
        bit [63:0] word;
        while (cache_reads.size() == 0) @(posedge vif.clk);
        access = cache_reads.pop_front();
        dcache.load_word(access.pa, word);
        if (debug)
          $display("cycle %0d core %0d: cache read of %h gave %h", cycle, core, access.pa, word);
        access.value = word;
        if (access.read != null) begin
          access.read.value = word;
          access.read.has_value = 1'b1;
        end
        finish_access(access);
      end
    join_none
  endtask

  function void drive_idle();
    vif.txop_valid <= 1'b0;
    vif.txop_op <= '0;
    vif.txop_code <= '0;
    vif.txa_req_valid <= '0;
    vif.txa_req_store <= '0;
    vif.txa_req_addr <= '0;
    vif.txa_req_size <= '0;
    vif.txa_req_wdata <= '0;
    vif.txa_req_mask <= '0;
    vif.txa_req_tag <= '0;
  endfunction

  function void step();
    if (vif.rst_n !== 1'b1) begin
      reset_step();
      return;
    end
    in_reset = 1'b0;
    sample_aborts();
    sample_op();
    sample_answers();
    sample_accepts();
    check_bounds();
    present();
  endfunction

  // Nothing outstanding at reset is ever answered
  function void reset_step();
    if (!in_reset) begin
      if (op_presenting || op_waiting) op_lost = 1'b1;
      op_presenting = 1'b0;
      op_driven = 1'b0;
      op_waiting = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        for (int i = 0; i < lane_queue[lane].size(); i++) lose(lane_queue[lane][i]);
        lane_queue[lane].delete();
        if (presenting[lane] != null) lose(presenting[lane]);
        presenting[lane] = null;
      end
      foreach (outstanding[tag]) lose(outstanding[tag]);
      outstanding.delete();
    end
    in_reset = 1'b1;
    drive_idle();
  endfunction

  function void lose(skh_tx_access access);
    access.lost = 1'b1;
    access.done = 1'b1;
    lost++;
    pending_count--;
  endfunction

  function void sample_aborts();
    if (vif.txab_valid !== 1'b1) return;
    abort_events++;
    last_reason = vif.txab_reason;
    last_code = vif.txab_code;
    last_retry = vif.txab_retry;
    last_token = vif.txab_token;
    if (last_token) token_hints++;
    last_abort_cycle = cycle;
    aborted_serial = tx_serial;
    if (last_reason < ABR_COUNT) abort_by_reason[last_reason]++;
    model.abort_event(core, vif.txab_reason, vif.txab_code, vif.txab_retry, vif.txab_token, cycle);

    // The core drops what it had not yet presented of the aborted transaction
    for (int lane = 0; lane < 2; lane++) begin
      for (int i = 0; i < lane_queue[lane].size(); i++) begin
        lane_queue[lane][i].status = TXR_ABORTED;
        finish_access(lane_queue[lane][i]);
      end
      lane_queue[lane].delete();
    end
  endfunction

  function void sample_op();
    if (op_presenting && op_driven && vif.txop_ready === 1'b1) begin
      op_presenting = 1'b0;
      op_waiting = 1'b1;
      op_accept_cycle = cycle;
      depth_before = 3'(model.depth[core]);
      if (op_op == TXOP_BEGIN && model.depth[core] == 0) begin
        tx_serial++;
        aborted_answers = 0;
      end
      pending_abort = model.abort_pending(core);
      was_suspended = model.suspended[core];
      model.operation(core, op_op, op_code, cycle, want_status, want_depth, want_alt, alt_status,
                      alt_depth, skh_tx_model::context_key(vif.ctx));
      if (op_op == TXOP_BEGIN && depth_before == 0) begin
        model.begin_taken(core, op_present_cycle, cycle);
        holder = model.holds_token(core);
      end

      // The model predicts an abort when the snoop is sent, so the block may
      // still take the operation inside the transaction. A nested END taken
      // before the abort lands closes one level as usual.
      want_nested_end = 1'b0;
      if (pending_abort && op_op == TXOP_END && model.current[core].abort_depth > 1) begin
        want_nested_end  = 1'b1;
        nested_end_depth = 3'(model.current[core].abort_depth - 1);
      end
      if (pending_abort && op_op != TXOP_BEGIN) begin
        if (op_op == TXOP_ABORT) model.allow_explicit(core, op_code);
        want_alt   = 1'b1;
        alt_status = op_op == TXOP_END ? TXST_ABORTED : TXST_OK;
        alt_depth  = op_op == TXOP_TEST ? 3'(model.current[core].abort_depth) : 3'd0;

        // The abort may land before, in or after the cycle of SUSPEND or
        // RESUME. A SUSPEND taken ahead of it suspends, so the abort sets the flag.
        if (op_op == TXOP_SUSPEND || op_op == TXOP_RESUME && was_suspended) begin
          want_status = TXST_OK;
          want_depth  = 3'(model.current[core].abort_depth);
          alt_status  = TXST_ABORTED;
          alt_depth   = 3'd0;
        end
        if (op_op == TXOP_SUSPEND && want_depth != 0) begin
          model.suspended[core] = 1'b1;
          model.suspend_cycle[core] = cycle;
          model.suspend_key[core] = skh_tx_model::context_key(vif.ctx);
        end
        if (was_suspended && op_op != TXOP_ABORT && op_op != TXOP_RESUME) begin
          want_status = TXST_SUSPENDED;
          want_depth  = 3'(model.current[core].abort_depth);
          alt_status  = op_op == TXOP_BEGIN ? TXST_OK : op_op == TXOP_END ? TXST_NOT_IN_TX :
              op_op == TXOP_SUSPEND ? TXST_NOT_IN_TX : TXST_OK;
          alt_depth   = 3'd0;
        end
      end
    end
    if (vif.txop_rsp_valid !== 1'b1) return;
    if (!op_waiting) begin
      fail($sformatf("core %0d: operation answer with no operation outstanding", core));
      return;
    end
    op_waiting = 1'b0;
    got_status = vif.txop_rsp_status;
    got_depth  = vif.txop_rsp_depth;
    ops_done++;

    // A BEGIN that needs the token is answered once it is granted
    if (op_op == TXOP_BEGIN && depth_before == 0) begin
      begin_wait = cycle - op_present_cycle;
      begin_answer_cycle = cycle;
      if (begin_wait > begin_wait_max) begin_wait_max = begin_wait;
    end
    if (debug)
      $display(
          "cycle %0d core %0d: %s answered %0d depth %0d",
          cycle,
          core,
          op_name(
              op_op
          ),
          got_status,
          got_depth
      );

    // An abort while END waited turns it into aborted. One that the core
    // had not yet seen when END was taken may have come first.
    if (op_op == TXOP_END && depth_before == 1 && !was_suspended && model.current[core] != null &&
        model.current[core].reason != ABR_NONE) begin
      want_status = TXST_ABORTED;
      want_depth  = 0;
      want_alt    = model.current[core].observed && last_abort_cycle <= op_accept_cycle + 2;
      alt_status  = TXST_NOT_IN_TX;
      alt_depth   = 0;
    end
    if (!(got_status == want_status && got_depth == want_depth) &&
        !(want_alt && got_status == alt_status && got_depth == alt_depth) &&
        !(want_nested_end && got_status == TXST_OK && got_depth == nested_end_depth)) begin
      fail($sformatf(
           "core %0d: %s answered status %0d depth %0d, expected %0d depth %0d%s",
           core,
           op_name(
               op_op
           ),
           got_status,
           got_depth,
           want_status,
           want_depth,
           want_alt ? $sformatf(
               " or %0d depth %0d", alt_status, alt_depth
           ) : ""
           ));
    end
    if (op_op == TXOP_END && depth_before == 1 && model.current[core] != null &&
        model.current[core].ending) begin
      if (got_status == TXST_OK && got_depth == 0) begin
        model.committed(core, cycle);
        commits++;
        if (aborted_answers != 0) begin
          fail($sformatf(
               "core %0d: transaction committed after %0d of its accesses were answered ABORTED",
               core,
               aborted_answers
               ));
        end
      end else begin
        model.end_aborted(core);
      end
    end
    op_done = 1'b1;
  endfunction

  static function string op_name(bit [TXOP_W-1:0] op);
    case (op)
      TXOP_BEGIN: return "BEGIN";
      TXOP_END: return "END";
      TXOP_ABORT: return "ABORT";
      TXOP_TEST: return "TEST";
      TXOP_SUSPEND: return "SUSPEND";
      TXOP_RESUME: return "RESUME";
      default: return $sformatf("op %0d", op);
    endcase
  endfunction

  function void sample_answers();
    for (int lane = 0; lane < 2; lane++) begin
      skh_tx_access access;
      int tag;
      if (vif.txa_rsp_valid[lane] !== 1'b1) continue;
      tag = int'(vif.txa_rsp_tag[lane]);
      if (!outstanding.exists(tag)) begin
        fail($sformatf(
             "core %0d lane %0d: access answer for tag %0d, which is not outstanding",
             core,
             lane,
             tag
             ));
        continue;
      end
      access = outstanding[tag];
      outstanding.delete(tag);
      if (access.lane != lane) begin
        fail($sformatf("core %0d: answer on lane %0d for %s", core, lane, access.describe()));
      end
      access.answered = 1'b1;
      access.answer_cycle = cycle;
      access.status = vif.txa_rsp_status[lane];
      access.rdata = vif.txa_rsp_rdata[lane];
      if (debug)
        $display(
            "cycle %0d core %0d: %s answered %0d data %h",
            cycle,
            core,
            access.describe(),
            access.status,
            access.rdata
        );
      check_answer(access);
    end
  endfunction

  function void check_answer(skh_tx_access access);
    bit aborted_before;
    aborted_before = aborted_serial == access.serial &&
        cycle > last_abort_cycle + longint'(late_abort_cycles);
    if (access.status == TXR_ABORTED) begin
      aborted_answers++;
      finish_access(access);
      return;
    end
    if (access.outside) begin
      fail($sformatf(
           "core %0d: %s outside a transaction answered %0d, not ABORTED",
           core,
           access.describe(),
           access.status
           ));
    end else if (aborted_before) begin
      fail($sformatf(
           "core %0d: %s answered %0d %0d cycles after its transaction aborted",
           core,
           access.describe(),
           access.status,
           cycle - last_abort_cycle
           ));
    end
    model.access_answered(core, access.pa, cycle);
    if (access.store) begin
      if (access.status != TXR_STORED) begin
        fail($sformatf(
             "core %0d: %s answered %0d, expected STORED", core, access.describe(), access.status));
      end
      finish_access(access);
      return;
    end
    case (access.status)
      TXR_DATA: begin
        access.value = access.rdata;
        if (access.read != null) begin
          access.read.value = access.rdata;
          access.read.has_value = 1'b1;
          for (int b = 0; b < 8; b++) begin
            if (access.read.mask[b] && access.read.own_mask[b] &&
                access.rdata[b*8+:8] != access.read.own_data[b*8+:8]) begin
              fail($sformatf(
                   "core %0d: %s forwarded %h, the transaction stored %h",
                   core,
                   access.describe(),
                   access.rdata,
                   access.read.own_data
                   ));
              break;
            end
          end
        end
        finish_access(access);
      end
      TXR_CACHE: begin
        if (access.must_forward) begin
          fail($sformatf(
               "core %0d: %s answered CACHE for a line the transaction wrote",
               core,
               access.describe()
               ));
        end
        cache_reads.push_back(access);
      end
      default: begin
        fail($sformatf("core %0d: %s answered %0d", core, access.describe(), access.status));
        finish_access(access);
      end
    endcase
  endfunction

  function void finish_access(skh_tx_access access);
    if (access.done) return;
    access.done = 1'b1;
    accesses_done++;
    pending_count--;
  endfunction

  function void sample_accepts();
    for (int lane = 0; lane < 2; lane++) begin
      skh_tx_access access;
      access = presenting[lane];
      if (access == null || vif.txa_req_ready[lane] !== 1'b1) continue;
      presenting[lane] = null;
      access.accepted = 1'b1;
      access.accept_cycle = cycle;
      access.serial = tx_serial;
      if (model.refuses(core, cycle)) begin
        model.refused(core, cycle);
        access.in_tx = 1'b0;
        access.outside = 1'b1;
        access.refused = 1'b1;
        outstanding[int'(access.tag)] = access;
        continue;
      end
      access.in_tx = model.alive(core);
      access.outside = !access.in_tx && !model.abort_pending(core);
      if (access.in_tx && !access.store && model.current[core].written(access.pa[47:6])) begin
        access.must_forward = 1'b1;
      end
      access.read = model.access(core, access.store, access.pa, access.size_log2, access.wdata,
                                 access.mask, cycle);
      outstanding[int'(access.tag)] = access;
    end
  endfunction

  function void check_bounds();
    foreach (outstanding[tag]) begin
      if (cycle - outstanding[tag].accept_cycle == longint'(answer_bound)) begin
        fail($sformatf(
             "core %0d: no answer after %0d cycles for %s",
             core,
             answer_bound,
             outstanding[tag].describe()
             ));
      end
    end
    if (op_waiting && cycle - op_accept_cycle == longint'(answer_bound)) begin
      fail($sformatf(
           "core %0d: %s not answered after %0d cycles", core, op_name(op_op), answer_bound));
    end
  endfunction

  function bit take_tag(skh_tx_access access);
    for (int i = 0; i < 16; i++) begin
      int tag;
      bit busy;
      tag  = (next_tag + i) % 16;
      busy = outstanding.exists(tag);
      for (int lane = 0; lane < 2; lane++) begin
        if (presenting[lane] != null && int'(presenting[lane].tag) == tag) busy = 1'b1;
      end
      if (busy) continue;
      access.tag = 4'(tag);
      next_tag   = (tag + 1) % 16;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Accesses to one line keep program order across the lanes, as the core's
  // own store-to-load ordering would. Two loads, or two stores to different
  // words, may still go together.
  static function bit ordered(skh_tx_access older, skh_tx_access younger);
    if (older.pa[47:6] != younger.pa[47:6]) return 1'b0;
    if (!older.store && !younger.store) return 1'b0;
    if (older.store && younger.store) return older.pa[5:3] == younger.pa[5:3];
    return 1'b1;
  endfunction

  function bit older_to_line(skh_tx_access access);
    int other;
    other = 1 - access.lane;
    if (presenting[other] != null) begin
      if (presenting[other].seq < access.seq && ordered(presenting[other], access)) return 1'b1;
    end
    for (int i = 0; i < lane_queue[other].size(); i++) begin
      if (lane_queue[other][i].seq < access.seq && ordered(lane_queue[other][i], access))
        return 1'b1;
    end

    // A load also waits for the answer of an older store to its line, and a
    // store for older loads of its line to have read the data cache
    foreach (in_flight[i]) begin
      if (in_flight[i].done || in_flight[i].seq >= access.seq ||
          in_flight[i].pa[47:6] != access.pa[47:6])
        continue;
      if (access.store ? !in_flight[i].store : in_flight[i].store && !in_flight[i].answered) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void present();
    if (pair_lanes) begin
      present_pair();
      drive();
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      skh_tx_access access;
      if (presenting[lane] != null || lane_queue[lane].size() == 0) continue;
      if (gap_percent > 0 && chance(gap_percent)) continue;
      access = lane_queue[lane][0];
      if (older_to_line(access)) continue;
      if (!take_tag(access)) continue;
      void'(lane_queue[lane].pop_front());
      presenting[lane] = access;
    end
    drive();
  endfunction

  function void present_pair();
    if (presenting[0] != null || presenting[1] != null) return;
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_queue[lane].size() == 0 || !take_tag(lane_queue[lane][0])) continue;
      presenting[lane] = lane_queue[lane].pop_front();
    end
  endfunction

  function void drive();
    vif.txop_valid <= op_presenting;
    op_driven = op_presenting;
    vif.txop_op   <= op_op;
    vif.txop_code <= op_code;
    for (int lane = 0; lane < 2; lane++) begin
      skh_tx_access access;
      access = presenting[lane];
      vif.txa_req_valid[lane] <= access != null;
      if (access != null) begin
        vif.txa_req_store[lane] <= access.store;
        vif.txa_req_addr[lane]  <= access.pa;
        vif.txa_req_size[lane]  <= 2'(access.size_log2);
        vif.txa_req_wdata[lane] <= access.wdata;
        vif.txa_req_mask[lane]  <= access.mask;
        vif.txa_req_tag[lane]   <= access.tag;
      end
    end
  endfunction

  // Transactional access, queued on a lane (-1 alternates). Store data is
  // given for the access's own bytes and placed in its byte lanes here.
  function skh_tx_access post(bit store, bit [47:0] pa, int size_log2, bit [63:0] value = '0,
                              int lane = -1, string label = "");
    skh_tx_access access;
    bit [7:0] mask;
    access = new();
    mask = skh_tx_model::size_mask(pa, size_log2);
    access.store = store;
    access.pa = pa;
    access.size_log2 = size_log2;
    access.mask = store ? mask : 8'h00;
    access.wdata = store ? value << (pa[2:0] * 8) : 64'h0;
    access.label = label;
    access.seq = next_seq++;
    if (lane < 0) begin
      lane = next_lane;
      next_lane = 1 - next_lane;
    end
    access.lane = lane;
    lane_queue[lane].push_back(access);
    while (in_flight.size() > 0 && in_flight[0].done) void'(in_flight.pop_front());
    in_flight.push_back(access);
    pending_count++;
    return access;
  endfunction

  task wait_accesses();
    longint unsigned start;
    start = cycle;
    while (pending_count > 0) begin
      @(posedge vif.clk);
      if (cycle - start > longint'(answer_bound)) begin
        fail($sformatf("core %0d: %0d accesses still pending", core, pending_count));
        return;
      end
    end
  endtask

  task access_wait(skh_tx_access access);
    while (!access.done) @(posedge vif.clk);
  endtask

  // Load value of an access in its own bytes, shifted down
  static function bit [63:0] loaded(skh_tx_access access);
    bit [63:0] mask;
    mask = access.size_log2 == 3 ? '1 : (64'd1 << (8 << access.size_log2)) - 1;
    return (access.value >> (access.pa[2:0] * 8)) & mask;
  endfunction

  // Waits for an abort the model predicts, so the next step starts from a known state
  task settle();
    longint unsigned start;
    start = cycle;
    while (model.abort_pending(
        core
    ) && !in_reset) begin
      @(posedge vif.clk);
      if (cycle - start > longint'(abort_wait)) begin
        fail($sformatf(
             "core %0d: predicted abort reason %0d never came", core, model.predicted_reason(core)
             ));
        return;
      end
    end
  endtask

  // With wait_abort clear the operation goes out at once, even while an
  // abort that the model predicts has not come yet
  task txop(bit [TXOP_W-1:0] op, bit [7:0] code, output bit [1:0] status, output bit [2:0] depth,
            input bit wait_abort = 1'b1);
    if (wait_abort) settle();
    if (wait_abort && (op == TXOP_END || op == TXOP_BEGIN)) begin
      wait_accesses();
      settle();
    end
    while (op_presenting || op_waiting) @(posedge vif.clk);
    if (debug) $display("cycle %0d core %0d: presenting %s", cycle, core, op_name(op));
    op_op = op;
    op_code = code;
    op_done = 1'b0;
    op_lost = 1'b0;
    op_presenting = 1'b1;
    op_present_cycle = cycle;
    if (op == TXOP_END) model.end_presented[core] = 1'b1;
    while (!op_done && !op_lost) @(posedge vif.clk);
    status = op_lost ? TXST_NOT_IN_TX : got_status;
    depth  = op_lost ? 3'd0 : got_depth;
    if (op_lost) return;

    // Every aborted transaction gives exactly one event. RESUME answered
    // aborted reports an abort whose event came while the transaction was
    // suspended, maybe before a transaction of the hypervisor.
    if (status == TXST_ABORTED && op != TXOP_RESUME || op == TXOP_ABORT && status == TXST_OK)
      settle_event();
    settle();
  endtask

  task settle_event();
    longint unsigned start;
    start = cycle;
    while (aborted_serial != tx_serial && !in_reset) begin
      @(posedge vif.clk);
      if (cycle - start > longint'(abort_wait)) begin
        fail($sformatf("core %0d: transaction ended aborted but no abort event came", core));
        return;
      end
    end
  endtask

  // Shorthands for directed tests
  task begin_tx();
    bit [1:0] status;
    bit [2:0] depth;
    txop(TXOP_BEGIN, 8'h00, status, depth);
  endtask

  task end_tx(output bit [1:0] status);
    bit [2:0] depth;
    txop(TXOP_END, 8'h00, status, depth);
  endtask

  task abort_tx(bit [7:0] code);
    bit [1:0] status;
    bit [2:0] depth;
    txop(TXOP_ABORT, code, status, depth);
  endtask

  task load(bit [47:0] pa, int size_log2, output bit [63:0] value);
    skh_tx_access access;
    settle();
    access = post(1'b0, pa, size_log2);
    access_wait(access);
    value = loaded(access);
    settle();
  endtask

  task store(bit [47:0] pa, int size_log2, bit [63:0] value);
    skh_tx_access access;
    settle();
    access = post(1'b1, pa, size_log2, value);
    access_wait(access);
    settle();
  endtask

  // Plain accesses through the data cache, checked against the model
  task plain_load(bit [47:0] pa, output bit [63:0] value);
    dcache.load_word(pa, value);
    model.plain_load(core, {pa[47:3], 3'b000}, 8'hff, value, "plain load");
  endtask

  task plain_store(bit [47:0] pa, bit [63:0] value);
    dcache.store_word({pa[47:3], 3'b000}, value, 8'hff);
  endtask

  function int pending();
    return pending_count + (op_presenting || op_waiting ? 1 : 0);
  endfunction

  function void report();
    string text;
    text = "";
    for (int r = 1; r < ABR_COUNT; r++) begin
      if (abort_by_reason[r] != 0) text = {text, $sformatf(" r%0d:%0d", r, abort_by_reason[r])};
    end
    $display(
        "tx core %0d: %0d operations, %0d accesses, %0d commits, %0d aborts%s, %0d lost at reset",
        core, ops_done, accesses_done, commits, abort_events, text, lost);
  endfunction
endclass

// Transactional writes for the PTE guard. A write that only sets A or D is a
// deferred update when a transaction looked up the page and its END was
// taken, and a WriteBack must come from that transaction's core. Each
// transaction credited here must commit in the end.
class skh_tx_pte_judge extends skh_pte_judge;
  skh_tx_model model;
  int cores;
  skh_tx_rec credited[$];
  bit [47:0] credited_pa[$];

  function new(skh_tx_model tx_model, int core_count);
    model = tx_model;
    cores = core_count;
  endfunction

  virtual function bit allowed(bit [2:0] op, int src, bit [47:0] pa, bit [63:0] old,
                               bit [63:0] value);
    // Committed transactions first, newest first, then those at END
    for (int c = 0; c < cores; c++) begin
      if (op == REQ_WRITE_BACK && c != src) continue;
      for (int i = model.committed_recs[c].size() - 1; i >= 0; i--) begin
        if (credit(model.committed_recs[c][i], pa, old, value)) return 1'b1;
      end
    end
    for (int c = 0; c < cores; c++) begin
      if (op == REQ_WRITE_BACK && c != src) continue;
      if (credit(model.current[c], pa, old, value)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A transaction's own data stores to a page-table line are credited the
  // same way, when every changed byte is one it stored with that value
  function bit credit(skh_tx_rec rec, bit [47:0] pa, bit [63:0] old, bit [63:0] value);
    bit ours;
    if (rec == null || !(rec.ending || rec.committed) || rec.observed && !rec.committed) begin
      return 1'b0;
    end
    ours = rec.ad_words.exists(pa[47:3]) && (old & ~value) == 0 &&
        (value & ~(old | 64'(PF_A) | (rec.ad_dirty.exists(pa[47:3]) ? 64'(PF_D) : 64'h0))) == 0;
    if (!ours && rec.written(pa[47:6])) begin
      ours = 1'b1;
      for (int b = 0; b < 8; b++) begin
        int index;
        index = int'(pa[5:3]) * 8 + b;
        if (value[b*8+:8] == old[b*8+:8]) continue;
        if (!rec.wmask[pa[47:6]][index] || rec.wdata[pa[47:6]][index*8+:8] != value[b*8+:8]) begin
          ours = 1'b0;
        end
      end
    end
    if (!ours) return 1'b0;
    credited.push_back(rec);
    credited_pa.push_back(pa);
    return 1'b1;
  endfunction

  function void check_committed();
    foreach (credited[i]) begin
      if (!credited[i].committed) begin
        fail($sformatf(
             "PTE %h holds an update of core %0d transaction %0d, which did not commit",
             credited_pa[i],
             credited[i].core,
             credited[i].serial
             ));
      end
    end
  endfunction
endclass
