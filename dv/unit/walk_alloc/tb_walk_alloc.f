+incdir+rtl/include
rtl/skh_rr_arb.v
rtl/skh_walk_alloc.v
rtl/sva/skh_rr_arb_chk.sv
rtl/sva/skh_walk_alloc_chk.sv
dv/unit/walk_alloc/tb_walk_alloc.sv
