// Shootdown acknowledge at two cores, against targets that answer each
// broadcast command once, in any order and after any delay
module shoot_prop (
    clk,
    rst_n,
    sd_req_valid,
    sd_req_type,
    sd_req_virt,
    sd_req_vmid,
    sd_req_asid,
    sd_req_addr,
    l1_done,
    l1_done_tag,
    l2_done,
    l2_done_tag,
    walk_done,
    walk_done_tag
);

  `include "skh_defs.vh"

  localparam CORES = 2;

  input logic clk;
  input logic rst_n;
  input logic [CORES-1:0] sd_req_valid;
  input logic [CORES*SDT_W-1:0] sd_req_type;
  input logic [CORES-1:0] sd_req_virt;
  input logic [CORES*VMID_W-1:0] sd_req_vmid;
  input logic [CORES*ASID_W-1:0] sd_req_asid;
  input logic [CORES*VA_W-1:0] sd_req_addr;
  input logic [CORES-1:0] l1_done;
  input logic [CORES*SD_TAG_W-1:0] l1_done_tag;
  input logic l2_done;
  input logic [SD_TAG_W-1:0] l2_done_tag;
  input logic walk_done;
  input logic [SD_TAG_W-1:0] walk_done_tag;

  logic [CORES-1:0] sd_req_ready;
  logic [CORES-1:0] sd_ack_valid;
  logic [CORES-1:0] sd_ack_err;
  logic inv_valid;
  logic [SDC_W-1:0] inv_cmd;
  logic [SD_TAG_W-1:0] inv_tag;

  skh_shoot #(
      .CORES(CORES)
  ) u_shoot (
      .clk(clk),
      .rst_n(rst_n),
      .sd_req_valid_i(sd_req_valid),
      .sd_req_ready_o(sd_req_ready),
      .sd_req_type_i(sd_req_type),
      .sd_req_virt_i(sd_req_virt),
      .sd_req_vmid_i(sd_req_vmid),
      .sd_req_asid_i(sd_req_asid),
      .sd_req_addr_i(sd_req_addr),
      .sd_ack_valid_o(sd_ack_valid),
      .sd_ack_err_o(sd_ack_err),
      .inv_valid_o(inv_valid),
      .inv_cmd_o(inv_cmd),
      .inv_tag_o(inv_tag),
      .l1_inv_done_i(l1_done),
      .l1_inv_done_tag_i(l1_done_tag),
      .l2_inv_done_i(l2_done),
      .l2_inv_done_tag_i(l2_done_tag),
      .walk_inv_done_i(walk_done),
      .walk_inv_done_tag_i(walk_done_tag)
  );

  // Our own view of each core's command
  logic started = 1'b0;
  logic [CORES-1:0] sent = '0;
  logic [CORES-1:0] l1_seen[CORES];
  logic [CORES-1:0] l2_seen = '0;
  logic [CORES-1:0] walk_seen = '0;

  initial begin
    for (int c = 0; c < CORES; c++) l1_seen[c] = '0;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // A target answers only a command on the broadcast before, and once
  always_comb begin
    for (int t = 0; t < CORES; t++) begin
      if (l1_done[t]) begin
        assume (l1_done_tag[t*SD_TAG_W+:SD_TAG_W] < CORES);
        assume (sent[l1_done_tag[t*SD_TAG_W+:SD_TAG_W]]);
        assume (!l1_seen[l1_done_tag[t*SD_TAG_W+:SD_TAG_W]][t]);
      end
    end
    if (l2_done) begin
      assume (l2_done_tag < CORES);
      assume (sent[l2_done_tag] && !l2_seen[l2_done_tag]);
    end
    if (walk_done) begin
      assume (walk_done_tag < CORES);
      assume (sent[walk_done_tag] && !walk_seen[walk_done_tag]);
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      sent <= '0;
      l2_seen <= '0;
      walk_seen <= '0;
      for (int c = 0; c < CORES; c++) l1_seen[c] <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (sd_ack_valid[c]) begin
          sent[c] <= 1'b0;
          l1_seen[c] <= '0;
          l2_seen[c] <= 1'b0;
          walk_seen[c] <= 1'b0;
        end
      end
      if (inv_valid && inv_tag < CORES) sent[inv_tag] <= 1'b1;
      for (int t = 0; t < CORES; t++) begin
        if (l1_done[t]) l1_seen[l1_done_tag[t*SD_TAG_W+:SD_TAG_W]][t] <= 1'b1;
      end
      if (l2_done) l2_seen[l2_done_tag] <= 1'b1;
      if (walk_done) walk_seen[walk_done_tag] <= 1'b1;
    end
  end

  // Ack only after every target has answered the command, error acks for
  // commands that were never broadcast, and broadcasts for a waiting command
  always_comb begin
    if (started && rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        if (sd_ack_valid[c] && !sd_ack_err[c]) begin
          assert (sent[c] && (&l1_seen[c]) && l2_seen[c] && walk_seen[c]);
        end
        if (sd_ack_err[c]) begin
          assert (sd_ack_valid[c] && !sent[c]);
        end
      end
      if (inv_valid) begin
        p_broadcast_owner : assert (inv_tag < CORES && !sent[inv_tag] && !sd_req_ready[inv_tag]);
      end
    end
  end

  // Reachability of a whole command
  always_comb begin
    if (started && rst_n) begin
      c_ack : cover (sd_ack_valid[1] && !sd_ack_err[1]);
      c_two_in_flight : cover (sent == 2'b11);
    end
  end

endmodule
