rtl/common/ctc_fifo.v
rtl/common/ctc_rr_arb.v
rtl/common/ctc_ram_sp.v
rtl/common/ctc_init_walk.v
rtl/desc/ctc_desc_table.v
