rtl/common/ctc_fifo.v
rtl/ctrl/ctc_ctrl_regs.v
rtl/ctrl/ctc_ctrl_stats.v
rtl/ctrl/ctc_ctrl.v
