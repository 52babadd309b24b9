// Per-core L1 TLB
// A 48-entry DTLB with two lookup lanes and a 32-entry ITLB with one, both
// fully associative and answering a hit in cycle 2. D_ENTRIES and I_ENTRIES
// are made smaller only for layout. Misses go to the L2 from one request
// register, loaded in turn from the two TLBs a cycle ahead, and refills come
// back by miss buffer id. Shootdown commands are applied one cycle after they
// arrive, and answered two cycles after that, once any abort they caused has
// been taken by the transaction controller.
module skh_l1tlb #(
    // verilator lint_off UNUSEDPARAM
    // Every core builds the same logic, so CORE_ID only names the instance
    parameter CORE_ID = 0,
    // verilator lint_on UNUSEDPARAM
    parameter D_ENTRIES = 48,
    parameter I_ENTRIES = 32
) (
    clk,
    rst_n,
    itlb_req_valid_i,
    itlb_req_ready_o,
    itlb_req_vaddr_i,
    itlb_req_tx_i,
    itlb_req_tag_i,
    itlb_rsp_valid_o,
    itlb_rsp_tag_o,
    itlb_rsp_paddr_o,
    itlb_rsp_fault_o,
    itlb_rsp_gpa_o,
    itlb_rsp_aborted_o,
    dtlb_req_valid_i,
    dtlb_req_ready_o,
    dtlb_req_vaddr_i,
    dtlb_req_store_i,
    dtlb_req_tx_i,
    dtlb_req_tag_i,
    dtlb_rsp_valid_o,
    dtlb_rsp_tag_o,
    dtlb_rsp_paddr_o,
    dtlb_rsp_fault_o,
    dtlb_rsp_gpa_o,
    dtlb_rsp_aborted_o,
    ctx_i,
    l2_req_valid_o,
    l2_req_ready_i,
    l2_req_vpn_o,
    l2_req_id_o,
    l2_req_acc_o,
    l2_req_tx_o,
    l2_req_ctx_o,
    l2_rsp_valid_i,
    l2_rsp_ids_i,
    l2_rsp_entry_i,
    l2_rsp_fault_i,
    l2_rsp_gpa_i,
    l2_rsp_gpa_imp_i,
    l2_rsp_deferred_i,
    l2_rsp_aborted_i,
    l2_rsp_ad_fault_i,
    l2_rsp_ad_gpa_i,
    inv_valid_i,
    inv_cmd_i,
    inv_tag_i,
    inv_done_o,
    inv_done_tag_o,
    tx_active_i,
    tx_susp_i,
    tx_hold_i,
    tx_commit_i,
    tx_abort_i,
    tx_abort_req_o,
    tx_abort_reason_o,
    cfg_gpf_susp_i
);

  `include "skh_defs.vh"

  localparam D_LANES = 2;

  input wire clk;
  input wire rst_n;

  // ITLB lane
  input wire itlb_req_valid_i;
  output wire itlb_req_ready_o;
  input wire [VA_W-1:0] itlb_req_vaddr_i;
  input wire itlb_req_tx_i;
  input wire [TAG_W-1:0] itlb_req_tag_i;
  output wire itlb_rsp_valid_o;
  output wire [TAG_W-1:0] itlb_rsp_tag_o;
  output wire [PA_W-1:0] itlb_rsp_paddr_o;
  output wire [FLT_W-1:0] itlb_rsp_fault_o;
  output wire [GPA_W-1:0] itlb_rsp_gpa_o;
  output wire itlb_rsp_aborted_o;

  // DTLB lanes
  input wire [D_LANES-1:0] dtlb_req_valid_i;
  output wire [D_LANES-1:0] dtlb_req_ready_o;
  input wire [D_LANES*VA_W-1:0] dtlb_req_vaddr_i;
  input wire [D_LANES-1:0] dtlb_req_store_i;
  input wire [D_LANES-1:0] dtlb_req_tx_i;
  input wire [D_LANES*TAG_W-1:0] dtlb_req_tag_i;
  output wire [D_LANES-1:0] dtlb_rsp_valid_o;
  output wire [D_LANES*TAG_W-1:0] dtlb_rsp_tag_o;
  output wire [D_LANES*PA_W-1:0] dtlb_rsp_paddr_o;
  output wire [D_LANES*FLT_W-1:0] dtlb_rsp_fault_o;
  output wire [D_LANES*GPA_W-1:0] dtlb_rsp_gpa_o;
  output wire [D_LANES-1:0] dtlb_rsp_aborted_o;

  input wire [CTX_W-1:0] ctx_i;

  // L2 requests
  output wire l2_req_valid_o;
  input wire l2_req_ready_i;
  output wire [VPN_W-1:0] l2_req_vpn_o;
  output wire [MISS_ID_W-1:0] l2_req_id_o;
  output wire [ACC_W-1:0] l2_req_acc_o;
  output wire l2_req_tx_o;
  output wire [CTX_W-1:0] l2_req_ctx_o;

  // L2 answers
  input wire l2_rsp_valid_i;
  input wire [MISS_IDS-1:0] l2_rsp_ids_i;
  input wire [L1E_W-1:0] l2_rsp_entry_i;
  input wire [FLT_W-1:0] l2_rsp_fault_i;
  input wire [GPA_W-1:0] l2_rsp_gpa_i;
  input wire l2_rsp_gpa_imp_i;
  input wire l2_rsp_deferred_i;
  input wire l2_rsp_aborted_i;
  input wire [ADF_W-1:0] l2_rsp_ad_fault_i;
  input wire [GPA_W-1:0] l2_rsp_ad_gpa_i;

  // Shootdown broadcast
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire [SD_TAG_W-1:0] inv_tag_i;
  output wire inv_done_o;
  output wire [SD_TAG_W-1:0] inv_done_tag_o;

  // Transaction controller
  input wire tx_active_i;
  input wire tx_susp_i;
  input wire tx_hold_i;
  input wire tx_commit_i;
  input wire tx_abort_i;
  output wire tx_abort_req_o;
  output wire [ABR_W-1:0] tx_abort_reason_o;

  // CTRL.GPF_SUSPEND
  input wire cfg_gpf_susp_i;

  localparam DTLB = 0;
  localparam ITLB = 1;

  // Shootdown pipeline
  reg                      inv_app_valid_q;
  reg  [        SDC_W-1:0] inv_app_cmd_q;
  reg  [     SD_TAG_W-1:0] inv_app_tag_q;
  reg                      inv_abort_valid_q;
  reg  [     SD_TAG_W-1:0] inv_abort_tag_q;
  reg                      inv_done_q;
  reg  [     SD_TAG_W-1:0] inv_done_tag_q;

  // Abort requests
  reg                      abort_req_q;
  reg  [        ABR_W-1:0] abort_reason_q;
  wire [              1:0] abort_shoot;
  wire [              1:0] abort_cap;
  wire [              1:0] abort_fault;
  wire [              1:0] abort_susp;
  wire                     susp_ask;
  reg                      susp_asked_q;

  // Request register
  wire [              1:0] l2_want;
  wire [              1:0] l2_sure;
  wire [              1:0] l2_pool;
  wire [              1:0] l2_valid;
  wire [              1:0] l2_gnt;
  wire [              1:0] l2_take;
  wire [              1:0] l2_kill;
  wire                     req_free;
  reg                      l2_i_first_q;
  reg                      req_fresh_q;
  reg                      req_itlb_q;
  reg                      req_valid_q;
  reg  [        VPN_W-1:0] req_vpn_q;
  reg  [    MISS_ID_W-1:0] req_id_q;
  reg  [        ACC_W-1:0] req_acc_q;
  reg                      req_tx_q;
  reg  [        CTX_W-1:0] req_ctx_q;
  wire [        VPN_W-1:0] d_vpn;
  wire [    MISS_ID_W-1:0] d_id;
  wire [        ACC_W-1:0] d_acc;
  wire                     d_tx;
  wire [        CTX_W-1:0] d_ctx;
  wire [        VPN_W-1:0] i_vpn;
  wire [    MISS_ID_W-1:0] i_id;
  wire [        ACC_W-1:0] i_acc;
  wire                     i_tx;
  wire [        CTX_W-1:0] i_ctx;

  wire [D_LANES*ACC_W-1:0] dtlb_acc;

  // Context register
  // The context feeds the compares of both arrays and the checks of every
  // lane, so a lookup uses ctx_i from the cycle before it is taken. The
  // register loads in every cycle, reset included, so the first lookup after
  // reset uses the context driven in the last cycle of reset.
  reg  [        CTX_W-1:0] ctx_q;

  // Lookup key of the context, registered beside it so that the entry
  // compares start from flops
  wire                     ctx_virt = ctx_i[CTX_VIRT];
  wire                     ctx_vs1_on;
  reg                      key_virt_q;
  reg  [       VMID_W-1:0] key_vmid_q;
  reg  [       ASID_W-1:0] key_asid_q;
  reg                      key_s1en_q;

  assign ctx_vs1_on = (ctx_i[CTX_VSATP_LSB+ATP_MODE_LSB+:ATP_MODE_W] == ATP_SV39)
      || (ctx_i[CTX_VSATP_LSB+ATP_MODE_LSB+:ATP_MODE_W] == ATP_SV48);

  always @(posedge clk) begin
    ctx_q      <= ctx_i;
    key_virt_q <= ctx_virt;
    key_vmid_q <= ctx_virt ? ctx_i[CTX_HGATP_LSB+ATP_VMID_LSB+:VMID_W] : {VMID_W{1'b0}};
    key_asid_q <= !ctx_virt ? ctx_i[CTX_SATP_LSB+ATP_ASID_LSB+:ASID_W]
        : (ctx_vs1_on ? ctx_i[CTX_VSATP_LSB+ATP_ASID_LSB+:ASID_W] : {ASID_W{1'b0}});
    key_s1en_q <= !ctx_virt || ctx_vs1_on;
  end

  assign dtlb_acc[0+:ACC_W] = dtlb_req_store_i[0] ? ACC_STORE : ACC_LOAD;
  assign dtlb_acc[ACC_W+:ACC_W] = dtlb_req_store_i[1] ? ACC_STORE : ACC_LOAD;

  skh_l1tlb_tlb #(
      .ENTRIES(D_ENTRIES),
      .LANES(D_LANES),
      .BUFS(DTLB_MISS_BUFS),
      .ID_BASE(0)
  ) u_dtlb (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid_i(dtlb_req_valid_i),
      .req_ready_o(dtlb_req_ready_o),
      .req_vaddr_i(dtlb_req_vaddr_i),
      .req_acc_i(dtlb_acc),
      .req_tx_i(dtlb_req_tx_i),
      .req_tag_i(dtlb_req_tag_i),
      .rsp_valid_o(dtlb_rsp_valid_o),
      .rsp_tag_o(dtlb_rsp_tag_o),
      .rsp_paddr_o(dtlb_rsp_paddr_o),
      .rsp_fault_o(dtlb_rsp_fault_o),
      .rsp_gpa_o(dtlb_rsp_gpa_o),
      .rsp_aborted_o(dtlb_rsp_aborted_o),
      .ctx_i(ctx_q),
      .key_virt_i(key_virt_q),
      .key_vmid_i(key_vmid_q),
      .key_asid_i(key_asid_q),
      .key_s1en_i(key_s1en_q),
      .tx_active_i(tx_active_i),
      .tx_susp_i(tx_susp_i),
      .tx_hold_i(tx_hold_i),
      .tx_commit_i(tx_commit_i),
      .tx_abort_i(tx_abort_i),
      .cfg_gpf_susp_i(cfg_gpf_susp_i),
      .inv_valid_i(inv_app_valid_q),
      .inv_cmd_i(inv_app_cmd_q),
      .l2_want_o(l2_want[DTLB]),
      .l2_sure_o(l2_sure[DTLB]),
      .l2_valid_o(l2_valid[DTLB]),
      .l2_kill_o(l2_kill[DTLB]),
      .l2_take_i(l2_take[DTLB]),
      .l2_vpn_o(d_vpn),
      .l2_id_o(d_id),
      .l2_acc_o(d_acc),
      .l2_tx_o(d_tx),
      .l2_ctx_o(d_ctx),
      .refill_valid_i(l2_rsp_valid_i),
      .refill_ids_i(l2_rsp_ids_i[0+:DTLB_MISS_BUFS]),
      .refill_entry_i(l2_rsp_entry_i),
      .refill_fault_i(l2_rsp_fault_i),
      .refill_gpa_i(l2_rsp_gpa_i),
      .refill_gpa_imp_i(l2_rsp_gpa_imp_i),
      .refill_deferred_i(l2_rsp_deferred_i),
      .refill_aborted_i(l2_rsp_aborted_i),
      .refill_ad_fault_i(l2_rsp_ad_fault_i),
      .refill_ad_gpa_i(l2_rsp_ad_gpa_i),
      .abort_shoot_o(abort_shoot[DTLB]),
      .abort_cap_o(abort_cap[DTLB]),
      .abort_fault_o(abort_fault[DTLB]),
      .abort_susp_o(abort_susp[DTLB])
  );

  skh_l1tlb_tlb #(
      .ENTRIES(I_ENTRIES),
      .LANES(1),
      .BUFS(ITLB_MISS_BUFS),
      .ID_BASE(DTLB_MISS_BUFS)
  ) u_itlb (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid_i(itlb_req_valid_i),
      .req_ready_o(itlb_req_ready_o),
      .req_vaddr_i(itlb_req_vaddr_i),
      .req_acc_i(ACC_FETCH),
      .req_tx_i(itlb_req_tx_i),
      .req_tag_i(itlb_req_tag_i),
      .rsp_valid_o(itlb_rsp_valid_o),
      .rsp_tag_o(itlb_rsp_tag_o),
      .rsp_paddr_o(itlb_rsp_paddr_o),
      .rsp_fault_o(itlb_rsp_fault_o),
      .rsp_gpa_o(itlb_rsp_gpa_o),
      .rsp_aborted_o(itlb_rsp_aborted_o),
      .ctx_i(ctx_q),
      .key_virt_i(key_virt_q),
      .key_vmid_i(key_vmid_q),
      .key_asid_i(key_asid_q),
      .key_s1en_i(key_s1en_q),
      .tx_active_i(tx_active_i),
      .tx_susp_i(tx_susp_i),
      .tx_hold_i(tx_hold_i),
      .tx_commit_i(tx_commit_i),
      .tx_abort_i(tx_abort_i),
      .cfg_gpf_susp_i(cfg_gpf_susp_i),
      .inv_valid_i(inv_app_valid_q),
      .inv_cmd_i(inv_app_cmd_q),
      .l2_want_o(l2_want[ITLB]),
      .l2_sure_o(l2_sure[ITLB]),
      .l2_valid_o(l2_valid[ITLB]),
      .l2_kill_o(l2_kill[ITLB]),
      .l2_take_i(l2_take[ITLB]),
      .l2_vpn_o(i_vpn),
      .l2_id_o(i_id),
      .l2_acc_o(i_acc),
      .l2_tx_o(i_tx),
      .l2_ctx_o(i_ctx),
      .refill_valid_i(l2_rsp_valid_i),
      .refill_ids_i(l2_rsp_ids_i[DTLB_MISS_BUFS+:ITLB_MISS_BUFS]),
      .refill_entry_i(l2_rsp_entry_i),
      .refill_fault_i(l2_rsp_fault_i),
      .refill_gpa_i(l2_rsp_gpa_i),
      .refill_gpa_imp_i(l2_rsp_gpa_imp_i),
      .refill_deferred_i(l2_rsp_deferred_i),
      .refill_aborted_i(l2_rsp_aborted_i),
      .refill_ad_fault_i(l2_rsp_ad_fault_i),
      .refill_ad_gpa_i(l2_rsp_ad_gpa_i),
      .abort_shoot_o(abort_shoot[ITLB]),
      .abort_cap_o(abort_cap[ITLB]),
      .abort_fault_o(abort_fault[ITLB]),
      .abort_susp_o(abort_susp[ITLB])
  );

  // L2 request register. It loads when it is empty or the L2 takes its
  // request, from the two TLBs in turn. While it holds no request its context
  // follows ctx_i, so the context it shows is the one of this cycle's lookups.
  // The L2 resolves its context number from that a cycle ahead of the miss.
  assign req_free = !req_valid_q || l2_req_ready_i;

  // Turns between the TLBs, taken from registers, so that the choice does not
  // wait for stage 1 to resolve its hits. A TLB with a buffer not yet sent
  // goes ahead of one whose stage 1 lookup may miss. A request that the L2
  // takes in its first cycle on the port hands the next tie to the other TLB.
  assign l2_pool = (|l2_sure) ? l2_sure : l2_want;
  assign l2_gnt[ITLB] = l2_pool[ITLB] && (!l2_pool[DTLB] || l2_i_first_q);
  assign l2_gnt[DTLB] = l2_pool[DTLB] && !l2_gnt[ITLB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_i_first_q <= 1'b0;
      req_fresh_q  <= 1'b0;
      req_itlb_q   <= 1'b0;
    end else begin
      if (req_valid_q && req_fresh_q && l2_req_ready_i) begin
        l2_i_first_q <= !req_itlb_q;
      end
      if (req_free) begin
        req_fresh_q <= |l2_gnt;
        req_itlb_q  <= l2_gnt[ITLB];
      end else begin
        req_fresh_q <= 1'b0;
      end
    end
  end

  assign l2_take = l2_gnt & {2{req_free}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= l2_gnt[ITLB] ? (l2_valid[ITLB] && !l2_kill[ITLB])
          : (l2_gnt[DTLB] && l2_valid[DTLB] && !l2_kill[DTLB]);
    end
  end

  always @(posedge clk) begin
    if (req_free) begin
      if (l2_gnt[ITLB]) begin
        req_vpn_q <= i_vpn;
        req_id_q  <= i_id;
        req_acc_q <= i_acc;
        req_tx_q  <= i_tx;
        req_ctx_q <= i_ctx;
      end else if (l2_gnt[DTLB]) begin
        req_vpn_q <= d_vpn;
        req_id_q  <= d_id;
        req_acc_q <= d_acc;
        req_tx_q  <= d_tx;
        req_ctx_q <= d_ctx;
      end else begin
        req_ctx_q <= ctx_i;
      end
    end
  end

  assign l2_req_valid_o = req_valid_q;
  assign l2_req_vpn_o = req_vpn_q;
  assign l2_req_id_o = req_id_q;
  assign l2_req_acc_o = req_acc_q;
  assign l2_req_tx_o = req_tx_q;
  assign l2_req_ctx_o = req_ctx_q;

  // Shootdown: apply, raise the abort, then answer. The answer comes one cycle
  // after the abort request, which the transaction controller acts on at that
  // edge, so the issuer's ack can never pass the abort.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_app_valid_q   <= 1'b0;
      inv_app_tag_q     <= {SD_TAG_W{1'b0}};
      inv_abort_valid_q <= 1'b0;
      inv_abort_tag_q   <= {SD_TAG_W{1'b0}};
      inv_done_q        <= 1'b0;
      inv_done_tag_q    <= {SD_TAG_W{1'b0}};
    end else begin
      inv_app_valid_q   <= inv_valid_i;
      inv_abort_valid_q <= inv_app_valid_q;
      inv_done_q        <= inv_abort_valid_q;
      if (inv_valid_i) begin
        inv_app_tag_q <= inv_tag_i;
      end
      if (inv_app_valid_q) begin
        inv_abort_tag_q <= inv_app_tag_q;
      end
      if (inv_abort_valid_q) begin
        inv_done_tag_q <= inv_abort_tag_q;
      end
    end
  end

  always @(posedge clk) begin
    if (inv_valid_i) begin
      inv_app_cmd_q <= inv_cmd_i;
    end
  end

  assign inv_done_o = inv_done_q;
  assign inv_done_tag_o = inv_done_tag_q;

  // Suspend rule. Only the first lookup refused under a suspension asks for
  // the abort, and the later ones are answered as outside a transaction.
  // The flag drops with the suspension, so a lookup refused in the RESUME
  // cycle, which asks in the cycle after, leaves no flag for the next one.
  assign susp_ask = (|abort_susp) && !susp_asked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      susp_asked_q <= 1'b0;
    end else begin
      susp_asked_q <= (susp_ask || susp_asked_q) && tx_susp_i && tx_active_i && !tx_abort_i;
    end
  end

  // Abort requests, shootdown first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_req_q    <= 1'b0;
      abort_reason_q <= ABR_NONE;
    end else begin
      abort_req_q <= (|abort_shoot) || (|abort_cap) || (|abort_fault) || susp_ask;
      if (|abort_shoot) begin
        abort_reason_q <= ABR_SHOOTDOWN;
      end else if (|abort_cap) begin
        abort_reason_q <= ABR_TLB_CAP;
      end else if (|abort_fault) begin
        abort_reason_q <= ABR_FAULT;
      end else if (susp_ask) begin
        abort_reason_q <= ABR_SUSPEND;
      end else begin
        abort_reason_q <= ABR_NONE;
      end
    end
  end

  assign tx_abort_req_o = abort_req_q;
  assign tx_abort_reason_o = abort_reason_q;

endmodule
