[tasks]
merge
safety
reach

[options]
merge: mode prove
merge: depth 1
safety: mode prove
safety: depth 1
reach: mode cover
reach: depth 14

[engines]
smtbmc bitwuzla

[script]
merge: read_slang --single-unit -D FORMAL -D MERGE -I. -f files.f ctc_l2_xlate_props.sv --top ctc_l2_xlate_props
safety: read_slang --single-unit -G ENTRIES=8 -G IW=3 -G WAYS=8 -G WAY_W=3 -D FORMAL -I. -f files.f ctc_l2_xlate_props.sv --top ctc_l2_xlate_props
reach: read_slang --single-unit -D FORMAL -I. -f files.f ctc_l2_xlate_props.sv --top ctc_l2_xlate_props
prep -top ctc_l2_xlate_props
memory_map
opt -fast

[files]
../rtl/include/ctc_defs.vh
ctc_l2_xlate_ctx.vh
../rtl/common/ctc_rr_arb.v
../rtl/common/ctc_ram_1r1w.v
../rtl/l2/ctc_l2_xlate_tlb.v
../rtl/l2/ctc_l2_xlate_queue.v
../rtl/l2/ctc_l2_xlate_track.v
../rtl/l2/ctc_l2_xlate_walk.v
../rtl/l2/ctc_l2_xlate.v
ctc_l2_xlate_props.sv

[file files.f]
ctc_l2_xlate_ctx.vh
ctc_rr_arb.v
ctc_ram_1r1w.v
ctc_l2_xlate_tlb.v
ctc_l2_xlate_queue.v
ctc_l2_xlate_track.v
ctc_l2_xlate_walk.v
ctc_l2_xlate.v
