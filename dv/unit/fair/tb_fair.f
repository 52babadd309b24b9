+incdir+rtl/include
rtl/skh_rr_arb.v
rtl/skh_fair.v
rtl/skh_txctl.v
rtl/sva/skh_rr_arb_chk.sv
rtl/sva/skh_fair_chk.sv
rtl/sva/skh_txctl_chk.sv
dv/unit/fair/tb_fair.sv
