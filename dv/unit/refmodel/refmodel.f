+incdir+rtl/include
+incdir+dv/env
rtl/skh_cfg_default.v
dv/env/skh_tb_pkg.sv
dv/unit/refmodel/tb_refmodel.sv
