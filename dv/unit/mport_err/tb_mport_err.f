+incdir+rtl/include
rtl/skh_mport_err.v
dv/unit/mport_err/tb_mport_err.sv
