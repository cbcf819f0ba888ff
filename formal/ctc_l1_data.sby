[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. ctc_ram_sp.v ctc_l1_data_fill.v ctc_l1_data_rob.v ctc_l1_data_out.v ctc_l1_data.v ctc_l1_data_props.sv --top ctc_l1_data_props
prep -top ctc_l1_data_props
memory_map
opt -fast

[files]
../rtl/include/ctc_defs.vh
../rtl/common/ctc_ram_sp.v
../rtl/l1/ctc_l1_data_fill.v
../rtl/l1/ctc_l1_data_rob.v
../rtl/l1/ctc_l1_data_out.v
../rtl/l1/ctc_l1_data.v
ctc_l1_data_props.sv
