rtl/skh_rst_sync.v
rtl/sva/skh_rst_sync_chk.sv
dv/leaf/tb_skh_rst_sync.sv
