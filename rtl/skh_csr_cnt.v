// Per-core event counters of the register block
// Sixteen 32-bit counters a core, each adding its events of the cycle and
// stopping at all ones. A clear from the register block zeroes the strobed
// bytes of one counter and drops that counter's events of the same cycle.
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
    rd_core_i,
    rd_index_i,
    rd_data_o
);

  `include "skh_defs.vh"

  localparam COUNTERS = 16;
  localparam INDEX_W = 4;
  localparam COUNT_W = 32;
  localparam STEP_W = 4;
  localparam [INDEX_W-1:0] K_COMMITS = 4'd0;
  localparam [INDEX_W-1:0] K_WALKS = 4'd12;
  localparam [INDEX_W-1:0] K_READS = 4'd13;
  localparam [INDEX_W-1:0] K_SHOOTS = 4'd14;
  localparam [INDEX_W-1:0] K_CYCLES = 4'd15;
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
  input wire [CORE_W-1:0] rd_core_i;
  input wire [INDEX_W-1:0] rd_index_i;
  output wire [COUNT_W-1:0] rd_data_o;

  integer w;

  reg [COUNT_W-1:0] count_q[0:CORES*COUNTERS-1];

  genvar core;
  genvar index;

  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      localparam [CORE_W-1:0] CORE_NUM = core;

      // Walkers serving this core in this cycle
      reg [STEP_W-1:0] busy_walkers;

      always @(*) begin
        busy_walkers = {STEP_W{1'b0}};
        for (w = 0; w < WALKERS; w = w + 1) begin
          if (walk_busy_i[w] && walk_core_i[w*CORE_W+:CORE_W] == CORE_NUM) begin
            busy_walkers = busy_walkers + 1'b1;
          end
        end
      end

      for (index = 0; index < COUNTERS; index = index + 1) begin : g_count
        localparam [INDEX_W-1:0] INDEX_NUM = index;

        reg [STEP_W-1:0] step;

        always @(*) begin
          step = {STEP_W{1'b0}};
          case (INDEX_NUM)
            K_COMMITS: step[0] = ev_commit_i[core];
            K_WALKS: step[0] = ev_walk_i && ev_walk_core_i == CORE_NUM;
            K_READS: step[0] = ev_read_i && ev_read_core_i == CORE_NUM;
            K_SHOOTS: step[0] = ev_shoot_i[core];
            K_CYCLES: step = busy_walkers;
            default:
            step[0] = ev_abort_i[core] && ev_abort_reason_i[core*ABR_W+:ABR_W] == INDEX_NUM;
          endcase
        end

        wire clear = clr_valid_i && clr_core_i == CORE_NUM && clr_index_i == INDEX_NUM;
        wire [COUNT_W:0] sum = {1'b0, count_q[core*COUNTERS+index]} + {{(COUNT_W + 1 - STEP_W) {1'b0}}, step};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q[core*COUNTERS+index] <= {COUNT_W{1'b0}};
          end else if (clear) begin
            count_q[core*COUNTERS+index] <= count_q[core*COUNTERS+index] & ~clr_mask_i;
          end else if (sum[COUNT_W]) begin
            count_q[core*COUNTERS+index] <= COUNT_FULL;
          end else begin
            count_q[core*COUNTERS+index] <= sum[COUNT_W-1:0];
          end
        end
      end
    end
  endgenerate

  // Read port, for cores that exist only
  integer slot;
  reg [COUNT_W-1:0] rd_value;
  wire [CORE_W+INDEX_W-1:0] rd_slot = {rd_core_i, rd_index_i};

  always @(*) begin
    rd_value = {COUNT_W{1'b0}};
    for (slot = 0; slot < CORES * COUNTERS; slot = slot + 1) begin
      if (rd_slot == slot[CORE_W+INDEX_W-1:0]) begin
        rd_value = count_q[slot];
      end
    end
  end

  assign rd_data_o = rd_value;

endmodule
