// Per-core transactional read set and write set
// Accesses of both lanes enter as pairs and are handled in order. A pair is
// compared against the read-set and write-set tags in the cycle before the
// access stage, where a load goes into the read set and is answered CACHE at
// once unless a speculative line holds it, and a store takes or allocates its
// write-set line. Stores and forwarded loads then go one at a time through a
// short queue to the data path. Snoops are judged apart from the accesses and
// act only on the merged result. Deferred A/D updates at END enter behind the
// accesses and take the store path, writing only if a compare with the line
// seen through our own stores passes.
module skh_txset #(
    parameter CORE_ID = 0
) (
    clk,
    rst_n,
    txa_req_valid_i,
    txa_req_ready_o,
    txa_req_store_i,
    txa_req_addr_i,
    txa_req_size_i,
    txa_req_wdata_i,
    txa_req_mask_i,
    txa_req_tag_i,
    txa_rsp_valid_o,
    txa_rsp_tag_o,
    txa_rsp_status_o,
    txa_rsp_rdata_o,
    ctl_active_i,
    ctl_susp_i,
    ctl_abort_i,
    ctl_hold_i,
    ctl_commit_i,
    ctl_holder_i,
    ctl_retry_ok_i,
    ctl_owned_o,
    ctl_vrd_pending_o,
    ctl_abort_req_o,
    ctl_abort_reason_o,
    ctl_clear_done_o,
    ad_valid_i,
    ad_ready_o,
    ad_addr_i,
    ad_cmp_i,
    ad_new_i,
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
    mp_rsp_data_i,
    mp_rsp_beat_i,
    mp_rsp_err_i,
    snp_valid_i,
    snp_op_i,
    snp_line_i,
    snp_src_i,
    snp_vrd_valid_o,
    snp_vrd_o,
    snp_res_valid_i,
    snp_res_retry_i,
    snp_chk_line_o,
    snp_chk_src_o,
    snp_retry_take_o,
    snp_data_valid_o,
    snp_data_o
);

  `include "skh_defs.vh"

  localparam LANES = 2;

  input wire clk;
  input wire rst_n;

  // Transactional accesses, two lanes
  input wire [LANES-1:0] txa_req_valid_i;
  output wire [LANES-1:0] txa_req_ready_o;
  input wire [LANES-1:0] txa_req_store_i;
  input wire [LANES*PA_W-1:0] txa_req_addr_i;
  input wire [LANES*TXA_SIZE_W-1:0] txa_req_size_i;
  input wire [LANES*TXA_DATA_W-1:0] txa_req_wdata_i;
  input wire [LANES*TXA_MASK_W-1:0] txa_req_mask_i;
  input wire [LANES*TXA_TAG_W-1:0] txa_req_tag_i;
  output wire [LANES-1:0] txa_rsp_valid_o;
  output wire [LANES*TXA_TAG_W-1:0] txa_rsp_tag_o;
  output wire [LANES*TXR_W-1:0] txa_rsp_status_o;
  output wire [LANES*TXA_DATA_W-1:0] txa_rsp_rdata_o;

  // Transaction controller
  input wire ctl_active_i;
  input wire ctl_susp_i;
  input wire ctl_abort_i;
  input wire ctl_hold_i;
  input wire ctl_commit_i;
  input wire ctl_holder_i;
  input wire ctl_retry_ok_i;
  output wire ctl_owned_o;
  output wire ctl_vrd_pending_o;
  output wire ctl_abort_req_o;
  output wire [ABR_W-1:0] ctl_abort_reason_o;
  output wire ctl_clear_done_o;

  // Deferred A/D updates at END
  input wire ad_valid_i;
  output wire ad_ready_o;
  input wire [PA_W-1:0] ad_addr_i;
  input wire [PTE_VALUE_W-1:0] ad_cmp_i;
  input wire [PTE_VALUE_W-1:0] ad_new_i;

  // Memory port
  output wire mp_req_valid_o;
  input wire mp_req_ready_i;
  output wire [REQOP_W-1:0] mp_req_op_o;
  output wire [LINE_W-1:0] mp_req_line_o;
  output wire [PORT_ID_W-1:0] mp_req_id_o;
  output wire mp_wdat_valid_o;
  input wire mp_wdat_ready_i;
  output wire [BEAT_W-1:0] mp_wdat_data_o;
  input wire mp_rsp_valid_i;
  input wire [RSPOP_W-1:0] mp_rsp_op_i;
  // verilator lint_off UNUSEDSIGNAL
  // The memory port routes responses by core, so only the entry bits count
  input wire [PORT_ID_W-1:0] mp_rsp_id_i;
  // verilator lint_on UNUSEDSIGNAL
  input wire [BEAT_W-1:0] mp_rsp_data_i;
  input wire mp_rsp_beat_i;
  input wire mp_rsp_err_i;

  // Snoops
  input wire snp_valid_i;
  input wire [SNPOP_W-1:0] snp_op_i;
  input wire [LINE_W-1:0] snp_line_i;
  input wire [AGENT_W-1:0] snp_src_i;
  output wire snp_vrd_valid_o;
  output wire [VRD_W-1:0] snp_vrd_o;
  input wire snp_res_valid_i;
  input wire snp_res_retry_i;
  output wire [LINE_W-1:0] snp_chk_line_o;
  output wire [AGENT_W-1:0] snp_chk_src_o;
  output wire snp_retry_take_o;
  output wire snp_data_valid_o;
  output wire [BEAT_W-1:0] snp_data_o;

  localparam ENT_W = 5;
  localparam GEN_W = 2;
  localparam WORD_W = 64;
  localparam WORD_BYTES = 8;

  // Lane fields of an accepted pair
  localparam LN_TAG = 0;
  localparam LN_MASK = LN_TAG + TXA_TAG_W;
  localparam LN_DATA = LN_MASK + WORD_BYTES;
  localparam LN_SIZE = LN_DATA + WORD_W;
  localparam LN_ADDR = LN_SIZE + TXA_SIZE_W;
  localparam LN_STORE = LN_ADDR + PA_W;
  localparam LN_VALID = LN_STORE + 1;
  localparam LN_W = LN_VALID + 1;
  localparam PAIR_ACTIVE = 2 * LN_W;
  localparam PAIR_GEN = PAIR_ACTIVE + 1;
  localparam PAIR_AD = PAIR_GEN + GEN_W;
  localparam PAIR_SUSP = PAIR_AD + 1;
  localparam PAIR_W = PAIR_SUSP + 1;

  // Execution queue fields
  localparam EX_BYTES = 0;
  localparam EX_DATA = EX_BYTES + WORD_BYTES;
  localparam EX_WORD = EX_DATA + WORD_W;
  localparam EX_BEAT = EX_WORD + 2;
  localparam EX_ENTRY = EX_BEAT + 1;
  localparam EX_GEN = EX_ENTRY + ENT_W;
  localparam EX_TAG = EX_GEN + GEN_W;
  localparam EX_LANE = EX_TAG + TXA_TAG_W;
  localparam EX_STORE = EX_LANE + 1;
  localparam EX_AD = EX_STORE + 1;
  localparam EX_CMP = EX_AD + 1;
  localparam EX_W = EX_CMP + WORD_W;
  localparam EX_DEPTH = 2;

  integer h;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] pair_count;
  wire [1:0] ex_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Transaction generation
  // Every access carries the generation it was accepted in, and an abort
  // moves the generation on, so anything still in flight from the aborted
  // transaction is answered ABORTED however late it is reached.
  reg [GEN_W-1:0] gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= {GEN_W{1'b0}};
    end else if (ctl_abort_i) begin
      gen_q <= gen_q + {{(GEN_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Pair intake
  // The lanes are written into the free slot of a two-pair queue in every
  // cycle, so the access inputs reach their flops through one mux and
  // txa_req_valid_i only moves the pointers. A transfer waits apart in a
  // register of its own. Lanes taken in the same cycle go ahead of it, and no
  // lane is taken while it waits, so it lands after every access taken before
  // or with it.
  localparam PAIR_SLOTS = 2;

  wire next_valid;
  wire [PAIR_W-1:0] next_pair;
  wire next_load;
  wire pair_pop;
  reg [PAIR_W-1:0] pair_in;

  always @(*) begin
    pair_in = {PAIR_W{1'b0}};
    for (h = 0; h < 2; h = h + 1) begin
      pair_in[h*LN_W+LN_TAG+:TXA_TAG_W] = txa_req_tag_i[h*TXA_TAG_W+:TXA_TAG_W];
      pair_in[h*LN_W+LN_MASK+:WORD_BYTES] = txa_req_mask_i[h*WORD_BYTES+:WORD_BYTES];
      pair_in[h*LN_W+LN_DATA+:WORD_W] = txa_req_wdata_i[h*WORD_W+:WORD_W];
      pair_in[h*LN_W+LN_SIZE+:TXA_SIZE_W] = txa_req_size_i[h*TXA_SIZE_W+:TXA_SIZE_W];
      pair_in[h*LN_W+LN_ADDR+:PA_W] = txa_req_addr_i[h*PA_W+:PA_W];
      pair_in[h*LN_W+LN_STORE] = txa_req_store_i[h];
      pair_in[h*LN_W+LN_VALID] = txa_req_valid_i[h];
    end
    pair_in[PAIR_ACTIVE] = ctl_active_i;
    pair_in[PAIR_SUSP] = ctl_susp_i;
    pair_in[PAIR_GEN+:GEN_W] = gen_q;
  end

  // Intake stays closed in reset and for the first cycle after it
  reg intake_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open_q <= 1'b0;
    end else begin
      intake_open_q <= 1'b1;
    end
  end

  // Pair queue
  reg [PAIR_W-1:0] slot_q[0:PAIR_SLOTS-1];
  reg slot_wr_q;
  reg slot_rd_q;
  reg [1:0] pair_count_q;
  reg ad_held_q;

  wire pairs_full = pair_count_q[1];
  wire pairs_queued = |pair_count_q;
  wire lanes_take = intake_open_q & ~pairs_full & ~ad_held_q & (|txa_req_valid_i);
  wire lanes_pop = next_load & pairs_queued;

  always @(posedge clk) begin
    if (!pairs_full) begin
      slot_q[slot_wr_q] <= pair_in;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wr_q <= 1'b0;
      slot_rd_q <= 1'b0;
      pair_count_q <= 2'd0;
    end else begin
      if (lanes_take) begin
        slot_wr_q <= ~slot_wr_q;
      end
      if (lanes_pop) begin
        slot_rd_q <= ~slot_rd_q;
      end
      if (lanes_take && !lanes_pop) begin
        pair_count_q <= pair_count_q + 2'd1;
      end else if (lanes_pop && !lanes_take) begin
        pair_count_q <= pair_count_q - 2'd1;
      end
    end
  end

  assign pair_count = pair_count_q;
  assign txa_req_ready_o = {2{intake_open_q & ~pairs_full & ~ad_held_q}};

  // Transfer register
  reg [PA_W-1:0] ad_addr_q;
  reg [WORD_W-1:0] ad_cmp_q;
  reg [WORD_W-1:0] ad_new_q;
  reg ad_active_q;
  reg [GEN_W-1:0] ad_gen_q;
  reg [PAIR_W-1:0] ad_pair;

  assign ad_ready_o = intake_open_q & ~ad_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_held_q <= 1'b0;
    end else if (ad_valid_i && ad_ready_o) begin
      ad_held_q <= 1'b1;
    end else if (next_load && !pairs_queued) begin
      ad_held_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ad_ready_o) begin
      ad_addr_q   <= ad_addr_i;
      ad_cmp_q    <= ad_cmp_i;
      ad_new_q    <= ad_new_i;
      ad_active_q <= ctl_active_i;
      ad_gen_q    <= gen_q;
    end
  end

  // A transfer rides lane 0 as an 8-byte store whose bytes are written only
  // after the compare. Its compare value travels in lane 1's data field,
  // which is free because lane 1 is not valid in such a pair.
  always @(*) begin
    ad_pair = {PAIR_W{1'b0}};
    ad_pair[LN_MASK+:WORD_BYTES] = {WORD_BYTES{1'b1}};
    ad_pair[LN_DATA+:WORD_W] = ad_new_q;
    ad_pair[LN_SIZE+:TXA_SIZE_W] = 2'd3;
    ad_pair[LN_ADDR+:PA_W] = ad_addr_q;
    ad_pair[LN_STORE] = 1'b1;
    ad_pair[LN_VALID] = 1'b1;
    ad_pair[LN_W+LN_DATA+:WORD_W] = ad_cmp_q;
    ad_pair[PAIR_ACTIVE] = ad_active_q;
    ad_pair[PAIR_GEN+:GEN_W] = ad_gen_q;
    ad_pair[PAIR_AD] = 1'b1;
  end

  assign next_valid = pairs_queued | ad_held_q;
  assign next_pair = pairs_queued ? slot_q[slot_rd_q] : ad_pair;

  // Access stage
  // The queue head is compared against both tables here and enters the
  // access stage with the registered match bits, so one cycle compares and
  // the next decides and updates.
  reg pair_valid_q;
  reg [PAIR_W-1:0] pair_q;
  reg [2*LINE_W-1:0] next_line;

  assign next_load = next_valid & (~pair_valid_q | pair_pop);

  always @(*) begin
    for (h = 0; h < 2; h = h + 1) begin
      next_line[h*LINE_W+:LINE_W] = next_pair[h*LN_W+LN_ADDR+LINE_OFS_W+:LINE_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else if (next_load) begin
      pair_valid_q <= 1'b1;
    end else if (pair_pop) begin
      pair_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (next_load) begin
      pair_q <= next_pair;
    end
  end

  // Head pair, lane by lane
  reg [1:0] done_q;
  reg [1:0] ln_valid;
  reg [1:0] ln_store;
  reg [2*PA_W-1:0] ln_addr;
  reg [2*LINE_W-1:0] ln_line;
  reg [2*TXA_TAG_W-1:0] ln_tag;
  reg [2*WORD_W-1:0] ln_data;
  reg [2*WORD_BYTES-1:0] ln_bytes;

  always @(*) begin
    for (h = 0; h < 2; h = h + 1) begin
      ln_valid[h] = pair_valid_q & pair_q[h*LN_W+LN_VALID] & ~done_q[h];
      ln_store[h] = pair_q[h*LN_W+LN_STORE];
      ln_addr[h*PA_W+:PA_W] = pair_q[h*LN_W+LN_ADDR+:PA_W];
      ln_line[h*LINE_W+:LINE_W] = pair_q[h*LN_W+LN_ADDR+LINE_OFS_W+:LINE_W];
      ln_tag[h*TXA_TAG_W+:TXA_TAG_W] = pair_q[h*LN_W+LN_TAG+:TXA_TAG_W];
      ln_data[h*WORD_W+:WORD_W] = pair_q[h*LN_W+LN_DATA+:WORD_W];
      if (pair_q[h*LN_W+LN_STORE]) begin
        ln_bytes[h*WORD_BYTES+:WORD_BYTES] = pair_q[h*LN_W+LN_MASK+:WORD_BYTES];
      end else begin
        case (pair_q[h*LN_W+LN_SIZE+:TXA_SIZE_W])
          2'd0: ln_bytes[h*WORD_BYTES+:WORD_BYTES] = 8'h01 << pair_q[h*LN_W+LN_ADDR+:3];
          2'd1: ln_bytes[h*WORD_BYTES+:WORD_BYTES] = 8'h03 << pair_q[h*LN_W+LN_ADDR+:3];
          2'd2: ln_bytes[h*WORD_BYTES+:WORD_BYTES] = 8'h0f << pair_q[h*LN_W+LN_ADDR+:3];
          default: ln_bytes[h*WORD_BYTES+:WORD_BYTES] = 8'hff;
        endcase
      end
    end
  end

  // Once we have asked for an abort, or a conflict result arrives, nothing
  // more of the transaction is taken in. The controller's abort follows two
  // cycles later, and a store in between must not send a ReadUnique.
  reg abort_pend_q;
  wire snp_conflict;
  wire ctl_gone = ~ctl_active_i | ctl_abort_i | abort_pend_q | snp_conflict;
  wire pair_stale = ~pair_q[PAIR_ACTIVE] | (pair_q[PAIR_GEN+:GEN_W] != gen_q);
  wire pair_ad = pair_q[PAIR_AD];

  // A pair taken while the transaction was suspended is answered as a killed
  // one. The first lane of it to go asks for the suspend-rule abort, which
  // then kills everything after it.
  wire pair_susp = pair_q[PAIR_SUSP];
  wire [1:0] ln_killed = {2{ctl_gone | pair_stale | pair_susp}};

  // Read set
  wire [1:0] rs_early = ln_valid & ~ln_store;
  wire [1:0] rs_look = rs_early & ~ln_killed;
  wire [1:0] rs_ok;
  wire [1:0] rs_ins;
  wire rs_snp_hit;
  wire rs_empty;
  wire rs_clearing;
  wire [LINE_W-1:0] chk_line;
  wire [LINE_W-1:0] chk_rs_line;
  wire [LINE_W-1:0] chk_ws_line;

  assign snp_chk_line_o = chk_line;

  skh_txset_rset u_rset (
      .clk(clk),
      .rst_n(rst_n),
      .next_load_i(next_load),
      .next_line_i(next_line),
      .look_valid_i(rs_look),
      .look_early_i(rs_early),
      .look_line_i(ln_line),
      .look_ok_o(rs_ok),
      .ins_go_i(rs_ins),
      .commit_i(ctl_commit_i),
      .abort_i(ctl_abort_i),
      .snp_line_i(chk_rs_line),
      .snp_hit_o(rs_snp_hit),
      .empty_o(rs_empty),
      .clearing_o(rs_clearing)
  );

  // Write set
  wire [1:0] ws_spec;
  wire [1:0] ws_busy;
  wire [2*ENT_W-1:0] ws_entry;
  wire ws_alloc;
  wire [LINE_W-1:0] ws_alloc_line;
  wire [ENT_W-1:0] ws_alloc_entry;
  wire ws_free_avail;
  wire ws_spec_full;
  wire ws_mset;
  wire [ENT_W-1:0] ehd_entry;
  wire ehd_beat;
  wire [BE_W-1:0] ehd_mask;
  wire ehd_owned;
  wire ehd_err;
  wire [ENT_W-1:0] lrd_entry;
  wire lrd_beat;
  wire [BE_W-1:0] lrd_mask;
  wire ws_snp_spec;
  wire ws_snp_commit;
  wire ws_snp_unique;
  wire [ENT_W-1:0] ws_snp_entry;
  wire snp_take;
  wire [ENT_W-1:0] snp_take_entry;
  wire [WSET_LINES-1:0] snp_pin;
  wire ws_owned;
  wire ws_spec_any;
  wire ws_mem_err;
  wire wb_start;
  wire [ENT_W-1:0] wb_entry;
  wire wd_idle;

  // Stage decisions
  wire [1:0] need_ex;
  wire [1:0] need_live;
  wire [1:0] wait_live;
  wire [1:0] go_live;
  wire [1:0] go_dead;
  wire [1:0] lane_go;
  wire [1:0] lane_answer;
  wire [1:0] lane_alloc;
  wire [1:0] read_cap;
  wire [1:0] write_cap;
  wire [1:0] lane_free;
  wire ex_in_ready;
  wire ex_valid;
  wire [EX_W-1:0] ex;
  wire stage_stall = ctl_hold_i | rs_clearing;
  wire same_line = ln_line[0+:LINE_W] == ln_line[LINE_W+:LINE_W];

  genvar gl;
  generate
    for (gl = 0; gl < 2; gl = gl + 1) begin : g_lane
      localparam [0:0] LANE = gl;
      wire store = ln_store[gl];
      wire killed = ln_killed[gl];
      wire alloc_ok = ~ws_spec[gl] & ~ws_busy[gl] & ws_free_avail;

      assign need_live[gl] = store ? (ws_spec[gl] | alloc_ok) : (rs_ok[gl] & ws_spec[gl]);
      assign wait_live[gl] = store & ~ws_spec[gl] & (ws_busy[gl] | (~ws_free_avail & ~ws_spec_full));
      assign need_ex[gl] = ~killed & need_live[gl];
      assign lane_free[gl] = ~(ex_valid & (ex[EX_LANE] == LANE));
      assign lane_answer[gl] = lane_go[gl] & ~need_ex[gl];
      assign lane_alloc[gl] = go_live[gl] & ~killed & store & alloc_ok;
      assign read_cap[gl] = go_live[gl] & ~killed & ~store & ~rs_ok[gl];
      assign write_cap[gl] = go_live[gl] & ~killed & store & ~ws_spec[gl] & ~ws_busy[gl] & ~ws_free_avail & ws_spec_full;
    end
  endgenerate

  // Lane 1 goes with lane 0 only when they share no queue slot, no
  // allocation and no line that lane 0 is storing to.
  wire pair_clash = ln_store[0] & (ln_store[1] | same_line);

  // The lanes are decided twice, for a live pair and for a killed one, and
  // the kill picks one last. It comes late from the controller and the snoop
  // result, and a killed lane needs no queue slot or line.
  assign go_live[0] = ln_valid[0] & ~stage_stall & ~wait_live[0] & (need_live[0] ? ex_in_ready : lane_free[0]);
  assign go_live[1] = ln_valid[1] & ~stage_stall & ~wait_live[1] & (~ln_valid[0] | go_live[0])
      & (need_live[1] ? (ex_in_ready & ~(go_live[0] & need_live[0])) : lane_free[1])
      & ~(go_live[0] & pair_clash);

  assign go_dead[0] = ln_valid[0] & ~stage_stall & lane_free[0];
  assign go_dead[1] = ln_valid[1] & ~stage_stall & (~ln_valid[0] | go_dead[0]) & lane_free[1]
      & ~(go_dead[0] & pair_clash);

  assign lane_go = ln_killed[0] ? go_dead : go_live;
  assign rs_ins = go_live & rs_look;

  wire susp_refuse = pair_susp & ~ctl_gone & ~pair_stale & (|lane_go);

  wire [1:0] lane_done = done_q | lane_go | ~{pair_q[LN_W+LN_VALID], pair_q[LN_VALID]};

  assign pair_pop = pair_valid_q & (&lane_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 2'b00;
    end else if (pair_pop) begin
      done_q <= 2'b00;
    end else if (pair_valid_q) begin
      done_q <= done_q | lane_go;
    end
  end

  assign ws_alloc = |lane_alloc;
  // Only a store on lane 0 can allocate while lane 0 is pending, so the line
  // can be chosen without waiting for the lane decisions.
  wire alloc_lane = ~(ln_valid[0] & ln_store[0]);

  assign ws_alloc_line = alloc_lane ? ln_line[LINE_W+:LINE_W] : ln_line[0+:LINE_W];

  // Execution queue
  wire ex_push = |(go_live & need_ex);
  wire ex_lane = ~(go_live[0] & need_ex[0]);
  wire ex_pop;
  reg [EX_W-1:0] ex_in;

  always @(*) begin
    ex_in = {EX_W{1'b0}};
    ex_in[EX_CMP+:WORD_W] = pair_q[LN_W+LN_DATA+:WORD_W];
    ex_in[EX_AD] = pair_ad;
    ex_in[EX_STORE] = ln_store[ex_lane] & ~pair_ad;
    ex_in[EX_LANE] = ex_lane;
    ex_in[EX_TAG+:TXA_TAG_W] = ln_tag[ex_lane*TXA_TAG_W+:TXA_TAG_W];
    ex_in[EX_GEN+:GEN_W] = gen_q;
    ex_in[EX_ENTRY+:ENT_W] = ws_spec[ex_lane] ? ws_entry[ex_lane*ENT_W+:ENT_W] : ws_alloc_entry;
    ex_in[EX_BEAT] = ln_addr[ex_lane*PA_W+5];
    ex_in[EX_WORD+:2] = ln_addr[ex_lane*PA_W+3+:2];
    ex_in[EX_DATA+:WORD_W] = ln_data[ex_lane*WORD_W+:WORD_W];
    ex_in[EX_BYTES+:WORD_BYTES] = ln_bytes[ex_lane*WORD_BYTES+:WORD_BYTES];
  end

  skh_fifo #(
      .WIDTH(EX_W),
      .DEPTH(EX_DEPTH)
  ) u_exq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid_i(ex_push),
      .in_ready_o(ex_in_ready),
      .in_data_i(ex_in),
      .out_valid_o(ex_valid),
      .out_ready_i(ex_pop),
      .out_data_o(ex),
      .count_o(ex_count)
  );

  // Execution head
  wire ex_killed = ctl_gone | (ex[EX_GEN+:GEN_W] != gen_q);
  wire ex_store = ex[EX_STORE];
  wire [1:0] ex_word = ex[EX_WORD+:2];
  wire [WORD_BYTES-1:0] ex_bytes = ex[EX_BYTES+:WORD_BYTES];
  wire [BE_W-1:0] ex_bytes_beat = {24'd0, ex_bytes} << {ex_word, 3'b000};
  wire ex_covered = ~(|(ex_bytes_beat & ~ehd_mask));
  reg ex_read_q;
  wire es_done;
  wire lr_gnt;
  wire [BEAT_W-1:0] lr_data;

  assign ehd_entry = ex[EX_ENTRY+:ENT_W];
  assign ehd_beat  = ex[EX_BEAT];

  // A transfer at the head waits until its line is owned, reads its eight
  // bytes as a load does, compares them in the cycle the read returns, and in
  // the cycle after either writes the new value as a store or asks for the
  // abort.
  wire ex_ad = ex[EX_AD];
  reg ad_checked_q;
  reg ad_match_q;
  wire ad_write = ex_valid & ex_ad & ~ex_killed & ad_checked_q & ad_match_q;
  wire ad_mismatch = ex_valid & ex_ad & ~ex_killed & ad_checked_q & ~ad_match_q;

  wire es_valid = ex_valid & ~ex_killed & (ex_store | ad_write);
  // A load that needs fill bytes waits for both beats, not only its own.
  // An error on the other beat fails the whole response, and ehd_err knows
  // of it only once that beat is in.
  wire ex_readable = ehd_owned | (ex_covered & ~ex_ad);
  wire lr_valid = ex_valid & ~ex_store & ~ex_killed & ~ex_read_q & ~ehd_err & ex_readable;
  wire ex_load_err = ex_valid & ~ex_store & ~ex_killed & ~ex_read_q & ehd_err;
  wire ex_load_done = ex_valid & ~ex_store & ~ex_ad & ~ex_killed & ex_read_q;
  wire ex_answer = (ex_valid & ex_killed) | (es_valid & es_done) | ex_load_err | ex_load_done | ad_mismatch;
  wire ex_reply = ex_answer & ~ex_ad;

  assign ex_pop  = ex_answer;
  assign ws_mset = es_valid & es_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_read_q <= 1'b0;
    end else if (ex_pop) begin
      ex_read_q <= 1'b0;
    end else if (lr_gnt) begin
      ex_read_q <= 1'b1;
    end
  end

  // Forwarded word, with the bytes outside the access cleared
  wire [WORD_W-1:0] lr_word = lr_data[ex_word*WORD_W+:WORD_W];
  reg  [WORD_W-1:0] ex_rdata;

  always @(*) begin
    for (h = 0; h < WORD_BYTES; h = h + 1) begin
      ex_rdata[h*8+:8] = ex_bytes[h] ? lr_word[h*8+:8] : 8'h00;
    end
  end

  // Transfer compare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_checked_q <= 1'b0;
      ad_match_q   <= 1'b0;
    end else if (ex_pop) begin
      ad_checked_q <= 1'b0;
    end else if (ex_valid && ex_ad && ex_read_q && !ad_checked_q) begin
      ad_checked_q <= 1'b1;
      ad_match_q   <= lr_word == ex[EX_CMP+:WORD_W];
    end
  end

  reg [TXR_W-1:0] ex_status;

  always @(*) begin
    if (ex_valid && ex_killed) begin
      ex_status = TXR_ABORTED;
    end else if (ex_store) begin
      ex_status = TXR_STORED;
    end else if (ex_load_err) begin
      ex_status = TXR_ABORTED;
    end else begin
      ex_status = TXR_DATA;
    end
  end

  // Answers
  reg [1:0] rsp_valid_q;
  reg [2*TXA_TAG_W-1:0] rsp_tag_q;
  reg [2*TXR_W-1:0] rsp_status_q;
  reg [2*WORD_W-1:0] rsp_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 2'b00;
      rsp_tag_q <= {2 * TXA_TAG_W{1'b0}};
      rsp_status_q <= {2 * TXR_W{1'b0}};
      rsp_rdata_q <= {2 * WORD_W{1'b0}};
    end else begin
      for (h = 0; h < 2; h = h + 1) begin
        rsp_valid_q[h] <= 1'b0;
        if (ex_reply && ex[EX_LANE] == h[0]) begin
          rsp_valid_q[h] <= 1'b1;
          rsp_tag_q[h*TXA_TAG_W+:TXA_TAG_W] <= ex[EX_TAG+:TXA_TAG_W];
          rsp_status_q[h*TXR_W+:TXR_W] <= ex_status;
          rsp_rdata_q[h*WORD_W+:WORD_W] <= (ex_status == TXR_DATA) ? ex_rdata : {WORD_W{1'b0}};
        end else if (lane_answer[h] && !pair_ad) begin
          rsp_valid_q[h] <= 1'b1;
          rsp_tag_q[h*TXA_TAG_W+:TXA_TAG_W] <= ln_tag[h*TXA_TAG_W+:TXA_TAG_W];
          rsp_status_q[h*TXR_W+:TXR_W] <= (ln_killed[h] | read_cap[h] | write_cap[h]) ? TXR_ABORTED : TXR_CACHE;
          rsp_rdata_q[h*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end
      end
    end
  end

  assign txa_rsp_valid_o  = rsp_valid_q;
  assign txa_rsp_tag_o    = rsp_tag_q;
  assign txa_rsp_status_o = rsp_status_q;
  assign txa_rsp_rdata_o  = rsp_rdata_q;

  // Write-set table
  skh_txset_wset u_wset (
      .clk(clk),
      .rst_n(rst_n),
      .next_load_i(next_load),
      .next_line_i(next_line),
      .acc_line_i(ln_line),
      .acc_spec_o(ws_spec),
      .acc_busy_o(ws_busy),
      .acc_entry_o(ws_entry),
      .alloc_i(ws_alloc),
      .alloc_lane_i(alloc_lane),
      .alloc_line_i(ws_alloc_line),
      .alloc_entry_o(ws_alloc_entry),
      .free_avail_o(ws_free_avail),
      .spec_full_o(ws_spec_full),
      .mset_i(ws_mset),
      .mset_entry_i(ehd_entry),
      .mset_beat_i(ehd_beat),
      .mset_bytes_i(ex_bytes_beat),
      .ehd_entry_i(ehd_entry),
      .ehd_beat_i(ehd_beat),
      .ehd_mask_o(ehd_mask),
      .ehd_owned_o(ehd_owned),
      .ehd_err_o(ehd_err),
      .lrd_entry_i(lrd_entry),
      .lrd_beat_i(lrd_beat),
      .lrd_mask_o(lrd_mask),
      .snp_line_i(chk_ws_line),
      .snp_spec_o(ws_snp_spec),
      .snp_commit_o(ws_snp_commit),
      .snp_unique_o(ws_snp_unique),
      .snp_entry_o(ws_snp_entry),
      .take_i(snp_take),
      .take_entry_i(snp_take_entry),
      .pin_i(snp_pin),
      .commit_i(ctl_commit_i),
      .abort_i(ctl_abort_i),
      .stop_i(abort_pend_q | snp_conflict),
      .owned_o(ws_owned),
      .spec_any_o(ws_spec_any),
      .mem_err_o(ws_mem_err),
      .mp_req_valid_o(mp_req_valid_o),
      .mp_req_ready_i(mp_req_ready_i),
      .mp_req_op_o(mp_req_op_o),
      .mp_req_line_o(mp_req_line_o),
      .mp_req_id_o(mp_req_id_o),
      .mp_rsp_valid_i(mp_rsp_valid_i),
      .mp_rsp_op_i(mp_rsp_op_i),
      .mp_rsp_id_i(mp_rsp_id_i[ENT_W-1:0]),
      .mp_rsp_beat_i(mp_rsp_beat_i),
      .mp_rsp_err_i(mp_rsp_err_i),
      .wb_start_o(wb_start),
      .wb_entry_o(wb_entry),
      .wd_idle_i(wd_idle)
  );

  // Data path
  wire sj_start;
  wire [ENT_W-1:0] sj_entry;
  wire sj_busy;

  skh_txset_data u_data (
      .clk(clk),
      .rst_n(rst_n),
      .es_valid_i(es_valid),
      .es_row_i({ehd_entry, ehd_beat}),
      .es_word_i(ex_word),
      .es_data_i(ex[EX_DATA+:WORD_W]),
      .es_bytes_i(ex_bytes),
      .es_done_o(es_done),
      .lr_valid_i(lr_valid),
      .lr_row_i({ehd_entry, ehd_beat}),
      .lr_gnt_o(lr_gnt),
      .lr_data_o(lr_data),
      .lrd_entry_o(lrd_entry),
      .lrd_beat_o(lrd_beat),
      .lrd_mask_i(lrd_mask),
      .sj_start_i(sj_start),
      .sj_entry_i(sj_entry),
      .sj_busy_o(sj_busy),
      .snp_data_valid_o(snp_data_valid_o),
      .snp_data_o(snp_data_o),
      .wb_start_i(wb_start),
      .wb_entry_i(wb_entry),
      .wd_idle_o(wd_idle),
      .mp_wdat_valid_o(mp_wdat_valid_o),
      .mp_wdat_ready_i(mp_wdat_ready_i),
      .mp_wdat_data_o(mp_wdat_data_o),
      .mp_rsp_valid_i(mp_rsp_valid_i),
      .mp_rsp_op_i(mp_rsp_op_i),
      .mp_rsp_id_i(mp_rsp_id_i[ENT_W-1:0]),
      .mp_rsp_beat_i(mp_rsp_beat_i),
      .mp_rsp_data_i(mp_rsp_data_i)
  );

  // Snoop check
  skh_txset_snp #(
      .CORE_ID(CORE_ID)
  ) u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .snp_valid_i(snp_valid_i),
      .snp_op_i(snp_op_i),
      .snp_line_i(snp_line_i),
      .snp_src_i(snp_src_i),
      .snp_vrd_valid_o(snp_vrd_valid_o),
      .snp_vrd_o(snp_vrd_o),
      .snp_res_valid_i(snp_res_valid_i),
      .snp_res_retry_i(snp_res_retry_i),
      .chk_line_o(chk_line),
      .chk_rs_line_o(chk_rs_line),
      .chk_ws_line_o(chk_ws_line),
      .chk_src_o(snp_chk_src_o),
      .rs_hit_i(rs_snp_hit),
      .ws_spec_i(ws_snp_spec),
      .ws_commit_i(ws_snp_commit),
      .ws_unique_i(ws_snp_unique),
      .ws_entry_i(ws_snp_entry),
      .ctl_hold_i(ctl_hold_i),
      .ctl_holder_i(ctl_holder_i),
      .ctl_retry_ok_i(ctl_retry_ok_i),
      .ctl_abort_i(ctl_abort_i),
      .vrd_pending_o(ctl_vrd_pending_o),
      .retry_take_o(snp_retry_take_o),
      .conflict_o(snp_conflict),
      .take_o(snp_take),
      .take_entry_o(snp_take_entry),
      .sj_start_o(sj_start),
      .sj_entry_o(sj_entry),
      .sj_busy_i(sj_busy),
      .pin_o(snp_pin)
  );

  // Abort requests, one reason a cycle
  reg abort_req_q;
  reg [ABR_W-1:0] abort_reason_q;
  wire want_abort = ctl_active_i & ~ctl_abort_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_req_q <= 1'b0;
      abort_reason_q <= ABR_NONE;
    end else begin
      abort_req_q <= want_abort & (snp_conflict | ws_mem_err | (|write_cap) | (|read_cap) | ad_mismatch
          | susp_refuse);
      if (snp_conflict) begin
        abort_reason_q <= ABR_CONFLICT;
      end else if (ws_mem_err) begin
        abort_reason_q <= ABR_MEM_ERROR;
      end else if (|write_cap) begin
        abort_reason_q <= ABR_WRITE_CAP;
      end else if (|read_cap) begin
        abort_reason_q <= ABR_READ_CAP;
      end else if (ad_mismatch) begin
        abort_reason_q <= ABR_AD_CONFLICT;
      end else if (susp_refuse) begin
        abort_reason_q <= ABR_SUSPEND;
      end else begin
        abort_reason_q <= ABR_NONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pend_q <= 1'b0;
    end else if (!want_abort) begin
      abort_pend_q <= 1'b0;
    end else if (snp_conflict || ws_mem_err || (|write_cap) || (|read_cap) || ad_mismatch || susp_refuse) begin
      abort_pend_q <= 1'b1;
    end
  end

  assign ctl_abort_req_o = abort_req_q;
  assign ctl_abort_reason_o = abort_reason_q;

  // Controller status
  // Ownership reads low while an access or transfer is queued, and after an
  // abort request until the abort is taken.
  assign ctl_owned_o = ws_owned & ~next_valid & ~pair_valid_q & ~ex_valid & ~abort_pend_q;
  assign ctl_clear_done_o = rs_empty & ~ws_spec_any;

endmodule
