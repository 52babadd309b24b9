rtl/skh_fifo.v
rtl/sva/skh_fifo_chk.sv
dv/leaf/tb_skh_fifo.sv
