/* Register offsets of the software header, by index, for the register map test */
#include "../../include/skh_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_REGS 256

/* A header without the array sizes or newer fields still compiles, and the
   register map test then reports what it lacks */
#ifdef SKH_MAX_CORES
#define CORE_SLOTS ((int)SKH_MAX_CORES)
#define PART_MAP_SLOTS ((int)SKH_PART_MAP_ENTRIES)
#define PARTITION_SLOTS ((int)SKH_PARTS)
#define COUNTER_SLOTS ((int)SKH_COUNTERS)
#else
#define CORE_SLOTS 8
#define PART_MAP_SLOTS 8
#define PARTITION_SLOTS 4
#define COUNTER_SLOTS 16
#endif

struct skh_reg_offset {
  const char *name;
  int index;
  unsigned offset;
};

static struct skh_reg_offset regs[MAX_REGS];
static int reg_count;

static void add(const char *name, int index, unsigned offset) {
  if (reg_count < MAX_REGS) {
    regs[reg_count].name = name;
    regs[reg_count].index = index;
    regs[reg_count].offset = offset;
  }
  reg_count++;
}

static void fill(void) {
  int i;
  int k;
  if (reg_count != 0) return;
  add("ID", -1, SKH_ID);
  add("BUILD", -1, SKH_BUILD);
  add("TOKEN_THRESHOLD", -1, SKH_TOKEN_THRESHOLD);
  add("SNOOP_LIMIT", -1, SKH_SNOOP_LIMIT);
  add("GRANT_TIMEOUT", -1, SKH_GRANT_TIMEOUT);
  add("TOKEN_STATUS", -1, SKH_TOKEN_STATUS);
  add("ERR_STATUS", -1, SKH_ERR_STATUS);
  add("ERR_ADDR_LO", -1, SKH_ERR_ADDR_LO);
  add("ERR_ADDR_HI", -1, SKH_ERR_ADDR_HI);
  add("IRQ_ENABLE", -1, SKH_IRQ_ENABLE);
#ifdef SKH_ERR_INFO
  add("ERR_INFO", -1, SKH_ERR_INFO);
#endif
#ifdef SKH_CTRL
  add("CTRL", -1, SKH_CTRL);
#endif
  for (i = 0; i < CORE_SLOTS; i++) add("CORE_QUOTA", i, SKH_CORE_QUOTA(i));
  for (i = 0; i < CORE_SLOTS; i++) add("CORE_WEIGHT", i, SKH_CORE_WEIGHT(i));
  for (i = 0; i < PART_MAP_SLOTS; i++) add("PART_MAP", i, SKH_PART_MAP(i));
#ifdef SKH_CTRL
  for (i = 0; i < CORE_SLOTS; i++) add("COUNT_SUSPEND", i, SKH_COUNT_SUSPEND(i));
#endif
  for (i = 0; i < PARTITION_SLOTS; i++) add("PART_MASK", i, SKH_PART_MASK(i));
  for (i = 0; i < PARTITION_SLOTS; i++) add("PART_QUOTA", i, SKH_PART_QUOTA(i));
  for (i = 0; i < CORE_SLOTS; i++) {
    for (k = 0; k < COUNTER_SLOTS; k++) add("COUNT", i * COUNTER_SLOTS + k, SKH_COUNT(i, k));
  }
}

int skh_regs_count(void) {
  fill();
  return reg_count > MAX_REGS ? -1 : reg_count;
}

const char *skh_regs_name(int i) {
  fill();
  return i >= 0 && i < reg_count && i < MAX_REGS ? regs[i].name : "";
}

int skh_regs_index(int i) {
  fill();
  return i >= 0 && i < reg_count && i < MAX_REGS ? regs[i].index : -2;
}

int skh_regs_offset(int i) {
  fill();
  return i >= 0 && i < reg_count && i < MAX_REGS ? (int)regs[i].offset : -1;
}

