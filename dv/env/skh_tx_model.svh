// Transaction-level reference model of transactions and plain stores

// What a transactional lookup holds of its TLB until its answer
localparam bit [1:0] TLB_CLAIM_NONE = 2'd0;
localparam bit [1:0] TLB_CLAIM_PAGE = 2'd1;
localparam bit [1:0] TLB_CLAIM_FULL = 2'd2;
localparam bit [1:0] TLB_CLAIM_MAYBE = 2'd3;

// One load of a transaction: what the transaction itself had stored to those
// bytes when the load was taken, and the value it got
class skh_tx_read;
  bit [47:0] pa;
  bit [7:0] mask;
  bit [63:0] own_data;
  bit [7:0] own_mask;
  bit [63:0] value;
  bit has_value;
endclass

// One attempt of a transaction
class skh_tx_rec;
  int core;
  int serial;
  longint unsigned begin_cycle;
  longint unsigned end_cycle;
  bit ending;

  // Read set by set, write set with the bytes written
  bit [41:0] rset[16][$];
  bit in_rset[bit [41:0]];
  bit [511:0] wdata[bit [41:0]];
  bit [63:0] wmask[bit [41:0]];
  longint unsigned answered_cycle[bit [41:0]];
  skh_tx_read reads[$];

  // Marked translations by TLB. A page counts from the lookup's accept, and
  // a fault answer drops it again unless a translation of the page came back.
  bit dtlb_pages[bit [51:0]];
  bit itlb_pages[bit [51:0]];
  int page_lookups[bit [52:0]];
  bit page_translated[bit [52:0]];
  bit page_stored[bit [52:0]];

  // Lookups that may need an entry while their TLB is full of marks
  int full_waits;

  // Predicted abort: certain, or only possible because of a race
  bit [3:0] reason;
  bit [7:0] code;
  bit possible[ABR_COUNT];
  int abort_depth;
  bit [7:0] explicit_code;
  bit observed;
  bit committed;
  longint unsigned commit_cycle;
  longint unsigned abort_cycle;

  // Token holder for this attempt: surely, or only if the grant was still there
  bit holder;
  bit holder_maybe;

  // Suspensions of this attempt, whether it aborted while suspended, and
  // whether a refused request predicted its abort
  int suspensions;
  bit aborted_suspended;
  bit refused_abort;

  // PTEs whose A/D update a transactional lookup may have logged, by word
  // with the cycle of the first such lookup, those that may get D, and their lines
  longint unsigned ad_words[bit [44:0]];
  bit ad_dirty[bit [44:0]];
  bit ad_lines[bit [41:0]];

  function bit written(bit [41:0] line);
    return wdata.exists(line);
  endfunction
endclass

