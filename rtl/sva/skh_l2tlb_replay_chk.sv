// Checker for skh_l2tlb_replay
module skh_l2tlb_replay_chk #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    lane_core_i,
    park_valid_i,
    back_valid_i,
    issue_i,
    sel_o,
    hold_o
);

  `include "skh_defs.vh"

  localparam LANES = L2_BANKS;

  input logic clk;
  input logic rst_n;
  input logic [LANES*CORE_W-1:0] lane_core_i;
  input logic [LANES-1:0] park_valid_i;
  input logic [LANES-1:0] back_valid_i;
  input logic [CORES-1:0] issue_i;
  input logic [CORES-1:0] sel_o;
  input logic [CORES-1:0] hold_o;

  // Our own count of parked misses and replays in flight per core
  int parked_q[CORES];
  int flight_q[CORES];

  function automatic int events(logic [LANES-1:0] valid, int core);
    int count = 0;
    for (int l = 0; l < LANES; l++) begin
      if (valid[l] && int'(lane_core_i[l*CORE_W+:CORE_W]) == core) count++;
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        parked_q[c] <= 0;
        flight_q[c] <= 0;
      end
    end else begin
      for (int c = 0; c < CORES; c++) begin
        a_issue_shown :
        assert (!issue_i[c] || sel_o[c])
        else $error("core %0d replay taken while not shown", c);
        a_shown_parked :
        assert (!sel_o[c] || parked_q[c] > 0)
        else $error("core %0d replay shown with nothing parked", c);
        a_park_room :
        assert (parked_q[c] - int'(issue_i[c]) + events(park_valid_i, c) <= MISS_IDS)
        else $error("core %0d parks more misses than it has miss ids", c);
        a_back_known :
        assert (events(back_valid_i, c) <= flight_q[c])
        else $error("core %0d replay left the lanes without being sent", c);
        a_hold_state :
        assert (hold_o[c] == (parked_q[c] > 0 || flight_q[c] > 0))
        else
          $error(
              "core %0d order hold %0d, parked %0d, in flight %0d",
              c,
              hold_o[c],
              parked_q[c],
              flight_q[c]
          );
        parked_q[c] <= parked_q[c] - int'(issue_i[c]) + events(park_valid_i, c);
        flight_q[c] <= flight_q[c] + int'(issue_i[c]) - events(back_valid_i, c);
      end
    end
  end

endmodule

bind skh_l2tlb_replay skh_l2tlb_replay_chk #(
    .CORES(CORES)
) u_replay_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_core_i(lane_core_i),
    .park_valid_i(park_valid_i),
    .back_valid_i(back_valid_i),
    .issue_i(issue_i),
    .sel_o(sel_o),
    .hold_o(hold_o)
);
