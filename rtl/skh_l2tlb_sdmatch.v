// Shootdown scope match of one in-flight translation
module skh_l2tlb_sdmatch (
    cmd_i,
    virt_i,
    vmid_i,
    asid_i,
    region_i,
    match_o
);

  `include "skh_defs.vh"

  // We use the walk rule for everything in flight, so an address command hits
  // any translation of the context in the same 1 GiB region.
  localparam PAGE_OFS_W = 12;
  localparam REGION_VPN_LSB = 18;
  localparam REGION_W = VPN_W - REGION_VPN_LSB;
  localparam REGION_LSB = SDC_ADDR_LSB + PAGE_OFS_W + REGION_VPN_LSB;

  input wire [SDC_W-1:0] cmd_i;
  input wire virt_i;
  input wire [VMID_W-1:0] vmid_i;
  input wire [ASID_W-1:0] asid_i;
  input wire [REGION_W-1:0] region_i;
  output reg match_o;

  wire [SDT_W-1:0] cmd_type;
  wire cmd_virt;
  wire [VMID_W-1:0] cmd_vmid;
  wire [ASID_W-1:0] cmd_asid;
  wire [REGION_W-1:0] cmd_region;
  wire vm_match;
  wire asid_match;
  wire region_match;

  assign cmd_type = cmd_i[SDC_TYPE_LSB+:SDT_W];
  assign cmd_virt = cmd_i[SDC_VIRT];
  assign cmd_vmid = cmd_i[SDC_VMID_LSB+:VMID_W];
  assign cmd_asid = cmd_i[SDC_ASID_LSB+:ASID_W];
  assign cmd_region = cmd_i[REGION_LSB+:REGION_W];

  assign vm_match = (virt_i == cmd_virt) && (!cmd_virt || (vmid_i == cmd_vmid));
  assign asid_match = (asid_i == cmd_asid);
  assign region_match = (region_i == cmd_region);

  always @(*) begin
    case (cmd_type)
      SDT_ADDR_ASID: match_o = vm_match && asid_match && region_match;
      SDT_ADDR: match_o = vm_match && region_match;
      SDT_ASID: match_o = vm_match && asid_match;
      SDT_VMID: match_o = vm_match;
      SDT_GPA: match_o = virt_i && (vmid_i == cmd_vmid);
      SDT_GLOBAL: match_o = 1'b1;
      default: match_o = 1'b0;
    endcase
  end

endmodule
