// Assertions for skh_txset
module skh_txset_chk #(
    parameter CORE_ID = 0
) (
    clk,
    rst_n,
    txa_req_valid_i,
    txa_req_ready_o,
    txa_rsp_valid_o,
    txa_rsp_status_o,
    ctl_active_i,
    ctl_susp_i,
    ctl_abort_i,
    ctl_hold_i,
    ctl_commit_i,
    ctl_owned_o,
    ctl_vrd_pending_o,
    ctl_abort_req_o,
    ctl_abort_reason_o,
    ctl_clear_done_o,
    ad_valid_i,
    ad_ready_o,
    ad_held,
    ad_end,
    mp_req_valid_o,
    mp_req_ready_i,
    mp_req_op_o,
    mp_req_line_o,
    mp_req_id_o,
    mp_wdat_valid_o,
    mp_wdat_ready_i,
    mp_wdat_data_o,
    mp_rsp_valid_i,
    mp_rsp_op_i,
    mp_rsp_id_i,
    mp_rsp_beat_i,
    snp_valid_i,
    snp_room,
    snp_vrd_valid_o,
    snp_vrd_o,
    snp_res_valid_i,
    snp_res_retry_i,
    snp_data_valid_o,
    pair_count,
    ex_count,
    ws_alloc,
    ws_alloc_entry,
    ws_alloc_line,
    ws_mset,
    ehd_entry,
    read_cap,
    ln_set,
    rs_valid,
    rs_tag,
    ws_state,
    ws_tag,
    ws_gone,
    fill_we,
    head_valid,
    head_line,
    ws_look_match,
    rs_tag_match,
    rs_way_valid,
    rs_lines_equal,
    rs_sets_equal,
    snp_line,
    snp_rs_line,
    snp_ws_line,
    pair_susp,
    lane_go,
    rs_ins,
    ex_push,
    susp_refuse
);

  `include "skh_defs.vh"

  localparam LANES = 2;
  localparam ENT_W = 5;
  localparam SET_W = 4;
  localparam RS_SLOTS = RSET_SETS * RSET_WAYS;
  localparam RTAG_W = LINE_W - SET_W;
  localparam WS_ST_W = 3;
  localparam COUNT_W = 2;

  input logic clk;
  input logic rst_n;

  input logic [LANES-1:0] txa_req_valid_i;
  input logic [LANES-1:0] txa_req_ready_o;
  input logic [LANES-1:0] txa_rsp_valid_o;
  input logic [LANES*TXR_W-1:0] txa_rsp_status_o;

  input logic ctl_active_i;
  input logic ctl_susp_i;
  input logic ctl_abort_i;
  input logic ctl_hold_i;
  input logic ctl_commit_i;
  input logic ctl_owned_o;
  input logic ctl_vrd_pending_o;
  input logic ctl_abort_req_o;
  input logic [ABR_W-1:0] ctl_abort_reason_o;
  input logic ctl_clear_done_o;

  input logic ad_valid_i;
  input logic ad_ready_o;
  input logic ad_held;
  input logic ad_end;

  input logic mp_req_valid_o;
  input logic mp_req_ready_i;
  input logic [REQOP_W-1:0] mp_req_op_o;
  input logic [LINE_W-1:0] mp_req_line_o;
  input logic [PORT_ID_W-1:0] mp_req_id_o;
  input logic mp_wdat_valid_o;
  input logic mp_wdat_ready_i;
  input logic [BEAT_W-1:0] mp_wdat_data_o;
  input logic mp_rsp_valid_i;
  input logic [RSPOP_W-1:0] mp_rsp_op_i;
  input logic [PORT_ID_W-1:0] mp_rsp_id_i;
  input logic mp_rsp_beat_i;

  input logic snp_valid_i;
  input logic snp_room;
  input logic snp_vrd_valid_o;
  input logic [VRD_W-1:0] snp_vrd_o;
  input logic snp_res_valid_i;
  input logic snp_res_retry_i;
  input logic snp_data_valid_o;

  input logic [COUNT_W-1:0] pair_count;
  input logic [COUNT_W-1:0] ex_count;
  input logic ws_alloc;
  input logic [ENT_W-1:0] ws_alloc_entry;
  input logic [LINE_W-1:0] ws_alloc_line;
  input logic ws_mset;
  input logic [ENT_W-1:0] ehd_entry;
  input logic [LANES-1:0] read_cap;
  input logic [LANES*SET_W-1:0] ln_set;
  input logic [RS_SLOTS-1:0] rs_valid;
  input logic [RTAG_W-1:0] rs_tag[RS_SLOTS];
  input logic [WS_ST_W-1:0] ws_state[WSET_LINES];
  input logic [LINE_W-1:0] ws_tag[WSET_LINES];
  input logic [WSET_LINES-1:0] ws_gone;
  input logic fill_we;
  input logic head_valid;
  input logic [LANES*LINE_W-1:0] head_line;
  input logic [LANES*WSET_LINES-1:0] ws_look_match;
  input logic [LANES*RSET_WAYS-1:0] rs_tag_match;
  input logic [LANES*RSET_WAYS-1:0] rs_way_valid;
  input logic rs_lines_equal;
  input logic rs_sets_equal;
  input logic [LINE_W-1:0] snp_line;
  input logic [LINE_W-1:0] snp_rs_line;
  input logic [LINE_W-1:0] snp_ws_line;
  input logic pair_susp;
  input logic [LANES-1:0] lane_go;
  input logic [LANES-1:0] rs_ins;
  input logic ex_push;
  input logic susp_refuse;

  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_SPEC = 3'd1;
  localparam logic [2:0] ST_COMMIT = 3'd2;
  localparam logic [2:0] ST_ORPHAN = 3'd4;

  default clocking cb @(posedge clk);
  endclocking
  // Assertions sample the asynchronous reset, which is harmless here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Ids in flight at the memory port
  logic [31:0] ru_out;
  logic [31:0] wb_out;
  logic [31:0] ru_beat0;
  logic [31:0] ru_beat1;
  int wdat_owed;

  wire req_take = mp_req_valid_o && mp_req_ready_i;
  wire [4:0] req_entry = mp_req_id_o[4:0];
  wire [4:0] rsp_entry = mp_rsp_id_i[4:0];
  wire rsp_data = mp_rsp_valid_i && mp_rsp_op_i == RSP_DATA;
  wire rsp_wb = mp_rsp_valid_i && mp_rsp_op_i == RSP_WB_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ru_out <= '0;
      wb_out <= '0;
      ru_beat0 <= '0;
      ru_beat1 <= '0;
      wdat_owed <= 0;
    end else begin
      if (req_take && mp_req_op_o == REQ_READ_UNIQUE) begin
        ru_out[req_entry]   <= 1'b1;
        ru_beat0[req_entry] <= 1'b0;
        ru_beat1[req_entry] <= 1'b0;
      end
      if (rsp_data) begin
        if (mp_rsp_beat_i) ru_beat1[rsp_entry] <= 1'b1;
        else ru_beat0[rsp_entry] <= 1'b1;
        if (mp_rsp_beat_i ? ru_beat0[rsp_entry] : ru_beat1[rsp_entry]) ru_out[rsp_entry] <= 1'b0;
      end
      if (req_take && mp_req_op_o == REQ_WRITE_BACK) wb_out[req_entry] <= 1'b1;
      if (rsp_wb) wb_out[rsp_entry] <= 1'b0;
      wdat_owed <= wdat_owed + ((req_take && mp_req_op_o == REQ_WRITE_BACK) ? 2 : 0)
          - int'(mp_wdat_valid_o && mp_wdat_ready_i);
    end
  end

  a_id_free :
  assert property (req_take |-> !ru_out[req_entry] && !wb_out[req_entry])
  else $error("core %0d: id %0d reused while in flight", CORE_ID, req_entry);

  a_req_op :
  assert property (mp_req_valid_o |-> mp_req_op_o inside {REQ_READ_UNIQUE, REQ_WRITE_BACK} && mp_req_id_o[7:5] == 3'b000)
  else $error("core %0d: bad request op or id", CORE_ID);

  a_rsp_core :
  assert property (mp_rsp_valid_i |-> mp_rsp_id_i[7:5] == 3'(CORE_ID))
  else $error("core %0d: response for another core", CORE_ID);

  a_rsp_known :
  assert property (rsp_data |-> ru_out[rsp_entry])
  else $error("core %0d: ReadUnique data for id %0d not in flight", CORE_ID, rsp_entry);

  a_wb_known :
  assert property (rsp_wb |-> wb_out[rsp_entry])
  else $error("core %0d: WriteBack done for id %0d not in flight", CORE_ID, rsp_entry);

  a_wdat_owed :
  assert property (mp_wdat_valid_o |-> wdat_owed > 0)
  else $error("core %0d: WriteBack beat before its request was taken", CORE_ID);

  // Fills are written in the cycle they arrive
  a_fill_written :
  assert property (rsp_data |-> fill_we)
  else $error("core %0d: fill beat dropped", CORE_ID);

  // Handshakes hold, but a WriteBack whose line a snoop has taken can leave
  a_req_stable :
  assert property (mp_req_valid_o && !mp_req_ready_i |=> mp_req_valid_o && $stable(
      {mp_req_op_o, mp_req_line_o, mp_req_id_o}
  ) || $past(
      mp_req_op_o
  ) == REQ_WRITE_BACK && ws_gone[$past(
      req_entry
  )])
  else $error("core %0d: request changed while waiting", CORE_ID);

  a_wb_waits_committed :
  assert property (mp_req_valid_o && !mp_req_ready_i && mp_req_op_o == REQ_WRITE_BACK |-> ws_state[req_entry] == ST_COMMIT && !ws_gone[req_entry])
  else $error("core %0d: WriteBack of entry %0d waits without its line", CORE_ID, req_entry);

  a_wdat_stable :
  assert property (mp_wdat_valid_o && !mp_wdat_ready_i |=> mp_wdat_valid_o && $stable(
      mp_wdat_data_o
  ))
  else $error("core %0d: WriteBack beat changed while waiting", CORE_ID);

  a_snp_room :
  assert property (snp_valid_i |-> snp_room)
  else $error("core %0d: snoop sent with both snoop registers full", CORE_ID);

  // One verdict per snoop, in order, and data only after a result
  int snoops;
  int verdicts;
  int results;
  int data_owed;
  logic [1:0] vrd_fifo[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoops <= 0;
      verdicts <= 0;
      results <= 0;
      data_owed <= 0;
      vrd_fifo.delete();
    end else begin
      snoops   <= snoops + int'(snp_valid_i);
      verdicts <= verdicts + int'(snp_vrd_valid_o);
      results  <= results + int'(snp_res_valid_i);
      if (snp_vrd_valid_o) vrd_fifo.push_back(snp_vrd_o);
      if (snp_res_valid_i && vrd_fifo.size() > 0) begin
        if (vrd_fifo[0] == VRD_DATA && !snp_res_retry_i)
          data_owed <= data_owed + 2 - int'(snp_data_valid_o);
        else data_owed <= data_owed - int'(snp_data_valid_o);
        void'(vrd_fifo.pop_front());
      end else begin
        data_owed <= data_owed - int'(snp_data_valid_o);
      end
    end
  end

  a_verdict_after_snoop :
  assert property (snp_vrd_valid_o |-> verdicts < snoops)
  else $error("core %0d: verdict without a snoop", CORE_ID);

  a_one_judged :
  assert property (snoops - verdicts <= 2)
  else $error("core %0d: snoops waiting for verdicts pile up", CORE_ID);

  a_result_after_verdict :
  assert property (snp_res_valid_i |-> results < verdicts)
  else $error("core %0d: merged result before this core's verdict", CORE_ID);

  a_data_owed :
  assert property (snp_data_valid_o |-> data_owed > 0)
  else $error("core %0d: snoop data without a data result", CORE_ID);

  // Controller signals
  a_abort_when_active :
  assert property (ctl_abort_req_o |-> $past(ctl_active_i && !ctl_abort_i))
  else $error("core %0d: abort request outside a live transaction", CORE_ID);

  a_abort_reason :
  assert property (ctl_abort_req_o |-> ctl_abort_reason_o inside {ABR_CONFLICT, ABR_READ_CAP, ABR_WRITE_CAP, ABR_MEM_ERROR, ABR_AD_CONFLICT, ABR_SUSPEND})
  else $error("core %0d: abort request with reason %0d", CORE_ID, ctl_abort_reason_o);

  // Accesses taken while suspended
  a_susp_active :
  assert property (ctl_susp_i |-> ctl_active_i)
  else $error("core %0d: suspended without a live transaction", CORE_ID);

  a_susp_nothing :
  assert property (head_valid && pair_susp |-> !ws_alloc && rs_ins == '0 && !ex_push)
  else $error("core %0d: access taken while suspended changed the sets", CORE_ID);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_susp_lane
    a_susp_aborted :
    assert property (head_valid && pair_susp && lane_go[lane]
                     |=> txa_rsp_valid_o[lane] && txa_rsp_status_o[lane*TXR_W+:TXR_W] == TXR_ABORTED)
    else $error("core %0d: access taken while suspended not answered ABORTED on lane %0d", CORE_ID, lane);
  end

  a_susp_reason :
  assert property (ctl_abort_req_o && ctl_abort_reason_o == ABR_SUSPEND |-> $past(susp_refuse))
  else $error("core %0d: suspend-rule abort without a refused access", CORE_ID);

  a_susp_once :
  assert property (susp_refuse |=> !susp_refuse)
  else $error("core %0d: second suspend-rule abort request", CORE_ID);

  a_commit_owned :
  assert property (ctl_commit_i |-> $past(ctl_owned_o) && pair_count == '0 && ex_count == '0)
  else $error("core %0d: commit with accesses in flight or lines not owned", CORE_ID);

  // The snoop check judges nothing while held, and a conflict verdict keeps
  // the commit decision off until its result
  a_hold :
  assert property (snp_vrd_valid_o |-> !$past(ctl_hold_i))
  else $error("core %0d: snoop judged while held", CORE_ID);

  a_conflict_pending :
  assert property (snp_vrd_valid_o && snp_vrd_o == VRD_CONFLICT && !ctl_abort_i && !$past(
      ctl_abort_i
  ) |-> ctl_vrd_pending_o)
  else $error("core %0d: conflict verdict not reported pending", CORE_ID);

  // Ownership stays low from the cycle after a transfer until it is done
  int ad_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ad_open <= 0;
    else ad_open <= ad_open + int'(ad_valid_i && ad_ready_o) - int'(ad_end);
  end

  a_ad_open :
  assert property (ad_open >= 0)
  else $error("core %0d: more transfers done than taken", CORE_ID);

  a_ad_owned :
  assert property (ad_open > 0 |-> !ctl_owned_o)
  else $error("core %0d: ownership shown with a transfer not done", CORE_ID);

  a_ad_after_lanes :
  assert property (ad_held |-> txa_req_ready_o == '0)
  else $error("core %0d: lane accesses taken while a transfer waits", CORE_ID);

  a_clear_done :
  assert property (ctl_clear_done_o |-> rs_valid == '0)
  else $error("core %0d: clear reported with read-set lines left", CORE_ID);

  // Read set: a line holds one way, and a capacity abort needs a full set
  logic rs_dup;
  logic rs_full;

  always_comb begin
    rs_dup = 1'b0;
    for (int s = 0; s < RSET_SETS; s++) begin
      for (int i = 0; i < RSET_WAYS; i++) begin
        for (int j = i + 1; j < RSET_WAYS; j++) begin
          if (rs_valid[s*RSET_WAYS+i] && rs_valid[s*RSET_WAYS+j]
              && rs_tag[s*RSET_WAYS+i] == rs_tag[s*RSET_WAYS+j]) begin
            rs_dup = 1'b1;
          end
        end
      end
    end
    rs_full = &rs_valid[ln_set[3:0]*RSET_WAYS+:RSET_WAYS];
  end

  a_rs_unique :
  assert property (!rs_dup)
  else $error("core %0d: a read-set line holds two ways", CORE_ID);

  a_rs_cap :
  assert property (read_cap[0] |-> rs_full)
  else $error("core %0d: read capacity raised with a way free", CORE_ID);

  // Lane 1 can also lose the last way of its set to lane 0 in the same cycle
  a_rs_cap_lane1 :
  assert property (read_cap[1] |-> $countones(~rs_valid[ln_set[7:4]*RSET_WAYS+:RSET_WAYS]) <= 1)
  else $error("core %0d: read capacity raised with ways free", CORE_ID);

  // Write set: one live entry a line, allocation only into a free entry, and
  // store bytes only into speculative entries
  logic ws_dup;
  logic ws_alloc_clash;
  int   ws_used;

  always_comb begin
    ws_dup = 1'b0;
    ws_alloc_clash = 1'b0;
    ws_used = 0;
    for (int i = 0; i < WSET_LINES; i++) begin
      if (ws_state[i] != ST_FREE) ws_used++;
      if (ws_state[i] != ST_FREE && ws_tag[i] == ws_alloc_line) ws_alloc_clash = 1'b1;
      for (int j = i + 1; j < WSET_LINES; j++) begin
        if (ws_state[i] != ST_FREE && ws_state[i] != ST_ORPHAN && !ws_gone[i]
            && ws_state[j] != ST_FREE && ws_state[j] != ST_ORPHAN && !ws_gone[j]
            && ws_tag[i] == ws_tag[j]) begin
          ws_dup = 1'b1;
        end
      end
    end
  end

  a_ws_unique :
  assert property (!ws_dup)
  else $error("core %0d: two live write-set entries hold one line", CORE_ID);

  a_ws_room :
  assert property (ws_alloc |-> ws_used < WSET_LINES)
  else $error("core %0d: allocation with all %0d lines in use", CORE_ID, WSET_LINES);

  a_ws_alloc_free :
  assert property (ws_alloc |-> ws_state[ws_alloc_entry] == ST_FREE && !ws_alloc_clash)
  else $error("core %0d: allocation over a used entry or a line already held", CORE_ID);

  a_store_spec :
  assert property (ws_mset |-> ws_state[ehd_entry] == ST_SPEC)
  else $error("core %0d: store bytes written to a committed or draining line", CORE_ID);

  // Match bits registered ahead of the access stage agree with the tables
  logic ws_look_ok;
  logic rs_look_ok;

  always_comb begin
    ws_look_ok = 1'b1;
    rs_look_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < WSET_LINES; i++) begin
        if (ws_state[i] != ST_FREE && ws_look_match[l*WSET_LINES+i]
            != (ws_tag[i] == head_line[l*LINE_W+:LINE_W])) begin
          ws_look_ok = 1'b0;
        end
      end
      for (int w = 0; w < RSET_WAYS; w++) begin
        if (rs_valid[ln_set[l*SET_W+:SET_W]*RSET_WAYS+w] && rs_tag_match[l*RSET_WAYS+w]
            != (rs_tag[ln_set[l*SET_W+:SET_W]*RSET_WAYS+w] == head_line[l*LINE_W+SET_W+:RTAG_W])) begin
          rs_look_ok = 1'b0;
        end
      end
    end
  end

  a_ws_look :
  assert property (head_valid |-> ws_look_ok)
  else $error("core %0d: write-set match bits of the access stage are stale", CORE_ID);

  a_rs_look :
  assert property (head_valid |-> rs_look_ok)
  else $error("core %0d: read-set match bits of the access stage are stale", CORE_ID);

  // Read-set bits registered ahead of the access stage agree with the table
  logic rs_way_ok;

  always_comb begin
    rs_way_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      for (int w = 0; w < RSET_WAYS; w++) begin
        if (rs_way_valid[l*RSET_WAYS+w] != rs_valid[ln_set[l*SET_W+:SET_W]*RSET_WAYS+w]) begin
          rs_way_ok = 1'b0;
        end
      end
    end
  end

  a_rs_way_valid :
  assert property (head_valid |-> rs_way_ok)
  else $error("core %0d: read-set valid bits of the access stage are stale", CORE_ID);

  a_rs_lane_compare :
  assert property (head_valid |-> rs_lines_equal == (head_line[0+:LINE_W] == head_line[LINE_W+:LINE_W])
      && rs_sets_equal == (head_line[0+:SET_W] == head_line[LINE_W+:SET_W]))
  else $error("core %0d: read-set lane compares of the access stage are stale", CORE_ID);

  // Copies of the snoop line register
  a_snp_line_copy :
  assert property (snp_rs_line == snp_line && snp_ws_line == snp_line)
  else $error("core %0d: a copy of the snoop line register differs from it", CORE_ID);

  // Accesses answered only while some are outstanding
  int txa_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) txa_out <= 0;
    else
      txa_out <= txa_out + $countones(
          txa_req_valid_i & txa_req_ready_o
      ) - $countones(
          txa_rsp_valid_o
      );
  end

  a_txa_answered :
  assert property (txa_out >= 0)
  else $error("core %0d: more answers than accesses", CORE_ID);

endmodule

bind skh_txset skh_txset_chk #(
    .CORE_ID(CORE_ID)
) u_skh_txset_chk (
    .clk(clk),
    .rst_n(rst_n),
    .txa_req_valid_i(txa_req_valid_i),
    .txa_req_ready_o(txa_req_ready_o),
    .txa_rsp_valid_o(txa_rsp_valid_o),
    .txa_rsp_status_o(txa_rsp_status_o),
    .ctl_active_i(ctl_active_i),
    .ctl_susp_i(ctl_susp_i),
    .ctl_abort_i(ctl_abort_i),
    .ctl_hold_i(ctl_hold_i),
    .ctl_commit_i(ctl_commit_i),
    .ctl_owned_o(ctl_owned_o),
    .ctl_vrd_pending_o(ctl_vrd_pending_o),
    .ctl_abort_req_o(ctl_abort_req_o),
    .ctl_abort_reason_o(ctl_abort_reason_o),
    .ctl_clear_done_o(ctl_clear_done_o),
    .ad_valid_i(ad_valid_i),
    .ad_ready_o(ad_ready_o),
    .ad_held(ad_held_q),
    .ad_end((ex_pop & ex_ad) | (lane_go[0] & pair_ad & ~need_ex[0])),
    .mp_req_valid_o(mp_req_valid_o),
    .mp_req_ready_i(mp_req_ready_i),
    .mp_req_op_o(mp_req_op_o),
    .mp_req_line_o(mp_req_line_o),
    .mp_req_id_o(mp_req_id_o),
    .mp_wdat_valid_o(mp_wdat_valid_o),
    .mp_wdat_ready_i(mp_wdat_ready_i),
    .mp_wdat_data_o(mp_wdat_data_o),
    .mp_rsp_valid_i(mp_rsp_valid_i),
    .mp_rsp_op_i(mp_rsp_op_i),
    .mp_rsp_id_i(mp_rsp_id_i),
    .mp_rsp_beat_i(mp_rsp_beat_i),
    .snp_valid_i(snp_valid_i),
    .snp_room(u_snp.room),
    .snp_vrd_valid_o(snp_vrd_valid_o),
    .snp_vrd_o(snp_vrd_o),
    .snp_res_valid_i(snp_res_valid_i),
    .snp_res_retry_i(snp_res_retry_i),
    .snp_data_valid_o(snp_data_valid_o),
    .pair_count(pair_count),
    .ex_count(ex_count),
    .ws_alloc(ws_alloc),
    .ws_alloc_entry(ws_alloc_entry),
    .ws_alloc_line(ws_alloc_line),
    .ws_mset(ws_mset),
    .ehd_entry(ehd_entry),
    .read_cap(read_cap),
    .ln_set({ln_line[42+:4], ln_line[0+:4]}),
    .rs_valid(u_rset.valid_q),
    .rs_tag(u_rset.tag_q),
    .ws_state(u_wset.st_q),
    .ws_tag(u_wset.tag_q),
    .ws_gone(u_wset.gone_q),
    .fill_we(u_data.fill_we),
    .head_valid(pair_valid_q),
    .head_line(ln_line),
    .ws_look_match(u_wset.look_match_q),
    .rs_tag_match(u_rset.tag_match_q),
    .rs_way_valid(u_rset.way_valid_q),
    .rs_lines_equal(u_rset.lines_equal_q),
    .rs_sets_equal(u_rset.sets_equal_q),
    .snp_line(u_snp.s1_line_q),
    .snp_rs_line(u_snp.s1_rs_line_q),
    .snp_ws_line(u_snp.s1_ws_line_q),
    .pair_susp(pair_susp),
    .lane_go(lane_go),
    .rs_ins(rs_ins),
    .ex_push(ex_push),
    .susp_refuse(susp_refuse)
);
