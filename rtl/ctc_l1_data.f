rtl/common/ctc_ram_sp.v
rtl/l1/ctc_l1_data_fill.v
rtl/l1/ctc_l1_data_rob.v
rtl/l1/ctc_l1_data_out.v
rtl/l1/ctc_l1_data.v
