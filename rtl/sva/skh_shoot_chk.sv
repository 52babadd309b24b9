// Checker for skh_shoot
module skh_shoot_chk #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    sd_req_valid_i,
    sd_req_ready_o,
    sd_ack_valid_o,
    sd_ack_err_o,
    inv_valid_o,
    inv_cmd_o,
    inv_tag_o,
    l1_inv_done_i,
    l1_inv_done_tag_i,
    l2_inv_done_i,
    l2_inv_done_tag_i,
    walk_inv_done_i,
    walk_inv_done_tag_i
);

  `include "skh_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CORES-1:0] sd_req_valid_i;
  input logic [CORES-1:0] sd_req_ready_o;
  input logic [CORES-1:0] sd_ack_valid_o;
  input logic [CORES-1:0] sd_ack_err_o;
  input logic inv_valid_o;
  input logic [SDC_W-1:0] inv_cmd_o;
  input logic [SD_TAG_W-1:0] inv_tag_o;
  input logic [CORES-1:0] l1_inv_done_i;
  input logic [CORES*SD_TAG_W-1:0] l1_inv_done_tag_i;
  input logic l2_inv_done_i;
  input logic [SD_TAG_W-1:0] l2_inv_done_tag_i;
  input logic walk_inv_done_i;
  input logic [SD_TAG_W-1:0] walk_inv_done_tag_i;

  // Checker's own view of every core's command
  logic [CORES-1:0] outstanding;
  logic [CORES-1:0] broadcast;
  logic [CORES-1:0] l1_seen[CORES];
  logic [CORES-1:0] l2_seen;
  logic [CORES-1:0] walk_seen;
  logic [CORES-1:0] stray_l1;
  logic stray_l2;
  logic stray_walk;

  function automatic logic stray(logic done, logic [SD_TAG_W-1:0] tag, logic seen_before);
    if (!done) return 1'b0;
    if (int'(tag) >= CORES) return 1'b1;
    return !broadcast[tag] || seen_before;
  endfunction

  always_comb begin
    for (int t = 0; t < CORES; t++) begin
      logic [SD_TAG_W-1:0] tag;
      tag = l1_inv_done_tag_i[t*SD_TAG_W+:SD_TAG_W];
      stray_l1[t] = stray(l1_inv_done_i[t], tag, int'(tag) < CORES && l1_seen[tag][t]);
    end
    stray_l2 = stray(
      l2_inv_done_i,
      l2_inv_done_tag_i,
      int'(l2_inv_done_tag_i) < CORES && l2_seen[l2_inv_done_tag_i]
    );
    stray_walk = stray(
      walk_inv_done_i,
      walk_inv_done_tag_i,
      int'(walk_inv_done_tag_i) < CORES && walk_seen[walk_inv_done_tag_i]
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      broadcast <= '0;
      l2_seen <= '0;
      walk_seen <= '0;
      for (int c = 0; c < CORES; c++) l1_seen[c] <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (sd_ack_valid_o[c]) begin
          outstanding[c] <= 1'b0;
          broadcast[c] <= 1'b0;
          l1_seen[c] <= '0;
          l2_seen[c] <= 1'b0;
          walk_seen[c] <= 1'b0;
        end else if (sd_req_valid_i[c] && sd_req_ready_o[c]) begin
          outstanding[c] <= 1'b1;
        end
      end
      if (inv_valid_o && int'(inv_tag_o) < CORES) broadcast[inv_tag_o] <= 1'b1;
      for (int t = 0; t < CORES; t++) begin
        if (l1_inv_done_i[t] && int'(l1_inv_done_tag_i[t*SD_TAG_W+:SD_TAG_W]) < CORES) begin
          l1_seen[l1_inv_done_tag_i[t*SD_TAG_W+:SD_TAG_W]][t] <= 1'b1;
        end
      end
      if (l2_inv_done_i && int'(l2_inv_done_tag_i) < CORES) l2_seen[l2_inv_done_tag_i] <= 1'b1;
      if (walk_inv_done_i && int'(walk_inv_done_tag_i) < CORES) begin
        walk_seen[walk_inv_done_tag_i] <= 1'b1;
      end
    end
  end

  // One command outstanding per core
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (outstanding & sd_req_ready_o) == '0)
  else $error("ready %b while cores %b wait for their ack", sd_req_ready_o, outstanding);

  a_ack_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (sd_ack_valid_o & ~outstanding) == '0)
  else $error("ack %b for cores without a command", sd_ack_valid_o);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (sd_ack_err_o & ~sd_ack_valid_o) == '0)
  else $error("error flag %b without an ack", sd_ack_err_o);

  // Broadcast
  a_broadcast_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid_o |-> int'(inv_tag_o) < CORES && outstanding[inv_tag_o] && !broadcast[inv_tag_o])
  else $error("broadcast for core %0d, which has no command waiting", inv_tag_o);

  a_broadcast_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid_o |-> inv_cmd_o[SDC_TYPE_LSB+:SDT_W] <= SDT_GLOBAL)
  else $error("reserved type %0d broadcast", inv_cmd_o[SDC_TYPE_LSB+:SDT_W]);

  // Answers name a broadcast command, once per target
  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) stray_l1 == '0 && !stray_l2 && !stray_walk)
  else $error("unexpected answer: L1s %b, L2 %b, walkers %b", stray_l1, stray_l2, stray_walk);

  // An ack follows every answer, and an error ack follows no broadcast
  generate
    for (genvar c = 0; c < CORES; c++) begin : g_core
      a_ack_answered :
      assert property (@(posedge clk) disable iff (!rst_n)
          sd_ack_valid_o[c] && !sd_ack_err_o[c]
          |-> broadcast[c] && (&l1_seen[c]) && l2_seen[c] && walk_seen[c])
      else $error("core %0d acknowledged before every target answered", c);

      a_err_unsent :
      assert property (@(posedge clk) disable iff (!rst_n) sd_ack_err_o[c] |-> !broadcast[c])
      else $error("core %0d got an error ack for a broadcast command", c);
    end
  endgenerate

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sd_req_ready_o, sd_ack_valid_o, sd_ack_err_o, inv_valid_o}
  ))
  else $error("unknown shootdown handshake output");

endmodule

bind skh_shoot skh_shoot_chk #(
    .CORES(CORES)
) u_shoot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sd_req_valid_i(sd_req_valid_i),
    .sd_req_ready_o(sd_req_ready_o),
    .sd_ack_valid_o(sd_ack_valid_o),
    .sd_ack_err_o(sd_ack_err_o),
    .inv_valid_o(inv_valid_o),
    .inv_cmd_o(inv_cmd_o),
    .inv_tag_o(inv_tag_o),
    .l1_inv_done_i(l1_inv_done_i),
    .l1_inv_done_tag_i(l1_inv_done_tag_i),
    .l2_inv_done_i(l2_inv_done_i),
    .l2_inv_done_tag_i(l2_inv_done_tag_i),
    .walk_inv_done_i(walk_inv_done_i),
    .walk_inv_done_tag_i(walk_inv_done_tag_i)
);
