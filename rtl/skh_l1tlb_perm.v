// L1 TLB permission, A/D check and physical address of one access
module skh_l1tlb_perm (
    entry_i,
    offset_i,
    acc_i,
    priv_i,
    virt_i,
    sum_i,
    mxr_i,
    vsum_i,
    vmxr_i,
    s1_ok_o,
    g_ok_o,
    paddr_o
);

  `include "skh_defs.vh"

  localparam OFFSET_W = 30;

  input wire [L1E_W-1:0] entry_i;
  input wire [OFFSET_W-1:0] offset_i;
  input wire [ACC_W-1:0] acc_i;
  input wire [PRIV_W-1:0] priv_i;
  input wire virt_i;
  input wire sum_i;
  input wire mxr_i;
  input wire vsum_i;
  input wire vmxr_i;
  output wire s1_ok_o;
  output wire g_ok_o;
  output wire [PA_W-1:0] paddr_o;

  wire              is_fetch;
  wire              is_store;
  wire              is_load;
  wire              s1_sum;
  wire              s1_mxr;
  wire              s1_perm;
  wire              s1_user;
  wire              s1_ad;
  wire              g_perm;
  wire              g_ad;
  wire [ PPN_W-1:0] ppn;
  wire [PGSZ_W-1:0] size;

  assign is_fetch = (acc_i == ACC_FETCH);
  assign is_store = (acc_i == ACC_STORE);
  assign is_load = !is_fetch && !is_store;

  // Stage 1
  assign s1_sum = virt_i ? vsum_i : sum_i;
  assign s1_mxr = mxr_i || (virt_i && vmxr_i);

  assign s1_perm = (is_fetch && entry_i[L1E_S1X])
      || (is_store && entry_i[L1E_S1W])
      || (is_load && (entry_i[L1E_S1R] || (s1_mxr && entry_i[L1E_S1X])));

  assign s1_user = (priv_i == PRIV_U) ? entry_i[L1E_S1U]
      : !entry_i[L1E_S1U] || (!is_fetch && s1_sum);

  assign s1_ad = entry_i[L1E_S1A] && (!is_store || entry_i[L1E_S1D]);

  // A Bare stage 1 carries all ones, U included, so it must not be checked
  assign s1_ok_o = !entry_i[L1E_S1EN] || (s1_perm && s1_user && s1_ad);

  // G-stage, where only sstatus.MXR applies
  assign g_perm = (is_fetch && entry_i[L1E_GX])
      || (is_store && entry_i[L1E_GW])
      || (is_load && (entry_i[L1E_GR] || (mxr_i && entry_i[L1E_GX])));

  assign g_ad = entry_i[L1E_GA] && (!is_store || entry_i[L1E_GD]);

  assign g_ok_o = g_perm && g_ad;

  // Physical address
  assign ppn = entry_i[L1E_PPN_LSB+:PPN_W];
  assign size = entry_i[L1E_SIZE_LSB+:PGSZ_W];

  assign paddr_o[47:30] = ppn[35:18];
  assign paddr_o[29:21] = (size == PGSZ_1G) ? offset_i[29:21] : ppn[17:9];
  assign paddr_o[20:12] = (size == PGSZ_4K) ? ppn[8:0] : offset_i[20:12];
  assign paddr_o[11:0] = offset_i[11:0];

endmodule
