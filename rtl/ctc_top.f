rtl/common/ctc_fifo.v
rtl/common/ctc_skid.v
rtl/common/ctc_rr_arb.v
rtl/common/ctc_ram_sp.v
rtl/common/ctc_ram_1r1w.v
rtl/common/ctc_dwrr_arb.v
rtl/common/ctc_init_walk.v
rtl/ctrl/ctc_ctrl.v
rtl/ctrl/ctc_ctrl_regs.v
rtl/ctrl/ctc_ctrl_stats.v
rtl/desc/ctc_desc_table.v
rtl/scrub/ctc_scrubber.v
rtl/l1/ctc_l1.v
rtl/l1/ctc_l1_addr_gen.v
rtl/l1/ctc_l1_data.v
rtl/l1/ctc_l1_data_fill.v
rtl/l1/ctc_l1_data_out.v
rtl/l1/ctc_l1_data_rob.v
rtl/l1/ctc_l1_accept.v
rtl/l1/ctc_l1_desc_cache.v
rtl/l1/ctc_l1_miss_table.v
rtl/l1/ctc_l1_tag.v
rtl/l1/ctc_l1_tag_bank.v
rtl/l1/ctc_l1_tag_commit.v
rtl/l1/ctc_l1_tag_split.v
rtl/l2/ctc_decomp.v
rtl/l2/ctc_decomp_locate.v
rtl/l2/ctc_l2_slice.v
rtl/l2/ctc_l2_tag.v
rtl/l2/ctc_l2_tag_data.v
rtl/l2/ctc_l2_tag_decide.v
rtl/l2/ctc_l2_tag_shadow.v
rtl/l2/ctc_l2_xlate_tlb.v
rtl/l2/ctc_l2_xlate_queue.v
rtl/l2/ctc_l2_xlate_track.v
rtl/l2/ctc_l2_xlate_walk.v
rtl/l2/ctc_l2_xlate.v
rtl/l2/ctc_mem_port.v
rtl/l2/ctc_mem_port_bucket.v
rtl/l2/ctc_mshr_meta.v
rtl/l2/ctc_mshr_fetch.v
rtl/l2/ctc_mshr_window.v
rtl/l2/ctc_mshr.v
rtl/l2/ctc_meta_cache.v
rtl/l2/ctc_mshr_cam.v
rtl/l2/ctc_mshr_decide.v
rtl/l2/ctc_mshr_fill_store.v
rtl/l2/ctc_mshr_quota.v
rtl/l2/ctc_mshr_reads.v
rtl/l2/ctc_mshr_retry.v
rtl/l2/ctc_mshr_service.v
rtl/l2/ctc_mshr_targets.v
rtl/top/ctc_top.v
rtl/xbar/ctc_xbar.v
rtl/xbar/ctc_xbar_fill.v
rtl/xbar/ctc_xbar_port.v
