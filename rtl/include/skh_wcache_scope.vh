// Whether a shootdown command can clear walk-cache entries of a context.
// Included inside module bodies after skh_defs.vh.

function command_reaches;
  input g_stage;
  input [SDC_W-1:0] cmd;
  input virt;
  input [VMID_W-1:0] vmid;
  input [ASID_W-1:0] asid;
  reg cmd_virt;
  reg same_vmid;
  reg same_context;
  reg same_asid;
  begin
    cmd_virt = cmd[SDC_VIRT];
    same_vmid = (vmid == cmd[SDC_VMID_LSB+:VMID_W]);
    same_context = (virt == cmd_virt) && (!cmd_virt || same_vmid);
    same_asid = (asid == cmd[SDC_ASID_LSB+:ASID_W]);
    if (g_stage) begin
      case (cmd[SDC_TYPE_LSB+:SDT_W])
        SDT_VMID: command_reaches = cmd_virt && same_vmid;
        SDT_GPA: command_reaches = same_vmid;
        SDT_GLOBAL: command_reaches = 1'b1;
        default: command_reaches = 1'b0;
      endcase
    end else begin
      case (cmd[SDC_TYPE_LSB+:SDT_W])
        SDT_ADDR_ASID: command_reaches = same_context && same_asid;
        SDT_ADDR: command_reaches = same_context;
        SDT_ASID: command_reaches = same_context && same_asid;
        SDT_VMID: command_reaches = same_context;
        SDT_GLOBAL: command_reaches = 1'b1;
        default: command_reaches = 1'b0;
      endcase
    end
  end
endfunction
