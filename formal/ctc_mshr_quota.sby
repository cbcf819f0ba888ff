[tasks]
base
step_0 step
step_1 step
step_2 step
step_3 step
step_4 step
step_5 step
step_6 step
step_7 step

[options]
base: mode bmc
base: depth 3
step: mode prove
step: depth 1

[engines]
smtbmc bitwuzla

[script]
base: read_slang -D FORMAL -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_0: read_slang -D FORMAL -D ALLOC_CASE=0 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_1: read_slang -D FORMAL -D ALLOC_CASE=1 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_2: read_slang -D FORMAL -D ALLOC_CASE=2 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_3: read_slang -D FORMAL -D ALLOC_CASE=3 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_4: read_slang -D FORMAL -D ALLOC_CASE=4 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_5: read_slang -D FORMAL -D ALLOC_CASE=5 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_6: read_slang -D FORMAL -D ALLOC_CASE=6 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
step_7: read_slang -D FORMAL -D ALLOC_CASE=7 -I. ctc_mshr_quota.v ctc_mshr_quota_props.sv --top ctc_mshr_quota_props
prep -top ctc_mshr_quota_props
memory_map
opt -fast

[files]
../rtl/include/ctc_defs.vh
../rtl/l2/ctc_mshr_quota.v
ctc_mshr_quota_props.sv
