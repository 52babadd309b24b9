// Per-core event counters of the register block
// Seventeen 32-bit counters a core (the sixteen of COUNT and COUNT_SUSPEND),
// each adding its events of the cycle and stopping at all ones. Events are registered on entry and counted a cycle
// later, so a read sees the events up to two cycles back. A clear is held a
// cycle as well, so that it drops the events of the cycle in which the
// register block asked for it.
module skh_csr_cnt #(
    parameter CORES   = 8,
    parameter WALKERS = 6
) (
    clk,
    rst_n,
    ev_commit_i,
    ev_abort_i,
    ev_abort_reason_i,
    ev_walk_i,
    ev_walk_core_i,
    ev_read_i,
    ev_read_core_i,
    ev_shoot_i,
    walk_busy_i,
    walk_core_i,
    clr_valid_i,
    clr_core_i,
    clr_index_i,
    clr_mask_i,
    rd_select_i,
    rd_data_o
);

  `include "skh_defs.vh"

  localparam COUNTERS = 17;
  localparam INDEX_W = 5;
  localparam COUNT_W = 32;
  localparam STEP_W = 4;
  localparam UPPER_W = COUNT_W - STEP_W;
  localparam [INDEX_W-1:0] K_COMMITS = 5'd0;
  localparam [INDEX_W-1:0] K_WALKS = 5'd12;
  localparam [INDEX_W-1:0] K_READS = 5'd13;
  localparam [INDEX_W-1:0] K_SHOOTS = 5'd14;
  localparam [INDEX_W-1:0] K_CYCLES = 5'd15;
  localparam [INDEX_W-1:0] K_SUSPEND = 5'd16;
  localparam [COUNT_W-1:0] COUNT_FULL = {COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Events
  input wire [CORES-1:0] ev_commit_i;
  input wire [CORES-1:0] ev_abort_i;
  input wire [CORES*ABR_W-1:0] ev_abort_reason_i;
  input wire ev_walk_i;
  input wire [CORE_W-1:0] ev_walk_core_i;
  input wire ev_read_i;
  input wire [CORE_W-1:0] ev_read_core_i;
  input wire [CORES-1:0] ev_shoot_i;
  input wire [WALKERS-1:0] walk_busy_i;
  input wire [WALKERS*CORE_W-1:0] walk_core_i;

  // Clear and read from the register block
  input wire clr_valid_i;
  input wire [CORE_W-1:0] clr_core_i;
  input wire [INDEX_W-1:0] clr_index_i;
  input wire [COUNT_W-1:0] clr_mask_i;
  input wire [CORES*COUNTERS-1:0] rd_select_i;
  output wire [COUNT_W-1:0] rd_data_o;

  integer w;

  // Event register
  reg [CORES-1:0] ev_commit_q;
  reg [CORES-1:0] ev_abort_q;
  reg [CORES*ABR_W-1:0] ev_abort_reason_q;
  reg ev_walk_q;
  reg [CORE_W-1:0] ev_walk_core_q;
  reg ev_read_q;
  reg [CORE_W-1:0] ev_read_core_q;
  reg [CORES-1:0] ev_shoot_q;
  reg [WALKERS-1:0] walk_busy_q;
  reg [WALKERS*CORE_W-1:0] walk_core_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_commit_q <= {CORES{1'b0}};
      ev_abort_q <= {CORES{1'b0}};
      ev_abort_reason_q <= {CORES * ABR_W{1'b0}};
      ev_walk_q <= 1'b0;
      ev_walk_core_q <= {CORE_W{1'b0}};
      ev_read_q <= 1'b0;
      ev_read_core_q <= {CORE_W{1'b0}};
      ev_shoot_q <= {CORES{1'b0}};
      walk_busy_q <= {WALKERS{1'b0}};
      walk_core_q <= {WALKERS * CORE_W{1'b0}};
    end else begin
      ev_commit_q <= ev_commit_i;
      ev_abort_q <= ev_abort_i;
      ev_abort_reason_q <= ev_abort_reason_i;
      ev_walk_q <= ev_walk_i;
      ev_walk_core_q <= ev_walk_core_i;
      ev_read_q <= ev_read_i;
      ev_read_core_q <= ev_read_core_i;
      ev_shoot_q <= ev_shoot_i;
      walk_busy_q <= walk_busy_i;
      walk_core_q <= walk_core_i;
    end
  end

  // Clear register
  reg clr_valid_q;
  reg [CORE_W-1:0] clr_core_q;
  reg [INDEX_W-1:0] clr_index_q;
  reg [COUNT_W-1:0] clr_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= 1'b0;
      clr_core_q  <= {CORE_W{1'b0}};
      clr_index_q <= {INDEX_W{1'b0}};
      clr_mask_q  <= {COUNT_W{1'b0}};
    end else begin
      clr_valid_q <= clr_valid_i;
      if (clr_valid_i) begin
        clr_core_q  <= clr_core_i;
        clr_index_q <= clr_index_i;
        clr_mask_q  <= clr_mask_i;
      end
    end
  end

  reg [COUNT_W-1:0] count_q[0:CORES*COUNTERS-1];

  genvar core;
  genvar index;
  genvar bit_index;

  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      localparam [CORE_W-1:0] CORE_NUM = core;

      // Walkers serving this core in the registered cycle
      reg [STEP_W-1:0] busy_walkers;

      always @(*) begin
        busy_walkers = {STEP_W{1'b0}};
        for (w = 0; w < WALKERS; w = w + 1) begin
          if (walk_busy_q[w] && walk_core_q[w*CORE_W+:CORE_W] == CORE_NUM) begin
            busy_walkers = busy_walkers + 1'b1;
          end
        end
      end

      for (index = 0; index < COUNTERS; index = index + 1) begin : g_count
        localparam [INDEX_W-1:0] INDEX_NUM = index;
        localparam SLOT = core * COUNTERS + index;

        reg [STEP_W-1:0] step;

        always @(*) begin
          step = {STEP_W{1'b0}};
          case (INDEX_NUM)
            K_COMMITS: step[0] = ev_commit_q[core];
            K_WALKS: step[0] = ev_walk_q && ev_walk_core_q == CORE_NUM;
            K_READS: step[0] = ev_read_q && ev_read_core_q == CORE_NUM;
            K_SHOOTS: step[0] = ev_shoot_q[core];
            K_CYCLES: step = busy_walkers;
            K_SUSPEND: step[0] = ev_abort_q[core] && ev_abort_reason_q[core*ABR_W+:ABR_W] == ABR_SUSPEND;
            default:
            step[0] = ev_abort_q[core] && {1'b0, ev_abort_reason_q[core*ABR_W+:ABR_W]} == INDEX_NUM;
          endcase
        end

        // Saturating add. The step enters only the low bits, and their carry
        // picks the incremented upper bits at the end. Each bit of the mask
        // is its own reduction of the counter, because synthesis folded the
        // carry into a rippled mask and put the step in front of it.
        wire [COUNT_W-1:0] count = count_q[SLOT];
        wire [STEP_W:0] low_sum = {1'b0, count[STEP_W-1:0]} + {1'b0, step};
        wire low_carry = low_sum[STEP_W];
        wire [UPPER_W-1:0] upper = count[COUNT_W-1:STEP_W];
        wire [UPPER_W-1:0] ones_below;

        assign ones_below[0] = 1'b1;

        for (bit_index = 1; bit_index < UPPER_W; bit_index = bit_index + 1) begin : g_ones
          assign ones_below[bit_index] = &upper[bit_index-1:0];
        end

        wire overflow = low_carry & (&upper);
        wire [UPPER_W-1:0] upper_next = low_carry ? (upper ^ ones_below) : upper;
        wire clear = clr_valid_q && clr_core_q == CORE_NUM && clr_index_q == INDEX_NUM;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q[SLOT] <= {COUNT_W{1'b0}};
          end else if (clear) begin
            count_q[SLOT] <= count & ~clr_mask_q;
          end else if (overflow) begin
            count_q[SLOT] <= COUNT_FULL;
          end else begin
            count_q[SLOT] <= {upper_next, low_sum[STEP_W-1:0]};
          end
        end
      end
    end
  endgenerate

  // Read port. The select is one-hot, by core and then by counter, and all
  // zero for a read elsewhere.
  integer slot;
  reg [COUNT_W-1:0] rd_value;

  always @(*) begin
    rd_value = {COUNT_W{1'b0}};
    for (slot = 0; slot < CORES * COUNTERS; slot = slot + 1) begin
      rd_value = rd_value | ({COUNT_W{rd_select_i[slot]}} & count_q[slot]);
    end
  end

  assign rd_data_o = rd_value;

endmodule
