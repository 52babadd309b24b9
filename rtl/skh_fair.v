// Serialization token and snoop-delay limit
// We grant the single token round-robin to the cores that ask for it, and the
// holder keeps it until its transaction releases it. A grant that no BEGIN
// takes within the grant timeout is withdrawn. While a core holds the token we
// time its RETRY answers from the first one, and we keep a small table of the
// snoops it retried, so that a later holder never retries them again.
module skh_fair #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    tok_req_i,
    tok_release_i,
    tok_holder_i,
    tok_grant_o,
    tok_withdraw_o,
    snp_line_i,
    snp_src_i,
    snp_retry_take_i,
    snp_retry_ok_o,
    snp_res_valid_i,
    snp_res_retry_i,
    snp_res_line_i,
    snp_res_src_i,
    cfg_snp_lim_i,
    cfg_grant_to_i,
    tok_held_o,
    tok_holder_o
);

  `include "skh_defs.vh"

  localparam RETRY_ENTRIES = 8;
  localparam [CFG_SNP_LIM_W-1:0] DELAY_MAX = {CFG_SNP_LIM_W{1'b1}};
  localparam [CFG_GRANT_TO_W-1:0] AGE_MAX = {CFG_GRANT_TO_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Token handshake with the transaction controllers
  input wire [CORES-1:0] tok_req_i;
  input wire [CORES-1:0] tok_release_i;
  input wire [CORES-1:0] tok_holder_i;
  output wire [CORES-1:0] tok_grant_o;
  output wire [CORES-1:0] tok_withdraw_o;

  // Snoop under check at each core
  input wire [CORES*LINE_W-1:0] snp_line_i;
  input wire [CORES*AGENT_W-1:0] snp_src_i;
  input wire [CORES-1:0] snp_retry_take_i;
  output wire [CORES-1:0] snp_retry_ok_o;

  // Merged snoop results
  input wire snp_res_valid_i;
  input wire snp_res_retry_i;
  input wire [LINE_W-1:0] snp_res_line_i;
  input wire [AGENT_W-1:0] snp_res_src_i;

  // Configuration
  input wire [CFG_SNP_LIM_W-1:0] cfg_snp_lim_i;
  input wire [CFG_GRANT_TO_W-1:0] cfg_grant_to_i;

  // Status for the register block
  output wire tok_held_o;
  output wire [CORE_W-1:0] tok_holder_o;

  integer c;
  integer e;

  reg grant_q;
  reg [CORE_W-1:0] grantee_q;
  reg [CFG_GRANT_TO_W-1:0] age_q;

  // Arbitration among waiting requests
  wire [CORES-1:0] arb_gnt;
  wire arb_go = !grant_q && (|tok_req_i);
  reg [CORE_W-1:0] arb_core;

  skh_rr_arb #(
      .N(CORES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(tok_req_i),
      .advance_i(arb_go),
      .gnt_o(arb_gnt)
  );

  always @(*) begin
    arb_core = {CORE_W{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      if (arb_gnt[c]) begin
        arb_core = c[CORE_W-1:0];
      end
    end
  end

  // The grantee is also kept one-hot, because it selects the snoop under
  // check in a path that crosses from the transaction sets and back.
  reg [CORES-1:0] grantee_onehot_q;

  wire held = |(grantee_onehot_q & tok_holder_i);
  wire released = |(grantee_onehot_q & tok_release_i);

  // The grant drops in the cycle its age reaches the timeout, so a BEGIN in
  // that cycle sees no grant and runs without the token. The holder's release
  // comes in the cycle its holder bit falls, so a GRANT_TIMEOUT written below
  // the age of a taken grant must not withdraw it there.
  // We also pulse the withdrawal to the grantee, because at a timeout of 0,
  // or one written low in the grant's first cycle, the grant is withdrawn
  // before it was ever visible, and the grantee must still drop its request.
  wire withdraw = grant_q && !held && !released && (age_q >= cfg_grant_to_i);

  assign tok_grant_o    = withdraw ? {CORES{1'b0}} : grantee_onehot_q;
  assign tok_withdraw_o = withdraw ? grantee_onehot_q : {CORES{1'b0}};
  assign tok_held_o     = held;
  assign tok_holder_o   = grantee_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q          <= 1'b0;
      grantee_q        <= {CORE_W{1'b0}};
      grantee_onehot_q <= {CORES{1'b0}};
      age_q            <= {CFG_GRANT_TO_W{1'b0}};
    end else begin
      if (arb_go) begin
        grant_q          <= 1'b1;
        grantee_q        <= arb_core;
        grantee_onehot_q <= arb_gnt;
        age_q            <= {CFG_GRANT_TO_W{1'b0}};
      end else if (released || withdraw) begin
        grant_q          <= 1'b0;
        grantee_onehot_q <= {CORES{1'b0}};
        age_q            <= {CFG_GRANT_TO_W{1'b0}};
      end else if (grant_q && !held && age_q != AGE_MAX) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // Snoop under check at the grantee
  reg [ LINE_W-1:0] chk_line;
  reg [AGENT_W-1:0] chk_src;

  always @(*) begin
    chk_line = {LINE_W{1'b0}};
    chk_src  = {AGENT_W{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      if (grantee_onehot_q[c]) begin
        chk_line = snp_line_i[c*LINE_W+:LINE_W];
        chk_src  = snp_src_i[c*AGENT_W+:AGENT_W];
      end
    end
  end

  // Retried snoops. An entry is old once the holder that retried it has
  // released the token, and a snoop to the line of an old entry gets no RETRY.
  // The holder's set reports a RETRY a cycle after it judged it, so we keep
  // the line, agent and lookup of every cycle's check for one cycle. The
  // RETRY then takes its entry and starts the delay timer, and lookups of
  // that cycle see both as if they had been updated at once.
  reg [RETRY_ENTRIES-1:0] ent_valid_q;
  reg [RETRY_ENTRIES-1:0] ent_old_q;
  reg [RETRY_ENTRIES*LINE_W-1:0] ent_line_q;
  reg [RETRY_ENTRIES*AGENT_W-1:0] ent_src_q;

  reg take_start_q;
  reg take_hit_q;
  reg take_old_q;
  reg [LINE_W-1:0] take_line_q;
  reg [AGENT_W-1:0] take_src_q;
  reg [RETRY_ENTRIES-1:0] take_pick_q;

  reg [RETRY_ENTRIES-1:0] old_hit;
  reg [RETRY_ENTRIES-1:0] cur_hit;
  reg [RETRY_ENTRIES-1:0] res_hit;
  reg [RETRY_ENTRIES-1:0] free_pick;
  reg free_found;

  // Entries held and the one pending
  wire retry_take = |snp_retry_take_i;
  wire pend = retry_take && !take_hit_q;
  wire [RETRY_ENTRIES-1:0] pend_slot = pend ? take_pick_q : {RETRY_ENTRIES{1'b0}};
  wire [RETRY_ENTRIES-1:0] ent_busy = ent_valid_q | pend_slot;
  wire pend_line = pend && take_line_q == chk_line;
  wire pend_old_hit = pend_line && take_old_q;
  wire pend_cur_hit = pend_line && !take_old_q && take_src_q == chk_src;

  always @(*) begin
    old_hit = {RETRY_ENTRIES{1'b0}};
    cur_hit = {RETRY_ENTRIES{1'b0}};
    res_hit = {RETRY_ENTRIES{1'b0}};
    free_pick = {RETRY_ENTRIES{1'b0}};
    free_found = 1'b0;
    for (e = 0; e < RETRY_ENTRIES; e = e + 1) begin
      if (ent_valid_q[e] && ent_line_q[e*LINE_W+:LINE_W] == chk_line) begin
        old_hit[e] = ent_old_q[e];
        cur_hit[e] = !ent_old_q[e] && ent_src_q[e*AGENT_W+:AGENT_W] == chk_src;
      end
      if (ent_valid_q[e] && ent_line_q[e*LINE_W+:LINE_W] == snp_res_line_i
          && ent_src_q[e*AGENT_W+:AGENT_W] == snp_res_src_i) begin
        res_hit[e] = 1'b1;
      end
      if (!ent_busy[e] && !free_found) begin
        free_pick[e] = 1'b1;
        free_found   = 1'b1;
      end
    end
  end

  // Delay timer, started by the holder's first RETRY. In the cycle after that
  // RETRY the timer reads as started at one.
  reg delay_run_q;
  reg [CFG_SNP_LIM_W-1:0] delay_q;

  wire take_start = retry_take && take_start_q;
  wire delay_run = delay_run_q | take_start;
  wire [CFG_SNP_LIM_W-1:0] delay_now = delay_run_q ? delay_q : {{(CFG_SNP_LIM_W - 1) {1'b0}}, 1'b1};
  wire budget = delay_run ? (delay_now < cfg_snp_lim_i) : (cfg_snp_lim_i != {CFG_SNP_LIM_W{1'b0}});
  wire any_old_hit = (|old_hit) | pend_old_hit;
  wire any_cur_hit = (|cur_hit) | pend_cur_hit;
  wire retry_ok = budget && !any_old_hit && (any_cur_hit || free_found);

  assign snp_retry_ok_o = retry_ok ? grantee_onehot_q : {CORES{1'b0}};

  wire res_done = snp_res_valid_i && !snp_res_retry_i;

  // This cycle's check, for a RETRY reported in the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_start_q <= 1'b0;
      take_hit_q   <= 1'b0;
      take_old_q   <= 1'b0;
      take_line_q  <= {LINE_W{1'b0}};
      take_src_q   <= {AGENT_W{1'b0}};
      take_pick_q  <= {RETRY_ENTRIES{1'b0}};
    end else begin
      take_start_q <= grant_q && !released && !delay_run;
      take_hit_q   <= any_cur_hit;
      take_old_q   <= released;
      take_line_q  <= chk_line;
      take_src_q   <= chk_src;
      take_pick_q  <= free_pick;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_run_q <= 1'b0;
      delay_q     <= {CFG_SNP_LIM_W{1'b0}};
    end else if (released || !grant_q) begin
      delay_run_q <= 1'b0;
      delay_q     <= {CFG_SNP_LIM_W{1'b0}};
    end else if (take_start && !delay_run_q) begin
      delay_run_q <= 1'b1;
      delay_q     <= {{(CFG_SNP_LIM_W - 2) {1'b0}}, 2'b10};
    end else if (delay_run_q && delay_q != DELAY_MAX) begin
      delay_q <= delay_q + 1'b1;
    end
  end

  // Table update: a finished snoop frees its entry, a pending RETRY takes
  // the entry it picked, and a release ages every entry. A finished snoop
  // never meets a RETRY of its own line and agent, because the home sends
  // the next snoop for a line only after the previous one was answered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= {RETRY_ENTRIES{1'b0}};
      ent_old_q   <= {RETRY_ENTRIES{1'b0}};
      ent_line_q  <= {RETRY_ENTRIES * LINE_W{1'b0}};
      ent_src_q   <= {RETRY_ENTRIES * AGENT_W{1'b0}};
    end else begin
      for (e = 0; e < RETRY_ENTRIES; e = e + 1) begin
        if (pend_slot[e]) begin
          ent_valid_q[e] <= 1'b1;
          ent_old_q[e] <= take_old_q | released;
          ent_line_q[e*LINE_W+:LINE_W] <= take_line_q;
          ent_src_q[e*AGENT_W+:AGENT_W] <= take_src_q;
        end else begin
          if (res_done && res_hit[e]) begin
            ent_valid_q[e] <= 1'b0;
          end
          if (released) begin
            ent_old_q[e] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
