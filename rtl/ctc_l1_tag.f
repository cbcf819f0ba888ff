rtl/common/ctc_fifo.v
rtl/common/ctc_skid.v
rtl/l1/ctc_l1_accept.v
rtl/l1/ctc_l1_desc_cache.v
rtl/l1/ctc_l1_addr_gen.v
rtl/l1/ctc_l1_tag_split.v
rtl/l1/ctc_l1_tag_bank.v
rtl/l1/ctc_l1_miss_table.v
rtl/l1/ctc_l1_tag_commit.v
rtl/l1/ctc_l1_tag.v
