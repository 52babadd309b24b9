// Configuration bundle at its reset defaults
module skh_cfg_default #(
    parameter CORES = 8
) (
    cfg_o
);

  `include "skh_defs.vh"

  output wire [CFG_W-1:0] cfg_o;

  localparam MASK_W = PM_SP_LSB - PM_WAY_LSB;
  localparam [MASK_W-1:0] ALL_ONES = {MASK_W{1'b1}};

  genvar entry;
  genvar part;
  genvar core;

  // Partition table, every entry invalid
  generate
    for (entry = 0; entry < PT_ENTRIES; entry = entry + 1) begin : g_pt
      assign cfg_o[CFG_PT_LSB+entry*PT_W+:PT_W] = {PT_W{1'b0}};
    end
  endgenerate

  // Partition masks and quotas
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_pm
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_WAY_LSB+:MASK_W] = ALL_ONES;
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_SP_LSB+:MASK_W] = ALL_ONES;
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_CTX_LSB+:MASK_W] = ALL_ONES;
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_WC_LSB+:MASK_W] = ALL_ONES;
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_QUOTA_LSB+:QUOTA_W] = DEF_PART_QUOTA;
      assign cfg_o[CFG_PM_LSB+part*PM_W+PM_MAX_LSB+:QUOTA_W] = DEF_PART_MAX;
    end
  endgenerate

  // Per-core walker quota and port weight, zero for absent cores
  generate
    for (core = 0; core < MAX_CORES; core = core + 1) begin : g_core
      if (core < CORES) begin : g_present
        assign cfg_o[CFG_CQ_LSB+core*QUOTA_W+:QUOTA_W]   = DEF_CORE_QUOTA;
        assign cfg_o[CFG_WT_LSB+core*WEIGHT_W+:WEIGHT_W] = DEF_WEIGHT;
      end else begin : g_absent
        assign cfg_o[CFG_CQ_LSB+core*QUOTA_W+:QUOTA_W]   = {QUOTA_W{1'b0}};
        assign cfg_o[CFG_WT_LSB+core*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{1'b0}};
      end
    end
  endgenerate

  // Token, snoop and grant controls
  assign cfg_o[CFG_TOK_THR_LSB+:CFG_TOK_THR_W]   = DEF_TOK_THR;
  assign cfg_o[CFG_SNP_LIM_LSB+:CFG_SNP_LIM_W]   = DEF_SNP_LIM;
  assign cfg_o[CFG_GRANT_TO_LSB+:CFG_GRANT_TO_W] = DEF_GRANT_TO;
  assign cfg_o[CFG_GPF_SUSP] = 1'b0;

endmodule
