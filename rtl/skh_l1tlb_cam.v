// L1 TLB entry array
// A fully associative array of combined entries held in flops, with one
// compare port per lookup lane. Cycle 0 compares every entry's page number
// and context against the lane's key and checks every entry's permissions
// and A/D bits for the lane's access, and registers both vectors. Cycle 1
// picks the first hit beside every entry's address, so the pick selects
// finished results, and the hit entry may get its transactional-use mark.
// One refill a cycle is written into a free entry, else into a round-robin
// victim among the unmarked entries, and an entry of the same page and
// context is dropped at the same edge and hands its mark to the new one.
// Shootdown commands and transaction commit or abort clear entries and flags
// in place.
module skh_l1tlb_cam #(
    parameter ENTRIES = 48,
    parameter LANES   = 2
) (
    clk,
    rst_n,
    look_replay_i,
    look_vpn_i,
    look_replay_vpn_i,
    look_virt_i,
    look_vmid_i,
    look_asid_i,
    look_s1en_i,
    look_plain_i,
    look_acc_i,
    look_priv_i,
    look_sum_i,
    look_mxr_i,
    look_vsum_i,
    look_vmxr_i,
    sel_offset_i,
    sel_hit_o,
    sel_ok_o,
    sel_sure_o,
    sel_paddr_o,
    sel_hold_i,
    mark_set_i,
    fill_valid_i,
    fill_entry_i,
    fill_mark_i,
    fill_deferred_i,
    fill_kill_i,
    fill_full_o,
    inv_valid_i,
    inv_cmd_i,
    inv_marked_o,
    tx_commit_i,
    tx_abort_i
);

  `include "skh_defs.vh"

  localparam OFFSET_W = 30;

  input wire clk;
  input wire rst_n;

  // Cycle 0 keys. Only the port's page number may come late. Every context
  // field comes from a register, through the lane's pick of port or replay at
  // most, and the pick is a register too. A lane that looks up a replay takes
  // its page number from look_replay_vpn_i.
  input wire [LANES-1:0] look_replay_i;
  input wire [LANES*VPN_W-1:0] look_vpn_i;
  input wire [LANES*VPN_W-1:0] look_replay_vpn_i;
  input wire [LANES-1:0] look_virt_i;
  input wire [LANES*VMID_W-1:0] look_vmid_i;
  input wire [LANES*ASID_W-1:0] look_asid_i;
  input wire [LANES-1:0] look_s1en_i;
  input wire [LANES-1:0] look_plain_i;

  // Cycle 0 checks. The store bit of the access type may come late from a
  // port.
  input wire [LANES*ACC_W-1:0] look_acc_i;
  input wire [LANES*PRIV_W-1:0] look_priv_i;
  input wire [LANES-1:0] look_sum_i;
  input wire [LANES-1:0] look_mxr_i;
  input wire [LANES-1:0] look_vsum_i;
  input wire [LANES-1:0] look_vmxr_i;

  // Cycle 1 read-out and marks
  input wire [LANES*OFFSET_W-1:0] sel_offset_i;
  output wire [LANES-1:0] sel_hit_o;
  output wire [LANES-1:0] sel_ok_o;
  output wire [LANES-1:0] sel_sure_o;
  output wire [LANES*PA_W-1:0] sel_paddr_o;
  input wire [LANES-1:0] sel_hold_i;
  input wire [LANES-1:0] mark_set_i;

  // Refill
  input wire fill_valid_i;
  input wire [L1E_W-1:0] fill_entry_i;
  input wire fill_mark_i;
  input wire fill_deferred_i;
  input wire fill_kill_i;
  output wire fill_full_o;

  // Shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  output wire inv_marked_o;

  input wire tx_commit_i;
  input wire tx_abort_i;

  // Bit i is set when any bit below i is set
  function [ENTRIES-1:0] any_below;
    input [ENTRIES-1:0] vector;
    reg [ENTRIES-1:0] seen;
    integer span;
    begin
      seen = vector << 1;
      for (span = 1; span < ENTRIES; span = span * 2) begin
        seen = seen | (seen << span);
      end
      any_below = seen;
    end
  endfunction

  // Page compare above a page size
  function page_match;
    input [VPN_W-1:0] vpn_a;
    input [VPN_W-1:0] vpn_b;
    input [PGSZ_W-1:0] size;
    begin
      page_match = (vpn_a[37:18] == vpn_b[37:18])
          && ((size == PGSZ_1G) || (vpn_a[17:9] == vpn_b[17:9]))
          && ((size == PGSZ_1G) || (size == PGSZ_2M) || (vpn_a[8:0] == vpn_b[8:0]));
    end
  endfunction

  function [PGSZ_W-1:0] larger_size;
    input [PGSZ_W-1:0] size_a;
    input [PGSZ_W-1:0] size_b;
    begin
      larger_size = (size_a > size_b) ? size_a : size_b;
    end
  endfunction

  reg  [     L1E_W-1:0] entry_q       [      0:ENTRIES-1];
  reg  [   ENTRIES-1:0] valid_q;
  reg  [   ENTRIES-1:0] mark_q;
  reg  [   ENTRIES-1:0] deferred_q;
  reg  [   ENTRIES-1:0] hit_s1_q      [        0:LANES-1];
  reg  [   ENTRIES-1:0] ok_s1_q       [        0:LANES-1];
  reg  [   ENTRIES-1:0] written_q;
  wire [   ENTRIES-1:0] hit_now       [        0:LANES-1];

  wire [   ENTRIES-1:0] look_match    [        0:LANES-1];
  wire [   ENTRIES-1:0] hit_sel       [        0:LANES-1];
  wire [   ENTRIES-1:0] hit_live      [        0:LANES-1];
  wire [   ENTRIES-1:0] inv_hit;
  wire [   ENTRIES-1:0] fill_over;
  reg  [   ENTRIES-1:0] hold;
  reg  [   ENTRIES-1:0] mark_now;
  wire [   ENTRIES-1:0] entry_ok      [        0:LANES-1];
  wire [      PA_W-1:0] entry_paddr   [0:LANES*ENTRIES-1];
  reg  [LANES*PA_W-1:0] sel_paddr;
  reg  [     LANES-1:0] sel_ok;

  wire [   ENTRIES-1:0] free_first;
  wire [   ENTRIES-1:0] victim_req;
  wire [   ENTRIES-1:0] victim_masked;
  wire [   ENTRIES-1:0] victim_gnt;
  reg  [   ENTRIES-1:0] victim_prio_q;
  wire [   ENTRIES-1:0] fill_target;
  wire [   ENTRIES-1:0] fill_changed;
  wire                  any_free;
  wire                  fill_write;
  wire                  fill_inherit;

  wire [     SDT_W-1:0] inv_type;
  wire                  inv_virt;
  wire [    VMID_W-1:0] inv_vmid;
  wire [    ASID_W-1:0] inv_asid;
  wire [     VPN_W-1:0] inv_vpn;

  wire [     VPN_W-1:0] fill_vpn;
  wire [    PGSZ_W-1:0] fill_size;

  genvar k;
  genvar lane;
  integer i;
  integer l;

  assign inv_type  = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  assign inv_virt  = inv_cmd_i[SDC_VIRT];
  assign inv_vmid  = inv_cmd_i[SDC_VMID_LSB+:VMID_W];
  assign inv_asid  = inv_cmd_i[SDC_ASID_LSB+:ASID_W];
  assign inv_vpn   = inv_cmd_i[SDC_ADDR_LSB+12+:VPN_W];

  assign fill_vpn  = fill_entry_i[L1E_VPN_LSB+:VPN_W];
  assign fill_size = fill_entry_i[L1E_SIZE_LSB+:PGSZ_W];

  // Per-entry compares
  generate
    for (k = 0; k < ENTRIES; k = k + 1) begin : g_entry
      wire [ VPN_W-1:0] vpn = entry_q[k][L1E_VPN_LSB+:VPN_W];
      wire              virt = entry_q[k][L1E_VIRT];
      wire [VMID_W-1:0] vmid = entry_q[k][L1E_VMID_LSB+:VMID_W];
      wire [ASID_W-1:0] asid = entry_q[k][L1E_ASID_LSB+:ASID_W];
      wire              is_global = entry_q[k][L1E_GLOBAL];
      wire [PGSZ_W-1:0] size = entry_q[k][L1E_SIZE_LSB+:PGSZ_W];
      wire [PGSZ_W-1:0] s1size = entry_q[k][L1E_S1SIZE_LSB+:PGSZ_W];
      wire              s1en = entry_q[k][L1E_S1EN];
      wire              inv_ctx;
      wire              inv_asid_hit;
      wire              inv_addr_hit;
      reg               inv_match;

      // Lookup keys. The context compare runs from registers beside the page
      // compare. A plain lookup must not use a translation whose A/D update
      // is only logged, because that update vanishes if the transaction aborts.
      // The port's page and a replay's page are compared apart and picked
      // last, so the port's late address sees no mux before its compare. A
      // lane with no lookup may match anything, and every reader of the hits
      // qualifies them with its stage 1 valid.
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire ctx_match = (virt == look_virt_i[lane])
            && (!virt || (vmid == look_vmid_i[lane*VMID_W+:VMID_W]))
            && (is_global || (asid == look_asid_i[lane*ASID_W+:ASID_W]))
            && (s1en == look_s1en_i[lane]);
        wire port_page = page_match(vpn, look_vpn_i[lane*VPN_W+:VPN_W], size);
        wire replay_page = page_match(vpn, look_replay_vpn_i[lane*VPN_W+:VPN_W], size);

        assign look_match[lane][k] = valid_q[k] && ctx_match
            && !(deferred_q[k] && look_plain_i[lane])
            && (look_replay_i[lane] ? replay_page : port_page);
      end

      // Checks of this entry for every lane. The checks take the cycle 0
      // keys and the address takes the cycle 1 offset, because the checks
      // need no offset and must be registered for the lane's ready. We check
      // the access both as a load and as a store and let the store bit pick
      // last, because it comes from the lookup port with most of the cycle
      // gone.
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_check
        wire [ACC_W-1:0] acc = look_acc_i[lane*ACC_W+:ACC_W];
        wire             load_s1_ok;
        wire             load_g_ok;
        wire             store_s1_ok;
        wire             store_g_ok;
        // verilator lint_off UNUSEDSIGNAL
        wire [ PA_W-1:0] store_paddr;
        // verilator lint_on UNUSEDSIGNAL

        skh_l1tlb_perm u_perm (
            .entry_i(entry_q[k]),
            .offset_i(sel_offset_i[lane*OFFSET_W+:OFFSET_W]),
            .acc_i({acc[ACC_W-1:1], 1'b0}),
            .priv_i(look_priv_i[lane*PRIV_W+:PRIV_W]),
            .virt_i(look_virt_i[lane]),
            .sum_i(look_sum_i[lane]),
            .mxr_i(look_mxr_i[lane]),
            .vsum_i(look_vsum_i[lane]),
            .vmxr_i(look_vmxr_i[lane]),
            .s1_ok_o(load_s1_ok),
            .g_ok_o(load_g_ok),
            .paddr_o(entry_paddr[lane*ENTRIES+k])
        );

        skh_l1tlb_perm u_perm_store (
            .entry_i(entry_q[k]),
            .offset_i(sel_offset_i[lane*OFFSET_W+:OFFSET_W]),
            .acc_i({acc[ACC_W-1:1], 1'b1}),
            .priv_i(look_priv_i[lane*PRIV_W+:PRIV_W]),
            .virt_i(look_virt_i[lane]),
            .sum_i(look_sum_i[lane]),
            .mxr_i(look_mxr_i[lane]),
            .vsum_i(look_vsum_i[lane]),
            .vmxr_i(look_vmxr_i[lane]),
            .s1_ok_o(store_s1_ok),
            .g_ok_o(store_g_ok),
            .paddr_o(store_paddr)
        );

        assign entry_ok[lane][k] = acc[0] ? (store_s1_ok && store_g_ok) : (load_s1_ok && load_g_ok);
      end

      // Shootdown scope
      assign inv_ctx = (virt == inv_virt) && (!inv_virt || (vmid == inv_vmid));
      assign inv_asid_hit = !is_global && (asid == inv_asid);
      assign inv_addr_hit = page_match(vpn, inv_vpn, larger_size(size, s1size));

      always @(*) begin
        case (inv_type)
          SDT_ADDR_ASID: inv_match = inv_ctx && inv_asid_hit && inv_addr_hit;
          SDT_ADDR: inv_match = inv_ctx && inv_addr_hit;
          SDT_ASID: inv_match = inv_ctx && inv_asid_hit;
          SDT_VMID: inv_match = inv_ctx;
          SDT_GPA: inv_match = virt && (vmid == inv_vmid);
          SDT_GLOBAL: inv_match = 1'b1;
          default: inv_match = 1'b0;
        endcase
      end

      assign inv_hit[k] = inv_valid_i && valid_q[k] && inv_match;

      // Same page and context as the refill
      assign fill_over[k] = valid_q[k]
          && (virt == fill_entry_i[L1E_VIRT])
          && (vmid == fill_entry_i[L1E_VMID_LSB+:VMID_W])
          && (asid == fill_entry_i[L1E_ASID_LSB+:ASID_W])
          && (is_global == fill_entry_i[L1E_GLOBAL])
          && (s1en == fill_entry_i[L1E_S1EN])
          && page_match(
          vpn, fill_vpn, larger_size(size, fill_size)
      );

      // Entry state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[k]    <= 1'b0;
          mark_q[k]     <= 1'b0;
          deferred_q[k] <= 1'b0;
        end else if (fill_changed[k]) begin
          valid_q[k]    <= !fill_kill_i;
          mark_q[k]     <= (fill_mark_i || fill_inherit) && !fill_kill_i && !tx_commit_i && !tx_abort_i;
          deferred_q[k] <= fill_deferred_i && !fill_kill_i && !tx_commit_i && !tx_abort_i;
        end else if (inv_hit[k] || (fill_write && !fill_kill_i && fill_over[k])) begin
          valid_q[k]    <= 1'b0;
          mark_q[k]     <= 1'b0;
          deferred_q[k] <= 1'b0;
        end else if (tx_abort_i) begin
          valid_q[k]    <= valid_q[k] && !deferred_q[k];
          mark_q[k]     <= 1'b0;
          deferred_q[k] <= 1'b0;
        end else if (tx_commit_i) begin
          mark_q[k]     <= 1'b0;
          deferred_q[k] <= 1'b0;
        end else if (mark_now[k]) begin
          mark_q[k] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (fill_changed[k]) begin
          entry_q[k] <= fill_entry_i;
        end
      end
    end
  endgenerate

  // Marks from cycle 1
  always @(*) begin
    hold     = {ENTRIES{1'b0}};
    mark_now = {ENTRIES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (sel_hold_i[l]) begin
        hold = hold | hit_s1_q[l];
      end
      if (mark_set_i[l]) begin
        mark_now = mark_now | hit_sel[l];
      end
    end
  end

  assign inv_marked_o = |(inv_hit & (mark_q | mark_now));

  // Refill placement. The target comes from registered state alone, so the
  // refill's own compare reaches only the few flops of the entries it
  // replaces and never the write enables of the whole array.
  assign any_free = |(~valid_q);
  assign free_first = ~valid_q & ~any_below(~valid_q);

  // An entry hit by a transactional lookup in cycle 1 may be marked at this
  // edge, so it is kept out of the victims too. We hold every entry that hit,
  // not only the one picked and also one rewritten at the last edge, so the
  // victim waits neither for the pick nor for the drop of stale hits.
  assign victim_req = valid_q & ~mark_q & ~hold;

  // Round-robin victim, in the order of skh_rr_arb. We build it from
  // log-depth prefix ORs here, because the arbiter's carry chains over 48
  // entries made a 35-level path into the priority mask.
  assign victim_masked = victim_req & victim_prio_q;
  assign victim_gnt = (|victim_masked) ? (victim_masked & ~any_below(
      victim_masked
  )) : (victim_req & ~any_below(
      victim_req
  ));

  // The entries above the grant are those above the lowest request that
  // won, so the mask comes from the same prefix ORs as the grant.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_prio_q <= {ENTRIES{1'b1}};
    end else if (fill_write && !any_free && (|victim_req)) begin
      victim_prio_q <= (|victim_masked) ? any_below(victim_masked) : any_below(victim_req);
    end
  end

  assign fill_target  = any_free ? free_first : victim_gnt;
  assign fill_full_o  = !any_free && !(|victim_req);
  assign fill_write   = fill_valid_i && !fill_full_o;
  assign fill_inherit = |(fill_over & (mark_q | mark_now));
  // With no free entry and no victim the target is empty, so the write
  // enables need not wait for fill_full_o
  assign fill_changed = {ENTRIES{fill_valid_i}} & fill_target;

  // Entries rewritten at the last edge, whose cycle 0 hits are stale. We
  // drop those hits in cycle 1 rather than at the edge, so the refill's
  // placement does not sit in front of the compare registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {ENTRIES{1'b0}};
    end else begin
      written_q <= fill_changed;
    end
  end

  // Cycle 0 hits. The page number comes late from the lookup port, so the
  // pick among several hits waits for cycle 1.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hit_s1_q[lane] <= {ENTRIES{1'b0}};
          ok_s1_q[lane]  <= {ENTRIES{1'b0}};
        end else begin
          hit_s1_q[lane] <= look_match[lane];
          ok_s1_q[lane]  <= entry_ok[lane];
        end
      end

      assign hit_now[lane] = hit_s1_q[lane] & ~written_q;

      // Cycle 1 pick, by the log-depth prefix OR. A hit whose entry a
      // shootdown or abort cleared at the edge is lost.
      assign hit_live[lane] = hit_now[lane] & valid_q;
      assign hit_sel[lane] = hit_live[lane] & ~any_below(hit_live[lane]);
      assign sel_hit_o[lane] = |hit_live[lane];

      // A sure hit has every live hit passing its checks, so the pick passes
      // too. It needs no pick and serves the lane's ready.
      assign sel_sure_o[lane] = (|hit_live[lane]) && !(|(hit_live[lane] & ~ok_s1_q[lane]));
    end
  endgenerate

  // Cycle 1 read-out of the picked entry's results
  always @(*) begin
    sel_paddr = {(LANES * PA_W) {1'b0}};
    sel_ok = {LANES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (hit_sel[l][i]) begin
          sel_paddr[l*PA_W+:PA_W] = sel_paddr[l*PA_W+:PA_W] | entry_paddr[l*ENTRIES+i];
          sel_ok[l] = sel_ok[l] | ok_s1_q[l][i];
        end
      end
    end
  end

  assign sel_paddr_o = sel_paddr;
  assign sel_ok_o = sel_ok;

endmodule