/* Field macros, applied to values read over APB */
unsigned skh_regs_id_value(void) { return SKH_ID_VALUE; }
int skh_regs_build_cores(unsigned value) { return (int)SKH_BUILD_CORES(value); }
int skh_regs_build_walkers(unsigned value) { return (int)SKH_BUILD_WALKERS(value); }
int skh_regs_build_l2tlb(unsigned value) { return (int)SKH_BUILD_L2TLB(value); }
int skh_regs_token_held(unsigned value) { return (value & SKH_TOKEN_HELD) != 0; }
int skh_regs_token_holder(unsigned value) { return (int)SKH_TOKEN_HOLDER(value); }
unsigned skh_regs_part_map(int vmid, int partition) {
  return SKH_PART_MAP_VALID | SKH_PART_MAP_VMID((unsigned)vmid) | SKH_PART_MAP_PART((unsigned)partition);
}
unsigned skh_regs_part_mask(unsigned way, unsigned superpage, unsigned context, unsigned walk_cache) {
  return SKH_PART_MASK_WAY(way) | SKH_PART_MASK_SP(superpage) | SKH_PART_MASK_CTX(context) |
         SKH_PART_MASK_WC(walk_cache);
}
unsigned skh_regs_part_quota(unsigned quota, unsigned maximum) {
  return SKH_PART_QUOTA_QUOTA(quota) | SKH_PART_QUOTA_MAX(maximum);
}
int skh_regs_part_quota_max(unsigned value) { return (int)SKH_PART_QUOTA_GET_MAX(value); }
int skh_regs_part_quota_quota(unsigned value) { return (int)SKH_PART_QUOTA_GET_QUOTA(value); }
int skh_regs_count_commits(void) { return (int)SKH_COUNT_COMMITS; }
int skh_regs_count_aborts(int reason) { return (int)SKH_COUNT_ABORTS(reason); }
int skh_regs_count_walks(void) { return (int)SKH_COUNT_WALKS; }
int skh_regs_count_walk_reads(void) { return (int)SKH_COUNT_WALK_READS; }
int skh_regs_count_shootdowns(void) { return (int)SKH_COUNT_SHOOTDOWNS; }
#ifdef SKH_COUNT_WALK_CYCLES
int skh_regs_count_walk_cycles(void) { return (int)SKH_COUNT_WALK_CYCLES; }
#else
int skh_regs_count_walk_cycles(void) { return -1; }
#endif

/* Error bits and log fields */
#ifdef SKH_ERR_READ_UNIQUE
unsigned skh_regs_err_bit(int what) {
  switch (what) {
    case 0: return SKH_ERR_WRITEBACK;
    case 1: return SKH_ERR_OVERFLOW;
    case 2: return SKH_ERR_PTE_READ;
    case 3: return SKH_ERR_CAS;
    case 4: return SKH_ERR_READ_UNIQUE;
    default: return 0;
  }
}
int skh_regs_err_kind(unsigned info) { return (int)SKH_ERR_INFO_KIND(info); }
int skh_regs_err_core(unsigned info) { return (int)SKH_ERR_INFO_CORE(info); }
int skh_regs_snoop_limit_max(void) { return (int)SKH_SNOOP_LIMIT_MAX; }
#else
unsigned skh_regs_err_bit(int what) { (void)what; return 0u; }
int skh_regs_err_kind(unsigned info) { (void)info; return -1; }
int skh_regs_err_core(unsigned info) { (void)info; return -1; }
int skh_regs_snoop_limit_max(void) { return -1; }
#endif

/* Suspended transactions: CTRL, COUNT_SUSPEND and the suspend-rule reason */
#ifdef SKH_CTRL
int skh_regs_ctrl(void) { return (int)SKH_CTRL; }
int skh_regs_count_suspend(int core) { return (int)SKH_COUNT_SUSPEND(core); }
unsigned skh_regs_ctrl_gpf_suspend(void) { return SKH_CTRL_GPF_SUSPEND; }
int skh_regs_abort_suspend(void) { return (int)SKH_ABORT_SUSPEND; }
#else
int skh_regs_ctrl(void) { return -1; }
int skh_regs_count_suspend(int core) { (void)core; return -1; }
unsigned skh_regs_ctrl_gpf_suspend(void) { return 0u; }
int skh_regs_abort_suspend(void) { return -1; }
#endif

/* Abort reason codes in the order of the abort reason table */
int skh_regs_abort_reason(int row) {
  static const unsigned reasons[] = {
      SKH_ABORT_CONFLICT,  SKH_ABORT_SHOOTDOWN,   SKH_ABORT_AD_CONFLICT, SKH_ABORT_READ_CAP,
      SKH_ABORT_WRITE_CAP, SKH_ABORT_TLB_CAP,     SKH_ABORT_ADLOG_CAP,   SKH_ABORT_NESTING,
      SKH_ABORT_FAULT,     SKH_ABORT_MEM_ERROR,   SKH_ABORT_EXPLICIT,    SKH_ABORT_SUSPEND};
  return row >= 1 && row <= 12 ? (int)reasons[row - 1] : -1;
}

#ifdef __cplusplus
}
#endif
