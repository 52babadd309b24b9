// Address spaces and guests over the page-table builder

// PTE flag sets
localparam bit [7:0] PF_V = 8'h01;
localparam bit [7:0] PF_R = 8'h02;
localparam bit [7:0] PF_W = 8'h04;
localparam bit [7:0] PF_X = 8'h08;
localparam bit [7:0] PF_U = 8'h10;
localparam bit [7:0] PF_G = 8'h20;
localparam bit [7:0] PF_A = 8'h40;
localparam bit [7:0] PF_D = 8'h80;
localparam bit [7:0] PF_RWXAD = PF_V | PF_R | PF_W | PF_X | PF_A | PF_D;
localparam bit [7:0] PF_RWAD = PF_V | PF_R | PF_W | PF_A | PF_D;
localparam bit [7:0] PF_RA = PF_V | PF_R | PF_A;
localparam bit [7:0] PF_XA = PF_V | PF_X | PF_A;

// One address space: a root table, its mode and ASID
class skh_space;
  skh_pt_builder pt;
  bit [3:0] mode;
  int levels;
  bit [15:0] asid;
  bit [43:0] root;

  // Mappings made through map(), for picking addresses
  bit [63:0] page_va[$];
  int page_size_log2[$];

  function new(skh_pt_builder builder, bit [3:0] atp_mode, bit [15:0] space_asid);
    pt = builder;
    mode = atp_mode;
    asid = space_asid;
    levels = mode == ATP_SV48 ? 4 : 3;
    root = pt.new_root(1'b0);
  endfunction

  function bit [63:0] satp();
    return skh_atp(mode, asid, root);
  endfunction

  function skh_ctx_t ctx(bit [1:0] priv = PRIV_S, bit sum = 1'b0, bit mxr = 1'b0);
    skh_ctx_t c;
    c = '0;
    c.priv = priv;
    c.sum = sum;
    c.mxr = mxr;
    c.satp = satp();
    return c;
  endfunction

  function void map(bit [63:0] va, bit [43:0] ppn, int size_log2, bit [7:0] flags);
    pt.map(root, levels, 1'b0, va, ppn, size_log2, flags);
    page_va.push_back(va);
    page_size_log2.push_back(size_log2);
  endfunction

  function void set_pte(bit [63:0] va, int level, bit [63:0] pte);
    pt.set_pte(root, levels, 1'b0, va, level, pte);
  endfunction

  function bit [47:0] pte_addr(bit [63:0] va, int level);
    return pt.pte_addr(root, levels, 1'b0, va, level);
  endfunction

  function bit [47:0] leaf_addr(bit [63:0] va);
    int level;
    return pt.leaf_addr(root, levels, 1'b0, va, level);
  endfunction

  // Leaf of va with the given flags cleared, usually A or D
  function bit [47:0] clean(bit [63:0] va, bit [7:0] clear);
    return pt.clean_leaf(root, levels, 1'b0, va, clear);
  endfunction

  // Sign-extends a VA from the mode's top bit
  function bit [63:0] canonical(bit [63:0] va);
    int top;
    top = mode == ATP_SV48 ? 47 : 38;
    for (int b = top + 1; b < 64; b++) va[b] = va[top];
    return va;
  endfunction
endclass

// One guest: a G-stage root, its mode and VMID. The page-table pool is mapped
// one to one, so a space's tables serve as VS-stage tables at the same address.
class skh_guest;
  skh_pt_builder pt;
  bit [3:0] mode;
  int levels;
  bit [13:0] vmid;
  bit [43:0] root;

  function new(skh_pt_builder builder, bit [3:0] atp_mode, bit [13:0] guest_vmid,
               bit [47:0] identity_base, bit [47:0] identity_bytes);
    pt = builder;
    mode = atp_mode;
    vmid = guest_vmid;
    levels = mode == ATP_SV48 ? 4 : 3;
    root = pt.new_root(1'b1);
    identity(identity_base, identity_bytes);
  endfunction

  function void identity(bit [47:0] base, bit [47:0] bytes);
    pt.map_range(root, levels, 1'b1, 64'(base), base, bytes, PF_RWXAD | PF_U);
  endfunction

  function bit [63:0] hgatp();
    return {mode, 2'b00, vmid, root};
  endfunction

  function void map(bit [63:0] gpa, bit [43:0] ppn, int size_log2, bit [7:0] flags);
    pt.map(root, levels, 1'b1, gpa, ppn, size_log2, flags);
  endfunction

  function bit [47:0] leaf_addr(bit [63:0] gpa);
    int level;
    return pt.leaf_addr(root, levels, 1'b1, gpa, level);
  endfunction

  function bit [47:0] clean(bit [63:0] gpa, bit [7:0] clear);
    return pt.clean_leaf(root, levels, 1'b1, gpa, clear);
  endfunction

  // A VS-stage context, or a G-stage-only one when space is null
  function skh_ctx_t ctx(skh_space space, bit [1:0] priv = PRIV_S, bit vsum = 1'b0, bit vmxr = 1'b0,
                         bit mxr = 1'b0);
    skh_ctx_t c;
    c = '0;
    c.priv = priv;
    c.virt = 1'b1;
    c.vsum = vsum;
    c.vmxr = vmxr;
    c.mxr = mxr;
    c.vsatp = space == null ? 64'h0 : space.satp();
    c.hgatp = hgatp();
    return c;
  endfunction
endclass

// Bare context for a privilege
function automatic skh_ctx_t skh_bare_ctx(bit [1:0] priv);
  skh_ctx_t c;
  c = '0;
  c.priv = priv;
  return c;
endfunction

