rtl/common/ctc_fifo.v
rtl/common/ctc_ram_sp.v
rtl/common/ctc_ram_1r1w.v
rtl/common/ctc_init_walk.v
rtl/l2/ctc_l2_tag_shadow.v
rtl/l2/ctc_l2_tag_decide.v
rtl/l2/ctc_l2_tag_data.v
rtl/l2/ctc_l2_tag_pipe.v
rtl/l2/ctc_l2_tag.v
