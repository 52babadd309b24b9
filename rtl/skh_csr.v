// APB register block
// Every APB access takes one wait state: the setup phase registers the
// address, the first access cycle decodes it and registers the read data and
// the error, and the second completes the transfer and applies a write. The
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

  // Error status bits
  localparam E_WRITE_BACK = 0;
  localparam E_OVERFLOW = 1;
  localparam E_PTE_READ = 2;
  localparam E_CAS = 3;
  localparam E_READ_UNIQUE = 4;
  localparam [ERR_BITS-1:0] ERR_LOGGED = 5'b11101;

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

  // Address decode
  wire [WORD_W-1:0] word = word_q;
  wire [CORE_W-1:0] word_core = word[CORE_W-1:0];
  wire [2:0] word_entry = word[2:0];
  wire [PART_W-1:0] word_part = word[PART_W:1];
  wire [CORE_W-1:0] count_core = word[INDEX_W+:CORE_W];
  wire [INDEX_W-1:0] count_index = word[INDEX_W-1:0];

  wire sel_core_quota = (word[WORD_W-1:3] == 7'h02) && ({1'b0, word_core} < CORES_N);
  wire sel_core_weight = (word[WORD_W-1:3] == 7'h03) && ({1'b0, word_core} < CORES_N);
  wire sel_part_map = (word[WORD_W-1:3] == 7'h04);
  wire sel_part_mask = (word[WORD_W-1:3] == 7'h06) && !word[0];
  wire sel_part_quota = (word[WORD_W-1:3] == 7'h06) && word[0];
  wire sel_count = (word[WORD_W-1:7] == 3'b010) && ({1'b0, count_core} < CORES_N);
  wire sel_count_susp = (word[WORD_W-1:3] == 7'h05) && ({1'b0, word_core} < CORES_N);
  wire sel_any_count = sel_count || sel_count_susp;

  reg mapped;
  reg read_only;
  reg [APB_DATA_W-1:0] rd_value;
  wire [APB_DATA_W-1:0] count_value;

  always @(*) begin
    mapped = 1'b1;
    read_only = 1'b0;
    rd_value = {APB_DATA_W{1'b0}};
    if (sel_core_quota) begin
      rd_value[QUOTA_W-1:0] = core_quota_q[word_core];
    end else if (sel_core_weight) begin
      rd_value[WEIGHT_W-1:0] = core_weight_q[word_core];
    end else if (sel_part_map) begin
      rd_value[PT_W-1:0] = part_map_q[word_entry];
    end else if (sel_part_mask) begin
      rd_value = part_mask_q[word_part];
    end else if (sel_part_quota) begin
      rd_value[QUOTA_W-1:0] = part_quota_q[word_part];
      rd_value[PART_MAX_LSB+:QUOTA_W] = part_max_q[word_part];
    end else if (sel_any_count) begin
      rd_value = count_value;
    end else begin
      case (word)
        W_ID: begin
          rd_value  = ID_VALUE;
          read_only = 1'b1;
        end
        W_BUILD: begin
          rd_value[3:0] = CORES[3:0];
          rd_value[7:4] = WALKERS[3:0];
          rd_value[23:8] = L2TLB_ENTRIES[15:0];
          read_only = 1'b1;
        end
        W_TOK_THR: rd_value[CFG_TOK_THR_W-1:0] = tok_thr_q;
        W_SNP_LIM: rd_value[CFG_SNP_LIM_W-1:0] = snp_lim_q;
        W_GRANT_TO: rd_value[CFG_GRANT_TO_W-1:0] = grant_to_q;
        W_TOK_STATUS: begin
          rd_value[0] = tok_held_i;
          rd_value[4+:CORE_W] = tok_holder_i;
          read_only = 1'b1;
        end
        W_ERR_STATUS: rd_value[ERR_BITS-1:0] = err_status_q;
        W_ERR_ADDR_LO: begin
          rd_value  = err_addr_q[31:0];
          read_only = 1'b1;
        end
        W_ERR_ADDR_HI: begin
          rd_value[PA_W-33:0] = err_addr_q[PA_W-1:32];
          read_only = 1'b1;
        end
        W_IRQ_ENABLE: rd_value[ERR_BITS-1:0] = irq_en_q;
        W_CTRL: rd_value[0] = gpf_susp_q;
        W_ERR_INFO: begin
          rd_value[ERRK_W-1:0] = err_kind_q;
          rd_value[4+:CORE_W] = err_core_q;
          read_only = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // Transfer: decode in the first access cycle, complete in the second
  reg done_q;
  reg err_q;
  reg [APB_DATA_W-1:0] rdata_q;
  reg write_q;
  reg [APB_DATA_W-1:0] wdata_q;
  reg [APB_STRB_W-1:0] strb_q;
  reg [APB_DATA_W-1:0] merged_q;

  wire access = psel_i && penable_i;
  wire decode_err = !mapped || (write_q && read_only);

  // The address, direction and write data are taken in the setup phase, so
  // the decode, the read mux and the write start from registers instead of
  // the late APB inputs. These registers have no reset, because a setup phase
  // in the last cycle of reset must still be seen by an access phase in the
  // first cycle after it.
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
      done_q   <= 1'b0;
      err_q    <= 1'b0;
      rdata_q  <= {APB_DATA_W{1'b0}};
      merged_q <= {APB_DATA_W{1'b0}};
    end else begin
      done_q <= access && !done_q;
      if (access && !done_q) begin
        err_q    <= decode_err;
        rdata_q  <= (write_q || decode_err) ? {APB_DATA_W{1'b0}} : rd_value;
        merged_q <= (rd_value & ~strobe_mask) | write_ones;
      end
    end
  end

  assign pready_o  = done_q;
  assign pslverr_o = done_q && err_q;
  assign prdata_o  = rdata_q;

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
      .rd_core_i(cnt_core),
      .rd_index_i(cnt_index),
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