class skh_tx_model;
  skh_mem mem;
  int cores;

  // Architectural memory: the home's copy until a modeled writer touches a line
  skh_mem gold;
  bit touched[bit [41:0]];

  // Set for directed tests: a snoop that hits a line whose access was already
  // answered, before END, is a certain conflict
  bit strict = 1'b1;
  int read_sets = RSET_SETS;
  int read_ways = RSET_WAYS;
  int write_lines = WSET_LINES;
  int dtlb_entries = DTLB_ENTRIES;
  int itlb_entries = ITLB_ENTRIES;

  int depth[MAX_CORES];
  bit end_presented[MAX_CORES];
  skh_tx_rec current[MAX_CORES];

  // Recent snoops, so an insert that races one is allowed to conflict
  bit [41:0] recent_line[$];
  int recent_src[$];
  bit [1:0] recent_op[$];
  longint unsigned recent_cycle[$];
  int race_cycles = 8;
  int unsigned operations;
  skh_tx_rec last[MAX_CORES];
  int serial[MAX_CORES];

  int unsigned commits[MAX_CORES];

  // Suspended transactions. Transactional requests are refused from the
  // cycle after SUSPEND up to and including the RESUME cycle. The context
  // key is {V, VMID}.
  bit suspended[MAX_CORES];
  longint unsigned suspend_cycle[MAX_CORES];
  bit [14:0] suspend_key[MAX_CORES];
  bit resume_seen[MAX_CORES];
  longint unsigned resume_cycle[MAX_CORES];

  // Suspended-abort flag and the key it holds
  bit abort_flag[MAX_CORES];
  bit [14:0] flag_key[MAX_CORES];
  bit abort_seen[MAX_CORES];
  longint unsigned abort_seen_cycle[MAX_CORES];

  // A guest-page fault of a transactional lookup aborts only with CTRL.GPF_SUSPEND clear
  bit gpf_suspend;
  int unsigned suspends[MAX_CORES];
  int unsigned resumes_aborted[MAX_CORES];
  int unsigned refusals[MAX_CORES];

  // Committed transactions by core, oldest first. Their lines can drain long
  // after the core has begun others.
  skh_tx_rec committed_recs[MAX_CORES][$];
  int unsigned aborts[MAX_CORES][ABR_COUNT];

  // Serialization token. A core's count of conflict aborts saturates and is
  // cleared only by a commit, so once at the threshold the core asks again at
  // each conflict abort that counts.
  int token_threshold = int'(DEF_TOK_THR);
  int grant_timeout = int'(DEF_GRANT_TO);

  // Cycles of doubt about a BEGIN near the end of the grant's visibility,
  // for runs with short timeouts. The abort event and the request, and the
  // BEGIN and its look at the grant, are a cycle or two apart.
  int grant_slack;
  int conflict_count[MAX_CORES];

  // TOKEN_THRESHOLD rewrites under traffic. An abort judged around the write
  // may see either value, and after a raise the count of a core that had
  // reached the old value may have saturated there or gone on counting, so
  // the model keeps the unsaturated run as well.
  int conflict_run[MAX_CORES];
  int token_threshold_old = -1;
  longint unsigned token_threshold_until;
  int unsigned token_hints_either;

  // Conflict aborts of a BEGIN that may or may not have held the token, and
  // so may or may not have been counted
  int conflict_maybe[MAX_CORES];
  bit token_requested[MAX_CORES];
  longint unsigned token_request_cycle[MAX_CORES];
  int unsigned token_requests[MAX_CORES];
  int unsigned holder_attempts[MAX_CORES];
  int unsigned checked_reads;
  int unsigned plain_checked;
  int unsigned lost_lines;
  int unsigned errors;
  int error_limit = 20;

  function new(skh_mem memory, int core_count);
    mem   = memory;
    cores = core_count;
    gold  = new();
  endfunction

  function void flag(string message);
    errors++;
    $error("tx model: %s", message);
    if (errors >= error_limit) $fatal(1, "tx model: stopping after %0d errors", errors);
  endfunction

  static function bit [7:0] size_mask(bit [47:0] pa, int size_log2);
    bit [7:0] ones;
    ones = 8'((32'd1 << (1 << size_log2)) - 1);
    return ones << pa[2:0];
  endfunction

  static function bit retry_hint(bit [3:0] reason, bit [7:0] code);
    case (reason)
      ABR_CONFLICT, ABR_SHOOTDOWN, ABR_AD_CONFLICT, ABR_SUSPEND: return 1'b1;
      ABR_EXPLICIT: return code[7];
      default: return 1'b0;
    endcase
  endfunction

  // Architectural memory
  function void touch(bit [41:0] line);
    if (touched.exists(line)) return;
    touched[line] = 1'b1;
    gold.write_line({line, 6'b0}, mem.read_line({line, 6'b0}), '1);
  endfunction

  function bit [63:0] gold_word(bit [47:0] pa);
    touch(pa[47:6]);
    return gold.read64(pa);
  endfunction

  // The test sets a starting value in both copies
  function void preset(bit [47:0] pa, bit [63:0] value);
    touch(pa[47:6]);
    gold.write64(pa, value);
    mem.write64(pa, value);
  endfunction

  function bit alive(int core);
    return current[core] != null && current[core].reason == ABR_NONE && depth[core] > 0;
  endfunction

  // Abort predictions
  function void predict_abort(int core, bit [3:0] reason, bit [7:0] code, longint unsigned now);
    skh_tx_rec rec;
    rec = current[core];
    if (rec == null || rec.reason != ABR_NONE) return;
    rec.reason = reason;
    rec.code = code;
    rec.abort_cycle = now;
    rec.abort_depth = depth[core];
    depth[core] = 0;
  endfunction

  // An ABORT taken while another abort is predicted but not yet seen may land first
  function void allow_explicit(int core, bit [7:0] code);
    if (current[core] == null) return;
    current[core].possible[ABR_EXPLICIT] = 1'b1;
    current[core].explicit_code = code;
  endfunction

  function void allow_abort(int core, bit [3:0] reason);
    if (current[core] != null) current[core].possible[reason] = 1'b1;
  endfunction

  function bit abort_pending(int core);
    return current[core] != null && current[core].reason != ABR_NONE && !current[core].observed;
  endfunction

  function bit [3:0] predicted_reason(int core);
    return current[core] == null ? ABR_NONE : current[core].reason;
  endfunction

  function bit racing(int core);
    if (!alive(core)) return 1'b0;
    foreach (current[core].possible[r]) if (current[core].possible[r]) return 1'b1;
    return 1'b0;
  endfunction

  static function bit [14:0] context_key(bit [200:0] ctx);
    return {ctx[CTX_VIRT], ctx[CTX_HGATP_LSB+44+:14]};
  endfunction

  // A transactional lookup or access of a suspended transaction is refused
  function bit refuses(int core, longint unsigned now);
    if (suspended[core] && now > suspend_cycle[core]) return 1'b1;
    return resume_seen[core] && now == resume_cycle[core];
  endfunction

  // A refused request aborts the transaction with the suspend-rule reason,
  // the first one only
  function void refused(int core, longint unsigned now);
    refusals[core]++;
    if (alive(core)) begin
      predict_abort(core, ABR_SUSPEND, 8'h00, now);
      current[core].refused_abort = 1'b1;
    end
  endfunction

  // Operation accepted at the port. Returns the answer, and a second one
  // when a racing conflict may land first. key is the {V, VMID} of the
  // core's context in the cycle the operation was taken.
  function void operation(int core, bit [TXOP_W-1:0] op, bit [7:0] code, longint unsigned now,
                          output bit [1:0] status, output bit [2:0] new_depth,
                          output bit alternative, output bit [1:0] alt_status,
                          output bit [2:0] alt_depth, input bit [14:0] key = '0);
    skh_tx_rec rec;
    bit abort_now;
    rec = current[core];
    operations++;
    alternative = racing(core);
    alt_status  = TXST_NOT_IN_TX;
    alt_depth   = '0;
    abort_now   = abort_seen[core] && abort_seen_cycle[core] == now;

    // SUSPEND and RESUME in the cycle of an abort
    if ((op == TXOP_SUSPEND || op == TXOP_RESUME) && abort_now) begin
      status = TXST_ABORTED;
      new_depth = 0;
      alternative = 1'b0;
      suspended[core] = 1'b0;

      // A SUSPEND of a transaction already suspended records nothing, so
      // the flag keeps the key of the first SUSPEND
      if (op == TXOP_RESUME) abort_flag[core] = 1'b0;
      else if (rec == null || !rec.aborted_suspended) begin
        abort_flag[core] = 1'b1;
        flag_key[core] = key;
      end
      return;
    end

    // Every operation but ABORT and RESUME leaves a suspended transaction as it is
    if (suspended[core] && op != TXOP_ABORT && op != TXOP_RESUME) begin
      status = TXST_SUSPENDED;
      new_depth = 3'(depth[core]);
      alt_status = TXST_ABORTED;
      alt_depth = 0;
      return;
    end

    case (op)
      TXOP_BEGIN: begin
        if (depth[core] == 0) begin
          rec = new();
          rec.core = core;
          rec.serial = serial[core]++;
          rec.begin_cycle = now;
          rec.reason = ABR_NONE;
          end_presented[core] = 1'b0;
          if (current[core] != null) last[core] = current[core];
          current[core] = rec;
          depth[core] = 1;
          status = TXST_OK;
          new_depth = 1;
        end else if (depth[core] < MAX_DEPTH) begin
          depth[core]++;
          status = TXST_OK;
          new_depth = 3'(depth[core]);
          alt_status = TXST_ABORTED;
          alt_depth = 0;
        end else begin
          predict_abort(core, ABR_NESTING, 8'h00, now);
          status = TXST_ABORTED;
          new_depth = 0;
          alt_status = TXST_OK;
          alt_depth = 1;
        end
      end
      TXOP_END: begin
        if (depth[core] == 0) begin
          status = TXST_NOT_IN_TX;
          new_depth = 0;
        end else if (depth[core] > 1) begin
          depth[core]--;
          status = TXST_OK;
          new_depth = 3'(depth[core]);
        end else begin
          rec.ending = 1'b1;
          rec.end_cycle = now;
          status = TXST_OK;
          new_depth = 0;
          alt_status = TXST_ABORTED;
        end
      end
      TXOP_ABORT: begin
        if (depth[core] == 0) begin
          status = TXST_NOT_IN_TX;
          new_depth = 0;
          abort_flag[core] = 1'b0;
        end else if (alternative) begin
          rec.possible[ABR_EXPLICIT] = 1'b1;
          rec.explicit_code = code;
          depth[core] = 0;
          status = TXST_OK;
          new_depth = 0;
        end else begin
          predict_abort(core, ABR_EXPLICIT, code, now);
          status = TXST_OK;
          new_depth = 0;
        end
        if (suspended[core]) begin
          suspended[core] = 1'b0;
          abort_flag[core] = 1'b0;
        end
      end
      TXOP_SUSPEND: begin
        if (depth[core] == 0) begin
          status = TXST_NOT_IN_TX;
          new_depth = 0;
        end else begin
          suspended[core] = 1'b1;
          suspend_cycle[core] = now;
          suspend_key[core] = key;
          suspends[core]++;
          rec.suspensions++;

          // The token goes back at once, and the transaction runs on as a
          // non-holder after RESUME
          rec.holder = 1'b0;
          rec.holder_maybe = 1'b0;
          status = TXST_OK;
          new_depth = 3'(depth[core]);
          alt_status = TXST_ABORTED;
          alt_depth = 0;
        end
      end
      TXOP_RESUME: begin
        if (suspended[core]) begin
          suspended[core] = 1'b0;
          resume_seen[core] = 1'b1;
          resume_cycle[core] = now;
          if (key == suspend_key[core]) begin
            status = TXST_OK;
            new_depth = 3'(depth[core]);
            alt_status = TXST_ABORTED;
            alt_depth = 0;
          end else begin
            predict_abort(core, ABR_SUSPEND, 8'h00, now);
            status = TXST_NOT_IN_TX;
            new_depth = 0;
            alternative = 1'b0;
          end
        end else if (depth[core] == 0) begin
          status = abort_flag[core] && flag_key[core] == key ? TXST_ABORTED : TXST_NOT_IN_TX;
          new_depth = 0;
          if (status == TXST_ABORTED) resumes_aborted[core]++;
        end else begin
          status = TXST_NOT_IN_TX;
          new_depth = 3'(depth[core]);
        end
        abort_flag[core] = 1'b0;
      end
      default: begin
        status = TXST_OK;
        new_depth = 3'(depth[core]);
        alt_status = TXST_OK;
      end
    endcase
  endfunction

  // END answered OK at depth 0: the commit point has passed
  function void committed(int core, longint unsigned now);
    skh_tx_rec rec;
    rec = current[core];
    if (rec == null || !rec.ending) begin
      flag($sformatf("core %0d: commit answered with no END of a transaction pending", core));
      return;
    end
    if (rec.reason != ABR_NONE) begin
      flag($sformatf(
           "core %0d: transaction %0d committed, the model predicted abort reason %0d",
           core,
           rec.serial,
           rec.reason
           ));
    end
    depth[core] = 0;
    rec.ending = 1'b0;
    rec.committed = 1'b1;
    rec.commit_cycle = now;
    conflict_count[core] = 0;
    conflict_run[core] = 0;
    conflict_maybe[core] = 0;

    // Every read must match memory at the commit point, with the
    // transaction's own earlier stores on top
    foreach (rec.reads[i]) begin
      skh_tx_read read;
      bit [63:0] expected;
      read = rec.reads[i];
      if (!read.has_value) begin
        flag($sformatf(
             "core %0d transaction %0d committed with its read of %h unanswered",
             core,
             rec.serial,
             read.pa
             ));
        continue;
      end
      expected = gold_word(read.pa);
      for (int b = 0; b < 8; b++) begin
        if (read.own_mask[b]) expected[b*8+:8] = read.own_data[b*8+:8];
      end
      checked_reads++;
      for (int b = 0; b < 8; b++) begin
        if (read.mask[b] && read.value[b*8+:8] != expected[b*8+:8]) begin
          flag($sformatf(
               "core %0d transaction %0d: read of %h gave %h, memory at commit holds %h (bytes %b)",
               core,
               rec.serial,
               read.pa,
               read.value,
               expected,
               read.mask
               ));
          break;
        end
      end
    end

    // Then its writes take effect together
    foreach (rec.wdata[line]) begin
      touch(line);
      gold.write_line({line, 6'b0}, rec.wdata[line], rec.wmask[line]);
    end
    commits[core]++;
    committed_recs[core].push_back(rec);
  endfunction

  // END answered aborted
  function void end_aborted(int core);
    if (current[core] != null) current[core].ending = 1'b0;
    depth[core] = 0;
  endfunction

  // Abort event at the port
  function void abort_event(int core, bit [3:0] reason, bit [7:0] code, bit retry, bit token,
                            longint unsigned now);
    skh_tx_rec rec;
    rec = current[core];
    if (rec == null || rec.observed || rec.committed) begin
      flag($sformatf("core %0d: abort event (reason %0d) with no transaction to abort", core, reason
           ));
      return;
    end
    if (reason == ABR_EXPLICIT && rec.possible[ABR_EXPLICIT] && rec.reason != ABR_EXPLICIT) begin
      if (code != rec.explicit_code) begin
        flag($sformatf(
             "core %0d: explicit abort with code %h, the ABORT carried %h",
             core,
             code,
             rec.explicit_code
             ));
      end
      rec.reason = reason;
      rec.code   = code;
    end else if (rec.reason != ABR_NONE && reason != rec.reason && reason != ABR_EXPLICIT &&
                 reason < ABR_COUNT && rec.possible[reason]) begin
      // A racing abort allowed earlier (a shootdown of a marked entry, say)
      // can be taken before the predicted one, and then the first one counts.
      rec.reason = reason;
      rec.code   = code;
    end else if (rec.reason != ABR_NONE) begin
      if (reason != rec.reason || (reason == ABR_EXPLICIT && code != rec.code)) begin
        flag($sformatf(
             "core %0d transaction %0d: abort reason %0d code %h, predicted reason %0d code %h",
             core,
             rec.serial,
             reason,
             code,
             rec.reason,
             rec.code
             ));
      end
    end else if (reason < ABR_COUNT && rec.possible[reason]) begin
      rec.reason = reason;
      rec.code   = code;
    end else begin
      flag($sformatf(
           "cycle %0d core %0d transaction %0d: abort reason %0d that the model cannot explain",
           now,
           core,
           rec.serial,
           reason
           ));
      rec.reason = reason;
    end
    if (reason != ABR_EXPLICIT && code != 8'h00) begin
      flag($sformatf("core %0d: abort reason %0d carries code %h", core, reason, code));
    end
    if (retry != retry_hint(reason, code)) begin
      flag($sformatf(
           "core %0d: abort reason %0d code %h with retry hint %0d", core, reason, code, retry));
    end
    token_event(core, rec, reason, token, now);

    // A suspended transaction that aborts for any reason but ABORT sets the flag
    abort_seen[core] = 1'b1;
    abort_seen_cycle[core] = now;
    if (suspended[core]) begin
      suspended[core] = 1'b0;
      rec.aborted_suspended = 1'b1;
      if (reason != ABR_EXPLICIT) begin
        abort_flag[core] = 1'b1;
        flag_key[core] = suspend_key[core];
      end
    end else if (reason == ABR_SUSPEND && rec.refused_abort) begin
      // A request refused in the RESUME cycle aborts the transaction that
      // RESUME ran again, and still sets the flag
      abort_flag[core] = 1'b1;
      flag_key[core] = suspend_key[core];
    end
    rec.observed = 1'b1;
    rec.abort_cycle = now;
    rec.ending = 1'b0;
    depth[core] = 0;
    if (reason < ABR_COUNT) aborts[core][reason]++;
  endfunction

  // Token hint of an abort event. Only a non-holder's conflict abort counts,
  // and it requests the token once the count has reached the threshold. When
  // the grant may have been withdrawn before the BEGIN, either hint is right.
  function void token_event(int core, skh_tx_rec rec, bit [3:0] reason, bit token,
                            longint unsigned now);
    bit counted;
    bit want;
    counted = reason == ABR_CONFLICT && !rec.holder && !rec.holder_maybe;
    if (counted && conflict_count[core] < token_threshold) conflict_count[core]++;
    if (counted && conflict_run[core] < 255) conflict_run[core]++;
    want = counted && token_threshold != 0 && conflict_count[core] >= token_threshold;
    if (reason == ABR_CONFLICT && rec.holder_maybe) begin
      want = token;
      if (token) begin
        conflict_count[core] = token_threshold;
        if (conflict_run[core] < 255) conflict_run[core]++;
        if (conflict_run[core] < token_threshold) conflict_run[core] = token_threshold;
      end else if (conflict_maybe[core] < 255) begin
        conflict_maybe[core]++;
      end
    end
    if (counted && token != want && token_either(core, now, token)) begin
      token_hints_either++;
      if (token) begin
        conflict_count[core] = token_threshold;
        if (conflict_run[core] < token_threshold) conflict_run[core] = token_threshold;
      end else begin
        if (conflict_count[core] >= token_threshold) conflict_count[core] = token_threshold - 1;
        if (conflict_run[core] >= token_threshold) conflict_run[core] = conflict_count[core];
      end
      conflict_maybe[core] = 0;
      want = token;
    end
    if (token != want) begin
      flag($sformatf(
           "core %0d: abort reason %0d with token hint %0d after %0d conflict aborts, threshold %0d%s",
           core, reason, token, conflict_count[core], token_threshold,
           rec.holder ? ", as the holder" : ""));
    end
    if (token) begin
      token_requested[core] = 1'b1;
      token_request_cycle[core] = now;
      token_requests[core]++;
    end
  endfunction

  // Either hint is right for a counted conflict abort when the saturated and
  // the unsaturated count disagree, when earlier aborts may have counted, or
  // when the abort may have been judged with the threshold before the last
  // rewrite
  function bit token_either(int core, longint unsigned now, bit token);
    if (token_threshold != 0 && token == (conflict_run[core] >= token_threshold)) return 1'b1;
    if (token_threshold != 0 && token && conflict_maybe[core] > 0 &&
        conflict_run[core] + conflict_maybe[core] >= token_threshold) begin
      return 1'b1;
    end
    if (token_threshold_old >= 0 && now <= token_threshold_until) begin
      bit old_want;
      old_want = token_threshold_old != 0 && (conflict_run[core] >= token_threshold_old ||
                                              conflict_count[core] >= token_threshold_old);
      if (token == old_want) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A TOKEN_THRESHOLD write that completed in cycle now. A request made
  // before a write of 0 may be dropped, so its BEGIN is not sure to hold the
  // token.
  function void threshold_written(int value, longint unsigned now, int window);
    token_threshold_old = token_threshold;
    token_threshold = value;
    token_threshold_until = now + longint'(window);
    for (int c = 0; c < cores; c++) begin
      if (conflict_count[c] > value) conflict_count[c] = value;
      if (value == 0 && token_requested[c]) token_request_cycle[c] = 0;
    end
  endfunction

  // BEGIN at depth 0 taken. After a token request it waited for the grant,
  // which it surely used if it was presented within the grant timeout of the
  // request.
  function void begin_taken(int core, longint unsigned presented, longint unsigned now);
    skh_tx_rec rec;
    rec = current[core];
    if (rec == null || !token_requested[core]) return;
    token_requested[core] = 1'b0;
    if (presented + longint'(grant_slack) < token_request_cycle[core] + longint'(grant_timeout)) begin
      rec.holder = 1'b1;
      holder_attempts[core]++;
    end else begin
      rec.holder_maybe = 1'b1;
    end
  endfunction

  // A GRANT_TIMEOUT write that lowers the timeout can withdraw the grant that
  // a BEGIN taken earlier still waits for, and that BEGIN then runs without
  // the token. We cannot tell from the ports whether it still waits, so every
  // sure holder becomes a possible one.
  function void grant_timeout_lowered_now();
    for (int c = 0; c < cores; c++) begin
      if (current[c] != null && current[c].holder) begin
        current[c].holder = 1'b0;
        current[c].holder_maybe = 1'b1;
      end
    end
  endfunction

  function bit holds_token(int core);
    return alive(core) && (current[core].holder || current[core].holder_maybe);
  endfunction

  // Transactional access accepted at the port
  function skh_tx_read access (int core, bit store, bit [47:0] pa, int size_log2, bit [63:0] wdata,
                               bit [7:0] mask, longint unsigned now);
    skh_tx_rec rec;
    bit [41:0] line;
    skh_tx_read read;
    rec  = current[core];
    line = pa[47:6];
    if (!alive(core)) return null;
    insert_race(core, line, store, now);
    if (!store) begin
      if (!rec.in_rset.exists(line)) begin
        int set;
        set = int'(line) % read_sets;
        if (rec.rset[set].size() == read_ways) begin
          predict_abort(core, ABR_READ_CAP, 8'h00, now);
          return null;
        end
        rec.rset[set].push_back(line);
        rec.in_rset[line] = 1'b1;
      end
      read = new();
      read.pa = {pa[47:3], 3'b000};
      read.mask = size_mask(pa, size_log2);
      read.own_mask = '0;
      read.own_data = '0;
      if (rec.written(line)) begin
        read.own_mask = rec.wmask[line][pa[5:3]*8+:8];
        read.own_data = rec.wdata[line][pa[5:3]*64+:64];
      end
      rec.reads.push_back(read);
      return read;
    end
    if (!rec.written(line)) begin
      if (rec.wdata.num() == write_lines) begin
        predict_abort(core, ABR_WRITE_CAP, 8'h00, now);
        return null;
      end
      rec.wdata[line] = '0;
      rec.wmask[line] = '0;
    end
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) begin
        rec.wdata[line][(pa[5:3]*8+b)*8+:8] = wdata[b*8+:8];
        rec.wmask[line][pa[5:3]*8+b] = 1'b1;
      end
    end
    return null;
  endfunction

  // A snoop after the answer of an access sees its line
  function void access_answered(int core, bit [47:0] pa, longint unsigned now);
    if (alive(core) && !current[core].answered_cycle.exists(pa[47:6])) begin
      current[core].answered_cycle[pa[47:6]] = now;
    end
  endfunction

  // An insert that lands while a snoop to its line is under way may conflict
  function void insert_race(int core, bit [41:0] line, bit store, longint unsigned now);
    while (recent_cycle.size() > 0 && recent_cycle[0] + longint'(race_cycles) < now) begin
      void'(recent_line.pop_front());
      void'(recent_src.pop_front());
      void'(recent_op.pop_front());
      void'(recent_cycle.pop_front());
    end
    foreach (recent_line[i]) begin
      if (recent_line[i] != line || recent_src[i] == core) continue;
      if (recent_op[i] == SNP_UNIQUE || (recent_op[i] == SNP_SHARED && store)) begin
        allow_abort(core, ABR_CONFLICT);
      end
    end
  endfunction

  // Snoop sent to the block by the home. Only a core's own write-set
  // ReadUnique (own_unique) is exempt from its read-set and speculative checks.
  // A written line is surely speculative only once the home has granted the
  // core's ReadUnique (holder); before that the block may or may not judge it.
  function void snoop(bit [1:0] op, bit [41:0] line, int src, bit own_unique, int holder,
                      longint unsigned now);
    recent_line.push_back(line);
    recent_src.push_back(own_unique ? src : -1);
    recent_op.push_back(op);
    recent_cycle.push_back(now);
    for (int c = 0; c < cores; c++) begin
      skh_tx_rec rec;
      bit hit_read;
      bit hit_write;
      bit conflict;
      bit certain;
      if (!alive(c) || (src == c && own_unique)) continue;
      rec = current[c];
      hit_read = rec.in_rset.exists(line);
      hit_write = rec.written(line) || (rec.ending || end_presented[c]) && rec.ad_lines.exists(line);
      conflict = (op == SNP_UNIQUE && (hit_read || hit_write)) || (op == SNP_SHARED && hit_write);
      if (!conflict) continue;
      certain = strict && !rec.holder && !rec.holder_maybe && !rec.ending && !end_presented[c] &&
          rec.answered_cycle.exists(line) &&
          rec.answered_cycle[line] < now && (holder == c || op == SNP_UNIQUE && hit_read);
      if (certain) predict_abort(c, ABR_CONFLICT, 8'h00, now);
      else allow_abort(c, ABR_CONFLICT);
    end
  endfunction

  // A ReadUnique answered with an error aborts only the transaction that sent it
  function void unique_error(int core, bit [41:0] line, longint unsigned arrive_cycle);
    skh_tx_rec rec;
    rec = current[core];
    if (!alive(core) || !rec.written(line) || arrive_cycle < rec.begin_cycle) return;
    if (strict) predict_abort(core, ABR_MEM_ERROR, 8'h00, arrive_cycle);
    else allow_abort(core, ABR_MEM_ERROR);
  endfunction

  // Transactional lookups. Returns whether the transaction was alive, and in
  // claim what the lookup may take of its TLB until it is answered.
  function bit lookup(int core, bit itlb, bit store, bit [63:0] va, longint unsigned now,
                      output bit [1:0] claim);
    skh_tx_rec rec;
    bit [51:0] page;
    bit [52:0] key;
    bit known;
    bit full;
    claim = TLB_CLAIM_NONE;
    rec = current[core];
    if (!alive(core)) return 1'b0;
    page = va[63:12];
    key = {itlb, page};
    known = itlb ? rec.itlb_pages.exists(page) : rec.dtlb_pages.exists(page);
    full = itlb ? rec.itlb_pages.num() == itlb_entries : rec.dtlb_pages.num() == dtlb_entries;

    // A lookup answered with a fault takes no entry, so the capacity abort
    // is predicted only when the answer comes back without one
    if (!known && full) begin
      rec.full_waits++;
      allow_abort(core, ABR_TLB_CAP);
      claim = TLB_CLAIM_FULL;
      return 1'b1;
    end

    // A store to a page marked by loads alone can fail the D check of that
    // entry and refill, and the refill needs an entry of its own
    if (known && full && store && !rec.page_stored.exists(key)) begin
      rec.full_waits++;
      allow_abort(core, ABR_TLB_CAP);
      claim = TLB_CLAIM_MAYBE;
      return 1'b1;
    end

    if (!known) begin
      if (itlb) rec.itlb_pages[page] = 1'b1;
      else rec.dtlb_pages[page] = 1'b1;
    end
    if (!rec.page_lookups.exists(key)) rec.page_lookups[key] = 0;
    rec.page_lookups[key]++;
    claim = TLB_CLAIM_PAGE;
    return 1'b1;
  endfunction

  // Answer of a transactional lookup that lookup() took in transaction rec_serial
  function void lookup_answered(int core, int rec_serial, bit itlb, bit store, bit [63:0] va,
                                bit [1:0] claim, bit [1:0] fault, bit aborted,
                                longint unsigned now);
    skh_tx_rec rec;
    bit [52:0] key;
    bit translated;
    rec = current[core];
    if (claim == TLB_CLAIM_NONE || rec == null || rec.serial != rec_serial) return;
    key = {itlb, va[63:12]};
    translated = !aborted && fault == FLT_NONE;
    if (translated && store) rec.page_stored[key] = 1'b1;

    // A page beyond a full TLB aborts once translated. A store that may
    // have refilled explains an aborted answer, and a hit leaves no doubt.
    if (claim == TLB_CLAIM_FULL || claim == TLB_CLAIM_MAYBE) begin
      rec.full_waits--;
      if (aborted && alive(core) || translated && claim == TLB_CLAIM_FULL) begin
        predict_abort(core, ABR_TLB_CAP, 8'h00, now);
      end else if (rec.full_waits == 0 && rec.reason != ABR_TLB_CAP) begin
        rec.possible[ABR_TLB_CAP] = 1'b0;
      end
      return;
    end

    rec.page_lookups[key]--;
    if (translated) rec.page_translated[key] = 1'b1;
    else if (fault != FLT_NONE && rec.page_lookups[key] == 0 &&
             !rec.page_translated.exists(key)) begin
      if (itlb) rec.itlb_pages.delete(va[63:12]);
      else rec.dtlb_pages.delete(va[63:12]);
    end
  endfunction

  function void lookup_fault(int core, longint unsigned now, bit [1:0] fault = FLT_PAGE);
    if (gpf_suspend && fault == FLT_GUEST_PAGE) return;
    if (alive(core)) predict_abort(core, ABR_FAULT, 8'h00, now);
  endfunction

  // Deferred A/D updates. A PTE that a transactional lookup may have logged
  // joins the write set at END.
  function void ad_lookup(int core, bit [47:0] pte_pa, longint unsigned now, bit dirty);
    skh_tx_rec rec;
    rec = current[core];
    if (!alive(core)) return;
    if (!rec.ad_words.exists(pte_pa[47:3])) rec.ad_words[pte_pa[47:3]] = now;
    if (dirty) rec.ad_dirty[pte_pa[47:3]] = 1'b1;
    rec.ad_lines[pte_pa[47:6]] = 1'b1;
  endfunction

  // A PTE changed in memory after a live transaction may have logged it, so
  // its compare at END may fail
  function void ad_changed(bit [47:0] pte_pa, longint unsigned now);
    for (int c = 0; c < cores; c++) begin
      if (!alive(c) || !current[c].ad_words.exists(pte_pa[47:3])) continue;
      if (current[c].ad_words[pte_pa[47:3]] <= now) allow_abort(c, ABR_AD_CONFLICT);
    end
  endfunction

  // Plain accesses of the data caches
  function void plain_store(int core, bit [47:0] pa, bit [63:0] wdata, bit [7:0] mask,
                            longint unsigned now);
    bit [63:0] word;
    word = gold_word(pa);
    for (int b = 0; b < 8; b++) if (mask[b]) word[b*8+:8] = wdata[b*8+:8];
    gold.write64(pa, word);
  endfunction

  function void plain_load(int core, bit [47:0] pa, bit [7:0] mask, bit [63:0] value, string label);
    bit [63:0] expected;
    expected = gold_word(pa);
    plain_checked++;
    for (int b = 0; b < 8; b++) begin
      if (mask[b] && value[b*8+:8] != expected[b*8+:8]) begin
        flag($sformatf(
             "core %0d %s of %h gave %h, memory holds %h", core, label, pa, value, expected));
        return;
      end
    end
  endfunction

  // Reset of the block: no transaction survives, and lines it held are lost
  function void line_lost(bit [41:0] line, bit [511:0] memory_value);
    touch(line);
    if (gold.read_line({line, 6'b0}) != memory_value) lost_lines++;
    gold.write_line({line, 6'b0}, memory_value, '1);
  endfunction

  function void block_reset(longint unsigned now);
    for (int c = 0; c < cores; c++) begin
      if (current[c] != null) last[c] = current[c];
      current[c] = null;
      depth[c]   = 0;
      token_requested[c] = 1'b0;
      conflict_count[c] = 0;
      conflict_run[c] = 0;
      conflict_maybe[c] = 0;
      suspended[c] = 1'b0;
      resume_seen[c] = 1'b0;
      abort_flag[c] = 1'b0;
      abort_seen[c] = 1'b0;
    end
    gpf_suspend = 1'b0;
  endfunction

  // Memory after every writer has drained
  function int compare_memory(skh_mem home_mem);
    int mismatches;
    mismatches = 0;
    foreach (touched[line]) begin
      bit [511:0] want;
      bit [511:0] got;
      want = gold.read_line({line, 6'b0});
      got  = home_mem.read_line({line, 6'b0});
      if (want != got) begin
        mismatches++;
        if (mismatches <= 8) begin
          flag($sformatf(
               "line %h in memory differs from the model: %h, want %h", {line, 6'b0}, got, want));
        end
      end
    end
    return mismatches;
  endfunction

  function void report();
    for (int c = 0; c < cores; c++) begin
      string text;
      text = "";
      for (int r = 1; r < ABR_COUNT; r++) begin
        if (aborts[c][r] != 0) text = {text, $sformatf(" r%0d:%0d", r, aborts[c][r])};
      end
      $display("tx model: core %0d %0d commits, aborts%s", c, commits[c],
               text == "" ? " none" : text);
      if (suspends[c] != 0) begin
        $display("tx model: core %0d %0d suspensions, %0d requests refused, %0d RESUMEs aborted",
                 c, suspends[c], refusals[c], resumes_aborted[c]);
      end
    end
    $display("tx model: %0d transactional reads and %0d plain loads checked, %0d lines touched",
             checked_reads, plain_checked, touched.num());
  endfunction
endclass
