+incdir+rtl/include
rtl/skh_rst_sync.v
rtl/skh_cfg_default.v
rtl/skh_ram_1rw.v
rtl/skh_rr_arb.v
rtl/skh_fifo.v
rtl/skh_l1tlb_cam.v
rtl/skh_l1tlb_perm.v
rtl/skh_l1tlb_miss.v
rtl/skh_l1tlb_tlb.v
rtl/skh_l1tlb.v
rtl/skh_l2tlb_bank.v
rtl/skh_l2tlb_ctxtab.v
rtl/skh_l2tlb_fill.v
rtl/skh_l2tlb_mq.v
rtl/skh_l2tlb_replay.v
rtl/skh_l2tlb_sdmatch.v
rtl/skh_l2tlb_sparray.v
rtl/skh_l2tlb.v
rtl/skh_wcache_array.v
rtl/skh_wcache.v
rtl/skh_walk_alloc.v
rtl/skh_walk_ad.v
rtl/skh_walk_engine.v
rtl/skh_walk.v
rtl/skh_mport_err.v
rtl/skh_mport_snp.v
rtl/skh_mport.v
rtl/skh_txset_rset.v
rtl/skh_txset_wset.v
rtl/skh_txset_data.v
rtl/skh_txset_snp.v
rtl/skh_txset.v
rtl/skh_csr_cnt.v
rtl/skh_csr.v
rtl/skh_fair.v
rtl/skh_adupd_log.v
rtl/skh_adupd.v
rtl/skh_txctl.v
rtl/skh_shoot.v
rtl/skh_top.v
