+incdir+rtl/include
rtl/sva/skh_adupd_chk.sv
rtl/sva/skh_cfg_default_chk.sv
rtl/sva/skh_csr_chk.sv
rtl/sva/skh_fair_chk.sv
rtl/sva/skh_fifo_chk.sv
rtl/sva/skh_l1tlb_cam_chk.sv
rtl/sva/skh_l1tlb_chk.sv
rtl/sva/skh_l2tlb_chk.sv
rtl/sva/skh_l2tlb_ctxtab_chk.sv
rtl/sva/skh_l2tlb_replay_chk.sv
rtl/sva/skh_l2tlb_sparray_chk.sv
rtl/sva/skh_mport_chk.sv
rtl/sva/skh_ram_1rw_chk.sv
rtl/sva/skh_rr_arb_chk.sv
rtl/sva/skh_rst_sync_chk.sv
rtl/sva/skh_shoot_chk.sv
rtl/sva/skh_txctl_chk.sv
rtl/sva/skh_txset_chk.sv
rtl/sva/skh_walk_alloc_chk.sv
rtl/sva/skh_walk_chk.sv
rtl/sva/skh_walk_stale_chk.sv
rtl/sva/skh_wcache_array_chk.sv
rtl/sva/skh_wcache_chk.sv
