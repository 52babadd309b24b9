// Skomer-HTM shared widths, fields and codes
// Included inside module bodies, so it carries no include guard.

// Addresses and identifiers
localparam VA_W = 64;
localparam PA_W = 48;
localparam PPN_W = 36;
localparam GPA_W = 50;
localparam GPPN_W = 38;
localparam VPN_W = 38;
localparam ASID_W = 16;
localparam VMID_W = 14;
localparam LINE_W = 42;
localparam LINE_OFS_W = 6;
localparam MAX_CORES = 8;
localparam CORE_W = 3;

// Privilege levels
localparam PRIV_W = 2;
localparam [PRIV_W-1:0] PRIV_U = 2'd0;
localparam [PRIV_W-1:0] PRIV_S = 2'd1;
localparam [PRIV_W-1:0] PRIV_M = 2'd3;

// satp, vsatp and hgatp fields
localparam ATP_MODE_LSB = 60;
localparam ATP_MODE_W = 4;
localparam ATP_ASID_LSB = 44;
localparam ATP_VMID_LSB = 44;
localparam ATP_PPN_LSB = 0;
localparam ATP_PPN_W = 44;
localparam [ATP_MODE_W-1:0] ATP_BARE = 4'd0;
localparam [ATP_MODE_W-1:0] ATP_SV39 = 4'd8;
localparam [ATP_MODE_W-1:0] ATP_SV48 = 4'd9;

// PTE fields
localparam PTE_V = 0;
localparam PTE_R = 1;
localparam PTE_W = 2;
localparam PTE_X = 3;
localparam PTE_U = 4;
localparam PTE_G = 5;
localparam PTE_A = 6;
localparam PTE_D = 7;
localparam PTE_PPN_LSB = 10;
localparam PTE_PPN_W = 44;
localparam PTE_RSVD_LSB = 54;
localparam PTE_RSVD_W = 7;
localparam PTE_PBMT_LSB = 61;
localparam PTE_N = 63;

// Translation context, one bundle per core
localparam CTX_PRIV_LSB = 0;
localparam CTX_VIRT = 2;
localparam CTX_SUM = 3;
localparam CTX_MXR = 4;
localparam CTX_VSUM = 5;
localparam CTX_VMXR = 6;
localparam CTX_ADUE = 7;
localparam CTX_HADUE = 8;
localparam CTX_SATP_LSB = 9;
localparam CTX_VSATP_LSB = 73;
localparam CTX_HGATP_LSB = 137;
localparam CTX_W = 201;

// Lookup access kinds
localparam ACC_W = 2;
localparam [ACC_W-1:0] ACC_LOAD = 2'd0;
localparam [ACC_W-1:0] ACC_STORE = 2'd1;
localparam [ACC_W-1:0] ACC_FETCH = 2'd2;

// Translation faults
localparam FLT_W = 2;
localparam [FLT_W-1:0] FLT_NONE = 2'd0;
localparam [FLT_W-1:0] FLT_PAGE = 2'd1;
localparam [FLT_W-1:0] FLT_GUEST_PAGE = 2'd2;
localparam [FLT_W-1:0] FLT_ACCESS = 2'd3;

// A/D update faults of a walk, one fault code per access kind
localparam ADF_W = 3 * FLT_W;

// Page sizes
localparam PGSZ_W = 2;
localparam [PGSZ_W-1:0] PGSZ_4K = 2'd0;
localparam [PGSZ_W-1:0] PGSZ_2M = 2'd1;
localparam [PGSZ_W-1:0] PGSZ_1G = 2'd2;

// Lookup tags
localparam TAG_W = 6;

// Combined TLB entry, as filled into the L1 and kept in the L2
localparam L1E_VPN_LSB = 0;
localparam L1E_PPN_LSB = 38;
localparam L1E_VIRT = 74;
localparam L1E_VMID_LSB = 75;
localparam L1E_ASID_LSB = 89;
localparam L1E_GLOBAL = 105;
localparam L1E_SIZE_LSB = 106;
localparam L1E_S1SIZE_LSB = 108;
localparam L1E_S1EN = 110;
localparam L1E_S1R = 111;
localparam L1E_S1W = 112;
localparam L1E_S1X = 113;
localparam L1E_S1U = 114;
localparam L1E_S1A = 115;
localparam L1E_S1D = 116;
localparam L1E_GR = 117;
localparam L1E_GW = 118;
localparam L1E_GX = 119;
localparam L1E_GA = 120;
localparam L1E_GD = 121;
localparam L1E_W = 122;

// L1 miss buffer ids: DTLB 0 to 3, ITLB 4 and 5
localparam MISS_ID_W = 3;
localparam MISS_IDS = 6;
localparam DTLB_MISS_BUFS = 4;
localparam ITLB_MISS_BUFS = 2;

