// Snoop path of the memory port
// Snoops wait in a buffer that we credit, and the head takes a place in a ring
// of two and goes out to every core from a register in the next cycle. Each
// core can hold two snoops, so the ring is the only flow control. The cores
// return their verdicts in order, the oldest snoop resolves once every verdict
// is in, and the merged result reaches the cores from a register a cycle
// later, together with the snoop response. ACK_DATA then waits for the
// owner's two data beats.
module skh_mport_snp #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    link_active_i,
    snp_valid_i,
    snp_credit_o,
    snp_op_i,
    snp_line_i,
    snp_src_i,
    snp_id_i,
    srsp_valid_o,
    srsp_id_o,
    srsp_resp_o,
    srsp_data_o,
    srsp_beat_o,
    snp_fan_valid_o,
    snp_fan_op_o,
    snp_fan_line_o,
    snp_fan_src_o,
    snp_vrd_valid_i,
    snp_vrd_i,
    snp_res_valid_o,
    snp_res_retry_o,
    snp_res_line_o,
    snp_res_src_o,
    snp_data_valid_i,
    snp_data_i
);

  `include "skh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire link_active_i;

  // Cluster SNP
  input wire snp_valid_i;
  output wire snp_credit_o;
  input wire [SNPOP_W-1:0] snp_op_i;
  input wire [LINE_W-1:0] snp_line_i;
  input wire [AGENT_W-1:0] snp_src_i;
  input wire [SNP_ID_W-1:0] snp_id_i;

  // Cluster SRSP
  output wire srsp_valid_o;
  output wire [SNP_ID_W-1:0] srsp_id_o;
  output wire [SRSP_W-1:0] srsp_resp_o;
  output wire [BEAT_W-1:0] srsp_data_o;
  output wire srsp_beat_o;

  // Fan-out and verdicts
  output wire snp_fan_valid_o;
  output wire [SNPOP_W-1:0] snp_fan_op_o;
  output wire [LINE_W-1:0] snp_fan_line_o;
  output wire [AGENT_W-1:0] snp_fan_src_o;
  input wire [CORES-1:0] snp_vrd_valid_i;
  input wire [CORES*VRD_W-1:0] snp_vrd_i;
  output wire snp_res_valid_o;
  output wire snp_res_retry_o;
  output wire [LINE_W-1:0] snp_res_line_o;
  output wire [AGENT_W-1:0] snp_res_src_o;
  input wire [CORES-1:0] snp_data_valid_i;
  input wire [CORES*BEAT_W-1:0] snp_data_i;

  localparam SNP_SLOTS = 2;
  localparam SLOT_W = 1;
  localparam [SLOT_W:0] SLOTS_FULL = SNP_SLOTS;
  localparam SNPQ_W = SNPOP_W + LINE_W + AGENT_W + SNP_ID_W;
  localparam SNPQ_CNT_W = $clog2(SNP_CREDITS + 1);
  localparam SNPQ_PTR_W = $clog2(SNP_CREDITS);
  localparam [SNPQ_CNT_W-1:0] SNPQ_FULL = SNP_CREDITS;
  localparam [SNPQ_CNT_W-1:0] SNPQ_CNT_ONE = 1;
  localparam [SNPQ_PTR_W-1:0] SNPQ_PTR_ONE = 1;
  localparam OWED_W = $clog2(SNP_CREDITS + 1);
  localparam [OWED_W-1:0] OWED_FULL = SNP_CREDITS;

  localparam DS_W = 2;
  localparam [DS_W-1:0] DS_IDLE = 2'd0;
  localparam [DS_W-1:0] DS_WAIT0 = 2'd1;
  localparam [DS_W-1:0] DS_WAIT1 = 2'd2;
  localparam [DS_W-1:0] DS_SEND1 = 2'd3;

  // Loop indices
  integer s;
  integer c;
  integer h;
  integer r;
  integer v;
  integer d;

  // Snoop buffer
  // The free slot at the write pointer is written in every cycle, so the SNP
  // inputs reach their flops through one mux and snp_valid_i only moves the
  // pointer. A snoop is sent only with a credit, so it always finds the slot.
  reg [SNPQ_W-1:0] snpq_slot_q[0:SNP_CREDITS-1];
  reg [SNPQ_PTR_W-1:0] snpq_wr_q;
  reg [SNPQ_PTR_W-1:0] snpq_rd_q;
  reg [SNPQ_CNT_W-1:0] snpq_count_q;
  wire snpq_in_ready;
  wire snpq_out_valid;
  wire [SNPQ_W-1:0] snpq_out_data;
  wire snp_take;
  wire snpq_push;
  wire fan_fire;

  assign snp_take = snp_valid_i & link_active_i;
  assign snpq_in_ready = (snpq_count_q != SNPQ_FULL);
  assign snpq_push = snp_take & snpq_in_ready;
  assign snpq_out_valid = (snpq_count_q != {SNPQ_CNT_W{1'b0}});
  assign snpq_out_data = snpq_slot_q[snpq_rd_q];

  always @(posedge clk) begin
    if (snpq_in_ready) begin
      snpq_slot_q[snpq_wr_q] <= {snp_op_i, snp_line_i, snp_src_i, snp_id_i};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snpq_wr_q <= {SNPQ_PTR_W{1'b0}};
      snpq_rd_q <= {SNPQ_PTR_W{1'b0}};
      snpq_count_q <= {SNPQ_CNT_W{1'b0}};
    end else begin
      if (snpq_push) begin
        snpq_wr_q <= snpq_wr_q + SNPQ_PTR_ONE;
      end
      if (fan_fire) begin
        snpq_rd_q <= snpq_rd_q + SNPQ_PTR_ONE;
      end
      if (snpq_push && !fan_fire) begin
        snpq_count_q <= snpq_count_q + SNPQ_CNT_ONE;
      end else if (fan_fire && !snpq_push) begin
        snpq_count_q <= snpq_count_q - SNPQ_CNT_ONE;
      end
    end
  end

  // Credit return
  // The owed count starts at the full buffer size, so the first credits go
  // out right after link-up and a freed slot is returned as soon as it pops.
  reg [OWED_W-1:0] owed_q;

  assign snp_credit_o = link_active_i & (owed_q != {OWED_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= OWED_FULL;
    end else if (fan_fire && !snp_credit_o) begin
      owed_q <= owed_q + {{(OWED_W - 1) {1'b0}}, 1'b1};
    end else if (!fan_fire && snp_credit_o) begin
      owed_q <= owed_q - {{(OWED_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Verdict ring state
  reg [SNP_SLOTS-1:0] slot_valid_q;
  reg [SNP_SLOTS*SNP_ID_W-1:0] slot_id_q;
  reg [SNP_SLOTS*LINE_W-1:0] slot_line_q;
  reg [SNP_SLOTS*AGENT_W-1:0] slot_src_q;
  reg [SNP_SLOTS*CORES-1:0] slot_got_q;
  reg [SNP_SLOTS-1:0] slot_retry_q;
  reg [SNP_SLOTS-1:0] slot_data_q;
  reg [SLOT_W-1:0] wr_slot_q;
  reg [SLOT_W-1:0] rd_slot_q;
  reg [SLOT_W:0] slot_count_q;
  reg [CORES*SLOT_W-1:0] vrd_slot_q;

  // Fan-out register
  wire [SNPOP_W-1:0] head_op;
  wire [LINE_W-1:0] head_line;
  wire [AGENT_W-1:0] head_src;
  wire [SNP_ID_W-1:0] head_id;
  reg fan_valid_q;
  reg [SNPOP_W-1:0] fan_op_q;
  reg [LINE_W-1:0] fan_line_q;
  reg [AGENT_W-1:0] fan_src_q;

  assign fan_fire = snpq_out_valid & (slot_count_q != SLOTS_FULL);
  assign {head_op, head_line, head_src, head_id} = snpq_out_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fan_valid_q <= 1'b0;
      fan_op_q <= SNP_ONCE;
      fan_line_q <= {LINE_W{1'b0}};
      fan_src_q <= {AGENT_W{1'b0}};
    end else begin
      fan_valid_q <= fan_fire;
      if (fan_fire) begin
        fan_op_q   <= head_op;
        fan_line_q <= head_line;
        fan_src_q  <= head_src;
      end
    end
  end

  assign snp_fan_valid_o = fan_valid_q;
  assign snp_fan_op_o = fan_op_q;
  assign snp_fan_line_o = fan_line_q;
  assign snp_fan_src_o = fan_src_q;

  // Verdicts sorted by slot
  reg [SNP_SLOTS*CORES-1:0] vrd_hit;
  reg [SNP_SLOTS-1:0] vrd_retry;
  reg [SNP_SLOTS-1:0] vrd_data;

  always @(*) begin
    vrd_hit   = {SNP_SLOTS * CORES{1'b0}};
    vrd_retry = {SNP_SLOTS{1'b0}};
    vrd_data  = {SNP_SLOTS{1'b0}};
    for (s = 0; s < SNP_SLOTS; s = s + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        if (snp_vrd_valid_i[c] && vrd_slot_q[c*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]) begin
          vrd_hit[s*CORES+c] = 1'b1;
          if (snp_vrd_i[c*VRD_W+:VRD_W] == VRD_RETRY) begin
            vrd_retry[s] = 1'b1;
          end
          if (snp_vrd_i[c*VRD_W+:VRD_W] == VRD_DATA) begin
            vrd_data[s] = 1'b1;
          end
        end
      end
    end
  end

  // Oldest snoop
  reg [DS_W-1:0] ds_state_q;
  reg head_done;
  reg head_retry;
  reg head_data;
  reg [SNP_ID_W-1:0] res_id;
  reg [LINE_W-1:0] res_line;
  reg [AGENT_W-1:0] res_src;
  wire resolve;

  always @(*) begin
    head_done  = 1'b0;
    head_retry = 1'b0;
    head_data  = 1'b0;
    res_id     = {SNP_ID_W{1'b0}};
    res_line   = {LINE_W{1'b0}};
    res_src    = {AGENT_W{1'b0}};
    for (h = 0; h < SNP_SLOTS; h = h + 1) begin
      if (rd_slot_q == h[SLOT_W-1:0]) begin
        head_done  = slot_valid_q[h] & (&slot_got_q[h*CORES+:CORES]);
        head_retry = slot_retry_q[h];
        head_data  = slot_data_q[h];
        res_id     = slot_id_q[h*SNP_ID_W+:SNP_ID_W];
        res_line   = slot_line_q[h*LINE_W+:LINE_W];
        res_src    = slot_src_q[h*AGENT_W+:AGENT_W];
      end
    end
  end

  assign resolve = head_done & (ds_state_q == DS_IDLE);

  // Merged result register
  reg res_valid_q;
  reg res_retry_q;
  reg [LINE_W-1:0] res_line_q;
  reg [AGENT_W-1:0] res_src_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_retry_q <= 1'b0;
      res_line_q  <= {LINE_W{1'b0}};
      res_src_q   <= {AGENT_W{1'b0}};
    end else begin
      res_valid_q <= resolve;
      res_retry_q <= resolve & head_retry;
      if (resolve) begin
        res_line_q <= res_line;
        res_src_q  <= res_src;
      end
    end
  end

  assign snp_res_valid_o = res_valid_q;
  assign snp_res_retry_o = res_retry_q;
  assign snp_res_line_o  = res_line_q;
  assign snp_res_src_o   = res_src_q;

  // Ring update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {SNP_SLOTS{1'b0}};
      slot_id_q <= {SNP_SLOTS * SNP_ID_W{1'b0}};
      slot_line_q <= {SNP_SLOTS * LINE_W{1'b0}};
      slot_src_q <= {SNP_SLOTS * AGENT_W{1'b0}};
      slot_got_q <= {SNP_SLOTS * CORES{1'b0}};
      slot_retry_q <= {SNP_SLOTS{1'b0}};
      slot_data_q <= {SNP_SLOTS{1'b0}};
      wr_slot_q <= {SLOT_W{1'b0}};
      rd_slot_q <= {SLOT_W{1'b0}};
      slot_count_q <= {(SLOT_W + 1) {1'b0}};
      vrd_slot_q <= {CORES * SLOT_W{1'b0}};
    end else begin
      for (r = 0; r < SNP_SLOTS; r = r + 1) begin
        if (fan_fire && wr_slot_q == r[SLOT_W-1:0]) begin
          slot_valid_q[r] <= 1'b1;
          slot_id_q[r*SNP_ID_W+:SNP_ID_W] <= head_id;
          slot_line_q[r*LINE_W+:LINE_W] <= head_line;
          slot_src_q[r*AGENT_W+:AGENT_W] <= head_src;
          slot_got_q[r*CORES+:CORES] <= vrd_hit[r*CORES+:CORES];
          slot_retry_q[r] <= vrd_retry[r];
          slot_data_q[r] <= vrd_data[r];
        end else begin
          if (resolve && rd_slot_q == r[SLOT_W-1:0]) begin
            slot_valid_q[r] <= 1'b0;
          end
          slot_got_q[r*CORES+:CORES] <= slot_got_q[r*CORES+:CORES] | vrd_hit[r*CORES+:CORES];
          slot_retry_q[r] <= slot_retry_q[r] | vrd_retry[r];
          slot_data_q[r] <= slot_data_q[r] | vrd_data[r];
        end
      end

      if (fan_fire) begin
        wr_slot_q <= wr_slot_q + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
      if (resolve) begin
        rd_slot_q <= rd_slot_q + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end
      if (fan_fire && !resolve) begin
        slot_count_q <= slot_count_q + {{SLOT_W{1'b0}}, 1'b1};
      end else if (!fan_fire && resolve) begin
        slot_count_q <= slot_count_q - {{SLOT_W{1'b0}}, 1'b1};
      end

      for (v = 0; v < CORES; v = v + 1) begin
        if (snp_vrd_valid_i[v]) begin
          vrd_slot_q[v*SLOT_W+:SLOT_W] <= vrd_slot_q[v*SLOT_W+:SLOT_W] + {{(SLOT_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  // Owner data, one beat a cycle from at most one core
  reg [BEAT_W-1:0] owner_data;
  wire owner_valid;

  assign owner_valid = |snp_data_valid_i;

  always @(*) begin
    owner_data = {BEAT_W{1'b0}};
    for (d = 0; d < CORES; d = d + 1) begin
      if (snp_data_valid_i[d]) begin
        owner_data = owner_data | snp_data_i[d*BEAT_W+:BEAT_W];
      end
    end
  end

  // Response and data staging
  // ACK_DATA beats leave in consecutive cycles, so beat 0 is parked until
  // beat 1 has arrived, whatever gap the owner leaves between them. The owner
  // sends its beats only after the result pulse, and we drop beats that come
  // while no ACK_DATA is waiting.
  reg [SNP_ID_W-1:0] ds_id_q;
  reg [BEAT_W-1:0] ds_buf_q;
  reg srsp_valid_q;
  reg [SNP_ID_W-1:0] srsp_id_q;
  reg [SRSP_W-1:0] srsp_resp_q;
  reg srsp_beat_q;
  reg [BEAT_W-1:0] srsp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_state_q <= DS_IDLE;
      ds_id_q <= {SNP_ID_W{1'b0}};
      srsp_valid_q <= 1'b0;
      srsp_id_q <= {SNP_ID_W{1'b0}};
      srsp_resp_q <= SRSP_ACK;
      srsp_beat_q <= 1'b0;
    end else begin
      srsp_valid_q <= 1'b0;
      case (ds_state_q)
        DS_IDLE: begin
          if (resolve && !head_retry && head_data) begin
            ds_id_q <= res_id;
            ds_state_q <= DS_WAIT0;
          end else if (resolve) begin
            srsp_valid_q <= 1'b1;
            srsp_id_q <= res_id;
            srsp_resp_q <= head_retry ? SRSP_RETRY : SRSP_ACK;
            srsp_beat_q <= 1'b0;
          end
        end
        DS_WAIT0: begin
          if (owner_valid) begin
            ds_state_q <= DS_WAIT1;
          end
        end
        DS_WAIT1: begin
          if (owner_valid) begin
            srsp_valid_q <= 1'b1;
            srsp_id_q <= ds_id_q;
            srsp_resp_q <= SRSP_ACK_DATA;
            srsp_beat_q <= 1'b0;
            ds_state_q <= DS_SEND1;
          end
        end
        default: begin
          srsp_valid_q <= 1'b1;
          srsp_beat_q  <= 1'b1;
          ds_state_q   <= DS_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((ds_state_q == DS_WAIT0 || ds_state_q == DS_WAIT1) && owner_valid) begin
      ds_buf_q <= owner_data;
    end
    if (ds_state_q == DS_WAIT1 && owner_valid) begin
      srsp_data_q <= ds_buf_q;
    end else if (ds_state_q == DS_SEND1) begin
      srsp_data_q <= ds_buf_q;
    end
  end

  assign srsp_valid_o = srsp_valid_q;
  assign srsp_id_o = srsp_id_q;
  assign srsp_resp_o = srsp_resp_q;
  assign srsp_beat_o = srsp_beat_q;
  assign srsp_data_o = srsp_data_q;

endmodule
