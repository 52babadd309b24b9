+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tb
-f rtl/skh_top.f
-f rtl/skh_sva.f
-f dv/models/models.f
dv/env/skh_tb_pkg.sv
dv/tb/skh_tb_if.sv
dv/tb/skh_top_env_pkg.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
dv/tb/skh_regs_dpi.c
