rtl/skh_rr_arb.v
rtl/sva/skh_rr_arb_chk.sv
dv/leaf/tb_skh_rr_arb.sv
