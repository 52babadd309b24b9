// Testbench types and encodings shared by the reference model and the benches

// The shared RTL constants are part of the package, so a bench that imports
// skh_tb_pkg must not include skh_defs.vh again.
`include "skh_defs.vh"

typedef struct packed {
  bit [1:0] priv;
  bit virt, sum, mxr, vsum, vmxr, adue, hadue;
  bit [63:0] satp, vsatp, hgatp;
} skh_ctx_t;

function automatic bit [200:0] skh_pack_ctx(skh_ctx_t c);
  bit [200:0] bits;
  bits = '0;
  bits[CTX_PRIV_LSB+:PRIV_W] = c.priv;
  bits[CTX_VIRT] = c.virt;
  bits[CTX_SUM] = c.sum;
  bits[CTX_MXR] = c.mxr;
  bits[CTX_VSUM] = c.vsum;
  bits[CTX_VMXR] = c.vmxr;
  bits[CTX_ADUE] = c.adue;
  bits[CTX_HADUE] = c.hadue;
  bits[CTX_SATP_LSB+:64] = c.satp;
  bits[CTX_VSATP_LSB+:64] = c.vsatp;
  bits[CTX_HGATP_LSB+:64] = c.hgatp;
  return bits;
endfunction

function automatic skh_ctx_t skh_unpack_ctx(bit [200:0] bits);
  skh_ctx_t c;
  c.priv  = bits[CTX_PRIV_LSB+:PRIV_W];
  c.virt  = bits[CTX_VIRT];
  c.sum   = bits[CTX_SUM];
  c.mxr   = bits[CTX_MXR];
  c.vsum  = bits[CTX_VSUM];
  c.vmxr  = bits[CTX_VMXR];
  c.adue  = bits[CTX_ADUE];
  c.hadue = bits[CTX_HADUE];
  c.satp  = bits[CTX_SATP_LSB+:64];
  c.vsatp = bits[CTX_VSATP_LSB+:64];
  c.hgatp = bits[CTX_HGATP_LSB+:64];
  return c;
endfunction

// satp, vsatp and hgatp values
function automatic bit [63:0] skh_atp(bit [3:0] mode, bit [15:0] id, bit [43:0] ppn);
  return {mode, id, ppn};
endfunction

typedef enum bit [1:0] {
  SKH_ACC_LOAD  = 0,
  SKH_ACC_STORE = 1,
  SKH_ACC_FETCH = 2
} skh_acc_e;

typedef struct {
  bit [47:0] pa;
  bit [1:0]  fault;
  bit [49:0] gpa;
} skh_xlate_t;

// Combined entry, fields in the same order as the L1E_* layout so that a
// plain cast gives the port encoding
typedef struct packed {
  bit gd, ga, gx, gw, gr;
  bit s1d, s1a, s1u, s1x, s1w, s1r;
  bit s1en;
  bit [1:0] s1size;
  bit [1:0] size;
  bit is_global;
  bit [15:0] asid;
  bit [13:0] vmid;
  bit virt;
  bit [35:0] ppn;
  bit [37:0] vpn;
} skh_entry_t;

function automatic bit [121:0] skh_pack_entry(skh_entry_t e);
  return e;
endfunction

function automatic skh_entry_t skh_unpack_entry(bit [121:0] bits);
  return bits;
endfunction

// What a walker returns to the miss queue for one (context, page)
typedef struct {
  skh_entry_t entry;
  bit [1:0] fault;
  bit [49:0] gpa;
  bit gpa_imp;
  int unsigned reads;
  bit [47:0] read_pa[24];
  bit [47:0] s1_leaf_pa;
  bit [63:0] s1_leaf_pte;
  bit [47:0] g_leaf_pa;
  bit [63:0] g_leaf_pte;
} skh_walk_t;

// Shootdown command (SDC_* layout)
typedef struct packed {
  bit [63:0] addr;
  bit [15:0] asid;
  bit [13:0] vmid;
  bit virt;
  bit [2:0] kind;
} skh_sdcmd_t;

function automatic string skh_fault_name(bit [1:0] fault);
  case (fault)
    FLT_NONE: return "none";
    FLT_PAGE: return "page";
    FLT_GUEST_PAGE: return "guest-page";
    default: return "access";
  endcase
endfunction

function automatic string skh_entry_str(skh_entry_t e);
  return $sformatf(
      "vpn=%h ppn=%h v=%0d vmid=%0h asid=%0h g=%0d size=%0d s1size=%0d s1en=%0d s1(rwxuad)=%0d%0d%0d%0d%0d%0d g(rwxad)=%0d%0d%0d%0d%0d",
      e.vpn,
      e.ppn,
      e.virt,
      e.vmid,
      e.asid,
      e.is_global,
      e.size,
      e.s1size,
      e.s1en,
      e.s1r,
      e.s1w,
      e.s1x,
      e.s1u,
      e.s1a,
      e.s1d,
      e.gr,
      e.gw,
      e.gx,
      e.ga,
      e.gd
  );
endfunction

// Configuration bundle (CFG_* layout) with the register reset values
typedef struct {
  bit valid[PT_ENTRIES];
  bit [13:0] vmid[PT_ENTRIES];
  bit [1:0] part[PT_ENTRIES];
  bit [7:0] way_mask[PARTS];
  bit [7:0] sp_mask[PARTS];
  bit [7:0] ctx_mask[PARTS];
  bit [7:0] wc_mask[PARTS];
  bit [3:0] part_quota[PARTS];
  bit [3:0] part_max[PARTS];
  bit [3:0] core_quota[MAX_CORES];
  bit [3:0] weight[MAX_CORES];
  bit [7:0] token_threshold;
  bit [9:0] snoop_limit;
  bit [15:0] grant_timeout;
} skh_cfg_t;

function automatic skh_cfg_t skh_cfg_reset();
  skh_cfg_t cfg;
  foreach (cfg.valid[e]) begin
    cfg.valid[e] = 1'b0;
    cfg.vmid[e]  = '0;
    cfg.part[e]  = '0;
  end
  foreach (cfg.way_mask[p]) begin
    cfg.way_mask[p] = 8'hff;
    cfg.sp_mask[p] = 8'hff;
    cfg.ctx_mask[p] = 8'hff;
    cfg.wc_mask[p] = 8'hff;
    cfg.part_quota[p] = DEF_PART_QUOTA;
    cfg.part_max[p] = DEF_PART_MAX;
  end
  foreach (cfg.core_quota[c]) begin
    cfg.core_quota[c] = DEF_CORE_QUOTA;
    cfg.weight[c] = DEF_WEIGHT;
  end
  cfg.token_threshold = DEF_TOK_THR;
  cfg.snoop_limit = DEF_SNP_LIM;
  cfg.grant_timeout = DEF_GRANT_TO;
  return cfg;
endfunction

function automatic bit [CFG_W-1:0] skh_pack_cfg(skh_cfg_t cfg);
  bit [CFG_W-1:0] bits;
  bits = '0;
  foreach (cfg.valid[e]) begin
    bits[CFG_PT_LSB+e*PT_W+PT_VALID] = cfg.valid[e];
    bits[CFG_PT_LSB+e*PT_W+PT_VMID_LSB+:VMID_W] = cfg.vmid[e];
    bits[CFG_PT_LSB+e*PT_W+PT_PART_LSB+:PART_W] = cfg.part[e];
  end
  foreach (cfg.way_mask[p]) begin
    bits[CFG_PM_LSB+p*PM_W+PM_WAY_LSB+:8] = cfg.way_mask[p];
    bits[CFG_PM_LSB+p*PM_W+PM_SP_LSB+:8] = cfg.sp_mask[p];
    bits[CFG_PM_LSB+p*PM_W+PM_CTX_LSB+:8] = cfg.ctx_mask[p];
    bits[CFG_PM_LSB+p*PM_W+PM_WC_LSB+:8] = cfg.wc_mask[p];
    bits[CFG_PM_LSB+p*PM_W+PM_QUOTA_LSB+:QUOTA_W] = cfg.part_quota[p];
    bits[CFG_PM_LSB+p*PM_W+PM_MAX_LSB+:QUOTA_W] = cfg.part_max[p];
  end
  foreach (cfg.core_quota[c]) begin
    bits[CFG_CQ_LSB+c*QUOTA_W+:QUOTA_W]   = cfg.core_quota[c];
    bits[CFG_WT_LSB+c*WEIGHT_W+:WEIGHT_W] = cfg.weight[c];
  end
  bits[CFG_TOK_THR_LSB+:CFG_TOK_THR_W]   = cfg.token_threshold;
  bits[CFG_SNP_LIM_LSB+:CFG_SNP_LIM_W]   = cfg.snoop_limit;
  bits[CFG_GRANT_TO_LSB+:CFG_GRANT_TO_W] = cfg.grant_timeout;
  return bits;
endfunction

// Partition of a context: the table entry of its VMID under V=1, else 0
function automatic bit [1:0] skh_partition_of(skh_cfg_t cfg, skh_ctx_t ctx);
  if (!ctx.virt) return 2'd0;
  foreach (cfg.valid[e]) begin
    if (cfg.valid[e] && cfg.vmid[e] == ctx.hgatp[57:44]) return cfg.part[e];
  end
  return 2'd0;
endfunction
