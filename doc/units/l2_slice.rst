L2 slice
========

``ctc_l2_slice`` joins the tag pipeline (``ctc_l2_tag``), the MSHR file (``ctc_mshr``, which contains the fill decompressor), the metadata cache (``ctc_meta_cache``) and the memory port (``ctc_mem_port``) of one slice. Its ports are those of the architecture manual's L2 slice section plus the sweep port of the same manual, and the signals between the units are the tables given there and in the MSHR and metadata cache manuals. The wrapper adds no state of its own apart from the fill output.

Connections
-----------

================================ =========================================================
Path                             Signals
================================ =========================================================
crossbar to tag pipeline         ``s_req_*`` drives the tag pipeline directly
tag pipeline to MSHR file        ``m_miss_*``, ``m_inst_done_*``
MSHR file to tag pipeline        retried requests and installs (``s_retry_*``, ``s_inst_*``)
MSHR file to memory port         read requests (``s_rd_*``) and beats (``m_beat_*``)
MSHR file to metadata cache      lookups (``m_look_*``, answered on ``s_look_*``) and
                                 installs (``m_meta_inst_*``, answered on
                                 ``s_meta_inst_done_*``)
scrubber to tag pipeline and     ``sweep_valid``, ``sweep_ready``, ``sweep_index``
metadata cache
memory port to memory            ``m_axi_*``
configuration                    way masks and partition mode to the tag pipeline and the
                                 metadata cache, quotas
                                 and floors to the MSHR file, weights, token buckets and
                                 the beat cap to the memory port
commit broadcast                 tag pipeline (version shadow), MSHR file and metadata
                                 cache (its own shadow for the sweep)
================================ =========================================================

``ctx_blocked`` and the ``err_*`` pulses come from the MSHR file, ``stat_*`` from the tag pipeline, and ``fill_stat_*`` from the memory port. ``init_done`` is high once the tag pipeline and the metadata cache have finished their walks and the MSHR file, which has none, has left reset.

A sweep step is offered to the tag pipeline and the metadata cache at once. Each is marked when it takes the step (``tag_swept_reg``, ``meta_swept_reg``) and is not offered it again, and ``sweep_ready`` rises in the clock in which the last of the two takes it. The two units may take a step in different clocks, because each gives way to its own installs and to its own waiting lookups. ``ctc_l2_sweep_chk``, bound into the slice, checks that a step is refused in at most one clock without an install.

Fill output
-----------

Two sources offer sectors: hits from the tag pipeline's output queue and target service from the MSHR file, both carrying ``CTC_FILL_*`` packets. A two-way round-robin arbiter (``ctc_rr_arb``) chooses one per clock and its pointer moves past the winner when the sector is taken. The chosen sector enters a register slice (``ctc_skid``) that drives ``m_fill``, so the payload stays unchanged while the crossbar holds ready low and neither source is ever ready without being granted. Each source keeps at least half of the output when both are busy, and one source alone gets every clock.
