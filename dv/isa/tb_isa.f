+incdir+rtl/include
+incdir+dv/env
dv/env/skh_tb_pkg.sv
dv/isa/tb_isa.sv
