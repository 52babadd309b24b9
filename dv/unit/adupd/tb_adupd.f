+incdir+rtl/include
rtl/skh_rr_arb.v
rtl/sva/skh_rr_arb_chk.sv
rtl/skh_adupd_log.v
rtl/skh_adupd.v
rtl/sva/skh_adupd_chk.sv
dv/unit/adupd/tb_adupd.sv
