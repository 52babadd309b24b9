// Unit test of skh_cfg_default
`ifndef TB_CORES
`define TB_CORES 8
`endif

module tb_skh_cfg_default;

  `include "skh_defs.vh"

  localparam CORES = `TB_CORES;

  // Reset values written out from the register map
  localparam MASK_ONES = 255;
  localparam PART_QUOTA = 8;
  localparam CORE_QUOTA = 2;
  localparam CORE_WEIGHT = 1;
  localparam TOKEN_THRESHOLD = 4;
  localparam SNOOP_LIMIT = 512;
  localparam GRANT_TIMEOUT = 1024;

  logic [CFG_W-1:0] cfg;
  logic [CFG_W-1:0] covered;
  int               errors = 0;

  skh_cfg_default #(.CORES(CORES)) dut (.cfg_o(cfg));

  task automatic expect_field(string name, int lsb, int width, longint value);
    longint seen;
    seen = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(cfg[lsb+bit_index])) begin
        $error("%s bit %0d unknown", name, bit_index);
        errors++;
      end
      seen = seen | (longint'(cfg[lsb+bit_index]) << bit_index);
      if (covered[lsb+bit_index]) begin
        $error("%s overlaps another field at bit %0d", name, lsb + bit_index);
        errors++;
      end
      covered[lsb+bit_index] = 1'b1;
    end
    if (seen != value) begin
      $error("%s is %0d, expected %0d", name, seen, value);
      errors++;
    end
  endtask

  initial begin
    covered = '0;
    #1;

    for (int entry = 0; entry < PT_ENTRIES; entry++) begin
      expect_field($sformatf("pt[%0d]", entry), CFG_PT_LSB + entry * PT_W, PT_W, 0);
    end

    for (int part = 0; part < PARTS; part++) begin
      automatic int base = CFG_PM_LSB + part * PM_W;
      expect_field($sformatf("part[%0d].ways", part), base + PM_WAY_LSB, 8, MASK_ONES);
      expect_field($sformatf("part[%0d].superpage", part), base + PM_SP_LSB, 8, MASK_ONES);
      expect_field($sformatf("part[%0d].context", part), base + PM_CTX_LSB, 8, MASK_ONES);
      expect_field($sformatf("part[%0d].walkcache", part), base + PM_WC_LSB, 8, MASK_ONES);
      expect_field($sformatf("part[%0d].quota", part), base + PM_QUOTA_LSB, 4, PART_QUOTA);
      expect_field($sformatf("part[%0d].maximum", part), base + PM_MAX_LSB, 4, 15);
    end

    for (int core = 0; core < MAX_CORES; core++) begin
      expect_field($sformatf("core[%0d].quota", core), CFG_CQ_LSB + core * 4, 4,
                   core < CORES ? CORE_QUOTA : 0);
      expect_field($sformatf("core[%0d].weight", core), CFG_WT_LSB + core * 4, 4,
                   core < CORES ? CORE_WEIGHT : 0);
    end

    expect_field("token threshold", CFG_TOK_THR_LSB, 8, TOKEN_THRESHOLD);
    expect_field("snoop limit", CFG_SNP_LIM_LSB, 10, SNOOP_LIMIT);
    expect_field("grant timeout", CFG_GRANT_TO_LSB, 16, GRANT_TIMEOUT);
    expect_field("guest-page fault suspend", CFG_GPF_SUSP, 1, 0);

    if (covered !== {CFG_W{1'b1}}) begin
      $error("fields leave bits uncovered: %b", ~covered);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_skh_cfg_default: %0d bits checked for %0d cores", CFG_W, CORES);
    $finish;
  end

endmodule
