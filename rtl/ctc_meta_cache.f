rtl/common/ctc_ram_1r1w.v
rtl/l2/ctc_l2_tag_shadow.v
rtl/l2/ctc_l2_tag_decide.v
rtl/common/ctc_init_walk.v
rtl/l2/ctc_meta_cache.v
