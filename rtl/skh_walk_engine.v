// Page walker
// A walker runs one walk at a time, stage 1 by satp or vsatp and, under V=1,
// a G-stage walk by hgatp for every stage-1 table address and for the final
// guest physical address. Each table address passes through the XLATE state,
// which starts a G-stage walk or reads the PTE directly, so nested and
// single-stage walks share one sequence. A walk given up early leaves its read
// outstanding, and the generation bit in the read id lets the response go by.
module skh_walk_engine #(
    parameter CORES = 8
) (
    input wire clk,
    input wire rst_n,

    // Allocation and load
    input wire alloc_i,
    input wire [3:0] alloc_mq_i,
    input wire [37:0] ld_vpn_i,
    input wire [200:0] ld_ctx_i,
    input wire ld_tx_i,
    input wire [2:0] ld_core_i,

    // State toward the pool
    output wire busy_o,
    output wire cancel_ok_o,
    output wire [3:0] mq_o,
    output wire requeue_o,

    // PTE reads
    output wire req_valid_o,
    input wire req_grant_i,
    output wire [47:0] req_addr_o,
    output wire [2:0] req_core_o,
    output wire req_gen_o,
    input wire rsp_valid_i,
    input wire rsp_gen_i,
    input wire [255:0] rsp_data_i,
    input wire rsp_beat_i,
    input wire rsp_err_i,

    // Result
    output wire done_valid_o,
    input wire present_i,
    input wire done_i,
    output wire [121:0] done_entry_o,
    output wire [1:0] done_fault_o,
    output wire [49:0] done_gpa_o,
    output wire done_gpa_imp_o,
    output wire done_fill_o,
    output wire done_aborted_o,

    // Shootdown and transaction abort
    input wire inv_valid_i,
    input wire [97:0] inv_cmd_i,
    input wire [CORES-1:0] tx_abort_i,
    input wire [CORES-1:0] ld_abort_i
);

  `include "skh_defs.vh"

  // Walk states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_LOAD = 3'd1;
  localparam [ST_W-1:0] ST_START = 3'd2;
  localparam [ST_W-1:0] ST_XLATE = 3'd3;
  localparam [ST_W-1:0] ST_ISSUE = 3'd4;
  localparam [ST_W-1:0] ST_WAIT = 3'd5;
  localparam [ST_W-1:0] ST_CHECK = 3'd6;
  localparam [ST_W-1:0] ST_DONE = 3'd7;

  // Address widths inside the walk
  localparam TADDR_W = PTE_PPN_W + 12;
  localparam LVL_W = 2;
  localparam IDX_W = 9;
  localparam ROOT_IDX_W = 11;
  localparam PHASE_S1 = 1'b0;
  localparam PHASE_G = 1'b1;

  // Current walk
  reg  [     ST_W-1:0] state_q;
  reg  [     MQ_W-1:0] mq_q;
  reg                  gen_q;
  reg  [          1:0] pend_q;
  reg  [          1:0] got0_q;
  reg  [          1:0] got1_q;
  reg                  tx_q;
  reg  [   CORE_W-1:0] core_q;
  reg                  dead_q;
  reg                  stale_q;

  // Captured context
  reg  [    VPN_W-1:0] vpn_q;
  reg                  virt_q;
  reg                  s1_on_q;
  reg                  s1_sv48_q;
  reg  [PTE_PPN_W-1:0] s1_root_q;
  reg  [   ASID_W-1:0] asid_q;
  reg                  g_on_q;
  reg                  g_sv48_q;
  reg  [PTE_PPN_W-1:2] g_root_q;
  reg  [   VMID_W-1:0] vmid_q;

  // Walk progress
  reg                  phase_q;
  reg                  final_q;
  reg  [    LVL_W-1:0] s1_level_q;
  reg  [    LVL_W-1:0] g_level_q;
  reg  [  TADDR_W-1:0] gpa_q;
  reg  [     PA_W-1:0] addr_q;
  reg  [         63:0] pte_q;
  reg                  err_q;
  reg                  s1_global_q;

  // Result
  reg  [          5:0] s1_leaf_q;
  reg  [          4:0] g_leaf_q;
  reg  [    PPN_W-1:0] hpa_q;
  reg  [    FLT_W-1:0] fault_q;

  // Set for a fault of an implicit PTE access. The L1 checks the stage-1 leaf
  // before it reports any other guest-page or access fault.
  reg                  gpa_imp_q;

  wire                 busy = (state_q != ST_IDLE);

  // Superpage helpers, on the low 27 PPN bits that a superpage can cover
  function [26:0] splice;
    input [26:0] ppn;
    input [26:0] low;
    input [LVL_W-1:0] level;
    begin
      case (level)
        2'd0: splice = ppn;
        2'd1: splice = {ppn[26:9], low[8:0]};
        2'd2: splice = {ppn[26:18], low[17:0]};
        default: splice = low;
      endcase
    end
  endfunction

  function misaligned;
    input [26:0] ppn;
    input [LVL_W-1:0] level;
    begin
      case (level)
        2'd0: misaligned = 1'b0;
        2'd1: misaligned = |ppn[8:0];
        2'd2: misaligned = |ppn[17:0];
        default: misaligned = |ppn;
      endcase
    end
  endfunction

  function [PGSZ_W-1:0] level_size;
    input [LVL_W-1:0] level;
    begin
      case (level)
        2'd0: level_size = PGSZ_4K;
        2'd1: level_size = PGSZ_2M;
        default: level_size = PGSZ_1G;
      endcase
    end
  endfunction

  function [IDX_W-1:0] table_index;
    input [35:0] vpn;
    input [LVL_W-1:0] level;
    begin
      case (level)
        2'd0: table_index = vpn[8:0];
        2'd1: table_index = vpn[17:9];
        2'd2: table_index = vpn[26:18];
        default: table_index = vpn[35:27];
      endcase
    end
  endfunction

  // Context fields
  wire ld_virt = ld_ctx_i[CTX_VIRT];
  wire [ATP_MODE_W-1:0] ld_s1mode = ld_virt ?
      ld_ctx_i[CTX_VSATP_LSB+ATP_MODE_LSB+:ATP_MODE_W] :
      ld_ctx_i[CTX_SATP_LSB+ATP_MODE_LSB+:ATP_MODE_W];
  wire [ASID_W-1:0] ld_asid = ld_virt ?
      ld_ctx_i[CTX_VSATP_LSB+ATP_ASID_LSB+:ASID_W] :
      ld_ctx_i[CTX_SATP_LSB+ATP_ASID_LSB+:ASID_W];
  wire [PTE_PPN_W-1:0] ld_s1root = ld_virt ?
      ld_ctx_i[CTX_VSATP_LSB+ATP_PPN_LSB+:ATP_PPN_W] :
      ld_ctx_i[CTX_SATP_LSB+ATP_PPN_LSB+:ATP_PPN_W];
  wire [ATP_MODE_W-1:0] ld_gmode = ld_ctx_i[CTX_HGATP_LSB+ATP_MODE_LSB+:ATP_MODE_W];
  wire [VMID_W-1:0] ld_vmid = ld_ctx_i[CTX_HGATP_LSB+ATP_VMID_LSB+:VMID_W];
  wire [PTE_PPN_W-1:2] ld_groot = ld_ctx_i[CTX_HGATP_LSB+ATP_PPN_LSB+2+:ATP_PPN_W-2];
  wire ld_s1_on = (ld_s1mode == ATP_SV39) || (ld_s1mode == ATP_SV48);
  wire ld_g_on = ld_virt && ((ld_gmode == ATP_SV39) || (ld_gmode == ATP_SV48));

  // PTE fields
  wire pte_v = pte_q[PTE_V];
  wire pte_r = pte_q[PTE_R];
  wire pte_w = pte_q[PTE_W];
  wire pte_x = pte_q[PTE_X];
  wire pte_u = pte_q[PTE_U];
  wire pte_g = pte_q[PTE_G];
  wire pte_a = pte_q[PTE_A];
  wire pte_d = pte_q[PTE_D];
  wire [PTE_PPN_W-1:0] pte_ppn = pte_q[PTE_PPN_LSB+:PTE_PPN_W];
  wire pte_leaf = pte_r || pte_x;

  // Reserved bits, PBMT without Svpbmt and N without Svnapot all fault
  wire pte_bad = !pte_v || (!pte_r && pte_w) || (|pte_q[63:PTE_RSVD_LSB]);
  wire pte_ppn_wide = |pte_ppn[PTE_PPN_W-1:PPN_W];

  // Stage-1 step
  wire [LVL_W-1:0] s1_top = s1_sv48_q ? 2'd3 : 2'd2;
  wire [LVL_W-1:0] s1_next_level = s1_level_q - 2'd1;
  wire s1_misaligned = misaligned(pte_ppn[26:0], s1_level_q);
  wire s1_bad_table = (s1_level_q == 2'd0) || pte_a || pte_d || pte_u;
  // 512 GiB leaves are not supported and fault in either stage
  wire s1_top_leaf = (s1_level_q == 2'd3);
  wire s1_fault = pte_bad || (pte_leaf ? (s1_misaligned || s1_top_leaf) : s1_bad_table);
  wire [TADDR_W-1:0] s1_next_table = {pte_ppn, table_index(vpn_q[35:0], s1_next_level), 3'b000};
  wire [PTE_PPN_W-1:0] s1_final_gppn = {
    pte_ppn[PTE_PPN_W-1:27], splice(pte_ppn[26:0], vpn_q[26:0], s1_level_q)
  };

  // G-stage step
  wire [LVL_W-1:0] g_top = g_sv48_q ? 2'd3 : 2'd2;
  wire [LVL_W-1:0] g_next_level = g_level_q - 2'd1;
  wire [35:0] gpa_vpn = gpa_q[47:12];
  wire gpa_wide = g_sv48_q ? (|gpa_q[TADDR_W-1:GPA_W]) : (|gpa_q[TADDR_W-1:GPA_W-9]);
  wire [ROOT_IDX_W-1:0] g_root_index = g_sv48_q ? gpa_q[49:39] : gpa_q[40:30];
  wire [PA_W-1:0] g_root_addr = {g_root_q[PPN_W-1:2], g_root_index, 3'b000};
  wire g_root_wide = |g_root_q[PTE_PPN_W-1:PPN_W];
  wire g_misaligned = misaligned(pte_ppn[26:0], g_level_q);
  wire g_bad_table = (g_level_q == 2'd0) || pte_a || pte_d || pte_u;
  wire g_top_leaf = (g_level_q == 2'd3);
  wire g_fault = pte_bad || (pte_leaf ? (!pte_u || g_misaligned || g_top_leaf) : g_bad_table);
  wire [PPN_W-1:0] g_hpa = {pte_ppn[PPN_W-1:27], splice(pte_ppn[26:0], gpa_q[38:12], g_level_q)};
  wire [PA_W-1:0] g_next_table = {pte_ppn[PPN_W-1:0], table_index(gpa_vpn, g_next_level), 3'b000};

  // Implicit reads of stage-1 tables need R and A in the G-stage leaf
  wire g_implicit_denied = !pte_r || !pte_a;

  // Response capture
  wire rsp_live = rsp_valid_i && (rsp_gen_i == gen_q) && (state_q == ST_WAIT);
  wire rsp_last = rsp_valid_i && (rsp_gen_i ? (rsp_beat_i ? got0_q[1] : got1_q[1]) :
                                              (rsp_beat_i ? got0_q[0] : got1_q[0]));
  wire [63:0] rsp_word = rsp_data_i[addr_q[4:3]*64+:64];

  // Shootdown match
  wire [SDT_W-1:0] inv_type = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  wire inv_virt = inv_cmd_i[SDC_VIRT];
  wire [VMID_W-1:0] inv_vmid = inv_cmd_i[SDC_VMID_LSB+:VMID_W];
  wire [ASID_W-1:0] inv_asid = inv_cmd_i[SDC_ASID_LSB+:ASID_W];
  wire [19:0] inv_region = inv_cmd_i[SDC_ADDR_LSB+30+:20];
  wire inv_context = (inv_virt == virt_q) && (!virt_q || (inv_vmid == vmid_q));
  wire inv_same_asid = (inv_asid == asid_q);
  wire inv_same_region = (inv_region == vpn_q[VPN_W-1:18]);
  reg inv_match;

  always @(*) begin
    case (inv_type)
      SDT_ADDR_ASID: inv_match = inv_context && inv_same_asid && inv_same_region;
      SDT_ADDR: inv_match = inv_context && inv_same_region;
      SDT_ASID: inv_match = inv_context && inv_same_asid;
      SDT_VMID: inv_match = inv_context;
      SDT_GPA: inv_match = virt_q && (inv_vmid == vmid_q);
      SDT_GLOBAL: inv_match = 1'b1;
      default: inv_match = 1'b0;
    endcase
  end

  // A walk being loaded has read nothing yet, so it cannot go stale
  wire inv_hit = inv_valid_i && inv_match && busy && (state_q != ST_LOAD);

  // Transaction aborts of the walk's core
  integer c;
  reg core_abort;
  reg ld_core_abort;

  always @(*) begin
    core_abort = 1'b0;
    ld_core_abort = 1'b0;
    for (c = 0; c < CORES; c = c + 1) begin
      if (core_q == c[CORE_W-1:0]) begin
        core_abort = tx_abort_i[c];
      end
      if (ld_core_i == c[CORE_W-1:0]) begin
        ld_core_abort = ld_abort_i[c];
      end
    end
  end

  wire abort_hit = busy && (state_q != ST_LOAD) && tx_q && core_abort;
  wire ld_abort = ld_tx_i && ld_core_abort;

  // Stale or dead walks leave at once, except the result on the done port
  wire dies = abort_hit && !dead_q;
  wire requeue = inv_hit && !present_i && !dead_q && !dies;

  // Walk sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      mq_q <= {MQ_W{1'b0}};
      gen_q <= 1'b0;
      tx_q <= 1'b0;
      core_q <= {CORE_W{1'b0}};
      dead_q <= 1'b0;
      stale_q <= 1'b0;
      vpn_q <= {VPN_W{1'b0}};
      virt_q <= 1'b0;
      s1_on_q <= 1'b0;
      s1_sv48_q <= 1'b0;
      s1_root_q <= {PTE_PPN_W{1'b0}};
      asid_q <= {ASID_W{1'b0}};
      g_on_q <= 1'b0;
      g_sv48_q <= 1'b0;
      g_root_q <= {(PTE_PPN_W - 2) {1'b0}};
      vmid_q <= {VMID_W{1'b0}};
      phase_q <= PHASE_S1;
      final_q <= 1'b0;
      s1_level_q <= {LVL_W{1'b0}};
      g_level_q <= {LVL_W{1'b0}};
      gpa_q <= {TADDR_W{1'b0}};
      addr_q <= {PA_W{1'b0}};
      s1_global_q <= 1'b0;
      s1_leaf_q <= 6'd0;
      g_leaf_q <= 5'd0;
      hpa_q <= {PPN_W{1'b0}};
      fault_q <= FLT_NONE;
      gpa_imp_q <= 1'b0;
    end else if (alloc_i) begin
      state_q <= ST_LOAD;
      mq_q <= alloc_mq_i;
      gen_q <= !gen_q;
      dead_q <= 1'b0;
      stale_q <= 1'b0;
    end else if (done_i || requeue) begin
      state_q <= ST_IDLE;
    end else if (dies) begin
      dead_q  <= 1'b1;
      state_q <= ST_DONE;
    end else begin
      if (present_i && inv_hit) begin
        stale_q <= 1'b1;
      end
      case (state_q)
        ST_LOAD: begin
          vpn_q <= ld_vpn_i;
          virt_q <= ld_virt;
          tx_q <= ld_tx_i;
          core_q <= ld_core_i;
          dead_q <= ld_abort;
          s1_on_q <= ld_s1_on;
          s1_sv48_q <= (ld_s1mode == ATP_SV48);
          s1_root_q <= ld_s1root;
          asid_q <= ld_s1_on ? ld_asid : {ASID_W{1'b0}};
          g_on_q <= ld_g_on;
          g_sv48_q <= (ld_gmode == ATP_SV48);
          g_root_q <= ld_groot;
          vmid_q <= ld_virt ? ld_vmid : {VMID_W{1'b0}};
          fault_q <= FLT_NONE;
          gpa_imp_q <= 1'b0;
          s1_global_q <= 1'b0;
          s1_leaf_q <= 6'b111111;
          g_leaf_q <= 5'b11111;
          s1_level_q <= {LVL_W{1'b0}};
          g_level_q <= {LVL_W{1'b0}};
          state_q <= ld_abort ? ST_DONE : ST_START;
        end

        ST_START: begin
          if (s1_on_q) begin
            s1_level_q <= s1_top;
            gpa_q <= {s1_root_q, table_index(vpn_q[35:0], s1_top), 3'b000};
            final_q <= 1'b0;
            state_q <= ST_XLATE;
          end else if (virt_q) begin
            s1_global_q <= 1'b1;
            gpa_q <= {{(TADDR_W - 12 - VPN_W) {1'b0}}, vpn_q, 12'h000};
            final_q <= 1'b1;
            state_q <= ST_XLATE;
          end else begin
            fault_q <= FLT_PAGE;
            state_q <= ST_DONE;
          end
        end

        // Table or final address, through the G stage or direct
        ST_XLATE: begin
          if (g_on_q) begin
            if (gpa_wide) begin
              fault_q   <= FLT_GUEST_PAGE;
              gpa_imp_q <= !final_q;
              state_q   <= ST_DONE;
            end else if (g_root_wide) begin
              fault_q   <= FLT_ACCESS;
              gpa_imp_q <= 1'b1;
              state_q   <= ST_DONE;
            end else begin
              g_level_q <= g_top;
              addr_q <= g_root_addr;
              phase_q <= PHASE_G;
              state_q <= ST_ISSUE;
            end
          end else if (|gpa_q[TADDR_W-1:PA_W]) begin
            fault_q   <= FLT_ACCESS;
            gpa_imp_q <= !final_q;
            state_q   <= ST_DONE;
          end else if (final_q) begin
            hpa_q   <= gpa_q[PA_W-1:12];
            state_q <= ST_DONE;
          end else begin
            addr_q  <= gpa_q[PA_W-1:0];
            phase_q <= PHASE_S1;
            state_q <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          if (req_grant_i) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (rsp_live && rsp_last) begin
            state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          if (err_q) begin
            fault_q   <= FLT_ACCESS;
            gpa_imp_q <= 1'b1;
            state_q   <= ST_DONE;
          end else if (phase_q == PHASE_S1) begin
            if (s1_fault) begin
              fault_q <= FLT_PAGE;
              state_q <= ST_DONE;
            end else if (!pte_leaf) begin
              s1_global_q <= s1_global_q || pte_g;
              s1_level_q <= s1_next_level;
              gpa_q <= s1_next_table;
              state_q <= ST_XLATE;
            end else begin
              s1_global_q <= s1_global_q || pte_g;
              s1_leaf_q <= {pte_d, pte_a, pte_u, pte_x, pte_w, pte_r};
              gpa_q <= {s1_final_gppn, 12'h000};
              final_q <= 1'b1;
              state_q <= ST_XLATE;
            end
          end else begin
            if (g_fault) begin
              fault_q   <= FLT_GUEST_PAGE;
              gpa_imp_q <= !final_q;
              state_q   <= ST_DONE;
            end else if (pte_leaf && !final_q && g_implicit_denied) begin
              fault_q   <= FLT_GUEST_PAGE;
              gpa_imp_q <= 1'b1;
              state_q   <= ST_DONE;
            end else if (pte_ppn_wide) begin
              fault_q   <= FLT_ACCESS;
              gpa_imp_q <= !(pte_leaf && final_q);
              state_q   <= ST_DONE;
            end else if (!pte_leaf) begin
              g_level_q <= g_next_level;
              addr_q <= g_next_table;
              state_q <= ST_ISSUE;
            end else if (final_q) begin
              g_leaf_q <= {pte_d, pte_a, pte_x, pte_w, pte_r};
              hpa_q <= g_hpa;
              state_q <= ST_DONE;
            end else begin
              addr_q  <= {g_hpa, gpa_q[11:0]};
              phase_q <= PHASE_S1;
              state_q <= ST_ISSUE;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Read bookkeeping per generation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 2'b00;
      got0_q <= 2'b00;
      got1_q <= 2'b00;
      pte_q  <= 64'd0;
      err_q  <= 1'b0;
    end else begin
      if (req_grant_i) begin
        pend_q[gen_q] <= 1'b1;
      end
      if (rsp_valid_i) begin
        if (rsp_last) begin
          pend_q[rsp_gen_i] <= 1'b0;
          got0_q[rsp_gen_i] <= 1'b0;
          got1_q[rsp_gen_i] <= 1'b0;
        end else if (rsp_beat_i) begin
          got1_q[rsp_gen_i] <= 1'b1;
        end else begin
          got0_q[rsp_gen_i] <= 1'b1;
        end
      end
      if (rsp_live && (rsp_beat_i == addr_q[5])) begin
        pte_q <= rsp_word;
      end
      if (req_grant_i) begin
        err_q <= 1'b0;
      end else if (rsp_live && rsp_err_i) begin
        err_q <= 1'b1;
      end
    end
  end

  // Combined entry
  wire [PGSZ_W-1:0] s1_size = s1_on_q ? level_size(s1_level_q) : PGSZ_1G;
  // After a final-address fault the entry takes the stage-1 page size alone
  wire [PGSZ_W-1:0] g_size = (g_on_q && (fault_q == FLT_NONE)) ? level_size(g_level_q) : PGSZ_1G;
  wire [PGSZ_W-1:0] size = (s1_size < g_size) ? s1_size : g_size;
  wire [17:0] low_mask = (size == PGSZ_4K) ? 18'h00000 : (size == PGSZ_2M) ? 18'h001ff : 18'h3ffff;
  wire [VPN_W-1:0] entry_vpn = vpn_q & ~{{(VPN_W - 18) {1'b0}}, low_mask};
  wire [PPN_W-1:0] entry_ppn = hpa_q & ~{{(PPN_W - 18) {1'b0}}, low_mask};
  wire [GPPN_W-1:0] entry_gppn = gpa_q[GPA_W-1:12] & ~{{(GPPN_W - 18) {1'b0}}, low_mask};
  wire entry_global = s1_global_q || !s1_on_q;
  reg [L1E_W-1:0] entry;

  always @(*) begin
    entry = {L1E_W{1'b0}};
    entry[L1E_VPN_LSB+:VPN_W] = entry_vpn;
    entry[L1E_PPN_LSB+:PPN_W] = entry_ppn;
    entry[L1E_VIRT] = virt_q;
    entry[L1E_VMID_LSB+:VMID_W] = vmid_q;
    entry[L1E_ASID_LSB+:ASID_W] = entry_global ? {ASID_W{1'b0}} : asid_q;
    entry[L1E_GLOBAL] = entry_global;
    entry[L1E_SIZE_LSB+:PGSZ_W] = size;
    entry[L1E_S1SIZE_LSB+:PGSZ_W] = s1_on_q ? s1_size : PGSZ_4K;
    entry[L1E_S1EN] = s1_on_q;
    entry[L1E_S1R] = s1_leaf_q[0];
    entry[L1E_S1W] = s1_leaf_q[1];
    entry[L1E_S1X] = s1_leaf_q[2];
    entry[L1E_S1U] = s1_leaf_q[3];
    entry[L1E_S1A] = s1_leaf_q[4];
    entry[L1E_S1D] = s1_leaf_q[5];
    entry[L1E_GR] = g_leaf_q[0];
    entry[L1E_GW] = g_leaf_q[1];
    entry[L1E_GX] = g_leaf_q[2];
    entry[L1E_GA] = g_leaf_q[3];
    entry[L1E_GD] = g_leaf_q[4];
  end

  // Outputs
  wire aborted = dead_q || abort_hit;

  assign busy_o = busy;
  assign cancel_ok_o = busy && (state_q != ST_LOAD) && (state_q != ST_DONE);
  assign mq_o = mq_q;
  assign requeue_o = requeue;
  assign req_valid_o = (state_q == ST_ISSUE) && !pend_q[gen_q];
  assign req_addr_o = addr_q;
  assign req_core_o = core_q;
  assign req_gen_o = gen_q;
  assign done_valid_o = (state_q == ST_DONE);
  assign done_entry_o = entry;
  assign done_fault_o = fault_q;
  assign done_gpa_o = (fault_q == FLT_NONE) ? {entry_gppn, 12'h000} : gpa_q[GPA_W-1:0];
  assign done_gpa_imp_o = gpa_imp_q;
  assign done_fill_o = (fault_q == FLT_NONE) && !aborted && !stale_q && !inv_hit;
  assign done_aborted_o = aborted;

endmodule
