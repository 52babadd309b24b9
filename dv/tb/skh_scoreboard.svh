// One translation lookup and its answer

typedef enum int {
  LANE_ITLB  = 0,
  LANE_DTLB0 = 1,
  LANE_DTLB1 = 2
} skh_lane_e;

class skh_lookup;
  int core;
  skh_lane_e lane;
  bit [63:0] va;
  skh_acc_e acc;
  bit tx;
  skh_ctx_t ctx;
  bit [5:0] tag;
  longint unsigned seq;
  string label;

  // What the test itself wants, checked against the reference model too
  int want_fault = -1;
  bit want_pa_set;
  bit [47:0] want_pa;
  int max_latency;

  // Context shown on ctx_i while the lookup is presented, in place of its own
  skh_ctx_t present_ctx;
  bit present_ctx_set;

  longint unsigned present_cycle;
  longint unsigned accept_cycle;
  int latency;
  bit tx_alive;
  bit [1:0] tlb_claim;
  int tx_serial;
  bit answered;
  bit [47:0] paddr;
  bit [1:0] fault;
  bit [49:0] gpa;
  bit aborted;

  function string describe();
    return $sformatf(
        "core %0d %s tag %0d va %h %s priv %0d satp %h sum %0d mxr %0d%s%s%s",
        core,
        lane.name(),
        tag,
        va,
        acc.name(),
        ctx.priv,
        ctx.satp,
        ctx.sum,
        ctx.mxr,
        ctx.virt || ctx.adue || ctx.hadue ? $sformatf(
            " v %0d vsatp %h hgatp %h ADUE %0d%0d",
            ctx.virt,
            ctx.vsatp,
            ctx.hgatp,
            ctx.adue,
            ctx.hadue
        ) : "",
        label == "" ? "" : " ",
        label
    );
  endfunction
endclass

