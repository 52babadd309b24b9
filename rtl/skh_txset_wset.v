// Transactional write set: entry table and memory requests
// Thirty-two line entries with their tags, byte-valid masks and states in
// flops. A store's first write to a line allocates an entry, which asks for
// ownership with a ReadUnique at once. The commit turns every speculative
// entry into a committed one, and committed entries drain by WriteBack. An
// entry whose ReadUnique is still out when its transaction aborts is kept as
// an orphan until both response beats are back, so its id is never reused
// while in flight.
module skh_txset_wset (
    clk,
    rst_n,
    next_load_i,
    next_line_i,
    acc_line_i,
    acc_spec_o,
    acc_busy_o,
    acc_entry_o,
    alloc_i,
    alloc_lane_i,
    alloc_line_i,
    alloc_entry_o,
    free_avail_o,
    spec_full_o,
    mset_i,
    mset_entry_i,
    mset_beat_i,
    mset_bytes_i,
    ehd_entry_i,
    ehd_beat_i,
    ehd_mask_o,
    ehd_owned_o,
    ehd_err_o,
    lrd_entry_i,
    lrd_beat_i,
    lrd_mask_o,
    snp_line_i,
    snp_spec_o,
    snp_commit_o,
    snp_unique_o,
    snp_entry_o,
    take_i,
    take_entry_i,
    pin_i,
    commit_i,
    abort_i,
    stop_i,
    owned_o,
    spec_any_o,
    mem_err_o,
    mp_req_valid_o,
    mp_req_ready_i,
    mp_req_op_o,
    mp_req_line_o,
    mp_req_id_o,
    mp_rsp_valid_i,
    mp_rsp_op_i,
    mp_rsp_id_i,
    mp_rsp_beat_i,
    mp_rsp_err_i,
    wb_start_o,
    wb_entry_o,
    wd_idle_i
);

  `include "skh_defs.vh"

  localparam ENT_W = 5;
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_SPEC = 3'd1;
  localparam [ST_W-1:0] ST_COMMIT = 3'd2;
  localparam [ST_W-1:0] ST_DRAIN = 3'd3;
  localparam [ST_W-1:0] ST_ORPHAN = 3'd4;
  localparam LINE_BYTES = 64;
  localparam BEAT_BYTES = 32;

  input wire clk;
  input wire rst_n;

  // Pair entering the access stage next cycle
  input wire next_load_i;
  input wire [2*LINE_W-1:0] next_line_i;

  // Access lookups, both lanes
  input wire [2*LINE_W-1:0] acc_line_i;
  output reg [1:0] acc_spec_o;
  output reg [1:0] acc_busy_o;
  output reg [2*ENT_W-1:0] acc_entry_o;

  // Allocation
  input wire alloc_i;
  input wire alloc_lane_i;
  input wire [LINE_W-1:0] alloc_line_i;
  output reg [ENT_W-1:0] alloc_entry_o;
  output wire free_avail_o;
  output wire spec_full_o;

  // Store bytes
  input wire mset_i;
  input wire [ENT_W-1:0] mset_entry_i;
  input wire mset_beat_i;
  input wire [BEAT_BYTES-1:0] mset_bytes_i;

  // Entry state for the access at the head of the execution queue
  input wire [ENT_W-1:0] ehd_entry_i;
  input wire ehd_beat_i;
  output wire [BEAT_BYTES-1:0] ehd_mask_o;
  output wire ehd_owned_o;
  output wire ehd_err_o;

  // Byte-valid bits for the line read in its output cycle
  input wire [ENT_W-1:0] lrd_entry_i;
  input wire lrd_beat_i;
  output wire [BEAT_BYTES-1:0] lrd_mask_o;

  // Snoop check and its result
  input wire [LINE_W-1:0] snp_line_i;
  output wire snp_spec_o;
  output wire snp_commit_o;
  output wire snp_unique_o;
  output reg [ENT_W-1:0] snp_entry_o;
  input wire take_i;
  input wire [ENT_W-1:0] take_entry_i;
  input wire [WSET_LINES-1:0] pin_i;

  // Controller
  input wire commit_i;
  input wire abort_i;
  input wire stop_i;
  output wire owned_o;
  output wire spec_any_o;
  output wire mem_err_o;

  // Memory port
  output wire mp_req_valid_o;
  input wire mp_req_ready_i;
  output wire [REQOP_W-1:0] mp_req_op_o;
  output wire [LINE_W-1:0] mp_req_line_o;
  output wire [7:0] mp_req_id_o;
  input wire mp_rsp_valid_i;
  input wire [RSPOP_W-1:0] mp_rsp_op_i;
  input wire [ENT_W-1:0] mp_rsp_id_i;
  input wire mp_rsp_beat_i;
  input wire mp_rsp_err_i;

  // Drain
  output wire wb_start_o;
  output wire [ENT_W-1:0] wb_entry_o;
  input wire wd_idle_i;

  integer e;
  integer l;
  integer k;
  integer b;

  reg [ST_W-1:0] st_q[0:WSET_LINES-1];
  reg [LINE_W-1:0] tag_q[0:WSET_LINES-1];
  reg [LINE_BYTES-1:0] mask_q[0:WSET_LINES-1];
  reg [1:0] filled_q[0:WSET_LINES-1];
  reg [WSET_LINES-1:0] err_q;
  reg [WSET_LINES-1:0] ru_need_q;
  reg [WSET_LINES-1:0] ru_out_q;
  reg [WSET_LINES-1:0] gone_q;
  reg [WSET_LINES-1:0] wb_ack_q;

  // State vectors
  reg [WSET_LINES-1:0] is_free;
  reg [WSET_LINES-1:0] is_spec;
  reg [WSET_LINES-1:0] is_commit;
  reg [WSET_LINES-1:0] is_drain;
  reg [WSET_LINES-1:0] spec_waiting;

  always @(*) begin
    for (e = 0; e < WSET_LINES; e = e + 1) begin
      is_free[e] = st_q[e] == ST_FREE;
      is_spec[e] = st_q[e] == ST_SPEC;
      is_commit[e] = st_q[e] == ST_COMMIT;
      is_drain[e] = st_q[e] == ST_DRAIN;
      spec_waiting[e] = is_spec[e] & (ru_need_q[e] | ru_out_q[e] | err_q[e]);
    end
  end

  assign free_avail_o = |is_free;
  assign spec_full_o = &is_spec;
  assign spec_any_o = |is_spec;
  assign owned_o = ~(|spec_waiting);

  // Tag compare, one cycle ahead of the access stage
  // The pair in the access stage is the only one that allocates, so its own
  // allocation is the only tag change we bypass: into the compare of the next
  // pair in the loading cycle, and into its own match bits otherwise.
  reg [2*WSET_LINES-1:0] look_match_q;
  reg [2*WSET_LINES-1:0] look_match_next;
  reg [3:0] next_same;
  wire acc_same = acc_line_i[0+:LINE_W] == acc_line_i[LINE_W+:LINE_W];

  // Both access lines against both next lines, ahead of the allocation choice
  always @(*) begin
    for (l = 0; l < 2; l = l + 1) begin
      for (b = 0; b < 2; b = b + 1) begin
        next_same[2*l+b] = acc_line_i[b*LINE_W+:LINE_W] == next_line_i[l*LINE_W+:LINE_W];
      end
    end
  end

  always @(*) begin
    for (l = 0; l < 2; l = l + 1) begin
      for (e = 0; e < WSET_LINES; e = e + 1) begin
        if (next_load_i) begin
          if (alloc_i && alloc_entry_o == e[ENT_W-1:0]) begin
            look_match_next[l*WSET_LINES+e] = next_same[2*l+alloc_lane_i];
          end else begin
            look_match_next[l*WSET_LINES+e] = tag_q[e] == next_line_i[l*LINE_W+:LINE_W];
          end
        end else if (alloc_i && alloc_entry_o == e[ENT_W-1:0]) begin
          look_match_next[l*WSET_LINES+e] = (alloc_lane_i == l[0]) | acc_same;
        end else begin
          look_match_next[l*WSET_LINES+e] = look_match_q[l*WSET_LINES+e];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_match_q <= {2 * WSET_LINES{1'b0}};
    end else begin
      look_match_q <= look_match_next;
    end
  end

  // Access lookups
  reg [WSET_LINES-1:0] acc_match;

  always @(*) begin
    acc_spec_o  = 2'b00;
    acc_busy_o  = 2'b00;
    acc_entry_o = {2 * ENT_W{1'b0}};
    for (l = 0; l < 2; l = l + 1) begin
      for (e = 0; e < WSET_LINES; e = e + 1) begin
        acc_match[e] = ~is_free[e] & look_match_q[l*WSET_LINES+e];
      end
      acc_spec_o[l] = |(acc_match & is_spec);
      acc_busy_o[l] = |(acc_match & ~is_spec);
      for (e = WSET_LINES - 1; e >= 0; e = e - 1) begin
        if (acc_match[e] && is_spec[e]) begin
          acc_entry_o[l*ENT_W+:ENT_W] = e[ENT_W-1:0];
        end
      end
    end
  end

  // Allocation picks the lowest free entry
  always @(*) begin
    alloc_entry_o = {ENT_W{1'b0}};
    for (e = WSET_LINES - 1; e >= 0; e = e - 1) begin
      if (is_free[e]) begin
        alloc_entry_o = e[ENT_W-1:0];
      end
    end
  end

  // Entry state reads
  wire [LINE_BYTES-1:0] ehd_line_mask = mask_q[ehd_entry_i];
  wire [LINE_BYTES-1:0] lrd_line_mask = mask_q[lrd_entry_i];
  wire [1:0] ehd_filled = filled_q[ehd_entry_i];

  assign ehd_mask_o = ehd_beat_i ? ehd_line_mask[BEAT_BYTES+:BEAT_BYTES] : ehd_line_mask[0+:BEAT_BYTES];
  assign ehd_owned_o = &ehd_filled;
  assign ehd_err_o = err_q[ehd_entry_i];
  assign lrd_mask_o = lrd_beat_i ? lrd_line_mask[BEAT_BYTES+:BEAT_BYTES] : lrd_line_mask[0+:BEAT_BYTES];

  // Snoop lookup
  // A line taken away by a snoop, or whose WriteBack is done, no longer
  // answers, although its entry may still wait for the WriteBack or the data.
  reg [WSET_LINES-1:0] snp_match;
  reg [WSET_LINES-1:0] snp_owner;

  always @(*) begin
    snp_entry_o = {ENT_W{1'b0}};
    for (e = 0; e < WSET_LINES; e = e + 1) begin
      snp_match[e] = tag_q[e] == snp_line_i;
      snp_owner[e] = (is_commit[e] | (is_drain[e] & ~wb_ack_q[e])) & ~gone_q[e];
    end
    for (e = WSET_LINES - 1; e >= 0; e = e - 1) begin
      if (snp_match[e] && (is_spec[e] || snp_owner[e])) begin
        snp_entry_o = e[ENT_W-1:0];
      end
    end
  end

  // A speculative line whose ReadUnique has not left the block is not a
  // conflict, because the home orders that ReadUnique after the snooping
  // request. The fan-out register makes this race common, when a store takes
  // a line in the cycles between a drain's completion and the next snoop.
  assign snp_spec_o   = |(snp_match & is_spec & ~ru_need_q);
  assign snp_commit_o = |(snp_match & snp_owner);
  assign snp_unique_o = |(snp_match & ru_out_q & ~is_free);

  // Request register
  reg req_valid_q;
  reg [REQOP_W-1:0] req_op_q;
  reg [LINE_W-1:0] req_line_q;
  reg [ENT_W-1:0] req_entry_q;

  // A WriteBack still waiting here has not reached the home, so a snoop that
  // takes its line withdraws it. The request slot is then free for the
  // ReadUnique of a store that waits for the line, which cannot wait behind
  // a WriteBack held up for WDAT credits.
  wire wb_busy = req_valid_q & (req_op_q == REQ_WRITE_BACK);
  wire wb_drop = wb_busy & ~mp_req_ready_i & take_i & (take_entry_i == req_entry_q);
  wire req_load = ~req_valid_q | mp_req_ready_i | wb_drop;
  wire [WSET_LINES-1:0] ru_cand = ru_need_q & is_spec;
  wire [WSET_LINES-1:0] wb_cand = is_commit & ~gone_q;
  wire ru_go = req_load & ~abort_i & ~stop_i & (|ru_cand);
  reg [ENT_W-1:0] ru_pick;
  reg [ENT_W-1:0] wb_pick;

  // A line being taken now is not loaded, so no WriteBack waits for a freed entry
  wire wb_go = req_load & ~(|ru_cand) & wd_idle_i & ~wb_busy & (|wb_cand)
      & ~(take_i & (take_entry_i == wb_pick));

  always @(*) begin
    ru_pick = {ENT_W{1'b0}};
    wb_pick = {ENT_W{1'b0}};
    for (e = WSET_LINES - 1; e >= 0; e = e - 1) begin
      if (ru_cand[e]) begin
        ru_pick = e[ENT_W-1:0];
      end
      if (wb_cand[e]) begin
        wb_pick = e[ENT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_op_q <= REQ_READ_UNIQUE;
      req_line_q <= {LINE_W{1'b0}};
      req_entry_q <= {ENT_W{1'b0}};
    end else if (req_load) begin
      req_valid_q <= ru_go | wb_go;
      // The request is picked from the candidates alone. A snoop result, an
      // abort or a stop of this cycle reaches only the valid, so the late
      // inputs do not steer the line mux.
      if (|ru_cand) begin
        req_op_q <= REQ_READ_UNIQUE;
        req_line_q <= tag_q[ru_pick];
        req_entry_q <= ru_pick;
      end else begin
        req_op_q <= REQ_WRITE_BACK;
        req_line_q <= tag_q[wb_pick];
        req_entry_q <= wb_pick;
      end
    end
  end

  assign mp_req_valid_o = req_valid_q;
  assign mp_req_op_o = req_op_q;
  assign mp_req_line_o = req_line_q;
  assign mp_req_id_o = {3'b000, req_entry_q};
  assign wb_start_o = req_valid_q & mp_req_ready_i & (req_op_q == REQ_WRITE_BACK);
  assign wb_entry_o = req_entry_q;

  // Responses
  wire [ENT_W-1:0] rsp_entry = mp_rsp_id_i;
  wire rsp_data = mp_rsp_valid_i & (mp_rsp_op_i == RSP_DATA);
  wire rsp_wb = mp_rsp_valid_i & (mp_rsp_op_i == RSP_WB_DONE);

  assign mem_err_o = rsp_data & mp_rsp_err_i & is_spec[rsp_entry] & ~abort_i;

  // Fill beats by entry
  reg [2*WSET_LINES-1:0] fill_now;
  reg [2*WSET_LINES-1:0] filled_next;
  reg [  WSET_LINES-1:0] fill_done;

  always @(*) begin
    for (e = 0; e < WSET_LINES; e = e + 1) begin
      fill_now[2*e+:2] = 2'b00;
      if (rsp_data && rsp_entry == e[ENT_W-1:0]) begin
        fill_now[2*e+:2] = mp_rsp_beat_i ? 2'b10 : 2'b01;
      end
      filled_next[2*e+:2] = filled_q[e] | fill_now[2*e+:2];
      fill_done[e] = filled_next[2*e+:2] == 2'b11;
    end
  end

  // Entry update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < WSET_LINES; k = k + 1) begin
        st_q[k] <= ST_FREE;
        filled_q[k] <= 2'b00;
      end
      err_q <= {WSET_LINES{1'b0}};
      ru_need_q <= {WSET_LINES{1'b0}};
      ru_out_q <= {WSET_LINES{1'b0}};
      gone_q <= {WSET_LINES{1'b0}};
      wb_ack_q <= {WSET_LINES{1'b0}};
    end else begin
      for (k = 0; k < WSET_LINES; k = k + 1) begin
        case (st_q[k])
          ST_FREE: begin
            if (alloc_i && alloc_entry_o == k[ENT_W-1:0]) begin
              st_q[k] <= ST_SPEC;
              filled_q[k] <= 2'b00;
              err_q[k] <= 1'b0;
              ru_need_q[k] <= 1'b1;
              ru_out_q[k] <= 1'b0;
              gone_q[k] <= 1'b0;
              wb_ack_q[k] <= 1'b0;
            end
          end

          ST_SPEC: begin
            filled_q[k] <= filled_next[2*k+:2];
            if (|fill_now[2*k+:2]) begin
              err_q[k] <= err_q[k] | mp_rsp_err_i;
            end
            if (abort_i) begin
              ru_need_q[k] <= 1'b0;
              ru_out_q[k] <= ru_out_q[k] & ~fill_done[k];
              st_q[k] <= (ru_out_q[k] && !fill_done[k]) ? ST_ORPHAN : ST_FREE;
            end else begin
              if (ru_go && ru_pick == k[ENT_W-1:0]) begin
                ru_need_q[k] <= 1'b0;
                ru_out_q[k]  <= 1'b1;
              end else if (fill_done[k]) begin
                ru_out_q[k] <= 1'b0;
              end
              if (commit_i) begin
                st_q[k] <= ST_COMMIT;
              end
            end
          end

          ST_COMMIT: begin
            if (take_i && take_entry_i == k[ENT_W-1:0]) begin
              gone_q[k] <= 1'b1;
            end
            if (gone_q[k] && !pin_i[k]) begin
              st_q[k] <= ST_FREE;
            end else if (wb_start_o && req_entry_q == k[ENT_W-1:0]) begin
              st_q[k] <= ST_DRAIN;
            end
          end

          ST_DRAIN: begin
            if (take_i && take_entry_i == k[ENT_W-1:0]) begin
              gone_q[k] <= 1'b1;
            end
            if (rsp_wb && rsp_entry == k[ENT_W-1:0]) begin
              wb_ack_q[k] <= 1'b1;
            end
            if (wb_ack_q[k] && !pin_i[k]) begin
              st_q[k] <= ST_FREE;
            end
          end

          default: begin
            filled_q[k] <= filled_next[2*k+:2];
            if (fill_done[k]) begin
              ru_out_q[k] <= 1'b0;
              st_q[k] <= ST_FREE;
            end
          end
        endcase
      end
    end
  end

  // Tags and byte-valid masks
  // The entry that the next allocation would take is written in every cycle,
  // whether or not the allocation happens. A free entry is never read, and
  // this keeps the allocation decision off some 3,000 flop enables.
  always @(posedge clk) begin
    for (k = 0; k < WSET_LINES; k = k + 1) begin
      if (is_free[k] && alloc_entry_o == k[ENT_W-1:0]) begin
        tag_q[k]  <= alloc_line_i;
        mask_q[k] <= {LINE_BYTES{1'b0}};
      end else if (mset_i && mset_entry_i == k[ENT_W-1:0]) begin
        if (mset_beat_i) begin
          mask_q[k][BEAT_BYTES+:BEAT_BYTES] <= mask_q[k][BEAT_BYTES+:BEAT_BYTES] | mset_bytes_i;
        end else begin
          mask_q[k][0+:BEAT_BYTES] <= mask_q[k][0+:BEAT_BYTES] | mset_bytes_i;
        end
      end
    end
  end

endmodule
