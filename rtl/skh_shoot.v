// Shootdown unit
// We take one command per core, serve waiting cores round-robin and register
// one command a cycle onto the invalidation broadcast, tagged with the issuer's
// core number. Every L1, the L2 and the walker pool answer each command in
// order, and the issuer is acknowledged in the cycle after the last answer.
// A reserved type is acknowledged with an error and never broadcast.
module skh_shoot #(
    parameter CORES = 8
) (
    clk,
    rst_n,
    sd_req_valid_i,
    sd_req_ready_o,
    sd_req_type_i,
    sd_req_virt_i,
    sd_req_vmid_i,
    sd_req_asid_i,
    sd_req_addr_i,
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

  input wire clk;
  input wire rst_n;

  // Commands of the cores
  input wire [CORES-1:0] sd_req_valid_i;
  output wire [CORES-1:0] sd_req_ready_o;
  input wire [CORES*SDT_W-1:0] sd_req_type_i;
  input wire [CORES-1:0] sd_req_virt_i;
  input wire [CORES*VMID_W-1:0] sd_req_vmid_i;
  input wire [CORES*ASID_W-1:0] sd_req_asid_i;
  input wire [CORES*VA_W-1:0] sd_req_addr_i;
  output wire [CORES-1:0] sd_ack_valid_o;
  output wire [CORES-1:0] sd_ack_err_o;

  // Broadcast
  output wire inv_valid_o;
  output wire [SDC_W-1:0] inv_cmd_o;
  output wire [SD_TAG_W-1:0] inv_tag_o;

  // Answers of the targets
  input wire [CORES-1:0] l1_inv_done_i;
  input wire [CORES*SD_TAG_W-1:0] l1_inv_done_tag_i;
  input wire l2_inv_done_i;
  input wire [SD_TAG_W-1:0] l2_inv_done_tag_i;
  input wire walk_inv_done_i;
  input wire [SD_TAG_W-1:0] walk_inv_done_tag_i;

  genvar core;
  integer c;

  reg alive_q;

  // Per-core command state
  reg [CORES-1:0] busy_q;
  reg [CORES-1:0] wait_q;
  reg [CORES-1:0] flight_q;
  reg [SDC_W-1:0] cmd_q[0:CORES-1];
  reg [CORES-1:0] l1_left_q[0:CORES-1];
  reg [CORES-1:0] l2_left_q;
  reg [CORES-1:0] walk_left_q;

  // Broadcast and acknowledge registers
  reg inv_valid_q;
  reg [SDC_W-1:0] inv_cmd_q;
  reg [SD_TAG_W-1:0] inv_tag_q;
  reg [CORES-1:0] ack_valid_q;
  reg [CORES-1:0] ack_err_q;

  wire [CORES-1:0] accept;
  wire [CORES-1:0] reserved;
  wire [CORES-1:0] grant;
  wire [CORES-1:0] answered;
  reg [SDC_W-1:0] grant_cmd;
  reg [SD_TAG_W-1:0] grant_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Intake
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_intake
      wire [SDT_W-1:0] req_type = sd_req_type_i[core*SDT_W+:SDT_W];

      assign sd_req_ready_o[core] = alive_q && !busy_q[core];
      assign accept[core] = sd_req_valid_i[core] && sd_req_ready_o[core];
      assign reserved[core] = (req_type != SDT_ADDR_ASID) && (req_type != SDT_ADDR)
          && (req_type != SDT_ASID) && (req_type != SDT_VMID) && (req_type != SDT_GPA)
          && (req_type != SDT_GLOBAL);

      // The command register follows the port while the core has nothing
      // outstanding, so the command fields reach it through one mux and the
      // valid only starts the command.
      always @(posedge clk) begin
        if (sd_req_ready_o[core]) begin
          cmd_q[core][SDC_TYPE_LSB+:SDT_W] <= req_type;
          cmd_q[core][SDC_VIRT] <= sd_req_virt_i[core];
          cmd_q[core][SDC_VMID_LSB+:VMID_W] <= sd_req_vmid_i[core*VMID_W+:VMID_W];
          cmd_q[core][SDC_ASID_LSB+:ASID_W] <= sd_req_asid_i[core*ASID_W+:ASID_W];
          cmd_q[core][SDC_ADDR_LSB+:VA_W] <= sd_req_addr_i[core*VA_W+:VA_W];
        end
      end
    end
  endgenerate

  // Round-robin service of waiting cores
  skh_rr_arb #(
      .N(CORES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_i(wait_q),
      .advance_i(|wait_q),
      .gnt_o(grant)
  );

  always @(*) begin
    grant_cmd = {SDC_W{1'b0}};
    grant_tag = {SD_TAG_W{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      if (grant[c]) begin
        grant_cmd = grant_cmd | cmd_q[c];
        grant_tag = grant_tag | c[SD_TAG_W-1:0];
      end
    end
  end

  // Broadcast register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid_q <= 1'b0;
      inv_tag_q   <= {SD_TAG_W{1'b0}};
    end else begin
      inv_valid_q <= |wait_q;
      if (|wait_q) begin
        inv_tag_q <= grant_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (|wait_q) begin
      inv_cmd_q <= grant_cmd;
    end
  end

  assign inv_valid_o = inv_valid_q;
  assign inv_cmd_o   = inv_cmd_q;
  assign inv_tag_o   = inv_tag_q;

  // Answers still missing per command. Each target answers every command in
  // order and a core has one command in flight, so the tag alone names it.
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_track
      localparam [SD_TAG_W-1:0] TAG = core;
      wire [CORES-1:0] l1_hit;
      wire l2_hit;
      wire walk_hit;
      wire [CORES-1:0] l1_left;
      wire l2_left;
      wire walk_left;
      genvar target;

      for (target = 0; target < CORES; target = target + 1) begin : g_l1
        assign l1_hit[target] = l1_inv_done_i[target]
            && (l1_inv_done_tag_i[target*SD_TAG_W+:SD_TAG_W] == TAG);
      end

      assign l2_hit = l2_inv_done_i && (l2_inv_done_tag_i == TAG);
      assign walk_hit = walk_inv_done_i && (walk_inv_done_tag_i == TAG);

      assign l1_left = l1_left_q[core] & ~l1_hit;
      assign l2_left = l2_left_q[core] && !l2_hit;
      assign walk_left = walk_left_q[core] && !walk_hit;
      assign answered[core] = flight_q[core] && !(|l1_left) && !l2_left && !walk_left;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[core]      <= 1'b0;
          wait_q[core]      <= 1'b0;
          flight_q[core]    <= 1'b0;
          l1_left_q[core]   <= {CORES{1'b0}};
          l2_left_q[core]   <= 1'b0;
          walk_left_q[core] <= 1'b0;
          ack_valid_q[core] <= 1'b0;
          ack_err_q[core]   <= 1'b0;
        end else begin
          ack_valid_q[core] <= (accept[core] && reserved[core]) || answered[core];
          ack_err_q[core]   <= accept[core] && reserved[core];

          if (accept[core]) begin
            busy_q[core] <= 1'b1;
          end else if (ack_valid_q[core]) begin
            busy_q[core] <= 1'b0;
          end

          if (accept[core] && !reserved[core]) begin
            wait_q[core] <= 1'b1;
          end else if (grant[core]) begin
            wait_q[core] <= 1'b0;
          end

          if (grant[core]) begin
            flight_q[core]    <= 1'b1;
            l1_left_q[core]   <= {CORES{1'b1}};
            l2_left_q[core]   <= 1'b1;
            walk_left_q[core] <= 1'b1;
          end else begin
            flight_q[core]    <= flight_q[core] && !answered[core];
            l1_left_q[core]   <= l1_left;
            l2_left_q[core]   <= l2_left;
            walk_left_q[core] <= walk_left;
          end
        end
      end
    end
  endgenerate

  assign sd_ack_valid_o = ack_valid_q;
  assign sd_ack_err_o   = ack_err_q;

endmodule
