// Page-table builder over the memory model

class skh_pt_builder;
  skh_mem mem;
  bit [47:0] pool_base;
  bit [47:0] pool_bytes;
  bit [47:0] next_free;

  function new(skh_mem memory, bit [47:0] base, bit [47:0] bytes);
    mem = memory;
    pool_base = base;
    pool_bytes = bytes;
    next_free = base;
  endfunction

  // Zeroed, naturally aligned table pages from the pool
  function bit [43:0] alloc(int bytes);
    bit [47:0] base;
    base = (next_free + 48'(bytes - 1)) & ~48'(bytes - 1);
    if (base + 48'(bytes) > pool_base + pool_bytes) begin
      $fatal(1, "page-table pool exhausted (base %h, %0d bytes)", pool_base, pool_bytes);
    end
    for (int offset = 0; offset < bytes; offset += 8) mem.write64(base + 48'(offset), 64'd0);
    next_free = base + 48'(bytes);
    return 44'(base >> 12);
  endfunction

  function bit [43:0] new_root(bit x4);
    return alloc(x4 ? 16384 : 4096);
  endfunction

  function bit [47:0] used_bytes();
    return next_free - pool_base;
  endfunction

  // Index of va at a level; the root of an x4 table takes two more bits
  static function int unsigned vpn_index(int levels, bit x4, bit [63:0] va, int level);
    int unsigned index;
    index = 32'(va[12+9*level+:9]);
    if (x4 && level == levels - 1) index = 32'(va[12+9*level+:11]);
    return index;
  endfunction

  static function bit [47:0] entry_addr(bit [43:0] table_ppn, int levels, bit x4, bit [63:0] va,
                                        int level);
    bit [55:0] addr;
    addr = {table_ppn, 12'b0} + 56'(vpn_index(levels, x4, va, level) * 8);
    return addr[47:0];
  endfunction

  static function bit is_pointer(bit [63:0] pte);
    return pte[PTE_V] && !pte[PTE_R] && !pte[PTE_W] && !pte[PTE_X];
  endfunction

  // Table page of va at a level, making missing tables on the way down
  function bit [43:0] table_at(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va, int level);
    bit [43:0] table_ppn;
    table_ppn = root_ppn;
    for (int current = levels - 1; current > level; current--) begin
      bit [47:0] addr;
      bit [63:0] pte;
      addr = entry_addr(table_ppn, levels, x4, va, current);
      pte  = mem.read64(addr);
      if (is_pointer(pte)) begin
        table_ppn = pte[PTE_PPN_LSB+:PTE_PPN_W];
      end else begin
        table_ppn = alloc(4096);
        mem.write64(addr, {10'b0, table_ppn, 2'b00, 8'h01});
      end
    end
    return table_ppn;
  endfunction

  function void map(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va, bit [43:0] ppn,
                    int size_log2, bit [7:0] flags);
    int level;
    bit [43:0] table_ppn;
    if (size_log2 != 12 && size_log2 != 21 && size_log2 != 30) begin
      $fatal(1, "map: page size 2^%0d not supported", size_log2);
    end
    level = (size_log2 - 12) / 9;
    table_ppn = table_at(root_ppn, levels, x4, va, level);
    mem.write64(entry_addr(table_ppn, levels, x4, va, level), {10'b0, ppn, 2'b00, flags});
  endfunction

  // Maps [va, va + bytes) to [pa, pa + bytes) with the largest pages both allow
  function void map_range(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va, bit [47:0] pa,
                          bit [47:0] bytes, bit [7:0] flags);
    bit [63:0] offset;
    offset = 0;
    while (offset < 64'(bytes)) begin
      int size_log2;
      bit [63:0] here_va;
      bit [63:0] here_pa;
      here_va   = va + offset;
      here_pa   = 64'(pa) + offset;
      size_log2 = 12;
      for (int candidate = 30; candidate > 12; candidate -= 9) begin
        bit [63:0] mask;
        mask = (64'd1 << candidate) - 1;
        if (size_log2 == 12 && (here_va & mask) == 0 && (here_pa & mask) == 0 &&
            64'(bytes) - offset > mask) begin
          size_log2 = candidate;
        end
      end
      map(root_ppn, levels, x4, here_va, 44'(here_pa >> 12), size_log2, flags);
      offset += 64'd1 << size_log2;
    end
  endfunction

  function void set_pte(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va, int level,
                        bit [63:0] pte);
    bit [43:0] table_ppn;
    table_ppn = table_at(root_ppn, levels, x4, va, level);
    mem.write64(entry_addr(table_ppn, levels, x4, va, level), pte);
  endfunction

  // All ones when the path to that level does not exist
  function bit [47:0] pte_addr(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va, int level);
    bit [43:0] table_ppn;
    table_ppn = root_ppn;
    for (int current = levels - 1; current > level; current--) begin
      bit [63:0] pte;
      pte = mem.read64(entry_addr(table_ppn, levels, x4, va, current));
      if (!is_pointer(pte)) return '1;
      table_ppn = pte[PTE_PPN_LSB+:PTE_PPN_W];
    end
    return entry_addr(table_ppn, levels, x4, va, level);
  endfunction

  // Leaf PTE that maps va and its level, or all ones and -1 when there is none
  function bit [47:0] leaf_addr(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va,
                                output int level);
    bit [43:0] table_ppn;
    table_ppn = root_ppn;
    for (level = levels - 1; level >= 0; level--) begin
      bit [47:0] addr;
      bit [63:0] pte;
      addr = entry_addr(table_ppn, levels, x4, va, level);
      pte  = mem.read64(addr);
      if (!is_pointer(pte)) return addr;
      table_ppn = pte[PTE_PPN_LSB+:PTE_PPN_W];
    end
    level = -1;
    return '1;
  endfunction

  // Clears flags of the leaf that maps va, so that a walk has A or D to set
  function bit [47:0] clean_leaf(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va,
                                 bit [7:0] clear);
    bit [47:0] addr;
    int level;
    addr = leaf_addr(root_ppn, levels, x4, va, level);
    if (addr == '1) $fatal(1, "clean_leaf: no leaf maps %h", va);
    mem.write64(addr, mem.read64(addr) & ~64'(clear));
    return addr;
  endfunction

  function bit [63:0] get_pte(bit [43:0] root_ppn, int levels, bit x4, bit [63:0] va, int level);
    bit [47:0] addr;
    addr = pte_addr(root_ppn, levels, x4, va, level);
    if (addr == '1) return 64'd0;
    return mem.read64(addr);
  endfunction
endclass
