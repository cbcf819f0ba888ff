rtl/common/ctc_ram_1r1w.v
rtl/scrub/ctc_scrubber.v
