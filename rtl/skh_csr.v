// APB register block
// Every APB access takes one wait state. The setup phase registers the address
// together with its decode into one-hot selects, the first access cycle ORs
// the selected registers into the read data and the old value of a written
// register, and the second completes the transfer and applies a write. The
// registers drive the configuration bundle, the counter bank counts per-core
// events, and the error log keeps the first memory-port error until software
// clears it.
module skh_csr #(
    parameter CORES = 8,
    parameter L2TLB_ENTRIES = 2048,
    parameter WALKERS = 6
) (
    clk,
    rst_n,
    psel_i,
    penable_i,
    pwrite_i,
    paddr_i,
    pwdata_i,
    pstrb_i,
    pprot_i,
    prdata_o,
    pready_o,
    pslverr_o,
    irq_o,
    cfg_o,
    tok_held_i,
    tok_holder_i,
    ev_commit_i,
    ev_abort_i,
    ev_abort_reason_i,
    ev_walk_i,
    ev_walk_core_i,
    ev_read_i,
    ev_read_core_i,
    ev_shoot_i,
    walk_busy_i,
    walk_core_i,
    err_valid_i,
    err_kind_i,
    err_core_i,
    err_addr_i
);

  `include "skh_defs.vh"


  localparam WORD_W = APB_ADDR_W - 2;
  localparam INDEX_W = 4;
  localparam ERR_BITS = 5;
  localparam MASK_W = PM_SP_LSB - PM_WAY_LSB;
  localparam PLAIN_WORDS = 12;
  localparam COUNTERS = 17;

  // Word offsets
  localparam [WORD_W-1:0] W_ID = 10'h000;
  localparam [WORD_W-1:0] W_BUILD = 10'h001;
  localparam [WORD_W-1:0] W_TOK_THR = 10'h002;
  localparam [WORD_W-1:0] W_SNP_LIM = 10'h003;
  localparam [WORD_W-1:0] W_GRANT_TO = 10'h004;
  localparam [WORD_W-1:0] W_TOK_STATUS = 10'h005;
  localparam [WORD_W-1:0] W_ERR_STATUS = 10'h006;
  localparam [WORD_W-1:0] W_ERR_ADDR_LO = 10'h007;
  localparam [WORD_W-1:0] W_ERR_ADDR_HI = 10'h008;
  localparam [WORD_W-1:0] W_IRQ_ENABLE = 10'h009;
  localparam [WORD_W-1:0] W_ERR_INFO = 10'h00A;
  localparam [WORD_W-1:0] W_CTRL = 10'h00B;

  localparam [APB_DATA_W-1:0] ID_VALUE = 32'h534B_4801;
  localparam [CFG_SNP_LIM_W-1:0] SNP_LIM_TOP = 10'd512;
  localparam PART_MAX_LSB = 8;
  localparam [31:0] WALKERS_WORD = WALKERS;
  localparam [QUOTA_W-1:0] PART_MAX_TOP = WALKERS_WORD[QUOTA_W-1:0];
  localparam [QUOTA_W-1:0] PART_MAX_LOW = 1;
  localparam [31:0] CORES_WORD = CORES;
  localparam [CORE_W:0] CORES_N = CORES_WORD[CORE_W:0];
  localparam [31:0] L2TLB_WORD = L2TLB_ENTRIES;
  localparam [APB_DATA_W-1:0] BUILD_VALUE = {
    8'h00, L2TLB_WORD[15:0], WALKERS_WORD[3:0], CORES_WORD[3:0]
  };

  // Error status bits
  localparam E_WRITE_BACK = 0;
  localparam E_OVERFLOW = 1;
  localparam E_PTE_READ = 2;
  localparam E_CAS = 3;
  localparam E_READ_UNIQUE = 4;
  localparam [ERR_BITS-1:0] ERR_LOGGED = 5'b11101;

  // Register groups above the plain words
  localparam G_CORE_QUOTA = 0;
  localparam G_CORE_WEIGHT = 1;
  localparam G_PART_MAP = 2;
  localparam G_PART_MASK = 3;
  localparam G_PART_QUOTA = 4;
  localparam G_COUNT = 5;
  localparam G_COUNT_SUSP = 6;
  localparam REG_GROUPS = 7;

  // Plain words that are read only, and those that a write merges into
  localparam [PLAIN_WORDS-1:0] ONE_WORD = 1;
  localparam [PLAIN_WORDS-1:0] PLAIN_RO = (ONE_WORD << W_ID) | (ONE_WORD << W_BUILD)
      | (ONE_WORD << W_TOK_STATUS) | (ONE_WORD << W_ERR_ADDR_LO) | (ONE_WORD << W_ERR_ADDR_HI)
      | (ONE_WORD << W_ERR_INFO);
  localparam [PLAIN_WORDS-1:0] PLAIN_RW = (ONE_WORD << W_TOK_THR) | (ONE_WORD << W_SNP_LIM)
      | (ONE_WORD << W_GRANT_TO) | (ONE_WORD << W_IRQ_ENABLE) | (ONE_WORD << W_CTRL);

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel_i;
  input wire penable_i;
  input wire pwrite_i;
  input wire [APB_ADDR_W-1:0] paddr_i;
  input wire [APB_DATA_W-1:0] pwdata_i;
  input wire [APB_STRB_W-1:0] pstrb_i;
  input wire [APB_PROT_W-1:0] pprot_i;
  output wire [APB_DATA_W-1:0] prdata_o;
  output wire pready_o;
  output wire pslverr_o;
  output wire irq_o;

  // Configuration bundle
  output wire [CFG_W-1:0] cfg_o;

  // Token status
  input wire tok_held_i;
  input wire [CORE_W-1:0] tok_holder_i;

  // Counted events
  input wire [CORES-1:0] ev_commit_i;
  input wire [CORES-1:0] ev_abort_i;
  input wire [CORES*ABR_W-1:0] ev_abort_reason_i;
  input wire ev_walk_i;
  input wire [CORE_W-1:0] ev_walk_core_i;
  input wire ev_read_i;
  input wire [CORE_W-1:0] ev_read_core_i;
  input wire [CORES-1:0] ev_shoot_i;
  input wire [WALKERS-1:0] walk_busy_i;
  input wire [WALKERS*CORE_W-1:0] walk_core_i;

  // Memory-port errors
  input wire err_valid_i;
  input wire [ERRK_W-1:0] err_kind_i;
  input wire [CORE_W-1:0] err_core_i;
  input wire [PA_W-1:0] err_addr_i;

  integer i;
  integer k;

  // Register state
  reg [CFG_TOK_THR_W-1:0] tok_thr_q;
  reg [CFG_SNP_LIM_W-1:0] snp_lim_q;
  reg [CFG_GRANT_TO_W-1:0] grant_to_q;
  reg [ERR_BITS-1:0] irq_en_q;
  reg gpf_susp_q;
  reg [ERR_BITS-1:0] err_status_q;
  reg [PA_W-1:0] err_addr_q;
  reg [CORE_W-1:0] err_core_q;
  reg [ERRK_W-1:0] err_kind_q;
  reg [QUOTA_W-1:0] core_quota_q[0:MAX_CORES-1];
  reg [WEIGHT_W-1:0] core_weight_q[0:MAX_CORES-1];
  reg [PT_W-1:0] part_map_q[0:PT_ENTRIES-1];
  reg [APB_DATA_W-1:0] part_mask_q[0:PARTS-1];
  reg [QUOTA_W-1:0] part_quota_q[0:PARTS-1];
  reg [QUOTA_W-1:0] part_max_q[0:PARTS-1];
  reg [WORD_W-1:0] word_q;

  // Register groups of a word address
  function [REG_GROUPS-1:0] group_of;
    input [WORD_W-1:0] address;
    reg core_ok;
    reg count_ok;
    begin
      core_ok = {1'b0, address[CORE_W-1:0]} < CORES_N;
      count_ok = {1'b0, address[INDEX_W+:CORE_W]} < CORES_N;
      group_of[G_CORE_QUOTA] = (address[WORD_W-1:3] == 7'h02) && core_ok;
      group_of[G_CORE_WEIGHT] = (address[WORD_W-1:3] == 7'h03) && core_ok;
      group_of[G_PART_MAP] = (address[WORD_W-1:3] == 7'h04);
      group_of[G_PART_MASK] = (address[WORD_W-1:3] == 7'h06) && !address[0];
      group_of[G_PART_QUOTA] = (address[WORD_W-1:3] == 7'h06) && address[0];
      group_of[G_COUNT] = (address[WORD_W-1:7] == 3'b010) && count_ok;
      group_of[G_COUNT_SUSP] = (address[WORD_W-1:3] == 7'h05) && core_ok;
    end
  endfunction

  // Address decode for the write
  wire [WORD_W-1:0] word = word_q;
  wire [CORE_W-1:0] word_core = word[CORE_W-1:0];
  wire [2:0] word_entry = word[2:0];
  wire [PART_W-1:0] word_part = word[PART_W:1];
  wire [CORE_W-1:0] count_core = word[INDEX_W+:CORE_W];
  wire [INDEX_W-1:0] count_index = word[INDEX_W-1:0];
  wire [REG_GROUPS-1:0] word_group = group_of(word);

  wire sel_core_quota = word_group[G_CORE_QUOTA];
  wire sel_core_weight = word_group[G_CORE_WEIGHT];
  wire sel_part_map = word_group[G_PART_MAP];
  wire sel_part_mask = word_group[G_PART_MASK];
  wire sel_part_quota = word_group[G_PART_QUOTA];
  wire sel_count_susp = word_group[G_COUNT_SUSP];
  wire sel_any_count = word_group[G_COUNT] || sel_count_susp;

  // Address decode in the setup phase
  // The selects load from paddr_i in every cycle, not only in the setup
  // phase, so that psel_i does not fan out to them. APB holds the address
  // through the access phase, so they agree with word_q there. Reads and
  // writes get their own selects, and the counter select is built from a core
  // and an index decode, to keep each net to a few dozen pins.
  wire [WORD_W-1:0] addr_word = paddr_i[APB_ADDR_W-1:2];
  wire [CORE_W-1:0] addr_core = addr_word[CORE_W-1:0];
  wire [REG_GROUPS-1:0] addr_group = group_of(addr_word);
  wire addr_read = !pwrite_i;

  reg [PLAIN_WORDS-1:0] plain_next;
  reg [CORES-1:0] quota_next;
  reg [CORES-1:0] weight_next;
  reg [PT_ENTRIES-1:0] map_next;
  reg [PARTS-1:0] mask_next;
  reg [PARTS-1:0] part_next;
  reg [CORES-1:0] count_core_next;
  reg [CORES-1:0] susp_core_next;
  reg [COUNTERS-2:0] count_index_next;
  reg [CORES*COUNTERS-1:0] count_next;

  always @(*) begin
    for (i = 0; i < PLAIN_WORDS; i = i + 1) begin
      plain_next[i] = (addr_word == i[WORD_W-1:0]);
    end
    for (i = 0; i < CORES; i = i + 1) begin
      quota_next[i] = addr_group[G_CORE_QUOTA] && addr_core == i[CORE_W-1:0];
      weight_next[i] = addr_group[G_CORE_WEIGHT] && addr_core == i[CORE_W-1:0];
      count_core_next[i] = addr_read && addr_group[G_COUNT]
          && addr_word[INDEX_W+:CORE_W] == i[CORE_W-1:0];
      susp_core_next[i] = addr_read && addr_group[G_COUNT_SUSP] && addr_core == i[CORE_W-1:0];
    end
    for (i = 0; i < PT_ENTRIES; i = i + 1) begin
      map_next[i] = addr_group[G_PART_MAP] && addr_word[2:0] == i[2:0];
    end
    for (i = 0; i < PARTS; i = i + 1) begin
      mask_next[i] = addr_group[G_PART_MASK] && addr_word[PART_W:1] == i[PART_W-1:0];
      part_next[i] = addr_group[G_PART_QUOTA] && addr_word[PART_W:1] == i[PART_W-1:0];
    end
    for (k = 0; k < COUNTERS - 1; k = k + 1) begin
      count_index_next[k] = addr_word[INDEX_W-1:0] == k[INDEX_W-1:0];
    end
    for (i = 0; i < CORES; i = i + 1) begin
      for (k = 0; k < COUNTERS - 1; k = k + 1) begin
        count_next[i*COUNTERS+k] = count_core_next[i] && count_index_next[k];
      end
      count_next[i*COUNTERS+COUNTERS-1] = susp_core_next[i];
    end
  end

  wire addr_read_only = |(plain_next & PLAIN_RO);

  reg [PLAIN_WORDS-1:0] plain_read_q;
  reg [CORES-1:0] quota_read_q;
  reg [CORES-1:0] weight_read_q;
  reg [PT_ENTRIES-1:0] map_read_q;
  reg [PARTS-1:0] mask_read_q;
  reg [PARTS-1:0] part_read_q;
  reg [CORES*COUNTERS-1:0] count_read_q;
  reg [PLAIN_WORDS-1:0] plain_merge_q;
  reg [CORES-1:0] quota_merge_q;
  reg [CORES-1:0] weight_merge_q;
  reg [PT_ENTRIES-1:0] map_merge_q;
  reg [PARTS-1:0] mask_merge_q;
  reg [PARTS-1:0] part_merge_q;
  reg [REG_GROUPS-1:0] group_q;
  reg plain_q;
  reg read_only_q;

  always @(posedge clk) begin
    plain_read_q   <= plain_next & {PLAIN_WORDS{addr_read}};
    quota_read_q   <= quota_next & {CORES{addr_read}};
    weight_read_q  <= weight_next & {CORES{addr_read}};
    map_read_q     <= map_next & {PT_ENTRIES{addr_read}};
    mask_read_q    <= mask_next & {PARTS{addr_read}};
    part_read_q    <= part_next & {PARTS{addr_read}};
    count_read_q   <= count_next;
    plain_merge_q  <= plain_next & PLAIN_RW;
    quota_merge_q  <= quota_next;
    weight_merge_q <= weight_next;
    map_merge_q    <= map_next;
    mask_merge_q   <= mask_next;
    part_merge_q   <= part_next;
    group_q        <= addr_group;
    plain_q        <= addr_word < PLAIN_WORDS;
    read_only_q    <= addr_read_only;
  end

  // Words below the register arrays, at their bit positions
  wire [PLAIN_WORDS*APB_DATA_W-1:0] plain_value;

  assign plain_value[W_ID*APB_DATA_W+:APB_DATA_W] = ID_VALUE;
  assign plain_value[W_BUILD*APB_DATA_W+:APB_DATA_W] = BUILD_VALUE;
  assign plain_value[W_TOK_THR*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - CFG_TOK_THR_W) {1'b0}}, tok_thr_q};
  assign plain_value[W_SNP_LIM*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - CFG_SNP_LIM_W) {1'b0}}, snp_lim_q};
  assign plain_value[W_GRANT_TO*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - CFG_GRANT_TO_W) {1'b0}}, grant_to_q};
  assign plain_value[W_TOK_STATUS*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - 4 - CORE_W) {1'b0}}, tok_holder_i, 3'b000, tok_held_i};
  assign plain_value[W_ERR_STATUS*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - ERR_BITS) {1'b0}}, err_status_q};
  assign plain_value[W_ERR_ADDR_LO*APB_DATA_W+:APB_DATA_W] = err_addr_q[31:0];
  assign plain_value[W_ERR_ADDR_HI*APB_DATA_W+:APB_DATA_W] = {{(64 - PA_W) {1'b0}}, err_addr_q[PA_W-1:32]};
  assign plain_value[W_IRQ_ENABLE*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - ERR_BITS) {1'b0}}, irq_en_q};
  assign plain_value[W_ERR_INFO*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - 4 - CORE_W) {1'b0}}, err_core_q, {(4 - ERRK_W) {1'b0}}, err_kind_q};
  assign plain_value[W_CTRL*APB_DATA_W+:APB_DATA_W] = {{(APB_DATA_W - 1) {1'b0}}, gpf_susp_q};

  // Read data and the old value of a written register. The selects are
  // one-hot, so the sources are ORed.
  wire [APB_DATA_W-1:0] count_value;
  reg [APB_DATA_W-1:0] read_value;
  reg [APB_DATA_W-1:0] held_value;

  always @(*) begin
    read_value = count_value;
    held_value = {APB_DATA_W{1'b0}};
    for (i = 0; i < PLAIN_WORDS; i = i + 1) begin
      if (plain_read_q[i]) read_value = read_value | plain_value[i*APB_DATA_W+:APB_DATA_W];
      if (plain_merge_q[i]) held_value = held_value | plain_value[i*APB_DATA_W+:APB_DATA_W];
    end
    for (i = 0; i < CORES; i = i + 1) begin
      if (quota_read_q[i]) read_value[QUOTA_W-1:0] = read_value[QUOTA_W-1:0] | core_quota_q[i];
      if (quota_merge_q[i]) held_value[QUOTA_W-1:0] = held_value[QUOTA_W-1:0] | core_quota_q[i];
      if (weight_read_q[i]) read_value[WEIGHT_W-1:0] = read_value[WEIGHT_W-1:0] | core_weight_q[i];
      if (weight_merge_q[i]) held_value[WEIGHT_W-1:0] = held_value[WEIGHT_W-1:0] | core_weight_q[i];
    end
    for (i = 0; i < PT_ENTRIES; i = i + 1) begin
      if (map_read_q[i]) read_value[PT_W-1:0] = read_value[PT_W-1:0] | part_map_q[i];
      if (map_merge_q[i]) held_value[PT_W-1:0] = held_value[PT_W-1:0] | part_map_q[i];
    end
    for (i = 0; i < PARTS; i = i + 1) begin
      if (mask_read_q[i]) read_value = read_value | part_mask_q[i];
      if (mask_merge_q[i]) held_value = held_value | part_mask_q[i];
      if (part_read_q[i]) begin
        read_value[QUOTA_W-1:0] = read_value[QUOTA_W-1:0] | part_quota_q[i];
        read_value[PART_MAX_LSB+:QUOTA_W] = read_value[PART_MAX_LSB+:QUOTA_W] | part_max_q[i];
      end
      if (part_merge_q[i]) begin
        held_value[QUOTA_W-1:0] = held_value[QUOTA_W-1:0] | part_quota_q[i];
        held_value[PART_MAX_LSB+:QUOTA_W] = held_value[PART_MAX_LSB+:QUOTA_W] | part_max_q[i];
      end
    end
  end

  // Transfer: read in the first access cycle, complete in the second
  reg done_q;
  reg err_q;
  reg [APB_DATA_W-1:0] rdata_q;
  reg write_q;
  reg [APB_DATA_W-1:0] wdata_q;
  reg [APB_STRB_W-1:0] strb_q;
  reg [APB_DATA_W-1:0] merged_q;

  wire access = psel_i && penable_i;

  // Unmapped address, or a write to a read-only word
  wire fault = !(plain_q || (|group_q)) || (write_q && read_only_q);

  // The address, direction and write data are taken in the setup phase, so
  // the write starts from registers instead of the late APB inputs. These
  // registers and the selects have no reset, because a setup phase in the last
  // cycle of reset must still be seen by an access phase in the first cycle
  // after it.
  always @(posedge clk) begin
    if (psel_i && !penable_i) begin
      word_q  <= paddr_i[APB_ADDR_W-1:2];
      write_q <= pwrite_i;
      wdata_q <= pwdata_i;
      strb_q  <= pstrb_i;
    end
  end

  // Write data merged with the old value by byte strobes
  reg [APB_DATA_W-1:0] strobe_mask;

  always @(*) begin
    for (i = 0; i < APB_STRB_W; i = i + 1) begin
      strobe_mask[i*8+:8] = {8{strb_q[i]}};
    end
  end

  wire [APB_DATA_W-1:0] write_ones = wdata_q & strobe_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= access && !done_q;
    end
  end

  // The read data, the error and the merged value load in every cycle, so
  // that psel_i and penable_i reach only done_q. Each is used only in the
  // second access cycle, where it holds the value of the first. Between
  // transfers the read data of the last one is shown from rdata_q.
  reg [APB_DATA_W-1:0] read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q    <= 1'b0;
      read_q   <= {APB_DATA_W{1'b0}};
      rdata_q  <= {APB_DATA_W{1'b0}};
      merged_q <= {APB_DATA_W{1'b0}};
    end else begin
      err_q    <= fault;
      read_q   <= read_value;
      rdata_q  <= prdata_o;
      merged_q <= (held_value & ~strobe_mask) | write_ones;
    end
  end

  assign pready_o  = done_q;
  assign pslverr_o = done_q && err_q;
  assign prdata_o  = done_q ? read_q : rdata_q;

  // The second access cycle writes the value merged in the first. Only APB
  // writes change these registers, so that value is still current.
  // ERR_STATUS and the counters take the strobes instead.
  wire write_go = done_q && write_q && !err_q;
  wire [APB_DATA_W-1:0] merged = merged_q;
  wire [CFG_SNP_LIM_W-1:0] lim_merged = (merged[CFG_SNP_LIM_W-1:0] > SNP_LIM_TOP) ? SNP_LIM_TOP
      : merged[CFG_SNP_LIM_W-1:0];

  // A walker maximum of 0 would leave the partition's misses unwalked, and a
  // quota of 0 would let a tenant that floods take every walker it frees
  wire [QUOTA_W-1:0] quota_written = merged[QUOTA_W-1:0];
  wire [QUOTA_W-1:0] quota_merged = (quota_written == {QUOTA_W{1'b0}}) ?
      {{(QUOTA_W - 1) {1'b0}}, 1'b1} : quota_written;
  wire [QUOTA_W-1:0] max_written = merged[PART_MAX_LSB+:QUOTA_W];
  wire [QUOTA_W-1:0] max_merged = (max_written > PART_MAX_TOP) ? PART_MAX_TOP :
      ((max_written < PART_MAX_LOW) ? PART_MAX_LOW : max_written);

  // Control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_thr_q  <= DEF_TOK_THR;
      snp_lim_q  <= DEF_SNP_LIM;
      grant_to_q <= DEF_GRANT_TO;
      irq_en_q   <= {ERR_BITS{1'b0}};
      gpf_susp_q <= 1'b0;
    end else if (write_go) begin
      case (word)
        W_TOK_THR: tok_thr_q <= merged[CFG_TOK_THR_W-1:0];
        W_SNP_LIM: snp_lim_q <= lim_merged;
        W_GRANT_TO: grant_to_q <= merged[CFG_GRANT_TO_W-1:0];
        W_IRQ_ENABLE: irq_en_q <= merged[ERR_BITS-1:0];
        W_CTRL: gpf_susp_q <= merged[0];
        default: ;
      endcase
    end
  end

  // Core, partition table and partition registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MAX_CORES; i = i + 1) begin
        core_quota_q[i]  <= DEF_CORE_QUOTA;
        core_weight_q[i] <= DEF_WEIGHT;
      end
      for (i = 0; i < PT_ENTRIES; i = i + 1) begin
        part_map_q[i] <= {PT_W{1'b0}};
      end
      for (i = 0; i < PARTS; i = i + 1) begin
        part_mask_q[i]  <= {APB_DATA_W{1'b1}};
        part_quota_q[i] <= DEF_PART_QUOTA;
        part_max_q[i]   <= PART_MAX_TOP;
      end
    end else if (write_go) begin
      if (sel_core_quota) begin
        core_quota_q[word_core] <= merged[QUOTA_W-1:0];
      end
      if (sel_core_weight) begin
        core_weight_q[word_core] <= merged[WEIGHT_W-1:0];
      end
      if (sel_part_map) begin
        part_map_q[word_entry] <= merged[PT_W-1:0];
      end
      if (sel_part_mask) begin
        part_mask_q[word_part] <= merged;
      end
      if (sel_part_quota) begin
        part_quota_q[word_part] <= quota_merged;
        part_max_q[word_part]   <= max_merged;
      end
    end
  end

  // Error log. The first error is kept with its address, core and kind until
  // every logged bit is cleared. A later error sets its own bit and overflow.
  wire [ERR_BITS-1:0] err_clear = (write_go && word == W_ERR_STATUS) ? write_ones[ERR_BITS-1:0] : {ERR_BITS{1'b0}};
  wire [ERR_BITS-1:0] err_kept = err_status_q & ~err_clear;
  wire log_full = |(err_kept & ERR_LOGGED);
  reg [ERR_BITS-1:0] err_set;

  always @(*) begin
    err_set = {ERR_BITS{1'b0}};
    if (err_valid_i) begin
      case (err_kind_i)
        ERRK_PTE_READ: err_set[E_PTE_READ] = 1'b1;
        ERRK_CAS: err_set[E_CAS] = 1'b1;
        ERRK_READ_UNIQUE: err_set[E_READ_UNIQUE] = 1'b1;
        default: err_set[E_WRITE_BACK] = 1'b1;
      endcase
      err_set[E_OVERFLOW] = log_full;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {ERR_BITS{1'b0}};
      err_addr_q   <= {PA_W{1'b0}};
      err_core_q   <= {CORE_W{1'b0}};
      err_kind_q   <= ERRK_PTE_READ;
    end else begin
      err_status_q <= err_kept | err_set;
      if (err_valid_i && !log_full) begin
        err_addr_q <= err_addr_i;
        err_core_q <= err_core_i;
        err_kind_q <= err_kind_i;
      end
    end
  end

  assign irq_o = |(err_status_q & irq_en_q);

  // Counters, cleared byte by byte on a write. COUNT_SUSPEND[c] is the
  // bank's seventeenth counter of core c.
  wire [CORE_W-1:0] cnt_core = sel_count_susp ? word_core : count_core;
  wire [INDEX_W:0] cnt_index = sel_count_susp ? {1'b1, {INDEX_W{1'b0}}} : {1'b0, count_index};

  skh_csr_cnt #(
      .CORES  (CORES),
      .WALKERS(WALKERS)
  ) u_cnt (
      .clk(clk),
      .rst_n(rst_n),
      .ev_commit_i(ev_commit_i),
      .ev_abort_i(ev_abort_i),
      .ev_abort_reason_i(ev_abort_reason_i),
      .ev_walk_i(ev_walk_i),
      .ev_walk_core_i(ev_walk_core_i),
      .ev_read_i(ev_read_i),
      .ev_read_core_i(ev_read_core_i),
      .ev_shoot_i(ev_shoot_i),
      .walk_busy_i(walk_busy_i),
      .walk_core_i(walk_core_i),
      .clr_valid_i(write_go && sel_any_count),
      .clr_core_i(cnt_core),
      .clr_index_i(cnt_index),
      .clr_mask_i(strobe_mask),
      .rd_select_i(count_read_q),
      .rd_data_o(count_value)
  );

  // Configuration bundle
  genvar entry;
  genvar part;
  genvar core;

  generate
    for (entry = 0; entry < PT_ENTRIES; entry = entry + 1) begin : g_pt
      assign cfg_o[CFG_PT_LSB+entry*PT_W+:PT_W] = part_map_q[entry];
    end

    for (part = 0; part < PARTS; part = part + 1) begin : g_pm
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_WAY_LSB+:4*MASK_W]  = part_mask_q[part];
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_QUOTA_LSB+:QUOTA_W] = part_quota_q[part];
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_MAX_LSB+:QUOTA_W]   = part_max_q[part];
    end

    for (core = 0; core < MAX_CORES; core = core + 1) begin : g_core
      if (core < CORES) begin : g_present
        assign cfg_o[CFG_CQ_LSB+core*QUOTA_W+:QUOTA_W]   = core_quota_q[core];
        assign cfg_o[CFG_WT_LSB+core*WEIGHT_W+:WEIGHT_W] = core_weight_q[core];
      end else begin : g_absent
        assign cfg_o[CFG_CQ_LSB+core*QUOTA_W+:QUOTA_W]   = {QUOTA_W{1'b0}};
        assign cfg_o[CFG_WT_LSB+core*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{1'b0}};
      end
    end
  endgenerate

  assign cfg_o[CFG_TOK_THR_LSB+:CFG_TOK_THR_W]   = tok_thr_q;
  assign cfg_o[CFG_SNP_LIM_LSB+:CFG_SNP_LIM_W]   = snp_lim_q;
  assign cfg_o[CFG_GRANT_TO_LSB+:CFG_GRANT_TO_W] = grant_to_q;
  assign cfg_o[CFG_GPF_SUSP] = gpf_susp_q;

  // PPROT is ignored, and the byte address is word aligned
  wire apb_unused = ^{pprot_i, paddr_i[1:0], write_ones[APB_DATA_W-1:ERR_BITS]};

endmodule
