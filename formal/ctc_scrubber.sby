[tasks]
safety
bound

[options]
safety: mode prove
safety: depth 3
bound: mode bmc
bound: depth 70

[engines]
smtbmc bitwuzla

[script]
safety: read_slang -D FORMAL -D SCRUB_SAFETY -I. ctc_ram_1r1w.v ctc_init_walk.v ctc_scrubber.v ctc_scrubber_props.sv --top ctc_scrubber_props
bound: read_slang -D FORMAL -I. ctc_ram_1r1w.v ctc_init_walk.v ctc_scrubber.v ctc_scrubber_props.sv --top ctc_scrubber_props
prep -top ctc_scrubber_props
memory_map
setundef -anyseq
opt -fast

[files]
../rtl/include/ctc_defs.vh
../rtl/common/ctc_ram_1r1w.v
../rtl/common/ctc_init_walk.v
../rtl/scrub/ctc_scrubber.v
ctc_scrubber_props.sv
