// Page walker
// A walker runs one walk at a time, stage 1 by satp or vsatp and, under V=1,
// a G-stage walk by hgatp for every stage-1 table address and for the final
// guest physical address. It starts from the deepest stage-1 walk-cache hit
// and starts each G-stage walk from the deepest G-stage walk-cache hit. Every PTE it reads
// is kept, so a walk made stale re-reads them all with its next read, once
// its reads in flight are back, and restarts only when one changed or when it
// used a walk-cache entry of a kind that the command covers. A leaf whose A,
// or D for a store, must be set goes out on the A/D port first, and the walk
// holds its walker until the answer. An update that cannot be made faults
// only the access kinds that need it, which then leave the walk, and the walk
// goes on for the others. A read response takes two cycles here: the first
// finds its slot and word, the second compares and updates the walk.
module skh_walk_engine (
    clk,
    rst_n,
    alloc_i,
    alloc_mq_i,
    alloc_core_i,
    alloc_part_i,
    ld_vpn_i,
    ld_ctx_i,
    ld_tx_i,
    ld_core_i,
    ld_accmask_i,
    busy_o,
    cancel_ok_o,
    mq_o,
    core_o,
    tx_o,
    dead_o,
    stale_o,
    over_i,
    requeue_o,
    req_valid_o,
    req_ready_i,
    req_addr_o,
    req_core_o,
    req_slot_o,
    rsp_valid_i,
    rsp_slot_i,
    rsp_data_i,
    rsp_beat_i,
    rsp_err_i,
    lk_valid_o,
    lk_gstage_o,
    lk_virt_o,
    lk_vmid_o,
    lk_asid_o,
    lk_sv48_o,
    lk_key_o,
    lk_grant_i,
    s1_rsp_valid_i,
    s1_rsp_hit_i,
    s1_rsp_level_i,
    s1_rsp_ppn_i,
    s1_rsp_global_i,
    g_rsp_valid_i,
    g_rsp_hit_i,
    g_rsp_level_i,
    g_rsp_leaf_i,
    g_rsp_ppn_i,
    g_rsp_perm_i,
    fl_valid_o,
    fl_gstage_o,
    fl_sv48_o,
    fl_key_o,
    fl_level_o,
    fl_leaf_o,
    fl_ppn_o,
    fl_global_o,
    fl_perm_o,
    fl_part_o,
    fl_grant_i,
    ad_valid_o,
    ad_grant_i,
    ad_log_o,
    ad_addr_o,
    ad_old_o,
    ad_new_o,
    ad_rsp_valid_i,
    ad_rsp_status_i,
    ad_drop_o,
    done_valid_o,
    present_i,
    done_i,
    done_entry_o,
    done_fault_o,
    done_gpa_o,
    done_gpa_imp_o,
    done_ad_fault_o,
    done_ad_gpa_o,
    done_fill_o,
    done_deferred_o,
    done_aborted_o,
    inv_valid_i,
    inv_cmd_i,
    inv_next_cmd_i,
    tx_abort_i,
    ld_abort_i
);

  parameter CORES = 8;

  `include "skh_defs.vh"

  // Reads of one walk, slots for reads in flight
  localparam TRAIL = 24;
  localparam POS_W = 5;
  localparam SLOTS = 32;
  localparam SLOT_W = 5;
  localparam OUT_W = 6;
  localparam LVL_W = 2;
  localparam PERM_W = 5;
  localparam ACCMASK_W = ACC_FETCH + 1;

  `include "skh_level_mask.vh"

  // Bits of a G-stage leaf's permission field
  localparam PERM_READ = 0;
  localparam PERM_WRITE = 1;
  localparam PERM_EXEC = 2;
  localparam PERM_ACC = 3;
  localparam PERM_DIRTY = 4;

  input wire clk;
  input wire rst_n;

  // Allocation and load
  input wire alloc_i;
  input wire [MQ_W-1:0] alloc_mq_i;
  input wire [CORE_W-1:0] alloc_core_i;
  input wire [PART_W-1:0] alloc_part_i;
  input wire [VPN_W-1:0] ld_vpn_i;
  input wire [CTX_W-1:0] ld_ctx_i;
  input wire ld_tx_i;
  input wire [CORE_W-1:0] ld_core_i;
  input wire [ACCMASK_W-1:0] ld_accmask_i;

  // State toward the pool
  output wire busy_o;
  output wire cancel_ok_o;
  output wire [MQ_W-1:0] mq_o;
  output wire [CORE_W-1:0] core_o;
  output wire tx_o;
  output wire dead_o;
  output wire stale_o;
  input wire over_i;
  output wire requeue_o;

  // PTE reads
  output wire req_valid_o;
  input wire req_ready_i;
  output wire [PA_W-1:0] req_addr_o;
  output wire [CORE_W-1:0] req_core_o;
  output wire [SLOT_W-1:0] req_slot_o;
  input wire rsp_valid_i;
  input wire [SLOT_W-1:0] rsp_slot_i;
  input wire [BEAT_W-1:0] rsp_data_i;
  input wire rsp_beat_i;
  input wire rsp_err_i;

  // Walk-cache lookups
  output wire lk_valid_o;
  output wire lk_gstage_o;
  output wire lk_virt_o;
  output wire [VMID_W-1:0] lk_vmid_o;
  output wire [ASID_W-1:0] lk_asid_o;
  output wire lk_sv48_o;
  output wire [VPN_W-1:0] lk_key_o;
  input wire lk_grant_i;
  input wire s1_rsp_valid_i;
  input wire s1_rsp_hit_i;
  input wire [LVL_W-1:0] s1_rsp_level_i;
  input wire [GPPN_W-1:0] s1_rsp_ppn_i;
  input wire s1_rsp_global_i;
  input wire g_rsp_valid_i;
  input wire g_rsp_hit_i;
  input wire [LVL_W-1:0] g_rsp_level_i;
  input wire g_rsp_leaf_i;
  input wire [PPN_W-1:0] g_rsp_ppn_i;
  input wire [PERM_W-1:0] g_rsp_perm_i;

  // Walk-cache fills
  output wire fl_valid_o;
  output wire fl_gstage_o;
  output wire fl_sv48_o;
  output wire [VPN_W-1:0] fl_key_o;
  output wire [LVL_W-1:0] fl_level_o;
  output wire fl_leaf_o;
  output wire [GPPN_W-1:0] fl_ppn_o;
  output wire fl_global_o;
  output wire [PERM_W-1:0] fl_perm_o;
  output wire [PART_W-1:0] fl_part_o;
  input wire fl_grant_i;

  // A/D updates
  output wire ad_valid_o;
  input wire ad_grant_i;
  output wire ad_log_o;
  output wire [PA_W-1:0] ad_addr_o;
  output wire [PTE_VALUE_W-1:0] ad_old_o;
  output wire [PTE_VALUE_W-1:0] ad_new_o;
  input wire ad_rsp_valid_i;
  input wire [ADS_W-1:0] ad_rsp_status_i;
  output wire ad_drop_o;

  // Result
  output wire done_valid_o;
  input wire present_i;
  input wire done_i;
  output wire [L1E_W-1:0] done_entry_o;
  output wire [FLT_W-1:0] done_fault_o;
  output wire [GPA_W-1:0] done_gpa_o;
  output wire done_gpa_imp_o;
  output wire [ADF_W-1:0] done_ad_fault_o;
  output wire [GPA_W-1:0] done_ad_gpa_o;
  output wire done_fill_o;
  output wire done_deferred_o;
  output wire done_aborted_o;

  // Shootdown and transaction abort
  input wire inv_valid_i;
  // verilator lint_off UNUSEDSIGNAL
  // The command's type is read here, and the context fields of the next one
  input wire [SDC_W-1:0] inv_cmd_i;
  input wire [SDC_W-1:0] inv_next_cmd_i;
  // verilator lint_on UNUSEDSIGNAL
  input wire [CORES-1:0] tx_abort_i;
  input wire [CORES-1:0] ld_abort_i;

  // Walk states
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_LOAD = 4'd1;
  localparam [ST_W-1:0] ST_START = 4'd2;
  localparam [ST_W-1:0] ST_S1LOOK = 4'd3;
  localparam [ST_W-1:0] ST_XLATE = 4'd4;
  localparam [ST_W-1:0] ST_GLOOK = 4'd5;
  localparam [ST_W-1:0] ST_ISSUE = 4'd6;
  localparam [ST_W-1:0] ST_WAIT = 4'd7;
  localparam [ST_W-1:0] ST_CHECK = 4'd8;
  localparam [ST_W-1:0] ST_DONE = 4'd9;
  localparam [ST_W-1:0] ST_UPDATE = 4'd10;

  // Address widths inside the walk
  localparam TADDR_W = PTE_PPN_W + 12;
  localparam IDX_W = 9;
  localparam ROOT_IDX_W = 11;
  localparam PHASE_S1 = 1'b0;
  localparam PHASE_G = 1'b1;

  integer                   c;
  integer                   s;

  // Current walk
  reg     [       ST_W-1:0] state_q;
  reg     [       MQ_W-1:0] mq_q;
  reg                       tx_q;
  reg     [     CORE_W-1:0] core_q;
  reg     [     PART_W-1:0] part_q;
  reg                       dead_q;
  reg                       stale_q;
  reg                       g_stale_q;

  // Captured context
  reg     [      VPN_W-1:0] vpn_q;
  reg                       virt_q;
  reg                       s1_on_q;
  reg                       s1_sv48_q;
  reg     [  PTE_PPN_W-1:0] s1_root_q;
  reg     [     ASID_W-1:0] asid_q;
  reg                       g_on_q;
  reg                       g_sv48_q;
  reg     [  PTE_PPN_W-1:2] g_root_q;
  reg     [     VMID_W-1:0] vmid_q;
  reg     [  ACCMASK_W-1:0] accmask_q;
  reg     [     PRIV_W-1:0] priv_q;
  reg                       sum_q;
  reg                       mxr_q;
  reg                       vsum_q;
  reg                       vmxr_q;
  reg                       adue_q;
  reg                       hadue_q;

  // Walk progress
  reg                       phase_q;
  reg                       final_q;
  reg     [      LVL_W-1:0] s1_level_q;
  reg     [      LVL_W-1:0] g_level_q;
  reg     [    TADDR_W-1:0] gpa_q;
  reg     [       PA_W-1:0] addr_q;
  reg     [PTE_VALUE_W-1:0] pte_q;
  reg                       err_q;
  reg                       s1_global_q;

  // Walk-cache use
  reg                       lk_sent_q;
  reg                       redo_q;
  reg                       used_s1_q;
  reg                       used_g_q;

  // Read batches: count_q reads are kept, and a batch re-reads them from
  // position 0 when the walk is stale, else issues only the next read.
  // PTE addresses are 8-byte aligned, so the trail keeps bits 47:3 alone.
  reg     [      POS_W-1:0] count_q;
  reg     [      POS_W-1:0] issue_pos_q;
  reg                       batch_open_q;
  reg                       batch_dirty_q;
  reg                       leaf_suspect_q;
  reg                       verify_only_q;
  reg                       s1_issued_q;
  reg     [      OUT_W-1:0] out_q;
  reg                       differ_q;
  reg     [       PA_W-1:3] trail_addr_q                [0:TRAIL-1];
  reg     [PTE_VALUE_W-1:0] trail_pte_q                 [0:TRAIL-1];

  // Read slots
  reg     [      SLOTS-1:0] slot_pend_q;
  reg     [      SLOTS-1:0] slot_live_q;
  reg     [      SLOTS-1:0] slot_got0_q;
  reg     [      SLOTS-1:0] slot_got1_q;
  reg     [      SLOTS-1:0] slot_err_q;
  reg     [      POS_W-1:0] slot_pos_q                  [0:SLOTS-1];
  reg     [            2:0] slot_word_q                 [0:SLOTS-1];

  // Response on its way to the compare
  reg                       chk_valid_q;
  reg                       chk_last_q;
  reg                       chk_err_q;
  reg                       chk_beat_q;
  reg     [      POS_W-1:0] chk_pos_q;
  reg     [PTE_VALUE_W-1:0] chk_word_q;

  // Result
  reg     [            5:0] s1_leaf_q;
  reg     [     PERM_W-1:0] g_leaf_q;
  reg     [      PPN_W-1:0] hpa_q;
  reg     [      FLT_W-1:0] fault_q;

  // Set for a fault of an implicit read of a stage-1 PTE, which ends the walk
  // for every requester. Any other guest-page or access fault comes after the
  // stage-1 leaf check, which the L1 makes.
  reg                       gpa_imp_q;

  // Kinds that left the walk with a fault of their A/D update, and that
  // fault in each kind's slot
  reg     [  ACCMASK_W-1:0] drop_q;
  reg     [      ADF_W-1:0] ad_fault_q;
  reg     [      GPA_W-1:0] ad_gpa_q;
  reg                       leaf_failed_q;

  // Pending walk-cache fill
  reg                       fl_valid_q;
  reg                       fl_gstage_q;
  reg                       fl_sv48_q;
  reg     [      VPN_W-1:0] fl_key_q;
  reg     [      LVL_W-1:0] fl_level_q;
  reg                       fl_leaf_q;
  reg     [     GPPN_W-1:0] fl_ppn_q;
  reg                       fl_global_q;
  reg     [     PERM_W-1:0] fl_perm_q;
  reg                       fl_fresh_q;

  // Result shown on the done port
  reg                       offered_q;

  // A/D update in flight. imp_* is the G-stage leaf that translated the
  // address of the stage-1 PTE under check, with its place in the trail.
  reg                       ad_sent_q;
  reg                       ad_cur_q;
  reg                       ad_log_q;
  reg     [       PA_W-1:0] ad_addr_q;
  reg     [PTE_VALUE_W-1:0] ad_old_q;
  reg     [PTE_VALUE_W-1:0] ad_new_q;
  reg     [      POS_W-1:0] ad_pos_q;
  reg                       logged_q;
  reg     [     PERM_W-1:0] imp_perm_q;
  reg     [      POS_W-1:0] imp_pos_q;

  // Trail reads. No walk passes the trail's end, but the positions have room
  // for 32, so a position past the end reads entry 0 and no read gives x.
  wire    [      POS_W-1:0] imp_at = (imp_pos_q < TRAIL) ? imp_pos_q : {POS_W{1'b0}};
  wire    [      POS_W-1:0] issue_at = (issue_pos_q < TRAIL) ? issue_pos_q : {POS_W{1'b0}};
  wire    [      POS_W-1:0] chk_at = (chk_pos_q < TRAIL) ? chk_pos_q : {POS_W{1'b0}};

  wire                      busy = (state_q != ST_IDLE);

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
  wire [ASID_W-1:0] ld_asid_kept = ld_s1_on ? ld_asid : {ASID_W{1'b0}};
  wire [VMID_W-1:0] ld_vmid_kept = ld_virt ? ld_vmid : {VMID_W{1'b0}};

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
  wire [PERM_W-1:0] pte_perm = {pte_d, pte_a, pte_x, pte_w, pte_r};

  // Reserved bits, PBMT without Svpbmt and N without Svnapot all fault
  wire pte_bad = !pte_v || (!pte_r && pte_w) || (|pte_q[PTE_VALUE_W-1:PTE_RSVD_LSB]);
  wire pte_ppn_wide = |pte_ppn[PTE_PPN_W-1:PPN_W];
  wire pte_ppn_cacheable = !(|pte_ppn[PTE_PPN_W-1:GPPN_W]);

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

  // Stage-1 walk-cache hit, at the level of the cached non-leaf PTE
  wire [LVL_W-1:0] s1_hit_next = s1_rsp_level_i - 2'd1;
  wire s1_hit_ok = s1_rsp_hit_i && (s1_rsp_level_i != 2'd0) && (s1_rsp_level_i <= s1_top);
  wire [TADDR_W-1:0] s1_hit_table = {
    {(PTE_PPN_W - GPPN_W) {1'b0}}, s1_rsp_ppn_i, table_index(vpn_q[35:0], s1_hit_next), 3'b000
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

  // G-stage walk-cache hit
  wire [PPN_W-1:0] g_hit_hpa = {
    g_rsp_ppn_i[PPN_W-1:27], splice(g_rsp_ppn_i[26:0], gpa_q[38:12], g_rsp_level_i)
  };
  wire [LVL_W-1:0] g_hit_next = g_rsp_level_i - 2'd1;
  wire [PA_W-1:0] g_hit_table = {g_rsp_ppn_i, table_index(gpa_vpn, g_hit_next), 3'b000};

  // A G-stage leaf hit is used only when the PTE it stands for would pass the
  // walk's check, else that G-stage walk reads its PTEs from the root. The
  // hypervisor may raise a permission or set A or D in memory with no fence,
  // and the fault must then come from memory, whatever menvcfg.ADUE says.
  // Under henvcfg.ADUE a VS-stage table address wants W and D as a store
  // does, because the PTE read there may be a leaf whose update is a store to
  // its page.
  wire [ACCMASK_W-1:0] live = accmask_q & ~drop_q;
  wire [ACCMASK_W-1:0] s1_pass;
  wire g_hit_r = g_rsp_perm_i[PERM_READ];
  wire g_hit_w = g_rsp_perm_i[PERM_WRITE];
  wire g_hit_x = g_rsp_perm_i[PERM_EXEC];
  wire g_hit_a = g_rsp_perm_i[PERM_ACC];
  wire g_hit_d = g_rsp_perm_i[PERM_DIRTY];
  wire g_hit_load_ok = g_hit_r || (mxr_q && g_hit_x);
  wire g_hit_load_bad = live[ACC_LOAD] && s1_pass[ACC_LOAD] && !g_hit_load_ok;
  wire g_hit_store_bad = live[ACC_STORE] && s1_pass[ACC_STORE] && !g_hit_w;
  wire g_hit_fetch_bad = live[ACC_FETCH] && s1_pass[ACC_FETCH] && !g_hit_x;
  wire g_hit_final_ok = !(g_hit_load_bad || g_hit_store_bad || g_hit_fetch_bad);
  wire g_hit_implicit_ok = g_hit_r && (g_hit_w || !hadue_q);
  wire g_hit_allowed = final_q ? g_hit_final_ok : g_hit_implicit_ok;
  wire g_hit_store = final_q ? live[ACC_STORE] : hadue_q;
  wire g_hit_usable = g_hit_allowed && g_hit_a && (g_hit_d || !g_hit_w || !g_hit_store);

  // A and D wanted by the leaf under check
  wire s1_want_a;
  wire s1_want_d;
  wire [ACCMASK_W-1:0] s1_permit;
  wire g_want_a;
  wire g_want_d;
  wire [ACCMASK_W-1:0] g_permit;

  skh_walk_ad u_ad (
      .pte_r_i(pte_r),
      .pte_w_i(pte_w),
      .pte_x_i(pte_x),
      .pte_u_i(pte_u),
      .accmask_i(live),
      .priv_i(priv_q),
      .virt_i(virt_q),
      .sum_i(sum_q),
      .mxr_i(mxr_q),
      .vsum_i(vsum_q),
      .vmxr_i(vmxr_q),
      .s1_on_i(s1_on_q),
      .s1_leaf_i(s1_leaf_q),
      .s1_want_a_o(s1_want_a),
      .s1_want_d_o(s1_want_d),
      .s1_permit_o(s1_permit),
      .s1_pass_o(s1_pass),
      .g_want_a_o(g_want_a),
      .g_want_d_o(g_want_d),
      .g_permit_o(g_permit)
  );

  function [PTE_VALUE_W-1:0] ad_bits;
    input set_a;
    input set_d;
    begin
      ad_bits = {PTE_VALUE_W{1'b0}};
      ad_bits[PTE_A] = set_a;
      ad_bits[PTE_D] = set_d;
    end
  endfunction

  // One fault code in the slot of each kind given
  function [ADF_W-1:0] kind_faults;
    input [ACCMASK_W-1:0] kinds;
    input [FLT_W-1:0] code;
    integer k;
    begin
      kind_faults = {ADF_W{1'b0}};
      for (k = 0; k < ACCMASK_W; k = k + 1) begin
        if (kinds[k]) begin
          kind_faults[k*FLT_W+:FLT_W] = code;
        end
      end
    end
  endfunction

  // Stage-1 leaf: menvcfg.ADUE for a single stage, henvcfg.ADUE for the VS-stage
  wire s1_adue = virt_q ? hadue_q : adue_q;
  wire s1_update = ((s1_want_a && !pte_a) || (s1_want_d && !pte_d)) && s1_adue;

  // Writing a VS-stage PTE is a store to the guest page that holds it
  wire imp_w = imp_perm_q[PERM_WRITE];
  wire imp_d = imp_perm_q[PERM_DIRTY];
  wire imp_store = s1_update && g_on_q;
  wire imp_denied = imp_store && (!imp_w || (!imp_d && !adue_q));
  wire imp_update = imp_store && imp_w && !imp_d && adue_q;

  // G-stage leaves, for a stage-1 PTE address (needs R and A) or final
  wire g_implicit_denied = !pte_r || (!pte_a && !adue_q);
  wire g_implicit_update = pte_r && !pte_a && adue_q;
  wire g_final_update = ((g_want_a && !pte_a) || (g_want_d && !pte_d)) && adue_q;

  // Kinds whose own access needs the leaf's update, and those that pass it
  // without one
  wire [ACCMASK_W-1:0] store_kind = {{(ACCMASK_W - 1) {1'b0}}, 1'b1} << ACC_STORE;
  wire [ACCMASK_W-1:0] ad_clear = {ACCMASK_W{!pte_a}} | (pte_d ? {ACCMASK_W{1'b0}} : store_kind);
  wire [ACCMASK_W-1:0] s1_need = s1_permit & ad_clear;
  wire [ACCMASK_W-1:0] g_need = g_permit & ad_clear;
  wire s1_others = |(s1_permit & ~s1_need);

  // Update to start at this check, in the order of the check's branches
  wire check_s1_leaf = !err_q && (phase_q == PHASE_S1) && !s1_fault && pte_leaf;
  wire check_g_leaf = !err_q && (phase_q == PHASE_G) && !g_fault && pte_leaf;
  wire ad_imp = check_s1_leaf && !imp_denied && imp_update;
  wire ad_s1 = check_s1_leaf && !imp_denied && !imp_update && s1_update;
  wire ad_g = check_g_leaf && (final_q ? g_final_update : g_implicit_update);
  wire ad_start = (state_q == ST_CHECK) && (ad_imp || ad_s1 || ad_g);
  wire cur_set_a = (phase_q == PHASE_S1) ? s1_want_a : (!final_q || g_want_a);
  wire cur_set_d = (phase_q == PHASE_S1) ? s1_want_d : (final_q && g_want_d);

  // Answer to the update in flight
  wire ad_answer = ad_rsp_valid_i && (state_q == ST_UPDATE);
  wire ad_ok = ad_answer && (ad_rsp_status_i == ADS_OK);

  // Shootdown compares, a cycle early
  // We compare the next command, which the pool registers into inv_cmd_i,
  // with the context the walk will hold then, so the match that gates every
  // walk register starts from registers. Each flag equals the compare of
  // inv_cmd_i with the context held now.
  wire ctx_load = (state_q == ST_LOAD) && !alloc_i && !done_i;
  wire next_virt = ctx_load ? ld_virt : virt_q;
  wire [VMID_W-1:0] next_vmid = ctx_load ? ld_vmid_kept : vmid_q;
  wire [ASID_W-1:0] next_asid = ctx_load ? ld_asid_kept : asid_q;
  wire [VPN_W-1:0] next_vpn = ctx_load ? ld_vpn_i : vpn_q;
  wire early_virt = inv_next_cmd_i[SDC_VIRT];
  wire [VMID_W-1:0] early_vmid = inv_next_cmd_i[SDC_VMID_LSB+:VMID_W];
  wire [ASID_W-1:0] early_asid = inv_next_cmd_i[SDC_ASID_LSB+:ASID_W];
  wire [19:0] early_region = inv_next_cmd_i[SDC_ADDR_LSB+30+:20];
  wire [VPN_W-1:0] early_page = inv_next_cmd_i[SDC_ADDR_LSB+12+:VPN_W];
  wire [VPN_W-1:0] early_differ = next_vpn ^ early_page;
  reg inv_context_q;
  reg inv_same_asid_q;
  reg inv_same_region_q;
  reg inv_same_vmid_q;
  reg [3:0] inv_page_held_q;

  // Reset values are the compares of the zero command with the zero context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_context_q <= 1'b1;
      inv_same_asid_q <= 1'b1;
      inv_same_region_q <= 1'b1;
      inv_same_vmid_q <= 1'b0;
      inv_page_held_q <= 4'b1111;
    end else begin
      inv_context_q <= (early_virt == next_virt) && (!next_virt || (early_vmid == next_vmid));
      inv_same_asid_q <= (early_asid == next_asid);
      inv_same_region_q <= (early_region == next_vpn[VPN_W-1:18]);
      inv_same_vmid_q <= next_virt && (early_vmid == next_vmid);
      inv_page_held_q[0] <= ((early_differ & level_mask(2'd0)) == {VPN_W{1'b0}});
      inv_page_held_q[1] <= ((early_differ & level_mask(2'd1)) == {VPN_W{1'b0}});
      inv_page_held_q[2] <= ((early_differ & level_mask(2'd2)) == {VPN_W{1'b0}});
      inv_page_held_q[3] <= ((early_differ & level_mask(2'd3)) == {VPN_W{1'b0}});
    end
  end

  // Shootdown match
  wire [SDT_W-1:0] inv_type = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];

  // An address command orders only leaf PTEs, as in the privileged
  // architecture, so it reaches a walk only while the deepest stage-1 PTE
  // read or in flight could be the leaf that maps the address. A top-level
  // Sv48 PTE never can, because 512 GiB leaves fault here.
  wire inv_page_match = inv_page_held_q[s1_level_q];
  wire inv_may_map = s1_on_q && s1_issued_q && (s1_level_q != 2'd3) && inv_page_match;
  reg inv_match;
  reg inv_s1;
  reg inv_g;

  always @(*) begin
    case (inv_type)
      SDT_ADDR_ASID: inv_match = inv_context_q && inv_same_asid_q && inv_same_region_q && inv_may_map;
      SDT_ADDR: inv_match = inv_context_q && inv_same_region_q && inv_may_map;
      SDT_ASID: inv_match = inv_context_q && inv_same_asid_q;
      SDT_VMID: inv_match = inv_context_q;
      SDT_GPA: inv_match = inv_same_vmid_q;
      SDT_GLOBAL: inv_match = 1'b1;
      default: inv_match = 1'b0;
    endcase
    inv_s1 = (inv_type == SDT_ASID) || (inv_type == SDT_VMID) || (inv_type == SDT_GLOBAL);
    inv_g  = (inv_type == SDT_VMID) || (inv_type == SDT_GPA) || (inv_type == SDT_GLOBAL);
  end

  // A walk being loaded has read nothing yet, so it cannot go stale
  wire inv_hit = inv_valid_i && inv_match && busy && (state_q != ST_LOAD);

  // Walk-cache entries used by the walk cannot be re-read, so a command that
  // covers their kind of entry restarts the walk. Address commands leave
  // stage-1 non-leaf entries alone here, because they order leaf PTEs only.
  wire restart_now = inv_hit && ((used_s1_q && inv_s1) || (used_g_q && inv_g));
  wire s1_rsp_take = (state_q == ST_S1LOOK) && lk_sent_q && s1_rsp_valid_i;
  wire g_rsp_take = (state_q == ST_GLOOK) && lk_sent_q && g_rsp_valid_i;
  wire s1_rsp_redo = redo_q || restart_now || (inv_hit && inv_s1);
  wire g_rsp_redo = redo_q || restart_now || (inv_hit && inv_g);
  wire looking = (state_q == ST_S1LOOK) || (state_q == ST_GLOOK);
  wire reading = (state_q == ST_ISSUE) || (state_q == ST_WAIT) || (state_q == ST_CHECK);

  // Transaction aborts of the walk's core
  reg  core_abort;
  reg  ld_core_abort;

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

  // Stale or dead walks leave at once, except the result on the done port.
  // A stale walk of a core or partition beyond its quota gives its walker up.
  wire dies = abort_hit && !dead_q;
  // A walk waiting on its A/D answer keeps its walker whatever happens.
  wire requeue = inv_hit && over_i && !present_i && !dead_q && !dies && (state_q != ST_UPDATE);

  // Stale walks that keep their walker, outside a walk-cache lookup
  wire stale_restart = inv_hit && !present_i && !dead_q && !looking && restart_now &&
      (state_q != ST_UPDATE);
  wire stale_reread = inv_hit && !present_i && !dead_q && !looking && !restart_now &&
      (reading || ((state_q == ST_DONE) && (count_q != {POS_W{1'b0}})));
  wire in_batch = (state_q == ST_ISSUE) || (state_q == ST_WAIT);
  wire inv_addr = (inv_type == SDT_ADDR_ASID) || (inv_type == SDT_ADDR);

  // The deepest stage-1 PTE read is known to be a leaf
  wire s1_leaf_known = final_q || ((phase_q == PHASE_S1) && pte_leaf);

  // Batch in flight
  wire [POS_W-1:0] last_pos = verify_only_q ? (count_q - 1'b1) : count_q;
  wire slot_free_any = !(&slot_pend_q);
  reg [SLOT_W-1:0] free_slot;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_pend_q[s]) begin
        free_slot = s[SLOT_W-1:0];
      end
    end
  end

  wire issuing = (state_q == ST_ISSUE) && batch_open_q;
  wire push = req_valid_o && req_ready_i;
  wire issue_current = (issue_pos_q == count_q);
  wire batch_done = (state_q == ST_WAIT) && (out_q == {OUT_W{1'b0}});

  // A stage-1 command leaves G-stage PTEs as they were, so a batch that only
  // such commands made stale still checks its G-stage read. The walk stays
  // stale and re-reads everything with its next read. A leaf that wants an
  // A/D update waits for a batch that no command hits, so no update starts
  // from a stale walk.
  wire current_back = batch_open_q && (issue_pos_q > count_q);
  wire g_check_stale = current_back && (phase_q == PHASE_G) && !g_stale_q && !verify_only_q &&
      !ad_g;

  // Fill candidates at the check of a read
  // A leaf is filled only once its A/D update is in memory, never after the
  // update failed, and a walk that logged an update fills nothing.
  // A command's hit or an abort in the check cycle clears the fill, so the
  // fill's fields are loaded without those two terms.
  wire check_kept = (state_q == ST_CHECK) && !err_q && !dead_q && !logged_q;
  wire s1_fill_shape = check_kept && !stale_q && (phase_q == PHASE_S1) && !s1_fault &&
      !pte_leaf && pte_ppn_cacheable;
  wire g_fill_shape = check_kept && !g_stale_q && (phase_q == PHASE_G) && !g_fault &&
      !pte_ppn_wide && !ad_start && !leaf_failed_q && (!pte_leaf || final_q || !g_implicit_denied);
  wire s1_fill = s1_fill_shape && !inv_hit && !abort_hit;
  wire g_fill = g_fill_shape && !inv_hit && !abort_hit;

  // Walk sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      mq_q <= {MQ_W{1'b0}};
      core_q <= {CORE_W{1'b0}};
      part_q <= {PART_W{1'b0}};
      dead_q <= 1'b0;
      stale_q <= 1'b0;
      logged_q <= 1'b0;
      imp_perm_q <= {PERM_W{1'b0}};
      imp_pos_q <= {POS_W{1'b0}};
      phase_q <= PHASE_S1;
      final_q <= 1'b0;
      s1_level_q <= {LVL_W{1'b0}};
      g_level_q <= {LVL_W{1'b0}};
      s1_global_q <= 1'b0;
      s1_leaf_q <= 6'd0;
      g_leaf_q <= {PERM_W{1'b0}};
      fault_q <= FLT_NONE;
      gpa_imp_q <= 1'b0;
      drop_q <= {ACCMASK_W{1'b0}};
      ad_fault_q <= {ADF_W{1'b0}};
      ad_gpa_q <= {GPA_W{1'b0}};
      leaf_failed_q <= 1'b0;
      lk_sent_q <= 1'b0;
      redo_q <= 1'b0;
      used_s1_q <= 1'b0;
      used_g_q <= 1'b0;
      count_q <= {POS_W{1'b0}};
      issue_pos_q <= {POS_W{1'b0}};
      batch_open_q <= 1'b0;
      batch_dirty_q <= 1'b0;
      leaf_suspect_q <= 1'b0;
      verify_only_q <= 1'b0;
      s1_issued_q <= 1'b0;
    end else if (alloc_i) begin
      state_q <= ST_LOAD;
      mq_q <= alloc_mq_i;
      core_q <= alloc_core_i;
      part_q <= alloc_part_i;
      dead_q <= 1'b0;
      stale_q <= 1'b0;
      lk_sent_q <= 1'b0;
      redo_q <= 1'b0;
      logged_q <= 1'b0;
    end else if (done_i || requeue) begin
      state_q <= ST_IDLE;
    end else if (dies) begin
      // A sent update is always answered, and the walk waits for it
      dead_q <= 1'b1;
      if (!((state_q == ST_UPDATE) && (ad_sent_q || ad_grant_i) && !ad_rsp_valid_i)) begin
        state_q <= ST_DONE;
      end
    end else if (stale_restart) begin
      state_q <= ST_START;
    end else if (stale_reread && in_batch && inv_addr) begin
      // An address command matters only if the PTE in flight turns out to be
      // a leaf, which the end of the batch decides.
      stale_q <= 1'b1;
      leaf_suspect_q <= 1'b1;
    end else if (stale_reread && in_batch) begin
      // Reads in flight are let finish, so the home never holds two reads of
      // one PTE for a walker, and the batch is then issued again.
      stale_q <= 1'b1;
      batch_dirty_q <= 1'b1;
      if (state_q == ST_ISSUE) begin
        state_q <= ST_WAIT;
      end
    end else if (stale_reread && (state_q == ST_CHECK) && inv_addr && !s1_leaf_known) begin
      // A table PTE just read is untouched by an address command
    end else if (stale_reread) begin
      stale_q <= 1'b1;
      batch_open_q <= 1'b0;
      batch_dirty_q <= 1'b0;
      state_q <= ST_ISSUE;
      if (state_q == ST_DONE) begin
        verify_only_q <= 1'b1;
      end
    end else begin
      if (inv_hit && ((state_q != ST_DONE) || present_i)) begin
        stale_q <= 1'b1;
      end

      // A lookup or update in flight is always answered, so a restart waits for it
      if ((looking || (state_q == ST_UPDATE)) && restart_now) begin
        redo_q <= 1'b1;
      end
      case (state_q)
        ST_LOAD: begin
          // An abort here, or one in the ST_START that follows, reaches ST_DONE
          // without the clears of ST_START, so the result flags are cleared here.
          dead_q <= ld_abort;
          fault_q <= FLT_NONE;
          gpa_imp_q <= 1'b0;
          drop_q <= {ACCMASK_W{1'b0}};
          ad_fault_q <= {ADF_W{1'b0}};
          ad_gpa_q <= {GPA_W{1'b0}};
          leaf_failed_q <= 1'b0;
          state_q <= ld_abort ? ST_DONE : ST_START;
        end

        // Also the restart point, so every walk register is set again here
        ST_START: begin
          fault_q <= FLT_NONE;
          gpa_imp_q <= 1'b0;
          drop_q <= {ACCMASK_W{1'b0}};
          ad_fault_q <= {ADF_W{1'b0}};
          ad_gpa_q <= {GPA_W{1'b0}};
          leaf_failed_q <= 1'b0;
          s1_global_q <= 1'b0;
          s1_leaf_q <= 6'b111111;
          g_leaf_q <= {PERM_W{1'b1}};
          imp_perm_q <= {PERM_W{1'b0}};
          s1_level_q <= {LVL_W{1'b0}};
          g_level_q <= {LVL_W{1'b0}};
          lk_sent_q <= 1'b0;
          redo_q <= 1'b0;
          used_s1_q <= 1'b0;
          used_g_q <= 1'b0;
          count_q <= {POS_W{1'b0}};
          batch_open_q <= 1'b0;
          batch_dirty_q <= 1'b0;
          leaf_suspect_q <= 1'b0;
          verify_only_q <= 1'b0;
          s1_issued_q <= 1'b0;
          stale_q <= inv_hit;
          if (s1_on_q) begin
            final_q <= 1'b0;
            state_q <= ST_S1LOOK;
          end else if (virt_q) begin
            s1_global_q <= 1'b1;
            final_q <= 1'b1;
            state_q <= ST_XLATE;
          end else begin
            fault_q <= FLT_PAGE;
            state_q <= ST_DONE;
          end
        end

        // Deepest stage-1 non-leaf entry, else the root
        ST_S1LOOK: begin
          if (lk_grant_i) begin
            lk_sent_q <= 1'b1;
          end
          if (s1_rsp_take) begin
            lk_sent_q <= 1'b0;
            if (s1_rsp_redo) begin
              state_q <= ST_START;
            end else if (s1_hit_ok) begin
              used_s1_q <= 1'b1;
              s1_issued_q <= 1'b0;
              s1_global_q <= s1_rsp_global_i;
              s1_level_q <= s1_hit_next;
              state_q <= ST_XLATE;
            end else begin
              s1_level_q <= s1_top;
              state_q <= ST_XLATE;
            end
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
              gpa_imp_q <= !final_q;
              state_q   <= ST_DONE;
            end else begin
              state_q <= ST_GLOOK;
            end
          end else if (|gpa_q[TADDR_W-1:PA_W]) begin
            fault_q   <= FLT_ACCESS;
            gpa_imp_q <= !final_q;
            state_q   <= ST_DONE;
          end else if (final_q) begin
            state_q <= ST_DONE;
          end else begin
            phase_q <= PHASE_S1;
            state_q <= ST_ISSUE;
          end
        end

        // G-stage leaf from the cache, else a G-stage walk from the root
        ST_GLOOK: begin
          if (lk_grant_i) begin
            lk_sent_q <= 1'b1;
          end
          if (g_rsp_take) begin
            lk_sent_q <= 1'b0;
            if (g_rsp_redo) begin
              state_q <= ST_START;
            end else if (g_rsp_hit_i && !g_rsp_leaf_i) begin
              used_g_q <= 1'b1;
              g_level_q <= g_hit_next;
              phase_q <= PHASE_G;
              state_q <= ST_ISSUE;
            end else if (g_rsp_hit_i && g_hit_usable) begin
              used_g_q   <= 1'b1;
              g_level_q  <= g_rsp_level_i;
              imp_perm_q <= g_rsp_perm_i;
              if (final_q) begin
                g_leaf_q <= g_rsp_perm_i;
                state_q <= ST_DONE;
              end else begin
                phase_q <= PHASE_S1;
                state_q <= ST_ISSUE;
              end
            end else begin
              g_level_q <= g_top;
              phase_q <= PHASE_G;
              state_q <= ST_ISSUE;
            end
          end
        end

        ST_ISSUE: begin
          if (!batch_open_q) begin
            batch_open_q <= 1'b1;
            issue_pos_q  <= stale_q ? {POS_W{1'b0}} : count_q;
          end else if (push) begin
            issue_pos_q <= issue_pos_q + 1'b1;
            if (issue_current && (phase_q == PHASE_S1)) begin
              s1_issued_q <= 1'b1;
            end
            if (issue_pos_q == last_pos) begin
              state_q <= ST_WAIT;
            end
          end
        end

        ST_WAIT: begin
          if (batch_done) begin
            batch_open_q   <= 1'b0;
            batch_dirty_q  <= 1'b0;
            leaf_suspect_q <= 1'b0;
            if (differ_q) begin
              state_q <= ST_START;
            end else if (batch_dirty_q || (leaf_suspect_q && s1_leaf_known)) begin
              state_q <= g_check_stale ? ST_CHECK : ST_ISSUE;
            end else begin
              stale_q <= 1'b0;
              verify_only_q <= 1'b0;
              state_q <= verify_only_q ? ST_DONE : ST_CHECK;
            end
          end
        end

        ST_CHECK: begin
          if (!ad_start) begin
            count_q <= count_q + 1'b1;
          end
          if (ad_start) begin
            state_q <= ST_UPDATE;
          end else if (err_q) begin
            fault_q   <= FLT_ACCESS;
            gpa_imp_q <= !((phase_q == PHASE_G) && final_q);
            state_q   <= ST_DONE;
          end else if (phase_q == PHASE_S1) begin
            if (s1_fault) begin
              fault_q <= FLT_PAGE;
              state_q <= ST_DONE;
            end else if (!pte_leaf) begin
              s1_global_q <= s1_global_q || pte_g;
              s1_issued_q <= 1'b0;
              s1_level_q <= s1_next_level;
              state_q <= ST_XLATE;
            end else begin
              // Store to the leaf's page denied
              if (imp_denied) begin
                drop_q <= drop_q | s1_need;
                ad_fault_q <= ad_fault_q | kind_faults(s1_need, FLT_GUEST_PAGE);
                ad_gpa_q <= gpa_q[GPA_W-1:0];
              end

              // The passing kinds left need no update, so we take the leaf
              // as read. With none left the rest get a page fault.
              if (imp_denied && !s1_others) begin
                fault_q <= FLT_PAGE;
                state_q <= ST_DONE;
              end else begin
                s1_global_q <= s1_global_q || pte_g;
                s1_leaf_q <= {pte_d, pte_a, pte_u, pte_x, pte_w, pte_r};
                final_q <= 1'b1;
                state_q <= ST_XLATE;
              end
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
            end else if (pte_ppn_wide && pte_leaf && final_q) begin
              // The L1 checks each requester against these G-stage bits
              // and answers a guest-page fault where they fail.
              g_leaf_q  <= pte_perm;
              fault_q   <= FLT_ACCESS;
              gpa_imp_q <= 1'b0;
              state_q   <= ST_DONE;
            end else if (pte_ppn_wide) begin
              fault_q   <= FLT_ACCESS;
              gpa_imp_q <= !final_q;
              state_q   <= ST_DONE;
            end else if (!pte_leaf) begin
              g_level_q <= g_next_level;
              state_q <= ST_ISSUE;
            end else if (final_q) begin
              g_leaf_q <= pte_perm;
              state_q <= ST_DONE;
            end else begin
              imp_perm_q <= pte_perm;
              imp_pos_q <= count_q;
              phase_q <= PHASE_S1;
              state_q <= ST_ISSUE;
            end
          end
        end

        // Leaf update sent, then checked again with the value written or logged
        ST_UPDATE: begin
          if (ad_answer) begin
            if (dead_q) begin
              state_q <= ST_DONE;
            end else begin
              case (ad_rsp_status_i)
                ADS_OK: begin
                  logged_q <= logged_q || ad_log_q;
                  if (!ad_cur_q) begin
                    imp_perm_q[PERM_ACC]   <= 1'b1;
                    imp_perm_q[PERM_DIRTY] <= 1'b1;
                  end
                  state_q <= redo_q ? ST_START : ST_CHECK;
                end
                ADS_CHANGED: begin
                  state_q <= ST_START;
                end
                // The kinds that needed the update leave the walk, and the
                // leaf is checked again for the others
                ADS_ERROR: begin
                  if (phase_q == PHASE_S1) begin
                    drop_q <= drop_q | s1_need;
                    ad_fault_q <= ad_fault_q | kind_faults(s1_need, FLT_ACCESS);
                    if (!s1_others) begin
                      fault_q <= FLT_PAGE;
                      state_q <= ST_DONE;
                    end else begin
                      state_q <= redo_q ? ST_START : ST_CHECK;
                    end
                  end else if (final_q) begin
                    drop_q <= drop_q | g_need;
                    ad_fault_q <= ad_fault_q | kind_faults(g_need, FLT_ACCESS);
                    leaf_failed_q <= 1'b1;
                    state_q <= redo_q ? ST_START : ST_CHECK;
                  end else begin
                    // A of the table page's G-stage leaf, needed by every kind
                    fault_q   <= FLT_ACCESS;
                    gpa_imp_q <= 1'b1;
                    state_q   <= ST_DONE;
                  end
                end
                default: begin
                  dead_q  <= 1'b1;
                  state_q <= ST_DONE;
                end
              endcase
            end
          end
        end

        // A result that went stale on its way here is checked again
        ST_DONE: begin
          if (stale_q && !present_i && !dead_q) begin
            if (count_q != {POS_W{1'b0}}) begin
              verify_only_q <= 1'b1;
              batch_open_q <= 1'b0;
              state_q <= ST_ISSUE;
            end else begin
              stale_q <= 1'b0;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Context of the walk, taken in ST_LOAD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vpn_q <= {VPN_W{1'b0}};
      virt_q <= 1'b0;
      tx_q <= 1'b0;
      s1_on_q <= 1'b0;
      s1_sv48_q <= 1'b0;
      s1_root_q <= {PTE_PPN_W{1'b0}};
      asid_q <= {ASID_W{1'b0}};
      g_on_q <= 1'b0;
      g_sv48_q <= 1'b0;
      g_root_q <= {(PTE_PPN_W - 2) {1'b0}};
      vmid_q <= {VMID_W{1'b0}};
      accmask_q <= {ACCMASK_W{1'b0}};
      priv_q <= PRIV_U;
      sum_q <= 1'b0;
      mxr_q <= 1'b0;
      vsum_q <= 1'b0;
      vmxr_q <= 1'b0;
      adue_q <= 1'b0;
      hadue_q <= 1'b0;
    end else if (ctx_load) begin
      vpn_q <= ld_vpn_i;
      virt_q <= ld_virt;
      tx_q <= ld_tx_i;
      s1_on_q <= ld_s1_on;
      s1_sv48_q <= (ld_s1mode == ATP_SV48);
      s1_root_q <= ld_s1root;
      asid_q <= ld_asid_kept;
      g_on_q <= ld_g_on;
      g_sv48_q <= (ld_gmode == ATP_SV48);
      g_root_q <= ld_groot;
      vmid_q <= ld_vmid_kept;
      accmask_q <= ld_accmask_i;
      priv_q <= ld_ctx_i[CTX_PRIV_LSB+:PRIV_W];
      sum_q <= ld_ctx_i[CTX_SUM];
      mxr_q <= ld_ctx_i[CTX_MXR];
      vsum_q <= ld_ctx_i[CTX_VSUM];
      vmxr_q <= ld_ctx_i[CTX_VMXR];
      adue_q <= ld_ctx_i[CTX_ADUE];
      hadue_q <= ld_ctx_i[CTX_HADUE];
    end
  end

  // Addresses and result page
  // A shootdown never writes these registers, it only holds a write back. So
  // we work out the write from the walk's state alone and cancel it with the
  // command's hit at the end, which keeps the command's compare off the walk
  // sequence above. The conditions follow the branches of that sequence.
  // The hold is requeue, stale_restart, stale_reread or a lookup answer
  // taken for a redo, each the command's hit with a term of the walk. A dying
  // walk writes nothing either way.
  wire restart_kind = (used_s1_q && inv_s1) || (used_g_q && inv_g);
  wire hold_settled = !present_i && !dead_q && (
      (over_i && (state_q != ST_UPDATE)) ||
      (!looking && restart_kind && (state_q != ST_UPDATE)) ||
      (!looking && !restart_kind && (reading || ((state_q == ST_DONE) && (count_q != {POS_W{1'b0}})))));
  wire hold_looking = ((state_q == ST_S1LOOK) && (restart_kind || inv_s1)) ||
      ((state_q == ST_GLOOK) && (restart_kind || inv_g));
  wire hold_on_hit = busy && (state_q != ST_LOAD) && (hold_settled || hold_looking);
  wire walk_hold = inv_valid_i && inv_match && hold_on_hit;
  wire walk_step = !alloc_i && !done_i && !dies;
  wire check_on = (state_q == ST_CHECK) && !ad_imp && !ad_start && !err_q;
  wire g_leaf_usable = g_rsp_hit_i && g_rsp_leaf_i && g_hit_usable;
  reg gpa_write;
  reg [TADDR_W-1:0] gpa_next;
  reg addr_write;
  reg [PA_W-1:0] addr_next;
  reg hpa_write;
  reg [PPN_W-1:0] hpa_next;

  always @(*) begin
    gpa_write = 1'b0;
    gpa_next = gpa_q;
    addr_write = 1'b0;
    addr_next = addr_q;
    hpa_write = 1'b0;
    hpa_next = hpa_q;
    case (state_q)
      ST_START: begin
        gpa_write = !s1_on_q && virt_q;
        gpa_next  = {{(TADDR_W - 12 - VPN_W) {1'b0}}, vpn_q, 12'h000};
      end
      ST_S1LOOK: begin
        gpa_write = s1_rsp_take && !redo_q;
        gpa_next  = s1_hit_ok ? s1_hit_table : {s1_root_q, table_index(vpn_q[35:0], s1_top), 3'b000};
      end
      ST_XLATE: begin
        addr_write = !g_on_q && !(|gpa_q[TADDR_W-1:PA_W]) && !final_q;
        addr_next  = gpa_q[PA_W-1:0];
        hpa_write  = !g_on_q && !(|gpa_q[TADDR_W-1:PA_W]) && final_q;
        hpa_next   = gpa_q[PA_W-1:12];
      end
      ST_GLOOK: begin
        hpa_write  = g_rsp_take && !redo_q && g_leaf_usable && final_q;
        hpa_next   = g_hit_hpa;
        addr_write = g_rsp_take && !redo_q && !(g_leaf_usable && final_q);
        if (g_rsp_hit_i && !g_rsp_leaf_i) begin
          addr_next = g_hit_table;
        end else if (g_leaf_usable) begin
          addr_next = {g_hit_hpa, gpa_q[11:0]};
        end else begin
          addr_next = g_root_addr;
        end
      end
      ST_CHECK: begin
        if (phase_q == PHASE_S1) begin
          gpa_write = check_on && !s1_fault && (!pte_leaf || !imp_denied || s1_others);
          gpa_next  = !pte_leaf ? s1_next_table : {s1_final_gppn, 12'h000};
        end else begin
          addr_write = check_on && !g_fault && !(pte_leaf && !final_q && g_implicit_denied) &&
              !pte_ppn_wide && (!pte_leaf || !final_q);
          addr_next = !pte_leaf ? g_next_table : {g_hpa, gpa_q[11:0]};
          hpa_write = check_on && !g_fault && !pte_ppn_wide && pte_leaf && final_q;
          hpa_next = g_hpa;
        end
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gpa_q <= {TADDR_W{1'b0}};
      addr_q <= {PA_W{1'b0}};
      hpa_q <= {PPN_W{1'b0}};
    end else if (walk_step && !walk_hold) begin
      if (gpa_write) begin
        gpa_q <= gpa_next;
      end
      if (addr_write) begin
        addr_q <= addr_next;
      end
      if (hpa_write) begin
        hpa_q <= hpa_next;
      end
    end
  end

  // Update request, read only in ST_UPDATE. A check that a command or an
  // abort holds back leaves ST_UPDATE unreached, and the check that does
  // reach it writes the request again, so the request is loaded at every
  // check that starts one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_cur_q <= 1'b0;
      ad_log_q <= 1'b0;
      ad_addr_q <= {PA_W{1'b0}};
      ad_old_q <= {PTE_VALUE_W{1'b0}};
      ad_new_q <= {PTE_VALUE_W{1'b0}};
      ad_pos_q <= {POS_W{1'b0}};
    end else if (ad_start) begin
      // An implicit access's table page first, else the PTE just checked
      if (ad_imp) begin
        ad_cur_q  <= 1'b0;
        ad_addr_q <= {trail_addr_q[imp_at], 3'b000};
        ad_old_q  <= trail_pte_q[imp_at];
        ad_new_q  <= trail_pte_q[imp_at] | ad_bits(1'b1, 1'b1);
        ad_pos_q  <= imp_pos_q;
        ad_log_q  <= tx_q;
      end else begin
        ad_cur_q  <= 1'b1;
        ad_addr_q <= addr_q;
        ad_old_q  <= pte_q;
        ad_new_q  <= pte_q | ad_bits(cur_set_a, cur_set_d);
        ad_pos_q  <= count_q;
        ad_log_q  <= tx_q;
      end
    end
  end

  // Sent update, cleared by its answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_sent_q <= 1'b0;
    end else if (ad_rsp_valid_i) begin
      ad_sent_q <= 1'b0;
    end else if (ad_grant_i) begin
      ad_sent_q <= 1'b1;
    end
  end

  // G-stage PTEs held by the walk are out of date only after a command that
  // covers G-stage entries, until the next batch reads them all again
  wire batch_opens = (state_q == ST_ISSUE) && !batch_open_q && !inv_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_stale_q <= 1'b0;
    end else if (alloc_i) begin
      g_stale_q <= 1'b0;
    end else if (inv_hit && inv_g) begin
      g_stale_q <= 1'b1;
    end else if ((state_q == ST_START) || batch_opens) begin
      g_stale_q <= 1'b0;
    end
  end

  // Walk-cache fill, held until granted. A command that makes the walk stale
  // drops a stage-1 fill, and a G-stage fill only when it covers G-stage
  // entries. A stage-1 check in the hit cycle loads its PTE over a held
  // G-stage fill, so the fill is dropped then as well.
  wire fill_hit = inv_hit && (inv_g || !fl_gstage_q || s1_fill_shape);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_valid_q <= 1'b0;
      fl_fresh_q <= 1'b0;
    end else if (alloc_i || fill_hit || dies || (state_q == ST_START) || (ad_ok && ad_log_q)) begin
      fl_valid_q <= 1'b0;
      fl_fresh_q <= 1'b0;
    end else if (s1_fill || g_fill) begin
      fl_valid_q <= 1'b1;
      fl_fresh_q <= 1'b1;
    end else begin
      // A grant seen now took the fill shown last cycle, so a fill loaded
      // in that cycle is still to go.
      fl_fresh_q <= 1'b0;
      if (fl_grant_i && !fl_fresh_q) begin
        fl_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_gstage_q <= 1'b0;
      fl_sv48_q <= 1'b0;
      fl_key_q <= {VPN_W{1'b0}};
      fl_level_q <= {LVL_W{1'b0}};
      fl_leaf_q <= 1'b0;
      fl_ppn_q <= {GPPN_W{1'b0}};
      fl_global_q <= 1'b0;
      fl_perm_q <= {PERM_W{1'b0}};
    end else if (s1_fill_shape) begin
      fl_gstage_q <= 1'b0;
      fl_sv48_q <= s1_sv48_q;
      fl_key_q <= vpn_q;
      fl_level_q <= s1_level_q;
      fl_leaf_q <= 1'b0;
      fl_ppn_q <= pte_ppn[GPPN_W-1:0];
      fl_global_q <= s1_global_q || pte_g;
      fl_perm_q <= {PERM_W{1'b0}};
    end else if (g_fill_shape) begin
      fl_gstage_q <= 1'b1;
      fl_sv48_q <= g_sv48_q;
      fl_key_q <= gpa_q[GPA_W-1:12];
      fl_level_q <= g_level_q;
      fl_leaf_q <= pte_leaf;
      fl_ppn_q <= {{(GPPN_W - PPN_W) {1'b0}}, pte_ppn[PPN_W-1:0]};
      fl_global_q <= 1'b0;
      fl_perm_q <= pte_perm;
    end
  end

  // Result offered and not taken. A result is never offered for the first
  // time in a cycle whose command hits the walk, because the L2 saw that
  // command a cycle earlier and does not watch the result for it. The walk
  // re-reads instead, as one not yet offered does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= present_i && !done_i && !alloc_i;
    end
  end

  // Read slots
  wire abandon = alloc_i || stale_restart || (state_q == ST_START);
  wire push_live = push && !abandon;
  wire [PA_W-1:0] push_addr = issue_current ? addr_q : {trail_addr_q[issue_at], 3'b000};

  // Response, first cycle: slot and word
  wire [POS_W-1:0] rsp_pos = slot_pos_q[rsp_slot_i];
  wire [2:0] rsp_offset = slot_word_q[rsp_slot_i];
  wire [PTE_VALUE_W-1:0] rsp_word = rsp_data_i[rsp_offset[1:0]*PTE_VALUE_W+:PTE_VALUE_W];
  wire rsp_live = rsp_valid_i && slot_live_q[rsp_slot_i] && !abandon;
  wire rsp_last = rsp_valid_i && (rsp_beat_i ? slot_got0_q[rsp_slot_i] : slot_got1_q[rsp_slot_i]);
  wire rsp_error = slot_err_q[rsp_slot_i] || rsp_err_i;
  wire rsp_word_beat = (rsp_beat_i == rsp_offset[2]);

  // Response, second cycle: compare and batch results
  wire chk_live = chk_valid_q && !abandon;
  wire chk_current = (chk_pos_q == count_q);
  wire [OUT_W-1:0] out_add = push_live ? {{(OUT_W - 1) {1'b0}}, 1'b1} : {OUT_W{1'b0}};
  wire [OUT_W-1:0] out_sub = (chk_live && chk_last_q) ? {{(OUT_W - 1) {1'b0}}, 1'b1} : {OUT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pend_q <= {SLOTS{1'b0}};
      slot_live_q <= {SLOTS{1'b0}};
      slot_got0_q <= {SLOTS{1'b0}};
      slot_got1_q <= {SLOTS{1'b0}};
      slot_err_q <= {SLOTS{1'b0}};
      chk_valid_q <= 1'b0;
      chk_last_q <= 1'b0;
      chk_err_q <= 1'b0;
      chk_beat_q <= 1'b0;
      chk_pos_q <= {POS_W{1'b0}};
      out_q <= {OUT_W{1'b0}};
      differ_q <= 1'b0;
      err_q <= 1'b0;
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_pos_q[s]  <= {POS_W{1'b0}};
        slot_word_q[s] <= 3'd0;
      end
    end else begin
      // Physical state of every slot, whoever owns the read
      if (rsp_valid_i) begin
        if (rsp_last) begin
          slot_pend_q[rsp_slot_i] <= 1'b0;
          slot_got0_q[rsp_slot_i] <= 1'b0;
          slot_got1_q[rsp_slot_i] <= 1'b0;
          slot_err_q[rsp_slot_i]  <= 1'b0;
          slot_live_q[rsp_slot_i] <= 1'b0;
        end else begin
          if (rsp_beat_i) begin
            slot_got1_q[rsp_slot_i] <= 1'b1;
          end else begin
            slot_got0_q[rsp_slot_i] <= 1'b1;
          end
          slot_err_q[rsp_slot_i] <= rsp_error;
        end
      end
      if (push) begin
        slot_pend_q[free_slot] <= 1'b1;
        slot_pos_q[free_slot]  <= issue_pos_q;
        slot_word_q[free_slot] <= push_addr[LINE_OFS_W-1:3];
      end

      chk_valid_q <= rsp_live;
      chk_last_q  <= rsp_last;
      chk_err_q   <= rsp_error;
      chk_beat_q  <= rsp_word_beat;
      chk_pos_q   <= rsp_pos;

      // Reads of the current batch
      if (abandon) begin
        slot_live_q <= {SLOTS{1'b0}};
        out_q <= {OUT_W{1'b0}};
        differ_q <= 1'b0;
      end else begin
        if (push_live) begin
          slot_live_q[free_slot] <= 1'b1;
        end
        out_q <= out_q + out_add - out_sub;
        if ((state_q == ST_ISSUE) && !batch_open_q) begin
          differ_q <= 1'b0;
          err_q <= 1'b0;
        end else if (chk_live) begin
          if (chk_current) begin
            if (chk_last_q && chk_err_q) begin
              err_q <= 1'b1;
            end
          end else begin
            if (chk_beat_q && (chk_word_q != trail_pte_q[chk_at])) begin
              differ_q <= 1'b1;
            end
            if (chk_last_q && chk_err_q) begin
              differ_q <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Current PTE, read only in ST_CHECK. A restarted walk checks a read of
  // its own before it gets there, so the PTE is written without the restart.
  wire pte_checked = !((state_q == ST_ISSUE) && !batch_open_q) && chk_valid_q && chk_current &&
      chk_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pte_q <= {PTE_VALUE_W{1'b0}};
    end else if (pte_checked) begin
      pte_q <= chk_word_q;
    end else if (ad_ok && ad_cur_q) begin
      pte_q <= ad_new_q;
    end
  end

  // Kept addresses and values are read only below count_q. A written update
  // goes into the trail, so a later re-read expects the new value, while a
  // logged one leaves memory and the trail as they were. The word and the
  // current address are written without the shootdown terms, because the
  // word is read only under chk_valid_q and the entry at count_q only after
  // its own read is issued. The current PTE is also written in a cycle that
  // abandons the walk. This keeps the shootdown match off the enables of the
  // trail, and is harmless because the walk that follows starts again from
  // position 0 and overwrites each entry before count_q passes it.
  wire push_offered = issuing && slot_free_any && req_ready_i;

  always @(posedge clk) begin
    if (rsp_valid_i && rsp_word_beat) begin
      chk_word_q <= rsp_word;
    end
    if (ad_ok && !ad_log_q) begin
      trail_pte_q[ad_pos_q] <= ad_new_q;
    end
    if (push_offered && issue_current) begin
      trail_addr_q[count_q] <= addr_q[PA_W-1:3];
    end
    if (chk_valid_q && chk_current && chk_beat_q) begin
      trail_pte_q[count_q] <= chk_word_q;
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
  wire lk_gstage = (state_q == ST_GLOOK);

  assign busy_o = busy;
  assign cancel_ok_o = busy && (state_q != ST_LOAD) && (state_q != ST_DONE) &&
      (state_q != ST_UPDATE);
  assign mq_o = mq_q;
  assign core_o = core_q;
  assign tx_o = tx_q;
  assign dead_o = dead_q;
  assign stale_o = stale_q;
  assign requeue_o = requeue;
  assign req_valid_o = issuing && slot_free_any && !inv_hit;
  assign req_addr_o = push_addr;
  assign req_core_o = core_q;
  assign req_slot_o = free_slot;
  assign lk_valid_o = looking && !lk_sent_q && !dead_q;
  assign lk_gstage_o = lk_gstage;
  assign lk_virt_o = virt_q;
  assign lk_vmid_o = vmid_q;
  // The pool takes the fill's ASID from here as well, and a stage-1 fill can
  // still wait for its grant in ST_GLOOK, so the ASID is the walk's own in
  // every state. The G-stage cache has no ASID.
  assign lk_asid_o = asid_q;
  assign lk_sv48_o = lk_gstage ? g_sv48_q : s1_sv48_q;
  assign lk_key_o = lk_gstage ? gpa_q[GPA_W-1:12] : vpn_q;
  assign fl_valid_o = fl_valid_q;
  assign fl_gstage_o = fl_gstage_q;
  assign fl_sv48_o = fl_sv48_q;
  assign fl_key_o = fl_key_q;
  assign fl_level_o = fl_level_q;
  assign fl_leaf_o = fl_leaf_q;
  assign fl_ppn_o = fl_ppn_q;
  assign fl_global_o = fl_global_q;
  assign fl_perm_o = fl_perm_q;
  assign fl_part_o = part_q;
  assign done_valid_o = (state_q == ST_DONE) && !(inv_hit && !offered_q);
  assign done_entry_o = entry;
  assign done_fault_o = fault_q;
  assign done_gpa_o = (fault_q == FLT_NONE) ? {entry_gppn, 12'h000} : gpa_q[GPA_W-1:0];
  assign done_gpa_imp_o = gpa_imp_q;
  assign done_ad_fault_o = ad_fault_q;
  assign done_ad_gpa_o = ad_gpa_q;
  assign done_fill_o = (fault_q == FLT_NONE) && !aborted && !stale_q && !inv_hit && !logged_q;
  assign done_deferred_o = logged_q;

  // A dead walk sends no update, so the request drops in the cycle of the
  // abort. Nor does a walker being given a new walk, so a cancel chosen a cycle
  // earlier never leaves an update without its walk.
  assign ad_valid_o = (state_q == ST_UPDATE) && !ad_sent_q && !dead_q && !abort_hit && !alloc_i;
  assign ad_log_o = ad_log_q;
  assign ad_addr_o = ad_addr_q;
  assign ad_old_o = ad_old_q;
  assign ad_new_o = ad_new_q;
  assign ad_drop_o = logged_q && ((state_q == ST_START) || requeue);
  assign done_aborted_o = aborted;

endmodule
