// Memory port toward the cluster home
// Walker reads, A/D compare-and-set and transactional line requests meet here
// and share REQ by weighted round-robin over cores, each request sent only
// with a REQ credit and, if it carries data, a free WDAT credit. WDAT beats
// follow in request order from a small job queue, responses are routed back
// by their id class, and the snoop path lives in skh_mport_snp.
module skh_mport #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    req_valid_o,
    req_credit_i,
    req_op_o,
    req_addr_o,
    req_src_o,
    req_txid_o,
    wdat_valid_o,
    wdat_credit_i,
    wdat_data_o,
    wdat_be_o,
    wdat_last_o,
    rsp_valid_i,
    rsp_op_i,
    rsp_txid_i,
    rsp_data_i,
    rsp_beat_i,
    rsp_err_i,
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
    link_active_o,
    wk_req_valid_i,
    wk_req_ready_o,
    wk_req_addr_i,
    wk_req_core_i,
    wk_req_id_i,
    wk_rsp_valid_o,
    wk_rsp_id_o,
    wk_rsp_data_o,
    wk_rsp_beat_o,
    wk_rsp_err_o,
    ad_req_valid_i,
    ad_req_ready_o,
    ad_req_addr_i,
    ad_req_core_i,
    ad_req_id_i,
    ad_req_cmp_i,
    ad_req_new_i,
    ad_rsp_valid_o,
    ad_rsp_id_o,
    ad_rsp_old_o,
    ad_rsp_err_o,
    tx_req_valid_i,
    tx_req_ready_o,
    tx_req_op_i,
    tx_req_line_i,
    tx_req_id_i,
    tx_wdat_valid_i,
    tx_wdat_ready_o,
    tx_wdat_data_i,
    tx_rsp_valid_o,
    tx_rsp_op_o,
    tx_rsp_id_o,
    tx_rsp_data_o,
    tx_rsp_beat_o,
    tx_rsp_err_o,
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
    snp_data_i,
    err_valid_o,
    err_kind_o,
    err_core_o,
    err_addr_o,
    cfg_i
);

  `include "skh_defs.vh"

  localparam SRC_N = 3;
  localparam SRC_W = 2;
  localparam [SRC_W-1:0] SRC_WALK = 2'd0;
  localparam [SRC_W-1:0] SRC_ADUPD = 2'd1;
  localparam [SRC_W-1:0] SRC_TX = 2'd2;

  localparam ID_W = 8;
  localparam ENTRY_W = ID_W - CORE_W;
  localparam PTE_BITS = 64;
  localparam CAS_W = 2 * PTE_BITS;
  localparam [BE_W-1:0] CAS_BE = 32'h0000_ffff;
  localparam WJ_DEPTH = 4;
  localparam WJ_W = 1 + CORE_W + CAS_W;
  localparam WJ_CNT_W = $clog2(WJ_DEPTH + 1);
  localparam WJ_PTR_W = $clog2(WJ_DEPTH);
  localparam [WJ_CNT_W-1:0] WJ_FULL = WJ_DEPTH;
  localparam [WJ_CNT_W-1:0] WJ_CNT_ONE = 1;
  localparam [WJ_PTR_W-1:0] WJ_PTR_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_TWO = 2;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Cluster REQ
  output wire req_valid_o;
  input wire req_credit_i;
  output wire [REQOP_W-1:0] req_op_o;
  output wire [PA_W-1:0] req_addr_o;
  output wire [AGENT_W-1:0] req_src_o;
  output wire [REQ_ID_W-1:0] req_txid_o;

  // Cluster WDAT
  output wire wdat_valid_o;
  input wire wdat_credit_i;
  output wire [BEAT_W-1:0] wdat_data_o;
  output wire [BE_W-1:0] wdat_be_o;
  output wire wdat_last_o;

  // Cluster RSP
  input wire rsp_valid_i;
  input wire [RSPOP_W-1:0] rsp_op_i;
  input wire [REQ_ID_W-1:0] rsp_txid_i;
  input wire [BEAT_W-1:0] rsp_data_i;
  input wire rsp_beat_i;
  input wire rsp_err_i;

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

  output wire link_active_o;

  // Walker reads
  input wire wk_req_valid_i;
  output wire wk_req_ready_o;
  input wire [PA_W-1:0] wk_req_addr_i;
  input wire [CORE_W-1:0] wk_req_core_i;
  input wire [ID_W-1:0] wk_req_id_i;
  output wire wk_rsp_valid_o;
  output wire [ID_W-1:0] wk_rsp_id_o;
  output wire [BEAT_W-1:0] wk_rsp_data_o;
  output wire wk_rsp_beat_o;
  output wire wk_rsp_err_o;

  // A/D compare-and-set
  input wire ad_req_valid_i;
  output wire ad_req_ready_o;
  input wire [PA_W-1:0] ad_req_addr_i;
  input wire [CORE_W-1:0] ad_req_core_i;
  input wire [ID_W-1:0] ad_req_id_i;
  input wire [PTE_BITS-1:0] ad_req_cmp_i;
  input wire [PTE_BITS-1:0] ad_req_new_i;
  output wire ad_rsp_valid_o;
  output wire [ID_W-1:0] ad_rsp_id_o;
  output wire [PTE_BITS-1:0] ad_rsp_old_o;
  output wire ad_rsp_err_o;

  // Transactional line requests, one port per core
  input wire [CORES-1:0] tx_req_valid_i;
  output wire [CORES-1:0] tx_req_ready_o;
  input wire [CORES*REQOP_W-1:0] tx_req_op_i;
  input wire [CORES*LINE_W-1:0] tx_req_line_i;
  input wire [CORES*ID_W-1:0] tx_req_id_i;
  input wire [CORES-1:0] tx_wdat_valid_i;
  output wire [CORES-1:0] tx_wdat_ready_o;
  input wire [CORES*BEAT_W-1:0] tx_wdat_data_i;
  output wire [CORES-1:0] tx_rsp_valid_o;
  output wire [CORES*RSPOP_W-1:0] tx_rsp_op_o;
  output wire [CORES*ID_W-1:0] tx_rsp_id_o;
  output wire [CORES*BEAT_W-1:0] tx_rsp_data_o;
  output wire [CORES-1:0] tx_rsp_beat_o;
  output wire [CORES-1:0] tx_rsp_err_o;

  // Snoop fan-out and verdicts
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

  // Error reports
  output wire err_valid_o;
  output wire [ERRK_W-1:0] err_kind_o;
  output wire [CORE_W-1:0] err_core_o;
  output wire [PA_W-1:0] err_addr_o;

  input wire [CFG_W-1:0] cfg_i;

  // Loop indices
  integer i;
  integer j;
  integer k;
  integer m;

  // Link state
  // Reset leaves every buffer and counter clear, so the link can come up on
  // the first cycle after reset.
  reg link_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_active_q <= 1'b0;
    end else begin
      link_active_q <= 1'b1;
    end
  end

  assign link_active_o = link_active_q;

  // Credit counters
  reg [CREDIT_W-1:0] req_credits_q;
  reg [CREDIT_W-1:0] wdat_credits_q;
  reg wdat_owed_q;
  wire req_have;
  wire wdat_have;
  wire wj_in_ready;

  assign req_have = link_active_q & (req_credits_q != {CREDIT_W{1'b0}});
  // Nothing with data is granted while a WriteBack still owes a WDAT credit
  assign wdat_have = wj_in_ready & ~wdat_owed_q & (wdat_credits_q != {CREDIT_W{1'b0}});

  // Requests per core
  wire [CORES-1:0] wk_ok;
  wire [CORES-1:0] ad_ok;
  wire [CORES-1:0] tx_ok;
  wire [CORES-1:0] tx_is_wb;
  wire [CORES-1:0] core_req;
  wire [CORES*SRC_N-1:0] core_pick;
  wire [CORES-1:0] core_wb;
  wire [CORES*WEIGHT_W-1:0] core_weight;
  reg [CORES*SRC_W-1:0] src_last_q;

  genvar gc;
  generate
    for (gc = 0; gc < CORES; gc = gc + 1) begin : g_core
      localparam [CORE_W-1:0] CORE_ID = gc;
      wire [WEIGHT_W-1:0] weight_cfg;
      wire [SRC_W-1:0] last;
      reg [SRC_N-1:0] pick;

      assign tx_is_wb[gc] = tx_req_op_i[gc*REQOP_W+:REQOP_W] == REQ_WRITE_BACK;
      assign wk_ok[gc] = wk_req_valid_i & (wk_req_core_i == CORE_ID);
      assign ad_ok[gc] = ad_req_valid_i & (ad_req_core_i == CORE_ID) & wdat_have;
      assign tx_ok[gc] = tx_req_valid_i[gc] & (~tx_is_wb[gc] | wdat_have);
      assign core_req[gc] = req_have & (wk_ok[gc] | ad_ok[gc] | tx_ok[gc]);

      // Weight zero is read as one to keep every core served
      assign weight_cfg = cfg_i[CFG_WT_LSB+gc*WEIGHT_W+:WEIGHT_W];
      assign core_weight[gc*WEIGHT_W+:WEIGHT_W] = (weight_cfg == {WEIGHT_W{1'b0}}) ? WEIGHT_ONE : weight_cfg;

      // Source rotation inside the core
      assign last = src_last_q[gc*SRC_W+:SRC_W];

      always @(*) begin
        pick = {SRC_N{1'b0}};
        case (last)
          SRC_WALK: begin
            if (ad_ok[gc]) pick[SRC_ADUPD] = 1'b1;
            else if (tx_ok[gc]) pick[SRC_TX] = 1'b1;
            else if (wk_ok[gc]) pick[SRC_WALK] = 1'b1;
          end
          SRC_ADUPD: begin
            if (tx_ok[gc]) pick[SRC_TX] = 1'b1;
            else if (wk_ok[gc]) pick[SRC_WALK] = 1'b1;
            else if (ad_ok[gc]) pick[SRC_ADUPD] = 1'b1;
          end
          default: begin
            if (wk_ok[gc]) pick[SRC_WALK] = 1'b1;
            else if (ad_ok[gc]) pick[SRC_ADUPD] = 1'b1;
            else if (tx_ok[gc]) pick[SRC_TX] = 1'b1;
          end
        endcase
      end

      assign core_pick[gc*SRC_N+:SRC_N] = pick;
      assign core_wb[gc] = pick[SRC_TX] & tx_is_wb[gc];
    end
  endgenerate

  // Core arbitration
  wire [CORES-1:0] core_gnt;
  wire grant;
  wire advance;

  skh_rr_arb #(
      .N(CORES)
  ) u_core_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(core_req),
      .advance_i(advance),
      .gnt_o(core_gnt)
  );

  assign grant = |core_gnt;

  // Granted request
  reg [CORE_W-1:0] gnt_core;
  reg [SRC_N-1:0] gnt_src;
  reg [REQOP_W-1:0] gnt_tx_op;
  reg [LINE_W-1:0] gnt_tx_line;
  reg [ENTRY_W-1:0] gnt_tx_entry;

  always @(*) begin
    gnt_core = {CORE_W{1'b0}};
    gnt_src = {SRC_N{1'b0}};
    gnt_tx_op = {REQOP_W{1'b0}};
    gnt_tx_line = {LINE_W{1'b0}};
    gnt_tx_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < CORES; i = i + 1) begin
      if (core_gnt[i]) begin
        gnt_core = gnt_core | i[CORE_W-1:0];
        gnt_src = gnt_src | core_pick[i*SRC_N+:SRC_N];
        gnt_tx_op = gnt_tx_op | tx_req_op_i[i*REQOP_W+:REQOP_W];
        gnt_tx_line = gnt_tx_line | tx_req_line_i[i*LINE_W+:LINE_W];
        gnt_tx_entry = gnt_tx_entry | tx_req_id_i[i*ID_W+:ENTRY_W];
      end
    end
  end

  wire take_wk;
  wire take_ad;
  wire take_tx;
  wire take_wb;

  assign take_wk = grant & gnt_src[SRC_WALK];
  assign take_ad = grant & gnt_src[SRC_ADUPD];
  assign take_tx = grant & gnt_src[SRC_TX];
  // A WriteBack is known from each core's pick ahead of the grant
  assign take_wb = |(core_gnt & core_wb);

  assign wk_req_ready_o = take_wk;
  assign ad_req_ready_o = take_ad;
  assign tx_req_ready_o = core_gnt & {CORES{take_tx}};

  // Weighted bursts
  // The arbiter pointer stays on a core for as many back-to-back grants as
  // its weight allows. A grant to another core starts a new burst.
  // Each core's count and end of burst are worked out from registers ahead
  // of the grant, which then only picks them.
  reg  [  CORE_W-1:0] burst_core_q;
  reg  [WEIGHT_W-1:0] burst_count_q;
  reg  [WEIGHT_W-1:0] burst_used;
  wire [CORES*WEIGHT_W-1:0] core_used;
  wire [CORES-1:0] core_burst_end;

  generate
    for (gc = 0; gc < CORES; gc = gc + 1) begin : g_burst
      localparam [CORE_W-1:0] CORE_ID = gc;
      wire [WEIGHT_W-1:0] used = (burst_core_q == CORE_ID) ? burst_count_q + WEIGHT_ONE : WEIGHT_ONE;

      assign core_used[gc*WEIGHT_W+:WEIGHT_W] = used;
      assign core_burst_end[gc] = used >= core_weight[gc*WEIGHT_W+:WEIGHT_W];
    end
  endgenerate

  always @(*) begin
    burst_used = {WEIGHT_W{1'b0}};
    for (i = 0; i < CORES; i = i + 1) begin
      if (core_gnt[i]) begin
        burst_used = burst_used | core_used[i*WEIGHT_W+:WEIGHT_W];
      end
    end
  end

  assign advance = |(core_gnt & core_burst_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_core_q <= {CORE_W{1'b0}};
      burst_count_q <= {WEIGHT_W{1'b0}};
      src_last_q <= {CORES{SRC_TX}};
    end else if (grant) begin
      burst_core_q  <= gnt_core;
      burst_count_q <= advance ? {WEIGHT_W{1'b0}} : burst_used;
      for (j = 0; j < CORES; j = j + 1) begin
        if (core_gnt[j]) begin
          src_last_q[j*SRC_W+:SRC_W] <= take_ad ? SRC_ADUPD : (take_tx ? SRC_TX : SRC_WALK);
        end
      end
    end
  end

  // Credit accounting
  // Credits are taken at the grant, one cycle ahead of the REQ beat, and the
  // WDAT credits of its beats are reserved with it. A WriteBack granted with
  // a single WDAT credit owes the credit of its second beat. The next WDAT
  // credit returned pays it, and no CAS or WriteBack is granted until then,
  // because a later grant must not take the credit that beat waits for.
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CREDIT_W-1:0] wdat_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wdat_have_two = wdat_credits_q >= CREDIT_TWO;
  wire wdat_owe;

  assign wdat_owe = take_wb & ~wdat_have_two;
  assign wdat_taken = take_wb ? (wdat_have_two ? CREDIT_TWO : CREDIT_ONE) :
                      (take_ad ? CREDIT_ONE : {CREDIT_W{1'b0}});

  // Every count the cycle can end with is formed from the registers, and the
  // returned credit and the grant only pick one. So a credit input reaches
  // its counter through a mux, not through an adder.
  wire [CREDIT_W-1:0] req_credits_up = req_credits_q + CREDIT_ONE;
  wire [CREDIT_W-1:0] req_credits_down = req_credits_q - CREDIT_ONE;
  wire [CREDIT_W-1:0] wdat_credits_up = wdat_credits_q + CREDIT_ONE;
  wire [CREDIT_W-1:0] wdat_credits_down = wdat_credits_q - CREDIT_ONE;
  wire [CREDIT_W-1:0] wdat_credits_down2 = wdat_credits_q - CREDIT_TWO;
  reg [CREDIT_W-1:0] wdat_credits_kept;
  reg [CREDIT_W-1:0] wdat_credits_back;

  always @(*) begin
    if (take_wb) begin
      wdat_credits_kept = wdat_have_two ? wdat_credits_down2 : wdat_credits_down;
      wdat_credits_back = wdat_credits_down;
    end else if (take_ad) begin
      wdat_credits_kept = wdat_credits_down;
      wdat_credits_back = wdat_credits_q;
    end else begin
      wdat_credits_kept = wdat_credits_q;
      wdat_credits_back = wdat_owed_q ? wdat_credits_q : wdat_credits_up;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credits_q  <= {CREDIT_W{1'b0}};
      wdat_credits_q <= {CREDIT_W{1'b0}};
      wdat_owed_q    <= 1'b0;
    end else begin
      if (req_credit_i && !grant) begin
        req_credits_q <= req_credits_up;
      end else if (grant && !req_credit_i) begin
        req_credits_q <= req_credits_down;
      end
      wdat_credits_q <= wdat_credit_i ? wdat_credits_back : wdat_credits_kept;
      if (wdat_credit_i) begin
        wdat_owed_q <= 1'b0;
      end else if (wdat_owe) begin
        wdat_owed_q <= 1'b1;
      end
    end
  end

  // REQ register
  reg req_valid_q;
  reg [REQOP_W-1:0] req_op_q;
  reg [PA_W-1:0] req_addr_q;
  reg [CORE_W-1:0] req_core_q;
  reg [REQ_ID_W-1:0] req_txid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_op_q <= REQ_READ_ONCE;
      req_addr_q <= {PA_W{1'b0}};
      req_core_q <= {CORE_W{1'b0}};
      req_txid_q <= {REQ_ID_W{1'b0}};
    end else begin
      req_valid_q <= grant;
      if (take_wk) begin
        req_op_q   <= REQ_READ_ONCE;
        req_addr_q <= {wk_req_addr_i[PA_W-1:LINE_OFS_W], {LINE_OFS_W{1'b0}}};
        req_core_q <= wk_req_core_i;
        req_txid_q <= {RID_WALK, wk_req_id_i};
      end else if (take_ad) begin
        req_op_q   <= REQ_CAS;
        req_addr_q <= {ad_req_addr_i[PA_W-1:3], 3'b000};
        req_core_q <= ad_req_core_i;
        req_txid_q <= {RID_ADUPD, ad_req_id_i};
      end else if (take_tx) begin
        req_op_q   <= gnt_tx_op;
        req_addr_q <= {gnt_tx_line, {LINE_OFS_W{1'b0}}};
        req_core_q <= gnt_core;
        req_txid_q <= {RID_TXSET, gnt_core, gnt_tx_entry};
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_op_o = req_op_q;
  assign req_addr_o = req_addr_q;
  assign req_src_o = {{(AGENT_W - CORE_W) {1'b0}}, req_core_q};
  assign req_txid_o = req_txid_q;

  // WDAT jobs in REQ order
  wire wj_out_valid;
  wire [WJ_W-1:0] wj_out_data;
  wire wj_pop;
  wire wj_is_cas;
  wire [CORE_W-1:0] wj_core;
  wire [CAS_W-1:0] wj_cas;

  // The free slot at the write pointer is written in every cycle, so the
  // compare-and-set values reach their flops through one mux and the grant
  // only moves the pointer. A grant that needs WDAT always finds a free slot.
  reg [WJ_W-1:0] wj_slot_q[0:WJ_DEPTH-1];
  reg [WJ_PTR_W-1:0] wj_wr_q;
  reg [WJ_PTR_W-1:0] wj_rd_q;
  reg [WJ_CNT_W-1:0] wj_count_q;
  wire wj_push = take_ad | take_wb;
  wire [WJ_CNT_W-1:0] wj_count_up = wj_count_q + WJ_CNT_ONE;
  wire [WJ_CNT_W-1:0] wj_count_down = wj_count_q - WJ_CNT_ONE;

  assign wj_in_ready = (wj_count_q != WJ_FULL);
  assign wj_out_valid = (wj_count_q != {WJ_CNT_W{1'b0}});
  assign wj_out_data = wj_slot_q[wj_rd_q];

  always @(posedge clk) begin
    if (wj_in_ready) begin
      wj_slot_q[wj_wr_q] <= {take_ad, (take_ad ? ad_req_core_i : gnt_core), ad_req_new_i, ad_req_cmp_i};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wj_wr_q <= {WJ_PTR_W{1'b0}};
      wj_rd_q <= {WJ_PTR_W{1'b0}};
      wj_count_q <= {WJ_CNT_W{1'b0}};
    end else begin
      if (wj_push) begin
        wj_wr_q <= wj_wr_q + WJ_PTR_ONE;
      end
      if (wj_pop) begin
        wj_rd_q <= wj_rd_q + WJ_PTR_ONE;
      end
      if (wj_push && !wj_pop) begin
        wj_count_q <= wj_count_up;
      end else if (wj_pop && !wj_push) begin
        wj_count_q <= wj_count_down;
      end
    end
  end

  assign {wj_is_cas, wj_core, wj_cas} = wj_out_data;

  // WDAT beats
  reg wd_second_q;
  reg [BEAT_W-1:0] wb_beat;
  reg wb_beat_valid;
  wire wd_hold;
  wire wd_send;

  // While a credit is owed, the WriteBack that owes it is the newest job, so
  // it is at the head only when it is the one job left
  assign wd_hold = wdat_owed_q & wd_second_q & (wj_count_q == WJ_CNT_ONE);

  always @(*) begin
    wb_beat = {BEAT_W{1'b0}};
    wb_beat_valid = 1'b0;
    for (k = 0; k < CORES; k = k + 1) begin
      if (wj_core == k[CORE_W-1:0]) begin
        wb_beat = tx_wdat_data_i[k*BEAT_W+:BEAT_W];
        wb_beat_valid = tx_wdat_valid_i[k];
      end
    end
  end

  genvar gw;
  generate
    for (gw = 0; gw < CORES; gw = gw + 1) begin : g_wdat_ready
      localparam [CORE_W-1:0] CORE_ID = gw;
      assign tx_wdat_ready_o[gw] = wj_out_valid & ~wj_is_cas & ~wd_hold & (wj_core == CORE_ID);
    end
  endgenerate

  assign wd_send = wj_out_valid & ~wd_hold & (wj_is_cas | wb_beat_valid);
  assign wj_pop  = wd_send & (wj_is_cas | wd_second_q);

  reg wdat_valid_q;
  reg [BEAT_W-1:0] wdat_data_q;
  reg [BE_W-1:0] wdat_be_q;
  reg wdat_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_second_q <= 1'b0;
      wdat_valid_q <= 1'b0;
      wdat_be_q <= {BE_W{1'b0}};
      wdat_last_q <= 1'b0;
    end else begin
      wdat_valid_q <= wd_send;
      if (wd_send && !wj_is_cas) begin
        wd_second_q <= ~wd_second_q;
      end
      if (wd_send) begin
        wdat_be_q   <= wj_is_cas ? CAS_BE : {BE_W{1'b1}};
        wdat_last_q <= wj_is_cas | wd_second_q;
      end
    end
  end

  always @(posedge clk) begin
    if (wd_send) begin
      wdat_data_q <= wj_is_cas ? {{(BEAT_W - CAS_W) {1'b0}}, wj_cas} : wb_beat;
    end
  end

  assign wdat_valid_o = wdat_valid_q;
  assign wdat_data_o = wdat_data_q;
  assign wdat_be_o = wdat_be_q;
  assign wdat_last_o = wdat_last_q;

  // RSP register
  reg rs_valid_q;
  reg [RSPOP_W-1:0] rs_op_q;
  reg [REQ_ID_W-1:0] rs_txid_q;
  reg rs_beat_q;
  reg rs_err_q;
  reg [BEAT_W-1:0] rs_data_q;
  wire rsp_take;

  assign rsp_take = rsp_valid_i & link_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_q <= 1'b0;
      rs_op_q <= RSP_DATA;
      rs_txid_q <= {REQ_ID_W{1'b0}};
      rs_beat_q <= 1'b0;
      rs_err_q <= 1'b0;
    end else begin
      rs_valid_q <= rsp_take;
      if (rsp_take) begin
        rs_op_q   <= rsp_op_i;
        rs_txid_q <= rsp_txid_i;
        rs_beat_q <= rsp_beat_i;
        rs_err_q  <= rsp_err_i;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      rs_data_q <= rsp_data_i;
    end
  end

  // Response routing by id class
  wire [1:0] rs_class;
  wire [CORE_W-1:0] rs_core;

  assign rs_class = rs_txid_q[REQ_ID_W-1:ID_W];
  assign rs_core = rs_txid_q[ID_W-1:ENTRY_W];

  assign wk_rsp_valid_o = rs_valid_q & (rs_class == RID_WALK);
  assign wk_rsp_id_o = rs_txid_q[ID_W-1:0];
  assign wk_rsp_data_o = rs_data_q;
  assign wk_rsp_beat_o = rs_beat_q;
  assign wk_rsp_err_o = rs_err_q;

  assign ad_rsp_valid_o = rs_valid_q & (rs_class == RID_ADUPD);
  assign ad_rsp_id_o = rs_txid_q[ID_W-1:0];
  assign ad_rsp_old_o = rs_data_q[PTE_BITS-1:0];
  assign ad_rsp_err_o = rs_err_q;

  genvar gr;
  generate
    for (gr = 0; gr < CORES; gr = gr + 1) begin : g_tx_rsp
      localparam [CORE_W-1:0] CORE_ID = gr;
      assign tx_rsp_valid_o[gr] = rs_valid_q & (rs_class == RID_TXSET) & (rs_core == CORE_ID);
      assign tx_rsp_op_o[gr*RSPOP_W+:RSPOP_W] = rs_op_q;
      assign tx_rsp_id_o[gr*ID_W+:ID_W] = rs_txid_q[ID_W-1:0];
      assign tx_rsp_data_o[gr*BEAT_W+:BEAT_W] = rs_data_q;
      assign tx_rsp_beat_o[gr] = rs_beat_q;
      assign tx_rsp_err_o[gr] = rs_err_q;
    end
  endgenerate

  // Error reports
  skh_mport_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid_i(req_valid_q),
      .req_op_i(req_op_q),
      .req_addr_i(req_addr_q),
      .req_core_i(req_core_q),
      .req_txid_i(req_txid_q),
      .rsp_valid_i(rs_valid_q),
      .rsp_op_i(rs_op_q),
      .rsp_txid_i(rs_txid_q),
      .rsp_err_i(rs_err_q),
      .err_valid_o(err_valid_o),
      .err_kind_o(err_kind_o),
      .err_core_o(err_core_o),
      .err_addr_o(err_addr_o)
  );

  // Snoop path
  skh_mport_snp #(
      .CORES(CORES)
  ) u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .link_active_i(link_active_q),
      .snp_valid_i(snp_valid_i),
      .snp_credit_o(snp_credit_o),
      .snp_op_i(snp_op_i),
      .snp_line_i(snp_line_i),
      .snp_src_i(snp_src_i),
      .snp_id_i(snp_id_i),
      .srsp_valid_o(srsp_valid_o),
      .srsp_id_o(srsp_id_o),
      .srsp_resp_o(srsp_resp_o),
      .srsp_data_o(srsp_data_o),
      .srsp_beat_o(srsp_beat_o),
      .snp_fan_valid_o(snp_fan_valid_o),
      .snp_fan_op_o(snp_fan_op_o),
      .snp_fan_line_o(snp_fan_line_o),
      .snp_fan_src_o(snp_fan_src_o),
      .snp_vrd_valid_i(snp_vrd_valid_i),
      .snp_vrd_i(snp_vrd_i),
      .snp_res_valid_o(snp_res_valid_o),
      .snp_res_retry_o(snp_res_retry_o),
      .snp_res_line_o(snp_res_line_o),
      .snp_res_src_o(snp_res_src_o),
      .snp_data_valid_i(snp_data_valid_i),
      .snp_data_i(snp_data_i)
  );

  // Inputs left unread
  // Line offsets, the core bits of transactional ids and every
  // configuration field except the weights are not needed here.
  reg [CORES*CORE_W-1:0] tx_id_core;

  always @(*) begin
    for (m = 0; m < CORES; m = m + 1) begin
      tx_id_core[m*CORE_W+:CORE_W] = tx_req_id_i[m*ID_W+ENTRY_W+:CORE_W];
    end
  end

  wire inputs_unused = ^{
    wk_req_addr_i[LINE_OFS_W-1:0],
    ad_req_addr_i[2:0],
    tx_id_core,
    cfg_i[CFG_WT_LSB-1:0],
    cfg_i[CFG_W-1:CFG_WT_LSB+CORES*WEIGHT_W]
  };

endmodule
