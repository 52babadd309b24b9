// Transaction-level reference model of translation

// One value a changed PTE has held. The value is replaced by the next version
// when that is written, and drops out of every answer once its shootdown is
// acknowledged.
class skh_pte_version;
  bit [63:0] value;
  longint unsigned written;
  bit acked;
  longint unsigned ack_cycle;
endclass

// One A/D write of a walk: the PTE, the value it held and the value wanted
typedef struct {
  bit [47:0] pa;
  bit [63:0] old;
  bit [63:0] value;
} skh_ad_write_t;

class skh_ref_model;
  skh_mem mem;

  // PTE reads from these lines (PA bits 47:6) answer with an error
  bit error_lines[bit [41:0]];

  // Page-table changes by PTE (PA bits 47:3), oldest value first, and each
  // change by id as its PTE and version
  skh_pte_version history[bit [44:0]][$];
  bit [44:0] change_word[$];
  int change_version[$];
  int unsigned changes_acked;

  // Walks over several page-table versions, as an odometer over the reads
  // that had more than one value to choose from
  bit enumerating;
  longint unsigned window_accept;
  longint unsigned window_answer;
  int choice_digit[$];
  int choice_radix[$];
  int choice_pos;
  int max_choices = 256;

  // A/D writes of the last walk in order, and the values it wrote, which
  // its later reads see. A compare-and-set of a PTE in cas_error_words is
  // answered with the error flag.
  skh_ad_write_t walk_writes[$];
  bit [63:0] walk_written[bit [44:0]];
  bit cas_error_words[bit [44:0]];

  // Writes of every walk that translate_window ran
  skh_ad_write_t window_writes[$];

  // PTE reads by line and CASes by word that the home answered with an
  // error, by the cycle it served them. A walk of a lookup may have met such
  // an error when it lies in the lookup's window, widened back by
  // error_lookback to cover a walk that the lookup merged into. Each result
  // of translate_window notes in window_error which of the two it took (bit 0
  // a read error, bit 1 a CAS error).
  longint unsigned read_error_cycles[bit [41:0]][$];
  longint unsigned cas_error_cycles[bit [44:0]][$];
  longint unsigned error_lookback;
  bit [1:0] window_error[$];
  bit [1:0] walk_took_error;

  // Value each PTE read took in this walk. A PTE whose values differ only in
  // A and D is read with the same choice again, which keeps the odometer of
  // a nested walk small.
  bit [63:0] walk_choice[bit [44:0]];

  function new(skh_mem memory);
    mem = memory;
  endfunction

  // A test's page-table write. It becomes the only visible value once the
  // shootdown that covers it is acknowledged.
  function int change_pte(bit [47:0] pa, bit [63:0] value, longint unsigned now);
    skh_pte_version version;
    bit [44:0] word;
    word = pa[47:3];
    if (!history.exists(word)) begin
      version = new();
      version.value = mem.read64(pa);
      version.written = 0;
      history[word].push_back(version);
    end
    version = new();
    version.value = value;
    version.written = now;
    history[word].push_back(version);
    mem.write64(pa, value);
    change_word.push_back(word);
    change_version.push_back(history[word].size() - 1);
    return change_word.size() - 1;
  endfunction

  function void ack_change(int id, longint unsigned now);
    skh_pte_version version;
    version = history[change_word[id]][change_version[id]];
    if (version.acked) return;
    version.acked = 1'b1;
    version.ack_cycle = now;
    changes_acked++;
  endfunction

  function bit change_acked(int id);
    return history[change_word[id]][change_version[id]].acked;
  endfunction

  // Reset empties every TLB and walk cache, so nothing older survives it
  function void settle_all(longint unsigned now);
    foreach (change_word[id]) ack_change(id, now);
  endfunction

  // A PTE value written by the block (an A/D update). No shootdown follows
  // it, so a TLB or walk cache may go on using the value before it, and a
  // lookup with ADUE clear may still fault on it until the next reset.
  function void block_write(bit [47:0] pa, bit [63:0] value, longint unsigned now);
    void'(change_pte(pa, value, now));
  endfunction

  // A permission raised on a PTE whose old value could only fault. Faults are
  // never cached, so the new value is the only one from the next lookup on,
  // with no shootdown.
  function void raise_pte(bit [47:0] pa, bit [63:0] value, longint unsigned now);
    ack_change(change_pte(pa, value, now), now);
  endfunction

  function int pending_changes();
    return change_word.size() - int'(changes_acked);
  endfunction

  // Values a read may return for a lookup accepted at window_accept and
  // answered at window_answer. A value written by then counts unless a later
  // version was acknowledged before the lookup was accepted.
  function void visible_values(bit [44:0] word, ref bit [63:0] values[$]);
    int count;
    count = history[word].size();
    values.delete();
    for (int i = count - 1; i >= 0; i--) begin
      skh_pte_version version;
      bit known;
      version = history[word][i];
      if (version.written > window_answer) continue;
      known = 1'b0;
      foreach (values[v]) if (values[v] == version.value) known = 1'b1;
      if (!known) values.push_back(version.value);
      if (version.acked && version.ack_cycle < window_accept) break;
    end
  endfunction

  function bit next_choice();
    while (choice_digit.size() > 0) begin
      int last;
      last = choice_digit.size() - 1;
      if (choice_digit[last] + 1 < choice_radix[last]) begin
        choice_digit[last]++;
        return 1'b1;
      end
      void'(choice_digit.pop_back());
      void'(choice_radix.pop_back());
    end
    return 1'b0;
  endfunction

  // Every answer the block may give for a lookup accepted at accept and
  // answered at answer, while page-table changes are in flight
  function void translate_window(skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc,
                                 longint unsigned accept, longint unsigned answer,
                                 ref skh_xlate_t results[$]);
    int runs;
    results.delete();
    window_writes.delete();
    window_error.delete();
    if (history.num() == 0 && read_error_cycles.num() == 0 && cas_error_cycles.num() == 0) begin
      results.push_back(translate(ctx, va, acc));
      window_error.push_back(2'b00);
      foreach (walk_writes[i]) window_writes.push_back(walk_writes[i]);
      return;
    end
    enumerating   = 1'b1;
    window_accept = accept;
    window_answer = answer;
    choice_digit.delete();
    choice_radix.delete();
    runs = 0;
    do begin
      choice_pos = 0;
      walk_took_error = 2'b00;
      results.push_back(translate(ctx, va, acc));
      window_error.push_back(walk_took_error);
      foreach (walk_writes[i]) window_writes.push_back(walk_writes[i]);
      runs++;
    end while (next_choice() && runs < max_choices);
    enumerating = 1'b0;
  endfunction

  static function bit same_answer(skh_xlate_t a, skh_xlate_t b);
    if (a.fault != b.fault) return 1'b0;
    if (a.fault == FLT_NONE) return a.pa == b.pa;
    if (a.fault == FLT_GUEST_PAGE) return a.gpa == b.gpa;
    return 1'b1;
  endfunction

  // Whether an error the home gave falls in the window of the lookup
  function bit error_in_window(longint unsigned at[$]);
    longint unsigned from;
    if (!enumerating) return 1'b0;
    from = window_accept > error_lookback ? window_accept - error_lookback : 0;
    foreach (at[i]) if (at[i] >= from && at[i] <= window_answer) return 1'b1;
    return 1'b0;
  endfunction

  // One more binary digit of the odometer
  function bit binary_choice();
    bit digit;
    if (choice_pos == choice_digit.size()) begin
      choice_digit.push_back(0);
      choice_radix.push_back(2);
    end
    if (choice_digit[choice_pos] > 1) choice_digit[choice_pos] = 1;
    digit = choice_digit[choice_pos] == 1;
    choice_pos++;
    return digit;
  endfunction

  // 0 the request succeeded, 1 it failed
  function bit error_choice(int kind);
    bit failed;
    failed = binary_choice();
    if (failed) walk_took_error[kind] = 1'b1;
    return failed;
  endfunction

  // Whether a CAS of this PTE that the lookup itself needs may have met an
  // error the home gave. A CAS made only for another requester of the walk
  // never faults this lookup, so callers ask only for updates of their own.
  function bit windowed_cas_error(bit [47:0] pa);
    return cas_error_cycles.exists(pa[47:3]) && error_in_window(cas_error_cycles[pa[47:3]]) &&
        error_choice(1);
  endfunction

  function void set_error_line(bit [47:0] pa, bit error);
    if (error) error_lines[pa[47:6]] = 1'b1;
    else if (error_lines.exists(pa[47:6])) error_lines.delete(pa[47:6]);
  endfunction

  // Every PTE read of a walk goes through here. Returns 0 on a response error.
  virtual function bit read_pte(bit [47:0] pa, output bit [63:0] pte);
    pte = mem.read64({pa[47:3], 3'b000});
    if (walk_written.exists(pa[47:3])) begin
      pte = walk_written[pa[47:3]];
    end else if (enumerating && history.exists(pa[47:3])) begin
      bit [63:0] values[$];
      visible_values(pa[47:3], values);
      if (values.size() == 1) begin
        pte = values[0];
      end else if (values.size() > 1) begin
        if (walk_choice.exists(pa[47:3]) && ad_only(values)) begin
          pte = walk_choice[pa[47:3]];
        end else begin
          if (choice_pos == choice_digit.size()) begin
            choice_digit.push_back(0);
            choice_radix.push_back(values.size());
          end
          if (choice_digit[choice_pos] >= values.size()) begin
            choice_digit[choice_pos] = values.size() - 1;
          end
          pte = values[choice_digit[choice_pos]];
          choice_pos++;
        end
        walk_choice[pa[47:3]] = pte;
      end
    end
    if (read_error_cycles.exists(pa[47:6]) && error_in_window(read_error_cycles[pa[47:6]])) begin
      if (error_choice(0)) return 1'b0;
    end
    return !error_lines.exists(pa[47:6]);
  endfunction

  static function bit ad_only(bit [63:0] values[$]);
    bit [63:0] mask;
    mask = ~((64'd1 << PTE_A) | (64'd1 << PTE_D));
    foreach (values[i]) if ((values[i] & mask) != (values[0] & mask)) return 1'b0;
    return 1'b1;
  endfunction

  // Context helpers
  static function bit translated(skh_ctx_t ctx);
    if (ctx.priv == PRIV_M) return 1'b0;
    if (!ctx.virt) return ctx.satp[63:60] != ATP_BARE;
    return ctx.vsatp[63:60] != ATP_BARE || ctx.hgatp[63:60] != ATP_BARE;
  endfunction

  static function int s1_levels(bit [3:0] mode);
    return mode == ATP_SV48 ? 4 : 3;
  endfunction

  static function bit canonical(bit [3:0] mode, bit [63:0] va);
    if (mode == ATP_SV39) return va[63:38] == '0 || va[63:38] == '1;
    return va[63:47] == '0 || va[63:47] == '1;
  endfunction

  static function int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  // Stage-1 permission rules at the leaf
  static function bit s1_allows(skh_ctx_t ctx, skh_acc_e acc, bit r, bit w, bit x, bit u);
    bit mxr;
    bit sum;
    mxr = ctx.virt ? (ctx.vmxr || ctx.mxr) : ctx.mxr;
    sum = ctx.virt ? ctx.vsum : ctx.sum;
    if (ctx.priv == PRIV_U && !u) return 1'b0;
    if (ctx.priv != PRIV_U && u && (acc == SKH_ACC_FETCH || !sum)) return 1'b0;
    case (acc)
      SKH_ACC_LOAD: return r || (x && mxr);
      SKH_ACC_STORE: return w;
      default: return x;
    endcase
  endfunction

  // G-stage permission rules; implicit reads of stage-1 tables take no MXR
  static function bit g_allows(skh_ctx_t ctx, skh_acc_e acc, bit implicit, bit r, bit w, bit x);
    if (implicit) return r;
    case (acc)
      SKH_ACC_LOAD: return r || (x && ctx.mxr);
      SKH_ACC_STORE: return w;
      default: return x;
    endcase
  endfunction

  static function bit ad_allows(skh_acc_e acc, bit a, bit d);
    return a && (acc != SKH_ACC_STORE || d);
  endfunction

  static function void note_read(ref skh_walk_t result, input bit [47:0] pa);
    if (result.reads < 24) result.read_pa[result.reads] = pa;
    result.reads++;
  endfunction

  // Guest-page fault: final addresses report the page base to the walker and
  // the full address architecturally
  static function void guest_fault(ref skh_walk_t result, input bit [63:0] gpa, input bit implicit,
                                   input bit arch);
    result.fault = FLT_GUEST_PAGE;
    result.gpa_imp = implicit;
    result.gpa = gpa[49:0];
    if (!implicit && !arch) result.gpa[11:0] = '0;
  endfunction

  // Access fault. An implicit one (a PTE read or table address) sets gpa_imp,
  // so the L1 reports it without its own checks.
  static function void access_fault(ref skh_walk_t result, input bit implicit);
    result.fault   = FLT_ACCESS;
    result.gpa_imp = implicit;
    result.gpa     = '0;
  endfunction

  // A/D write that this lookup needs, seen by its later reads. A
  // compare-and-set answered with the error flag ends the walk for it with an
  // access fault.
  function bit ad_write(ref skh_walk_t result, input bit [47:0] pa, input bit [63:0] old,
                        input bit [63:0] value);
    skh_ad_write_t write;
    write.pa = {pa[47:3], 3'b000};
    write.old = old;
    write.value = value;
    walk_writes.push_back(write);
    if (cas_error_words.exists(pa[47:3]) || windowed_cas_error(pa)) begin
      access_fault(result, 1'b1);
      return 1'b0;
    end
    walk_written[pa[47:3]] = value;
    return 1'b1;
  endfunction

  static function bit [63:0] ad_wanted(bit [63:0] pte, skh_acc_e acc);
    return pte | (64'd1 << PTE_A) | (acc == SKH_ACC_STORE ? (64'd1 << PTE_D) : 64'd0);
  endfunction

  // G-stage translation of one guest physical address. Returns 1 on success
  // with the host address, the leaf size and the leaf flags. With pte_store
  // set the implicit access is the A/D write of a VS-stage PTE, which needs W
  // and D in the G-stage leaf.
  function bit gstage(skh_ctx_t ctx, bit [63:0] gpa, bit implicit, skh_acc_e acc, bit arch,
                      ref skh_walk_t result, output bit [47:0] pa, output int size_log2,
                      output bit [7:0] flags, input bit pte_store = 1'b0);
    bit [3:0] mode;
    int levels;
    int width;
    bit [55:0] table_addr;
    bit [63:0] pte;
    bit [47:0] leaf_addr;
    int level;
    skh_acc_e leaf_acc;

    pa = '0;
    size_log2 = 30;
    flags = 8'hff;
    mode = ctx.hgatp[63:60];

    // Bare G-stage
    if (mode == ATP_BARE) begin
      if (gpa[63:48] != '0) begin
        access_fault(result, implicit);
        return 1'b0;
      end
      pa = gpa[47:0];
      return 1'b1;
    end
    if (mode != ATP_SV39 && mode != ATP_SV48) $error("hgatp mode %0d not supported", mode);

    // Width of the x4 guest physical space
    levels = s1_levels(mode);
    width  = levels == 3 ? 41 : 50;
    if ((gpa >> width) != 0) begin
      guest_fault(result, gpa, implicit, arch);
      return 1'b0;
    end

    // Table walk from the 16 KiB root
    table_addr = {ctx.hgatp[43:2], 14'b0};
    level = levels - 1;
    forever begin
      bit [55:0] pte_addr;
      pte_addr = table_addr + 56'(skh_pt_builder::vpn_index(levels, 1'b1, gpa, level) * 8);
      if (pte_addr[55:48] != '0) begin
        access_fault(result, implicit);
        return 1'b0;
      end
      note_read(result, pte_addr[47:0]);
      if (!read_pte(pte_addr[47:0], pte)) begin
        access_fault(result, implicit);
        return 1'b0;
      end
      if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || pte[63:54] != '0) begin
        guest_fault(result, gpa, implicit, arch);
        return 1'b0;
      end
      if (pte[PTE_R] || pte[PTE_X]) begin
        leaf_addr = pte_addr[47:0];
        break;
      end
      if (level == 0 || pte[PTE_A] || pte[PTE_D] || pte[PTE_U]) begin
        guest_fault(result, gpa, implicit, arch);
        return 1'b0;
      end
      table_addr = {pte[PTE_PPN_LSB+:PTE_PPN_W], 12'b0};
      level--;
    end

    // Leaf checks. Permission and A/D of the final address are left to the
    // L1's entry check in walker mode, so a leaf beyond 48 bits hands its flags
    // to the entry with the access fault.
    if (level > 2 || !pte[PTE_U]) begin
      guest_fault(result, gpa, implicit, arch);
      return 1'b0;
    end
    if (level > 0 && (pte[PTE_PPN_LSB+:PTE_PPN_W] & ((44'd1 << (9 * level)) - 1)) != '0) begin
      guest_fault(result, gpa, implicit, arch);
      return 1'b0;
    end
    leaf_acc = implicit ? (pte_store ? SKH_ACC_STORE : SKH_ACC_LOAD) : acc;
    if ((implicit || arch) && !g_allows(
            ctx, leaf_acc, implicit && !pte_store, pte[PTE_R], pte[PTE_W], pte[PTE_X]
        )) begin
      guest_fault(result, gpa, implicit, arch);
      return 1'b0;
    end
    if ((implicit || arch) && !ad_allows(leaf_acc, pte[PTE_A], pte[PTE_D])) begin
      if (!ctx.adue) begin
        guest_fault(result, gpa, implicit, arch);
        return 1'b0;
      end
      if (!ad_write(result, leaf_addr, pte, ad_wanted(pte, leaf_acc))) return 1'b0;
      pte = ad_wanted(pte, leaf_acc);
    end
    if (pte[PTE_PPN_LSB+PPN_W+:PTE_PPN_W-PPN_W] != '0) begin
      access_fault(result, implicit);
      if (!implicit && !arch) begin
        flags = pte[7:0];
        result.gpa = gpa[49:0] & ~50'hfff;
      end
      return 1'b0;
    end

    size_log2 = 12 + 9 * level;
    pa = {pte[PTE_PPN_LSB+:PPN_W], 12'b0};
    pa = pa | (gpa[47:0] & ((48'd1 << size_log2) - 1));
    flags = pte[7:0];
    if (!implicit) begin
      result.g_leaf_pa  = result.read_pa[result.reads-1];
      result.g_leaf_pte = pte;
    end
    return 1'b1;
  endfunction

  // One walk. arch=1 applies the permission and A/D rules of acc in the
  // architectural order; arch=0 is what a walker reports for the miss queue,
  // with permissions left in the entry.
  function skh_walk_t walk_as(skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc, bit arch);
    skh_walk_t result;
    bit [63:0] atp;
    bit [3:0] mode;
    bit [63:0] gpa;
    bit [47:0] pa;
    int s1_size_log2;
    int g_size_log2;
    int size_log2;
    bit [7:0] s1_flags;
    bit [7:0] g_flags;
    bit is_global;
    bit [55:0] leaf_gpa;
    bit [47:0] leaf_pa;

    result = '{default: 0};
    walk_writes.delete();
    walk_written.delete();
    walk_choice.delete();
    s1_flags = 8'hff;
    is_global = 1'b1;
    s1_size_log2 = 12;
    atp = ctx.virt ? ctx.vsatp : ctx.satp;
    mode = atp[63:60];

    if (mode == ATP_BARE) begin
      gpa = va;
    end else begin
      bit [55:0] table_addr;
      bit [63:0] pte;
      int levels;
      int level;

      // Stage-1 walk
      if (mode != ATP_SV39 && mode != ATP_SV48) $error("satp mode %0d not supported", mode);
      levels = s1_levels(mode);
      if (!canonical(mode, va)) begin
        result.fault = FLT_PAGE;
        return result;
      end
      is_global = 1'b0;
      table_addr = {atp[43:0], 12'b0};
      level = levels - 1;
      forever begin
        bit [55:0] pte_gpa;
        bit [47:0] pte_pa;
        pte_gpa = table_addr + 56'(skh_pt_builder::vpn_index(levels, 1'b0, va, level) * 8);
        if (ctx.virt) begin
          int unused_size;
          bit [7:0] unused_flags;
          if (!gstage(
                  ctx, 64'(pte_gpa), 1'b1, acc, arch, result, pte_pa, unused_size, unused_flags
              ))
            return result;
        end else begin
          if (pte_gpa[55:48] != '0) begin
            access_fault(result, 1'b1);
            return result;
          end
          pte_pa = pte_gpa[47:0];
        end
        note_read(result, pte_pa);
        if (!read_pte(pte_pa, pte)) begin
          access_fault(result, 1'b1);
          return result;
        end
        if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || pte[63:54] != '0) begin
          result.fault = FLT_PAGE;
          return result;
        end
        is_global = is_global | pte[PTE_G];
        if (pte[PTE_R] || pte[PTE_X]) begin
          result.s1_leaf_pa = pte_pa;
          result.s1_leaf_pte = pte;
          leaf_gpa = pte_gpa;
          leaf_pa = pte_pa;
          break;
        end
        if (level == 0 || pte[PTE_A] || pte[PTE_D] || pte[PTE_U]) begin
          result.fault = FLT_PAGE;
          return result;
        end
        table_addr = {pte[PTE_PPN_LSB+:PTE_PPN_W], 12'b0};
        level--;
      end

      // Stage-1 leaf
      if (level > 2) begin
        result.fault = FLT_PAGE;
        return result;
      end
      if (level > 0 && (pte[PTE_PPN_LSB+:PTE_PPN_W] & ((44'd1 << (9 * level)) - 1)) != '0) begin
        result.fault = FLT_PAGE;
        return result;
      end

      // Permission before A/D. An update that only another requester of the
      // walk needs is made or fails without touching this answer.
      if (arch && !s1_allows(ctx, acc, pte[PTE_R], pte[PTE_W], pte[PTE_X], pte[PTE_U])) begin
        result.fault = FLT_PAGE;
        return result;
      end
      if (arch && !ad_allows(acc, pte[PTE_A], pte[PTE_D])) begin
        if (!(ctx.virt ? ctx.hadue : ctx.adue)) begin
          result.fault = FLT_PAGE;
          return result;
        end

        // Under V=1 the write is a store to the guest page holding the PTE,
        // whose G-stage leaf is updated first
        if (ctx.virt) begin
          int unused_size;
          bit [7:0] unused_flags;
          bit [47:0] unused_pa;
          int unsigned reads;
          reads = result.reads;
          if (!gstage(
                  ctx,
                  64'(leaf_gpa),
                  1'b1,
                  SKH_ACC_STORE,
                  arch,
                  result,
                  unused_pa,
                  unused_size,
                  unused_flags,
                  1'b1
              ))
            return result;
          result.reads = reads;
        end
        if (!ad_write(result, leaf_pa, pte, ad_wanted(pte, acc))) return result;
        pte = ad_wanted(pte, acc);
        result.s1_leaf_pte = pte;
      end
      s1_size_log2 = 12 + 9 * level;
      s1_flags = pte[7:0];
      gpa = 64'({pte[PTE_PPN_LSB+:PTE_PPN_W], 12'b0}) | (va & ((64'd1 << s1_size_log2) - 1));
    end

    // Final address. A fault here leaves the stage-1 leaf in the entry, and
    // the G-stage flags of a leaf beyond 48 bits, for the L1's checks.
    g_flags = 8'hff;
    g_size_log2 = 30;
    if (ctx.virt) begin
      if (!gstage(ctx, gpa, 1'b0, acc, arch, result, pa, g_size_log2, g_flags)) begin
        fill_entry(result, ctx, va, atp, '0, s1_size_log2, s1_size_log2, s1_flags, g_flags,
                   is_global);
        return result;
      end
    end else begin
      if (gpa[63:48] != '0) begin
        access_fault(result, 1'b0);
        fill_entry(result, ctx, va, atp, '0, s1_size_log2, s1_size_log2, s1_flags, g_flags,
                   is_global);
        return result;
      end
      pa = gpa[47:0];
    end

    // Combined entry. A Bare stage 1 counts as 4 KiB pages.
    size_log2 = min_int(s1_size_log2, g_size_log2);
    fill_entry(result, ctx, va, atp, pa, size_log2, s1_size_log2, s1_flags, g_flags, is_global);
    if (ctx.virt) result.gpa = gpa[49:0] & ~((50'd1 << size_log2) - 1);
    return result;
  endfunction

  static function void fill_entry(ref skh_walk_t result, input skh_ctx_t ctx, input bit [63:0] va,
                                  input bit [63:0] atp, input bit [47:0] pa, input int size_log2,
                                  input int s1_size_log2, input bit [7:0] s1_flags,
                                  input bit [7:0] g_flags, input bit is_global);
    result.entry.vpn = va[49:12] & ~((38'd1 << (size_log2 - 12)) - 1);
    result.entry.ppn = pa[47:12] & ~((36'd1 << (size_log2 - 12)) - 1);
    result.entry.virt = ctx.virt;
    result.entry.vmid = ctx.virt ? ctx.hgatp[57:44] : 14'd0;
    result.entry.is_global = is_global;
    result.entry.asid = is_global ? 16'd0 : atp[59:44];
    result.entry.size = size_code(size_log2);
    result.entry.s1size = size_code(s1_size_log2);
    result.entry.s1en = atp[63:60] != ATP_BARE;
    result.entry.s1r = s1_flags[PTE_R];
    result.entry.s1w = s1_flags[PTE_W];
    result.entry.s1x = s1_flags[PTE_X];
    result.entry.s1u = s1_flags[PTE_U];
    result.entry.s1a = s1_flags[PTE_A];
    result.entry.s1d = s1_flags[PTE_D];
    result.entry.gr = g_flags[PTE_R];
    result.entry.gw = g_flags[PTE_W];
    result.entry.gx = g_flags[PTE_X];
    result.entry.ga = g_flags[PTE_A];
    result.entry.gd = g_flags[PTE_D];
  endfunction

  static function bit [1:0] size_code(int size_log2);
    return size_log2 == 30 ? PGSZ_1G : size_log2 == 21 ? PGSZ_2M : PGSZ_4K;
  endfunction

  static function int size_log2_of(bit [1:0] code);
    return code == PGSZ_1G ? 30 : code == PGSZ_2M ? 21 : 12;
  endfunction

  // Walker view of a miss
  function skh_walk_t walk(skh_ctx_t ctx, bit [63:0] va);
    return walk_as(ctx, va, SKH_ACC_LOAD, 1'b0);
  endfunction

  function skh_xlate_t translate(skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc);
    skh_xlate_t answer;
    skh_walk_t  result;
    answer = '{default: 0};
    walk_writes.delete();
    walk_written.delete();
    walk_choice.delete();

    // No translation
    if (!translated(ctx)) begin
      if (va[63:48] != '0) answer.fault = FLT_ACCESS;
      else answer.pa = va[47:0];
      return answer;
    end

    result = walk_as(ctx, va, acc, 1'b1);
    answer.fault = result.fault;
    answer.gpa = result.gpa;
    if (result.fault == FLT_NONE) begin
      answer.gpa = '0;
      answer.pa  = entry_pa(result.entry, va);
    end
    return answer;
  endfunction

  static function bit [47:0] entry_pa(skh_entry_t entry, bit [63:0] va);
    bit [47:0] offset_mask;
    offset_mask = (48'd1 << size_log2_of(entry.size)) - 1;
    return ({entry.ppn, 12'b0} & ~offset_mask) | (va[47:0] & offset_mask);
  endfunction

  // The L1's answer from a walker result. The entry's permission and A/D bits
  // are checked for the access, on a success and ahead of a fault of the final
  // address (gpa_imp clear), and other walk faults pass through.
  function skh_xlate_t check_entry(skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc, skh_walk_t result);
    skh_xlate_t answer;
    skh_entry_t entry;
    bit [49:0] offset_mask;
    answer = '{default: 0};
    entry = result.entry;
    offset_mask = (50'd1 << size_log2_of(entry.size)) - 1;
    if (result.fault == FLT_PAGE || result.fault != FLT_NONE && result.gpa_imp) begin
      answer.fault = result.fault;
      if (result.fault == FLT_GUEST_PAGE) answer.gpa = result.gpa;
      return answer;
    end
    if (result.fault != FLT_NONE) offset_mask = 50'hfff;
    if (entry.s1en && !(s1_allows(
            ctx, acc, entry.s1r, entry.s1w, entry.s1x, entry.s1u
        ) && ad_allows(
            acc, entry.s1a, entry.s1d
        ))) begin
      answer.fault = FLT_PAGE;
      return answer;
    end
    if (!(g_allows(
            ctx, acc, 1'b0, entry.gr, entry.gw, entry.gx
        ) && ad_allows(
            acc, entry.ga, entry.gd
        ))) begin
      answer.fault = FLT_GUEST_PAGE;
      answer.gpa   = (result.gpa & ~offset_mask) | (va[49:0] & offset_mask);
      return answer;
    end
    if (result.fault != FLT_NONE) begin
      answer.fault = result.fault;
      if (result.fault == FLT_GUEST_PAGE) answer.gpa = {result.gpa[49:12], va[11:0]};
      return answer;
    end
    answer.pa = entry_pa(entry, va);
    return answer;
  endfunction

  // Shootdown matching. Address commands compare at the stage-1 page size, so
  // every piece of a stage-1 superpage that the G-stage split is caught.
  static function bit context_matches(skh_sdcmd_t cmd, bit virt, bit [13:0] vmid);
    return virt == cmd.virt && (!virt || vmid == cmd.vmid);
  endfunction

  static function bit entry_matches(skh_sdcmd_t cmd, skh_entry_t entry);
    bit [37:0] mask;
    bit address;
    mask = ~((38'd1 << (size_log2_of(entry.s1size) - 12)) - 1);
    address = (entry.vpn & mask) == (cmd.addr[49:12] & mask);
    case (cmd.kind)
      SDT_ADDR_ASID:
      return context_matches(
          cmd, entry.virt, entry.vmid
      ) && !entry.is_global && entry.asid == cmd.asid && address;
      SDT_ADDR: return context_matches(cmd, entry.virt, entry.vmid) && address;
      SDT_ASID:
      return context_matches(
          cmd, entry.virt, entry.vmid
      ) && !entry.is_global && entry.asid == cmd.asid;
      SDT_VMID: return context_matches(cmd, entry.virt, entry.vmid);
      SDT_GPA: return entry.virt && entry.vmid == cmd.vmid;
      SDT_GLOBAL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Whether a walk in flight for (ctx, vpn) goes stale
  static function bit walk_matches(skh_sdcmd_t cmd, skh_ctx_t ctx, bit [37:0] vpn);
    bit [15:0] asid;
    bit [13:0] vmid;
    bit region;
    asid   = ctx.virt ? ctx.vsatp[59:44] : ctx.satp[59:44];
    vmid   = ctx.virt ? ctx.hgatp[57:44] : 14'd0;
    region = vpn[37:18] == cmd.addr[49:30];
    case (cmd.kind)
      SDT_ADDR_ASID: return context_matches(cmd, ctx.virt, vmid) && asid == cmd.asid && region;
      SDT_ADDR: return context_matches(cmd, ctx.virt, vmid) && region;
      SDT_ASID: return context_matches(cmd, ctx.virt, vmid) && asid == cmd.asid;
      SDT_VMID: return context_matches(cmd, ctx.virt, vmid);
      SDT_GPA: return ctx.virt && vmid == cmd.vmid;
      SDT_GLOBAL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction
endclass
