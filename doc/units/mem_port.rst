Memory port
===========

``ctc_mem_port`` is the AXI4 read master of one slice. Read requests from the MSHR file wait in one queue per context. Each clock a deficit-weighted round robin, charged in beats, picks one head among the contexts whose token bucket holds the beats of their head read. The pick is issued when the outstanding-beat cap admits it. While it waits, a context with an MSHR floor may issue past it from a reserved part of the cap. Issued reads leave through a registered read address channel. Read data is accepted whenever ``enable`` is high and every beat is passed to the MSHR file one clock later.

The port has the MSHR-side ports of the architecture manual and the ports below. ``NUM_CTX`` (up to 8) and ``QUEUE_DEPTH`` (8) are parameters.

=================== === ============ =====================================================
Port                Dir Width        Meaning
=================== === ============ =====================================================
enable              in  1            Block initialized, gates issue and ``m_axi_rready``
cfg_beat_cap        in  10           ``BEAT_CAP``
cfg_weight          in  NUM_CTX x 4  ``WEIGHT[c]``
cfg_tb_rate         in  NUM_CTX x 9  ``TB_RATE[c]``
cfg_tb_depth        in  NUM_CTX x 16 ``TB_DEPTH[c]``
cfg_floor           in  NUM_CTX x 7  ``FLOOR[c]``, only compared with zero
m_axi_ar*           out AXI4         Read address channel, fields of the interface specification
m_axi_r*            in  AXI4         Read data channel, with ``m_axi_rready`` as an output
fill_stat_beat      out 1            A beat was passed on, in the clock of ``m_beat_valid``
fill_stat_ctx       out 3            Context of that beat
=================== === ============ =====================================================

Read issue
----------

``s_rd_ready[c]`` is high while the queue of context c has room. A read is stored as its ID, address bits 39:5 and three length bits, so the MSHR file must present 32-byte aligned reads of at most 8 beats that stay inside 4 KiB. The bound checker asserts all three.

The arbiter (``ctc_dwrr_arb``, described with the crossbar) sees a context as eligible when its queue is not empty and its bucket holds at least the beats of its head read. A context without credit is skipped and keeps its deficit and its place in the round. The cap does not make a context ineligible. When the granted read does not fit, the grant waits, so a stream of short reads cannot keep a tile read out. In that clock a second arbiter (``ctc_rr_arb``) may issue the head of a floored context that fits in the reserve instead, without advancing the round.

.. table:: Issue pipeline

   ===== ======================= ==================================================
   Clock Stage                   Action
   ===== ======================= ==================================================
   0     request                 ``s_rd`` pushed into the context queue
   1     grant                   DWRR or reserve pick, bucket and cap checks, queue pop and charge
   2     read address register   ``m_axi_arvalid`` with ARID, ARADDR and ARLEN
   ===== ======================= ==================================================

ARID is ``s_rd_id``, ARSIZE is 5, ARBURST is INCR, ARCACHE is 4'b0011 and ARPROT is 0. Reads of one context leave in the order they were presented, so the metadata read and the tile read presented back to back under one ID reach the bus in that order, though reads of other contexts may come between them.

Outstanding beats
~~~~~~~~~~~~~~~~~

The port counts beats from the grant, not from the AR handshake, and subtracts one per received beat. A read is granted only when this count plus its beats is at most ``cfg_beat_cap``, so the beats issued on the bus and not yet received never exceed the cap in force at each grant. A cap lowered below the count stops issue until enough beats have returned.

Beat reserve
~~~~~~~~~~~~

The reserve keeps a latency-critical context from waiting for the cap behind a streaming context. Without it a stream fills the cap, and each read of the other context first waits for the stream's beats to return and then shares the memory's read channel with every stream read in flight. The reserve removes the first wait, and the smaller reset cap shortens the second.

The reserve and the share of the contexts without a floor are registered from ``cfg_beat_cap`` and ``cfg_floor`` (a quarter of the cap, at most the cap less 8, while any floor is nonzero). Each context also has a count of its own beats in flight. It rises by the read's beats at the grant and falls one clock after each beat, from the beat register, whose context is already looked up for the statistics. The counts of the floored and of the other contexts are summed into two registers, so the sums lag the counts by one clock, and the read granted in the previous clock is added back from a one-read record. The beats each limit leaves free are therefore formed from registers alone, and a grant only compares its read's length with them.

=================== ==============================================================================
Read                Issued in the clock when
=================== ==============================================================================
DWRR grant          the total count plus its beats fits the cap and, for a context without a floor
                    while the reserve is nonzero, the unfloored sum plus its beats fits the share
reserve pick        the DWRR grant cannot issue, and for a floored context the total fits the cap
                    and the floored sum plus its beats fits the reserve
=================== ==============================================================================

A reserve pick is chosen round-robin among floored contexts, pops its queue and charges its bucket, but leaves the DWRR pointer and deficits unchanged. Because a reserve pick keeps the floored sum within the reserve and the share leaves the reserve free, a reserve pick never delays a waiting grant of a context without a floor. The reserve leaves room for one 8-beat read beside it, so a floored context's grant that waits for the cap is issued once no more than the reserve is in flight, even while short reserve picks continue.

Token buckets
~~~~~~~~~~~~~

Each context has a level of 16 integer and 8 fraction bits. Every clock it gains ``TB_RATE / 256`` beats, up to ``TB_DEPTH``, and a grant takes the read's beats. A read needs as many whole beats of credit as it has beats. A ``TB_RATE`` of 256 makes the bucket transparent and holds it full. A bucket is empty in the first clock after reset and full from the second.

Fairness and progress bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A visit gives a context ``8 x WEIGHT`` beats of credit, and what the context cannot spend on its next read is carried to its next visit. A context that stays backlogged and eligible is visited once per round, so over n rounds it receives ``8 x n x WEIGHT`` beats, give or take 7.

A single visit can spend up to 7 carried beats beyond its quantum. A backlogged context that holds credit in its bucket therefore has its next read issued after at most the sum over the other contexts of ``8 x WEIGHT + 7`` beats of other contexts, that is within 889 beats, plus the wait for the outstanding-beat cap to admit it. Reserve picks are not counted in the round. They are issued only in clocks in which the granted read waits for the cap.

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
reserve pick pointer          1         context index
outstanding-beat count        1         10 bits
context beat count            per ctx   10 bits
floored and unfloored sums    2         13 bits each, with the last grant's length and class
reserve settings              1         floored flag per context, reserve and share (10 bits each)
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
* one read per clock, a reserve pick only for a floored context, and, with the floors unchanged since the previous clock, a reserve pick within the reserve and an unfloored grant within the share, both against the checker's own per-context counts from grant to R handshake,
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
light context beside a saturated one, cap 128   no floor: waits up to 118 clocks, other context 128 beats
light context with ``FLOOR`` 16, cap 128        waits at most 3 clocks, other context at most 96 beats
reset in mid-traffic                            outputs quiet, traffic resumes
=============================================== =================================================

The saturated cases use a latency of 100 to 300 clocks and a cap of 256 beats. In the two light-context cases the light context presents a tile read in 2% of clocks, and the wait runs from presenting a read to its AR handshake, taken over the reads that fit in 30 beats together with the context's earlier reads still in flight or queued, two beats short of the reserve because the port releases beats late. The 1:1 share is measured against contexts with 40 and 24 IDs, and the context with fewer IDs is not always backlogged at the port.
