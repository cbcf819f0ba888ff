rtl/common/ctc_fifo.v
rtl/common/ctc_skid.v
rtl/common/ctc_rr_arb.v
rtl/common/ctc_dwrr_arb.v
rtl/xbar/ctc_xbar_port.v
rtl/xbar/ctc_xbar_fill.v
rtl/xbar/ctc_xbar.v