// L1 and L2 TLB sizes
localparam DTLB_ENTRIES = 48;
localparam ITLB_ENTRIES = 32;
localparam L2_BANKS = 4;
localparam L2_WAYS = 8;
localparam L2_SP_ENTRIES = 32;
localparam CTXT_ENTRIES = 64;
localparam CTXN_W = 7;
localparam MQ_ENTRIES = 16;
localparam MQ_W = 4;
localparam GROUPS = 8;
localparam PARTS = 4;
localparam PART_W = 2;

// Walk caches
localparam WC_S1_ENTRIES = 64;
localparam WC_G_ENTRIES = 64;

// Transactions
localparam TXOP_W = 3;
localparam [TXOP_W-1:0] TXOP_BEGIN = 3'd0;
localparam [TXOP_W-1:0] TXOP_END = 3'd1;
localparam [TXOP_W-1:0] TXOP_ABORT = 3'd2;
localparam [TXOP_W-1:0] TXOP_TEST = 3'd3;
localparam [TXOP_W-1:0] TXOP_SUSPEND = 3'd4;
localparam [TXOP_W-1:0] TXOP_RESUME = 3'd5;
localparam TXST_W = 2;
localparam [TXST_W-1:0] TXST_OK = 2'd0;
localparam [TXST_W-1:0] TXST_NOT_IN_TX = 2'd1;
localparam [TXST_W-1:0] TXST_ABORTED = 2'd2;
localparam [TXST_W-1:0] TXST_SUSPENDED = 2'd3;
localparam DEPTH_W = 3;
localparam MAX_DEPTH = 7;
localparam CODE_W = 8;

// Abort reasons
localparam ABR_W = 4;
localparam [ABR_W-1:0] ABR_NONE = 4'd0;
localparam [ABR_W-1:0] ABR_CONFLICT = 4'd1;
localparam [ABR_W-1:0] ABR_SHOOTDOWN = 4'd2;
localparam [ABR_W-1:0] ABR_AD_CONFLICT = 4'd3;
localparam [ABR_W-1:0] ABR_READ_CAP = 4'd4;
localparam [ABR_W-1:0] ABR_WRITE_CAP = 4'd5;
localparam [ABR_W-1:0] ABR_TLB_CAP = 4'd6;
localparam [ABR_W-1:0] ABR_ADLOG_CAP = 4'd7;
localparam [ABR_W-1:0] ABR_NESTING = 4'd8;
localparam [ABR_W-1:0] ABR_FAULT = 4'd9;
localparam [ABR_W-1:0] ABR_MEM_ERROR = 4'd10;
localparam [ABR_W-1:0] ABR_EXPLICIT = 4'd11;
localparam [ABR_W-1:0] ABR_SUSPEND = 4'd12;
localparam ABR_COUNT = 13;

// Transactional accesses
localparam TXA_TAG_W = 4;
localparam TXA_SIZE_W = 2;
localparam TXA_DATA_W = 64;
localparam TXA_MASK_W = 8;
localparam TXR_W = 2;
localparam [TXR_W-1:0] TXR_DATA = 2'd0;
localparam [TXR_W-1:0] TXR_CACHE = 2'd1;
localparam [TXR_W-1:0] TXR_STORED = 2'd2;
localparam [TXR_W-1:0] TXR_ABORTED = 2'd3;
localparam RSET_SETS = 16;
localparam RSET_WAYS = 8;
localparam WSET_LINES = 32;
localparam ADLOG_ENTRIES = 8;
localparam ADLOG_W = 3;

// A/D update answers to a walker
localparam WK_W = 3;
localparam ADS_W = 2;
localparam [ADS_W-1:0] ADS_OK = 2'd0;
localparam [ADS_W-1:0] ADS_CHANGED = 2'd1;
localparam [ADS_W-1:0] ADS_ERROR = 2'd2;
localparam [ADS_W-1:0] ADS_ABORTED = 2'd3;

// Shootdown commands
localparam SDT_W = 3;
localparam [SDT_W-1:0] SDT_ADDR_ASID = 3'd0;
localparam [SDT_W-1:0] SDT_ADDR = 3'd1;
localparam [SDT_W-1:0] SDT_ASID = 3'd2;
localparam [SDT_W-1:0] SDT_VMID = 3'd3;
localparam [SDT_W-1:0] SDT_GPA = 3'd4;
localparam [SDT_W-1:0] SDT_GLOBAL = 3'd5;
localparam SDC_TYPE_LSB = 0;
localparam SDC_VIRT = 3;
localparam SDC_VMID_LSB = 4;
localparam SDC_ASID_LSB = 18;
localparam SDC_ADDR_LSB = 34;
localparam SDC_W = 98;
localparam SD_TAG_W = 3;

// Cluster agents: the block's side of core c is agent c, core c's data cache is agent 8 + c
localparam AGENT_W = 5;
localparam AGENT_DCACHE_BASE = 8;
localparam AGENT_SNOOPER = 16;

