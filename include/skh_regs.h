/* Skomer-HTM register map */
#ifndef SKH_REGS_H
#define SKH_REGS_H

#define SKH_ID                  0x000u
#define SKH_ID_VALUE            0x534B4801u
#define SKH_BUILD               0x004u
#define SKH_TOKEN_THRESHOLD     0x008u
#define SKH_SNOOP_LIMIT         0x00Cu
#define SKH_SNOOP_LIMIT_MAX     512u
#define SKH_GRANT_TIMEOUT       0x010u
#define SKH_TOKEN_STATUS        0x014u
#define SKH_ERR_STATUS          0x018u
#define SKH_ERR_ADDR_LO         0x01Cu
#define SKH_ERR_ADDR_HI         0x020u
#define SKH_IRQ_ENABLE          0x024u
#define SKH_ERR_INFO            0x028u
#define SKH_CTRL                0x02Cu
#define SKH_CORE_QUOTA(c)       (0x040u + 4u * (c))
#define SKH_CORE_WEIGHT(c)      (0x060u + 4u * (c))
#define SKH_PART_MAP(e)         (0x080u + 4u * (e))
#define SKH_COUNT_SUSPEND(c)    (0x0A0u + 4u * (c))
#define SKH_PART_MASK(p)        (0x0C0u + 8u * (p))
#define SKH_PART_QUOTA(p)       (0x0C4u + 8u * (p))
#define SKH_COUNT(c, k)         (0x400u + 0x40u * (c) + 4u * (k))

/* Array sizes */
#define SKH_MAX_CORES           8u
#define SKH_PART_MAP_ENTRIES    8u
#define SKH_PARTS               4u
#define SKH_COUNTERS            16u

/* BUILD fields */
#define SKH_BUILD_CORES(v)      ((v) & 0xFu)
#define SKH_BUILD_WALKERS(v)    (((v) >> 4) & 0xFu)
#define SKH_BUILD_L2TLB(v)      (((v) >> 8) & 0xFFFFu)

/* CTRL fields */
#define SKH_CTRL_GPF_SUSPEND    0x1u

/* TOKEN_STATUS fields */
#define SKH_TOKEN_HELD          0x1u
#define SKH_TOKEN_HOLDER(v)     (((v) >> 4) & 0x7u)

/* ERR_STATUS and IRQ_ENABLE bits */
#define SKH_ERR_WRITEBACK       0x01u
#define SKH_ERR_OVERFLOW        0x02u
#define SKH_ERR_PTE_READ        0x04u
#define SKH_ERR_CAS             0x08u
#define SKH_ERR_READ_UNIQUE     0x10u

/* ERR_ADDR_HI and ERR_INFO fields */
#define SKH_ERR_ADDR_HI_BITS(v) ((v) & 0xFFFFu)
#define SKH_ERR_INFO_KIND(v)    ((v) & 0x3u)
#define SKH_ERR_INFO_CORE(v)    (((v) >> 4) & 0x7u)
#define SKH_ERR_KIND_PTE_READ   0u
#define SKH_ERR_KIND_CAS        1u
#define SKH_ERR_KIND_READ_UNIQUE 2u
#define SKH_ERR_KIND_WRITEBACK  3u

/* PART_MAP fields */
#define SKH_PART_MAP_VALID      0x1u
#define SKH_PART_MAP_VMID(v)    (((v) & 0x3FFFu) << 1)
#define SKH_PART_MAP_PART(p)    (((p) & 0x3u) << 15)

/* PART_MASK fields */
#define SKH_PART_MASK_WAY(m)    ((m) & 0xFFu)
#define SKH_PART_MASK_SP(m)     (((m) & 0xFFu) << 8)
#define SKH_PART_MASK_CTX(m)    (((m) & 0xFFu) << 16)
#define SKH_PART_MASK_WC(m)     (((m) & 0xFFu) << 24)

/* PART_QUOTA fields. The maximum is 1 to WALKERS, and a write outside that
   range stores the nearest bound. */
#define SKH_PART_QUOTA_QUOTA(q) ((q) & 0xFu)
#define SKH_PART_QUOTA_MAX(m)   (((m) & 0xFu) << 8)
#define SKH_PART_QUOTA_GET_QUOTA(v) ((v) & 0xFu)
#define SKH_PART_QUOTA_GET_MAX(v)   (((v) >> 8) & 0xFu)

/* COUNT indices */
#define SKH_COUNT_COMMITS       0u
#define SKH_COUNT_ABORTS(r)     (r)
#define SKH_COUNT_WALKS         12u
#define SKH_COUNT_WALK_READS    13u
#define SKH_COUNT_SHOOTDOWNS    14u
#define SKH_COUNT_WALK_CYCLES   15u

/* Abort reasons */
#define SKH_ABORT_CONFLICT      1u
#define SKH_ABORT_SHOOTDOWN     2u
#define SKH_ABORT_AD_CONFLICT   3u
#define SKH_ABORT_READ_CAP      4u
#define SKH_ABORT_WRITE_CAP     5u
#define SKH_ABORT_TLB_CAP       6u
#define SKH_ABORT_ADLOG_CAP     7u
#define SKH_ABORT_NESTING       8u
#define SKH_ABORT_FAULT         9u
#define SKH_ABORT_MEM_ERROR     10u
#define SKH_ABORT_EXPLICIT      11u
#define SKH_ABORT_SUSPEND       12u

#endif