// Checks every answer against the reference model
class skh_scoreboard;
  skh_ref_model ref_model;
  int unsigned checked;
  int unsigned faults[4];
  int unsigned answered_by_lane[3];
  int unsigned late;
  int unsigned by_latency[4];
  int max_walk_latency;

  function new(skh_ref_model model);
    ref_model = model;
  endfunction

  // Answers that page-table changes in flight allowed, and those that
  // matched only a value a change had replaced
  int unsigned windowed;
  int unsigned old_answers;

  // Answers that only an error response of the home explains, by the kind
  // of request that failed (0 a PTE read, 1 a CAS)
  int unsigned error_answers[2];

  // Plain lookups accepted and not yet answered. Their walks are the only
  // ones that may write a PTE by CAS.
  skh_lookup live[$];

  function void accepted(skh_lookup item);
    if (!item.tx) live.push_back(item);
  endfunction

  function void prune_live();
    skh_lookup keep[$];
    foreach (live[i]) if (!live[i].answered) keep.push_back(live[i]);
    live = keep;
  endfunction

  // Whether a walk for one of the live lookups may make this write now. A
  // walk may also set bits of one PTE in one CAS that the model sets in two.
  function bit write_predicted(bit [47:0] pa, bit [63:0] old, bit [63:0] value,
                               output skh_lookup by);
    prune_live();
    by = null;
    foreach (live[i]) begin
      skh_xlate_t choices[$];
      skh_ad_write_t writes[$];
      skh_lookup item;
      item = live[i];
      if (!skh_ref_model::translated(item.ctx)) continue;
      ref_model.translate_window(item.ctx, item.va, item.acc, item.accept_cycle, cycle, choices);
      writes = ref_model.window_writes;
      foreach (writes[w]) begin
        if (writes[w].pa != pa || writes[w].old != old) continue;
        for (int last = w; last < writes.size() && writes[last].pa == pa; last++) begin
          if (last > w && writes[last].old != writes[last-1].value) break;
          if (writes[last].value == value) begin
            by = item;
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Live lookups whose walks read the PTE, for the report of a write that
  // none of them predicts
  function void explain(bit [47:0] pa);
    int shown;
    shown = 0;
    foreach (live[i]) begin
      skh_walk_t  result;
      skh_xlate_t answer;
      if (!skh_ref_model::translated(live[i].ctx)) continue;
      result = ref_model.walk_as(live[i].ctx, live[i].va, live[i].acc, 1'b1);
      answer = ref_model.translate(live[i].ctx, live[i].va, live[i].acc);
      for (int r = 0; r < int'(result.reads) && r < 24; r++) begin
        if (result.read_pa[r][47:3] == pa[47:3]) begin
          $display("  live lookup accepted at cycle %0d reads it, model answer %s: %s",
                   live[i].accept_cycle, skh_fault_name(answer.fault), live[i].describe());
          shown++;
          break;
        end
      end
    end
    if (shown == 0) $display("  no live lookup reads that PTE");
  endfunction

  static function bit answer_is(skh_lookup item, skh_xlate_t model);
    if (item.fault != model.fault) return 1'b0;
    if (item.fault == FLT_NONE) return item.paddr == model.pa;
    if (item.fault == FLT_GUEST_PAGE) return item.gpa == model.gpa;
    return 1'b1;
  endfunction

  // Whether the answer is still right with every change acknowledged by
  // then applied, that is, it used no translation shot down before then
  function bit settled(skh_lookup item, longint unsigned at);
    skh_xlate_t choices[$];
    ref_model.translate_window(item.ctx, item.va, item.acc, at, at, choices);
    foreach (choices[i]) if (answer_is(item, choices[i])) return 1'b1;
    return 1'b0;
  endfunction

  function void check(skh_lookup item);
    skh_xlate_t model;
    skh_xlate_t choices[$];

    // The newest translation comes first. A lookup accepted before the
    // acknowledge of a change may still get any older one.
    ref_model.translate_window(item.ctx, item.va, item.acc, item.accept_cycle,
                               item.accept_cycle + longint'(item.latency), choices);
    if (ref_model.window_error.size() == choices.size()) begin
      bit plain_match;
      bit [1:0] error_kinds;
      plain_match = 1'b0;
      error_kinds = 2'b00;
      foreach (choices[i]) begin
        if (!answer_is(item, choices[i])) continue;
        if (ref_model.window_error[i] == 2'b00) plain_match = 1'b1;
        else if (error_kinds == 2'b00) error_kinds = ref_model.window_error[i];
      end
      if (!plain_match && error_kinds[0]) error_answers[0]++;
      if (!plain_match && error_kinds[1]) error_answers[1]++;
    end
    model = choices[0];
    if (choices.size() > 1) begin
      windowed++;
      foreach (choices[i]) begin
        if (answer_is(item, choices[i])) begin
          if (!answer_is(item, choices[0])) old_answers++;
          model = choices[i];
          break;
        end
      end
    end
    checked++;
    faults[item.fault]++;
    answered_by_lane[item.lane]++;
    if (item.latency > max_walk_latency) max_walk_latency = item.latency;
    by_latency[item.latency<=2?0 : item.latency<=8?1 : item.latency<=40?2 : 3]++;

    // The test's own intent, so a wrong model does not pass quietly
    if (item.want_fault >= 0 && int'(choices[0].fault) != item.want_fault) begin
      fail($sformatf(
           "reference model gives %s fault where the test wants %s: %s",
           skh_fault_name(
               choices[0].fault
           ),
           skh_fault_name(
               2'(item.want_fault)
           ),
           item.describe()
           ));
    end
    if (item.want_pa_set && choices[0].fault == FLT_NONE && choices[0].pa != item.want_pa) begin
      fail($sformatf(
           "reference model gives pa %h where the test wants %h: %s",
           choices[0].pa,
           item.want_pa,
           item.describe()
           ));
    end

    if (item.aborted) begin
      fail($sformatf("plain lookup answered as aborted: %s", item.describe()));
    end
    if (item.fault != model.fault) begin
      fail($sformatf(
           "fault %s (gpa %h), expected %s (pa %h): %s",
           skh_fault_name(
               item.fault
           ),
           item.gpa,
           skh_fault_name(
               model.fault
           ),
           model.pa,
           item.describe()
           ));
    end else if (item.fault == FLT_NONE && item.paddr != model.pa) begin
      fail($sformatf("pa %h, expected %h: %s", item.paddr, model.pa, item.describe()));
    end else if (item.fault == FLT_GUEST_PAGE && item.gpa != model.gpa) begin
      fail($sformatf("gpa %h, expected %h: %s", item.gpa, model.gpa, item.describe()));
    end
    if (item.fault != FLT_GUEST_PAGE && item.gpa != '0) begin
      fail($sformatf(
           "gpa %h on a %s answer: %s", item.gpa, skh_fault_name(item.fault), item.describe()));
    end
    if (item.max_latency > 0 && item.latency > item.max_latency) begin
      late++;
      fail($sformatf(
           "answered %0d cycles after acceptance, bound %0d: %s",
           item.latency,
           item.max_latency,
           item.describe()
           ));
    end
  endfunction

  function void report();
    if (windowed != 0) begin
      $display("scoreboard: %0d answers while page-table changes were in flight, %0d of them old",
               windowed, old_answers);
    end
    $display(
        "scoreboard: %0d answers checked (ITLB %0d, DTLB %0d + %0d), faults none %0d page %0d guest %0d access %0d",
        checked, answered_by_lane[0], answered_by_lane[1], answered_by_lane[2], faults[0],
        faults[1], faults[2], faults[3]);
    $display(
        "scoreboard: %0d answered within 2 cycles, %0d within 8, %0d within 40, %0d later, slowest %0d",
        by_latency[0], by_latency[1], by_latency[2], by_latency[3], max_walk_latency);
  endfunction
endclass

// Writes that the walk model does not predict, judged by a transactional
// model: a deferred A/D update of a committed transaction
class skh_pte_judge;
  virtual function bit allowed(bit [2:0] op, int src, bit [47:0] pa, bit [63:0] old,
                               bit [63:0] value);
    return 1'b0;
  endfunction
endclass

// Every PTE write that reaches memory must come from a plain walk's CAS that
// the model predicts, or from a committed transaction as the judge says
class skh_pte_guard extends skh_home_watch;
  skh_scoreboard scoreboard;
  skh_pte_judge  judge;
  int unsigned   cas_writes;
  int unsigned   other_writes;
  int unsigned   resets;

  function new(skh_scoreboard board);
    scoreboard = board;
  endfunction

  virtual function void block_write(bit [2:0] op, int src, bit [47:0] pa, bit [63:0] old,
                                    bit [63:0] value);
    skh_lookup by;
    string what;
    what = $sformatf("PTE %h from %h to %h (op %0d, core %0d)", pa, old, value, op, src);
    if (op == REQ_CAS) begin
      cas_writes++;
      if (!scoreboard.write_predicted(pa, old, value, by)) begin
        fail($sformatf("CAS of %s that no walk of a live plain lookup makes", what));
        scoreboard.explain(pa);
      end
      return;
    end
    other_writes++;
    if (judge == null || !judge.allowed(op, src, pa, old, value)) begin
      fail($sformatf("write of %s that no committed transaction made", what));
    end
  endfunction

  virtual function void block_reset();
    resets++;
    scoreboard.live.delete();
  endfunction

  function void report();
    if (cas_writes + other_writes == 0) return;
    $display(
        "PTE writes: %0d by CAS, %0d by WriteBack or snoop data, all predicted unless reported",
        cas_writes, other_writes);
  endfunction
endclass
