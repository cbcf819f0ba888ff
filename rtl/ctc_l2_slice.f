rtl/common/ctc_fifo.v
rtl/common/ctc_skid.v
rtl/common/ctc_rr_arb.v
rtl/common/ctc_dwrr_arb.v
rtl/common/ctc_ram_sp.v
rtl/common/ctc_ram_1r1w.v
rtl/common/ctc_init_walk.v
rtl/l2/ctc_l2_tag_shadow.v
rtl/l2/ctc_l2_tag_decide.v
rtl/l2/ctc_l2_tag_data.v
rtl/l2/ctc_l2_tag.v
rtl/l2/ctc_meta_cache.v
rtl/l2/ctc_mshr_cam.v
rtl/l2/ctc_mshr_quota.v
rtl/l2/ctc_mshr_decide.v
rtl/l2/ctc_mshr_retry.v
rtl/l2/ctc_mshr_targets.v
rtl/l2/ctc_mshr_reads.v
rtl/l2/ctc_mshr_fill_store.v
rtl/l2/ctc_mshr_service.v
rtl/l2/ctc_decomp_locate.v
rtl/l2/ctc_decomp.v
rtl/l2/ctc_mshr_meta.v
rtl/l2/ctc_mshr_fetch.v
rtl/l2/ctc_mshr_window.v
rtl/l2/ctc_mshr.v
rtl/l2/ctc_l2_xlate_tlb.v
rtl/l2/ctc_l2_xlate_queue.v
rtl/l2/ctc_l2_xlate_track.v
rtl/l2/ctc_l2_xlate_walk.v
rtl/l2/ctc_l2_xlate.v
rtl/l2/ctc_mem_port_bucket.v
rtl/l2/ctc_mem_port.v
rtl/l2/ctc_l2_slice.v
