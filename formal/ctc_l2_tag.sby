[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. ctc_fifo.v ctc_ram_sp.v ctc_ram_1r1w.v ctc_init_walk.v ctc_l2_tag_shadow.v ctc_l2_tag_decide.v ctc_l2_tag_data.v ctc_l2_tag_pipe.v ctc_l2_tag.v ctc_l2_tag_props.sv --top ctc_l2_tag_props
prep -top ctc_l2_tag_props

[files]
../rtl/include/ctc_defs.vh
../rtl/common/ctc_fifo.v
../rtl/common/ctc_ram_sp.v
../rtl/common/ctc_ram_1r1w.v
../rtl/common/ctc_init_walk.v
../rtl/l2/ctc_l2_tag_shadow.v
../rtl/l2/ctc_l2_tag_decide.v
../rtl/l2/ctc_l2_tag_data.v
../rtl/l2/ctc_l2_tag_pipe.v
../rtl/l2/ctc_l2_tag.v
ctc_l2_tag_props.sv
