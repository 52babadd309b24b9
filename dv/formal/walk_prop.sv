// Walker: a walk that a command covers neither fills nor answers fillable
// until it has issued a read after the apply cycle or started again, and its
// A/D update faults sit only on kinds that left it
module walk_prop (
    clk,
    rst_n,
    alloc_i,
    inv_valid_i,
    inv_cmd_i,
    inv_next_cmd_i,
    inv_context_q,
    inv_same_asid_q,
    inv_same_region_q,
    inv_same_vmid_q,
    inv_page_held_q,
    state_q,
    virt_q,
    vmid_q,
    asid_q,
    vpn_q,
    s1_on_q,
    s1_issued_q,
    s1_level_q,
    s1_leaf_known,
    count_q,
    used_s1_q,
    used_g_q,
    req_valid_o,
    req_ready_i,
    fl_valid_o,
    fl_gstage_o,
    done_valid_o,
    done_fill_o,
    present_i,
    done_i,
    stale_q,
    g_stale_q,
    dead_q,
    final_q,
    phase_q,
    g_level_q,
    fault_q,
    pte_leaf,
    redo_q,
    batch_open_q,
    batch_dirty_q,
    issue_pos_q,
    leaf_suspect_q,
    verify_only_q,
    engine_offered_q,
    out_q,
    slot_pend_q,
    slot_live_q,
    chk_valid_q,
    chk_last_q,
    ad_cur_q,
    ad_new_q,
    accmask_q,
    drop_q,
    ad_fault_q
);

  `include "skh_defs.vh"

  localparam LVL_W = 2;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_START = 4'd2;
  localparam [3:0] ST_S1LOOK = 4'd3;
  localparam [3:0] ST_XLATE = 4'd4;
  localparam [3:0] ST_GLOOK = 4'd5;
  localparam [3:0] ST_ISSUE = 4'd6;
  localparam [3:0] ST_WAIT = 4'd7;
  localparam [3:0] ST_CHECK = 4'd8;
  localparam [3:0] ST_DONE = 4'd9;
  localparam [3:0] ST_UPDATE = 4'd10;

  input logic clk;
  input logic rst_n;
  input logic alloc_i;
  input logic inv_valid_i;
  input logic [SDC_W-1:0] inv_cmd_i;
  input logic [SDC_W-1:0] inv_next_cmd_i;
  input logic inv_context_q;
  input logic inv_same_asid_q;
  input logic inv_same_region_q;
  input logic inv_same_vmid_q;
  input logic [3:0] inv_page_held_q;
  input logic [3:0] state_q;
  input logic virt_q;
  input logic [VMID_W-1:0] vmid_q;
  input logic [ASID_W-1:0] asid_q;
  input logic [VPN_W-1:0] vpn_q;
  input logic s1_on_q;
  input logic s1_issued_q;
  input logic [LVL_W-1:0] s1_level_q;
  input logic s1_leaf_known;
  input logic [4:0] count_q;
  input logic used_s1_q;
  input logic used_g_q;
  input logic req_valid_o;
  input logic req_ready_i;
  input logic fl_valid_o;
  input logic fl_gstage_o;
  input logic done_valid_o;
  input logic done_fill_o;
  input logic present_i;
  input logic done_i;
  input logic stale_q;
  input logic g_stale_q;
  input logic dead_q;
  input logic final_q;
  input logic phase_q;
  input logic [LVL_W-1:0] g_level_q;
  input logic [FLT_W-1:0] fault_q;
  input logic pte_leaf;
  input logic redo_q;
  input logic batch_open_q;
  input logic batch_dirty_q;
  input logic [4:0] issue_pos_q;
  input logic leaf_suspect_q;
  input logic verify_only_q;
  input logic engine_offered_q;
  input logic [5:0] out_q;
  input logic [31:0] slot_pend_q;
  input logic [31:0] slot_live_q;
  input logic chk_valid_q;
  input logic chk_last_q;
  input logic ad_cur_q;
  input logic [PTE_VALUE_W-1:0] ad_new_q;
  input logic [ACC_FETCH:0] accmask_q;
  input logic [ACC_FETCH:0] drop_q;
  input logic [ADF_W-1:0] ad_fault_q;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The done port offers only a result, takes only an offered one, and keeps
  // offering it until it is taken
  logic offered_q = 1'b0;

  always_ff @(posedge clk) offered_q <= rst_n && present_i && !done_i;

  always_comb begin
    if (present_i) assume (done_valid_o);
    if (done_i) assume (present_i);
    if (offered_q && done_valid_o) assume (present_i);
  end

  // The pool registers the next command into inv_cmd_i
  logic [SDC_W-1:0] next_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_cmd_q <= '0;
    else next_cmd_q <= inv_next_cmd_i;
  end

  always_comb assume (inv_cmd_i == next_cmd_q);

  // Scope by the table of the interface specification. An address command
  // reaches a walk only while its deepest stage-1 PTE, read or in flight,
  // could be the leaf that maps the address, and a table PTE just checked
  // is known not to be one.
  wire [SDT_W-1:0] kind = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  wire same_context = virt_q == inv_cmd_i[SDC_VIRT] &&
      (!virt_q || vmid_q == inv_cmd_i[SDC_VMID_LSB+:VMID_W]);
  wire own_asid = asid_q == inv_cmd_i[SDC_ASID_LSB+:ASID_W];
  wire same_region = vpn_q[VPN_W-1:18] == inv_cmd_i[SDC_ADDR_LSB+30+:VPN_W-18];
  wire [VPN_W-1:0] differ = vpn_q ^ inv_cmd_i[SDC_ADDR_LSB+12+:VPN_W];
  logic page_held;
  logic covered;

  always_comb begin
    case (s1_level_q)
      2'd0: page_held = differ == '0;
      2'd1: page_held = differ[VPN_W-1:9] == '0;
      default: page_held = differ[VPN_W-1:18] == '0;
    endcase
  end

  wire may_map = s1_on_q && s1_issued_q && s1_level_q != 2'd3 && page_held &&
      !(state_q == ST_CHECK && !s1_leaf_known);

  always_comb begin
    case (kind)
      SDT_ADDR_ASID: covered = same_context && own_asid && same_region && may_map;
      SDT_ADDR: covered = same_context && same_region && may_map;
      SDT_ASID: covered = same_context && own_asid;
      SDT_VMID: covered = same_context;
      SDT_GPA: covered = virt_q && vmid_q == inv_cmd_i[SDC_VMID_LSB+:VMID_W];
      SDT_GLOBAL: covered = 1'b1;
      default: covered = 1'b0;
    endcase
  end

  // A walk holds what a command could have changed once it has a PTE read
  // or in flight, or has used a walk-cache entry of a kind the command
  // clears. Every walk register is set again in its start cycle.
  wire clears_s1 = kind == SDT_ASID || kind == SDT_VMID || kind == SDT_GLOBAL;
  wire clears_g = kind == SDT_VMID || kind == SDT_GPA || kind == SDT_GLOBAL;
  wire reading = state_q == ST_ISSUE || state_q == ST_WAIT || state_q == ST_CHECK ||
      state_q == ST_UPDATE;
  wire holds = count_q != '0 || reading || (used_s1_q && clears_s1) || (used_g_q && clears_g);
  wire in_flight = state_q != ST_IDLE && state_q != ST_LOAD && state_q != ST_START;
  wire hit = rst_n && inv_valid_i && in_flight && holds && covered;
  wire reread = (req_valid_o && req_ready_i) || state_q == ST_START || state_q == ST_IDLE;

  // Covered since an apply cycle, with no read issued after it. Address
  // commands order leaf PTEs only, so a walk-cache fill of a table PTE that
  // was in flight at their apply cycle is allowed. A command that leaves the
  // G-stage cache alone cannot have changed a G-stage PTE, so it allows a
  // G-stage fill too.
  wire address_kind = kind == SDT_ADDR_ASID || kind == SDT_ADDR;
  logic exposed_q = 1'b0;
  logic exposed_addr_q = 1'b0;
  logic exposed_g_q = 1'b0;

  always_ff @(posedge clk) begin
    exposed_q <= rst_n && !alloc_i && ((hit && !address_kind) || (exposed_q && !reread));
    exposed_addr_q <= rst_n && !alloc_i && ((hit && address_kind) || (exposed_addr_q && !reread));
    exposed_g_q <= rst_n && !alloc_i && ((hit && clears_g) || (exposed_g_q && !reread));
  end

  always_comb begin
    if (started && rst_n) begin
      p_no_answer : assert (!((exposed_q || exposed_addr_q || hit) && done_valid_o && done_fill_o));
      p_no_fill : assert (!(exposed_q && fl_valid_o && (!fl_gstage_o || exposed_g_q)));
      p_no_first_offer : assert (!(hit && !offered_q && done_valid_o));
    end
  end

  // Invariants for the induction. Each one is proved with the properties
  // above, and none is assumed.
  wire exposed = exposed_q || exposed_addr_q;
  wire faulted = fault_q != FLT_NONE;
  wire batch = state_q == ST_ISSUE || state_q == ST_WAIT;
  wire settled = state_q == ST_IDLE || state_q == ST_START;

  // Reads a walk can have kept, counted by levels. A stage-1 level costs at
  // most five reads, four for the G-stage walk of its table address and one
  // for its own PTE, and a G-stage walk at level g has read at most 3 - g.
  wire [5:0] s1_levels = (final_q ? 6'd4 : 6'd3) - {4'd0, s1_level_q};
  wire [5:0] walked = s1_levels * 6'd5;
  logic [5:0] count_limit;

  always_comb begin
    if (verify_only_q || !(reading || state_q == ST_S1LOOK || state_q == ST_XLATE ||
        state_q == ST_GLOOK))
      count_limit = 6'd24;
    else if (!reading)
      count_limit = walked;
    else if (phase_q)
      count_limit = walked + 6'd3 - {4'd0, g_level_q};
    else
      count_limit = walked + 6'd4;
  end

  always_comb begin
    if (started && rst_n) begin
      // Compares made a cycle ahead
      i_early_compare : assert (inv_context_q == same_context && inv_same_asid_q == own_asid &&
          inv_same_region_q == same_region &&
          inv_same_vmid_q == (virt_q && vmid_q == inv_cmd_i[SDC_VMID_LSB+:VMID_W]) &&
          inv_page_held_q == {differ[VPN_W-1:27] == '0, differ[VPN_W-1:18] == '0,
          differ[VPN_W-1:9] == '0, differ == '0});

      // Walker state
      i_count : assert ({1'b0, count_q} <= count_limit);
      i_final_phase : assert (!(final_q && reading && !verify_only_q && !phase_q));
      i_lookup_first : assert (state_q != ST_S1LOOK ||
          (count_q == '0 && !used_s1_q && !used_g_q && !redo_q));
      i_verify_state : assert (!verify_only_q || batch || settled ||
          state_q == ST_LOAD || (state_q == ST_DONE && dead_q));
      i_verify_result : assert (!(verify_only_q && batch) ||
          (count_q != '0 && (final_q || faulted)));
      i_update_leaf : assert (state_q != ST_UPDATE ||
          (pte_leaf && (!ad_cur_q || ad_new_q[PTE_R] || ad_new_q[PTE_X])));
      i_done_result : assert (!(state_q == ST_DONE && !dead_q) || final_q || faulted);

      // Done port
      i_offer_held : assert (!engine_offered_q || offered_q);
      i_offer_done : assert (!engine_offered_q || state_q == ST_DONE);
      i_offer_alloc : assert (!(offered_q && !engine_offered_q) || state_q == ST_LOAD);

      // Read slots
      i_slot_live : assert ((slot_live_q & ~slot_pend_q) == '0);
      i_slot_count : assert (out_q == $countones(slot_live_q) + (chk_valid_q && chk_last_q));
      i_slot_beat : assert (!(chk_valid_q && !chk_last_q) || slot_live_q != '0);
      i_slot_none : assert (!(state_q == ST_S1LOOK || state_q == ST_XLATE ||
          state_q == ST_GLOOK || state_q == ST_CHECK || state_q == ST_UPDATE) ||
          (slot_live_q == '0 && !chk_valid_q));

      // Exposed walks
      i_exposed_fill : assert (!(exposed_q && fl_valid_o && !fl_gstage_o));
      i_exposed_g_fill : assert (!(exposed_g_q && fl_valid_o));
      i_exposed_g : assert (!exposed_g_q || exposed_q);
      // A batch opened after the command clears g_stale_q, and until its
      // first read goes out the walk is still exposed.
      i_exposed_g_stale : assert (!(exposed_g_q && !dead_q && !settled) || g_stale_q ||
          (batch && (!batch_open_q || issue_pos_q == '0)));
      i_exposed_state : assert (!exposed || (state_q != ST_LOAD && state_q != ST_S1LOOK));
      i_exposed_stale : assert (!(exposed_q && !dead_q && !settled) || stale_q ||
          (state_q == ST_DONE && faulted));
      i_exposed_wait : assert (!(exposed && !dead_q && state_q == ST_WAIT) || batch_dirty_q ||
          (!exposed_q && leaf_suspect_q));
      i_exposed_xlate : assert (!(exposed && stale_q && !dead_q && state_q == ST_XLATE) ||
          count_q != '0);
      i_exposed_glook : assert (!(exposed && stale_q && !dead_q && state_q == ST_GLOOK) ||
          count_q != '0 || redo_q);
      i_exposed_done : assert (!(exposed && stale_q && !dead_q && state_q == ST_DONE) ||
          count_q != '0 || offered_q || faulted);

      // An address command's walk that has since checked a table PTE
      i_table_walk : assert (!(exposed_addr_q && !exposed_q && !dead_q && !settled && !stale_q) ||
          (state_q == ST_DONE && faulted) || (!final_q && (state_q == ST_CHECK ||
          state_q == ST_UPDATE || ((state_q == ST_XLATE || state_q == ST_GLOOK ||
          state_q == ST_ISSUE) && count_q != '0))));
      i_table_check : assert (!(exposed_addr_q && !exposed_q && !dead_q && !stale_q &&
          (state_q == ST_CHECK || state_q == ST_UPDATE)) || !s1_leaf_known);
    end
  end

  // A/D update faults, only on kinds of the walk that left it and never a
  // page fault code
  logic [ACC_FETCH:0] ad_faulted;
  logic [ACC_FETCH:0] ad_page_code;

  always_comb begin
    for (int k = 0; k <= ACC_FETCH; k++) begin
      ad_faulted[k] = ad_fault_q[k*FLT_W+:FLT_W] != FLT_NONE;
      ad_page_code[k] = ad_fault_q[k*FLT_W+:FLT_W] == FLT_PAGE;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      p_drop_kinds : assert ((drop_q & ~accmask_q) == '0);
      p_ad_fault_dropped : assert ((ad_faulted & ~drop_q) == '0);
      p_ad_fault_code : assert (ad_page_code == '0);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_answer_exposed : cover ((exposed_q || exposed_addr_q) && done_valid_o);
      c_reread : cover (exposed_q && req_valid_o && req_ready_i);
      c_g_fill_exposed : cover (exposed_q && fl_valid_o && fl_gstage_o);
    end
  end

endmodule

bind skh_walk_engine walk_prop u_walk_prop (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_i(alloc_i),
    .inv_valid_i(inv_valid_i),
    .inv_cmd_i(inv_cmd_i),
    .inv_next_cmd_i(inv_next_cmd_i),
    .inv_context_q(inv_context_q),
    .inv_same_asid_q(inv_same_asid_q),
    .inv_same_region_q(inv_same_region_q),
    .inv_same_vmid_q(inv_same_vmid_q),
    .inv_page_held_q(inv_page_held_q),
    .state_q(state_q),
    .virt_q(virt_q),
    .vmid_q(vmid_q),
    .asid_q(asid_q),
    .vpn_q(vpn_q),
    .s1_on_q(s1_on_q),
    .s1_issued_q(s1_issued_q),
    .s1_level_q(s1_level_q),
    .s1_leaf_known(s1_leaf_known),
    .count_q(count_q),
    .used_s1_q(used_s1_q),
    .used_g_q(used_g_q),
    .req_valid_o(req_valid_o),
    .req_ready_i(req_ready_i),
    .fl_valid_o(fl_valid_o),
    .fl_gstage_o(fl_gstage_o),
    .done_valid_o(done_valid_o),
    .done_fill_o(done_fill_o),
    .present_i(present_i),
    .done_i(done_i),
    .stale_q(stale_q),
    .g_stale_q(g_stale_q),
    .dead_q(dead_q),
    .final_q(final_q),
    .phase_q(phase_q),
    .g_level_q(g_level_q),
    .fault_q(fault_q),
    .pte_leaf(pte_leaf),
    .redo_q(redo_q),
    .batch_open_q(batch_open_q),
    .batch_dirty_q(batch_dirty_q),
    .issue_pos_q(issue_pos_q),
    .leaf_suspect_q(leaf_suspect_q),
    .verify_only_q(verify_only_q),
    .engine_offered_q(offered_q),
    .out_q(out_q),
    .slot_pend_q(slot_pend_q),
    .slot_live_q(slot_live_q),
    .chk_valid_q(chk_valid_q),
    .chk_last_q(chk_last_q),
    .ad_cur_q(ad_cur_q),
    .ad_new_q(ad_new_q),
    .accmask_q(accmask_q),
    .drop_q(drop_q),
    .ad_fault_q(ad_fault_q)
);
