rtl/common/ctc_fifo.v
rtl/common/ctc_skid.v
rtl/common/ctc_rr_arb.v
rtl/common/ctc_dwrr_arb.v
rtl/l2/ctc_mem_port_bucket.v
rtl/l2/ctc_mem_port.v
