// Checker for skh_cfg_default
module skh_cfg_default_chk (
    cfg_o
);

  `include "skh_defs.vh"

  input logic [CFG_W-1:0] cfg_o;

  // Constant, fully known bundle
  always_comb begin
    a_cfg_known :
    assert final (!$isunknown(cfg_o))
    else $error("configuration defaults carry unknown bits");
  end

endmodule

bind skh_cfg_default skh_cfg_default_chk u_cfg_default_chk (.cfg_o(cfg_o));
