+incdir+rtl/include
rtl/skh_txctl.v
rtl/sva/skh_txctl_chk.sv
dv/unit/fair/tb_txctl.sv
