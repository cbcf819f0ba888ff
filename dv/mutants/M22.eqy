[gold]
read_verilog -I @GOLD@/include @GOLD@/ctrl/ctc_ctrl_regs.v
chparam -set NUM_CTX 4 ctc_ctrl_regs
prep -top ctc_ctrl_regs
memory_map
opt_clean

[gate]
read_verilog -I @GOLD@/include @GATE@/ctrl/ctc_ctrl_regs.v
chparam -set NUM_CTX 4 ctc_ctrl_regs
prep -top ctc_ctrl_regs
memory_map
opt_clean

[match ctc_ctrl_regs]
# only ports and registers are compared
gold-nomatch /^(?!(clk|rst_n|enable|commit_held|err_event|config_error|fault_valid|fault_ctx|fault_page|fault_kind|write_valid|write_addr|write_data|write_strb|write_error|write_inval_mask|read_addr|read_data|read_error|stats_clear|irq|cfg_[a-z_]+)$)(?!.*_reg$).*$/

[strategy sat]
use sat
depth 5
