// Walker A and D wants of the leaf under check
// We check the leaf against the access kinds still in the walk, with the
// privilege, SUM and MXR of the entry's context, and report which kinds it
// permits and which bits they need: A for any of them, D for a store. A
// final G-stage leaf counts only the kinds that also pass the stage-1 leaf.
module skh_walk_ad (
    pte_r_i,
    pte_w_i,
    pte_x_i,
    pte_u_i,
    accmask_i,
    priv_i,
    virt_i,
    sum_i,
    mxr_i,
    vsum_i,
    vmxr_i,
    s1_on_i,
    s1_leaf_i,
    s1_want_a_o,
    s1_want_d_o,
    s1_permit_o,
    s1_pass_o,
    g_want_a_o,
    g_want_d_o,
    g_permit_o
);

  `include "skh_defs.vh"

  localparam ACCMASK_W = ACC_FETCH + 1;
  localparam S1_LEAF_W = 6;

  input wire pte_r_i;
  input wire pte_w_i;
  input wire pte_x_i;
  input wire pte_u_i;
  input wire [ACCMASK_W-1:0] accmask_i;
  input wire [PRIV_W-1:0] priv_i;
  input wire virt_i;
  input wire sum_i;
  input wire mxr_i;
  input wire vsum_i;
  input wire vmxr_i;
  input wire s1_on_i;
  input wire [S1_LEAF_W-1:0] s1_leaf_i;
  output wire s1_want_a_o;
  output wire s1_want_d_o;
  output wire [ACCMASK_W-1:0] s1_permit_o;
  output wire [ACCMASK_W-1:0] s1_pass_o;
  output wire g_want_a_o;
  output wire g_want_d_o;
  output wire [ACCMASK_W-1:0] g_permit_o;

  wire load = accmask_i[ACC_LOAD];
  wire store = accmask_i[ACC_STORE];
  wire fetch = accmask_i[ACC_FETCH];
  wire user = (priv_i == PRIV_U);

  // The PTE as a stage-1 leaf
  wire s1_sum = virt_i ? vsum_i : sum_i;
  wire s1_mxr = mxr_i || (virt_i && vmxr_i);
  wire pte_r = pte_r_i;
  wire pte_w = pte_w_i;
  wire pte_x = pte_x_i;
  wire pte_u = pte_u_i;
  wire data_user_ok = user ? pte_u : (!pte_u || s1_sum);
  wire fetch_user_ok = user ? pte_u : !pte_u;

  wire s1_load_ok = load && (pte_r || (s1_mxr && pte_x)) && data_user_ok;
  wire s1_store_ok = store && pte_w && data_user_ok;
  wire s1_fetch_ok = fetch && pte_x && fetch_user_ok;

  assign s1_want_a_o = s1_load_ok || s1_store_ok || s1_fetch_ok;
  assign s1_want_d_o = s1_store_ok;

  assign s1_permit_o[ACC_LOAD]  = s1_load_ok;
  assign s1_permit_o[ACC_STORE] = s1_store_ok;
  assign s1_permit_o[ACC_FETCH] = s1_fetch_ok;

  // Stage-1 leaf already taken, for the final G-stage leaf
  wire leaf_r = s1_leaf_i[0];
  wire leaf_w = s1_leaf_i[1];
  wire leaf_x = s1_leaf_i[2];
  wire leaf_u = s1_leaf_i[3];
  wire leaf_a = s1_leaf_i[4];
  wire leaf_d = s1_leaf_i[5];
  wire leaf_data_user_ok = user ? leaf_u : (!leaf_u || s1_sum);
  wire leaf_fetch_user_ok = user ? leaf_u : !leaf_u;

  wire s1_pass_load = !s1_on_i || ((leaf_r || (s1_mxr && leaf_x)) && leaf_data_user_ok && leaf_a);
  wire s1_pass_store = !s1_on_i || (leaf_w && leaf_data_user_ok && leaf_a && leaf_d);
  wire s1_pass_fetch = !s1_on_i || (leaf_x && leaf_fetch_user_ok && leaf_a);

  assign s1_pass_o[ACC_LOAD]  = s1_pass_load;
  assign s1_pass_o[ACC_STORE] = s1_pass_store;
  assign s1_pass_o[ACC_FETCH] = s1_pass_fetch;

  // The PTE as the final G-stage leaf, where only sstatus.MXR applies
  wire g_load_ok = load && s1_pass_load && (pte_r || (mxr_i && pte_x));
  wire g_store_ok = store && s1_pass_store && pte_w;
  wire g_fetch_ok = fetch && s1_pass_fetch && pte_x;

  assign g_want_a_o = g_load_ok || g_store_ok || g_fetch_ok;
  assign g_want_d_o = g_store_ok;

  assign g_permit_o[ACC_LOAD]  = g_load_ok;
  assign g_permit_o[ACC_STORE] = g_store_ok;
  assign g_permit_o[ACC_FETCH] = g_fetch_ok;

endmodule
