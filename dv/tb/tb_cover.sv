// Cover points of the test plan's corner cases, bound into tb_top
module tb_cover #(
    parameter int CORES = 8,
    parameter int WALKERS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [CORES-1:0] sd_ack_valid,
    input logic [CORES-1:0] txab_valid,
    input logic [CORES*4-1:0] txab_reason
);

  `include "skh_defs.vh"

  localparam int ABORT_SHOOTDOWN = 2;
  localparam int ABORT_AD_CONFLICT = 3;

  // Walk made stale by a command and answered after that command's ack
  logic [WALKERS-1:0] walk_hit;
  logic [WALKERS-1:0] walk_acked;
  logic [WALKERS-1:0] stale_after_ack;

  for (genvar w = 0; w < WALKERS; w++) begin : g_walker
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_hit[w] <= 1'b0;
        walk_acked[w] <= 1'b0;
      end else if (tb_top.dut.u_walk.g_walker[w].u_engine.alloc_i ||
                   !tb_top.dut.u_walk.g_walker[w].u_engine.busy_o) begin
        walk_hit[w] <= 1'b0;
        walk_acked[w] <= 1'b0;
      end else begin
        if (tb_top.dut.u_walk.g_walker[w].u_engine.inv_hit) walk_hit[w] <= 1'b1;
        if (walk_hit[w] && |sd_ack_valid) walk_acked[w] <= 1'b1;
      end
    end

    assign stale_after_ack[w] = walk_acked[w] && tb_top.dut.u_walk.g_walker[w].u_engine.done_valid_o &&
        tb_top.dut.u_walk.g_walker[w].u_engine.done_i;
  end

  // Per-core L1 events
  logic [CORES-1:0] dtlb_49th;
  logic [CORES-1:0] itlb_33rd;
  logic [CORES-1:0] holder_shot;
  logic [CORES-1:0] gpa_same_vm;
  logic [CORES-1:0] gpa_other_vm;

  for (genvar c = 0; c < CORES; c++) begin : g_core
    logic [1:0] same;
    logic [1:0] other;

    assign dtlb_49th[c] = tb_top.dut.g_core[c].u_l1tlb.abort_cap[0] &&
        (&tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.mark_q);
    assign itlb_33rd[c] = tb_top.dut.g_core[c].u_l1tlb.abort_cap[1] &&
        (&tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.mark_q);
    assign holder_shot[c] = tb_top.dut.u_fair.tok_held_o && tb_top.dut.u_fair.tok_holder_o == c &&
        (|tb_top.dut.g_core[c].u_l1tlb.abort_shoot);

    // A GPA command matches every entry of its VMID, so a marked guest entry
    // of another VMID is one that the command leaves alone
    always_comb begin
      same = '0;
      other = '0;
      if (tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.inv_valid_i &&
          tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.inv_type == SDT_GPA) begin
        same[0] = |(tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.inv_hit &
                    tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.mark_q);
        for (int k = 0; k < DTLB_ENTRIES; k++) begin
          if (tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.valid_q[k] &&
              tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.mark_q[k] &&
              tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.entry_q[k][L1E_VIRT] &&
              tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.entry_q[k][L1E_VMID_LSB+:VMID_W] !=
              tb_top.dut.g_core[c].u_l1tlb.u_dtlb.u_cam.inv_vmid) begin
            other[0] = 1'b1;
          end
        end
      end
      if (tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.inv_valid_i &&
          tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.inv_type == SDT_GPA) begin
        same[1] = |(tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.inv_hit &
                    tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.mark_q);
        for (int k = 0; k < ITLB_ENTRIES; k++) begin
          if (tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.valid_q[k] &&
              tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.mark_q[k] &&
              tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.entry_q[k][L1E_VIRT] &&
              tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.entry_q[k][L1E_VMID_LSB+:VMID_W] !=
              tb_top.dut.g_core[c].u_l1tlb.u_itlb.u_cam.inv_vmid) begin
            other[1] = 1'b1;
          end
        end
      end
    end

    assign gpa_same_vm[c] = |same;
    assign gpa_other_vm[c] = |other;
  end

  // A/D-conflict abort at END: the plain store's CAS set D first
  logic ad_race_abort;
  always_comb begin
    ad_race_abort = 1'b0;
    for (int c = 0; c < CORES; c++) begin
      if (txab_valid[c] && txab_reason[c*4+:4] == ABORT_AD_CONFLICT) ad_race_abort = 1'b1;
    end
  end

  // Walker partitions as charged at each start, to judge a cancellation
  logic [PART_W-1:0] walker_part[WALKERS];
  logic [PART_W-1:0] picked_part;
  logic [QUOTA_W-1:0] picked_max;
  logic [3:0] picked_held;
  logic swap_at_max;

  always_ff @(posedge clk) begin
    if (tb_top.dut.u_walk.u_alloc.alloc_valid_o) begin
      for (int w = 0; w < WALKERS; w++) begin
        if (tb_top.dut.u_walk.u_alloc.alloc_walker_o[w]) walker_part[w] <= picked_part;
      end
    end
  end

  always_comb begin
    picked_part = tb_top.dut.u_walk.u_alloc.mq_part_i[tb_top.dut.u_walk.u_alloc.alloc_mq_o*PART_W+:PART_W];
    picked_max = tb_top.dut.u_walk.u_alloc.part_max_i[picked_part*QUOTA_W+:QUOTA_W];
    picked_held = '0;
    swap_at_max = 1'b0;
    for (int w = 0; w < WALKERS; w++) begin
      if (tb_top.dut.u_walk.u_alloc.wk_busy_i[w] && walker_part[w] == picked_part) picked_held++;
    end
    for (int w = 0; w < WALKERS; w++) begin
      if (tb_top.dut.u_walk.u_alloc.alloc_valid_o && tb_top.dut.u_walk.u_alloc.alloc_cancel_o &&
          tb_top.dut.u_walk.u_alloc.alloc_walker_o[w] && walker_part[w] == picked_part &&
          (picked_held >= picked_max || picked_held == WALKERS)) begin
        swap_at_max = 1'b1;
      end
    end
  end

  // Reset taken while walks are in flight. The flags start clear, so the
  // reset at time 1, before the first clock, never counts.
  logic walks_before_reset = 1'b0;
  always @(posedge clk) walks_before_reset <= |tb_top.dut.u_walk.walk_busy_o;

  logic reset_in_traffic = 1'b0;
  logic reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen = walks_before_reset;
  always @(posedge clk) begin
    reset_in_traffic <= reset_seen;
    reset_seen = 1'b0;
  end

  cover_stale_walk_after_ack: cover property (@(posedge clk) disable iff (!rst_n) |stale_after_ack);
  cover_ad_race_abort: cover property (@(posedge clk) disable iff (!rst_n) ad_race_abort);
  cover_gpa_marked_same_vm: cover property (@(posedge clk) disable iff (!rst_n) |gpa_same_vm);
  cover_gpa_marked_other_vm: cover property (@(posedge clk) disable iff (!rst_n) |gpa_other_vm);
  cover_gpa_marked_both_vms: cover property (@(posedge clk) disable iff (!rst_n) |gpa_same_vm && |gpa_other_vm);
  cover_dtlb_49th_mark: cover property (@(posedge clk) disable iff (!rst_n) |dtlb_49th);
  cover_itlb_33rd_mark: cover property (@(posedge clk) disable iff (!rst_n) |itlb_33rd);
  cover_holder_shot_down: cover property (@(posedge clk) disable iff (!rst_n) |holder_shot);
  cover_miss_queue_full: cover property (@(posedge clk) disable iff (!rst_n) !tb_top.dut.u_l2tlb.u_mq.free_any[0]);
  cover_swap_at_maximum: cover property (@(posedge clk) disable iff (!rst_n) swap_at_max);
  cover_reset_in_traffic: cover property (@(posedge clk) reset_in_traffic);

endmodule
