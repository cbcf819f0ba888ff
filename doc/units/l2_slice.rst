L2 slice
========

``ctc_l2_slice`` joins the tag pipeline (``ctc_l2_tag``), the MSHR file (``ctc_mshr``, which contains the fill decompressor), the metadata cache (``ctc_meta_cache``), the translation unit (``ctc_l2_xlate``) and the memory port (``ctc_mem_port``) of one slice. Its ports are those of the architecture manual's L2 slice section plus the sweep port of the same manual and the translation ports below, and the signals between the units are the tables given there and in the MSHR, translation unit and metadata cache manuals. The wrapper adds no state of its own apart from the fill output.

Connections
-----------

================================ =========================================================
Path                             Signals
================================ =========================================================
crossbar to tag pipeline         ``s_req_*`` drives the tag pipeline directly
tag pipeline to MSHR file        ``m_miss_*``, ``m_inst_done_*``
MSHR file to tag pipeline        retried requests and installs (``s_retry_*``, ``s_inst_*``)
MSHR file to translation unit    read requests with ``m_rd_meta`` (``s_rd_*``), per-context
                                 ready back to the MSHR file
translation unit to memory port  physical reads (``m_rd_*`` to ``s_rd_*``) and every beat
                                 (``m_beat_*`` to ``s_beat_*``)
translation unit to MSHR file    beats other than page table beats, in the same clock
                                 (``m_beat_*`` to ``s_beat_*``), faulted tile reads
                                 (``m_fault_*`` to ``s_fault_*``) and ``id_hold``
MSHR file to metadata cache      lookups (``m_look_*``, answered on ``s_look_*``) and
                                 installs (``m_meta_inst_*``, answered on
                                 ``s_meta_inst_done_*``)
scrubber to tag pipeline and     ``sweep_valid``, ``sweep_ready``, ``sweep_index``
metadata cache
memory port to memory            ``m_axi_*``
configuration                    way masks and partition mode to the tag pipeline and the
                                 metadata cache, quotas
                                 and floors to the MSHR file, weights, token buckets and
                                 the beat cap to the memory port, translation enables and
                                 table bases to the translation unit
commit broadcast                 tag pipeline (version shadow), MSHR file and metadata
                                 cache (its own shadow for the sweep)
================================ =========================================================

``ctx_blocked`` and the ``err_*`` pulses come from the MSHR file, ``stat_*`` from the tag pipeline, ``fill_stat_*`` from the memory port (page table beats included), and the ``xlate_*`` outputs from the translation unit. ``init_done`` is high once the tag pipeline and the metadata cache have finished their walks and the MSHR file, which has none, has left reset.

Translation
-----------

The translation unit is placed on the read path only. Misses, merging, the CAM and the tags keep the virtual tile address, and metadata reads pass through unchanged. A read of a context with translation off passes in the clock it is shown, so the slice behaves as it did without the unit, clock for clock. ``s_rd_ready`` of the MSHR file is the memory port's ready with the clocks that the unit uses for its own reads taken out, and a read shown by the MSHR file is always taken in its clock.

=================== === ============== ============================================================
Signal              Dir Width          Meaning
=================== === ============== ============================================================
cfg_xlate_enable    in  8              Translation on, per context
cfg_xlate_base      in  8 x 28         Level-1 table base bits 39:12, per context
xlate_inval_valid   in  1              Invalidation pulse from the control block
xlate_inval_mask    in  8              Contexts it invalidates
xlate_inval_done    out 1              One pulse per invalidation, once the slice's part is complete
xlate_walk_valid    out 1              A walk started
xlate_walk_ctx      out 3              Its context
xlate_fault_valid   out 1              A walk faulted
xlate_fault_ctx     out 3              Its context
xlate_fault_page    out 24             Its virtual page, VA[39:16]
xlate_fault_kind    out 2              0 invalid level-1 entry, 1 invalid level-2 entry, 2 read error
=================== === ============== ============================================================

A sweep step is offered to the tag pipeline and the metadata cache at once. Each is marked when it takes the step (``tag_swept_reg``, ``meta_swept_reg``) and is not offered it again, and ``sweep_ready`` rises in the clock in which the last of the two takes it. The two units may take a step in different clocks, because each gives way to its own installs and to its own waiting lookups. ``ctc_l2_sweep_chk``, bound into the slice, checks that a step is refused in at most one clock without an install.

Fill output
-----------

Two sources offer sectors: hits from the tag pipeline's output queue and target service from the MSHR file, both carrying ``CTC_FILL_*`` packets. A two-way round-robin arbiter (``ctc_rr_arb``) chooses one per clock and its pointer moves past the winner when the sector is taken. The chosen sector enters a register slice (``ctc_skid``) that drives ``m_fill``, so the payload stays unchanged while the crossbar holds ready low and neither source is ever ready without being granted. Each source keeps at least half of the output when both are busy, and one source alone gets every clock.
