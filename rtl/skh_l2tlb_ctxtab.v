// L2 TLB context table
// Maps (V, VMID, ASID), and the global kind (V, VMID), to the 7-bit numbers
// that tag every L2 entry. The request of every core and the fill engine search
// it every cycle, and only the fill engine allocates. Shootdowns retire entries in the
// apply cycle, and a retired number goes to the scrubber before it is free.
module skh_l2tlb_ctxtab #(
    parameter PORTS = 4
) (
    clk,
    rst_n,
    lk_valid_i,
    lk_virt_i,
    lk_vmid_i,
    lk_asid_i,
    lk_hit_a_o,
    lk_num_a_o,
    lk_hit_g_o,
    lk_num_g_o,
    lk_stale_o,
    fl_valid_i,
    fl_virt_i,
    fl_vmid_i,
    fl_asid_i,
    fl_global_i,
    fl_allowed_i,
    fl_ok_o,
    fl_num_o,
    inv_valid_i,
    inv_cmd_i,
    scope_o,
    live_o,
    scrub_valid_o,
    scrub_num_o
);

  `include "skh_defs.vh"

  localparam NUMS = 1 << CTXN_W;

  input wire clk;
  input wire rst_n;

  // Lookup search, one port per core, a cycle ahead of bank arbitration
  input wire [PORTS-1:0] lk_valid_i;
  input wire [PORTS-1:0] lk_virt_i;
  input wire [PORTS*VMID_W-1:0] lk_vmid_i;
  input wire [PORTS*ASID_W-1:0] lk_asid_i;
  output reg [PORTS-1:0] lk_hit_a_o;
  output reg [PORTS*CTXN_W-1:0] lk_num_a_o;
  output reg [PORTS-1:0] lk_hit_g_o;
  output reg [PORTS*CTXN_W-1:0] lk_num_g_o;

  // A search of this cycle that the table's change at this edge reaches
  output reg [PORTS-1:0] lk_stale_o;

  // Fill search and allocation
  input wire fl_valid_i;
  input wire fl_virt_i;
  input wire [VMID_W-1:0] fl_vmid_i;
  input wire [ASID_W-1:0] fl_asid_i;
  input wire fl_global_i;
  input wire [CTXT_ENTRIES-1:0] fl_allowed_i;
  output wire fl_ok_o;
  output wire [CTXN_W-1:0] fl_num_o;

  // Shootdown
  input wire inv_valid_i;
  input wire [SDC_W-1:0] inv_cmd_i;
  output reg [NUMS-1:0] scope_o;

  // Number state
  output wire [NUMS-1:0] live_o;
  output wire scrub_valid_o;
  output wire [CTXN_W-1:0] scrub_num_o;

  integer e;
  integer l;
  integer n;

  `include "skh_first_set.vh"

  // Table entries
  reg [CTXT_ENTRIES-1:0] ent_valid_q;
  reg [CTXT_ENTRIES-1:0] ent_ref_q;
  reg [CTXT_ENTRIES-1:0] ent_global_q;
  reg [CTXT_ENTRIES-1:0] ent_virt_q;
  reg [VMID_W-1:0] ent_vmid_q[0:CTXT_ENTRIES-1];
  reg [ASID_W-1:0] ent_asid_q[0:CTXT_ENTRIES-1];
  reg [CTXN_W-1:0] ent_num_q[0:CTXT_ENTRIES-1];

  // Number pool: live, or retired and waiting for the scrubber, else free
  reg [NUMS-1:0] live_q;
  reg [NUMS-1:0] retired_q;

  // Command fields
  wire [SDT_W-1:0] cmd_type;
  wire cmd_virt;
  wire [VMID_W-1:0] cmd_vmid;
  wire [ASID_W-1:0] cmd_asid;
  wire cmd_global;
  wire cmd_retires;
  wire cmd_addr;

  assign cmd_type = inv_cmd_i[SDC_TYPE_LSB+:SDT_W];
  assign cmd_virt = inv_cmd_i[SDC_VIRT];
  assign cmd_vmid = inv_cmd_i[SDC_VMID_LSB+:VMID_W];
  assign cmd_asid = inv_cmd_i[SDC_ASID_LSB+:ASID_W];
  assign cmd_global = inv_valid_i && (cmd_type == SDT_GLOBAL);
  assign cmd_retires = inv_valid_i && ((cmd_type == SDT_ASID) || (cmd_type == SDT_VMID) ||
                                       (cmd_type == SDT_GPA));
  assign cmd_addr = inv_valid_i && ((cmd_type == SDT_ADDR_ASID) || (cmd_type == SDT_ADDR));

  // Shootdown match per entry
  reg [CTXT_ENTRIES-1:0] cmd_match;
  reg vm_match;

  always @(*) begin
    for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
      vm_match = (ent_virt_q[e] == cmd_virt) && (!cmd_virt || (ent_vmid_q[e] == cmd_vmid));
      case (cmd_type)
        SDT_ADDR_ASID, SDT_ASID:
        cmd_match[e] = ent_valid_q[e] && !ent_global_q[e] && vm_match &&
            (ent_asid_q[e] == cmd_asid);
        SDT_ADDR, SDT_VMID: cmd_match[e] = ent_valid_q[e] && vm_match;
        SDT_GPA: cmd_match[e] = ent_valid_q[e] && ent_virt_q[e] && (ent_vmid_q[e] == cmd_vmid);
        default: cmd_match[e] = 1'b0;
      endcase
    end
  end

  // Number bits of every entry, so each search ends in an OR over entries
  reg [CTXT_ENTRIES-1:0] num_bit[0:CTXN_W-1];
  integer b;

  always @(*) begin
    for (b = 0; b < CTXN_W; b = b + 1) begin
      for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
        num_bit[b][e] = ent_num_q[e][b];
      end
    end
  end

  // Lookup search. Each entry's reference bit is set a cycle after its hit,
  // which keeps the search off the path into the entry state.
  reg [CTXT_ENTRIES-1:0] lk_match_a[0:PORTS-1];
  reg [CTXT_ENTRIES-1:0] lk_match_g[0:PORTS-1];
  reg [CTXT_ENTRIES-1:0] lk_touch;
  reg [CTXT_ENTRIES-1:0] lk_touch_q;
  reg key_match;

  always @(*) begin
    lk_touch = {CTXT_ENTRIES{1'b0}};
    for (l = 0; l < PORTS; l = l + 1) begin
      for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
        key_match = ent_valid_q[e] && (ent_virt_q[e] == lk_virt_i[l]) &&
            (ent_vmid_q[e] == lk_vmid_i[l*VMID_W+:VMID_W]);
        lk_match_a[l][e] = key_match && !ent_global_q[e] &&
            (ent_asid_q[e] == lk_asid_i[l*ASID_W+:ASID_W]);
        lk_match_g[l][e] = key_match && ent_global_q[e];
      end
      lk_hit_a_o[l] = |lk_match_a[l];
      lk_hit_g_o[l] = |lk_match_g[l];
      for (b = 0; b < CTXN_W; b = b + 1) begin
        lk_num_a_o[l*CTXN_W+b] = |(lk_match_a[l] & num_bit[b]);
        lk_num_g_o[l*CTXN_W+b] = |(lk_match_g[l] & num_bit[b]);
      end
      if (lk_valid_i[l]) begin
        lk_touch = lk_touch | lk_match_a[l] | lk_match_g[l];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_touch_q <= {CTXT_ENTRIES{1'b0}};
    end else begin
      lk_touch_q <= lk_touch;
    end
  end

  // Fill search
  reg [CTXT_ENTRIES-1:0] fl_match;
  reg [CTXN_W-1:0] fl_found_num;

  always @(*) begin
    for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
      fl_match[e] = ent_valid_q[e] && (ent_global_q[e] == fl_global_i) &&
          (ent_virt_q[e] == fl_virt_i) && (ent_vmid_q[e] == fl_vmid_i) &&
          (fl_global_i || (ent_asid_q[e] == fl_asid_i));
    end
    for (b = 0; b < CTXN_W; b = b + 1) begin
      fl_found_num[b] = |(fl_match & num_bit[b]);
    end
  end

  // Victim inside the partition's groups. We approximate LRU with reference
  // bits: an empty entry first, then one not used since the last sweep. The
  // first entry of each pool is found in parallel and the pool chosen last,
  // so the choice does not wait for the 64-entry ORs.
  reg [CTXT_ENTRIES-1:0] allowed;
  reg [CTXT_ENTRIES-1:0] victim;
  reg has_empty;
  reg has_unref;
  reg sweep;
  // Padded picks, of which only the low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FIRST_SET_W-1:0] empty_first;
  reg [FIRST_SET_W-1:0] unref_first;
  reg [FIRST_SET_W-1:0] sweep_first;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    allowed = fl_allowed_i;
    has_empty = |(allowed & ~ent_valid_q);
    has_unref = |(allowed & ~ent_ref_q);
    empty_first = first_set({{(FIRST_SET_W - CTXT_ENTRIES) {1'b0}}, allowed & ~ent_valid_q});
    unref_first = first_set({{(FIRST_SET_W - CTXT_ENTRIES) {1'b0}}, allowed & ~ent_ref_q});
    sweep_first = first_set({{(FIRST_SET_W - CTXT_ENTRIES) {1'b0}}, allowed});
    sweep = !has_empty && !has_unref;
    if (has_empty) begin
      victim = empty_first[CTXT_ENTRIES-1:0];
    end else if (has_unref) begin
      victim = unref_first[CTXT_ENTRIES-1:0];
    end else begin
      victim = sweep_first[CTXT_ENTRIES-1:0];
    end
  end

  // Number of the entry that a fill evicts. An empty victim evicts nothing,
  // so only the other two pools matter, and we pick the number of each with
  // its own tree and choose at the end. This keeps the 64-entry search and
  // pool choice from fanning out onto every number.
  reg [CTXT_ENTRIES-1:0] unref_pool;
  reg [2*CTXT_ENTRIES-1:0] unref_any;
  reg [2*CTXT_ENTRIES-1:0] sweep_any;
  reg [CTXN_W-1:0] unref_num[0:2*CTXT_ENTRIES-1];
  reg [CTXN_W-1:0] sweep_num[0:2*CTXT_ENTRIES-1];
  reg evict_valid;
  reg [CTXN_W-1:0] evict_num;
  integer t;

  always @(*) begin
    unref_pool = allowed & ~ent_ref_q;

    // Leaves at CTXT_ENTRIES + e, node t above 2t and 2t + 1
    for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
      unref_any[CTXT_ENTRIES+e] = unref_pool[e];
      sweep_any[CTXT_ENTRIES+e] = allowed[e];
      unref_num[CTXT_ENTRIES+e] = ent_num_q[e];
      sweep_num[CTXT_ENTRIES+e] = ent_num_q[e];
    end
    for (t = CTXT_ENTRIES - 1; t >= 1; t = t - 1) begin
      unref_any[t] = unref_any[2*t] || unref_any[2*t+1];
      sweep_any[t] = sweep_any[2*t] || sweep_any[2*t+1];
      unref_num[t] = unref_any[2*t] ? unref_num[2*t] : unref_num[2*t+1];
      sweep_num[t] = sweep_any[2*t] ? sweep_num[2*t] : sweep_num[2*t+1];
    end
    unref_any[0] = 1'b0;
    sweep_any[0] = 1'b0;
    unref_num[0] = {CTXN_W{1'b0}};
    sweep_num[0] = {CTXN_W{1'b0}};

    evict_valid = !has_empty;
    evict_num = unref_any[1] ? unref_num[1] : sweep_num[1];
  end

  // Free number, and the next retired number to scrub. The scrub is sent
  // from a register, so the banks compare a registered number with every
  // entry. A number stays retired until the cycle its scrub is sent, and the
  // one being sent is not picked again. We keep the number being sent in
  // one-hot form as well, so the pick loop has no decoder in it.
  reg scrub_valid_q;
  reg [CTXN_W-1:0] scrub_num_q;
  reg [NUMS-1:0] scrub_onehot_q;
  reg [NUMS-1:0] free_pool;
  reg [NUMS-1:0] scrub_pool;
  reg [NUMS-1:0] free_first;
  reg [NUMS-1:0] scrub_first;
  reg [CTXN_W-1:0] free_num;
  reg [CTXN_W-1:0] retired_num;

  always @(*) begin
    free_pool = ~live_q & ~retired_q;
    scrub_pool = retired_q & ~scrub_onehot_q;
    free_first = first_set(free_pool);
    scrub_first = first_set(scrub_pool);
    free_num = {CTXN_W{1'b0}};
    retired_num = {CTXN_W{1'b0}};
    for (n = 0; n < NUMS; n = n + 1) begin
      if (free_first[n]) begin
        free_num = free_num | n[CTXN_W-1:0];
      end
      if (scrub_first[n]) begin
        retired_num = retired_num | n[CTXN_W-1:0];
      end
    end
  end

  // A global command clears every number and entry in its cycle, so only the
  // fill's answer waits for it, and the state below uses fl_take.
  wire fl_found;
  wire fl_take;
  wire fl_alloc;

  assign fl_found = |fl_match;
  assign fl_take = fl_valid_i && !fl_found && (|allowed) && (|free_pool);
  assign fl_alloc = fl_take && !cmd_global;
  assign fl_ok_o = fl_found || fl_alloc;
  assign fl_num_o = fl_found ? fl_found_num : free_num;

  // Searches that the table's change at this edge reaches: one that found an
  // entry that a command retires or a fill replaces, or whose key a fill adds.
  // Every other search still holds in the next cycle.
  reg fill_adds;

  always @(*) begin
    for (l = 0; l < PORTS; l = l + 1) begin
      fill_adds = (fl_virt_i == lk_virt_i[l]) && (fl_vmid_i == lk_vmid_i[l*VMID_W+:VMID_W])
          && (fl_global_i || (fl_asid_i == lk_asid_i[l*ASID_W+:ASID_W]));
      lk_stale_o[l] = cmd_global
          || (cmd_retires && (|((lk_match_a[l] | lk_match_g[l]) & cmd_match)))
          || (fl_take && (fill_adds || (|((lk_match_a[l] | lk_match_g[l]) & victim))));
    end
  end

  assign scrub_valid_o = scrub_valid_q;
  assign scrub_num_o = scrub_num_q;
  assign live_o = live_q;

  // Next number state. Each number takes an OR over the entries that hold
  // it, so retirement by 64 entries is a tree rather than a chain, and the
  // command's valid joins at the end.
  reg [CTXT_ENTRIES-1:0] owner[0:NUMS-1];
  reg [NUMS-1:0] matched;
  reg [NUMS-1:0] evicted;
  reg [NUMS-1:0] dropped;
  reg [NUMS-1:0] live_next;
  reg [NUMS-1:0] retired_next;
  reg [NUMS-1:0] scope_next;

  always @(*) begin
    for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
      for (n = 0; n < NUMS; n = n + 1) begin
        owner[n][e] = (ent_num_q[e] == n[CTXN_W-1:0]);
      end
    end
    for (n = 0; n < NUMS; n = n + 1) begin
      matched[n] = |(cmd_match & owner[n]);
      evicted[n] = evict_valid && (evict_num == n[CTXN_W-1:0]);
    end
    dropped = ({NUMS{cmd_retires}} & matched) | ({NUMS{fl_take}} & evicted);
    live_next = live_q & ~dropped;
    retired_next = (retired_q & ~scrub_onehot_q) | dropped;
    scope_next = {NUMS{cmd_addr}} & matched;
    if (fl_take) begin
      live_next = live_next | free_first;
    end
    if (cmd_global) begin
      live_next = {NUMS{1'b0}};
      retired_next = {NUMS{1'b0}};
    end
  end

  // Entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= {CTXT_ENTRIES{1'b0}};
      ent_ref_q <= {CTXT_ENTRIES{1'b0}};
      live_q <= {NUMS{1'b0}};
      retired_q <= {NUMS{1'b0}};
      scope_o <= {NUMS{1'b0}};
      scrub_valid_q <= 1'b0;
      scrub_num_q <= {CTXN_W{1'b0}};
      scrub_onehot_q <= {NUMS{1'b0}};
    end else begin
      live_q <= live_next;
      retired_q <= retired_next;
      scope_o <= scope_next;
      scrub_valid_q <= (|scrub_pool) && !cmd_global;
      scrub_num_q <= retired_num;
      scrub_onehot_q <= cmd_global ? {NUMS{1'b0}} : scrub_first;
      if (cmd_global) begin
        ent_valid_q <= {CTXT_ENTRIES{1'b0}};
        ent_ref_q   <= {CTXT_ENTRIES{1'b0}};
      end else begin
        for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
          if (fl_take && victim[e]) begin
            ent_valid_q[e] <= 1'b1;
            ent_ref_q[e]   <= 1'b1;
          end else begin
            if (cmd_retires && cmd_match[e]) begin
              ent_valid_q[e] <= 1'b0;
            end
            if (fl_take && sweep && allowed[e]) begin
              ent_ref_q[e] <= 1'b0;
            end else if (lk_touch_q[e] || (fl_valid_i && fl_match[e])) begin
              ent_ref_q[e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Entry keys
  always @(posedge clk) begin
    for (e = 0; e < CTXT_ENTRIES; e = e + 1) begin
      if (fl_take && victim[e]) begin
        ent_global_q[e] <= fl_global_i;
        ent_virt_q[e] <= fl_virt_i;
        ent_vmid_q[e] <= fl_vmid_i;
        ent_asid_q[e] <= fl_global_i ? {ASID_W{1'b0}} : fl_asid_i;
        ent_num_q[e] <= free_num;
      end
    end
  end

endmodule
