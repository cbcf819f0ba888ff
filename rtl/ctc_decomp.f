rtl/common/ctc_skid.v
rtl/l2/ctc_decomp_locate.v
rtl/l2/ctc_decomp.v
