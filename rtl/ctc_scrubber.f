rtl/common/ctc_ram_1r1w.v
rtl/common/ctc_init_walk.v
rtl/scrub/ctc_scrubber.v
