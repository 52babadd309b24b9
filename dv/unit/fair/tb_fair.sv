// Unit test of skh_fair with a transaction controller per core
`ifndef TB_CORES
`define TB_CORES 8
`endif

module tb_fair;

  `include "skh_defs.vh"

  localparam CORES = `TB_CORES;
  localparam WATCHDOG = 400000;
  localparam TABLE = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Controller ports
  logic [CORES-1:0] txop_valid;
  logic [CORES-1:0] txop_ready;
  logic [CORES*TXOP_W-1:0] txop_op;
  logic [CORES-1:0] txop_rsp_valid;
  logic [CORES*TXST_W-1:0] txop_rsp_status;
  logic [CORES-1:0] txab_valid;
  logic [CORES*ABR_W-1:0] txab_reason;
  logic [CORES-1:0] txab_token;
  logic [CORES-1:0] ts_abort_req;
  logic [CORES*ABR_W-1:0] ts_abort_reason;
  logic [CORES-1:0] l1_abort_req;
  logic [CORES*ABR_W-1:0] l1_abort_reason;
  logic [CORES-1:0] holder;
  logic [CORES-1:0] susp;

  // Token
  logic [CORES-1:0] tok_req;
  logic [CORES-1:0] tok_release;
  logic [CORES-1:0] tok_grant;
  logic [CORES-1:0] tok_withdraw;
  logic tok_held;
  logic [CORE_W-1:0] tok_holder;

  // Snoops under check and merged results
  logic [CORES*LINE_W-1:0] snp_line;
  logic [CORES*AGENT_W-1:0] snp_src;
  logic [CORES-1:0] retry_judge;
  logic [CORES-1:0] retry_take;
  logic [CORES-1:0] retry_ok;
  logic res_valid;
  logic res_retry;
  logic [LINE_W-1:0] res_line;
  logic [AGENT_W-1:0] res_src;

  logic [CFG_TOK_THR_W-1:0] threshold;
  logic [CFG_SNP_LIM_W-1:0] limit;
  logic [CFG_GRANT_TO_W-1:0] timeout;

  int errors = 0;
  int cycle = 0;

  logic [CORES-1:0] retry_take_want;
  logic [CORES-1:0] forced;
  logic narrow_pool;
  int limit_set[3] = '{512, 7, 0};

  skh_fair #(
      .CORES(CORES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tok_req_i(tok_req),
      .tok_release_i(tok_release),
      .tok_holder_i(holder),
      .tok_grant_o(tok_grant),
      .tok_withdraw_o(tok_withdraw),
      .snp_line_i(snp_line),
      .snp_src_i(snp_src),
      .snp_retry_take_i(retry_take),
      .snp_retry_ok_o(retry_ok),
      .snp_res_valid_i(res_valid),
      .snp_res_retry_i(res_retry),
      .snp_res_line_i(res_line),
      .snp_res_src_i(res_src),
      .cfg_snp_lim_i(limit),
      .cfg_grant_to_i(timeout),
      .tok_held_o(tok_held),
      .tok_holder_o(tok_holder)
  );

  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      // verilator lint_off PINCONNECTEMPTY
      skh_txctl #(
          .CORE_ID(core)
      ) u_txctl (
          .clk(clk),
          .rst_n(rst_n),
          .txop_valid_i(txop_valid[core]),
          .txop_ready_o(txop_ready[core]),
          .txop_op_i(txop_op[core*TXOP_W+:TXOP_W]),
          .txop_code_i(8'h00),
          .txop_rsp_valid_o(txop_rsp_valid[core]),
          .txop_rsp_status_o(txop_rsp_status[core*TXST_W+:TXST_W]),
          .txop_rsp_depth_o(),
          .ctx_v_i(1'b1),
          .ctx_vmid_i(VMID_W'(core)),
          .txab_valid_o(txab_valid[core]),
          .txab_reason_o(txab_reason[core*ABR_W+:ABR_W]),
          .txab_code_o(),
          .txab_retry_o(),
          .txab_token_o(txab_token[core]),
          .l1_active_o(),
          .l1_susp_o(),
          .l1_hold_o(),
          .l1_commit_o(),
          .l1_abort_o(),
          .l1_abort_req_i(l1_abort_req[core]),
          .l1_abort_reason_i(l1_abort_reason[core*ABR_W+:ABR_W]),
          .ts_active_o(),
          .ts_susp_o(susp[core]),
          .ts_abort_o(),
          .ts_hold_o(),
          .ts_commit_o(),
          .ts_holder_o(holder[core]),
          .ts_owned_i(1'b1),
          .ts_vrd_pending_i(1'b0),
          .ts_abort_req_i(ts_abort_req[core]),
          .ts_abort_reason_i(ts_abort_reason[core*ABR_W+:ABR_W]),
          .ts_clear_done_i(1'b1),
          .ad_apply_o(),
          .ad_applied_i(1'b1),
          .ad_abort_req_i(1'b0),
          .ad_abort_reason_i(ABR_NONE),
          .tok_req_o(tok_req[core]),
          .tok_grant_i(tok_grant[core]),
          .tok_withdraw_i(tok_withdraw[core]),
          .tok_release_o(tok_release[core]),
          .cfg_tok_thr_i(threshold)
      );
      // verilator lint_on PINCONNECTEMPTY
    end
  endgenerate

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // Reference model of the token
  logic m_grant;
  int m_grantee;
  int m_last;
  int m_age;
  logic m_run;
  int m_delay;
  int grants_seen[CORES];
  int timeouts_seen;
  int releases_seen;
  int retries_seen;
  int refusals_seen;
  int old_refusals_seen;
  int window_first;
  int window_last;

  typedef struct {
    logic [LINE_W-1:0]  line;
    logic [AGENT_W-1:0] src;
    logic               old;
  } retried_t;
  retried_t m_table[$];

  function automatic int next_requester(logic [CORES-1:0] requests, int last);
    for (int step = 1; step <= CORES; step++) begin
      int index = (last + step) % CORES;
      if (requests[index]) return index;
    end
    return -1;
  endfunction

  function automatic logic [CORES-1:0] expected_grant();
    logic held;
    held = m_grant && holder[m_grantee];
    if (!m_grant) return '0;
    if (!held && m_age >= timeout) return '0;
    return CORES'(1) << m_grantee;
  endfunction

  function automatic logic expected_retry_ok(logic [LINE_W-1:0] line, logic [AGENT_W-1:0] src);
    logic budget;
    logic cur_hit;
    budget  = m_run ? (m_delay < limit) : (limit != 0);
    cur_hit = 1'b0;
    foreach (m_table[index]) begin
      if (m_table[index].line == line && m_table[index].old) return 1'b0;
      if (m_table[index].line == line && m_table[index].src == src) cur_hit = 1'b1;
    end
    return budget && (cur_hit || m_table.size() < TABLE);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_grant <= 1'b0;
      m_grantee <= 0;
      m_last <= CORES - 1;
      m_age <= 0;
      m_run <= 1'b0;
      m_delay <= 0;
      m_table.delete();
    end else begin
      logic [CORES-1:0] want;
      logic held;
      logic released;
      logic withdrawn;
      logic ok;
      logic [LINE_W-1:0] line;
      logic [AGENT_W-1:0] src;

      // Grants and exclusivity
      want = expected_grant();
      if (tok_grant !== want) fail($sformatf("grant %b, model expects %b", tok_grant, want));
      if (!$onehot0(holder)) fail($sformatf("two holders %b", holder));
      if ((holder & ~tok_grant) != '0) fail($sformatf("holder %b without grant %b", holder, tok_grant));
      if (tok_held !== (|holder)) fail("held status wrong");
      if (m_grant && tok_holder !== CORE_W'(m_grantee)) fail("holder number wrong");

      held = m_grant && holder[m_grantee];
      released = m_grant && tok_release[m_grantee];
      withdrawn = m_grant && !held && m_age >= timeout;
      if ((tok_release & ~want) != '0) fail($sformatf("release %b without grant", tok_release));

      // Snoop-delay budget at the holder
      line = snp_line[m_grantee*LINE_W+:LINE_W];
      src = snp_src[m_grantee*AGENT_W+:AGENT_W];
      ok = m_grant && expected_retry_ok(line, src);
      if (retry_ok !== (ok ? CORES'(1) << m_grantee : CORES'(0))) begin
        fail($sformatf("retry budget %b, model expects %0d for core %0d", retry_ok, ok, m_grantee));
      end

      if (res_valid && !res_retry) begin
        for (int index = m_table.size() - 1; index >= 0; index--) begin
          if (m_table[index].line == res_line && m_table[index].src == res_src) m_table.delete(index);
        end
      end
      if (m_grant && retry_judge[m_grantee]) begin
        logic known;
        if (window_first < 0) window_first = cycle;
        window_last = cycle;
        retries_seen++;
        known = 1'b0;
        foreach (m_table[index]) if (m_table[index].line == line && m_table[index].src == src) known = 1'b1;
        if (!known) m_table.push_back('{line: line, src: src, old: 1'b0});
        if (!m_run) begin
          m_run   <= 1'b1;
          m_delay <= 1;
        end
      end
      if (m_run && m_delay < 1023) m_delay <= m_delay + 1;

      if (!m_grant) begin
        if (|tok_req) begin
          m_grantee <= next_requester(tok_req, m_last);
          m_last <= next_requester(tok_req, m_last);
          m_grant <= 1'b1;
          m_age <= 0;
          grants_seen[next_requester(tok_req, m_last)]++;
        end
        m_run   <= 1'b0;
        m_delay <= 0;
      end else if (released || withdrawn) begin
        m_grant <= 1'b0;
        m_run   <= 1'b0;
        m_delay <= 0;
        if (released) begin
          foreach (m_table[index]) m_table[index].old = 1'b1;
          releases_seen++;
        end
        if (withdrawn) timeouts_seen++;
      end else if (!held) begin
        m_age <= m_age + 1;
      end
    end
  end

  // Core drivers
  logic [CORES-1:0] conflict_go;
  logic [CORES-1:0] shoot_go;
  int begins_waited[CORES];

  task automatic operate(int index, logic [TXOP_W-1:0] op);
    txop_op[index*TXOP_W+:TXOP_W] = op;
    txop_valid[index] = 1'b1;
    while (!txop_ready[index]) begin
      @(posedge clk);
      #1;
    end
    @(posedge clk);
    #1 txop_valid[index] = 1'b0;
  endtask

  task automatic wait_answer(int index, int limit_cycles, output logic answered);
    answered = 1'b0;
    for (int step = 0; step < limit_cycles; step++) begin
      if (txop_rsp_valid[index]) begin
        answered = 1'b1;
        @(posedge clk);
        #1;
        return;
      end
      @(posedge clk);
      #1;
    end
  endtask

  // A holder that suspends gives the token back in the next cycle, and
  // after RESUME it runs on without it
  int suspend_rate = 0;
  int suspends_seen = 0;
  int holder_suspends = 0;

  task automatic suspend_resume(int index, int length);
    logic answered;
    logic held;
    held = holder[index];
    operate(index, TXOP_SUSPEND);
    if (held && !conflict_go[index] && !shoot_go[index]) begin
      if (!tok_release[index] || holder[index]) fail($sformatf("core %0d: no release the cycle after SUSPEND", index));
      holder_suspends++;
    end
    wait_answer(index, 100, answered);
    if (!answered) fail($sformatf("core %0d: SUSPEND not answered", index));
    if (txop_rsp_status[index*TXST_W+:TXST_W] == TXST_OK) suspends_seen++;
    repeat (length) @(posedge clk);
    #1;
    if (holder[index] || (susp[index] && tok_req[index])) fail($sformatf("core %0d: token kept while suspended", index));
    operate(index, TXOP_RESUME);
    wait_answer(index, 100, answered);
    if (!answered) fail($sformatf("core %0d: RESUME not answered", index));
    if (holder[index]) fail($sformatf("core %0d: holder after RESUME", index));
  endtask

  // BEGIN, then commit or get a conflict abort; a BEGIN that waits for the
  // token must be answered only while the core holds it
  task automatic run_transaction(int index, bit commit, int length);
    logic answered;
    logic asked;
    asked = tok_req[index];
    operate(index, TXOP_BEGIN);
    wait_answer(index, 100000, answered);
    if (!answered) fail($sformatf("core %0d: BEGIN not answered", index));
    if (asked && !holder[index] && tok_req[index]) fail($sformatf("core %0d: BEGIN answered without the token", index));
    if (asked && holder[index]) begins_waited[index]++;
    repeat (length) @(posedge clk);
    #1;
    if ($urandom_range(99) < suspend_rate) suspend_resume(index, $urandom_range(length, 1));
    if (commit) begin
      operate(index, TXOP_END);
      wait_answer(index, 100, answered);
    end else begin
      conflict_go[index] = 1'b1;
      @(posedge clk);
      #1 conflict_go[index] = 1'b0;
      repeat (2) @(posedge clk);
      #1;
    end
  endtask

  always @(*) begin
    for (int index = 0; index < CORES; index++) begin
      ts_abort_req[index] = conflict_go[index];
      ts_abort_reason[index*ABR_W+:ABR_W] = ABR_CONFLICT;
      l1_abort_req[index] = shoot_go[index];
      l1_abort_reason[index*ABR_W+:ABR_W] = ABR_SHOOTDOWN;
    end
  end

  // Snoop traffic at every core: small line and source pools so that lines
  // repeat, a conflict at the holder takes a RETRY when it may, and a
  // conflict it may not retry aborts it
  logic snoops_on;
  int snoop_rate;
  logic [LINE_W-1:0] pending_line[$];
  logic [AGENT_W-1:0] pending_src[$];
  logic pending_retry[$];
  int pending_due[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_line.delete();
      pending_src.delete();
      pending_retry.delete();
      pending_due.delete();
    end else begin
      for (int index = 0; index < CORES; index++) begin
        if (retry_judge[index] || (snoops_on && holder[index] && !retry_ok[index] && retry_take_want[index])) begin
          pending_line.push_back(snp_line[index*LINE_W+:LINE_W]);
          pending_src.push_back(snp_src[index*AGENT_W+:AGENT_W]);
          pending_retry.push_back(retry_judge[index]);
          pending_due.push_back(cycle + 3);
        end
      end
      if (pending_due.size() != 0 && pending_due[0] <= cycle) begin
        void'(pending_due.pop_front());
        res_valid <= 1'b1;
        res_line  <= pending_line.pop_front();
        res_src   <= pending_src.pop_front();
        res_retry <= pending_retry.pop_front();
      end else begin
        res_valid <= 1'b0;
      end
    end
  end

  // The holder judges a RETRY in the cycle its check allows it and reports
  // it from its verdict register in the next
  always @(*) begin
    for (int index = 0; index < CORES; index++) begin
      retry_judge[index] = snoops_on && holder[index] && retry_take_want[index] && retry_ok[index];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) retry_take <= '0;
    else retry_take <= retry_judge;
  end

  // A refused conflict at the holder aborts it through the merged result
  always @(posedge clk) begin
    for (int index = 0; index < CORES; index++) begin
      if (snoops_on && holder[index] && retry_take_want[index] && !retry_ok[index] && !conflict_go[index]) begin
        refusals_seen++;
        conflict_go[index] <= 1'b1;
      end else if (conflict_go[index] && !holder[index]) begin
        conflict_go[index] <= 1'b0;
      end
    end
  end

  task automatic draw_snoops();
    for (int index = 0; index < CORES; index++) begin
      if (!forced[index]) begin
        snp_line[index*LINE_W+:LINE_W] = narrow_pool ? LINE_W'(1) : LINE_W'($urandom_range(5));
        snp_src[index*AGENT_W+:AGENT_W] = narrow_pool ? AGENT_W'(8) : AGENT_W'($urandom_range(2) + 8);
        retry_take_want[index] = snoops_on && ($urandom_range(99) < snoop_rate);
      end
    end
  endtask

  always @(posedge clk) begin
    #2 draw_snoops();
  end

  // Directed: the holder's RETRY window is exactly the limit
  task automatic check_window(int index, int window);
    int first;
    int last;
    logic answered;
    window_first = -1;
    window_last = -1;
    narrow_pool = 1'b1;
    snoop_rate = 100;
    snoops_on = 1'b1;
    while (holder[index]) begin
      @(posedge clk);
      #1;
    end
    first = window_first;
    last  = window_last;
    snoops_on = 1'b0;
    narrow_pool = 1'b0;
    if (window == 0 && first >= 0) fail("RETRY with a zero limit");
    if (window != 0 && (first < 0 || last - first + 1 != window)) begin
      fail($sformatf("RETRY from cycle %0d to %0d, limit %0d", first, last, window));
    end
    wait_answer(index, 10, answered);
  endtask

  // Get a core to request the token and hold it for a transaction
  // The count survives the core's own aborts as holder, so a core that has
  // reached the threshold once asks again at its next conflict
  task automatic ask_token(int index);
    for (int step = 0; step < threshold && !tok_req[index]; step++) run_transaction(index, 1'b0, 2);
    if (!tok_req[index]) fail($sformatf("core %0d: no request after %0d conflicts", index, threshold));
  endtask

  task automatic begin_held(int index);
    logic answered;
    operate(index, TXOP_BEGIN);
    wait_answer(index, 1000, answered);
    @(posedge clk);
    #1;
    if (!holder[index]) fail($sformatf("core %0d: BEGIN answered without holding the token", index));
  endtask

  initial begin
    logic answered;
    txop_valid = '0;
    txop_op = '0;
    conflict_go = '0;
    shoot_go = '0;
    snoops_on = 1'b0;
    narrow_pool = 1'b0;
    forced = '0;
    snoop_rate = 0;
    retry_take_want = '0;
    res_valid = 1'b0;
    res_retry = 1'b0;
    res_line = '0;
    res_src = '0;
    threshold = DEF_TOK_THR;
    limit = DEF_SNP_LIM;
    timeout = DEF_GRANT_TO;
    draw_snoops();

    #3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // Threshold, grant, release at commit
    ask_token(0);
    begin_held(0);
    operate(0, TXOP_END);
    wait_answer(0, 100, answered);
    repeat (3) @(posedge clk);
    #1;
    if (tok_grant != '0 || tok_req[0]) fail("token kept after commit");

    // Release at abort, and the RETRY window at three limits
    foreach (limit_set[step]) begin
      limit = limit_set[step];
      ask_token(1);
      begin_held(1);
      check_window(1, limit_set[step]);
      repeat (3) @(posedge clk);
      #1;
      if (tok_grant != '0 || tok_req[1]) fail("token kept after abort");
      wait_table_empty();
    end
    limit = DEF_SNP_LIM;

    // Shootdown of the holder releases the token to the next requester
    ask_token(0);
    ask_token(CORES - 1);
    begin_held(0);
    shoot_go[0] = 1'b1;
    @(posedge clk);
    #1 shoot_go[0] = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    if (holder[0] || tok_grant[0]) fail("holder kept the token after its shootdown abort");
    if (!tok_grant[CORES-1]) fail("next requester not granted after the shootdown abort");
    begin_held(CORES - 1);
    operate(CORES - 1, TXOP_END);
    wait_answer(CORES - 1, 100, answered);

    // Grant timeout: the request is dropped and a later BEGIN does not wait
    timeout = 40;
    ask_token(2 % CORES);
    repeat (60) @(posedge clk);
    #1;
    if (tok_req[2%CORES] || tok_grant != '0) fail("grant not withdrawn after the timeout");
    if (timeouts_seen == 0) fail("no timeout seen");
    run_transaction(2 % CORES, 1'b1, 3);
    timeout = DEF_GRANT_TO;

    // A retried line is protected from the next holder
    check_protection();
    check_protection_suspend();

    // Reset while the token is held
    ask_token(1);
    begin_held(1);
    #2 rst_n = 1'b0;
    @(posedge clk);
    #1;
    if (tok_grant != '0 || tok_req != '0 || holder != '0) fail("token state kept in reset");
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    if (tok_grant != '0 || tok_req != '0 || holder != '0) fail("token state back after reset");

    // Random traffic on every core
    random_phase();

    for (int index = 0; index < CORES; index++) begin
      if (grants_seen[index] == 0) fail($sformatf("core %0d never granted", index));
    end
    if (retries_seen == 0 || refusals_seen == 0 || releases_seen == 0 || old_refusals_seen < 2
        || suspends_seen == 0 || holder_suspends < 2) begin
      fail($sformatf("too little coverage: %0d RETRY, %0d refusals, %0d releases, %0d protected, %0d suspends, %0d by holders",
                     retries_seen, refusals_seen, releases_seen, old_refusals_seen, suspends_seen, holder_suspends));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_fair: %0d cores, %0d releases, %0d timeouts, %0d RETRY, %0d refusals, %0d suspends (%0d by holders)",
             CORES, releases_seen, timeouts_seen, retries_seen, refusals_seen, suspends_seen, holder_suspends);
    $finish;
  end

  task automatic wait_table_empty();
    snoops_on = 1'b0;
    repeat (10) @(posedge clk);
    #1;
  endtask

  // Core 0 retries line 9 from agent 12, commits, then core 1 holds and must
  // not retry line 9 until that request has been answered without RETRY
  task automatic check_protection();
    logic answered;
    ask_token(0);
    ask_token(1);
    begin_held(0);
    force_snoop(0, 42'd9, 5'd12, 1'b1);
    if (!retry_ok[0]) fail("first RETRY refused");
    @(posedge clk);
    #1 release_snoop(0);
    operate(0, TXOP_END);
    wait_answer(0, 100, answered);
    repeat (3) @(posedge clk);
    #1;
    begin_held(1);
    force_snoop(1, 42'd9, 5'd13, 1'b0);
    if (retry_ok[1]) fail("RETRY budget for a line retried by the previous holder");
    else old_refusals_seen++;
    force_snoop(1, 42'd10, 5'd13, 1'b0);
    if (!retry_ok[1]) fail("no RETRY budget for a fresh line");
    res_valid = 1'b1;
    res_retry = 1'b0;
    res_line  = 42'd9;
    res_src   = 5'd12;
    @(posedge clk);
    #1 res_valid = 1'b0;
    force_snoop(1, 42'd9, 5'd13, 1'b0);
    if (!retry_ok[1]) fail("line still protected after its request was answered");
    release_snoop(1);
    operate(1, TXOP_END);
    wait_answer(1, 100, answered);
  endtask

  // As above, with the holder suspending instead of committing. Its entry
  // turns old at the release, and after RESUME the core commits without
  // the token.
  task automatic check_protection_suspend();
    logic answered;
    ask_token(0);
    ask_token(1);
    begin_held(0);
    force_snoop(0, 42'd21, 5'd12, 1'b1);
    if (!retry_ok[0]) fail("first RETRY refused before SUSPEND");
    @(posedge clk);
    #1 release_snoop(0);
    operate(0, TXOP_SUSPEND);
    if (!tok_release[0] || holder[0]) fail("holder did not release the token the cycle after SUSPEND");
    wait_answer(0, 100, answered);
    if (tok_req[0]) fail("request kept after SUSPEND");
    repeat (3) @(posedge clk);
    #1;
    begin_held(1);
    force_snoop(1, 42'd21, 5'd13, 1'b0);
    if (retry_ok[1]) fail("RETRY budget for a line retried by a holder that suspended");
    else old_refusals_seen++;
    res_valid = 1'b1;
    res_retry = 1'b0;
    res_line  = 42'd21;
    res_src   = 5'd12;
    @(posedge clk);
    #1 res_valid = 1'b0;
    release_snoop(1);
    operate(0, TXOP_RESUME);
    wait_answer(0, 100, answered);
    if (txop_rsp_status[0+:TXST_W] != TXST_OK) fail("RESUME of the former holder not OK");
    if (holder[0]) fail("former holder holds the token again after RESUME");
    operate(1, TXOP_END);
    wait_answer(1, 100, answered);
    operate(0, TXOP_END);
    wait_answer(0, 100, answered);
    if (txop_rsp_status[0+:TXST_W] != TXST_OK) fail("commit after RESUME not OK");
    holder_suspends++;
  endtask

  task automatic force_snoop(int index, logic [LINE_W-1:0] line, logic [AGENT_W-1:0] src, logic take);
    forced[index] = 1'b1;
    snoops_on = 1'b1;
    snoop_rate = 0;
    #1;
    snp_line[index*LINE_W+:LINE_W] = line;
    snp_src[index*AGENT_W+:AGENT_W] = src;
    retry_take_want[index] = take;
    #1;
  endtask

  task automatic release_snoop(int index);
    forced[index] = 1'b0;
    retry_take_want[index] = 1'b0;
    snoops_on = 1'b0;
  endtask

  task automatic random_phase();
    suspend_rate = 25;
    snoop_rate = 20;
    threshold = 2;
    limit = 30;
    timeout = 200;
    fork
      begin
        for (int step = 0; step < 40; step++) begin
          snoops_on = 1'b1;
          repeat ($urandom_range(400, 100)) @(posedge clk);
          #1;
          if (step % 10 == 9) timeout = CFG_GRANT_TO_W'($urandom_range(300, 20));
        end
        snoops_on = 1'b0;
      end
      begin
        for (int index = 0; index < CORES; index++) begin
          automatic int core_index = index;
          fork
            begin
              for (int step = 0; step < 60; step++) begin
                if ($urandom_range(9) == 0) repeat ($urandom_range(600)) @(posedge clk);
                #1;
                run_transaction(core_index, $urandom_range(3) == 0, $urandom_range(20, 2));
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

endmodule
