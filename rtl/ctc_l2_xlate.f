rtl/common/ctc_rr_arb.v
rtl/common/ctc_ram_1r1w.v
rtl/l2/ctc_l2_xlate_tlb.v
rtl/l2/ctc_l2_xlate_queue.v
rtl/l2/ctc_l2_xlate_track.v
rtl/l2/ctc_l2_xlate_walk.v
rtl/l2/ctc_l2_xlate.v
