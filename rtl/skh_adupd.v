// A/D updates of the walker pool
// A plain walk's update goes out as a compare-and-set on the memory port's A/D
// group with the walker index as id, and the answer compares the old value with
// the value the walker read. A compare-and-set that must wait for its own core
// is parked in a place of its walker, so the queue never waits for one core. A
// transactional walk's update goes to its core's deferred log, which hands its
// entries to the core's transaction set at END.
module skh_adupd #(
    parameter CORES   = 8,
    parameter WALKERS = 6
) (
    clk,
    rst_n,
    wk_req_valid_i,
    wk_req_ready_o,
    wk_req_log_i,
    wk_req_walker_i,
    wk_req_core_i,
    wk_req_addr_i,
    wk_req_old_i,
    wk_req_new_i,
    wk_rsp_valid_o,
    wk_rsp_walker_o,
    wk_rsp_status_o,
    wk_drop_i,
    wk_start_i,
    mp_req_valid_o,
    mp_req_ready_i,
    mp_req_addr_o,
    mp_req_core_o,
    mp_req_id_o,
    mp_req_cmp_o,
    mp_req_new_o,
    mp_rsp_valid_i,
    mp_rsp_id_i,
    mp_rsp_old_i,
    mp_rsp_err_i,
    tx_active_i,
    tx_apply_i,
    tx_applied_o,
    tx_abort_i,
    tx_abort_req_o,
    tx_abort_reason_o,
    ts_valid_o,
    ts_ready_i,
    ts_addr_o,
    ts_cmp_o,
    ts_new_o,
    set_req_valid_i,
    set_req_ready_i,
    set_req_op_i,
    set_rsp_valid_i,
    set_rsp_op_i,
    set_req_hold_o
);

  `include "skh_defs.vh"

  input wire clk;
  input wire rst_n;

  // Walker pool
  input wire wk_req_valid_i;
  output wire wk_req_ready_o;
  input wire wk_req_log_i;
  input wire [WK_W-1:0] wk_req_walker_i;
  input wire [CORE_W-1:0] wk_req_core_i;
  input wire [PA_W-1:0] wk_req_addr_i;
  input wire [PTE_VALUE_W-1:0] wk_req_old_i;
  input wire [PTE_VALUE_W-1:0] wk_req_new_i;
  output wire wk_rsp_valid_o;
  output wire [WK_W-1:0] wk_rsp_walker_o;
  output wire [ADS_W-1:0] wk_rsp_status_o;
  input wire [WALKERS-1:0] wk_drop_i;
  input wire [WALKERS-1:0] wk_start_i;

  // Memory port A/D group
  output wire mp_req_valid_o;
  input wire mp_req_ready_i;
  output wire [PA_W-1:0] mp_req_addr_o;
  output wire [CORE_W-1:0] mp_req_core_o;
  output wire [PORT_ID_W-1:0] mp_req_id_o;
  output wire [PTE_VALUE_W-1:0] mp_req_cmp_o;
  output wire [PTE_VALUE_W-1:0] mp_req_new_o;
  input wire mp_rsp_valid_i;
  input wire [PORT_ID_W-1:0] mp_rsp_id_i;
  input wire [PTE_VALUE_W-1:0] mp_rsp_old_i;
  input wire mp_rsp_err_i;

  // Transaction controllers
  input wire [CORES-1:0] tx_active_i;
  input wire [CORES-1:0] tx_apply_i;
  output wire [CORES-1:0] tx_applied_o;
  input wire [CORES-1:0] tx_abort_i;
  output wire [CORES-1:0] tx_abort_req_o;
  output wire [CORES*ABR_W-1:0] tx_abort_reason_o;

  // Transaction sets
  output wire [CORES-1:0] ts_valid_o;
  input wire [CORES-1:0] ts_ready_i;
  output wire [CORES*PA_W-1:0] ts_addr_o;
  output wire [CORES*PTE_VALUE_W-1:0] ts_cmp_o;
  output wire [CORES*PTE_VALUE_W-1:0] ts_new_o;

  // Requests of the transaction sets on the memory port
  input wire [CORES-1:0] set_req_valid_i;
  input wire [CORES-1:0] set_req_ready_i;
  input wire [CORES*REQOP_W-1:0] set_req_op_i;
  input wire [CORES-1:0] set_rsp_valid_i;
  input wire [CORES*RSPOP_W-1:0] set_rsp_op_i;
  output wire [CORES-1:0] set_req_hold_o;

  integer w;
  integer c;

  // Ready after reset
  reg alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Request queue
  // A head and a spare register keep the ready output a register, so the
  // walkers never see the memory port's arbitration, and the head drives the
  // log compares straight from flops.
  localparam REQ_W = 1 + WK_W + CORE_W + PA_W + 2 * PTE_VALUE_W;

  reg head_valid_q;
  reg spare_valid_q;
  reg [REQ_W-1:0] head_q;
  reg [REQ_W-1:0] spare_q;

  wire req_valid = head_valid_q;
  wire req_log;
  wire [WK_W-1:0] req_walker;
  wire [CORE_W-1:0] req_core;
  wire [PA_W-1:0] req_addr;
  wire [PTE_VALUE_W-1:0] req_old;
  wire [PTE_VALUE_W-1:0] req_new;
  wire req_pop;

  wire [REQ_W-1:0] req_in = {
    wk_req_log_i, wk_req_walker_i, wk_req_core_i, wk_req_addr_i, wk_req_old_i, wk_req_new_i
  };

  assign wk_req_ready_o = alive_q && !spare_valid_q;
  wire req_take = wk_req_valid_i && wk_req_ready_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (!head_valid_q || req_pop) begin
      head_valid_q  <= spare_valid_q || req_take;
      spare_valid_q <= spare_valid_q && req_take;
    end else if (req_take) begin
      spare_valid_q <= 1'b1;
    end
  end

  wire head_load = !head_valid_q || req_pop;
  wire [REQ_W-1:0] head_next = spare_valid_q ? spare_q : req_in;

  always @(posedge clk) begin
    if (head_load) begin
      head_q <= head_next;
      if (spare_valid_q && req_take) begin
        spare_q <= req_in;
      end
    end else if (req_take) begin
      spare_q <= req_in;
    end
  end

  assign {req_log, req_walker, req_core, req_addr, req_old, req_new} = head_q;

  // Dead log requests
  // A log request whose core aborts or has no active transaction while it
  // waits at the input or in the queue is marked dead, because the core can
  // begin a new transaction before the request reaches the head. A dead
  // request is answered aborted and neither logged nor turned into an abort.
  wire [CORES-1:0] tx_gone = tx_abort_i | ~tx_active_i;
  wire [CORE_W-1:0] spare_core = spare_q[REQ_W-2-WK_W-:CORE_W];
  wire spare_log = spare_q[REQ_W-1];
  reg in_dead_q;
  reg head_dead_q;
  reg spare_dead_q;
  reg in_gone;
  reg head_gone;
  reg spare_gone;

  always @(*) begin
    in_gone = 1'b0;
    head_gone = 1'b0;
    spare_gone = 1'b0;
    for (c = 0; c < CORES; c = c + 1) begin
      if (wk_req_core_i == c[CORE_W-1:0]) begin
        in_gone = tx_gone[c];
      end
      if (req_core == c[CORE_W-1:0]) begin
        head_gone = tx_gone[c];
      end
      if (spare_core == c[CORE_W-1:0]) begin
        spare_gone = tx_gone[c];
      end
    end
  end

  wire in_dead = wk_req_log_i && (in_dead_q || in_gone);
  wire head_dead = req_log && (head_dead_q || head_gone);
  wire spare_dead = spare_log && (spare_dead_q || spare_gone);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_dead_q <= 1'b0;
      head_dead_q <= 1'b0;
      spare_dead_q <= 1'b0;
    end else begin
      in_dead_q <= wk_req_valid_i && !req_take && in_dead;

      if (!head_valid_q || req_pop) begin
        head_dead_q <= spare_valid_q ? spare_dead : in_dead;
      end else begin
        head_dead_q <= head_dead;
      end

      if (req_take && (spare_valid_q || (head_valid_q && !req_pop))) begin
        spare_dead_q <= in_dead;
      end else begin
        spare_dead_q <= spare_dead;
      end
    end
  end

  wire [CORES-1:0] core_sel;
  wire [CORES-1:0] cas_hold;

  genvar gc;
  generate
    for (gc = 0; gc < CORES; gc = gc + 1) begin : g_sel
      assign core_sel[gc] = req_core == gc;
    end
  endgenerate

  // ReadUniques of each set, counted in data beats still to come
  localparam BEATS_W = 7;
  localparam [BEATS_W-1:0] BEATS_RU = 2;

  wire [CORES-1:0] ru_busy;
  wire [CORES-1:0] is_ru;

  generate
    for (gc = 0; gc < CORES; gc = gc + 1) begin : g_ru
      reg [BEATS_W-1:0] beats_q;
      wire ru_take = set_req_ready_i[gc] && is_ru[gc];
      wire beat = set_rsp_valid_i[gc] && (set_rsp_op_i[gc*RSPOP_W+:RSPOP_W] == RSP_DATA);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beats_q <= {BEATS_W{1'b0}};
        end else begin
          beats_q <= beats_q + (ru_take ? BEATS_RU : {BEATS_W{1'b0}}) - {{(BEATS_W - 1) {1'b0}}, beat};
        end
      end

      assign is_ru[gc]   = set_req_op_i[gc*REQOP_W+:REQOP_W] == REQ_READ_UNIQUE;
      assign ru_busy[gc] = (beats_q != {BEATS_W{1'b0}}) || set_req_valid_i[gc];
    end
  endgenerate

  // A CAS answer takes the answer register, so a log request waits a cycle
  wire log_take = req_valid && req_log && !mp_rsp_valid_i;

  // Holds of a CAS
  // A CAS waits while its core's set shows a request or has a ReadUnique out,
  // and the set's requests wait while a CAS of the core is out, because the
  // set would take the CAS's snoop for that of its own ReadUnique. The hold
  // covers WriteBacks too, so that it comes from registers alone.
  wire head_cas = req_valid && !req_log;
  wire head_free = !(|((cas_hold | ru_busy) & core_sel));

  // CAS register toward the memory port, loaded below
  reg cas_valid_q;
  reg [WK_W-1:0] cas_walker_q;
  reg [CORE_W-1:0] cas_core_q;
  reg [PA_W-1:0] cas_addr_q;
  reg [PTE_VALUE_W-1:0] cas_old_q;
  reg [PTE_VALUE_W-1:0] cas_new_q;

  // Parked compare-and-sets, one place a walker
  reg [WALKERS-1:0] park_valid_q;
  reg [CORE_W-1:0] park_core_q[0:WALKERS-1];
  reg [PA_W-1:0] park_addr_q[0:WALKERS-1];
  reg [PTE_VALUE_W-1:0] park_old_q[0:WALKERS-1];
  reg [PTE_VALUE_W-1:0] park_new_q[0:WALKERS-1];

  wire [CORES*WALKERS-1:0] park_hold;
  reg [WALKERS-1:0] park_ready;
  reg [WALKERS-1:0] park_line_equal;

  always @(*) begin
    for (w = 0; w < WALKERS; w = w + 1) begin
      park_ready[w] = 1'b0;
      for (c = 0; c < CORES; c = c + 1) begin
        if (park_core_q[w] == c[CORE_W-1:0]) begin
          park_ready[w] = park_valid_q[w] && !ru_busy[c] && !park_hold[c*WALKERS+w];
        end
      end
      park_line_equal[w] = park_valid_q[w]
          && (park_addr_q[w][PA_W-1:LINE_OFS_W] == req_addr[PA_W-1:LINE_OFS_W]);
    end
  end

  wire [WALKERS-1:0] park_gnt;
  wire cas_free = !cas_valid_q || mp_req_ready_i;
  wire park_move = cas_free && (|park_ready);
  wire head_move = cas_free && !(|park_ready) && head_cas && head_free;
  wire head_park = head_cas && !head_move;
  wire cas_move = park_move || head_move;

  skh_rr_arb #(
      .N(WALKERS)
  ) u_park_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(park_ready),
      .advance_i(park_move),
      .gnt_o(park_gnt)
  );

  assign req_pop = log_take || head_cas;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= {WALKERS{1'b0}};
    end else begin
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (head_park && (req_walker == w[WK_W-1:0])) begin
          park_valid_q[w] <= 1'b1;
        end else if (park_move && park_gnt[w]) begin
          park_valid_q[w] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (head_park && (req_walker == w[WK_W-1:0])) begin
        park_core_q[w] <= req_core;
        park_addr_q[w] <= req_addr;
        park_old_q[w]  <= req_old;
        park_new_q[w]  <= req_new;
      end
    end
  end

  // Parked CAS chosen for the register
  reg [WK_W-1:0] move_walker;
  reg [CORE_W-1:0] move_core;
  reg [PA_W-1:0] move_addr;
  reg [PTE_VALUE_W-1:0] move_old;
  reg [PTE_VALUE_W-1:0] move_new;

  always @(*) begin
    move_walker = req_walker;
    move_core   = req_core;
    move_addr   = req_addr;
    move_old    = req_old;
    move_new    = req_new;
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (park_move && park_gnt[w]) begin
        move_walker = w[WK_W-1:0];
        move_core   = park_core_q[w];
        move_addr   = park_addr_q[w];
        move_old    = park_old_q[w];
        move_new    = park_new_q[w];
      end
    end
  end

  // CAS register toward the memory port
  wire cas_take = cas_valid_q && mp_req_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cas_valid_q <= 1'b0;
    end else if (cas_move) begin
      cas_valid_q <= 1'b1;
    end else if (cas_take) begin
      cas_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cas_move) begin
      cas_walker_q <= move_walker;
      cas_core_q   <= move_core;
      cas_addr_q   <= move_addr;
      cas_old_q    <= move_old;
      cas_new_q    <= move_new;
    end
  end

  assign mp_req_valid_o = cas_valid_q;
  assign mp_req_addr_o  = cas_addr_q;
  assign mp_req_core_o  = cas_core_q;
  assign mp_req_id_o    = {{(PORT_ID_W - WK_W) {1'b0}}, cas_walker_q};
  assign mp_req_cmp_o   = cas_old_q;
  assign mp_req_new_o   = cas_new_q;

  // Compare-and-sets out at the home, one a walker
  reg [WALKERS-1:0] out_valid_q;
  reg [CORE_W-1:0] out_core_q[0:WALKERS-1];
  reg [WALKERS*LINE_W-1:0] out_line_q;
  reg [PTE_VALUE_W-1:0] out_cmp_q[0:WALKERS-1];

  wire [WK_W-1:0] rsp_walker = mp_rsp_id_i[WK_W-1:0];
  wire rsp_id_unused = ^mp_rsp_id_i[PORT_ID_W-1:WK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= {WALKERS{1'b0}};
    end else begin
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (cas_take && (cas_walker_q == w[WK_W-1:0])) begin
          out_valid_q[w] <= 1'b1;
        end else if (mp_rsp_valid_i && (rsp_walker == w[WK_W-1:0])) begin
          out_valid_q[w] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (cas_take && (cas_walker_q == w[WK_W-1:0])) begin
        out_core_q[w] <= cas_core_q;
        out_line_q[w*LINE_W+:LINE_W] <= cas_addr_q[PA_W-1:LINE_OFS_W];
        out_cmp_q[w] <= cas_old_q;
      end
    end
  end

  // Compare value of the answered CAS
  reg [PTE_VALUE_W-1:0] rsp_cmp;

  always @(*) begin
    rsp_cmp = {PTE_VALUE_W{1'b0}};
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (rsp_walker == w[WK_W-1:0]) begin
        rsp_cmp = out_cmp_q[w];
      end
    end
  end

  // Restarts and new walks, registered at the input
  // The pulses come from the walkers' shootdown checks and the allocator, and
  // each clears state in every entry of every log, so we take them a cycle
  // late. A walker pulses either one only with no update outstanding, and its
  // next update reaches a log two cycles later at the earliest.
  reg [WALKERS-1:0] drop_q;
  reg [WALKERS-1:0] start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q  <= {WALKERS{1'b0}};
      start_q <= {WALKERS{1'b0}};
    end else begin
      drop_q  <= wk_drop_i;
      start_q <= wk_start_i;
    end
  end

  // Deferred logs
  // Each log works from its own copy of the head, loaded only with requests
  // of its core, so the head's fields do not fan out to every entry of every
  // log. The copy of the head's core always equals the head.
  wire [CORE_W-1:0] next_core = head_next[REQ_W-2-WK_W-:CORE_W];
  wire [CORES*ADS_W-1:0] log_status;
  reg [ADS_W-1:0] log_status_sel;

  generate
    for (gc = 0; gc < CORES; gc = gc + 1) begin : g_log
      reg [WALKERS-1:0] out_mine;
      reg [WK_W-1:0] copy_walker_q;
      reg [PA_W-1:0] copy_addr_q;
      reg [PTE_VALUE_W-1:0] copy_old_q;
      reg [PTE_VALUE_W-1:0] copy_new_q;
      integer m;

      always @(posedge clk) begin
        if (head_load && (next_core == gc)) begin
          copy_walker_q <= head_next[REQ_W-2-:WK_W];
          copy_addr_q   <= head_next[2*PTE_VALUE_W+:PA_W];
          copy_old_q    <= head_next[PTE_VALUE_W+:PTE_VALUE_W];
          copy_new_q    <= head_next[0+:PTE_VALUE_W];
        end
      end

      always @(*) begin
        for (m = 0; m < WALKERS; m = m + 1) begin
          out_mine[m] = out_valid_q[m] && (out_core_q[m] == gc);
        end
      end

      // A CAS of the core shown or out holds the set
      assign set_req_hold_o[gc] = (cas_valid_q && (cas_core_q == gc)) || (|out_mine);

      skh_adupd_log #(
          .WALKERS(WALKERS)
      ) u_log (
          .clk(clk),
          .rst_n(rst_n),
          .log_valid_i(log_take && !head_dead && core_sel[gc]),
          .log_walker_i(copy_walker_q),
          .log_addr_i(copy_addr_q),
          .log_old_i(copy_old_q),
          .log_new_i(copy_new_q),
          .log_status_o(log_status[gc*ADS_W+:ADS_W]),
          .abort_req_o(tx_abort_req_o[gc]),
          .abort_reason_o(tx_abort_reason_o[gc*ABR_W+:ABR_W]),
          .tx_active_i(tx_active_i[gc]),
          .tx_apply_i(tx_apply_i[gc]),
          .tx_applied_o(tx_applied_o[gc]),
          .tx_abort_i(tx_abort_i[gc]),
          .ts_valid_o(ts_valid_o[gc]),
          .ts_ready_i(ts_ready_i[gc]),
          .ts_addr_o(ts_addr_o[gc*PA_W+:PA_W]),
          .ts_cmp_o(ts_cmp_o[gc*PTE_VALUE_W+:PTE_VALUE_W]),
          .ts_new_o(ts_new_o[gc*PTE_VALUE_W+:PTE_VALUE_W]),
          .cas_addr_i(copy_addr_q),
          .cas_hold_o(cas_hold[gc]),
          .shown_valid_i(cas_valid_q && (cas_core_q == gc)),
          .shown_addr_i(cas_addr_q),
          .out_valid_i(out_mine),
          .out_line_i(out_line_q),
          .walk_drop_i(drop_q),
          .walk_start_i(start_q),
          .park_valid_i(head_park ? ({{(WALKERS - 1) {1'b0}}, 1'b1} << req_walker) : {WALKERS{1'b0}}),
          .park_line_equal_i(park_line_equal),
          .park_hold_o(park_hold[gc*WALKERS+:WALKERS])
      );
    end
  endgenerate

  always @(*) begin
    log_status_sel = ADS_ABORTED;
    for (c = 0; c < CORES; c = c + 1) begin
      if (core_sel[c]) begin
        log_status_sel = log_status[c*ADS_W+:ADS_W];
      end
    end
  end

  // Answers to the walkers
  reg rsp_valid_q;
  reg [WK_W-1:0] rsp_walker_q;
  reg [ADS_W-1:0] rsp_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q  <= 1'b0;
      rsp_walker_q <= {WK_W{1'b0}};
      rsp_status_q <= ADS_OK;
    end else begin
      rsp_valid_q <= mp_rsp_valid_i || log_take;
      if (mp_rsp_valid_i) begin
        rsp_walker_q <= rsp_walker;
        if (mp_rsp_err_i) begin
          rsp_status_q <= ADS_ERROR;
        end else if (mp_rsp_old_i == rsp_cmp) begin
          rsp_status_q <= ADS_OK;
        end else begin
          rsp_status_q <= ADS_CHANGED;
        end
      end else if (log_take) begin
        rsp_walker_q <= req_walker;
        rsp_status_q <= head_dead ? ADS_ABORTED : log_status_sel;
      end
    end
  end

  assign wk_rsp_valid_o  = rsp_valid_q;
  assign wk_rsp_walker_o = rsp_walker_q;
  assign wk_rsp_status_o = rsp_status_q;

endmodule
