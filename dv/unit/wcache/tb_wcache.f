+incdir+rtl/include
+incdir+dv/env
rtl/skh_rr_arb.v
rtl/skh_wcache_array.v
rtl/skh_wcache.v
rtl/sva/skh_rr_arb_chk.sv
rtl/sva/skh_wcache_chk.sv
rtl/sva/skh_wcache_array_chk.sv
dv/env/skh_tb_pkg.sv
dv/unit/wcache/tb_wcache.sv
