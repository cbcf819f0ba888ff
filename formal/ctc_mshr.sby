[tasks]
visible
merge
release
targets
pool

[options]
visible: mode prove
visible: depth 1
merge: mode prove
merge: depth 1
release: mode prove
release: depth 1
targets: mode bmc
targets: depth 11
pool: mode prove
pool: depth 1

[engines]
smtbmc bitwuzla

[script]
visible: read_slang -D FORMAL -D CUT_SERVICE -D MERGE -D VISIBLE -I. -f files.f ctc_mshr_props.sv --top ctc_mshr_props
merge: read_slang -D FORMAL -D CUT_SERVICE -D MERGE -D ASSUME_LEMMAS -I. -f files.f ctc_mshr_props.sv --top ctc_mshr_props
release: read_slang -D FORMAL -D SIZE_4 -D CUT_SERVICE -D RELEASE -I. -f files.f ctc_mshr_props.sv --top ctc_mshr_props
targets: read_slang -D FORMAL -D TARGETS -I. -f files.f ctc_mshr_props.sv --top ctc_mshr_props
visible: cutpoint w:u_mshr.pick_line w:u_mshr.pick_inst_taken w:u_mshr.fill_done_valid w:u_mshr.fill_done_entry w:u_mshr.list_nonempty w:u_mshr.node_available w:u_mshr.inst_drop_valid w:u_mshr.inst_drop_entry
merge: cutpoint w:u_mshr.pick_line w:u_mshr.pick_inst_taken w:u_mshr.fill_done_valid w:u_mshr.fill_done_entry w:u_mshr.list_nonempty w:u_mshr.node_available w:u_mshr.inst_drop_valid w:u_mshr.inst_drop_entry
release: cutpoint w:u_mshr.pick_line w:u_mshr.pick_inst_taken w:u_mshr.fill_done_valid w:u_mshr.fill_done_entry w:u_mshr.list_nonempty w:u_mshr.node_available w:u_mshr.inst_drop_valid w:u_mshr.inst_drop_entry
targets: cutpoint w:u_mshr.line_ready w:u_mshr.may_alloc
pool: read_slang -D FORMAL -I. -f files.f ctc_mshr_service_props.sv --top ctc_mshr_service_props
visible: prep -top ctc_mshr_props
merge: prep -top ctc_mshr_props
release: prep -top ctc_mshr_props
targets: prep -top ctc_mshr_props
pool: prep -top ctc_mshr_service_props
memory_map
opt -fast

[files]
../rtl/include/ctc_defs.vh
../rtl/common/ctc_fifo.v
../rtl/common/ctc_skid.v
../rtl/common/ctc_rr_arb.v
../rtl/common/ctc_ram_1r1w.v
../rtl/l2/ctc_mshr_cam.v
../rtl/l2/ctc_mshr_quota.v
../rtl/l2/ctc_mshr_decide.v
../rtl/l2/ctc_mshr_retry.v
../rtl/l2/ctc_mshr_targets.v
../rtl/l2/ctc_mshr_reads.v
../rtl/l2/ctc_mshr_fill_store.v
../rtl/l2/ctc_mshr_service.v
../rtl/l2/ctc_decomp_locate.v
../rtl/l2/ctc_decomp.v
../rtl/l2/ctc_mshr_meta.v
../rtl/l2/ctc_mshr_fetch.v
../rtl/l2/ctc_mshr_window.v
../rtl/l2/ctc_mshr.v
ctc_mshr_props.sv
ctc_mshr_service_props.sv

[file files.f]
ctc_fifo.v
ctc_skid.v
ctc_rr_arb.v
ctc_ram_1r1w.v
ctc_mshr_cam.v
ctc_mshr_quota.v
ctc_mshr_decide.v
ctc_mshr_retry.v
ctc_mshr_targets.v
ctc_mshr_reads.v
ctc_mshr_fill_store.v
ctc_mshr_service.v
ctc_decomp_locate.v
ctc_decomp.v
ctc_mshr_meta.v
ctc_mshr_fetch.v
ctc_mshr_window.v
ctc_mshr.v
