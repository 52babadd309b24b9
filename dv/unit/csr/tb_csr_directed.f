+incdir+rtl/include
rtl/skh_csr_cnt.v
rtl/skh_csr.v
rtl/sva/skh_csr_chk.sv
dv/unit/csr/tb_csr_directed.sv
