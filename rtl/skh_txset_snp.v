// Snoop check
// Each snoop from the fan-out is registered and judged against the read set
// and the write set in the next cycle, unless the controller holds the check
// around its commit point. A snoop that arrives while the check register is
// held waits in a skid register, and the memory port never has more than two
// snoops out to us, so the fan-out needs no ready. The verdict leaves from a
// register and waits in a two-deep queue for the merged result, which is the
// only thing we act on: a conflict then asks for an abort, and a committed
// line gives its two beats and is freed for SnpShared and SnpUnique unless
// the result was retry.
module skh_txset_snp #(
    parameter CORE_ID = 0
) (
    clk,
    rst_n,
    snp_valid_i,
    snp_op_i,
    snp_line_i,
    snp_src_i,
    snp_vrd_valid_o,
    snp_vrd_o,
    snp_res_valid_i,
    snp_res_retry_i,
    chk_line_o,
    chk_rs_line_o,
    chk_ws_line_o,
    chk_src_o,
    rs_hit_i,
    ws_spec_i,
    ws_commit_i,
    ws_unique_i,
    ws_entry_i,
    ctl_hold_i,
    ctl_holder_i,
    ctl_retry_ok_i,
    ctl_abort_i,
    vrd_pending_o,
    retry_take_o,
    conflict_o,
    take_o,
    take_entry_o,
    sj_start_o,
    sj_entry_o,
    sj_busy_i,
    pin_o
);

  `include "skh_defs.vh"

  localparam ENT_W = 5;
  localparam QDEPTH = 2;
  localparam [31:0] CORE_WORD = CORE_ID;
  localparam [AGENT_W-1:0] OWN_BLOCK = CORE_WORD[AGENT_W-1:0];

  input wire clk;
  input wire rst_n;

  // Fan-out and verdict
  input wire snp_valid_i;
  input wire [SNPOP_W-1:0] snp_op_i;
  input wire [LINE_W-1:0] snp_line_i;
  input wire [AGENT_W-1:0] snp_src_i;
  output wire snp_vrd_valid_o;
  output wire [VRD_W-1:0] snp_vrd_o;
  input wire snp_res_valid_i;
  input wire snp_res_retry_i;

  // Lookups of the registered snoop
  output wire [LINE_W-1:0] chk_line_o;
  output wire [LINE_W-1:0] chk_rs_line_o;
  output wire [LINE_W-1:0] chk_ws_line_o;
  output wire [AGENT_W-1:0] chk_src_o;
  input wire rs_hit_i;
  input wire ws_spec_i;
  input wire ws_commit_i;
  input wire ws_unique_i;
  input wire [ENT_W-1:0] ws_entry_i;

  // Controller
  input wire ctl_hold_i;
  input wire ctl_holder_i;
  input wire ctl_retry_ok_i;
  input wire ctl_abort_i;
  output wire vrd_pending_o;
  output wire retry_take_o;
  output wire conflict_o;

  // Actions on the write set and the data path
  output wire take_o;
  output wire [ENT_W-1:0] take_entry_o;
  output wire sj_start_o;
  output wire [ENT_W-1:0] sj_entry_o;
  input wire sj_busy_i;
  output reg [WSET_LINES-1:0] pin_o;

  integer q;

  // Snoop register and skid register
  reg s1_valid_q;
  reg [SNPOP_W-1:0] s1_op_q;
  reg [LINE_W-1:0] s1_line_q;
  reg [LINE_W-1:0] s1_rs_line_q;
  reg [LINE_W-1:0] s1_ws_line_q;
  reg [AGENT_W-1:0] s1_src_q;
  reg sk_valid_q;
  reg [SNPOP_W-1:0] sk_op_q;
  reg [LINE_W-1:0] sk_line_q;
  reg [AGENT_W-1:0] sk_src_q;

  wire judge = s1_valid_q & ~ctl_hold_i;
  wire s1_free = ~s1_valid_q | judge;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire room = ~sk_valid_q | s1_free;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_op_q <= SNP_ONCE;
      s1_line_q <= {LINE_W{1'b0}};
      s1_rs_line_q <= {LINE_W{1'b0}};
      s1_ws_line_q <= {LINE_W{1'b0}};
      s1_src_q <= {AGENT_W{1'b0}};
    end else if (s1_free) begin
      s1_valid_q <= sk_valid_q | snp_valid_i;
      if (sk_valid_q) begin
        s1_op_q      <= sk_op_q;
        s1_line_q    <= sk_line_q;
        s1_rs_line_q <= sk_line_q;
        s1_ws_line_q <= sk_line_q;
        s1_src_q     <= sk_src_q;
      end else if (snp_valid_i) begin
        s1_op_q      <= snp_op_i;
        s1_line_q    <= snp_line_i;
        s1_rs_line_q <= snp_line_i;
        s1_ws_line_q <= snp_line_i;
        s1_src_q     <= snp_src_i;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_valid_q <= 1'b0;
      sk_op_q <= SNP_ONCE;
      sk_line_q <= {LINE_W{1'b0}};
      sk_src_q <= {AGENT_W{1'b0}};
    end else begin
      sk_valid_q <= snp_valid_i ? (sk_valid_q | ~s1_free) : (sk_valid_q & ~s1_free);
      if (snp_valid_i) begin
        sk_op_q   <= snp_op_i;
        sk_line_q <= snp_line_i;
        sk_src_q  <= snp_src_i;
      end
    end
  end

  // The read set and the write set each compare the line in many places, so
  // each gets its own copy of the line register to keep the fan-out low.
  assign chk_line_o = s1_line_q;
  assign chk_rs_line_o = s1_rs_line_q;
  assign chk_ws_line_o = s1_ws_line_q;
  assign chk_src_o  = s1_src_q;

  // Verdict
  // Only the snoop of our own ReadUnique is exempt from the read-set and
  // speculative checks. SNP names the agent alone, and our walkers send as
  // the same agent, so we know our ReadUnique by the entry that has one out
  // for the line. The memory port never has a walker CAS out to such a line.
  // Our data cache is checked like any other agent, and a committed line
  // answers every requester.
  wire own = (s1_src_q == OWN_BLOCK) & (s1_op_q == SNP_UNIQUE) & ws_unique_i;
  wire spec_conflict = ws_spec_i & (s1_op_q != SNP_ONCE);
  wire read_conflict = rs_hit_i & (s1_op_q == SNP_UNIQUE);
  wire conflict = ~own & (spec_conflict | read_conflict);
  reg [VRD_W-1:0] verdict;

  always @(*) begin
    if (ws_commit_i) begin
      verdict = VRD_DATA;
    end else if (conflict) begin
      verdict = (ctl_holder_i && ctl_retry_ok_i) ? VRD_RETRY : VRD_CONFLICT;
    end else begin
      verdict = VRD_NONE;
    end
  end

  reg vrd_valid_q;
  reg [VRD_W-1:0] vrd_q;


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrd_valid_q <= 1'b0;
      vrd_q <= VRD_NONE;
    end else begin
      vrd_valid_q <= judge;
      if (judge) begin
        vrd_q <= verdict;
      end
    end
  end

  assign snp_vrd_valid_o = vrd_valid_q;
  assign snp_vrd_o = vrd_q;

  // The token unit hears of a RETRY from the verdict register, a cycle after
  // the judgement, and keeps the line and agent of that cycle's check itself.
  assign retry_take_o = vrd_valid_q & (vrd_q == VRD_RETRY);

  // Verdicts waiting for their merged result, oldest in slot 0
  reg [QDEPTH-1:0] q_valid_q;
  reg [QDEPTH-1:0] q_conflict_q;
  reg [QDEPTH-1:0] q_data_q;
  reg [QDEPTH-1:0] q_free_q;
  reg [QDEPTH*ENT_W-1:0] q_entry_q;

  wire pop = snp_res_valid_i & q_valid_q[0];
  wire head_act = pop & ~snp_res_retry_i;

  assign conflict_o = pop & q_conflict_q[0];
  assign take_o = head_act & q_data_q[0] & q_free_q[0];
  assign take_entry_o = q_entry_q[0+:ENT_W];
  assign sj_start_o = head_act & q_data_q[0];
  assign sj_entry_o = q_entry_q[0+:ENT_W];

  // An abort leaves no conflict of the old transaction to act on
  wire new_conflict = judge & (verdict == VRD_CONFLICT) & ~ctl_abort_i;
  wire new_data = judge & (verdict == VRD_DATA);
  wire new_free = s1_op_q != SNP_ONCE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q <= {QDEPTH{1'b0}};
      q_conflict_q <= {QDEPTH{1'b0}};
      q_data_q <= {QDEPTH{1'b0}};
      q_free_q <= {QDEPTH{1'b0}};
      q_entry_q <= {QDEPTH * ENT_W{1'b0}};
    end else begin
      if (pop) begin
        q_valid_q <= {1'b0, q_valid_q[1]};
        q_conflict_q <= {1'b0, q_conflict_q[1] & ~ctl_abort_i};
        q_data_q <= {1'b0, q_data_q[1]};
        q_free_q <= {1'b0, q_free_q[1]};
        q_entry_q <= {{ENT_W{1'b0}}, q_entry_q[ENT_W+:ENT_W]};
        if (judge) begin
          q_valid_q[q_valid_q[1]] <= 1'b1;
          q_conflict_q[q_valid_q[1]] <= new_conflict;
          q_data_q[q_valid_q[1]] <= new_data;
          q_free_q[q_valid_q[1]] <= new_free;
          q_entry_q[q_valid_q[1]*ENT_W+:ENT_W] <= ws_entry_i;
        end
      end else begin
        if (ctl_abort_i) begin
          q_conflict_q <= {QDEPTH{1'b0}};
        end
        if (judge) begin
          q_valid_q[q_valid_q[0]] <= 1'b1;
          q_conflict_q[q_valid_q[0]] <= new_conflict;
          q_data_q[q_valid_q[0]] <= new_data;
          q_free_q[q_valid_q[0]] <= new_free;
          q_entry_q[q_valid_q[0]*ENT_W+:ENT_W] <= ws_entry_i;
        end
      end
    end
  end

  // Snoop data job
  reg sj_pin_q;
  reg [ENT_W-1:0] sj_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sj_pin_q   <= 1'b0;
      sj_entry_q <= {ENT_W{1'b0}};
    end else if (sj_start_o) begin
      sj_pin_q   <= 1'b1;
      sj_entry_q <= sj_entry_o;
    end else if (!sj_busy_i) begin
      sj_pin_q <= 1'b0;
    end
  end

  // Entries that a verdict or a data job still needs
  always @(*) begin
    pin_o = {WSET_LINES{1'b0}};
    for (q = 0; q < QDEPTH; q = q + 1) begin
      if (q_valid_q[q] && q_data_q[q]) begin
        pin_o[q_entry_q[q*ENT_W+:ENT_W]] = 1'b1;
      end
    end
    if (sj_pin_q) begin
      pin_o[sj_entry_q] = 1'b1;
    end
  end

  // A snoop still to be judged counts too, so the controller never decides
  // to commit while a verdict is being formed.
  assign vrd_pending_o = s1_valid_q | (|(q_valid_q & q_conflict_q));

endmodule
