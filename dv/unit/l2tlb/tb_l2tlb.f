+incdir+rtl/include
+incdir+dv/env
-f dv/models/models.f
rtl/skh_ram_1rw.v
rtl/skh_rr_arb.v
rtl/skh_fifo.v
rtl/skh_l2tlb_bank.v
rtl/skh_l2tlb_ctxtab.v
rtl/skh_l2tlb_fill.v
rtl/skh_l2tlb_mq.v
rtl/skh_l2tlb_replay.v
rtl/skh_l2tlb_sdmatch.v
rtl/skh_l2tlb_sparray.v
rtl/skh_l2tlb.v
rtl/sva/skh_ram_1rw_chk.sv
rtl/sva/skh_rr_arb_chk.sv
rtl/sva/skh_fifo_chk.sv
rtl/sva/skh_l2tlb_chk.sv
rtl/sva/skh_l2tlb_replay_chk.sv
rtl/sva/skh_l2tlb_ctxtab_chk.sv
rtl/sva/skh_l2tlb_sparray_chk.sv
dv/env/skh_tb_pkg.sv
dv/unit/l2tlb/tb_l2tlb.sv
