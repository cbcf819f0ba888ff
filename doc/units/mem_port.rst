Memory port
===========

``ctc_mem_port`` is the AXI4 read master of one slice. Read requests from the MSHR file wait in one queue per context. Each clock a deficit-weighted round robin, charged in beats, picks one head among the contexts whose token bucket holds the beats of their head read. The pick is issued when the outstanding-beat cap admits it. Issued reads leave through a registered read address channel. Read data is accepted whenever ``enable`` is high and every beat is passed to the MSHR file one clock later.

The port has the MSHR-side ports of the architecture manual and the ports below. ``NUM_CTX`` (up to 8) and ``QUEUE_DEPTH`` (8) are parameters.

=================== === ============ =====================================================
Port                Dir Width        Meaning
=================== === ============ =====================================================
enable              in  1            Block initialized, gates issue and ``m_axi_rready``
cfg_beat_cap        in  10           ``BEAT_CAP``
cfg_weight          in  NUM_CTX x 4  ``WEIGHT[c]``
cfg_tb_rate         in  NUM_CTX x 9  ``TB_RATE[c]``
cfg_tb_depth        in  NUM_CTX x 16 ``TB_DEPTH[c]``
m_axi_ar*           out AXI4         Read address channel, fields of the interface specification
m_axi_r*            in  AXI4         Read data channel, with ``m_axi_rready`` as an output
fill_stat_beat      out 1            A beat was passed on, in the clock of ``m_beat_valid``
fill_stat_ctx       out 3            Context of that beat
=================== === ============ =====================================================

Read issue
----------

``s_rd_ready[c]`` is high while the queue of context c has room. A read is stored as its ID, address bits 39:5 and three length bits, so the MSHR file must present 32-byte aligned reads of at most 8 beats that stay inside 4 KiB. The bound checker asserts all three.

The arbiter (``ctc_dwrr_arb``, described with the crossbar) sees a context as eligible when its queue is not empty and its bucket holds at least the beats of its head read. A context without credit is skipped and keeps its deficit and its place in the round. The cap does not make a context ineligible. When the granted read does not fit under the cap, nothing is issued and the grant waits, so a stream of short reads cannot keep a tile read out.

.. table:: Issue pipeline

   ===== ======================= ==================================================
   Clock Stage                   Action
   ===== ======================= ==================================================
   0     request                 ``s_rd`` pushed into the context queue
   1     grant                   DWRR, bucket and cap checks, queue pop and charge
   2     read address register   ``m_axi_arvalid`` with ARID, ARADDR and ARLEN
   ===== ======================= ==================================================

ARID is ``s_rd_id``, ARSIZE is 5, ARBURST is INCR, ARCACHE is 4'b0011 and ARPROT is 0. Reads of one context leave in the order they were presented, so the metadata read and the tile read presented back to back under one ID reach the bus in that order, though reads of other contexts may come between them.

Outstanding beats
~~~~~~~~~~~~~~~~~

The port counts beats from the grant, not from the AR handshake, and subtracts one per received beat. A read is granted only when this count plus its beats is at most ``cfg_beat_cap``, so the beats issued on the bus and not yet received never exceed the cap in force at each grant. A cap lowered below the count stops issue until enough beats have returned.

Token buckets
~~~~~~~~~~~~~

Each context has a level of 16 integer and 8 fraction bits. Every clock it gains ``TB_RATE / 256`` beats, up to ``TB_DEPTH``, and a grant takes the read's beats. A read needs as many whole beats of credit as it has beats. A ``TB_RATE`` of 256 makes the bucket transparent and holds it full. A bucket is empty in the first clock after reset and full from the second.

Fairness and progress bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A visit gives a context ``8 x WEIGHT`` beats of credit, and what the context cannot spend on its next read is carried to its next visit. A context that stays backlogged and eligible is visited once per round, so over n rounds it receives ``8 x n x WEIGHT`` beats, give or take 7.

A single visit can spend up to 7 carried beats beyond its quantum. A backlogged context that holds credit in its bucket therefore has its next read issued after at most the sum over the other contexts of ``8 x WEIGHT + 7`` beats of other contexts, that is within 889 beats, plus the wait for the outstanding-beat cap to admit it.

Read data
---------

``m_axi_rready`` equals ``enable``. A beat accepted in clock t appears on ``m_beat_*`` in clock t + 1 with RID, RDATA and RLAST unchanged, and ``m_beat_error`` is high when RRESP is SLVERR or DECERR. Beats of different IDs may interleave and are passed on in arrival order. The context of each ID is recorded in the clock after its grant, before any beat of the read can arrive, and is reported with each beat on ``fill_stat_ctx``.

Queue depth
-----------

Each context queue holds 8 reads. Holding every read of 64 MSHR entries would take 128 reads per context, but only the head of a queue takes part in arbitration. Under load the port issues about one read every eight clocks, and the MSHR file can refill a queue one read per clock, so 8 reads keep a backlogged context's head present. A read that finds its queue full waits in its MSHR entry, and only its own context sees ``s_rd_ready`` low.

State
-----

============================= ========= ==============================================
Register group                Instances Contents
============================= ========= ==============================================
context queue (``ctc_fifo``)  per ctx   8 reads of 44 bits (ID, address 39:5, length)
token bucket                  per ctx   24-bit level, primed flag
DWRR pointer and deficits     1         context index, 7-bit deficit per context
outstanding-beat count        1         10 bits
read address register         1         ``ctc_skid``, two reads
ID context table              64        3 bits each, written from a one-clock record
beat register                 1         valid, ID, data, error, last, context
============================= ========= ==============================================

Control state, the ID context table included, is reset. The beat data is not.

Checks and results
------------------

The bound checker (``ctc_mem_port_chk``) asserts:

* the MSHR contract on ``s_rd`` (presented only when ready for its context, aligned, at most 8 beats, inside 4 KiB),
* ARVALID held with a stable payload until ARREADY, the fixed AR fields, and no burst across 4 KiB,
* at most two reads outstanding per ID, the second only as an 8-beat read behind a 1-beat read,
* a beat only for an ID with a read outstanding, and RLAST exactly on the last beat of the oldest read of its ID,
* every grant within the cap, and the bus count never above the port's own count,
* ``m_beat_*`` one clock after each R handshake with the same fields, and ``m_axi_rready`` equal to ``enable``.

The smoke test (``make mem-port-smoke``) drives an MSHR model and a C++ AXI slave that returns reads after random latency, interleaves beats of different IDs and answers some beats with SLVERR or DECERR.

=============================================== =================================================
Case                                            Result
=============================================== =================================================
random reads, cap 64, 5% error reads            every beat delivered in order, peak 64 beats
cap 8                                           never exceeded
weights 3:1, two saturated contexts             context 0 share 0.7500, 0.998 beats per clock
weights 1:1, two saturated contexts             context 0 share 0.5055, 0.999 beats per clock
one context, ``TB_RATE`` 64, ``TB_DEPTH`` 16    0.2505 beats per clock, never above the bucket
reset in mid-traffic                            outputs quiet, traffic resumes
=============================================== =================================================

The saturated cases use a latency of 100 to 300 clocks and the default cap of 256 beats. The 1:1 share is measured against contexts with 40 and 24 IDs, and the context with fewer IDs is not always backlogged at the port.