// Cluster REQ opcodes
localparam REQOP_W = 3;
localparam [REQOP_W-1:0] REQ_READ_ONCE = 3'd0;
localparam [REQOP_W-1:0] REQ_READ_SHARED = 3'd1;
localparam [REQOP_W-1:0] REQ_READ_UNIQUE = 3'd2;
localparam [REQOP_W-1:0] REQ_WRITE_BACK = 3'd3;
localparam [REQOP_W-1:0] REQ_CAS = 3'd4;
localparam REQ_ID_W = 10;

// Ids on the memory port's internal request ports
localparam PORT_ID_W = 8;
localparam PTE_VALUE_W = 64;

// Request id classes (top two bits of REQ_ID)
localparam [1:0] RID_WALK = 2'd0;
localparam [1:0] RID_ADUPD = 2'd1;
localparam [1:0] RID_TXSET = 2'd2;

// Cluster data beats
localparam BEAT_W = 256;
localparam BE_W = 32;

// Cluster RSP opcodes
localparam RSPOP_W = 2;
localparam [RSPOP_W-1:0] RSP_DATA = 2'd0;
localparam [RSPOP_W-1:0] RSP_WB_DONE = 2'd1;
localparam [RSPOP_W-1:0] RSP_CAS = 2'd2;

// Cluster SNP opcodes
localparam SNPOP_W = 2;
localparam [SNPOP_W-1:0] SNP_ONCE = 2'd0;
localparam [SNPOP_W-1:0] SNP_SHARED = 2'd1;
localparam [SNPOP_W-1:0] SNP_UNIQUE = 2'd2;
localparam SNP_ID_W = 6;
localparam SNP_CREDITS = 4;

// Cluster SRSP responses
localparam SRSP_W = 2;
localparam [SRSP_W-1:0] SRSP_ACK = 2'd0;
localparam [SRSP_W-1:0] SRSP_ACK_DATA = 2'd1;
localparam [SRSP_W-1:0] SRSP_RETRY = 2'd2;

// Per-core snoop verdicts toward the merge in skh_mport
localparam VRD_W = 2;
localparam [VRD_W-1:0] VRD_NONE = 2'd0;
localparam [VRD_W-1:0] VRD_CONFLICT = 2'd1;
localparam [VRD_W-1:0] VRD_RETRY = 2'd2;
localparam [VRD_W-1:0] VRD_DATA = 2'd3;

// Credit counters
localparam CREDIT_W = 6;

// Error log kinds reported by the memory port
localparam ERRK_W = 2;
localparam [ERRK_W-1:0] ERRK_PTE_READ = 2'd0;
localparam [ERRK_W-1:0] ERRK_CAS = 2'd1;
localparam [ERRK_W-1:0] ERRK_READ_UNIQUE = 2'd2;
localparam [ERRK_W-1:0] ERRK_WRITE_BACK = 2'd3;

// APB
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;
localparam APB_STRB_W = 4;
localparam APB_PROT_W = 3;

// Configuration bundle: partition table, partition masks, per-core quotas and weights, token controls
localparam PT_ENTRIES = 8;
localparam PT_VALID = 0;
localparam PT_VMID_LSB = 1;
localparam PT_PART_LSB = 15;
localparam PT_W = 17;
localparam PM_WAY_LSB = 0;
localparam PM_SP_LSB = 8;
localparam PM_CTX_LSB = 16;
localparam PM_WC_LSB = 24;
localparam PM_QUOTA_LSB = 32;
localparam PM_MAX_LSB = 36;
localparam PM_W = 40;
localparam QUOTA_W = 4;
localparam WEIGHT_W = 4;
localparam CFG_PT_LSB = 0;
localparam CFG_PM_LSB = 136;
localparam CFG_CQ_LSB = 296;
localparam CFG_WT_LSB = 328;
localparam CFG_TOK_THR_LSB = 360;
localparam CFG_TOK_THR_W = 8;
localparam CFG_SNP_LIM_LSB = 368;
localparam CFG_SNP_LIM_W = 10;
localparam CFG_GRANT_TO_LSB = 378;
localparam CFG_GRANT_TO_W = 16;
localparam CFG_GPF_SUSP = 394;
localparam CFG_W = 395;

// Configuration defaults
localparam [QUOTA_W-1:0] DEF_CORE_QUOTA = 4'd2;
localparam [QUOTA_W-1:0] DEF_PART_QUOTA = 4'd8;
// Walker maximum of the bare defaults, above any WALKERS so it never caps
localparam [QUOTA_W-1:0] DEF_PART_MAX = 4'd15;
localparam [WEIGHT_W-1:0] DEF_WEIGHT = 4'd1;
localparam [CFG_TOK_THR_W-1:0] DEF_TOK_THR = 8'd4;
localparam [CFG_SNP_LIM_W-1:0] DEF_SNP_LIM = 10'd512;
localparam [CFG_GRANT_TO_W-1:0] DEF_GRANT_TO = 16'd1024;
