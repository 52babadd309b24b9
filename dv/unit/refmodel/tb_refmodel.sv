// Self-test of the translation reference model and the page-table builder
module tb_refmodel;
  import skh_tb_pkg::*;

  localparam bit [7:0] F_RWAD = 8'hC7;
  localparam bit [7:0] F_URWAD = 8'hD7;

  wire [CFG_W-1:0] default_cfg;

  // The testbench's configuration encoding against the RTL reset values
  skh_cfg_default #(.CORES(MAX_CORES)) dut (.cfg_o(default_cfg));

  skh_mem mem;
  skh_pt_builder host;
  skh_ref_model model;
  int checks;
  int errors;

  function automatic skh_ctx_t make_ctx(bit [1:0] priv, bit virt, bit [63:0] satp, bit [63:0] vsatp,
                                        bit [63:0] hgatp);
    skh_ctx_t ctx;
    ctx = '0;
    ctx.priv = priv;
    ctx.virt = virt;
    ctx.satp = satp;
    ctx.vsatp = vsatp;
    ctx.hgatp = hgatp;
    return ctx;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // Architectural answer for one access. expect_addr is the PA for a
  // success and the GPA for a guest-page fault.
  function automatic void expect_xlate(string name, skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc,
                                       bit [1:0] fault, bit [49:0] expect_addr = 0,
                                       bit check_gpa = 1);
    skh_xlate_t got;
    got = model.translate(ctx, va, acc);
    checks++;
    if (got.fault != fault) begin
      fail($sformatf(
           "%s: va %h %s: fault %s, expected %s",
           name,
           va,
           acc.name(),
           skh_fault_name(
               got.fault
           ),
           skh_fault_name(
               fault
           )
           ));
    end else if (fault == FLT_NONE && got.pa != expect_addr[47:0]) begin
      fail($sformatf(
           "%s: va %h %s: pa %h, expected %h", name, va, acc.name(), got.pa, expect_addr[47:0]));
    end else if (fault == FLT_GUEST_PAGE && check_gpa && got.gpa != expect_addr) begin
      fail($sformatf("%s: va %h %s: gpa %h, expected %h", name, va, acc.name(), got.gpa, expect_addr
           ));
    end
  endfunction

  function automatic void expect_entry(string name, skh_ctx_t ctx, bit [63:0] va,
                                       skh_entry_t expected, bit [49:0] expect_gpa = 0);
    skh_walk_t got;
    got = model.walk(ctx, va);
    checks++;
    if (got.fault != FLT_NONE) begin
      fail($sformatf("%s: walk of %h faulted (%s)", name, va, skh_fault_name(got.fault)));
    end else if (got.entry != expected) begin
      fail($sformatf(
           "%s: walk of %h\n  got      %s\n  expected %s",
           name,
           va,
           skh_entry_str(
               got.entry
           ),
           skh_entry_str(
               expected
           )
           ));
    end else if (ctx.virt && got.gpa != expect_gpa) begin
      fail($sformatf("%s: walk of %h gpa %h, expected %h", name, va, got.gpa, expect_gpa));
    end
  endfunction

  function automatic void expect_walk_fault(string name, skh_ctx_t ctx, bit [63:0] va,
                                            bit [1:0] fault, bit [49:0] gpa = 0, bit imp = 0);
    skh_walk_t got;
    got = model.walk(ctx, va);
    checks++;
    if (got.fault != fault) begin
      fail($sformatf(
           "%s: walk of %h fault %s, expected %s",
           name,
           va,
           skh_fault_name(
               got.fault
           ),
           skh_fault_name(
               fault
           )
           ));
    end else if (fault == FLT_GUEST_PAGE && (got.gpa != gpa || got.gpa_imp != imp)) begin
      fail($sformatf(
           "%s: walk of %h gpa %h imp %0d, expected %h imp %0d",
           name,
           va,
           got.gpa,
           got.gpa_imp,
           gpa,
           imp
           ));
    end
  endfunction

  // The architectural answer, and the same answer from the walker result
  // after the L1's entry check. expect_addr is the PA for a success and the
  // GPA for a guest-page fault.
  function automatic void expect_order(string name, skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc,
                                       bit [1:0] fault, bit [49:0] expect_addr = 0);
    skh_walk_t  walked;
    skh_xlate_t checked;
    expect_xlate(name, ctx, va, acc, fault, expect_addr);
    walked  = model.walk(ctx, va);
    checked = model.check_entry(ctx, va, acc, walked);
    checks++;
    if (checked.fault != fault || fault == FLT_GUEST_PAGE && checked.gpa != expect_addr ||
        fault != FLT_GUEST_PAGE && checked.gpa != '0 ||
        fault == FLT_NONE && checked.pa != expect_addr[47:0]) begin
      fail($sformatf(
           "%s: va %h %s: entry check gives %s gpa %h (walk %s imp %0d), expected %s gpa %h",
           name,
           va,
           acc.name(),
           skh_fault_name(
               checked.fault
           ),
           checked.gpa,
           skh_fault_name(
               walked.fault
           ),
           walked.gpa_imp,
           skh_fault_name(
               fault
           ),
           fault == FLT_GUEST_PAGE ? expect_addr : 50'd0
           ));
    end
  endfunction

  function automatic skh_entry_t entry_of(
      bit [37:0] vpn, bit [35:0] ppn, bit virt, bit [13:0] vmid, bit [15:0] asid, bit is_global,
      bit [1:0] size, bit [1:0] s1size, bit s1en, bit [5:0] s1_rwxuad, bit [4:0] g_rwxad);
    skh_entry_t entry;
    entry.vpn = vpn;
    entry.ppn = ppn;
    entry.virt = virt;
    entry.vmid = vmid;
    entry.asid = asid;
    entry.is_global = is_global;
    entry.size = size;
    entry.s1size = s1size;
    entry.s1en = s1en;
    {entry.s1r, entry.s1w, entry.s1x, entry.s1u, entry.s1a, entry.s1d} = s1_rwxuad;
    {entry.gr, entry.gw, entry.gx, entry.ga, entry.gd} = g_rwxad;
    return entry;
  endfunction

  // Encodings against the RTL field constants
  task automatic test_encodings();
    skh_ctx_t ctx;
    bit [200:0] bits;
    skh_entry_t entry;
    bit [121:0] packed_entry;
    skh_sdcmd_t cmd;
    bit [SDC_W-1:0] cmd_bits;

    ctx = make_ctx(PRIV_S, 1'b1, 64'h8000_0000_0000_1111, 64'h9000_0000_0000_2222,
                   64'h8000_0000_0000_3333);
    ctx.mxr = 1'b1;
    ctx.hadue = 1'b1;
    bits = skh_pack_ctx(ctx);
    checks++;
    if (bits[CTX_PRIV_LSB+:PRIV_W] != PRIV_S || !bits[CTX_VIRT] || bits[CTX_SUM] ||
        !bits[CTX_MXR] || !bits[CTX_HADUE] || bits[CTX_ADUE] ||
        bits[CTX_SATP_LSB+:64] != ctx.satp || bits[CTX_VSATP_LSB+:64] != ctx.vsatp ||
        bits[CTX_HGATP_LSB+:64] != ctx.hgatp || skh_unpack_ctx(
            bits
        ) != ctx) begin
      fail($sformatf("context packing wrong: %h", bits));
    end

    entry = '0;
    entry.gd = 1'b1;
    entry.s1en = 1'b1;
    entry.is_global = 1'b1;
    entry.virt = 1'b1;
    entry.asid = 16'h8001;
    entry.vmid = 14'h2001;
    entry.ppn = 36'h8_0000_0001;
    entry.vpn = 38'h20_0000_0001;
    entry.size = PGSZ_1G;
    entry.s1size = PGSZ_2M;
    packed_entry = skh_pack_entry(entry);
    checks++;
    if (!packed_entry[L1E_GD] || !packed_entry[L1E_S1EN] || !packed_entry[L1E_GLOBAL] ||
        !packed_entry[L1E_VIRT] || packed_entry[L1E_ASID_LSB+:ASID_W] != 16'h8001 ||
        packed_entry[L1E_VMID_LSB+:VMID_W] != 14'h2001 ||
        packed_entry[L1E_PPN_LSB+:PPN_W] != 36'h8_0000_0001 ||
        packed_entry[L1E_VPN_LSB+:VPN_W] != 38'h20_0000_0001 ||
        packed_entry[L1E_SIZE_LSB+:PGSZ_W] != PGSZ_1G ||
        packed_entry[L1E_S1SIZE_LSB+:PGSZ_W] != PGSZ_2M || $countones(
            packed_entry
        ) != 14 || L1E_W != 122) begin
      fail($sformatf("entry packing wrong: %h", packed_entry));
    end

    cmd = '0;
    cmd.kind = SDT_GPA;
    cmd.virt = 1'b1;
    cmd.vmid = 14'h2abc;
    cmd.asid = 16'hbeef;
    cmd.addr = 64'hdead_0000_0000_1000;
    cmd_bits = cmd;
    checks++;
    if (cmd_bits[SDC_TYPE_LSB+:SDT_W] != SDT_GPA || !cmd_bits[SDC_VIRT] ||
        cmd_bits[SDC_VMID_LSB+:VMID_W] != 14'h2abc || cmd_bits[SDC_ASID_LSB+:ASID_W] != 16'hbeef ||
        cmd_bits[SDC_ADDR_LSB+:64] != 64'hdead_0000_0000_1000 || SDC_W != $bits(
            cmd
        )) begin
      fail($sformatf("shootdown command packing wrong: %h", cmd_bits));
    end
  endtask

  // Builder placement
  task automatic test_builder();
    skh_pt_builder builder;
    bit [43:0] root;
    bit [43:0] root4;
    bit [47:0] addr;
    builder = new(mem, 48'h0400_1000, 48'h0010_0000);
    root = builder.new_root(1'b0);
    root4 = builder.new_root(1'b1);
    checks++;
    if (root != 44'h04001 || root4 != 44'h04004) begin
      fail($sformatf("builder roots %h %h, expected 04001 04004", root, root4));
    end

    // Sv39 0x4020_1000: indices 1, 1, 1
    builder.map(root, 3, 1'b0, 64'h4020_1000, 44'h1, 12, F_RWAD);
    addr = builder.pte_addr(root, 3, 1'b0, 64'h4020_1000, 2);
    checks++;
    if (addr != 48'h0400_1008) fail($sformatf("root PTE address %h", addr));
    addr = builder.pte_addr(root, 3, 1'b0, 64'h4020_1000, 0);
    checks++;
    if (addr != 48'h0400_9008 || mem.read64(addr) != 64'h0000_0000_0000_04C7) begin
      fail($sformatf("leaf PTE at %h = %h", addr, mem.read64(addr)));
    end
    checks++;
    if (builder.pte_addr(root, 3, 1'b0, 64'h8000_0000, 1) != '1) begin
      fail("pte_addr of a missing path should be all ones");
    end

    // Sv39x4 root index takes GPA bits 40:30
    builder.map(root4, 3, 1'b1, 64'h1_4000_0000, 44'h40000, 30, F_URWAD);
    addr = builder.pte_addr(root4, 3, 1'b1, 64'h1_4000_0000, 2);
    checks++;
    if (addr != 48'h0400_4028) fail($sformatf("x4 root PTE address %h", addr));
  endtask

  // Single stage, Sv39
  task automatic test_sv39();
    bit [43:0] root;
    skh_ctx_t s;
    skh_ctx_t u;
    skh_ctx_t sum;
    skh_ctx_t mxr;
    skh_ctx_t mmode;
    bit [47:0] addr;
    bit [63:0] pte;

    root = host.new_root(1'b0);
    checks++;
    if (root != 44'h800) fail($sformatf("first root %h, expected 800", root));
    s = make_ctx(PRIV_S, 1'b0, skh_atp(ATP_SV39, 16'h42, root), 0, 0);
    u = s;
    u.priv = PRIV_U;
    sum = s;
    sum.sum = 1'b1;
    mxr = s;
    mxr.mxr = 1'b1;

    // Permissions on 4 KiB pages
    host.map(root, 3, 1'b0, 64'h1000_2000, 44'h12345, 12, F_RWAD);
    host.map(root, 3, 1'b0, 64'h1000_3000, 44'h12346, 12, 8'h43);
    host.map(root, 3, 1'b0, 64'h1000_4000, 44'h12347, 12, 8'h47);
    host.map(root, 3, 1'b0, 64'h1000_5000, 44'h12348, 12, 8'h07);
    host.map(root, 3, 1'b0, 64'h1000_6000, 44'h12349, 12, F_URWAD);
    host.map(root, 3, 1'b0, 64'h1000_7000, 44'h1234a, 12, 8'hD9);
    host.map(root, 3, 1'b0, 64'h1000_8000, 44'h1234b, 12, 8'hC9);
    expect_xlate("rw load", s, 64'h1000_2123, SKH_ACC_LOAD, FLT_NONE, 50'h1234_5123);
    expect_xlate("rw store", s, 64'h1000_2ff8, SKH_ACC_STORE, FLT_NONE, 50'h1234_5ff8);
    expect_xlate("rw fetch", s, 64'h1000_2000, SKH_ACC_FETCH, FLT_PAGE);
    expect_xlate("ro load", s, 64'h1000_3010, SKH_ACC_LOAD, FLT_NONE, 50'h1234_6010);
    expect_xlate("ro store", s, 64'h1000_3010, SKH_ACC_STORE, FLT_PAGE);
    expect_xlate("clean store", s, 64'h1000_4010, SKH_ACC_STORE, FLT_PAGE);
    expect_xlate("clean load", s, 64'h1000_4010, SKH_ACC_LOAD, FLT_NONE, 50'h1234_7010);
    expect_xlate("A clear", s, 64'h1000_5010, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("U page no SUM", s, 64'h1000_6010, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("U page SUM", sum, 64'h1000_6010, SKH_ACC_LOAD, FLT_NONE, 50'h1234_9010);
    expect_xlate("U page SUM store", sum, 64'h1000_6010, SKH_ACC_STORE, FLT_NONE, 50'h1234_9010);
    expect_xlate("U page from U", u, 64'h1000_6010, SKH_ACC_STORE, FLT_NONE, 50'h1234_9010);
    expect_xlate("S page from U", u, 64'h1000_2010, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("U fetch from S", sum, 64'h1000_7010, SKH_ACC_FETCH, FLT_PAGE);
    expect_xlate("U fetch from U", u, 64'h1000_7010, SKH_ACC_FETCH, FLT_NONE, 50'h1234_a010);
    expect_xlate("X-only load", s, 64'h1000_8010, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("X-only load MXR", mxr, 64'h1000_8010, SKH_ACC_LOAD, FLT_NONE, 50'h1234_b010);
    expect_xlate("X-only fetch", s, 64'h1000_8010, SKH_ACC_FETCH, FLT_NONE, 50'h1234_b010);
    expect_xlate("X-only store MXR", mxr, 64'h1000_8010, SKH_ACC_STORE, FLT_PAGE);

    // Superpages
    host.map(root, 3, 1'b0, 64'h4020_0000, 44'h40400, 21, F_RWAD);
    host.map(root, 3, 1'b0, 64'h8000_0000, 44'hc0000, 30, F_RWAD);
    expect_xlate("2M", s, 64'h4021_2345, SKH_ACC_LOAD, FLT_NONE, 50'h4041_2345);
    expect_xlate("1G", s, 64'h8123_4567, SKH_ACC_STORE, FLT_NONE, 50'hc123_4567);
    host.set_pte(root, 3, 1'b0, 64'h4060_0000, 1, {10'b0, 44'h40401, 2'b00, F_RWAD});
    expect_xlate("misaligned 2M", s, 64'h4060_0010, SKH_ACC_LOAD, FLT_PAGE);
    host.set_pte(root, 3, 1'b0, 64'hc000_0000, 2, {10'b0, 44'hc0200, 2'b00, F_RWAD});
    expect_xlate("misaligned 1G", s, 64'hc000_0010, SKH_ACC_LOAD, FLT_PAGE);

    // Reserved and unsupported PTE bits
    host.set_pte(root, 3, 1'b0, 64'h1000_9000, 0,
                 64'h0040_0000_0000_0000 | {10'b0, 44'h1234c, 2'b00, F_RWAD});
    host.set_pte(root, 3, 1'b0, 64'h1000_a000, 0,
                 64'h2000_0000_0000_0000 | {10'b0, 44'h1234c, 2'b00, F_RWAD});
    host.set_pte(root, 3, 1'b0, 64'h1000_b000, 0,
                 64'h8000_0000_0000_0000 | {10'b0, 44'h1234c, 2'b00, F_RWAD});
    host.set_pte(root, 3, 1'b0, 64'h1000_c000, 0, {10'b0, 44'h1234c, 2'b11, F_RWAD});
    host.map(root, 3, 1'b0, 64'h1000_d000, 44'h1234d, 12, 8'hC5);
    expect_xlate("reserved bit 54", s, 64'h1000_9000, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("PBMT", s, 64'h1000_a000, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("N bit", s, 64'h1000_b000, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("RSW ignored", s, 64'h1000_c044, SKH_ACC_LOAD, FLT_NONE, 50'h1234_c044);
    expect_xlate("W without R", s, 64'h1000_d000, SKH_ACC_STORE, FLT_PAGE);
    expect_xlate("unmapped", s, 64'h1000_f000, SKH_ACC_LOAD, FLT_PAGE);

    // Non-leaf PTEs with A, D or U set, and a pointer at level 0
    host.map(root, 3, 1'b0, 64'h0_c000_0000 + 64'h4000_0000, 44'h1, 12, F_RWAD);
    pte = host.get_pte(root, 3, 1'b0, 64'h1_0000_0000, 2);
    host.set_pte(root, 3, 1'b0, 64'h1_0000_0000, 2, pte | 64'h40);
    expect_xlate("non-leaf A", s, 64'h1_0000_0000, SKH_ACC_LOAD, FLT_PAGE);
    host.set_pte(root, 3, 1'b0, 64'h1_0000_0000, 2, pte | 64'h80);
    expect_xlate("non-leaf D", s, 64'h1_0000_0000, SKH_ACC_LOAD, FLT_PAGE);
    host.set_pte(root, 3, 1'b0, 64'h1_0000_0000, 2, pte | 64'h10);
    expect_xlate("non-leaf U", s, 64'h1_0000_0000, SKH_ACC_LOAD, FLT_PAGE);
    host.set_pte(root, 3, 1'b0, 64'h1_0000_0000, 2, pte);
    expect_xlate("non-leaf clean", s, 64'h1_0000_0000, SKH_ACC_LOAD, FLT_NONE, 50'h1000);
    host.set_pte(root, 3, 1'b0, 64'h1000_e000, 0, {10'b0, 44'h1234e, 2'b00, 8'h01});
    expect_xlate("pointer at level 0", s, 64'h1000_e000, SKH_ACC_LOAD, FLT_PAGE);

    // Address checks
    host.map(root, 3, 1'b0, 64'hffff_ffc0_0000_3000, 44'h22222, 12, F_RWAD);
    expect_xlate("non-canonical", s, 64'h0000_0040_0000_3000, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("non-canonical high", s, 64'h7fff_ffc0_0000_3000, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("negative canonical", s, 64'hffff_ffc0_0000_3008, SKH_ACC_LOAD, FLT_NONE,
                 50'h2222_2008);
    host.map(root, 3, 1'b0, 64'h1001_0000, 44'h10_0000_0001, 12, F_RWAD);
    expect_xlate("leaf PA beyond 48 bits", s, 64'h1001_0000, SKH_ACC_LOAD, FLT_ACCESS);
    host.set_pte(root, 3, 1'b0, 64'h1_4000_0000, 2, {10'b0, 44'h800_0000_0000, 2'b00, 8'h01});
    expect_xlate("table PA beyond 48 bits", s, 64'h1_4000_0000, SKH_ACC_LOAD, FLT_ACCESS);

    // Response error on a PTE read
    host.map(root, 3, 1'b0, 64'h1010_0000, 44'h12350, 12, F_RWAD);
    addr = host.pte_addr(root, 3, 1'b0, 64'h1010_0000, 0);
    model.set_error_line(addr, 1'b1);
    expect_xlate("PTE read error", s, 64'h1010_0000, SKH_ACC_LOAD, FLT_ACCESS);
    expect_walk_fault("PTE read error walk", s, 64'h1010_0000, FLT_ACCESS);
    model.set_error_line(addr, 1'b0);
    expect_xlate("PTE read error cleared", s, 64'h1010_0000, SKH_ACC_LOAD, FLT_NONE, 50'h1235_0000);

    // No translation: M-mode and Bare
    mmode = s;
    mmode.priv = PRIV_M;
    expect_xlate("M-mode", mmode, 64'h1234_5678_9abc, SKH_ACC_STORE, FLT_NONE, 50'h1234_5678_9abc);
    expect_xlate("M-mode wide", mmode, 64'h0001_0000_0000_0000, SKH_ACC_LOAD, FLT_ACCESS);
    mmode = make_ctx(PRIV_S, 1'b0, 0, 0, 0);
    expect_xlate("Bare", mmode, 64'h0000_ffff_ffff_fff8, SKH_ACC_FETCH, FLT_NONE,
                 50'hffff_ffff_fff8);
    expect_xlate("Bare wide", mmode, 64'h8000_0000_0000_0000, SKH_ACC_FETCH, FLT_ACCESS);

    // Entries
    host.map(root, 3, 1'b0, 64'h1003_0000, 44'h1234f, 12, 8'hE7);
    expect_entry("entry 4K", s, 64'h1000_2123, entry_of(
                 38'h10002, 36'h12345, 0, 0, 16'h42, 0, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11111));
    expect_entry("entry A clear kept", s, 64'h1000_5000, entry_of(
                 38'h10005, 36'h12348, 0, 0, 16'h42, 0, PGSZ_4K, PGSZ_4K, 1, 6'b110000, 5'b11111));
    expect_entry("entry global", s, 64'h1003_0fff, entry_of(
                 38'h10030, 36'h1234f, 0, 0, 16'h0, 1, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11111));
    expect_entry("entry 2M", s, 64'h4021_2345, entry_of(
                 38'h40200, 36'h40400, 0, 0, 16'h42, 0, PGSZ_2M, PGSZ_2M, 1, 6'b110011, 5'b11111));
    expect_entry("entry 1G", s, 64'h8123_4567, entry_of(
                 38'h80000, 36'hc0000, 0, 0, 16'h42, 0, PGSZ_1G, PGSZ_1G, 1, 6'b110011, 5'b11111));
    expect_entry(
        "entry negative", s, 64'hffff_ffc0_0000_3008, entry_of(
        38'h3f_fc00_0003, 36'h22222, 0, 0, 16'h42, 0, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11111));
    expect_walk_fault("walk misaligned", s, 64'h4060_0010, FLT_PAGE);
    expect_walk_fault("walk PA beyond", s, 64'h1001_0000, FLT_ACCESS);

    // Global bit on a non-leaf PTE makes the whole subtree global
    host.map(root, 3, 1'b0, 64'h1_8000_1000, 44'h1, 12, F_RWAD);
    pte = host.get_pte(root, 3, 1'b0, 64'h1_8000_1000, 2);
    host.set_pte(root, 3, 1'b0, 64'h1_8000_1000, 2, pte | 64'h20);
    expect_entry("entry global from non-leaf", s, 64'h1_8000_1000, entry_of(
                 38'h180001, 36'h1, 0, 0, 16'h0, 1, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11111));
  endtask

  // Single stage, Sv48
  task automatic test_sv48();
    bit [43:0] root;
    skh_ctx_t s;
    root = host.new_root(1'b0);
    s = make_ctx(PRIV_S, 1'b0, skh_atp(ATP_SV48, 16'h7, root), 0, 0);
    host.map(root, 4, 1'b0, 64'h0000_7fff_ffff_f000, 44'h33333, 12, F_RWAD);
    host.map(root, 4, 1'b0, 64'h0000_0080_4000_0000, 44'h40000, 30, F_RWAD);
    host.map(root, 4, 1'b0, 64'hffff_8000_0020_0000, 44'h200, 21, F_RWAD);
    host.set_pte(root, 4, 1'b0, 64'h0000_0100_0000_0000, 3, {10'b0, 44'h0, 2'b00, F_RWAD});
    expect_xlate("Sv48 4K", s, 64'h0000_7fff_ffff_fabc, SKH_ACC_LOAD, FLT_NONE, 50'h3333_3abc);
    expect_xlate("Sv48 1G", s, 64'h0000_0080_4000_0010, SKH_ACC_LOAD, FLT_NONE, 50'h4000_0010);
    expect_xlate("Sv48 negative 2M", s, 64'hffff_8000_003f_fff0, SKH_ACC_STORE, FLT_NONE,
                 50'h003f_fff0);
    expect_xlate("Sv48 non-canonical", s, 64'h0000_8000_0000_0000, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("Sv48 non-canonical 2", s, 64'hfffe_8000_0020_0000, SKH_ACC_LOAD, FLT_PAGE);
    expect_xlate("Sv48 level-3 leaf", s, 64'h0000_0100_0000_0000, SKH_ACC_LOAD, FLT_PAGE);
    expect_entry(
        "Sv48 entry 4K", s, 64'h0000_7fff_ffff_fabc, entry_of(
        38'h7_ffff_ffff, 36'h33333, 0, 0, 16'h7, 0, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11111));
    expect_entry("Sv48 entry negative", s, 64'hffff_8000_003f_fff0, entry_of(
                 38'h38_0000_0200, 36'h200, 0, 0, 16'h7, 0, PGSZ_2M, PGSZ_2M, 1, 6'b110011, 5'b11111
                 ));
  endtask

  // Two stages, Sv39 over Sv39x4
  task automatic test_sv39x4();
    skh_pt_builder guest;
    skh_pt_builder guest_xonly;
    skh_pt_builder guest_noa;
    bit [43:0] vroot_noa;
    bit [43:0] groot;
    bit [43:0] vroot;
    bit [43:0] vroot_xonly;
    bit [63:0] hgatp;
    skh_ctx_t vs;
    skh_ctx_t ctx;

    groot = host.new_root(1'b1);
    hgatp = skh_atp(ATP_SV39, 16'h155, groot);
    guest = new(mem, 48'h0100_0000, 48'h0010_0000);
    host.map_range(groot, 3, 1'b1, 64'h0100_0000, 48'h0100_0000, 48'h0020_0000, F_URWAD);
    vroot = guest.new_root(1'b0);
    checks++;
    if (vroot != 44'h1000) fail($sformatf("guest root %h", vroot));
    vs = make_ctx(PRIV_S, 1'b1, 0, skh_atp(ATP_SV39, 16'h9, vroot), hgatp);

    // Plain nested translation
    guest.map(vroot, 3, 1'b0, 64'h2000_3000, 44'h50123, 12, F_RWAD);
    host.map(groot, 3, 1'b1, 64'h5012_3000, 44'h70456, 12, F_URWAD);
    expect_xlate("nested load", vs, 64'h2000_3abc, SKH_ACC_LOAD, FLT_NONE, 50'h7045_6abc);
    expect_xlate("nested store", vs, 64'h2000_3abc, SKH_ACC_STORE, FLT_NONE, 50'h7045_6abc);
    expect_entry(
        "nested entry", vs, 64'h2000_3abc, entry_of(
        38'h20003, 36'h70456, 1, 14'h155, 16'h9, 0, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11011),
        50'h5012_3000);

    // G-stage faults on the final address
    guest.map(vroot, 3, 1'b0, 64'h2000_4000, 44'h50124, 12, F_RWAD);
    host.map(groot, 3, 1'b1, 64'h5012_4000, 44'h70457, 12, F_RWAD);
    expect_xlate("G leaf U clear", vs, 64'h2000_4010, SKH_ACC_LOAD, FLT_GUEST_PAGE, 50'h5012_4010);
    expect_walk_fault("G leaf U clear walk", vs, 64'h2000_4010, FLT_GUEST_PAGE, 50'h5012_4000,
                      1'b0);
    guest.map(vroot, 3, 1'b0, 64'h2000_5000, 44'h2000_0000, 12, F_RWAD);
    expect_xlate("GPA beyond Sv39x4", vs, 64'h2000_5008, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'h200_0000_0008);
    guest.map(vroot, 3, 1'b0, 64'h2000_6000, 44'h50125, 12, F_RWAD);
    expect_xlate("G unmapped", vs, 64'h2000_6008, SKH_ACC_STORE, FLT_GUEST_PAGE, 50'h5012_5008);

    // G-stage fault on a stage-1 table read
    ctx = vs;
    ctx.vsatp = skh_atp(ATP_SV39, 16'h9, 44'h30000);
    expect_xlate("implicit G fault", ctx, 64'h4000_3000, SKH_ACC_FETCH, FLT_GUEST_PAGE,
                 50'h3000_0008);
    expect_walk_fault("implicit G fault walk", ctx, 64'h4000_3000, FLT_GUEST_PAGE, 50'h3000_0008,
                      1'b1);

    // Stage-1 Bare under a G-stage
    ctx = vs;
    ctx.vsatp = 0;
    expect_xlate("vsatp Bare", ctx, 64'h5012_3def, SKH_ACC_LOAD, FLT_NONE, 50'h7045_6def);
    expect_xlate("vsatp Bare wide", ctx, 64'h200_0000_0000, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'h200_0000_0000);
    expect_xlate("vsatp Bare negative", ctx, 64'hffff_ffff_ffff_f000, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 0, 0);
    expect_entry(
        "vsatp Bare entry", ctx, 64'h5012_3def, entry_of(
        38'h50123, 36'h70456, 1, 14'h155, 16'h0, 1, PGSZ_4K, PGSZ_4K, 0, 6'b111111, 5'b11011),
        50'h5012_3000);

    // Page size combinations
    host.map(groot, 3, 1'b1, 64'h6000_0000, 44'h80200, 21, F_URWAD);
    guest.map(vroot, 3, 1'b0, 64'h2000_7000, 44'h60005, 12, F_RWAD);
    expect_xlate("S1 4K over G 2M", vs, 64'h2000_7123, SKH_ACC_LOAD, FLT_NONE, 50'h8020_5123);
    expect_entry(
        "S1 4K over G 2M entry", vs, 64'h2000_7123, entry_of(
        38'h20007, 36'h80205, 1, 14'h155, 16'h9, 0, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11011),
        50'h6000_5000);
    guest.map(vroot, 3, 1'b0, 64'h2040_0000, 44'h60400, 21, F_RWAD);
    host.map(groot, 3, 1'b1, 64'h6041_2000, 44'h71234, 12, F_URWAD);
    expect_xlate("S1 2M over G 4K", vs, 64'h2041_2345, SKH_ACC_LOAD, FLT_NONE, 50'h7123_4345);
    expect_entry(
        "S1 2M over G 4K entry", vs, 64'h2041_2345, entry_of(
        38'h20412, 36'h71234, 1, 14'h155, 16'h9, 0, PGSZ_4K, PGSZ_2M, 1, 6'b110011, 5'b11011),
        50'h6041_2000);
    guest.map(vroot, 3, 1'b0, 64'h4000_0000, 44'h80000, 30, F_RWAD);
    host.map(groot, 3, 1'b1, 64'h8020_0000, 44'h90000, 21, F_URWAD);
    expect_xlate("S1 1G over G 2M", vs, 64'h4021_0042, SKH_ACC_LOAD, FLT_NONE, 50'h9001_0042);
    expect_entry(
        "S1 1G over G 2M entry", vs, 64'h4021_0042, entry_of(
        38'h40200, 36'h90000, 1, 14'h155, 16'h9, 0, PGSZ_2M, PGSZ_1G, 1, 6'b110011, 5'b11011),
        50'h8020_0000);
    expect_xlate("S1 1G over G hole", vs, 64'h4061_0042, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'h8061_0042);

    // MXR: sstatus.MXR reaches both stages, vsstatus.MXR only stage 1
    host.map(groot, 3, 1'b1, 64'h5013_0000, 44'h70460, 12, 8'hD9);
    guest.map(vroot, 3, 1'b0, 64'h2000_8000, 44'h50130, 12, 8'hCB);
    expect_xlate("G X-only load", vs, 64'h2000_8010, SKH_ACC_LOAD, FLT_GUEST_PAGE, 50'h5013_0010);
    ctx = vs;
    ctx.vmxr = 1'b1;
    expect_xlate("G X-only load vMXR", ctx, 64'h2000_8010, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'h5013_0010);
    ctx = vs;
    ctx.mxr = 1'b1;
    expect_xlate("G X-only load MXR", ctx, 64'h2000_8010, SKH_ACC_LOAD, FLT_NONE, 50'h7046_0010);
    expect_xlate("G X-only fetch", vs, 64'h2000_8010, SKH_ACC_FETCH, FLT_NONE, 50'h7046_0010);
    guest.map(vroot, 3, 1'b0, 64'h2000_9000, 44'h50123, 12, 8'hC9);
    ctx = vs;
    ctx.vmxr = 1'b1;
    expect_xlate("S1 X-only load vMXR", ctx, 64'h2000_9010, SKH_ACC_LOAD, FLT_NONE, 50'h7045_6010);
    ctx = vs;
    ctx.mxr = 1'b1;
    expect_xlate("S1 X-only load MXR", ctx, 64'h2000_9010, SKH_ACC_LOAD, FLT_NONE, 50'h7045_6010);
    expect_xlate("S1 X-only load", vs, 64'h2000_9010, SKH_ACC_LOAD, FLT_PAGE);

    // Stage-1 tables on X-only guest pages: MXR does not help implicit reads
    guest_xonly = new(mem, 48'h0140_0000, 48'h0010_0000);
    host.map_range(groot, 3, 1'b1, 64'h0140_0000, 48'h0140_0000, 48'h0020_0000, 8'hD9);
    vroot_xonly = guest_xonly.new_root(1'b0);
    guest_xonly.map(vroot_xonly, 3, 1'b0, 64'h2000_3000, 44'h50123, 12, F_RWAD);
    ctx = vs;
    ctx.mxr = 1'b1;
    ctx.vsatp = skh_atp(ATP_SV39, 16'h9, vroot_xonly);
    expect_xlate("implicit read of X-only page", ctx, 64'h2000_3000, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'h0140_0000);

    // A and D at each stage
    host.map(groot, 3, 1'b1, 64'h5014_0000, 44'h70470, 12, 8'h17);
    guest.map(vroot, 3, 1'b0, 64'h2000_a000, 44'h50140, 12, F_RWAD);
    expect_xlate("G A clear", vs, 64'h2000_a010, SKH_ACC_LOAD, FLT_GUEST_PAGE, 50'h5014_0010);
    host.map(groot, 3, 1'b1, 64'h5015_0000, 44'h70480, 12, 8'h57);
    guest.map(vroot, 3, 1'b0, 64'h2000_b000, 44'h50150, 12, F_RWAD);
    expect_xlate("G D clear load", vs, 64'h2000_b010, SKH_ACC_LOAD, FLT_NONE, 50'h7048_0010);
    expect_xlate("G D clear store", vs, 64'h2000_b010, SKH_ACC_STORE, FLT_GUEST_PAGE,
                 50'h5015_0010);
    guest.map(vroot, 3, 1'b0, 64'h2000_c000, 44'h50150, 12, 8'h47);
    expect_xlate("S1 D clear before G D clear", vs, 64'h2000_c010, SKH_ACC_STORE, FLT_PAGE);
    guest_noa = new(mem, 48'h0160_0000, 48'h0010_0000);
    host.map_range(groot, 3, 1'b1, 64'h0160_0000, 48'h0160_0000, 48'h0020_0000, 8'h97);
    vroot_noa = guest_noa.new_root(1'b0);
    guest_noa.map(vroot_noa, 3, 1'b0, 64'h2000_3000, 44'h50123, 12, F_RWAD);
    ctx = vs;
    ctx.vsatp = skh_atp(ATP_SV39, 16'h9, vroot_noa);
    expect_xlate("G A clear on table page", ctx, 64'h4000_3abc, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'h0160_0008);
    expect_walk_fault("G A clear on table page walk", ctx, 64'h4000_3abc, FLT_GUEST_PAGE,
                      50'h0160_0008, 1'b1);

    // SUM at each stage
    guest.map(vroot, 3, 1'b0, 64'h2000_d000, 44'h50123, 12, F_URWAD);
    ctx = vs;
    ctx.sum = 1'b1;
    expect_xlate("guest U page host SUM", ctx, 64'h2000_d010, SKH_ACC_LOAD, FLT_PAGE);
    ctx = vs;
    ctx.vsum = 1'b1;
    expect_xlate("guest U page vSUM", ctx, 64'h2000_d010, SKH_ACC_LOAD, FLT_NONE, 50'h7045_6010);
    expect_xlate("guest U page no SUM", vs, 64'h2000_d010, SKH_ACC_LOAD, FLT_PAGE);
    ctx.priv = PRIV_U;
    expect_xlate("guest U page from VU", ctx, 64'h2000_d010, SKH_ACC_LOAD, FLT_NONE, 50'h7045_6010);
    expect_xlate("guest S page from VU", ctx, 64'h2000_3010, SKH_ACC_LOAD, FLT_PAGE);

    // Stage-1 permission fault wins over a G-stage fault of the final address
    guest.map(vroot, 3, 1'b0, 64'h2000_e000, 44'h5dead, 12, 8'h43);
    expect_xlate("S1 fault before G fault", vs, 64'h2000_e000, SKH_ACC_STORE, FLT_PAGE);
    expect_xlate("G fault after S1 pass", vs, 64'h2000_e000, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'h5dead_000);

    // G-stage Bare under V=1
    ctx =
        make_ctx(PRIV_S, 1'b1, 0, skh_atp(ATP_SV39, 16'h3, 44'h800), skh_atp(ATP_BARE, 16'h21, 0));
    expect_xlate("hgatp Bare", ctx, 64'h1000_2123, SKH_ACC_LOAD, FLT_NONE, 50'h1234_5123);
    expect_entry("hgatp Bare entry", ctx, 64'h1000_2123, entry_of(
                 38'h10002, 36'h12345, 1, 14'h21, 16'h3, 0, PGSZ_4K, PGSZ_4K, 1, 6'b110011, 5'b11111
                 ), 50'h1234_5000);
    ctx.vsatp = 0;
    expect_xlate("both Bare", ctx, 64'h0000_1234_5678_9000, SKH_ACC_LOAD, FLT_NONE,
                 50'h1234_5678_9000);
  endtask

  // Two stages, Sv48 over Sv48x4
  task automatic test_sv48x4();
    skh_pt_builder guest;
    bit [43:0] groot;
    bit [43:0] vroot;
    skh_ctx_t vs;
    groot = host.new_root(1'b1);
    guest = new(mem, 48'h0180_0000, 48'h0010_0000);
    host.map_range(groot, 4, 1'b1, 64'h0180_0000, 48'h0180_0000, 48'h0020_0000, F_URWAD);
    vroot = guest.new_root(1'b0);
    vs = make_ctx(PRIV_S, 1'b1, 0, skh_atp(ATP_SV48, 16'h1234, vroot),
                  skh_atp(ATP_SV48, 16'h3fff, groot));
    guest.map(vroot, 4, 1'b0, 64'h0000_7f00_0000_1000, 44'h3_0000_0001, 12, F_RWAD);
    host.map(groot, 4, 1'b1, 64'h3000_0000_1000, 44'h55555, 12, F_URWAD);
    expect_xlate("Sv48x4 load", vs, 64'h0000_7f00_0000_1234, SKH_ACC_LOAD, FLT_NONE, 50'h5555_5234);
    expect_entry("Sv48x4 entry", vs, 64'h0000_7f00_0000_1234, entry_of(
                 38'h7_f000_0001,
                 36'h55555,
                 1,
                 14'h3fff,
                 16'h1234,
                 0,
                 PGSZ_4K,
                 PGSZ_4K,
                 1,
                 6'b110011,
                 5'b11011
                 ), 50'h3000_0000_1000);
    guest.map(vroot, 4, 1'b0, 64'h0000_7f00_0000_2000, 44'h40_0000_0001, 12, F_RWAD);
    expect_xlate("GPA beyond Sv48x4", vs, 64'h0000_7f00_0000_2000, SKH_ACC_LOAD, FLT_GUEST_PAGE, 0,
                 0);
    vs.vsatp = 0;
    expect_xlate("Sv48x4 vsatp Bare", vs, 64'h3000_0000_1010, SKH_ACC_LOAD, FLT_NONE,
                 50'h5555_5010);
    expect_xlate("Sv48x4 vsatp Bare wide", vs, 64'h4_0000_0000_0000, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 0, 0);
  endtask

  // Faults of the final address against stage-1 and G-stage leaf checks:
  // the G-stage walk of the final GPA fails on a PTE read or a table beyond
  // 48 bits, or its leaf lies beyond 48 bits with failing G-stage bits
  task automatic test_final_order(int levels);
    skh_pt_builder guest;
    bit [43:0] groot;
    bit [43:0] vroot;
    bit [63:0] region;
    bit [43:0] wide_ppn;
    skh_ctx_t vs;
    skh_ctx_t ctx;
    int variant;

    groot = host.new_root(1'b1);
    guest = new(mem, levels == 3 ? 48'h0200_0000 : 48'h0240_0000, 48'h0010_0000);
    host.map_range(groot, levels, 1'b1, levels == 3 ? 64'h0200_0000 : 64'h0240_0000,
                   levels == 3 ? 48'h0200_0000 : 48'h0240_0000, 48'h0020_0000, F_URWAD);
    vroot = guest.new_root(1'b0);
    vs = make_ctx(
        PRIV_S,
        1'b1,
        0,
        skh_atp(
            ATP_SV39, 16'h31, vroot
        ),
        skh_atp(
            levels == 3 ? ATP_SV39 : ATP_SV48, 16'h0321, groot)
    );

    // Root entries eight apart, so no root line is shared with the tables
    region = levels == 3 ? 64'h2_0000_0000 : 64'h400_0000_0000;
    wide_ppn = 44'h10_0000_0000;
    variant = 0;

    // Read error or wide table at every level of the final G-stage walk
    for (int level = levels - 1; level >= 0; level--) begin
      for (int kind = 0; kind < 2; kind++) begin
        bit [63:0] gpa;
        bit [63:0] va;
        string tag;
        if (kind == 1 && level == 0) continue;
        variant++;
        gpa = region * 64'(8 + variant) + 64'h5_3000;
        va = 64'h0000_0010_0000_0000 + 64'(variant) * 64'h10_0000;
        tag =
            $sformatf("x%0d level %0d %s", levels, level, kind == 0 ? "read error" : "wide table");
        host.map(groot, levels, 1'b1, gpa, 44'h7_7000 + 44'(variant), 12, F_URWAD);
        guest.map(vroot, 3, 1'b0, va, 44'(gpa >> 12), 12, 8'h43);
        guest.map(vroot, 3, 1'b0, va + 64'h1000, 44'(gpa >> 12), 12, 8'h07);
        guest.map(vroot, 3, 1'b0, va + 64'h2000, 44'(gpa >> 12), 12, 8'h47);
        guest.map(vroot, 3, 1'b0, va + 64'h3000, 44'(gpa >> 12), 12, 8'hCF);
        if (kind == 0) begin
          model.set_error_line(host.pte_addr(groot, levels, 1'b1, gpa, level), 1'b1);
        end else begin
          host.set_pte(groot, levels, 1'b1, gpa, level, {10'b0, wide_ppn, 2'b00, 8'h01});
        end
        expect_order({tag, ", RO page, store"}, vs, va + 64'h10, SKH_ACC_STORE, FLT_PAGE);
        expect_order({tag, ", RO page, load"}, vs, va + 64'h10, SKH_ACC_LOAD, FLT_ACCESS);
        expect_order({tag, ", RO page, fetch"}, vs, va + 64'h10, SKH_ACC_FETCH, FLT_PAGE);
        expect_order({tag, ", A clear, load"}, vs, va + 64'h1010, SKH_ACC_LOAD, FLT_PAGE);
        expect_order({tag, ", D clear, store"}, vs, va + 64'h2010, SKH_ACC_STORE, FLT_PAGE);
        expect_order({tag, ", D clear, load"}, vs, va + 64'h2010, SKH_ACC_LOAD, FLT_ACCESS);
        ctx = vs;
        ctx.priv = PRIV_U;
        expect_order({tag, ", S page, U load"}, ctx, va + 64'h3010, SKH_ACC_LOAD, FLT_PAGE);
        expect_order({tag, ", S page, S store"}, vs, va + 64'h3010, SKH_ACC_STORE, FLT_ACCESS);
        ctx = vs;
        ctx.vsatp = 0;
        expect_order({tag, ", vsatp Bare"}, ctx, gpa + 64'h18, SKH_ACC_STORE, FLT_ACCESS);
        if (kind == 0) begin
          model.set_error_line(host.pte_addr(groot, levels, 1'b1, gpa, level), 1'b0);
          expect_order({tag, " cleared, RO page, load"}, vs, va + 64'h10, SKH_ACC_LOAD, FLT_NONE, {
                       2'b00, 36'h7_7000 + 36'(variant), 12'h010});
        end
      end
    end

    // Wide G-stage leaves whose own bits fail: 4 KiB and 2 MiB
    for (int size = 0; size < 2; size++) begin
      bit [7:0] g_flags[6] = '{8'hD3, 8'hCF, 8'h97, 8'h57, 8'hD9, 8'hDF};
      for (int f = 0; f < 6; f++) begin
        bit [63:0] gpa;
        bit [63:0] page;
        bit [63:0] va;
        string tag;
        variant++;
        page = region * 64'(8 + variant) + (size == 0 ? 64'h6_1000 : 64'h60_0000);
        gpa  = page + (size == 0 ? 64'h0 : 64'h1_2000);
        va   = 64'h0000_0010_0000_0000 + 64'(variant) * 64'h10_0000;
        tag  = $sformatf("x%0d wide %s G leaf %h", levels, size == 0 ? "4K" : "2M", g_flags[f]);
        host.map(groot, levels, 1'b1, page, wide_ppn | (size == 0 ? 44'h123 : 44'h400),
                 size == 0 ? 12 : 21, g_flags[f]);
        guest.map(vroot, 3, 1'b0, va, 44'(gpa >> 12), 12, 8'hCF);
        guest.map(vroot, 3, 1'b0, va + 64'h1000, 44'(gpa >> 12), 12, 8'h43);
        ctx = vs;
        ctx.mxr = 1'b1;
        case (f)
          // R only: stores fail at the G-stage, loads reach the wide address
          0: begin
            expect_order({tag, ", store"}, vs, va + 64'h28, SKH_ACC_STORE, FLT_GUEST_PAGE,
                         50'(gpa + 64'h28));
            expect_order({tag, ", load"}, vs, va + 64'h28, SKH_ACC_LOAD, FLT_ACCESS);
            expect_order({tag, ", fetch"}, vs, va + 64'h28, SKH_ACC_FETCH, FLT_GUEST_PAGE,
                         50'(gpa + 64'h28));
          end
          // U clear
          1: begin
            expect_order({tag, ", load"}, vs, va + 64'h30, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                         50'(gpa + 64'h30));
          end
          // A clear
          2: begin
            expect_order({tag, ", load"}, vs, va + 64'h38, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                         50'(gpa + 64'h38));
          end
          // D clear
          3: begin
            expect_order({tag, ", store"}, vs, va + 64'h40, SKH_ACC_STORE, FLT_GUEST_PAGE,
                         50'(gpa + 64'h40));
            expect_order({tag, ", load"}, vs, va + 64'h40, SKH_ACC_LOAD, FLT_ACCESS);
          end
          // X only: loads need sstatus.MXR
          4: begin
            expect_order({tag, ", load"}, vs, va + 64'h48, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                         50'(gpa + 64'h48));
            expect_order({tag, ", load MXR"}, ctx, va + 64'h48, SKH_ACC_LOAD, FLT_ACCESS);
            expect_order({tag, ", fetch"}, vs, va + 64'h48, SKH_ACC_FETCH, FLT_ACCESS);
          end
          // Every bit set
          default: begin
            expect_order({tag, ", load"}, vs, va + 64'h50, SKH_ACC_LOAD, FLT_ACCESS);
            expect_order({tag, ", store"}, vs, va + 64'h50, SKH_ACC_STORE, FLT_ACCESS);
          end
        endcase
        expect_order({tag, ", RO VS page, store"}, vs, va + 64'h1058, SKH_ACC_STORE, FLT_PAGE);
        ctx = vs;
        ctx.vsatp = 0;
        expect_order({tag, ", vsatp Bare, store"}, ctx, gpa + 64'h60, SKH_ACC_STORE,
                     f == 5 ? FLT_ACCESS : FLT_GUEST_PAGE, 50'(gpa + 64'h60));
      end
    end

    // Single stage: the final-address access fault comes after the leaf checks
    ctx = make_ctx(PRIV_S, 1'b0, skh_atp(ATP_SV39, 16'h32, vroot), 0, 0);
    guest.map(vroot, 3, 1'b0, 64'h0000_0020_0000_0000, wide_ppn | 44'h55, 12, 8'h43);
    expect_order("single stage wide leaf, RO, store", ctx, 64'h0000_0020_0000_0010, SKH_ACC_STORE,
                 FLT_PAGE);
    expect_order("single stage wide leaf, RO, load", ctx, 64'h0000_0020_0000_0010, SKH_ACC_LOAD,
                 FLT_ACCESS);
  endtask

  // Shootdown matching
  task automatic test_matching();
    skh_entry_t entry;
    skh_sdcmd_t cmd;
    skh_ctx_t   ctx;
    entry = entry_of(38'h20412, 36'h71234, 1, 14'h155, 16'h9, 0, PGSZ_4K, PGSZ_2M, 1, 6'b110011,
                     5'b11011);
    cmd = '0;
    cmd.virt = 1'b1;
    cmd.vmid = 14'h155;
    cmd.asid = 16'h9;
    cmd.addr = 64'h2040_0000;
    cmd.kind = SDT_ADDR_ASID;
    checks++;
    if (!skh_ref_model::entry_matches(cmd, entry)) fail("ADDR_ASID in the stage-1 superpage");
    cmd.addr = 64'h2060_0000;
    checks++;
    if (skh_ref_model::entry_matches(cmd, entry)) fail("ADDR_ASID outside the superpage");
    cmd.kind = SDT_ASID;
    checks++;
    if (!skh_ref_model::entry_matches(cmd, entry)) fail("ASID");
    cmd.asid = 16'ha;
    checks++;
    if (skh_ref_model::entry_matches(cmd, entry)) fail("other ASID");
    cmd.kind = SDT_GPA;
    checks++;
    if (!skh_ref_model::entry_matches(cmd, entry)) fail("GPA over-invalidates the VMID");
    cmd.vmid = 14'h156;
    checks++;
    if (skh_ref_model::entry_matches(cmd, entry)) fail("GPA of another VMID");
    cmd.kind = SDT_VMID;
    cmd.virt = 1'b0;
    checks++;
    if (skh_ref_model::entry_matches(cmd, entry)) fail("host VMID command on a guest entry");
    cmd.kind = SDT_GLOBAL;
    checks++;
    if (!skh_ref_model::entry_matches(cmd, entry)) fail("GLOBAL");
    entry.is_global = 1'b1;
    entry.asid = 0;
    cmd.kind = SDT_ASID;
    cmd.virt = 1'b1;
    cmd.vmid = 14'h155;
    cmd.asid = 0;
    checks++;
    if (skh_ref_model::entry_matches(cmd, entry)) fail("ASID on a global entry");
    cmd.kind = SDT_ADDR;
    cmd.addr = 64'h2041_2fff;
    checks++;
    if (!skh_ref_model::entry_matches(cmd, entry)) fail("ADDR on a global entry");

    ctx = make_ctx(PRIV_S, 1'b0, skh_atp(ATP_SV39, 16'h42, 44'h800), 0, 0);
    cmd = '0;
    cmd.kind = SDT_ADDR_ASID;
    cmd.asid = 16'h42;
    cmd.addr = 64'h1000_0000;
    checks++;
    if (!skh_ref_model::walk_matches(cmd, ctx, 38'h3ffff)) fail("walk in the same 1 GiB");
    checks++;
    if (skh_ref_model::walk_matches(cmd, ctx, 38'h40000)) fail("walk in another 1 GiB");
  endtask

  // Random tables: the walker result checked the way the L1 checks it must
  // agree with the architectural answer, faults included. Some leaves lie
  // beyond 48 bits and some G-stage leaf lines answer with an error.
  task automatic test_random();
    skh_pt_builder guest;
    bit [43:0] groot;
    bit [43:0] sroot;
    bit [43:0] vroot;
    bit [63:0] pages[$];
    int mismatches;
    int agreed;
    int final_faults[4];
    groot = host.new_root(1'b1);
    sroot = host.new_root(1'b0);
    guest = new(mem, 48'h01c0_0000, 48'h0020_0000);
    host.map_range(groot, 3, 1'b1, 64'h01c0_0000, 48'h01c0_0000, 48'h0020_0000, F_URWAD);
    vroot = guest.new_root(1'b0);

    // Random leaves with every flag combination, some misaligned
    for (int i = 0; i < 200; i++) begin
      bit [63:0] va;
      int size_log2;
      bit [43:0] ppn;
      bit [43:0] gppn;
      va = 64'($urandom()) << 6 & 64'h3f_ffff_f000;
      size_log2 = ($urandom() % 4 == 0) ? 21 : 12;
      ppn = 44'($urandom()) & 44'h3ff_fe00;
      if ($urandom() % 8 == 0) ppn = ppn | 44'h1;
      gppn = 44'h40000 | (ppn & 44'h3ffff);
      host.map(sroot, 3, 1'b0, va, ppn | ($urandom() % 10 == 0 ? 44'h10_0000_0000 : 44'h0),
               size_log2, 8'($urandom()) | 8'h01);
      guest.map(vroot, 3, 1'b0, va, gppn, size_log2, 8'($urandom()) | 8'h01);
      host.map(groot, 3, 1'b1, 64'({gppn, 12'b0}),
               ppn | ($urandom() % 6 == 0 ? 44'h20_0000_0000 : 44'h0), 12, 8'($urandom()) | 8'h01);
      if ($urandom() % 12 == 0) begin
        model.set_error_line(host.pte_addr(groot, 3, 1'b1, 64'({gppn, 12'b0}), 0), 1'b1);
      end
      pages.push_back(va | 64'($urandom() & 32'hff8));
    end

    mismatches = 0;
    agreed = 0;
    foreach (pages[i]) begin
      for (int combo = 0; combo < 64; combo++) begin
        skh_ctx_t ctx;
        skh_acc_e acc;
        skh_walk_t walked;
        skh_xlate_t arch;
        skh_xlate_t checked;
        bit differ;
        acc = skh_acc_e'(combo % 3);
        ctx = make_ctx(
            combo[2] ? PRIV_U : PRIV_S,
            combo[3],
            skh_atp(
                ATP_SV39, 16'h5, sroot
            ),
            skh_atp(
                combo[4] ? ATP_SV39 : ATP_BARE, 16'h6, vroot
            ),
            skh_atp(
                ATP_SV39, 16'h7, groot)
        );
        ctx.sum = combo[5];
        ctx.vsum = combo[0];
        ctx.mxr = combo[1];
        ctx.vmxr = combo[5];
        walked = model.walk(ctx, pages[i]);
        arch = model.translate(ctx, pages[i], acc);
        checked = model.check_entry(ctx, pages[i], acc, walked);
        checks++;
        differ = arch != checked;
        if (walked.fault == FLT_NONE && !differ) agreed++;
        if (walked.fault != FLT_NONE && !walked.gpa_imp && !differ) final_faults[arch.fault]++;
        if (differ) begin
          mismatches++;
          if (mismatches <= 5) begin
            fail($sformatf(
                 "ctx %h va %h %s: architectural %s pa %h gpa %h, entry check %s pa %h gpa %h",
                 skh_pack_ctx(
                     ctx
                 ),
                 pages[i],
                 acc.name(),
                 skh_fault_name(
                     arch.fault
                 ),
                 arch.pa,
                 arch.gpa,
                 skh_fault_name(
                     checked.fault
                 ),
                 checked.pa,
                 checked.gpa
                 ));
          end
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%0d random disagreements", mismatches));
    if (agreed < 1000) fail($sformatf("only %0d random walks succeeded", agreed));
    for (int fault = int'(FLT_PAGE); fault <= int'(FLT_ACCESS); fault++) begin
      if (final_faults[fault] < 50) begin
        fail($sformatf(
             "only %0d %s faults came after a final-address fault of the walk",
             final_faults[fault],
             skh_fault_name(
                 2'(fault)
             )
             ));
      end
    end
    $display(
        "random: %0d successful walks agree with the architectural answer, and after a final-address fault %0d page, %0d guest-page and %0d access faults",
        agreed, final_faults[FLT_PAGE], final_faults[FLT_GUEST_PAGE], final_faults[FLT_ACCESS]);
  endtask

  // A/D writes of one walk, in order, against a hand-made list
  function automatic void expect_writes(string name, skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc,
                                        bit [1:0] fault, skh_ad_write_t want[$]);
    skh_xlate_t got;
    got = model.translate(ctx, va, acc);
    checks++;
    if (got.fault != fault) begin
      fail($sformatf(
           "%s: fault %s, expected %s", name, skh_fault_name(got.fault), skh_fault_name(fault)));
    end
    if (model.walk_writes.size() != want.size()) begin
      fail($sformatf("%s: %0d writes, expected %0d", name, model.walk_writes.size(), want.size()));
      return;
    end
    foreach (want[i]) begin
      if (model.walk_writes[i] != want[i]) begin
        fail($sformatf(
             "%s: write %0d is %h from %h to %h, expected %h from %h to %h",
             name,
             i,
             model.walk_writes[i].pa,
             model.walk_writes[i].old,
             model.walk_writes[i].value,
             want[i].pa,
             want[i].old,
             want[i].value
             ));
      end
    end
  endfunction

  function automatic skh_ad_write_t ad(bit [47:0] pa, bit [63:0] old, bit [7:0] bits);
    skh_ad_write_t write;
    write.pa = pa;
    write.old = old;
    write.value = old | 64'(bits);
    return write;
  endfunction

  task automatic test_ad();
    skh_pt_builder guest;
    bit [43:0] root;
    bit [43:0] groot;
    bit [43:0] vroot;
    bit [47:0] leaf;
    bit [47:0] vs_leaf;
    bit [47:0] g_table;
    bit [47:0] g_final;
    bit [63:0] old;
    bit [63:0] vs_old;
    bit [63:0] t_old;
    bit [63:0] f_old;
    skh_ctx_t s;
    skh_ctx_t vs;
    skh_ctx_t ctx;

    // Single stage, menvcfg.ADUE set
    root = host.new_root(1'b0);
    s = make_ctx(PRIV_S, 1'b0, skh_atp(ATP_SV39, 16'h77, root), 0, 0);
    s.adue = 1'b1;
    host.map(root, 3, 1'b0, 64'h3000_1000, 44'h33301, 12, 8'h0f);
    host.map(root, 3, 1'b0, 64'h3000_2000, 44'h33302, 12, 8'h03);
    leaf = host.pte_addr(root, 3, 1'b0, 64'h3000_1000, 0);
    old  = mem.read64(leaf);
    expect_writes("A for a load", s, 64'h3000_1008, SKH_ACC_LOAD, FLT_NONE,
                  '{ad(leaf, old, 8'h40)});
    expect_writes("A and D for a store", s, 64'h3000_1008, SKH_ACC_STORE, FLT_NONE,
                  '{ad(leaf, old, 8'hc0)});
    expect_writes("nothing for a store to a read-only page", s, 64'h3000_2008, SKH_ACC_STORE,
                  FLT_PAGE, '{});
    ctx = s;
    ctx.adue = 1'b0;
    ctx.hadue = 1'b1;
    expect_writes("Svade with menvcfg.ADUE clear", ctx, 64'h3000_1008, SKH_ACC_LOAD, FLT_PAGE, '{});
    model.cas_error_words[leaf[47:3]] = 1'b1;
    expect_writes("CAS error", s, 64'h3000_1008, SKH_ACC_LOAD, FLT_ACCESS, '{ad(leaf, old, 8'h40)});
    model.cas_error_words.delete(leaf[47:3]);

    // Sv39 over Sv39x4. One G-stage 2 MiB leaf with A and D clear holds
    // every VS-stage table, and the final page's G-stage leaf is clean.
    groot = host.new_root(1'b1);
    guest = new(mem, 48'h0300_0000, 48'h0010_0000);
    host.map(groot, 3, 1'b1, 64'h0300_0000, 44'h3000, 21, 8'h1f);
    vroot = guest.new_root(1'b0);
    guest.map(vroot, 3, 1'b0, 64'h2000_3000, 44'h50123, 12, 8'h0f);
    host.map(groot, 3, 1'b1, 64'h5012_3000, 44'h70456, 12, 8'h1f);
    vs = make_ctx(PRIV_S, 1'b1, 0, skh_atp(ATP_SV39, 16'h9, vroot),
                  skh_atp(ATP_SV39, 16'h2a, groot));
    vs.adue = 1'b1;
    vs.hadue = 1'b1;
    vs_leaf = guest.pte_addr(vroot, 3, 1'b0, 64'h2000_3000, 0);
    g_table = host.pte_addr(groot, 3, 1'b1, 64'h0300_0000, 1);
    g_final = host.pte_addr(groot, 3, 1'b1, 64'h5012_3000, 0);
    vs_old = mem.read64(vs_leaf);
    t_old = mem.read64(g_table);
    f_old = mem.read64(g_final);
    expect_writes("nested load", vs, 64'h2000_3010, SKH_ACC_LOAD, FLT_NONE,
                  '{
                      ad(g_table, t_old, 8'h40),
                      ad(g_table, t_old | 64'h40, 8'h80),
                      ad(vs_leaf, vs_old, 8'h40),
                      ad(g_final, f_old, 8'h40)
                  });
    expect_writes("nested store", vs, 64'h2000_3010, SKH_ACC_STORE, FLT_NONE,
                  '{
                      ad(g_table, t_old, 8'h40),
                      ad(g_table, t_old | 64'h40, 8'h80),
                      ad(vs_leaf, vs_old, 8'hc0),
                      ad(g_final, f_old, 8'hc0)
                  });

    // The table page with A set and D clear, menvcfg.ADUE clear: a guest-page
    // fault at the PTE's address
    mem.write64(g_table, t_old | 64'h40);
    ctx = vs;
    ctx.adue = 1'b0;
    expect_writes("table page D clear, menvcfg.ADUE clear", ctx, 64'h2000_3010, SKH_ACC_LOAD,
                  FLT_GUEST_PAGE, '{});
    expect_xlate("table page D clear, menvcfg.ADUE clear", ctx, 64'h2000_3010, SKH_ACC_LOAD,
                 FLT_GUEST_PAGE, 50'(vs_leaf));

    // A read-only table page
    mem.write64(g_table, (t_old | 64'hc0) & ~64'h4);
    expect_xlate("read-only table page", vs, 64'h2000_3010, SKH_ACC_LOAD, FLT_GUEST_PAGE,
                 50'(vs_leaf));
    expect_writes("read-only table page", vs, 64'h2000_3010, SKH_ACC_LOAD, FLT_GUEST_PAGE, '{});
    ctx = vs;
    ctx.hadue = 1'b0;
    expect_writes("read-only table page, henvcfg.ADUE clear", ctx, 64'h2000_3010, SKH_ACC_LOAD,
                  FLT_PAGE, '{});
    mem.write64(g_table, t_old);
  endtask

  // Faults a lookup may get while the home answers CASes of some PTEs with
  // the error flag, as a set of fault codes. gpa is checked on every
  // guest-page fault among them.
  function automatic void expect_window(string name, skh_ctx_t ctx, bit [63:0] va, skh_acc_e acc,
                                        bit [3:0] faults, bit [49:0] gpa = 0);
    skh_xlate_t choices[$];
    bit [3:0] seen;
    model.translate_window(ctx, va, acc, 64'd1000, 64'd1100, choices);
    checks++;
    seen = '0;
    foreach (choices[i]) begin
      seen[choices[i].fault] = 1'b1;
      if (choices[i].fault == FLT_GUEST_PAGE && choices[i].gpa != gpa) begin
        fail($sformatf("%s: %s guest-page fault at %h, expected %h", name, acc.name(),
                       choices[i].gpa, gpa));
      end
    end
    if (seen != faults) begin
      fail($sformatf("%s: %s may get faults %b (bit per code), expected %b", name, acc.name(),
                     seen, faults));
    end
  endfunction

  function automatic void cas_errors_at(bit [47:0] words[$]);
    model.cas_error_cycles.delete();
    foreach (words[i]) model.cas_error_cycles[words[i][47:3]] = '{64'd1050};
  endfunction

  // A store and a load merged into one walk. The fault of an update reaches
  // only the lookup that needs the update, except A of the G-stage leaf of a
  // table page, which every walk through that page needs.
  task automatic test_ad_merged();
    skh_pt_builder guest;
    bit [43:0] root;
    bit [43:0] groot;
    bit [43:0] vroot;
    bit [47:0] leaf;
    bit [47:0] vs_leaf;
    bit [47:0] g_table;
    bit [47:0] g_final;
    bit [63:0] t_old;
    bit [3:0] none;
    bit [3:0] page;
    bit [3:0] guest_page;
    bit [3:0] access;
    skh_ctx_t s;
    skh_ctx_t vs;

    none = 4'b0001 << FLT_NONE;
    page = 4'b0001 << FLT_PAGE;
    guest_page = 4'b0001 << FLT_GUEST_PAGE;
    access = 4'b0001 << FLT_ACCESS;
    model.error_lookback = 0;

    // Single stage
    root = host.new_root(1'b0);
    s = make_ctx(PRIV_S, 1'b0, skh_atp(ATP_SV39, 16'h78, root), 0, 0);
    s.adue = 1'b1;
    host.map(root, 3, 1'b0, 64'h3100_1000, 44'h33311, 12, 8'h47);
    host.map(root, 3, 1'b0, 64'h3100_2000, 44'h33312, 12, 8'h07);
    leaf = host.pte_addr(root, 3, 1'b0, 64'h3100_1000, 0);
    cas_errors_at('{leaf});
    expect_window("D CAS error", s, 64'h3100_1008, SKH_ACC_STORE, none | access);
    expect_window("D CAS error", s, 64'h3100_1010, SKH_ACC_LOAD, none);
    leaf = host.pte_addr(root, 3, 1'b0, 64'h3100_2000, 0);
    cas_errors_at('{leaf});
    expect_window("A and D CAS error", s, 64'h3100_2008, SKH_ACC_STORE, none | access);
    expect_window("A and D CAS error", s, 64'h3100_2010, SKH_ACC_LOAD, none | access);

    // Sv39 over Sv39x4, every VS-stage table in one read-only 2 MiB guest
    // page with A and D set, as while the hypervisor logs dirty pages
    groot = host.new_root(1'b1);
    guest = new(mem, 48'h0340_0000, 48'h0010_0000);
    host.map(groot, 3, 1'b1, 64'h0340_0000, 44'h3400, 21, 8'hd3);
    vroot = guest.new_root(1'b0);
    vs = make_ctx(PRIV_S, 1'b1, 0, skh_atp(ATP_SV39, 16'h9, vroot),
                  skh_atp(ATP_SV39, 16'h2b, groot));
    vs.adue  = 1'b1;
    vs.hadue = 1'b1;
    g_table  = host.pte_addr(groot, 3, 1'b1, 64'h0340_0000, 1);
    t_old    = mem.read64(g_table);
    guest.map(vroot, 3, 1'b0, 64'h2100_1000, 44'h51001, 12, 8'h47);
    host.map(groot, 3, 1'b1, 64'h5100_1000, 44'h71001, 12, 8'hd7);
    guest.map(vroot, 3, 1'b0, 64'h2100_2000, 44'h51002, 12, 8'h03);
    host.map(groot, 3, 1'b1, 64'h5100_2000, 44'h71002, 12, 8'hd7);
    vs_leaf = guest.pte_addr(vroot, 3, 1'b0, 64'h2100_1000, 0);

    // An error on the table page's leaf comes from a D CAS, which the load
    // does not need
    cas_errors_at('{g_table});
    expect_window("VS D denied", vs, 64'h2100_1008, SKH_ACC_STORE, guest_page, 50'(vs_leaf));
    expect_window("VS D denied", vs, 64'h2100_1010, SKH_ACC_LOAD, none);
    vs_leaf = guest.pte_addr(vroot, 3, 1'b0, 64'h2100_2000, 0);
    expect_window("VS A denied, R only", vs, 64'h2100_2008, SKH_ACC_STORE, page);
    expect_window("VS A denied, R only", vs, 64'h2100_2010, SKH_ACC_LOAD, guest_page,
                  50'(vs_leaf));

    // A of the table page's leaf is needed by every lookup through it
    mem.write64(g_table, t_old & ~64'h40);
    expect_window("table page A CAS error", vs, 64'h2100_1010, SKH_ACC_LOAD, none | access);
    mem.write64(g_table, t_old | 64'h04);

    // VS leaf and final G-stage leaf with D clear, writable table page
    vs_leaf = guest.pte_addr(vroot, 3, 1'b0, 64'h2100_1000, 0);
    cas_errors_at('{vs_leaf});
    expect_window("VS D CAS error", vs, 64'h2100_1008, SKH_ACC_STORE, none | access);
    expect_window("VS D CAS error", vs, 64'h2100_1010, SKH_ACC_LOAD, none);
    guest.map(vroot, 3, 1'b0, 64'h2100_3000, 44'h51003, 12, 8'hc7);
    host.map(groot, 3, 1'b1, 64'h5100_3000, 44'h71003, 12, 8'h57);
    g_final = host.pte_addr(groot, 3, 1'b1, 64'h5100_3000, 0);
    cas_errors_at('{g_final});
    expect_window("G D CAS error", vs, 64'h2100_3008, SKH_ACC_STORE, none | access);
    expect_window("G D CAS error", vs, 64'h2100_3010, SKH_ACC_LOAD, none);
    mem.write64(g_final, mem.read64(g_final) & ~64'h40);
    expect_window("G A and D CAS error", vs, 64'h2100_3018, SKH_ACC_LOAD, none | access);

    model.cas_error_cycles.delete();
    mem.write64(g_table, t_old);
  endtask

  initial begin
    #1000000;
    $fatal(1, "watchdog expired");
  end

  task automatic test_config();
    #1;
    checks++;
    if (default_cfg != skh_pack_cfg(skh_cfg_reset())) begin
      fail($sformatf(
           "configuration defaults differ:\n  rtl %h\n  tb  %h",
           default_cfg,
           skh_pack_cfg(
               skh_cfg_reset()
           )
           ));
    end
  endtask

  initial begin
    mem   = new();
    host  = new(mem, 48'h0080_0000, 48'h0040_0000);
    model = new(mem);
    test_encodings();
    test_builder();
    test_sv39();
    test_sv48();
    test_sv39x4();
    test_sv48x4();
    test_final_order(3);
    test_final_order(4);
    test_matching();
    test_ad();
    test_random();
    test_ad_merged();
    test_config();
    if (errors == 0) $display("PASS tb_refmodel: %0d checks", checks);
    else $fatal(1, "FAIL tb_refmodel: %0d of %0d checks failed", errors, checks);
    $finish;
  end
endmodule
