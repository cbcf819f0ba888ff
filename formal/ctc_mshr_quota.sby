[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D FORMAL_ENTRIES=8 -D FORMAL_CONTEXTS=3 -D FORMAL_QUOTA_W=4 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
prep -top ctc_mshr_quota_props
memory_map
opt -fast

[files]
../rtl/include/ctc_defs.vh
../rtl/l2/ctc_mshr_quota.v
ctc_mshr_quota_props.sv
