+incdir+rtl/include
rtl/skh_cfg_default.v
rtl/sva/skh_cfg_default_chk.sv
dv/leaf/tb_skh_cfg_default.sv
