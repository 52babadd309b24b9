rtl/skh_ram_1rw.v
rtl/sva/skh_ram_1rw_chk.sv
-f dv/models/models.f
dv/leaf/tb_skh_ram_1rw.sv
