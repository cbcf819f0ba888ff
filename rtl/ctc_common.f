rtl/common/ctc_fifo.v
rtl/common/ctc_skid.v
rtl/common/ctc_rr_arb.v
rtl/common/ctc_ram_sp.v
rtl/common/ctc_ram_1r1w.v
rtl/common/ctc_dwrr_arb.v
rtl/common/ctc_init_walk.v
