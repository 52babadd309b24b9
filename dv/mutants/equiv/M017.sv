// Walker state seen through the pool, with the reset in the first cycle
module equiv_m017 (
    input logic [  3:0] state_q,
    input logic         s1_on_q,
    input logic         done_valid_o,
    input logic [121:0] done_entry_o,
    input logic [ 49:0] done_gpa_o
);

  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_LOAD = 4'd1;

  logic         s1_on_live;
  logic [121:0] done_entry_live;
  logic [ 49:0] done_gpa_live;

  // Stage-1 enable, loaded in ST_LOAD and read in every later state
  assign s1_on_live = (state_q != ST_IDLE && state_q != ST_LOAD) ? s1_on_q : 1'b0;

  assign done_entry_live = done_valid_o ? done_entry_o : '0;
  assign done_gpa_live = done_valid_o ? done_gpa_o : '0;

endmodule

bind skh_walk_engine equiv_m017 u_equiv (.*);
bind skh_walk_engine equiv_reset u_reset (.*);
