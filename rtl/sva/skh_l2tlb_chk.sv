// Checker for skh_l2tlb
module skh_l2tlb_chk #(
    parameter CORES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [    CORES-1:0] l1_req_valid_i,
    input logic [    CORES-1:0] l1_req_ready_o,
    input logic [ CORES*38-1:0] l1_req_vpn_i,
    input logic [  CORES*3-1:0] l1_req_id_i,
    input logic [  CORES*2-1:0] l1_req_acc_i,
    input logic [    CORES-1:0] l1_req_tx_i,
    input logic [CORES*201-1:0] l1_req_ctx_i,
    input logic [    CORES-1:0] l1_rsp_valid_o,
    input logic [  CORES*6-1:0] l1_rsp_ids_o,

    input logic         walk_done_valid_i,
    input logic         walk_done_ready_o,
    input logic [  3:0] walk_done_mq_i,
    input logic [121:0] walk_done_entry_i,
    input logic [  1:0] walk_done_fault_i,
    input logic         walk_done_fill_i,
    input logic         walk_done_aborted_i,
    input logic         walk_start_valid_i,
    input logic [  3:0] walk_start_mq_i,
    input logic [ 15:0] mq_wait_o,

    input logic       inv_valid_i,
    input logic [2:0] inv_tag_i,
    input logic       inv_done_o,
    input logic [2:0] inv_done_tag_o,

    input logic [CORES*5-1:0] mq_held,
    input logic [CORES*5-1:0] l2_credit_q,
    input logic [      127:0] ct_live,
    input logic [      127:0] ct_retired,
    input logic [        3:0] bank_fill_write,
    input logic [        6:0] fl_num,
    input logic               sp_fill_write,
    input logic [       31:0] sp_valid,
    input logic [      223:0] sp_num
);

  localparam MQ_ENTRIES = 16;
  localparam CAP = MQ_ENTRIES / CORES;
  localparam IDS = 6;

  // Miss-queue occupancy
  logic [5:0] held_total;

  always_comb begin
    held_total = '0;
    for (int c = 0; c < CORES; c++) begin
      held_total += 6'(mq_held[c*5+:5]);
    end
  end

  a_mq_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= 6'(MQ_ENTRIES))
  else $error("miss queue holds %0d entries", held_total);

  for (genvar c = 0; c < CORES; c++) begin : g_core
    a_mq_core_cap :
    assert property (@(posedge clk) disable iff (!rst_n) mq_held[c*5+:5] <= 5'(CAP))
    else $error("core %0d holds %0d miss-queue entries, cap %0d", c, mq_held[c*5+:5], CAP);

    // Credit covers every held entry
    a_credit_cover :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_held[c*5+:5] <= l2_credit_q[c*5+:5] && l2_credit_q[c*5+:5] <= 5'(CAP))
    else
      $error(
          "core %0d credit %0d against %0d held entries", c, l2_credit_q[c*5+:5], mq_held[c*5+:5]
      );
  end

  // Every refill names only outstanding requests, so none is answered twice
  logic [CORES*IDS-1:0] pending_q;
  logic [CORES*IDS-1:0] taken;

  always_comb begin
    taken = '0;
    for (int c = 0; c < CORES; c++) begin
      if (l1_req_valid_i[c] && l1_req_ready_o[c]) begin
        taken[c*IDS+int'(l1_req_id_i[c*3+:3])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (l1_rsp_valid_o[c]) begin
          a_rsp_pending :
          assert ((l1_rsp_ids_o[c*IDS+:IDS] & ~pending_q[c*IDS+:IDS]) == '0)
          else
            $error(
                "core %0d answered ids %b, pending %b",
                c,
                l1_rsp_ids_o[c*IDS+:IDS],
                pending_q[c*IDS+:IDS]
            );
          a_rsp_named :
          assert (l1_rsp_ids_o[c*IDS+:IDS] != '0)
          else $error("core %0d refill names no id", c);
        end
      end
      a_req_fresh :
      assert ((taken & pending_q) == '0)
      else $error("a miss id was sent again while outstanding");
      pending_q <= (pending_q & ~rsp_mask()) | taken;
    end
  end

  function automatic logic [CORES*IDS-1:0] rsp_mask();
    logic [CORES*IDS-1:0] mask = '0;
    for (int c = 0; c < CORES; c++) begin
      if (l1_rsp_valid_o[c]) begin
        mask[c*IDS+:IDS] = l1_rsp_ids_o[c*IDS+:IDS];
      end
    end
    return mask;
  endfunction

  // Handshakes hold until taken. These are checked on registered copies, so
  // the check sees the same ready as the edge that decided the transfer.
  logic [CORES-1:0] req_stalled_q;
  logic [CORES*(38+3+2+1+201)-1:0] req_payload_q;
  logic done_stalled_q;
  logic [4+122+2+1+1-1:0] done_payload_q;
  logic [CORES*(38+3+2+1+201)-1:0] req_payload;
  logic [4+122+2+1+1-1:0] done_payload;

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      req_payload[c*245+:245] = {
        l1_req_vpn_i[c*38+:38],
        l1_req_id_i[c*3+:3],
        l1_req_acc_i[c*2+:2],
        l1_req_tx_i[c],
        l1_req_ctx_i[c*201+:201]
      };
    end
    done_payload = {
      walk_done_mq_i, walk_done_entry_i, walk_done_fault_i, walk_done_fill_i, walk_done_aborted_i
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stalled_q  <= '0;
      done_stalled_q <= 1'b0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (req_stalled_q[c]) begin
          a_req_stable :
          assert (l1_req_valid_i[c] && (req_payload[c*245+:245] == req_payload_q[c*245+:245]))
          else $error("core %0d request changed before it was taken", c);
        end
      end
      if (done_stalled_q) begin
        a_done_stable :
        assert (walk_done_valid_i && (done_payload == done_payload_q))
        else $error("walk result changed before it was taken");
      end
      req_stalled_q  <= l1_req_valid_i & ~l1_req_ready_o;
      done_stalled_q <= walk_done_valid_i && !walk_done_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    req_payload_q  <= req_payload;
    done_payload_q <= done_payload;
  end

  a_start_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start_valid_i |-> mq_wait_o[walk_start_mq_i])
  else $error("walker took entry %0d that was not waiting", walk_start_mq_i);

  // Fills only under a live context number
  a_bank_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n) (|bank_fill_write) |-> ct_live[fl_num])
  else $error("bank fill under context number %0d that is not live", fl_num);

  a_sp_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n) sp_fill_write |-> ct_live[fl_num])
  else $error("superpage fill under context number %0d that is not live", fl_num);

  // A valid superpage entry never carries a number that went back to the pool
  for (genvar e = 0; e < 32; e++) begin : g_sp
    a_sp_number_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_valid[e] |-> ct_live[sp_num[e*7+:7]] || ct_retired[sp_num[e*7+:7]])
    else $error("superpage entry %0d valid under free number %0d", e, sp_num[e*7+:7]);
  end

  // Shootdowns complete in order
  logic [2:0] tags_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_q.delete();
    end else begin
      if (inv_done_o) begin
        a_done_known :
        assert (tags_q.size() > 0)
        else $error("shootdown done without a command");
        if (tags_q.size() > 0) begin
          a_done_order :
          assert (tags_q[0] == inv_done_tag_o)
          else $error("shootdown done tag %0d, expected %0d", inv_done_tag_o, tags_q[0]);
          void'(tags_q.pop_front());
        end
      end
      if (inv_valid_i) begin
        tags_q.push_back(inv_tag_i);
      end
    end
  end

