// Unit test of skh_adupd against a model of the deferred logs and the home
`ifndef TB_CORES
`define TB_CORES 8
`endif
`ifndef TB_WALKERS
`define TB_WALKERS 6
`endif

module tb_adupd;

  `include "skh_defs.vh"

  localparam CORES = `TB_CORES;
  localparam WALKERS = `TB_WALKERS;
  localparam WATCHDOG = 400000;
  localparam ADDRS = 12;
  localparam [PTE_VALUE_W-1:0] BIT_A = PTE_VALUE_W'(1) << PTE_A;
  localparam [PTE_VALUE_W-1:0] BIT_D = PTE_VALUE_W'(1) << PTE_D;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Walker pool
  logic wk_req_valid;
  logic wk_req_ready;
  logic wk_req_log;
  logic [WK_W-1:0] wk_req_walker;
  logic [CORE_W-1:0] wk_req_core;
  logic [PA_W-1:0] wk_req_addr;
  logic [PTE_VALUE_W-1:0] wk_req_old;
  logic [PTE_VALUE_W-1:0] wk_req_new;
  logic wk_rsp_valid;
  logic [WK_W-1:0] wk_rsp_walker;
  logic [ADS_W-1:0] wk_rsp_status;
  logic [WALKERS-1:0] wk_drop;
  logic [WALKERS-1:0] wk_start;

  // Memory port
  logic mp_req_valid;
  logic mp_req_ready;
  logic [PA_W-1:0] mp_req_addr;
  logic [CORE_W-1:0] mp_req_core;
  logic [PORT_ID_W-1:0] mp_req_id;
  logic [PTE_VALUE_W-1:0] mp_req_cmp;
  logic [PTE_VALUE_W-1:0] mp_req_new;
  logic mp_rsp_valid;
  logic [PORT_ID_W-1:0] mp_rsp_id;
  logic [PTE_VALUE_W-1:0] mp_rsp_old;
  logic mp_rsp_err;

  // Controllers and sets
  logic [CORES-1:0] tx_active;
  logic [CORES-1:0] tx_apply;
  logic [CORES-1:0] tx_applied;
  logic [CORES-1:0] tx_abort;
  logic [CORES-1:0] tx_abort_req;
  logic [CORES*ABR_W-1:0] tx_abort_reason;
  logic [CORES-1:0] ts_valid;
  logic [CORES-1:0] ts_ready;
  logic [CORES*PA_W-1:0] ts_addr;
  logic [CORES*PTE_VALUE_W-1:0] ts_cmp;
  logic [CORES*PTE_VALUE_W-1:0] ts_new;

  // ReadUniques and WriteBacks of the sets
  logic [CORES-1:0] set_req_valid;
  logic [CORES-1:0] set_req_ready;
  logic [CORES*REQOP_W-1:0] set_req_op;
  logic [CORES-1:0] set_rsp_valid;
  logic [CORES*RSPOP_W-1:0] set_rsp_op;
  logic [CORES-1:0] set_req_hold;

  skh_adupd #(
      .CORES  (CORES),
      .WALKERS(WALKERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wk_req_valid_i(wk_req_valid),
      .wk_req_ready_o(wk_req_ready),
      .wk_req_log_i(wk_req_log),
      .wk_req_walker_i(wk_req_walker),
      .wk_req_core_i(wk_req_core),
      .wk_req_addr_i(wk_req_addr),
      .wk_req_old_i(wk_req_old),
      .wk_req_new_i(wk_req_new),
      .wk_rsp_valid_o(wk_rsp_valid),
      .wk_rsp_walker_o(wk_rsp_walker),
      .wk_rsp_status_o(wk_rsp_status),
      .wk_drop_i(wk_drop),
      .wk_start_i(wk_start),
      .mp_req_valid_o(mp_req_valid),
      .mp_req_ready_i(mp_req_ready),
      .mp_req_addr_o(mp_req_addr),
      .mp_req_core_o(mp_req_core),
      .mp_req_id_o(mp_req_id),
      .mp_req_cmp_o(mp_req_cmp),
      .mp_req_new_o(mp_req_new),
      .mp_rsp_valid_i(mp_rsp_valid),
      .mp_rsp_id_i(mp_rsp_id),
      .mp_rsp_old_i(mp_rsp_old),
      .mp_rsp_err_i(mp_rsp_err),
      .tx_active_i(tx_active),
      .tx_apply_i(tx_apply),
      .tx_applied_o(tx_applied),
      .tx_abort_i(tx_abort),
      .tx_abort_req_o(tx_abort_req),
      .tx_abort_reason_o(tx_abort_reason),
      .ts_valid_o(ts_valid),
      .ts_ready_i(ts_ready),
      .ts_addr_o(ts_addr),
      .ts_cmp_o(ts_cmp),
      .ts_new_o(ts_new),
      .set_req_valid_i(set_req_valid),
      .set_req_ready_i(set_req_ready),
      .set_req_op_i(set_req_op),
      .set_rsp_valid_i(set_rsp_valid),
      .set_rsp_op_i(set_rsp_op),
      .set_req_hold_o(set_req_hold)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Knobs of the random phase
  int mp_ready_rate = 70;
  int ts_ready_rate = 70;
  int mp_err_rate = 5;
  int stale_rate = 20;
  int log_rate = 50;
  int other_old_rate = 5;
  int set_rate = 0;
  int restart_rate = 20;
  logic controllers_on = 1'b0;
  logic walkers_on = 1'b0;

  // Counters for the report
  int n_cas[ADS_W**2];
  int n_log[ADS_W**2];
  int n_transfers = 0;
  int n_applied = 0;
  int n_merges = 0;
  int n_cap = 0;
  int n_conflict = 0;
  int n_late = 0;
  int n_cas_held = 0;
  int n_doomed = 0;
  int n_ru = 0;
  int n_ru_held = 0;
  int n_drops = 0;
  int n_kept = 0;

  // PTE addresses: three in each of four lines, so updates merge, fill a log
  // and meet compare-and-sets of the same line
  function automatic logic [PA_W-1:0] pte_addr(int index);
    int offset;
    offset = (index / 3) * 64 + (index % 3) * 8;
    return PA_W'(48'h0000_8000_0000) + PA_W'(offset);
  endfunction

  // Home memory
  logic [PTE_VALUE_W-1:0] mem[logic [PA_W-1:0]];

  function automatic logic [PTE_VALUE_W-1:0] mem_read(logic [PA_W-1:0] addr);
    if (!mem.exists(addr)) mem[addr] = PTE_VALUE_W'({addr, 3'h0}) | PTE_VALUE_W'(3);
    return mem[addr];
  endfunction

  // Walker requests and their expected answers
  typedef struct {
    logic busy;
    logic log;
    logic [CORE_W-1:0] core;
    logic [PA_W-1:0] addr;
    logic [PTE_VALUE_W-1:0] old;
    logic [PTE_VALUE_W-1:0] want;
    logic sent;
    logic answered_home;
    logic doomed;
    logic [ADS_W-1:0] expect_status;
  } walker_t;
  walker_t walker[WALKERS];
  logic [ADS_W-1:0] answer[WALKERS];
  logic answer_seen[WALKERS];

  // Model of the deferred logs, by place. A new entry takes the lowest free
  // place and entries are handed over from the lowest place up.
  typedef struct {
    logic valid;
    logic [PA_W-1:0] addr;
    logic [PTE_VALUE_W-1:0] old;
    logic [PTE_VALUE_W-1:0] want;
    logic sent;
    logic own;
    int owner;
  } entry_t;
  typedef enum {
    PH_LOG,
    PH_APPLY,
    PH_DONE
  } phase_t;
  entry_t m_log[CORES][ADLOG_ENTRIES];
  phase_t m_phase[CORES];
  logic m_dead[CORES];

  // Handover records of the set side
  entry_t handed[CORES][$];

  // Samples of the previous cycle
  logic [CORES-1:0] p_active;
  logic [CORES-1:0] p_apply;
  logic [CORES-1:0] p_abort;
  logic [CORES-1:0] p_ts_valid;
  logic [CORES-1:0] p_ts_ready;
  logic [CORES-1:0] p_applied;
  logic [CORES*PA_W-1:0] p_ts_addr;
  logic [CORES*PTE_VALUE_W-1:0] p_ts_cmp;
  logic [CORES*PTE_VALUE_W-1:0] p_ts_new;
  logic [WALKERS-1:0] p_drop;
  logic [WALKERS-1:0] p_start;

  // Restart and new-walk pulses act in the cycle after they are shown
  logic [WALKERS-1:0] pp_drop;
  logic [WALKERS-1:0] pp_start;

  function automatic void log_clear(int c);
    for (int e = 0; e < ADLOG_ENTRIES; e++) m_log[c][e].valid = 1'b0;
  endfunction

  function automatic int log_count(int c);
    log_count = 0;
    for (int e = 0; e < ADLOG_ENTRIES; e++) if (m_log[c][e].valid) log_count++;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < CORES; c++) begin
      log_clear(c);
      m_phase[c] = PH_LOG;
      m_dead[c]  = 1'b0;
      handed[c].delete();
    end
  endfunction

  // One cycle of the model, run at the edge that ends it. The answer register
  // and the abort requests seen now come from the request handled in that
  // cycle.
  function automatic void model_cycle();
    int log_walker;
    log_walker = -1;
    if (wk_rsp_valid) begin
      int w;
      w = int'(wk_rsp_walker);
      if (w >= WALKERS || !walker[w].busy) begin
        fail($sformatf("answer to walker %0d, which has no request", w));
      end else if (walker[w].log) begin
        log_walker = w;
      end
    end

    for (int c = 0; c < CORES; c++) begin
      logic ending;
      logic expect_abort;
      logic [ABR_W-1:0] expect_reason;
      logic [ADS_W-1:0] status;
      int written;
      int merged;
      ending = !p_active[c] || p_abort[c];
      expect_abort = 1'b0;
      expect_reason = ABR_NONE;

      // Entries of restarted walks go first, in the logging phase only
      if (m_phase[c] == PH_LOG) begin
        for (int e = 0; e < ADLOG_ENTRIES; e++) begin
          if (m_log[c][e].valid && m_log[c][e].own && pp_drop[m_log[c][e].owner]) begin
            m_log[c][e].valid = 1'b0;
            n_drops++;
          end else if (m_log[c][e].valid && pp_drop[m_log[c][e].owner]) begin
            n_kept++;
          end
        end
      end

      // Request handled in the cycle
      written = -1;
      merged  = -1;
      if (log_walker >= 0 && walker[log_walker].core == CORE_W'(c)) begin
        int   hit;
        int   free;
        logic open;
        hit  = -1;
        free = -1;
        open = p_active[c] && !p_abort[c] && !m_dead[c] && m_phase[c] == PH_LOG;
        for (int e = ADLOG_ENTRIES - 1; e >= 0; e--) begin
          if (m_log[c][e].valid && m_log[c][e].addr == walker[log_walker].addr) hit = e;
          if (!m_log[c][e].valid) free = e;
        end
        status = ADS_ABORTED;
        if (walker[log_walker].doomed) begin
          n_doomed++;
        end else if (!open) begin
          expect_abort  = p_active[c] && !p_abort[c] && !m_dead[c];
          expect_reason = ABR_AD_CONFLICT;
          if (expect_abort) n_late++;
        end else if (hit >= 0 && m_log[c][hit].old == walker[log_walker].old) begin
          status = ADS_OK;
          m_log[c][hit].want = m_log[c][hit].want | walker[log_walker].want;
          merged = hit;
          n_merges++;
        end else if (hit >= 0) begin
          expect_abort  = 1'b1;
          expect_reason = ABR_AD_CONFLICT;
          n_conflict++;
        end else if (free < 0) begin
          expect_abort  = 1'b1;
          expect_reason = ABR_ADLOG_CAP;
          n_cap++;
        end else begin
          status = ADS_OK;
          m_log[c][free] = '{
              valid: 1'b1,
              addr: walker[log_walker].addr,
              old: walker[log_walker].old,
              want: walker[log_walker].want,
              sent: 1'b0,
              own: 1'b1,
              owner: log_walker
          };
          written = free;
        end
        walker[log_walker].expect_status = status;
      end

      // Ownership: shared by a merge from another walker, given up when the
      // owner starts a new walk
      for (int e = 0; e < ADLOG_ENTRIES; e++) begin
        if (e == written) begin
        end else if (e == merged && m_log[c][e].owner != log_walker) begin
          m_log[c][e].own = 1'b0;
        end else if (pp_start[m_log[c][e].owner]) begin
          m_log[c][e].own = 1'b0;
        end
      end

      if (tx_abort_req[c] !== expect_abort) begin
        fail($sformatf(
             "core %0d: abort request %b, model expects %b", c, tx_abort_req[c], expect_abort));
      end else if (expect_abort && tx_abort_reason[c*ABR_W+:ABR_W] !== expect_reason) begin
        fail($sformatf(
             "core %0d: abort reason %0d, model expects %0d",
             c,
             tx_abort_reason[c*ABR_W+:ABR_W],
             expect_reason
             ));
      end

      // Handover, lowest place first
      if (p_ts_valid[c]) begin
        int next;
        next = -1;
        for (int index = 0; index < ADLOG_ENTRIES; index++)
        if (next < 0 && m_log[c][index].valid && !m_log[c][index].sent) next = index;
        if (m_phase[c] != PH_APPLY || next < 0) begin
          fail($sformatf("core %0d: entry offered with none to hand over", c));
        end else if (p_ts_addr[c*PA_W+:PA_W] !== m_log[c][next].addr
                     || p_ts_cmp[c*PTE_VALUE_W+:PTE_VALUE_W] !== m_log[c][next].old
                     || p_ts_new[c*PTE_VALUE_W+:PTE_VALUE_W] !== m_log[c][next].want) begin
          fail($sformatf(
               "core %0d: entry %h %h %h offered, model expects %h %h %h",
               c,
               p_ts_addr[c*PA_W+:PA_W],
               p_ts_cmp[c*PTE_VALUE_W+:PTE_VALUE_W],
               p_ts_new[c*PTE_VALUE_W+:PTE_VALUE_W],
               m_log[c][next].addr,
               m_log[c][next].old,
               m_log[c][next].want
               ));
        end else if (p_ts_ready[c]) begin
          m_log[c][next].sent = 1'b1;
          handed[c].push_back(m_log[c][next]);
          n_transfers++;
        end
      end

      // Applied in the cycle after the last transfer, or after the apply
      begin
        logic all_sent;
        logic expect_applied;
        all_sent = 1'b1;
        for (int index = 0; index < ADLOG_ENTRIES; index++)
        if (m_log[c][index].valid && !m_log[c][index].sent) all_sent = 1'b0;
        if (p_ts_valid[c] && p_ts_ready[c]) all_sent = 1'b0;
        expect_applied = m_phase[c] == PH_APPLY && all_sent && !ending;
        if (p_applied[c] !== expect_applied) begin
          fail($sformatf("core %0d: applied %b, model expects %b", c, p_applied[c], expect_applied
               ));
        end
        if (expect_applied) n_applied++;
      end

      // Phase and clears at the end of the cycle
      if (ending) begin
        log_clear(c);
        m_phase[c] = PH_LOG;
        m_dead[c]  = 1'b0;
      end else begin
        if (expect_abort) m_dead[c] = 1'b1;
        if (p_apply[c] && m_phase[c] == PH_LOG) m_phase[c] = PH_APPLY;
        else if (p_applied[c]) m_phase[c] = PH_DONE;
      end
    end

    // Answers
    if (wk_rsp_valid && int'(wk_rsp_walker) < WALKERS && walker[wk_rsp_walker].busy) begin
      int w;
      w = int'(wk_rsp_walker);
      if (!walker[w].log && !walker[w].answered_home) begin
        fail($sformatf("walker %0d answered before the home answered its CAS", w));
      end else if (wk_rsp_status !== walker[w].expect_status) begin
        fail($sformatf(
             "walker %0d (%s, core %0d, %h): status %0d, model expects %0d",
             w,
             walker[w].log ? "log" : "CAS",
             walker[w].core,
             walker[w].addr,
             wk_rsp_status,
             walker[w].expect_status
             ));
      end
      if (walker[w].log) n_log[wk_rsp_status]++;
      else n_cas[wk_rsp_status]++;
      answer[w] = wk_rsp_status;
      answer_seen[w] = 1'b1;
      walker[w].busy = 1'b0;
    end
  endfunction

  // Home: CAS requests wait a random time and are answered one a cycle.
  // While home_hold is set nothing is answered. With home_armed set, the hold
  // ends in the cycle after the next log request is taken, so that request
  // waits at the head of the queue while the held answers come back to back.
  logic home_hold = 1'b0;
  logic home_armed = 1'b0;
  typedef struct {
    int walker;
    logic [PA_W-1:0] addr;
    logic [PTE_VALUE_W-1:0] cmp;
    logic [PTE_VALUE_W-1:0] want;
    int due;
  } home_t;
  home_t home_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WALKERS; w++) walker[w].busy = 1'b0;
      model_reset();
    end else begin
      model_cycle();

      // A log request shown or queued in a cycle with its core aborting or
      // outside a transaction belongs to a finished transaction
      for (int w = 0; w < WALKERS; w++) begin
        if (walker[w].busy && walker[w].log
            && (tx_abort[walker[w].core] || !tx_active[walker[w].core])) begin
          walker[w].doomed = 1'b1;
        end
      end

      // CAS as sent
      if (mp_req_valid && mp_req_ready) begin
        int w;
        w = int'(mp_req_id);
        if (w >= WALKERS || !walker[w].busy || walker[w].log || walker[w].sent) begin
          fail($sformatf("CAS with id %0d, which has no compare-and-set waiting", mp_req_id));
        end else if (mp_req_addr !== walker[w].addr || mp_req_core !== walker[w].core
                     || mp_req_cmp !== walker[w].old || mp_req_new !== walker[w].want) begin
          fail($sformatf("CAS of walker %0d sent with the wrong fields", w));
        end else begin
          walker[w].sent = 1'b1;
        end
      end
    end

    p_active   <= tx_active;
    p_apply    <= tx_apply;
    p_abort    <= tx_abort;
    p_ts_valid <= ts_valid;
    p_ts_ready <= ts_ready;
    p_applied  <= tx_applied;
    p_ts_addr  <= ts_addr;
    p_ts_cmp   <= ts_cmp;
    p_ts_new   <= ts_new;
    p_drop     <= wk_drop;
    p_start    <= wk_start;
    pp_drop    <= p_drop;
    pp_start   <= p_start;
  end

  // Home answers and port readiness, driven after the edge
  always @(posedge clk) begin
    logic  taken;
    logic  log_taken;
    home_t sent;
    taken = mp_req_valid && mp_req_ready;
    log_taken = wk_req_valid && wk_req_ready && wk_req_log;
    sent = '{
        walker: int'(mp_req_id),
        addr: mp_req_addr,
        cmp: mp_req_cmp,
        want: mp_req_new,
        due: 0
    };
    #1;
    if (!rst_n) begin
      home_q.delete();
    end else if (taken) begin
      sent.due = cycle + $urandom_range(30, 1);
      home_q.push_back(sent);
    end
    mp_rsp_valid = 1'b0;
    mp_rsp_id = '0;
    mp_rsp_old = '0;
    mp_rsp_err = 1'b0;
    mp_req_ready = rst_n && ($urandom_range(99) < mp_ready_rate);
    for (int c = 0; c < CORES; c++) ts_ready[c] = $urandom_range(99) < ts_ready_rate;
    if (home_armed && log_taken) begin
      home_armed = 1'b0;
      home_hold  = 1'b0;
    end
    if (rst_n && !home_hold) begin
      foreach (home_q[index]) begin
        if (home_q[index].due <= cycle) begin
          logic [PTE_VALUE_W-1:0] old;
          int w;
          w = home_q[index].walker;
          old = mem_read(home_q[index].addr);
          mp_rsp_valid = 1'b1;
          mp_rsp_id = PORT_ID_W'(w);
          mp_rsp_old = old;
          mp_rsp_err = $urandom_range(99) < mp_err_rate;
          if (mp_rsp_err) begin
            walker[w].expect_status = ADS_ERROR;
          end else if (old == home_q[index].cmp) begin
            walker[w].expect_status = ADS_OK;
            mem[home_q[index].addr] = home_q[index].want;
          end else begin
            walker[w].expect_status = ADS_CHANGED;
          end
          walker[w].answered_home = 1'b1;
          home_q.delete(index);
          break;
        end
      end
    end
  end

  // Set requests: ReadUniques, answered by two data beats, and WriteBacks.
  // The port takes a request only when skh_adupd does not hold it.
  typedef struct {
    int core;
    int due;
  } beat_t;
  beat_t beats_q[$];
  logic [CORES-1:0] set_stuck = '0;
  logic [CORES-1:0] set_stuck_q = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        if (set_req_hold[c] && set_req_valid[c]) n_ru_held++;
        if (set_req_valid[c] && set_req_ready[c]
            && set_req_op[c*REQOP_W+:REQOP_W] == REQ_READ_UNIQUE) begin
          n_ru++;
        end
      end
    end
  end

  always @(posedge clk) begin
    logic [CORES-1:0] taken;
    taken = set_req_valid & set_req_ready;
    #1;
    set_rsp_valid = '0;
    set_rsp_op = '0;
    set_req_ready = '0;
    if (!rst_n) begin
      set_req_valid = '0;
      set_req_op = '0;
      beats_q.delete();
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (taken[c] && set_req_op[c*REQOP_W+:REQOP_W] == REQ_READ_UNIQUE) begin
          beats_q.push_back('{core: c, due: cycle + $urandom_range(40, 2)});
          beats_q.push_back('{core: c, due: cycle + $urandom_range(60, 3)});
        end
      end
      set_req_valid = set_req_valid & ~taken;

      // One beat a core a cycle
      for (int c = 0; c < CORES; c++) begin
        for (int index = 0; index < beats_q.size(); index++) begin
          if (beats_q[index].core == c && beats_q[index].due <= cycle) begin
            set_rsp_valid[c] = 1'b1;
            set_rsp_op[c*RSPOP_W+:RSPOP_W] = RSP_DATA;
            beats_q.delete(index);
            break;
          end
        end
        if (!set_rsp_valid[c] && $urandom_range(9) == 0) begin
          set_rsp_valid[c] = 1'b1;
          set_rsp_op[c*RSPOP_W+:RSPOP_W] = RSP_WB_DONE;
        end
      end

      // Requests held until taken. A stuck set shows a ReadUnique that the
      // port never takes.
      for (int c = 0; c < CORES; c++) begin
        if (set_stuck[c]) begin
          set_req_valid[c] = 1'b1;
          set_req_op[c*REQOP_W+:REQOP_W] = REQ_READ_UNIQUE;
        end else if (set_stuck_q[c]) begin
          set_req_valid[c] = 1'b0;
        end else if (!set_req_valid[c] && $urandom_range(999) < set_rate) begin
          set_req_valid[c] = 1'b1;
          set_req_op[c*REQOP_W+:REQOP_W] = ($urandom_range(3) == 0) ? REQ_WRITE_BACK :
              REQ_READ_UNIQUE;
        end
      end
    end
    set_stuck_q = set_stuck;
    #1;
    for (int c = 0; c < CORES; c++) begin
      set_req_ready[c] = set_req_valid[c] && !set_req_hold[c] && !set_stuck[c] &&
          ($urandom_range(1) == 1);
    end
  end

  // Walker requests, one at a time on the shared port
  semaphore port = new(1);

  task automatic send(int w, logic log, int core, logic [PA_W-1:0] addr,
                      logic [PTE_VALUE_W-1:0] old, logic [PTE_VALUE_W-1:0] want);
    port.get(1);

    // Drive away from the clock edge, whenever the port was won
    #1;
    walker[w] = '{
        busy: 1'b1,
        log: log,
        core: CORE_W'(core),
        addr: addr,
        old: old,
        want: want,
        sent: 1'b0,
        answered_home: 1'b0,
        doomed: 1'b0,
        expect_status: ADS_OK
    };
    answer_seen[w] = 1'b0;
    wk_req_valid = 1'b1;
    wk_req_log = log;
    wk_req_walker = WK_W'(w);
    wk_req_core = CORE_W'(core);
    wk_req_addr = addr;
    wk_req_old = old;
    wk_req_new = want;
    do @(posedge clk); while (!(wk_req_valid && wk_req_ready));
    #1;
    wk_req_valid = 1'b0;
    wk_req_log   = $urandom_range(1) == 1;
    wk_req_addr  = PA_W'({$urandom(), $urandom()});
    port.put(1);
  endtask

  task automatic wait_answer(int w, int limit, output logic [ADS_W-1:0] status);
    int waited;
    waited = 0;
    while (!answer_seen[w] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    #1;
    if (!answer_seen[w]) fail($sformatf("walker %0d not answered in %0d cycles", w, limit));
    status = answer[w];
  endtask

  task automatic request(int w, logic log, int core, logic [PA_W-1:0] addr,
                         logic [PTE_VALUE_W-1:0] old, logic [PTE_VALUE_W-1:0] want,
                         output logic [ADS_W-1:0] status);
    send(w, log, core, addr, old, want);
    wait_answer(w, 1000, status);
  endtask

  // Controller of one core: the active flag, END's apply pulse and aborts.
  // A request of the log aborts the transaction in the next cycle, as the
  // transaction controller does.
  typedef enum {
    TX_IDLE,
    TX_RUN,
    TX_APPLY,
    TX_OWN
  } tx_state_t;
  tx_state_t tx_state[CORES];
  logic [CORES-1:0] abort_now;
  int tx_aborts[CORES];
  int tx_commits[CORES];

  always @(posedge clk) begin
    logic [CORES-1:0] asked;
    asked = tx_abort_req;
    #1;
    tx_apply = '0;
    tx_abort = '0;
    if (!rst_n) begin
      tx_active = '0;
      abort_now = '0;
      for (int c = 0; c < CORES; c++) tx_state[c] = TX_IDLE;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if ((asked[c] || abort_now[c]) && tx_state[c] != TX_IDLE) begin
          tx_abort[c]  = 1'b1;
          tx_active[c] = 1'b0;
          tx_state[c]  = TX_IDLE;
          tx_aborts[c]++;
        end else if (tx_state[c] == TX_APPLY && p_applied[c]) begin
          tx_state[c] = TX_OWN;
        end
        abort_now[c] = 1'b0;
      end
    end
  end

  task automatic tx_begin(int c);
    @(posedge clk);
    #2;
    tx_active[c] = 1'b1;
    tx_state[c]  = TX_RUN;
  endtask

  task automatic tx_end(int c);
    @(posedge clk);
    #2;
    if (tx_state[c] != TX_RUN) return;
    tx_apply[c] = 1'b1;
    tx_state[c] = TX_APPLY;
  endtask

  task automatic tx_explicit_abort(int c);
    @(posedge clk);
    #2;
    if (tx_state[c] != TX_IDLE) abort_now[c] = 1'b1;
  endtask

  task automatic tx_commit(int c);
    @(posedge clk);
    #2;
    if (tx_state[c] != TX_OWN) return;
    tx_active[c] = 1'b0;
    tx_state[c]  = TX_IDLE;
    tx_commits[c]++;
  endtask

  task automatic wait_applied(int c, int limit);
    int waited;
    waited = 0;
    while (tx_state[c] == TX_APPLY && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    #3;
  endtask

  task automatic expect_status(string what, logic [ADS_W-1:0] seen, logic [ADS_W-1:0] want);
    if (seen !== want) fail($sformatf("%s: status %0d, expected %0d", what, seen, want));
  endtask

  // Directed cases
  task automatic directed();
    logic [ADS_W-1:0] status;
    logic [PA_W-1:0] a0;
    logic [PTE_VALUE_W-1:0] v0;
    int c;
    c = CORES - 1;
    mp_err_rate = 0;
    ts_ready_rate = 100;

    // Compare-and-set: success, changed PTE, error flag
    a0 = pte_addr(0);
    v0 = mem_read(a0);
    request(0, 1'b0, 0, a0, v0, v0 | BIT_A, status);
    expect_status("CAS on an unchanged PTE", status, ADS_OK);
    if (mem[a0] !== (v0 | BIT_A)) fail("CAS did not write the PTE");
    request(0, 1'b0, 0, a0, v0, v0 | BIT_A | BIT_D, status);
    expect_status("CAS on a changed PTE", status, ADS_CHANGED);
    mp_err_rate = 100;
    request(1, 1'b0, 1, a0, mem_read(a0), mem_read(a0) | BIT_D, status);
    expect_status("CAS answered with the error flag", status, ADS_ERROR);
    mp_err_rate = 0;

    // Log outside a transaction
    request(0, 1'b1, c, pte_addr(1), mem_read(pte_addr(1)), mem_read(pte_addr(1)) | BIT_A, status);
    expect_status("update with no transaction", status, ADS_ABORTED);

    // Merge of two updates of one PTE, handed over once with both bits
    tx_begin(c);
    v0 = mem_read(pte_addr(1));
    request(0, 1'b1, c, pte_addr(1), v0, v0 | BIT_A, status);
    expect_status("first update", status, ADS_OK);
    request(1, 1'b1, c, pte_addr(2), mem_read(pte_addr(2)), mem_read(pte_addr(2)) | BIT_A, status);
    expect_status("second PTE", status, ADS_OK);
    request(0, 1'b1, c, pte_addr(1), v0, v0 | BIT_D, status);
    expect_status("merged update", status, ADS_OK);
    tx_end(c);
    wait_applied(c, 50);
    if (handed[c].size() != 2) begin
      fail($sformatf("%0d entries handed over, expected 2", handed[c].size()));
    end else begin
      if (handed[c][0].addr !== pte_addr(1) || handed[c][0].want !== (v0 | BIT_A | BIT_D)) begin
        fail("merged entry not handed over first with both bits");
      end
      if (handed[c][1].addr !== pte_addr(2)) fail("second entry not handed over second");
    end

    // Update after the handover aborts
    request(0, 1'b1, c, pte_addr(3), mem_read(pte_addr(3)), mem_read(pte_addr(3)) | BIT_A, status);
    expect_status("update after the handover", status, ADS_ABORTED);
    repeat (3) @(posedge clk);
    if (tx_state[c] != TX_IDLE) fail("late update did not abort the transaction");

    // Different value read aborts with the A/D-conflict reason
    handed[c].delete();
    tx_begin(c);
    request(0, 1'b1, c, pte_addr(4), v0, v0 | BIT_A, status);
    request(0, 1'b1, c, pte_addr(4), v0 ^ BIT_D, v0 | BIT_A, status);
    expect_status("update with another value read", status, ADS_ABORTED);
    repeat (3) @(posedge clk);
    if (tx_state[c] != TX_IDLE) fail("conflicting update did not abort the transaction");

    // Ninth PTE aborts with the capacity reason, and the abort empties the log
    tx_begin(c);
    for (int index = 0; index < ADLOG_ENTRIES; index++) begin
      request(index % WALKERS, 1'b1, c, pte_addr(index), mem_read(pte_addr(index)), mem_read(
              pte_addr(index)) | BIT_A, status);
      expect_status("update within capacity", status, ADS_OK);
    end
    request(0, 1'b1, c, pte_addr(ADLOG_ENTRIES), mem_read(pte_addr(ADLOG_ENTRIES)), mem_read(
            pte_addr(ADLOG_ENTRIES)) | BIT_A, status);
    expect_status("ninth update", status, ADS_ABORTED);
    repeat (3) @(posedge clk);
    if (tx_state[c] != TX_IDLE) fail("ninth update did not abort the transaction");
    tx_begin(c);
    handed[c].delete();
    tx_end(c);
    wait_applied(c, 50);
    if (handed[c].size() != 0) fail("entries of an aborted transaction handed over");
    tx_commit(c);

    // Explicit abort empties the log
    tx_begin(c);
    request(0, 1'b1, c, pte_addr(5), mem_read(pte_addr(5)), mem_read(pte_addr(5)) | BIT_A, status);
    tx_explicit_abort(c);
    repeat (2) @(posedge clk);
    tx_begin(c);
    tx_end(c);
    wait_applied(c, 50);
    if (handed[c].size() != 0) fail("entry of an aborted transaction handed over");
    tx_commit(c);

    // A CAS of the core to a line of its log waits until the transaction ends
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A, status);
    tx_end(c);
    wait_applied(c, 50);
    send(1, 1'b0, c, pte_addr(7), mem_read(pte_addr(7)), mem_read(pte_addr(7)) | BIT_A);
    repeat (40) @(posedge clk);
    #1;
    if (walker[1].sent) fail("CAS to a handed-over line sent before the transaction ended");
    else n_cas_held++;
    tx_commit(c);
    wait_answer(1, 200, status);
    expect_status("held CAS", status, ADS_OK);

    mp_err_rate   = 5;
    ts_ready_rate = 70;
  endtask

  // Queue stall for the abort cases. Walkers 0 to count-1 leave
  // compare-and-sets of core 0 at the home, whose answers then keep the next
  // log request at the head of the queue for count cycles.
  task automatic stall_head(int count);
    logic [ADS_W-1:0] status;
    home_hold = 1'b1;
    for (int w = 0; w < count; w++) begin
      send(w, 1'b0, 0, pte_addr(20 + w), mem_read(pte_addr(20 + w)), mem_read(pte_addr(20 + w)
           ) | BIT_A);
    end
    for (int w = 0; w < count; w++) begin
      while (!walker[w].sent) @(posedge clk);
    end
    repeat (31) @(posedge clk);
    #1;
    home_armed = 1'b1;
  endtask

  task automatic end_stall(int count);
    logic [ADS_W-1:0] status;
    for (int w = 0; w < count; w++) begin
      wait_answer(w, 200, status);
      expect_status("CAS of the queue stall", status, ADS_OK);
    end
    if (home_armed || home_hold) fail("queue stall never released");
    home_armed = 1'b0;
    home_hold  = 1'b0;
  endtask

  task automatic expect_empty_handover(int c, string what);
    handed[c].delete();
    tx_end(c);
    wait_applied(c, 50);
    if (handed[c].size() != 0)
      fail($sformatf("%s: %0d entries handed over", what, handed[c].size()));
    tx_commit(c);
  endtask

  // Log requests that wait across an abort of their core. The cycle counts
  // in the comments are from the cycle t in which the first log request is
  // taken.
  task automatic abort_window();
    logic [ADS_W-1:0] status;
    logic [ADS_W-1:0] second;
    logic [ADS_W-1:0] third;
    int c;
    int stall;
    int lw;
    c = CORES - 1;
    mp_err_rate = 0;
    ts_ready_rate = 100;

    // Abort in the cycle the request is taken, BEGIN in the next cycle, and
    // the request handled at t+1+stall
    stall = (WALKERS > 2) ? 2 : 1;
    lw = stall;
    stall_head(stall);
    tx_begin(c);
    repeat (2) @(posedge clk);
    #2;
    abort_now[c] = 1'b1;
    @(posedge clk);
    fork
      send(lw, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A);
    join_none
    #8;
    if (!(tx_abort[c] && wk_req_valid && wk_req_ready && wk_req_walker == WK_W'(lw))) begin
      fail("abort window: request not taken in the abort cycle");
    end
    @(posedge clk);
    #2;
    tx_active[c] = 1'b1;
    tx_state[c]  = TX_RUN;
    #1;
    if (answer_seen[lw]) fail("abort window: request not held at the head");
    wait_answer(lw, 200, status);
    expect_status("request taken in the abort cycle", status, ADS_ABORTED);
    end_stall(stall);
    expect_empty_handover(c, "request taken in the abort cycle");

    // Abort at t+2 while the request waits at the head, BEGIN at t+3, and the
    // request handled at t+1+stall
    stall = (WALKERS > 3) ? 3 : WALKERS - 1;
    lw = stall;
    stall_head(stall);
    tx_begin(c);
    send(lw, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A);
    abort_now[c] = 1'b1;
    repeat (2) @(posedge clk);
    #2;
    tx_active[c] = 1'b1;
    tx_state[c]  = TX_RUN;
    wait_answer(lw, 200, status);
    expect_status("request queued across the abort", status, ADS_ABORTED);
    end_stall(stall);
    expect_empty_handover(c, "request queued across the abort");

    // Three requests: the first at the head, the second in the spare place
    // and the third at the input when the abort comes at t+3. BEGIN at t+4,
    // and the three are handled at t+3, t+4 and t+5.
    if (WALKERS >= 5) begin
      stall_head(2);
      tx_begin(c);
      send(2, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A);
      send(3, 1'b1, c, pte_addr(9), mem_read(pte_addr(9)), mem_read(pte_addr(9)) | BIT_A);
      fork
        send(4, 1'b1, c, pte_addr(10), mem_read(pte_addr(10)), mem_read(pte_addr(10)) | BIT_A);
      join_none
      #1;
      abort_now[c] = 1'b1;
      #1;
      if (!(wk_req_valid && !wk_req_ready)) fail("abort window: no request waiting at the input");
      repeat (2) @(posedge clk);
      #2;
      tx_active[c] = 1'b1;
      tx_state[c]  = TX_RUN;
      wait_answer(2, 200, status);
      wait_answer(3, 200, second);
      wait_answer(4, 200, third);
      expect_status("request at the head across the abort", status, ADS_ABORTED);
      expect_status("request in the spare place across the abort", second, ADS_ABORTED);
      expect_status("request at the input across the abort", third, ADS_ABORTED);
      end_stall(2);
      expect_empty_handover(c, "requests waiting across the abort");
    end

    // A request of a live transaction that waits at the head is logged
    stall = (WALKERS > 3) ? 3 : WALKERS - 1;
    lw = stall;
    stall_head(stall);
    tx_begin(c);
    send(lw, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A);
    wait_answer(lw, 200, status);
    expect_status("request of a live transaction at the head", status, ADS_OK);
    end_stall(stall);
    handed[c].delete();
    tx_end(c);
    wait_applied(c, 50);
    if (handed[c].size() != 1) fail("live request at the head not handed over");
    tx_commit(c);

    mp_err_rate   = 5;
    ts_ready_rate = 70;
  endtask

  // A compare-and-set held for its own core never delays another core's.
  // Core 0's set shows a ReadUnique that is never taken, so walker 0's CAS
  // waits, and walker 1's CAS of core 1 must reach the memory port two
  // cycles after it was taken, as it does with the queue empty.
  task automatic cas_per_core();
    logic [ADS_W-1:0] status;
    int taken_at;
    mp_err_rate   = 0;
    mp_ready_rate = 100;
    set_stuck[0]  = 1'b1;
    repeat (3) @(posedge clk);
    send(0, 1'b0, 0, pte_addr(24), mem_read(pte_addr(24)), mem_read(pte_addr(24)) | BIT_A);
    repeat (10) @(posedge clk);
    #1;
    if (walker[0].sent) fail("CAS of core 0 sent while its set shows a ReadUnique");
    else n_cas_held++;
    for (int round = 0; round < 3; round++) begin
      send(1, 1'b0, 1, pte_addr(25 + round), mem_read(pte_addr(25 + round)), mem_read(
           pte_addr(25 + round)) | BIT_A);
      taken_at = cycle - 1;
      while (!walker[1].sent && cycle < taken_at + 10) begin
        @(posedge clk);
        #1;
      end
      if (!walker[1].sent) fail("CAS of core 1 held behind core 0's CAS");
      else if (cycle - taken_at > 3)
        fail($sformatf("CAS of core 1 sent %0d cycles after it was taken", cycle - taken_at - 1));
      wait_answer(1, 200, status);
      expect_status("CAS of core 1 beside a held CAS", status, ADS_OK);
    end

    // Log requests of another core pass the held CAS as well
    tx_begin(CORES - 1);
    request(1, 1'b1, CORES - 1, pte_addr(28), mem_read(pte_addr(28)), mem_read(pte_addr(28)
            ) | BIT_A, status);
    expect_status("log request beside a held CAS", status, ADS_OK);
    abort_now[CORES-1] = 1'b1;
    repeat (2) @(posedge clk);
    if (walker[0].sent) fail("CAS of core 0 sent while its set shows a ReadUnique");
    set_stuck[0] = 1'b0;
    wait_answer(0, 200, status);
    expect_status("CAS of core 0 after its set went idle", status, ADS_OK);
    mp_err_rate   = 5;
    mp_ready_rate = 70;
  endtask

  // One-cycle pulses of the walker pool: a walk restarted or gave up its
  // walker, or a walker was given a new walk
  task automatic pulse_drop(int w);
    #1;
    wk_drop[w] = 1'b1;
    @(posedge clk);
    #1;
    wk_drop[w] = 1'b0;
  endtask

  task automatic pulse_start(int w);
    #1;
    wk_start[w] = 1'b1;
    @(posedge clk);
    #1;
    wk_start[w] = 1'b0;
  endtask

  task automatic expect_handed(int c, int count, string what);
    tx_end(c);
    wait_applied(c, 50);
    if (handed[c].size() != count)
      fail($sformatf("%s: %0d entries handed over, expected %0d", what, handed[c].size(), count));
  endtask

  // Restarted walks and their entries
  task automatic restart_cases();
    logic [ADS_W-1:0] status;
    logic [PTE_VALUE_W-1:0] v0;
    logic [PTE_VALUE_W-1:0] v1;
    int c;
    c = CORES - 1;
    mp_err_rate = 0;
    ts_ready_rate = 100;
    v0 = mem_read(pte_addr(3));
    v1 = v0 ^ BIT_D;

    // The restarted walk reads another value of the PTE, and its update
    // replaces the earlier one instead of aborting
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    expect_status("update before the restart", status, ADS_OK);
    pulse_drop(0);
    request(0, 1'b1, c, pte_addr(3), v1, v1 | BIT_A, status);
    expect_status("update of the restarted walk", status, ADS_OK);
    expect_handed(c, 1, "restart with another value read");
    if (handed[c].size() == 1 && (handed[c][0].old !== v1 || handed[c][0].want !== (v1 | BIT_A)))
      fail("restarted walk's update not the one handed over");
    tx_commit(c);

    // The restarted walk logs nothing, and neither update is handed over
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    request(0, 1'b1, c, pte_addr(4), mem_read(pte_addr(4)), mem_read(pte_addr(4)) | BIT_D, status);
    pulse_drop(0);
    expect_handed(c, 0, "restart that logs nothing");
    tx_commit(c);

    // A restart acts in the cycle after its pulse. Another walker's update
    // of the PTE handled in that cycle finds the place free and logs only
    // its own bits.
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    fork
      send(1, 1'b1, c, pte_addr(3), v0, v0 | BIT_D);
      pulse_drop(0);
    join
    wait_answer(1, 50, status);
    expect_status("update handled as the restart acts", status, ADS_OK);
    expect_handed(c, 1, "update handled as the restart acts");
    if (handed[c].size() == 1 && handed[c][0].want !== (v0 | BIT_D))
      fail("update handled as the restart acts merged into the dropped entry");
    tx_commit(c);

    // With the log full, an update handled as the restart acts takes the
    // freed place, so it is no ninth entry
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    for (int index = 4; index < 4 + ADLOG_ENTRIES - 1; index++) begin
      request(1, 1'b1, c, pte_addr(index), mem_read(pte_addr(index)), mem_read(pte_addr(index)
              ) | BIT_A, status);
      expect_status("update filling the log", status, ADS_OK);
    end
    fork
      send(1, 1'b1, c, pte_addr(4 + ADLOG_ENTRIES - 1), mem_read(pte_addr(4 + ADLOG_ENTRIES - 1)),
           mem_read(pte_addr(4 + ADLOG_ENTRIES - 1)) | BIT_A);
      pulse_drop(0);
    join
    wait_answer(1, 50, status);
    expect_status("update of a full log handled as the restart acts", status, ADS_OK);
    expect_handed(c, ADLOG_ENTRIES, "update of a full log handled as the restart acts");
    if (handed[c].size() == ADLOG_ENTRIES && handed[c][0].addr !== pte_addr(4 + ADLOG_ENTRIES - 1))
      fail("update of a full log handled as the restart acts not in the freed place");
    tx_commit(c);

    // One handled in the pulse cycle still merges, which shares the entry,
    // so the restart keeps it
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    fork
      send(1, 1'b1, c, pte_addr(3), v0, v0 | BIT_D);
      begin
        @(posedge clk);
        pulse_drop(0);
      end
    join
    wait_answer(1, 50, status);
    expect_status("update handled in the restart's pulse cycle", status, ADS_OK);
    expect_handed(c, 1, "update handled in the restart's pulse cycle");
    if (handed[c].size() == 1 && handed[c][0].want !== (v0 | BIT_A | BIT_D))
      fail("update handled in the restart's pulse cycle lost the merged bits");
    tx_commit(c);

    // An entry shared with another walk stays, as does one of a finished walk
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    request(1, 1'b1, c, pte_addr(3), v0, v0 | BIT_D, status);
    request(0, 1'b1, c, pte_addr(5), mem_read(pte_addr(5)), mem_read(pte_addr(5)) | BIT_A, status);
    pulse_start(0);
    pulse_drop(0);
    expect_handed(c, 2, "shared entry and entry of a finished walk");
    tx_commit(c);

    // A place freed by a restart is taken by the next entry, which is then
    // handed over first
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    request(1, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A, status);
    pulse_drop(0);
    request(0, 1'b1, c, pte_addr(7), mem_read(pte_addr(7)), mem_read(pte_addr(7)) | BIT_A, status);
    expect_handed(c, 2, "place freed by a restart");
    if (handed[c].size() == 2 && (handed[c][0].addr !== pte_addr(
            7
        ) || handed[c][1].addr !== pte_addr(
            6
        )))
      fail("entries not handed over from the lowest place");
    tx_commit(c);

    // A restart after the apply leaves the handed-over entry alone
    tx_begin(c);
    handed[c].delete();
    request(0, 1'b1, c, pte_addr(3), v0, v0 | BIT_A, status);
    tx_end(c);
    @(posedge clk);
    pulse_drop(0);
    wait_applied(c, 50);
    if (handed[c].size() != 1) fail("entry dropped by a restart after the apply");
    tx_commit(c);

    mp_err_rate   = 5;
    ts_ready_rate = 70;
  endtask

  // A parked CAS of the core to a line of its log waits once the log is
  // handed over, whether it parked before or after the entry was logged,
  // and a parked CAS to another line goes once the set is idle.
  task automatic parked_log_line(logic entry_first);
    logic [ADS_W-1:0] status;
    int c;
    c = CORES - 1;
    mp_err_rate = 0;
    ts_ready_rate = 100;
    mp_ready_rate = 100;
    tx_begin(c);
    handed[c].delete();
    if (entry_first) begin
      request(0, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A,
              status);
    end
    set_stuck[c] = 1'b1;
    repeat (2) @(posedge clk);
    send(1, 1'b0, c, pte_addr(7), mem_read(pte_addr(7)), mem_read(pte_addr(7)) | BIT_A);
    if (WALKERS >= 3) begin
      send(2, 1'b0, c, pte_addr(0), mem_read(pte_addr(0)), mem_read(pte_addr(0)) | BIT_A);
    end
    if (!entry_first) begin
      request(0, 1'b1, c, pte_addr(6), mem_read(pte_addr(6)), mem_read(pte_addr(6)) | BIT_A,
              status);
    end
    expect_status("update beside parked compare-and-sets", status, ADS_OK);
    tx_end(c);
    wait_applied(c, 50);
    set_stuck[c] = 1'b0;
    if (WALKERS >= 3) begin
      wait_answer(2, 200, status);
      expect_status("parked CAS to another line", status, ADS_OK);
    end
    repeat (20) @(posedge clk);
    #1;
    if (walker[1].sent) fail("parked CAS to a handed-over line sent before the transaction ended");
    else n_cas_held++;
    tx_commit(c);
    wait_answer(1, 200, status);
    expect_status("parked CAS after the commit", status, ADS_OK);
    mp_err_rate   = 5;
    ts_ready_rate = 70;
    mp_ready_rate = 70;
  endtask

  // Random phase
  task automatic walker_agent(int w);
    logic [ADS_W-1:0] status;
    while (walkers_on) begin
      int index;
      int core;
      logic log;
      logic [PA_W-1:0] addr;
      logic [PTE_VALUE_W-1:0] old;
      logic [PTE_VALUE_W-1:0] want;
      repeat ($urandom_range(6)) @(posedge clk);
      if ($urandom_range(2) == 0) pulse_start(w);
      index = $urandom_range(ADDRS - 1);
      core  = $urandom_range(CORES - 1);
      log   = $urandom_range(99) < log_rate;
      addr  = pte_addr(index) + PA_W'(core * 4096);
      old   = mem_read(addr);
      if (!log && $urandom_range(99) < stale_rate) old = old ^ BIT_D;
      if (log && $urandom_range(99) < other_old_rate) old = old ^ BIT_D;
      want = old | BIT_A | (($urandom_range(1) == 1) ? BIT_D : '0);
      request(w, log, core, addr, old, want, status);
      if (log && status == ADS_OK && $urandom_range(99) < restart_rate) pulse_drop(w);
    end
  endtask

  task automatic controller_agent(int c);
    int length;
    while (controllers_on) begin
      repeat ($urandom_range(20)) @(posedge clk);
      length = ($urandom_range(3) == 0) ? $urandom_range(400, 100) : $urandom_range(80, 5);
      tx_begin(c);
      repeat (length) begin
        @(posedge clk);
        if (tx_state[c] == TX_IDLE) break;
      end
      if (tx_state[c] == TX_IDLE) continue;
      if ($urandom_range(9) == 0) begin
        tx_explicit_abort(c);
        continue;
      end
      tx_end(c);
      wait_applied(c, 400);
      if (tx_state[c] == TX_APPLY)
        fail($sformatf("core %0d: log not handed over in 400 cycles", c));
      repeat ($urandom_range(10)) @(posedge clk);
      if ($urandom_range(7) == 0) tx_explicit_abort(c);
      else tx_commit(c);
    end
  endtask

  task automatic random_phase(int cycles);
    set_rate = 30;
    walkers_on = 1'b1;
    controllers_on = 1'b1;
    for (int w = 0; w < WALKERS; w++) begin
      automatic int index = w;
      fork
        walker_agent(index);
      join_none
    end
    for (int c = 0; c < CORES; c++) begin
      automatic int index = c;
      fork
        controller_agent(index);
      join_none
    end
    repeat (cycles) @(posedge clk);
    walkers_on = 1'b0;
    controllers_on = 1'b0;
    wait fork;
    set_rate = 0;
  endtask

  // Reset in mid-traffic: nothing outstanding is answered, and a request in
  // the first cycle after reset is handled normally
  task automatic reset_phase();
    logic [ADS_W-1:0] status;
    walkers_on = 1'b1;
    controllers_on = 1'b1;
    fork
      begin
        for (int w = 0; w < WALKERS; w++) begin
          automatic int index = w;
          fork
            walker_agent(index);
          join_none
        end
        for (int c = 0; c < CORES; c++) begin
          automatic int index = c;
          fork
            controller_agent(index);
          join_none
        end
        wait fork;
      end
      begin
        repeat (3000) @(posedge clk);
        walkers_on = 1'b0;
        controllers_on = 1'b0;
      end
    join_any
    #3;
    rst_n = 1'b0;
    disable fork;
    wk_req_valid = 1'b0;
    port = new(1);
    wk_drop = '0;
    wk_start = '0;
    repeat (4) @(posedge clk);
    #1;
    for (int w = 0; w < WALKERS; w++) begin
      walker[w].busy = 1'b0;
      answer_seen[w] = 1'b0;
    end
    rst_n = 1'b1;
    request(0, 1'b0, 0, pte_addr(0), mem_read(pte_addr(0)), mem_read(pte_addr(0)) | BIT_D, status);
    if (status !== ADS_OK && status !== ADS_ERROR) fail("CAS right after reset not answered");
  endtask

  initial begin
    wk_req_valid = 1'b0;
    wk_req_log = 1'b0;
    wk_req_walker = '0;
    wk_req_core = '0;
    wk_req_addr = '0;
    wk_req_old = '0;
    wk_req_new = '0;
    wk_drop = '0;
    wk_start = '0;
    tx_active = '0;
    tx_apply = '0;
    tx_abort = '0;
    abort_now = '0;
    for (int c = 0; c < CORES; c++) begin
      tx_aborts[c]  = 0;
      tx_commits[c] = 0;
    end
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    directed();
    abort_window();
    cas_per_core();
    restart_cases();
    parked_log_line(1'b1);
    parked_log_line(1'b0);
    random_phase(20000);
    reset_phase();
    random_phase(10000);
    repeat (50) @(posedge clk);

    $display("adupd: %0d cores, %0d walkers", CORES, WALKERS);
    $display("CAS answers: %0d OK, %0d changed, %0d error", n_cas[ADS_OK], n_cas[ADS_CHANGED],
             n_cas[ADS_ERROR]);
    $display("log answers: %0d OK, %0d aborted", n_log[ADS_OK], n_log[ADS_ABORTED]);
    $display("ReadUniques %0d, cycles held %0d", n_ru, n_ru_held);
    $display(
        "merges %0d, conflicts %0d, capacity %0d, late %0d, entries handed over %0d, applies %0d",
        n_merges, n_conflict, n_cap, n_late, n_transfers, n_applied);
    if (n_cas[ADS_OK] == 0 || n_cas[ADS_CHANGED] == 0 || n_cas[ADS_ERROR] == 0)
      fail("a CAS answer never seen");
    $display("log requests of finished transactions %0d", n_doomed);
    $display("entries dropped by restarts %0d, kept as shared or finished %0d", n_drops, n_kept);
    if (n_drops == 0 || n_kept == 0) fail("no entry dropped or kept at a restart");
    if (n_merges == 0 || n_conflict == 0 || n_cap == 0 || n_late == 0 || n_doomed == 0)
      fail("a log case never seen");
    if (n_ru == 0 || n_ru_held == 0) fail("no ReadUnique taken or held");
    if (n_transfers == 0 || n_applied == 0 || n_cas_held == 0) fail("no handover or held CAS seen");
    if (errors == 0) $display("PASS adupd after %0d cycles", cycle);
    else $display("FAIL adupd: %0d errors", errors);
    $finish;
  end

endmodule
