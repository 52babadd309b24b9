// Unit test of skh_txset: deferred A/D updates applied through the write set,
// loads from a failed fill, and accesses around a suspension
module tb_txset;

  `include "skh_defs.vh"

  localparam int LANES = 2;
  localparam int LINE_BITS = 512;
  localparam int TIMEOUT = 3000;
  localparam int QUIET = 30;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES-1:0] txa_req_valid;
  logic [LANES-1:0] txa_req_ready;
  logic [LANES-1:0] txa_req_store;
  logic [LANES*PA_W-1:0] txa_req_addr;
  logic [LANES*TXA_SIZE_W-1:0] txa_req_size;
  logic [LANES*TXA_DATA_W-1:0] txa_req_wdata;
  logic [LANES*TXA_MASK_W-1:0] txa_req_mask;
  logic [LANES*TXA_TAG_W-1:0] txa_req_tag;
  logic [LANES-1:0] txa_rsp_valid;
  logic [LANES*TXA_TAG_W-1:0] txa_rsp_tag;
  logic [LANES*TXR_W-1:0] txa_rsp_status;
  logic [LANES*TXA_DATA_W-1:0] txa_rsp_rdata;
  logic ctl_active;
  logic ctl_susp;
  logic ctl_abort;
  logic ctl_hold;
  logic ctl_commit;
  logic ctl_owned;
  logic ctl_vrd_pending;
  logic ctl_abort_req;
  logic [ABR_W-1:0] ctl_abort_reason;
  logic ctl_clear_done;
  logic ad_valid;
  logic ad_ready;
  logic [PA_W-1:0] ad_addr;
  logic [PTE_VALUE_W-1:0] ad_cmp;
  logic [PTE_VALUE_W-1:0] ad_new;
  logic mp_req_valid;
  logic mp_req_ready;
  logic [REQOP_W-1:0] mp_req_op;
  logic [LINE_W-1:0] mp_req_line;
  logic [PORT_ID_W-1:0] mp_req_id;
  logic mp_wdat_valid;
  logic mp_wdat_ready;
  logic [BEAT_W-1:0] mp_wdat_data;
  logic mp_rsp_valid;
  logic [RSPOP_W-1:0] mp_rsp_op;
  logic [PORT_ID_W-1:0] mp_rsp_id;
  logic [BEAT_W-1:0] mp_rsp_data;
  logic mp_rsp_beat;
  logic mp_rsp_err;
  logic snp_valid;
  logic [SNPOP_W-1:0] snp_op;
  logic [LINE_W-1:0] snp_line;
  logic [AGENT_W-1:0] snp_src;
  logic snp_res_valid;
  logic snp_vrd_valid;
  logic [VRD_W-1:0] snp_vrd;
  logic [LINE_W-1:0] snp_chk_line;
  logic [AGENT_W-1:0] snp_chk_src;
  logic snp_retry_take;
  logic snp_data_valid;
  logic [BEAT_W-1:0] snp_data;

  skh_txset #(
      .CORE_ID(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .txa_req_valid_i(txa_req_valid),
      .txa_req_ready_o(txa_req_ready),
      .txa_req_store_i(txa_req_store),
      .txa_req_addr_i(txa_req_addr),
      .txa_req_size_i(txa_req_size),
      .txa_req_wdata_i(txa_req_wdata),
      .txa_req_mask_i(txa_req_mask),
      .txa_req_tag_i(txa_req_tag),
      .txa_rsp_valid_o(txa_rsp_valid),
      .txa_rsp_tag_o(txa_rsp_tag),
      .txa_rsp_status_o(txa_rsp_status),
      .txa_rsp_rdata_o(txa_rsp_rdata),
      .ctl_active_i(ctl_active),
      .ctl_susp_i(ctl_susp),
      .ctl_abort_i(ctl_abort),
      .ctl_hold_i(ctl_hold),
      .ctl_commit_i(ctl_commit),
      .ctl_holder_i(1'b0),
      .ctl_retry_ok_i(1'b0),
      .ctl_owned_o(ctl_owned),
      .ctl_vrd_pending_o(ctl_vrd_pending),
      .ctl_abort_req_o(ctl_abort_req),
      .ctl_abort_reason_o(ctl_abort_reason),
      .ctl_clear_done_o(ctl_clear_done),
      .ad_valid_i(ad_valid),
      .ad_ready_o(ad_ready),
      .ad_addr_i(ad_addr),
      .ad_cmp_i(ad_cmp),
      .ad_new_i(ad_new),
      .mp_req_valid_o(mp_req_valid),
      .mp_req_ready_i(mp_req_ready),
      .mp_req_op_o(mp_req_op),
      .mp_req_line_o(mp_req_line),
      .mp_req_id_o(mp_req_id),
      .mp_wdat_valid_o(mp_wdat_valid),
      .mp_wdat_ready_i(mp_wdat_ready),
      .mp_wdat_data_o(mp_wdat_data),
      .mp_rsp_valid_i(mp_rsp_valid),
      .mp_rsp_op_i(mp_rsp_op),
      .mp_rsp_id_i(mp_rsp_id),
      .mp_rsp_data_i(mp_rsp_data),
      .mp_rsp_beat_i(mp_rsp_beat),
      .mp_rsp_err_i(mp_rsp_err),
      .snp_valid_i(snp_valid),
      .snp_op_i(snp_op),
      .snp_line_i(snp_line),
      .snp_src_i(snp_src),
      .snp_vrd_valid_o(snp_vrd_valid),
      .snp_vrd_o(snp_vrd),
      .snp_res_valid_i(snp_res_valid),
      .snp_res_retry_i(1'b0),
      .snp_chk_line_o(snp_chk_line),
      .snp_chk_src_o(snp_chk_src),
      .snp_retry_take_o(snp_retry_take),
      .snp_data_valid_o(snp_data_valid),
      .snp_data_o(snp_data)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Home memory, filled with a pattern on first use
  logic [LINE_BITS-1:0] mem[logic [LINE_W-1:0]];

  function automatic logic [LINE_BITS-1:0] line_value(logic [LINE_W-1:0] line);
    if (!mem.exists(line)) begin
      logic [LINE_BITS-1:0] value;
      for (int w = 0; w < LINE_BITS / 32; w++) begin
        value[w*32+:32] = 32'(line) * 32'h9e3779b1 + 32'(w) * 32'h85ebca6b + 32'h1234567;
      end
      mem[line] = value;
    end
    return mem[line];
  endfunction

  function automatic logic [PTE_VALUE_W-1:0] word_of(logic [LINE_BITS-1:0] value,
                                                     logic [PA_W-1:0] addr);
    return value[addr[LINE_OFS_W-1:3]*64+:64];
  endfunction

  function automatic logic [LINE_W-1:0] line_of(logic [PA_W-1:0] addr);
    return addr[PA_W-1:LINE_OFS_W];
  endfunction

  // Simple home: ReadUnique answered with the line after a short delay,
  // WriteBack data taken into memory and acknowledged
  typedef struct {
    logic [PORT_ID_W-1:0] id;
    logic [LINE_W-1:0] line;
    int due;
  } job_t;

  job_t ru_jobs[$];
  job_t wb_jobs[$];
  job_t done_jobs[$];
  logic [LINE_W-1:0] ru_lines[$];
  logic hold_ru = 1'b0;
  logic hold_wdat = 1'b0;
  logic fail_line_on = 1'b0;
  logic [LINE_W-1:0] fail_line = '0;
  logic fail_beat1_only = 1'b0;
  int beat_gap = 0;
  int beat1_due = 0;
  int beat1_cycle = 0;
  logic beat1_owed = 1'b0;
  job_t ru_now;
  logic [LINE_BITS-1:0] ru_data;
  logic [BEAT_W-1:0] wb_low;
  logic wb_half = 1'b0;

  assign mp_req_ready  = 1'b1;
  assign mp_wdat_ready = ~hold_wdat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_rsp_valid <= 1'b0;
      mp_rsp_op <= RSP_DATA;
      mp_rsp_id <= '0;
      mp_rsp_data <= '0;
      mp_rsp_beat <= 1'b0;
      mp_rsp_err <= 1'b0;
    end else begin
      // Requests
      if (mp_req_valid && mp_req_ready) begin
        job_t job;
        job.id   = mp_req_id;
        job.line = mp_req_line;
        job.due  = cycle + $urandom_range(3, 24);
        if (mp_req_op == REQ_READ_UNIQUE) begin
          ru_jobs.push_back(job);
          ru_lines.push_back(mp_req_line);
        end else if (mp_req_op == REQ_WRITE_BACK) begin
          wb_jobs.push_back(job);
        end else begin
          fail($sformatf("request op %0d", mp_req_op));
        end
      end

      // WriteBack data, two beats a line in request order
      if (mp_wdat_valid && mp_wdat_ready) begin
        if (wb_jobs.size() == 0) begin
          fail("WriteBack data without a request");
        end else if (!wb_half) begin
          wb_low  = mp_wdat_data;
          wb_half = 1'b1;
        end else begin
          job_t job;
          job = wb_jobs.pop_front();
          mem[job.line] = {mp_wdat_data, wb_low};
          job.due = cycle + $urandom_range(2, 10);
          done_jobs.push_back(job);
          wb_half = 1'b0;
        end
      end

      // Responses, one beat a cycle. Beat 1 follows beat 0 after beat_gap
      // cycles, in which WriteBack-done beats may go between them.
      mp_rsp_valid <= 1'b0;
      if (beat1_owed && beat1_due <= cycle) begin
        mp_rsp_valid <= 1'b1;
        mp_rsp_op <= RSP_DATA;
        mp_rsp_id <= ru_now.id;
        mp_rsp_beat <= 1'b1;
        mp_rsp_data <= ru_data[BEAT_W+:BEAT_W];
        mp_rsp_err <= fail_line_on && ru_now.line == fail_line;
        beat1_owed = 1'b0;
        beat1_cycle = cycle;
      end else if (!beat1_owed && !hold_ru && ru_jobs.size() > 0 && ru_jobs[0].due <= cycle) begin
        ru_now  = ru_jobs.pop_front();
        ru_data = line_value(ru_now.line);
        mp_rsp_valid <= 1'b1;
        mp_rsp_op <= RSP_DATA;
        mp_rsp_id <= ru_now.id;
        mp_rsp_beat <= 1'b0;
        mp_rsp_data <= ru_data[0+:BEAT_W];
        mp_rsp_err <= fail_line_on && !fail_beat1_only && ru_now.line == fail_line;
        beat1_owed = 1'b1;
        beat1_due = cycle + 1 + beat_gap;
      end else if (done_jobs.size() > 0 && done_jobs[0].due <= cycle) begin
        job_t job;
        job = done_jobs.pop_front();
        mp_rsp_valid <= 1'b1;
        mp_rsp_op <= RSP_WB_DONE;
        mp_rsp_id <= job.id;
        mp_rsp_beat <= 1'b0;
        mp_rsp_err <= 1'b0;
      end
    end
  end

  // Lane answers by tag
  logic rsp_got[16];
  logic [TXR_W-1:0] rsp_status[16];
  logic [TXA_DATA_W-1:0] rsp_rdata[16];
  logic [15:0] tag_busy = '0;

  // Transfers, abort requests and ownership
  int transfers = 0;
  int ad_writes = 0;
  int ad_mismatches = 0;
  int abort_reqs = 0;
  logic [ABR_W-1:0] abort_reason = ABR_NONE;
  logic watch_owned = 1'b0;
  logic rise_pending = 1'b0;
  logic rose_after_write = 1'b0;
  int mset_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < LANES; h++) begin
        if (txa_rsp_valid[h]) begin
          logic [TXA_TAG_W-1:0] tag;
          tag = txa_rsp_tag[h*TXA_TAG_W+:TXA_TAG_W];
          if (!tag_busy[tag] || rsp_got[tag]) begin
            fail($sformatf("answer for tag %0d, which is not outstanding", tag));
          end
          rsp_got[tag] = 1'b1;
          rsp_status[tag] = txa_rsp_status[h*TXR_W+:TXR_W];
          rsp_rdata[tag] = txa_rsp_rdata[h*TXA_DATA_W+:TXA_DATA_W];
        end
      end

      if (ctl_abort_req) begin
        abort_reqs++;
        abort_reason = ctl_abort_reason;
      end

      if (dut.ws_mset) mset_count++;

      // Ownership must read low from the cycle after a transfer is taken
      // through the cycle of its write or mismatch
      if (rise_pending) begin
        rose_after_write = ctl_owned;
        rise_pending = 1'b0;
      end
      if (watch_owned && ctl_owned) fail("ownership shown while a transfer is in flight");
      if (dut.ad_write && dut.es_done) begin
        ad_writes++;
        watch_owned  = 1'b0;
        rise_pending = 1'b1;
      end
      if (dut.ad_mismatch) begin
        ad_mismatches++;
        watch_owned = 1'b0;
      end
      if (ad_valid && ad_ready) begin
        transfers++;
        watch_owned = 1'b1;
      end
      if (ctl_abort) watch_owned = 1'b0;
    end
    cycle <= cycle + 1;
  end

  // Steps
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  int next_tag = 0;

  task automatic access (input logic store, input logic [PA_W-1:0] addr, input logic [1:0] size,
                         input logic [TXA_DATA_W-1:0] wdata, input logic [TXA_MASK_W-1:0] mask,
                         output logic [TXA_TAG_W-1:0] tag);
    int waited = 0;
    logic taken;
    tag = TXA_TAG_W'(next_tag);
    next_tag++;
    if (tag_busy[tag]) fail($sformatf("tag %0d reused while outstanding", tag));
    tag_busy[tag] = 1'b1;
    rsp_got[tag] = 1'b0;
    txa_req_valid = 2'b01;
    txa_req_store = {1'b0, store};
    txa_req_addr[0+:PA_W] = addr;
    txa_req_size[0+:TXA_SIZE_W] = size;
    txa_req_wdata[0+:TXA_DATA_W] = wdata;
    txa_req_mask[0+:TXA_MASK_W] = mask;
    txa_req_tag[0+:TXA_TAG_W] = tag;
    do begin
      @(posedge clk);
      taken = txa_req_ready[0];
      waited++;
    end while (!taken && waited < TIMEOUT);
    #1 txa_req_valid = 2'b00;
  endtask

  task automatic answer(input logic [TXA_TAG_W-1:0] tag, output logic [TXR_W-1:0] status,
                        output logic [TXA_DATA_W-1:0] rdata);
    int waited = 0;
    while (!rsp_got[tag] && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    if (!rsp_got[tag]) fail($sformatf("no answer for tag %0d", tag));
    status = rsp_status[tag];
    rdata = rsp_rdata[tag];
    tag_busy[tag] = 1'b0;
  endtask

  task automatic store(input logic [PA_W-1:0] addr, input logic [TXA_DATA_W-1:0] wdata,
                       input logic [TXA_MASK_W-1:0] mask);
    logic [TXA_TAG_W-1:0] tag;
    logic [TXR_W-1:0] status;
    logic [TXA_DATA_W-1:0] rdata;
    access (1'b1, addr, 2'd3, wdata, mask, tag);
    answer(tag, status, rdata);
    if (status != TXR_STORED) fail($sformatf("store to %h answered %0d", addr, status));
  endtask

  // An 8-byte load of a line in the write set, answered with its data
  task automatic check_word(input logic [PA_W-1:0] addr, input logic [TXA_DATA_W-1:0] expected);
    logic [TXA_TAG_W-1:0] tag;
    logic [TXR_W-1:0] status;
    logic [TXA_DATA_W-1:0] rdata;
    access (1'b0, addr, 2'd3, '0, '0, tag);
    answer(tag, status, rdata);
    if (status != TXR_DATA || rdata != expected) begin
      fail($sformatf(
           "load of %h answered %0d with %h, expected DATA %h", addr, status, rdata, expected));
    end
  endtask

  // Hand one transfer over, without waiting for its compare. Ready is
  // sampled at the clock edge, as the unit sees it, here and in access.
  // Read a step after the edge, it could be read before the same-cycle
  // store lowered its valid in that step, and Verilator then offered the
  // transfer for one cycle more, so the unit took it twice.
  task automatic transfer(input logic [PA_W-1:0] addr, input logic [PTE_VALUE_W-1:0] cmp,
                          input logic [PTE_VALUE_W-1:0] value);
    int waited = 0;
    logic taken;
    ad_valid = 1'b1;
    ad_addr  = addr;
    ad_cmp   = cmp;
    ad_new   = value;
    do begin
      @(posedge clk);
      taken = ad_ready;
      waited++;
    end while (!taken && waited < TIMEOUT);
    if (!taken) fail("transfer never taken");
    #1 ad_valid = 1'b0;
  endtask

  task automatic wait_owned();
    int waited = 0;
    while (!ctl_owned && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    if (!ctl_owned) fail("lines never owned");
  endtask

  // Transactions, driven as the controller does
  task automatic tx_begin();
    abort_reqs = 0;
    ctl_active = 1'b1;
    tick();
  endtask

  task automatic tx_abort();
    ctl_active = 1'b0;
    ctl_susp   = 1'b0;
    ctl_abort  = 1'b1;
    tick();
    ctl_abort = 1'b0;
    while (!ctl_clear_done) tick();
    tick();
  endtask

  // The decision is taken from ownership in one cycle, and the commit
  // follows in the next with the snoop check held in both
  task automatic tx_commit();
    int waited = 0;
    while (!(ctl_owned && !ctl_vrd_pending) && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    if (!ctl_owned) begin
      fail("commit never ready");
      return;
    end
    if (abort_reqs != 0) fail("commit decision after an abort request");
    ctl_hold = 1'b1;
    tick();
    ctl_commit = 1'b1;
    tick();
    ctl_commit = 1'b0;
    ctl_hold   = 1'b0;
    ctl_active = 1'b0;
    while (!ctl_clear_done) tick();
    tick();
  endtask

  // Wait until every committed line is back in memory
  task automatic drain();
    int quiet = 0;
    int waited = 0;
    while (quiet < QUIET && waited < TIMEOUT) begin
      tick();
      waited++;
      if (mp_req_valid || mp_wdat_valid || wb_jobs.size() != 0 || done_jobs.size() != 0 || ru_jobs.size() != 0) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    if (quiet < QUIET) fail("write set never drained");
  endtask

  task automatic wait_abort_req(input logic [ABR_W-1:0] reason);
    int waited = 0;
    while (abort_reqs == 0 && waited < 200) begin
      tick();
      waited++;
    end
    if (abort_reqs == 0) fail($sformatf("no abort request, expected reason %0d", reason));
    else if (abort_reason != reason)
      fail($sformatf("abort reason %0d, expected %0d", abort_reason, reason));
  endtask

  function automatic void check_line(logic [LINE_W-1:0] line, logic [LINE_BITS-1:0] expected);
    if (mem[line] != expected) begin
      fail($sformatf("line %h holds %h, expected %h", line, mem[line], expected));
    end
  endfunction

  // Put a PTE value into memory and return the line as it then is
  function automatic logic [LINE_BITS-1:0] set_pte(logic [PA_W-1:0] addr,
                                                   logic [PTE_VALUE_W-1:0] value);
    logic [LINE_BITS-1:0] line;
    line = line_value(line_of(addr));
    line[addr[LINE_OFS_W-1:3]*64+:64] = value;
    mem[line_of(addr)] = line;
    return line;
  endfunction

  function automatic logic [LINE_BITS-1:0] put_word(
      logic [LINE_BITS-1:0] line, logic [PA_W-1:0] addr, logic [63:0] data, logic [7:0] mask);
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) line[addr[LINE_OFS_W-1:3]*64+b*8+:8] = data[b*8+:8];
    end
    return line;
  endfunction

  localparam logic [63:0] PTE_BASE = 64'h0000_0000_2345_600f;
  localparam logic [63:0] ACCESSED = 64'(1) << PTE_A;
  localparam logic [63:0] DIRTY = 64'(1) << PTE_D;

  int cases = 0;

  // A clean match: the line comes in by ReadUnique and gets the new value
  task automatic case_match();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    addr = 48'h0000_1000_0048;
    expected = set_pte(addr, PTE_BASE);
    tx_begin();
    transfer(addr, PTE_BASE, PTE_BASE | ACCESSED | DIRTY);
    wait_owned();
    if (abort_reqs != 0) fail("match: abort request");
    if (ru_lines.size() == 0 || ru_lines[$] != line_of(addr))
      fail("match: no ReadUnique for the line");
    check_word(addr, PTE_BASE | ACCESSED | DIRTY);
    tx_commit();
    drain();
    check_line(line_of(addr), put_word(expected, addr, PTE_BASE | ACCESSED | DIRTY, 8'hff));
    cases++;
  endtask

  // A mismatch asks for the A/D-conflict abort and writes nothing
  task automatic case_mismatch();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    int writes;
    int msets;
    addr = 48'h0000_1000_0090;
    expected = set_pte(addr, PTE_BASE | ACCESSED);
    writes = ad_writes;
    msets = mset_count;
    tx_begin();
    transfer(addr, PTE_BASE, PTE_BASE | ACCESSED | DIRTY);
    wait_abort_req(ABR_AD_CONFLICT);
    if (ad_writes != writes || mset_count != msets) fail("mismatch: bytes written");
    if (ctl_owned) fail("mismatch: ownership shown with the abort request pending");
    tx_abort();
    drain();
    check_line(line_of(addr), expected);
    cases++;
  endtask

  // Own stores to the PTE's bytes and to other bytes of the line come first,
  // and a store taken after the transfer lands after its write
  task automatic case_own_stores();
    logic [PA_W-1:0] addr;
    logic [PA_W-1:0] other;
    logic [LINE_BITS-1:0] expected;
    logic [63:0] seen;
    addr = 48'h0000_1000_00e8;
    other = 48'h0000_1000_00c0;
    expected = set_pte(addr, PTE_BASE);
    tx_begin();
    store(other, 64'h1111_2222_3333_4444, 8'hf0);
    expected = put_word(expected, other, 64'h1111_2222_3333_4444, 8'hf0);
    store(addr, 64'h0000_0000_0000_5a00, 8'h02);
    expected = put_word(expected, addr, 64'h0000_0000_0000_5a00, 8'h02);
    wait_owned();
    seen = word_of(expected, addr);
    transfer(addr, seen, seen | ACCESSED);
    store(addr, 64'h7700_0000_0000_0000, 8'h80);
    wait_owned();
    if (abort_reqs != 0) fail("own stores: abort request");
    expected = put_word(expected, addr, seen | ACCESSED, 8'hff);
    expected = put_word(expected, addr, 64'h7700_0000_0000_0000, 8'h80);
    check_word(addr, word_of(expected, addr));
    tx_commit();
    drain();
    check_line(line_of(addr), expected);
    cases++;
  endtask

  // An own store that changed the PTE makes the memory value a mismatch
  task automatic case_own_store_mismatch();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    int msets;
    addr = 48'h0000_1000_0118;
    expected = set_pte(addr, PTE_BASE);
    tx_begin();
    store(addr, 64'h0000_0000_ff00_0000, 8'h08);
    wait_owned();
    msets = mset_count;
    transfer(addr, PTE_BASE, PTE_BASE | ACCESSED);
    wait_abort_req(ABR_AD_CONFLICT);
    if (mset_count != msets) fail("own store mismatch: bytes written");
    tx_abort();
    drain();
    check_line(line_of(addr), expected);
    cases++;
  endtask

  // Stores covering all eight bytes still leave the compare waiting for
  // the line to be owned
  task automatic case_covered_before_fill();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    int writes;
    int waited;
    addr = 48'h0000_1000_0160;
    expected = set_pte(addr, PTE_BASE | ACCESSED);
    hold_ru = 1'b1;
    writes = ad_writes;
    tx_begin();
    store(addr, PTE_BASE | 64'h100, 8'hff);
    transfer(addr, PTE_BASE | 64'h100, PTE_BASE | 64'h100 | DIRTY);
    wait_cycles(40);
    if (ad_writes != writes) fail("covered: write before the line is owned");
    if (ctl_owned) fail("covered: ownership shown before the fill");
    hold_ru = 1'b0;
    waited  = 0;
    while (ad_writes == writes && waited < 200) begin
      tick();
      waited++;
    end
    if (ad_writes == writes) fail("covered: no write after the fill");
    wait_owned();
    if (abort_reqs != 0) fail("covered: abort request");
    expected = put_word(expected, addr, PTE_BASE | 64'h100 | DIRTY, 8'hff);
    tx_commit();
    drain();
    check_line(line_of(addr), expected);
    cases++;
  endtask

  // A transfer into a full write set finds its line there, and one more
  // line aborts with the write-capacity reason
  task automatic case_capacity();
    logic [PA_W-1:0] addr;
    int requests;
    logic [LINE_BITS-1:0] expected;
    tx_begin();
    for (int i = 0; i < WSET_LINES; i++) begin
      store(48'h0000_2000_0000 + 48'(i) * 64, 64'(i), 8'h01);
    end
    wait_owned();
    addr = 48'h0000_2000_0000 + 48'd5 * 64 + 48'd16;
    expected = line_value(line_of(addr));
    transfer(addr, word_of(expected, addr), word_of(expected, addr) | ACCESSED);
    wait_owned();
    if (abort_reqs != 0) fail("capacity: abort for a line already held");
    tick();
    if (!rose_after_write) fail("capacity: ownership did not return in the cycle after the write");
    check_word(addr, word_of(expected, addr) | ACCESSED);
    requests = ru_lines.size();
    transfer(48'h0000_2000_0000 + 48'd40 * 64, 64'h0, 64'h40);
    wait_abort_req(ABR_WRITE_CAP);
    wait_cycles(20);
    if (ru_lines.size() != requests) fail("capacity: ReadUnique for the 33rd line");
    tx_abort();
    drain();
    cases++;
  endtask

  // An abort while the transfer's ReadUnique is out leaves an orphan, which
  // the next transaction's transfer to the same line waits for
  task automatic case_abort_outstanding();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    int requests;
    int writes;
    int waited;
    addr = 48'h0000_3000_0010;
    expected = set_pte(addr, PTE_BASE);
    hold_ru = 1'b1;
    requests = ru_lines.size();
    writes = ad_writes;
    tx_begin();
    transfer(addr, PTE_BASE, PTE_BASE | ACCESSED);
    waited = 0;
    while (ru_lines.size() == requests && waited < 100) begin
      tick();
      waited++;
    end
    if (ru_lines.size() == requests) fail("abort outstanding: no ReadUnique");
    wait_cycles(5);
    tx_abort();
    if (abort_reqs != 0 || ad_writes != writes)
      fail("abort outstanding: transfer acted after the abort");

    // The new transaction's transfer waits for the orphan
    tx_begin();
    transfer(addr, PTE_BASE, PTE_BASE | DIRTY);
    wait_cycles(20);
    if (ru_lines.size() != requests + 1)
      fail("abort outstanding: second ReadUnique while the orphan waits");
    if (ctl_owned) fail("abort outstanding: ownership shown while the transfer waits");
    hold_ru = 1'b0;
    wait_owned();
    if (ru_lines.size() != requests + 2) fail("abort outstanding: no ReadUnique after the orphan");
    if (abort_reqs != 0) fail("abort outstanding: abort request in the new transaction");
    tx_commit();
    drain();
    check_line(line_of(addr), put_word(expected, addr, PTE_BASE | DIRTY, 8'hff));
    cases++;
  endtask

  // A transfer to a committed line waits for its WriteBack, then compares
  // with the committed value
  task automatic case_committed_line();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    int writes;
    addr = 48'h0000_3000_0238;
    expected = set_pte(addr, PTE_BASE);
    tx_begin();
    store(addr, 64'h0000_0000_0000_00c0, 8'h01);
    expected  = put_word(expected, addr, 64'h0000_0000_0000_00c0, 8'h01);
    hold_wdat = 1'b1;
    tx_commit();
    writes = ad_writes;
    tx_begin();
    transfer(addr, word_of(expected, addr), word_of(expected, addr) | 64'h100);
    wait_cycles(30);
    if (ad_writes != writes) fail("committed line: transfer wrote before the WriteBack");
    if (ctl_owned) fail("committed line: ownership shown while the transfer waits");
    hold_wdat = 1'b0;
    wait_owned();
    if (abort_reqs != 0) fail("committed line: abort request");
    expected = put_word(expected, addr, word_of(expected, addr) | 64'h100, 8'hff);
    tx_commit();
    drain();
    check_line(line_of(addr), expected);
    cases++;
  endtask

  // A store offered in the same cycle as the transfer is taken first
  task automatic case_same_cycle();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    logic [63:0] seen;
    addr = 48'h0000_3000_0300;
    expected = set_pte(addr, PTE_BASE);
    expected = put_word(expected, addr, 64'h55, 8'h01);
    seen = word_of(expected, addr);
    tx_begin();
    fork
      store(addr, 64'h55, 8'h01);
      transfer(addr, seen, seen | ACCESSED);
    join
    wait_owned();
    if (abort_reqs != 0) fail("same cycle: abort request");
    expected = put_word(expected, addr, seen | ACCESSED, 8'hff);
    tx_commit();
    drain();
    check_line(line_of(addr), expected);
    cases++;
  endtask

  // One snoop from another core's data cache, and its merged result once
  // the verdict is in. The set always has room for one snoop.
  task automatic snoop(input logic [SNPOP_W-1:0] op, input logic [LINE_W-1:0] line,
                       output logic [VRD_W-1:0] verdict);
    int waited = 0;
    snp_valid = 1'b1;
    snp_op = op;
    snp_line = line;
    snp_src = AGENT_W'(AGENT_DCACHE_BASE + 1);
    tick();
    snp_valid = 1'b0;
    while (!snp_vrd_valid && waited < TIMEOUT) begin
      tick();
      waited++;
    end
    if (!snp_vrd_valid) fail("no snoop verdict");
    verdict = snp_vrd;
    tick();
    snp_res_valid = 1'b1;
    tick();
    snp_res_valid = 1'b0;
  endtask

  // A snoop that hits the transfer's line is a conflict, as for any
  // speculative line, and the transaction leaves memory alone
  task automatic case_snoop();
    logic [PA_W-1:0] addr;
    logic [LINE_BITS-1:0] expected;
    logic [VRD_W-1:0] verdict;
    addr = 48'h0000_3000_0408;
    expected = set_pte(addr, PTE_BASE);
    tx_begin();
    transfer(addr, PTE_BASE, PTE_BASE | ACCESSED);
    wait_owned();
    snoop(SNP_ONCE, line_of(addr), verdict);
    if (verdict != VRD_NONE) fail($sformatf("snoop: SnpOnce verdict %0d", verdict));
    if (abort_reqs != 0) fail("snoop: abort request after SnpOnce");
    snoop(SNP_SHARED, line_of(addr), verdict);
    if (verdict != VRD_CONFLICT) fail($sformatf("snoop: SnpShared verdict %0d", verdict));
    wait_abort_req(ABR_CONFLICT);
    tx_abort();
    drain();
    check_line(line_of(addr), expected);
    cases++;
  endtask

  // A ReadUnique answered with the error flag aborts with the memory-error
  // reason, and the transfer writes nothing
  task automatic case_mem_error();
    logic [PA_W-1:0] addr;
    int writes;
    int mismatches;
    addr = 48'h0000_3000_0510;
    void'(set_pte(addr, PTE_BASE));
    fail_line_on = 1'b1;
    fail_line = line_of(addr);
    writes = ad_writes;
    mismatches = ad_mismatches;
    tx_begin();
    transfer(addr, PTE_BASE, PTE_BASE | ACCESSED);
    wait_abort_req(ABR_MEM_ERROR);
    wait_cycles(10);
    if (ad_writes != writes || ad_mismatches != mismatches) fail("memory error: transfer compared");
    tx_abort();
    fail_line_on = 1'b0;
    drain();
    cases++;
  endtask

  // A load that needs fill bytes of a written line waits for the whole
  // ReadUnique response. Beat 0 comes back clean and beat 1 some cycles later
  // with the error, so the load must be answered ABORTED, never with beat 0's
  // bytes, and not before beat 1 is in.
  task automatic case_split_error();
    logic [PA_W-1:0] addr;
    logic [TXA_TAG_W-1:0] tag;
    logic [TXR_W-1:0] status;
    logic [TXA_DATA_W-1:0] rdata;
    int gaps[3] = '{1, 3, 5};
    foreach (gaps[g]) begin
      addr = 48'h0000_3400_0000 + 48'(g) * 48'h40;
      fail_line_on = 1'b1;
      fail_beat1_only = 1'b1;
      fail_line = line_of(addr);
      beat_gap = gaps[g];
      hold_ru = 1'b1;
      tx_begin();
      store(addr + 8, 64'h0123_4567_89ab_cdef, 8'hff);
      access (1'b0, addr, 2'd3, '0, '0, tag);
      wait_cycles(6);
      if (rsp_got[tag]) fail("split error: load answered before the fill");
      hold_ru = 1'b0;
      answer(tag, status, rdata);
      if (beat1_owed || cycle <= beat1_cycle) begin
        fail($sformatf("split error, gap %0d: load answered before beat 1", gaps[g]));
      end
      if (status != TXR_ABORTED || rdata != '0) begin
        fail($sformatf("split error, gap %0d: load answered %0d with %h, expected ABORTED",
                       gaps[g], status, rdata));
      end
      wait_abort_req(ABR_MEM_ERROR);
      tx_abort();
      fail_line_on = 1'b0;
      fail_beat1_only = 1'b0;
      beat_gap = 0;
      drain();
    end
    cases++;
  endtask

  // Back-to-back transfers to two PTEs of one line and one of another
  task automatic case_several();
    logic [PA_W-1:0] first;
    logic [PA_W-1:0] second;
    logic [PA_W-1:0] third;
    logic [LINE_BITS-1:0] expected_a;
    logic [LINE_BITS-1:0] expected_b;
    first = 48'h0000_4000_0000;
    second = 48'h0000_4000_0038;
    third = 48'h0000_4000_1020;
    expected_a = set_pte(first, PTE_BASE);
    expected_a = set_pte(second, PTE_BASE | 64'h400);
    expected_b = set_pte(third, PTE_BASE | 64'h800);
    tx_begin();
    transfer(first, PTE_BASE, PTE_BASE | ACCESSED);
    transfer(second, PTE_BASE | 64'h400, PTE_BASE | 64'h400 | ACCESSED | DIRTY);
    transfer(third, PTE_BASE | 64'h800, PTE_BASE | 64'h800 | ACCESSED);
    wait_owned();
    if (abort_reqs != 0) fail("several: abort request");
    expected_a = put_word(expected_a, first, PTE_BASE | ACCESSED, 8'hff);
    expected_a = put_word(expected_a, second, PTE_BASE | 64'h400 | ACCESSED | DIRTY, 8'hff);
    expected_b = put_word(expected_b, third, PTE_BASE | 64'h800 | ACCESSED, 8'hff);
    tx_commit();
    drain();
    check_line(line_of(first), expected_a);
    check_line(line_of(third), expected_b);
    cases++;
  endtask

  // Suspension
  int ru_sent = 0;

  always @(posedge clk) begin
    if (rst_n && mp_req_valid && mp_req_ready && mp_req_op == REQ_READ_UNIQUE) ru_sent++;
  end

  function automatic int read_set_lines();
    return $countones(dut.u_rset.valid_q);
  endfunction

  // Both lanes in one cycle, lane 0 a store and lane 1 a load
  task automatic access_pair(input logic [PA_W-1:0] store_addr, input logic [PA_W-1:0] load_addr,
                             output logic [TXA_TAG_W-1:0] store_tag,
                             output logic [TXA_TAG_W-1:0] load_tag);
    int waited = 0;
    logic taken;
    store_tag = TXA_TAG_W'(next_tag);
    load_tag  = TXA_TAG_W'(next_tag + 1);
    next_tag += 2;
    tag_busy[store_tag] = 1'b1;
    tag_busy[load_tag] = 1'b1;
    rsp_got[store_tag] = 1'b0;
    rsp_got[load_tag] = 1'b0;
    txa_req_valid = 2'b11;
    txa_req_store = 2'b01;
    txa_req_addr = {load_addr, store_addr};
    txa_req_size = {2'd3, 2'd3};
    txa_req_wdata = {64'd0, 64'h1111_2222_3333_4444};
    txa_req_mask = {8'h00, 8'hff};
    txa_req_tag = {load_tag, store_tag};
    do begin
      @(posedge clk);
      taken = txa_req_ready[0];
      waited++;
    end while (!taken && waited < TIMEOUT);
    #1 txa_req_valid = 2'b00;
  endtask

  task automatic expect_status(input logic [TXA_TAG_W-1:0] tag, input logic [TXR_W-1:0] expected,
                               input string what);
    logic [TXR_W-1:0] status;
    logic [TXA_DATA_W-1:0] rdata;
    answer(tag, status, rdata);
    if (status != expected) fail($sformatf("%s: answered %0d, expected %0d", what, status, expected));
  endtask

  // A store taken in the SUSPEND cycle enters the write set. A load taken
  // after it is answered ABORTED, inserts nothing and asks for the
  // suspend-rule abort, and a second one asks for nothing more.
  task automatic case_susp_edge();
    logic [PA_W-1:0] first;
    logic [PA_W-1:0] second;
    logic [LINE_BITS-1:0] first_line;
    logic [LINE_BITS-1:0] second_line;
    logic [TXA_TAG_W-1:0] tag;
    logic [TXA_TAG_W-1:0] late_tag;
    int lines;
    int sent;
    first = 48'h0000_5000_0040;
    second = 48'h0000_5000_1080;
    first_line = line_value(line_of(first));
    second_line = line_value(line_of(second));
    tx_begin();
    store(first, 64'h77, 8'h01);
    first_line = put_word(first_line, first, 64'h77, 8'h01);
    sent = ru_sent;
    access (1'b1, second, 2'd3, 64'h0102_0304_0506_0708, 8'hff, tag);
    ctl_susp = 1'b1;
    expect_status(tag, TXR_STORED, "store in the SUSPEND cycle");
    second_line = put_word(second_line, second, 64'h0102_0304_0506_0708, 8'hff);
    wait_cycles(4);
    if (abort_reqs != 0) fail("store in the SUSPEND cycle asked for an abort");
    if (ru_sent != sent + 1) fail("store in the SUSPEND cycle sent no ReadUnique");
    ctl_susp = 1'b0;
    check_word(second, 64'h0102_0304_0506_0708);
    tx_commit();
    drain();
    check_line(line_of(first), first_line);
    check_line(line_of(second), second_line);

    tx_begin();
    store(first, 64'h88, 8'h01);
    ctl_susp = 1'b1;
    lines = read_set_lines();
    access (1'b0, first, 2'd3, '0, '0, tag);
    access (1'b0, first + 8, 2'd3, '0, '0, late_tag);
    expect_status(tag, TXR_ABORTED, "load while suspended");
    expect_status(late_tag, TXR_ABORTED, "second load while suspended");
    wait_abort_req(ABR_SUSPEND);
    wait_cycles(4);
    if (abort_reqs != 1) fail($sformatf("%0d abort requests while suspended, expected 1", abort_reqs));
    if (read_set_lines() != lines) fail("load while suspended entered the read set");
    tx_abort();
    drain();
    check_line(line_of(first), first_line);
    check_line(line_of(second), second_line);
    cases++;
  endtask

  // Both lanes taken in one cycle while suspended: both ABORTED, one abort
  // request, no line allocated or fetched
  task automatic case_susp_pair();
    logic [PA_W-1:0] first;
    logic [PA_W-1:0] second;
    logic [TXA_TAG_W-1:0] store_tag;
    logic [TXA_TAG_W-1:0] load_tag;
    int sent;
    int lines;
    first = 48'h0000_5100_0000;
    second = 48'h0000_5100_2000;
    tx_begin();
    store(first, 64'h99, 8'h01);
    ctl_susp = 1'b1;
    wait_cycles(2);
    sent = ru_sent;
    lines = read_set_lines();
    access_pair(second, first, store_tag, load_tag);
    expect_status(store_tag, TXR_ABORTED, "lane 0 store while suspended");
    expect_status(load_tag, TXR_ABORTED, "lane 1 load while suspended");
    wait_abort_req(ABR_SUSPEND);
    wait_cycles(4);
    if (abort_reqs != 1) fail($sformatf("pair: %0d abort requests, expected 1", abort_reqs));
    if (ru_sent != sent) fail("pair: store while suspended sent a ReadUnique");
    if (read_set_lines() != lines) fail("pair: load while suspended entered the read set");
    tx_abort();
    drain();
    cases++;
  endtask

  // Accesses taken before SUSPEND and still queued behind a load that waits
  // for its fill run as a live transaction's. After RESUME the transaction
  // goes on and commits all of them.
  task automatic case_susp_queued();
    logic [PA_W-1:0] waiting;
    logic [PA_W-1:0] other;
    logic [PA_W-1:0] late;
    logic [LINE_BITS-1:0] expected;
    logic [LINE_BITS-1:0] other_expected;
    logic [LINE_BITS-1:0] late_expected;
    logic [TXA_TAG_W-1:0] load_tag;
    logic [TXA_TAG_W-1:0] store_tag;
    logic [TXR_W-1:0] status;
    logic [TXA_DATA_W-1:0] rdata;
    waiting = 48'h0000_5200_0010;
    other = 48'h0000_5200_3008;
    late = 48'h0000_5200_4000;
    expected = line_value(line_of(waiting));
    other_expected = line_value(line_of(other));
    late_expected = line_value(line_of(late));
    hold_ru = 1'b1;
    tx_begin();
    store(waiting, 64'h00ab, 8'h01);
    expected = put_word(expected, waiting, 64'h00ab, 8'h01);
    access (1'b0, waiting, 2'd3, '0, '0, load_tag);
    access (1'b1, other, 2'd3, 64'h5555, 8'h03, store_tag);
    ctl_susp = 1'b1;
    wait_cycles(6);
    if (rsp_got[load_tag] || rsp_got[store_tag]) fail("queued: answered before the fill");
    hold_ru = 1'b0;
    answer(load_tag, status, rdata);
    if (status != TXR_DATA || rdata != word_of(expected, waiting)) begin
      fail($sformatf("queued: load answered %0d with %h", status, rdata));
    end
    expect_status(store_tag, TXR_STORED, "queued store");
    other_expected = put_word(other_expected, other, 64'h5555, 8'h03);
    wait_cycles(4);
    if (abort_reqs != 0) fail("queued: abort request while suspended");
    ctl_susp = 1'b0;
    store(late, 64'h66, 8'h80);
    late_expected = put_word(late_expected, late, 64'h66, 8'h80);
    tx_commit();
    drain();
    check_line(line_of(waiting), expected);
    check_line(line_of(other), other_expected);
    check_line(line_of(late), late_expected);
    cases++;
  endtask

  // An access taken in the RESUME cycle is still refused, and a snoop that
  // conflicts with a suspended transaction aborts it as a running one
  task automatic case_susp_resume_cycle();
    logic [PA_W-1:0] addr;
    logic [TXA_TAG_W-1:0] tag;
    logic [VRD_W-1:0] verdict;
    addr = 48'h0000_5300_0000;
    tx_begin();
    check_word_cache(addr);
    ctl_susp = 1'b1;
    wait_cycles(3);
    snoop(SNP_UNIQUE, line_of(addr), verdict);
    if (verdict != VRD_CONFLICT) fail($sformatf("suspended: SnpUnique verdict %0d", verdict));
    wait_abort_req(ABR_CONFLICT);
    tx_abort();
    drain();

    tx_begin();
    ctl_susp = 1'b1;
    wait_cycles(3);
    access (1'b0, addr, 2'd3, '0, '0, tag);
    ctl_susp = 1'b0;
    expect_status(tag, TXR_ABORTED, "load in the RESUME cycle");
    wait_abort_req(ABR_SUSPEND);
    tx_abort();
    drain();
    cases++;
  endtask

  task automatic check_word_cache(input logic [PA_W-1:0] addr);
    logic [TXA_TAG_W-1:0] tag;
    access (1'b0, addr, 2'd3, '0, '0, tag);
    expect_status(tag, TXR_CACHE, "load of a line outside the write set");
  endtask

  initial begin
    txa_req_valid = '0;
    txa_req_store = '0;
    txa_req_addr = '0;
    txa_req_size = '0;
    txa_req_wdata = '0;
    txa_req_mask = '0;
    txa_req_tag = '0;
    ctl_active = 1'b0;
    ctl_susp = 1'b0;
    ctl_abort = 1'b0;
    ctl_hold = 1'b0;
    ctl_commit = 1'b0;
    ad_valid = 1'b0;
    ad_addr = '0;
    ad_cmp = '0;
    ad_new = '0;
    snp_valid = 1'b0;
    snp_op = SNP_ONCE;
    snp_line = '0;
    snp_src = '0;
    snp_res_valid = 1'b0;
    for (int t = 0; t < 16; t++) rsp_got[t] = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    wait_cycles(4);

    case_match();
    case_mismatch();
    case_own_stores();
    case_own_store_mismatch();
    case_covered_before_fill();
    case_capacity();
    case_abort_outstanding();
    case_committed_line();
    case_several();
    case_same_cycle();
    case_snoop();
    case_mem_error();
    case_split_error();
    case_susp_edge();
    case_susp_pair();
    case_susp_queued();
    case_susp_resume_cycle();

    if (transfers != 16) fail($sformatf("%0d transfers taken, expected 16", transfers));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_txset: %0d cases, %0d transfers, %0d written, %0d mismatched", cases,
             transfers, ad_writes, ad_mismatches);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
