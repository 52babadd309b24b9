// Context table seen through its consumers, scrub number under scrub valid
module equiv_m011 (
    input logic clk,
    input logic rst_n,

    input  logic [ 3:0] lk_valid_i,
    input  logic [ 3:0] lk_virt_i,
    input  logic [55:0] lk_vmid_i,
    input  logic [63:0] lk_asid_i,
    output logic [ 3:0] lk_hit_a_o,
    output logic [27:0] lk_num_a_o,
    output logic [ 3:0] lk_hit_g_o,
    output logic [27:0] lk_num_g_o,

    input  logic        fl_valid_i,
    input  logic        fl_virt_i,
    input  logic [13:0] fl_vmid_i,
    input  logic [15:0] fl_asid_i,
    input  logic        fl_global_i,
    input  logic [ 7:0] fl_group_mask_i,
    output logic        fl_ok_o,
    output logic [ 6:0] fl_num_o,

    input  logic         inv_valid_i,
    input  logic [ 97:0] inv_cmd_i,
    output logic [127:0] scope_o,

    output logic [127:0] live_o,
    output logic         scrub_valid_o,
    output logic [  6:0] scrub_live_o
);

  logic [6:0] scrub_num;

  skh_l2tlb_ctxtab u_table (
      .*,
      .scrub_num_o(scrub_num)
  );

  assign scrub_live_o = scrub_valid_o ? scrub_num : 7'd0;

  equiv_reset u_reset (.*);

endmodule
