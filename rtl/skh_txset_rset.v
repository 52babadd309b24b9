// Transactional read set
// Sixteen sets of eight line tags in flops, indexed by the low line bits. Two
// loads a cycle look up and insert, the second one seeing the way taken by
// the first, with the tags compared a cycle ahead. A load writes its tag into
// the way it would take whether or not it goes, and only the valid bit waits
// for the access stage's decision. A commit or abort drops the set from the
// snoop check at once and clears the valid bits one cycle later.
module skh_txset_rset (
    clk,
    rst_n,
    next_load_i,
    next_line_i,
    look_valid_i,
    look_early_i,
    look_line_i,
    look_ok_o,
    ins_go_i,
    commit_i,
    abort_i,
    snp_line_i,
    snp_hit_o,
    empty_o,
    clearing_o
);

  `include "skh_defs.vh"

  localparam SET_W = 4;
  localparam RTAG_W = LINE_W - SET_W;
  localparam SLOTS = RSET_SETS * RSET_WAYS;

  input wire clk;
  input wire rst_n;

  // Pair entering the access stage next cycle
  input wire next_load_i;
  input wire [2*LINE_W-1:0] next_line_i;

  // Loads of both lanes, and the same loads before the transaction's kill
  input wire [1:0] look_valid_i;
  input wire [1:0] look_early_i;
  input wire [2*LINE_W-1:0] look_line_i;
  output wire [1:0] look_ok_o;
  input wire [1:0] ins_go_i;

  // Controller
  input wire commit_i;
  input wire abort_i;

  // Snoop check
  input wire [LINE_W-1:0] snp_line_i;
  output wire snp_hit_o;

  // Status
  output wire empty_o;
  output wire clearing_o;

  integer i;
  integer w;

  reg [SLOTS-1:0] valid_q;
  reg [RTAG_W-1:0] tag_q[0:SLOTS-1];
  reg live_q;
  reg clear_q;

  // Lane fields
  wire [LINE_W-1:0] line0 = look_line_i[0+:LINE_W];
  wire [LINE_W-1:0] line1 = look_line_i[LINE_W+:LINE_W];
  wire [SET_W-1:0] set0 = line0[SET_W-1:0];
  wire [SET_W-1:0] set1 = line1[SET_W-1:0];
  wire [RTAG_W-1:0] rtag0 = line0[LINE_W-1:SET_W];
  wire [RTAG_W-1:0] rtag1 = line1[LINE_W-1:SET_W];

  // Lane compares of the next pair, registered
  reg lines_equal_q;
  reg sets_equal_q;
  wire [LINE_W-1:0] next_line0 = next_line_i[0+:LINE_W];
  wire [LINE_W-1:0] next_line1 = next_line_i[LINE_W+:LINE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_equal_q <= 1'b0;
      sets_equal_q  <= 1'b0;
    end else if (next_load_i) begin
      lines_equal_q <= next_line0 == next_line1;
      sets_equal_q  <= next_line0[SET_W-1:0] == next_line1[SET_W-1:0];
    end
  end

  wire lines_equal = lines_equal_q;
  wire same_line = look_early_i[0] & lines_equal;

  // Tag compare and valid bits of each lane's set, registered
  reg [2*RSET_WAYS-1:0] tag_match_q;
  reg [2*RSET_WAYS-1:0] tag_match_next;
  reg [2*RSET_WAYS-1:0] way_valid_q;
  reg [2*RSET_WAYS-1:0] way_valid_next;

  // Way compare
  wire [RSET_WAYS-1:0] match0 = way_valid_q[0+:RSET_WAYS] & tag_match_q[0+:RSET_WAYS];
  wire [RSET_WAYS-1:0] match1 = way_valid_q[RSET_WAYS+:RSET_WAYS] & tag_match_q[RSET_WAYS+:RSET_WAYS];
  wire [RSET_WAYS-1:0] free0 = ~way_valid_q[0+:RSET_WAYS];
  wire [RSET_WAYS-1:0] free1 = ~way_valid_q[RSET_WAYS+:RSET_WAYS];

  // Way choice
  wire hit0 = |match0;
  wire hit1 = (|match1) | same_line;
  wire [RSET_WAYS-1:0] pick0 = free0 & (~free0 + {{(RSET_WAYS - 1) {1'b0}}, 1'b1});
  wire take0 = look_early_i[0] & ~hit0 & (|free0);
  wire [RSET_WAYS-1:0] free1_left = (take0 && sets_equal_q) ? (free1 & ~pick0) : free1;
  wire [RSET_WAYS-1:0] pick1 = free1_left & (~free1_left + {{(RSET_WAYS - 1) {1'b0}}, 1'b1});
  wire take1 = look_early_i[1] & ~hit1 & (|free1_left);

  assign look_ok_o[0] = hit0 | (|free0);
  assign look_ok_o[1] = same_line ? look_ok_o[0] : (hit1 | (|free1_left));

  // Tag compare and valid bits, one cycle ahead
  // Only the inserts of the access stage change tags and set valid bits, so
  // they are bypassed into the next pair's bits in the loading cycle and into
  // the access stage's own bits otherwise. The clear drops every valid bit.
  wire put0 = ins_go_i[0] & take0;
  wire put1 = ins_go_i[1] & take1;
  reg [LINE_W-1:0] next_line;
  reg [SET_W-1:0] next_set;
  reg [RTAG_W-1:0] next_rtag;
  integer n;

  always @(*) begin
    for (n = 0; n < 2; n = n + 1) begin
      next_line = next_line_i[n*LINE_W+:LINE_W];
      next_set  = next_line[SET_W-1:0];
      next_rtag = next_line[LINE_W-1:SET_W];
      for (w = 0; w < RSET_WAYS; w = w + 1) begin
        if (next_load_i) begin
          way_valid_next[n*RSET_WAYS+w] = valid_q[next_set*RSET_WAYS+w];
          if (put0 && pick0[w] && set0 == next_set) begin
            tag_match_next[n*RSET_WAYS+w] = rtag0 == next_rtag;
            way_valid_next[n*RSET_WAYS+w] = 1'b1;
          end else if (put1 && pick1[w] && set1 == next_set) begin
            tag_match_next[n*RSET_WAYS+w] = rtag1 == next_rtag;
            way_valid_next[n*RSET_WAYS+w] = 1'b1;
          end else begin
            tag_match_next[n*RSET_WAYS+w] = tag_q[next_set*RSET_WAYS+w] == next_rtag;
          end
        end else if (put0 && pick0[w] && (n == 0 || sets_equal_q)) begin
          tag_match_next[n*RSET_WAYS+w] = (n == 0) | lines_equal;
          way_valid_next[n*RSET_WAYS+w] = 1'b1;
        end else if (put1 && pick1[w] && (n == 1 || sets_equal_q)) begin
          tag_match_next[n*RSET_WAYS+w] = (n == 1) | lines_equal;
          way_valid_next[n*RSET_WAYS+w] = 1'b1;
        end else begin
          tag_match_next[n*RSET_WAYS+w] = tag_match_q[n*RSET_WAYS+w];
          way_valid_next[n*RSET_WAYS+w] = way_valid_q[n*RSET_WAYS+w];
        end
        if (clear_q) begin
          way_valid_next[n*RSET_WAYS+w] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_match_q <= {2 * RSET_WAYS{1'b0}};
      way_valid_q <= {2 * RSET_WAYS{1'b0}};
    end else begin
      tag_match_q <= tag_match_next;
      way_valid_q <= way_valid_next;
    end
  end

  // Table update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {SLOTS{1'b0}};
      live_q  <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      clear_q <= commit_i | abort_i;
      if (commit_i || abort_i) begin
        live_q <= 1'b0;
      end else if (|(ins_go_i & look_ok_o)) begin
        live_q <= 1'b1;
      end
      if (clear_q) begin
        valid_q <= {SLOTS{1'b0}};
      end else begin
        for (i = 0; i < RSET_WAYS; i = i + 1) begin
          if (ins_go_i[0] && take0 && pick0[i]) begin
            valid_q[set0*RSET_WAYS+i] <= 1'b1;
          end
          if (ins_go_i[1] && take1 && pick1[i]) begin
            valid_q[set1*RSET_WAYS+i] <= 1'b1;
          end
        end
      end
    end
  end

  // Tags. A way is picked only while free, so a tag written for a load that
  // does not go is never read, and the lane decisions stay off some 4,800
  // flop enables. When both lanes pick in one set, lane 1 avoids lane 0's way.
  always @(posedge clk) begin
    for (i = 0; i < RSET_WAYS; i = i + 1) begin
      if (take0 && pick0[i]) begin
        tag_q[set0*RSET_WAYS+i] <= rtag0;
      end
      if (take1 && pick1[i]) begin
        tag_q[set1*RSET_WAYS+i] <= rtag1;
      end
    end
  end

  // Snoop lookup
  // Loads looked up in this cycle count already, so a CACHE answer that leaves
  // next cycle never follows a snoop that missed its line. We compare the
  // lookups rather than the inserts, which keeps the write-set compare of the
  // access stage off this path. A load that stalls here can only make a
  // conflict a little early.
  wire [SET_W-1:0] snp_set = snp_line_i[SET_W-1:0];
  wire [RTAG_W-1:0] snp_rtag = snp_line_i[LINE_W-1:SET_W];
  reg [RSET_WAYS-1:0] snp_match;

  always @(*) begin
    for (w = 0; w < RSET_WAYS; w = w + 1) begin
      snp_match[w] = valid_q[snp_set*RSET_WAYS+w] & (tag_q[snp_set*RSET_WAYS+w] == snp_rtag);
    end
  end

  wire snp_new0 = look_valid_i[0] & look_ok_o[0] & (line0 == snp_line_i);
  wire snp_new1 = look_valid_i[1] & look_ok_o[1] & (line1 == snp_line_i);

  assign snp_hit_o = (live_q & ~commit_i & (|snp_match)) | snp_new0 | snp_new1;

  assign empty_o = ~(|valid_q) & ~clear_q;
  assign clearing_o = clear_q;

endmodule
