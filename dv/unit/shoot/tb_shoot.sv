// Unit testbench of skh_shoot
`ifndef TB_CORES
`define TB_CORES 8
`endif

module tb_shoot;

  `include "skh_defs.vh"

  localparam int CORES = `TB_CORES;
  localparam int TARGETS = CORES + 2;
  localparam int L2_TARGET = CORES;
  localparam int WALK_TARGET = CORES + 1;
  localparam int DIRECTED_ROUNDS = 20;
  localparam int RANDOM_CYCLES = 40000;
  localparam int RESET_GAP = 3000;
  localparam int MAX_ANSWER_DELAY = 24;
  localparam int WATCHDOG = 200000;

  // Target answer delays are drawn per target kind, so the last answer to
  // arrive changes from command to command.
  localparam int L1_MIN_DELAY = 3;
  localparam int L2_MIN_DELAY = 3;
  localparam int WALK_MIN_DELAY = 1;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CORES-1:0] sd_req_valid;
  wire [CORES-1:0] sd_req_ready;
  logic [CORES*SDT_W-1:0] sd_req_type;
  logic [CORES-1:0] sd_req_virt;
  logic [CORES*VMID_W-1:0] sd_req_vmid;
  logic [CORES*ASID_W-1:0] sd_req_asid;
  logic [CORES*VA_W-1:0] sd_req_addr;
  wire [CORES-1:0] sd_ack_valid;
  wire [CORES-1:0] sd_ack_err;
  wire inv_valid;
  wire [SDC_W-1:0] inv_cmd;
  wire [SD_TAG_W-1:0] inv_tag;
  logic [CORES-1:0] l1_inv_done;
  logic [CORES*SD_TAG_W-1:0] l1_inv_done_tag;
  logic l2_inv_done;
  logic [SD_TAG_W-1:0] l2_inv_done_tag;
  logic walk_inv_done;
  logic [SD_TAG_W-1:0] walk_inv_done_tag;

  skh_shoot #(
      .CORES(CORES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sd_req_valid_i(sd_req_valid),
      .sd_req_ready_o(sd_req_ready),
      .sd_req_type_i(sd_req_type),
      .sd_req_virt_i(sd_req_virt),
      .sd_req_vmid_i(sd_req_vmid),
      .sd_req_asid_i(sd_req_asid),
      .sd_req_addr_i(sd_req_addr),
      .sd_ack_valid_o(sd_ack_valid),
      .sd_ack_err_o(sd_ack_err),
      .inv_valid_o(inv_valid),
      .inv_cmd_o(inv_cmd),
      .inv_tag_o(inv_tag),
      .l1_inv_done_i(l1_inv_done),
      .l1_inv_done_tag_i(l1_inv_done_tag),
      .l2_inv_done_i(l2_inv_done),
      .l2_inv_done_tag_i(l2_inv_done_tag),
      .walk_inv_done_i(walk_inv_done),
      .walk_inv_done_tag_i(walk_inv_done_tag)
  );

  always #5 clk = ~clk;

  // Bench state, indexed by sample (one sample per rising edge)
  int sample;
  int errors;
  int in_reset;
  int reset_count;
  int first_after_reset;
  bit random_phase;
  int directed_left;
  int next_reset;
  int last_grant;

  // Commands of each core
  bit presenting[CORES];
  bit [SDC_W-1:0] present_cmd[CORES];
  bit outstanding[CORES];
  bit reserved_cmd[CORES];
  bit broadcast_done[CORES];
  bit [SDC_W-1:0] accepted_cmd[CORES];
  int accept_sample[CORES];
  int answers_left[CORES];
  int last_answer_sample[CORES];
  int abort_sample[CORES];
  int present_percent[CORES];

  // Targets answer in command order
  int target_tags[TARGETS][$];
  int target_due[TARGETS][$];
  int target_last_due[TARGETS];
  bit answered[CORES][TARGETS];

  // Figures
  int acks[CORES];
  int error_acks;
  int lost_at_reset;
  int marked_aborts;
  int first_cycle_commands;
  int latency_min;
  int latency_max;
  int broadcasts;
  int back_to_back;
  int last_broadcast_sample;

  function automatic void fail(string what);
    errors++;
    $error("sample %0d: %s", sample, what);
  endfunction

  function automatic bit [SDC_W-1:0] random_command(int reserved_percent);
    bit [SDC_W-1:0] cmd;
    cmd = '0;
    if ($urandom_range(99) < reserved_percent) begin
      cmd[SDC_TYPE_LSB+:SDT_W] = SDT_W'(6 + $urandom_range(1));
    end else begin
      cmd[SDC_TYPE_LSB+:SDT_W] = SDT_W'($urandom_range(5));
    end
    cmd[SDC_VIRT] = 1'($urandom);
    cmd[SDC_VMID_LSB+:VMID_W] = VMID_W'($urandom);
    cmd[SDC_ASID_LSB+:ASID_W] = ASID_W'($urandom);
    cmd[SDC_ADDR_LSB+:VA_W] = {$urandom, $urandom};
    return cmd;
  endfunction

  function automatic bit is_reserved(bit [SDC_W-1:0] cmd);
    return cmd[SDC_TYPE_LSB+:SDT_W] > SDT_GLOBAL;
  endfunction

  // Drive one core's request lines from its command
  function automatic void drive_request(int core, bit valid, bit [SDC_W-1:0] cmd);
    sd_req_valid[core] <= valid;
    sd_req_type[core*SDT_W+:SDT_W] <= cmd[SDC_TYPE_LSB+:SDT_W];
    sd_req_virt[core] <= cmd[SDC_VIRT];
    sd_req_vmid[core*VMID_W+:VMID_W] <= cmd[SDC_VMID_LSB+:VMID_W];
    sd_req_asid[core*ASID_W+:ASID_W] <= cmd[SDC_ASID_LSB+:ASID_W];
    sd_req_addr[core*VA_W+:VA_W] <= cmd[SDC_ADDR_LSB+:VA_W];
  endfunction

  // Everything the bench knows is dropped, as the block drops it in reset
  function automatic void forget_all();
    for (int c = 0; c < CORES; c++) begin
      if (outstanding[c]) lost_at_reset++;
      outstanding[c] = 1'b0;
      broadcast_done[c] = 1'b0;
      presenting[c] = 1'b0;
      drive_request(c, 1'b0, '0);
    end
    for (int t = 0; t < TARGETS; t++) begin
      target_tags[t].delete();
      target_due[t].delete();
      target_last_due[t] = 0;
    end
    l1_inv_done   <= '0;
    l2_inv_done   <= 1'b0;
    walk_inv_done <= 1'b0;
    last_grant = CORES - 1;
  endfunction

  // Round-robin reference over the cores that were waiting when the grant was made
  function automatic int expected_grant(int at_sample);
    for (int step = 1; step <= CORES; step++) begin
      int c = (last_grant + step) % CORES;
      if (outstanding[c] && !reserved_cmd[c] && !broadcast_done[c]
          && accept_sample[c] <= at_sample - 2) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic int min_delay(int target);
    if (target < CORES) return L1_MIN_DELAY;
    if (target == L2_TARGET) return L2_MIN_DELAY;
    return WALK_MIN_DELAY;
  endfunction

  // Acceptances
  function automatic void check_accepts();
    for (int c = 0; c < CORES; c++) begin
      if (outstanding[c] && sd_req_ready[c] !== 1'b0) begin
        fail($sformatf("core %0d: ready high while its command waits for the ack", c));
      end
      if (sd_req_valid[c] && sd_req_ready[c] === 1'b1) begin
        if (!presenting[c]) fail($sformatf("core %0d: accepted without a request", c));
        outstanding[c] = 1'b1;
        reserved_cmd[c] = is_reserved(present_cmd[c]);
        broadcast_done[c] = 1'b0;
        accepted_cmd[c] = present_cmd[c];
        accept_sample[c] = sample;
        answers_left[c] = TARGETS;
        abort_sample[c] = -1;
        last_answer_sample[c] = -1;
        for (int t = 0; t < TARGETS; t++) answered[c][t] = 1'b0;
        presenting[c] = 1'b0;
        sd_req_valid[c] <= 1'b0;
        if (first_after_reset >= 0 && sample <= first_after_reset + 2) first_cycle_commands++;
      end
    end
  endfunction

  // Acknowledges
  function automatic void check_acks();
    for (int c = 0; c < CORES; c++) begin
      if (sd_ack_err[c] === 1'b1 && sd_ack_valid[c] !== 1'b1) begin
        fail($sformatf("core %0d: error flag without an ack", c));
      end
      if (sd_ack_valid[c] !== 1'b1) continue;
      if (!outstanding[c]) begin
        fail($sformatf("core %0d: ack without a command", c));
        continue;
      end
      if (reserved_cmd[c]) begin
        if (sd_ack_err[c] !== 1'b1)
          fail($sformatf("core %0d: reserved type acknowledged without error", c));
        if (broadcast_done[c]) fail($sformatf("core %0d: reserved type was broadcast", c));
        if (sample != accept_sample[c] + 1) begin
          fail($sformatf(
               "core %0d: error ack %0d samples after acceptance, expected 1",
               c,
               sample - accept_sample[c]
               ));
        end
        error_acks++;
      end else begin
        if (sd_ack_err[c] !== 1'b0)
          fail($sformatf("core %0d: valid type acknowledged with error", c));
        if (!broadcast_done[c]) fail($sformatf("core %0d: ack before its broadcast", c));
        if (answers_left[c] != 0) begin
          fail($sformatf("core %0d: ack with %0d answers missing", c, answers_left[c]));
        end else if (sample != last_answer_sample[c] + 1) begin
          fail($sformatf(
               "core %0d: ack %0d samples after the last answer, expected 1",
               c,
               sample - last_answer_sample[c]
               ));
        end
        if (abort_sample[c] >= sample) begin
          fail($sformatf(
               "core %0d: ack at %0d does not follow the abort registered at %0d",
               c,
               sample,
               abort_sample[c]
               ));
        end
        if (sample - accept_sample[c] < latency_min) latency_min = sample - accept_sample[c];
        if (sample - accept_sample[c] > latency_max) latency_max = sample - accept_sample[c];
      end
      outstanding[c] = 1'b0;
      acks[c]++;
    end
  endfunction

  // Broadcast: round-robin order, one a cycle, the accepted command unchanged
  function automatic void check_broadcast();
    int want;
    want = expected_grant(sample);
    if (inv_valid !== 1'b1) begin
      if (want >= 0) fail($sformatf("no broadcast while core %0d waits", want));
      return;
    end
    broadcasts++;
    if (last_broadcast_sample == sample - 1) back_to_back++;
    last_broadcast_sample = sample;
    if (want < 0) begin
      fail($sformatf("broadcast for core %0d while no core waits", inv_tag));
      return;
    end
    if (int'(inv_tag) != want) begin
      fail($sformatf("broadcast for core %0d, round-robin expects core %0d", inv_tag, want));
      return;
    end
    if (inv_cmd !== accepted_cmd[want]) begin
      fail($sformatf(
           "core %0d: broadcast command %h, accepted %h", want, inv_cmd, accepted_cmd[want]));
    end
    broadcast_done[want] = 1'b1;
    last_grant = want;

    // Every target queues the command behind its earlier ones
    for (int t = 0; t < TARGETS; t++) begin
      int due;
      int spread;
      spread = ($urandom_range(9) == 0) ? MAX_ANSWER_DELAY : 6;
      due = sample + min_delay(t) + $urandom_range(spread);
      if (due <= target_last_due[t]) due = target_last_due[t] + 1;
      target_last_due[t] = due;
      target_tags[t].push_back(want);
      target_due[t].push_back(due);
    end
  endfunction

  // Answers seen this sample, as driven in the last cycle
  function automatic void take_answer(int target, int tag);
    if (!outstanding[tag] || !broadcast_done[tag] || answered[tag][target]) begin
      fail($sformatf("bench answer of target %0d for core %0d out of step", target, tag));
      return;
    end
    answered[tag][target] = 1'b1;
    answers_left[tag]--;
    last_answer_sample[tag] = sample;

    // The core's L1 shot down a marked entry now and then, and the
    // transaction controller registered the abort one cycle before the L1
    // answered, as the L1 orders them.
    if (target == tag && $urandom_range(3) == 0) begin
      abort_sample[tag] = sample - 1;
      marked_aborts++;
    end
  endfunction

  function automatic void sample_answers();
    for (int t = 0; t < CORES; t++) begin
      if (l1_inv_done[t]) take_answer(t, int'(l1_inv_done_tag[t*SD_TAG_W+:SD_TAG_W]));
    end
    if (l2_inv_done) take_answer(L2_TARGET, int'(l2_inv_done_tag));
    if (walk_inv_done) take_answer(WALK_TARGET, int'(walk_inv_done_tag));
  endfunction

  // Answers driven for the next cycle, at most one per target
  function automatic void drive_answers();
    for (int t = 0; t < TARGETS; t++) begin
      bit go;
      int tag;
      go  = target_due[t].size() != 0 && target_due[t][0] <= sample + 1;
      tag = go ? target_tags[t][0] : 0;
      if (go) begin
        void'(target_tags[t].pop_front());
        void'(target_due[t].pop_front());
      end
      if (t < CORES) begin
        l1_inv_done[t] <= go;
        l1_inv_done_tag[t*SD_TAG_W+:SD_TAG_W] <= SD_TAG_W'(tag);
      end else if (t == L2_TARGET) begin
        l2_inv_done <= go;
        l2_inv_done_tag <= SD_TAG_W'(tag);
      end else begin
        walk_inv_done <= go;
        walk_inv_done_tag <= SD_TAG_W'(tag);
      end
    end
  endfunction

  // New requests: every core at once in the directed rounds, then at random
  function automatic void drive_requests(bit all_now);
    for (int c = 0; c < CORES; c++) begin
      if (presenting[c] || outstanding[c]) continue;
      if (all_now || (random_phase && $urandom_range(99) < present_percent[c])) begin
        presenting[c]  = 1'b1;
        present_cmd[c] = random_command(random_phase ? 10 : 0);
        drive_request(c, 1'b1, present_cmd[c]);
      end else begin
        drive_request(c, 1'b0, '0);
      end
    end
  endfunction

  function automatic bit all_quiet();
    for (int c = 0; c < CORES; c++) begin
      if (outstanding[c] || presenting[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stimulus and checks, one pass per rising edge
  initial begin
    errors = 0;
    sample = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    last_broadcast_sample = -10;
    first_after_reset = -1;
    sd_req_valid = '0;
    sd_req_type = '0;
    sd_req_virt = '0;
    sd_req_vmid = '0;
    sd_req_asid = '0;
    sd_req_addr = '0;
    l1_inv_done = '0;
    l1_inv_done_tag = '0;
    l2_inv_done = 1'b0;
    l2_inv_done_tag = '0;
    walk_inv_done = 1'b0;
    walk_inv_done_tag = '0;
    for (int c = 0; c < CORES; c++) present_percent[c] = 5 + $urandom_range(60);
    forget_all();
    in_reset = 4;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    directed_left = DIRECTED_ROUNDS;
    next_reset = DIRECTED_ROUNDS * 200 + RESET_GAP;

    forever begin
      @(posedge clk);
      sample ++;

      if (!rst_n) begin
        if (sd_req_ready !== '0) fail($sformatf("ready %b in reset", sd_req_ready));
        if (sd_ack_valid !== '0) fail($sformatf("ack %b in reset", sd_ack_valid));
        if (inv_valid !== 1'b0) fail("broadcast in reset");
        in_reset--;
        if (in_reset == 0) begin
          // Leave reset with commands already presented, so some arrive in
          // the first cycle after reset
          rst_n <= 1'b1;
          first_after_reset = sample;
          reset_count++;
          drive_requests(1'b1);
        end
        continue;
      end

      check_accepts();
      check_acks();
      check_broadcast();
      sample_answers();

      // A command presented in the first cycle after reset is taken at once
      if (first_after_reset >= 0 && sample == first_after_reset + 2) begin
        for (int c = 0; c < CORES; c++) begin
          if (presenting[c]) fail($sformatf("core %0d: first command after reset not taken", c));
        end
      end

      // Reset in mid-command, with commands in flight
      if (random_phase && sample >= next_reset && !all_quiet()) begin
        rst_n <= 1'b0;
        in_reset   = 1 + $urandom_range(4);
        next_reset = sample + RESET_GAP + $urandom_range(RESET_GAP);
        forget_all();
        continue;
      end

      drive_answers();

      if (!random_phase) begin
        // Directed rounds: every core issues in the same cycle, then waits
        if (all_quiet()) begin
          if (directed_left == 0) begin
            random_phase = 1;
          end else begin
            directed_left--;
            drive_requests(1'b1);
          end
        end else begin
          drive_requests(1'b0);
        end
      end else if (sample < DIRECTED_ROUNDS * 200 + RANDOM_CYCLES) begin
        drive_requests(1'b0);
      end else begin
        for (int c = 0; c < CORES; c++) begin
          if (!presenting[c]) drive_request(c, 1'b0, '0);
        end
        if (all_quiet()) break;
      end
    end

    // Report
    $display("tb_shoot: %0d broadcasts (%0d back to back), %0d error acks, %0d marked aborts",
             broadcasts, back_to_back, error_acks, marked_aborts);
    $display("tb_shoot: %0d resets, %0d commands lost in reset, %0d taken right after reset",
             reset_count, lost_at_reset, first_cycle_commands);
    $display("tb_shoot: ack latency from acceptance %0d to %0d cycles", latency_min, latency_max);
    for (int c = 0; c < CORES; c++) begin
      $display("tb_shoot: core %0d, %0d acks", c, acks[c]);
      if (acks[c] < 50) fail($sformatf("core %0d: only %0d acks", c, acks[c]));
    end
    if (reset_count < 3) fail($sformatf("only %0d resets", reset_count));
    if (lost_at_reset == 0) fail("no reset met a command in flight");
    if (first_cycle_commands == 0) fail("no command was taken right after reset");
    if (error_acks == 0) fail("no reserved type was sent");
    if (back_to_back == 0) fail("no back-to-back broadcasts");
    if (errors == 0) $display("PASS tb_shoot CORES=%0d", CORES);
    else $fatal(1, "FAIL tb_shoot: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
