+incdir+rtl/include
rtl/skh_rr_arb.v
rtl/skh_shoot.v
rtl/sva/skh_rr_arb_chk.sv
rtl/sva/skh_shoot_chk.sv
dv/unit/shoot/tb_shoot.sv
