+incdir+rtl/include
rtl/skh_fifo.v
rtl/skh_ram_1rw.v
rtl/skh_txset_rset.v
rtl/skh_txset_wset.v
rtl/skh_txset_data.v
rtl/skh_txset_snp.v
rtl/skh_txset.v
dv/models/fakeram7_64x256.v
rtl/sva/skh_fifo_chk.sv
rtl/sva/skh_ram_1rw_chk.sv
rtl/sva/skh_txset_chk.sv
dv/unit/txset/tb_txset.sv
