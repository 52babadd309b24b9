// Page-number bits kept above a walk level, for keys masked at their level.
// Included inside module bodies after skh_defs.vh, with LVL_W declared.

function [VPN_W-1:0] level_mask;
  input [LVL_W-1:0] level;
  begin
    case (level)
      2'd0: level_mask = {VPN_W{1'b1}};
      2'd1: level_mask = {{(VPN_W - 9) {1'b1}}, 9'd0};
      2'd2: level_mask = {{(VPN_W - 18) {1'b1}}, 18'd0};
      default: level_mask = {{(VPN_W - 27) {1'b1}}, 27'd0};
    endcase
  end
endfunction