endmodule

bind skh_l2tlb skh_l2tlb_chk #(
    .CORES(CORES)
) u_l2tlb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .l1_req_valid_i(l1_req_valid_i),
    .l1_req_ready_o(l1_req_ready_o),
    .l1_req_vpn_i(l1_req_vpn_i),
    .l1_req_id_i(l1_req_id_i),
    .l1_req_acc_i(l1_req_acc_i),
    .l1_req_tx_i(l1_req_tx_i),
    .l1_req_ctx_i(l1_req_ctx_i),
    .l1_rsp_valid_o(l1_rsp_valid_o),
    .l1_rsp_ids_o(l1_rsp_ids_o),
    .walk_done_valid_i(walk_done_valid_i),
    .walk_done_ready_o(walk_done_ready_o),
    .walk_done_mq_i(walk_done_mq_i),
    .walk_done_entry_i(walk_done_entry_i),
    .walk_done_fault_i(walk_done_fault_i),
    .walk_done_fill_i(walk_done_fill_i),
    .walk_done_aborted_i(walk_done_aborted_i),
    .walk_start_valid_i(walk_start_valid_i),
    .walk_start_mq_i(walk_start_mq_i),
    .mq_wait_o(mq_wait_o),
    .inv_valid_i(inv_valid_i),
    .inv_tag_i(inv_tag_i),
    .inv_done_o(inv_done_o),
    .inv_done_tag_o(inv_done_tag_o),
    .mq_held(mq_held),
    .l2_credit_q(l2_credit_q),
    .ct_live(ct_live),
    .ct_retired(u_ctxtab.retired_q),
    .bank_fill_write(fl_wr & ~pr_rd & {4{fl_ok}}),
    .fl_num(fl_num),
    .sp_fill_write(u_sparray.fill_write),
    .sp_valid(u_sparray.valid_q),
    .sp_num(u_sparray.num_q)
);
