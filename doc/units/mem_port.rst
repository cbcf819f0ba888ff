Memory port
===========

``ctc_mem_port`` is the AXI4 read master of one slice. Read requests from the MSHR file wait in one queue per context. Each clock a deficit-weighted round robin, charged in beats, picks one head among the contexts whose token bucket holds the beats of their head read. The pick is issued when the outstanding-beat cap admits it. While it waits, a context with an MSHR floor may issue past it from its own part of a reserve held back from the cap. Issued reads leave through a registered read address channel. Read data is accepted whenever ``enable`` is high and every beat is passed to the MSHR file one clock later.

The port has the MSHR-side ports of the architecture manual and the ports below. ``NUM_CTX`` (up to 8) and ``QUEUE_DEPTH`` (8) are parameters.

=================== === ============ =====================================================
Port                Dir Width        Meaning
=================== === ============ =====================================================
enable              in  1            Block initialized, gates ``m_axi_rready`` and, a clock later, issue
cfg_beat_cap        in  10           ``BEAT_CAP``
cfg_weight          in  NUM_CTX x 4  ``WEIGHT[c]``
cfg_tb_rate         in  NUM_CTX x 9  ``TB_RATE[c]``
cfg_tb_depth        in  NUM_CTX x 16 ``TB_DEPTH[c]``
cfg_floor           in  NUM_CTX x 7  ``FLOOR[c]``, sizes each context's part of the reserve
m_axi_ar*           out AXI4         Read address channel, fields of the interface specification
m_axi_r*            in  AXI4         Read data channel, with ``m_axi_rready`` as an output
fill_stat_beat      out 1            A beat was passed on, in the clock of ``m_beat_valid``
fill_stat_ctx       out 3            Context of that beat
=================== === ============ =====================================================

Read issue
----------

A read presented on ``s_rd`` is first registered in a request stage, together with a one-hot flag of its context. The stage keeps the MSHR read pick off the queue storage, so no path runs from the MSHR file into the queue write enables in one clock. Each context then has a head register in front of a 7-entry queue (``ctc_fifo``). In the next clock the stage is loaded into the head register when the head is free and the queue is empty, and is written into the queue otherwise. The head is free when it is empty or issued in that clock, and a free head is loaded from the queue before the stage. A read that finds its queue empty can therefore be granted in the second clock after it is presented. A read is stored as its ID, address bits 39:5 and three length bits, and the head register also holds its length in beats, so the MSHR file must present 32-byte aligned reads of at most 8 beats that stay inside 4 KiB. The bound checker asserts all three.

``s_rd_ready[c]`` is a register. Each context keeps an occupancy that counts the reads in its head register, its queue and the stage, rises when a read is taken from ``s_rd`` and falls when one is issued. ``s_rd_ready[c]`` is high while the next occupancy is below ``QUEUE_DEPTH``, so a context can present a read every clock until it holds 8 reads, and the stage never meets a full queue.

Issue is gated by ``enable`` registered once, so that the enable input does not reach the queue write enables through the issue. Issue can start one clock after ``enable`` rises, before which no read is presented.

The arbiter (``ctc_dwrr_arb``, described with the crossbar) sees a context as eligible when its head register holds a read and its bucket holds at least the beats of that read. A context without credit is skipped and keeps its deficit and its place in the round. The cap does not make a context ineligible. When the granted read does not fit, the grant waits, so a stream of short reads cannot keep a tile read out. In that clock a second arbiter (``ctc_rr_arb``) may issue the head of a floored context that fits in its part of the reserve instead. Such a reserve pick does not move the round, but its beats are charged to the context's deficit.

.. table:: Issue pipeline

   ===== ======================= ==================================================
   Clock Stage                   Action
   ===== ======================= ==================================================
   0     request                 ``s_rd`` registered in the request stage
   1     head                    Stage loaded into a free head of an empty queue, else written into the queue
   2     grant                   DWRR or reserve pick from the head registers, cap checks, pop and charge. The free head is loaded from the queue or the stage, and the token check of the next clock is registered
   3     read address register   ``m_axi_arvalid`` with ARID, ARADDR and ARLEN
   ===== ======================= ==================================================

A context that is granted in consecutive clocks has its next head loaded in the clock of each pop, so the port issues one read per clock, and a backlogged context loses no clock to the head register. The checks in the grant clock start from registers. The head length, the token check, the deficits, the beat counts and the parts are all flops, and each check of a head is formed for every context before the grant, which then only selects.

ARID is ``s_rd_id``, ARSIZE is 5, ARBURST is INCR, ARCACHE is 4'b0011 and ARPROT is 0. Reads of one context leave in the order they were presented, so the metadata read and the tile read presented back to back under one ID reach the bus in that order, though reads of other contexts may come between them.

Outstanding beats
~~~~~~~~~~~~~~~~~

The port counts beats from the grant, not from the AR handshake, and subtracts one per received beat. A read is granted only when this count plus its beats is at most ``cfg_beat_cap``, so the beats issued on the bus and not yet received never exceed the cap in force at each grant. A cap lowered below the count stops issue until enough beats have returned.

Beat reserve
~~~~~~~~~~~~

The reserve keeps a latency-critical context from waiting for the cap behind a streaming context. Without it a stream fills the cap, and each read of the other context first waits for the stream's beats to return and then shares the memory's read channel with every stream read in flight. The reserve removes the first wait.

While any ``FLOOR`` is nonzero the reserve is ``R = min(BEAT_CAP / 4, BEAT_CAP - 8)``, and each floored context c owns the part

``p[c] = floor(floor(R * floor(1024 / S)) * f[c] / 1024)``

where ``f[c]`` is its ``FLOOR`` and ``S`` is the sum of the floors (at most 64 by the register rules). The quotient ``1024 / S`` comes from a constant table, so no divide is made on signals, and the parts never add up to more than R. Contexts without a floor own nothing.

.. table:: Parts of the reserve at the reset cap (R = 32)

   ===================================== ===================
   Floors                                Parts in beats
   ===================================== ===================
   one context, floor 1 or 16            32
   one context, floor 3                  31
   16 and 1                              30 and 1
   16, 16                                16 and 16
   8, 24, 16, 12 (cap 32, R = 8)         1, 3, 2, 1
   ===================================== ===================

The parts, the reserve and the floored flags are formed by a walk that shares one multiplier among the contexts, because ``cfg_floor`` and ``cfg_beat_cap`` change only when a register is written. In a clock in which no walk runs and either input differs from the copy of the last walk, a walk starts and takes a new copy of both, with the floor sum and R. It forms the unit ``R * floor(1024 / S)`` in the next clock and then one part per clock, context 0 first. In the clock of the last part the parts, the reserve and the floored flags are all replaced at once, so they always belong to one setting and the parts never add up to more than the reserve in force.

.. table:: Reserve walk (``NUM_CTX`` = 8)

   ========= =========================================================================
   Clock     Action
   ========= =========================================================================
   0         a setting differs from the copy while no walk runs: copy, floor sum and R
   1         unit ``R * floor(1024 / S)``
   2 to 9    part of context 0 to 7, one per clock, the last written with the others
             in clock 9 together with the reserve and the floored flags
   10        new parts in force
   ========= =========================================================================

The old parts, reserve and floored flags stay in force until the walk ends, while ``BEAT_CAP`` itself takes effect in the cap check at once. A change that arrives while a walk runs is taken up by the next walk, which starts in the clock after the running one ends. A ``FLOOR`` or ``BEAT_CAP`` change is therefore in force 10 clocks after it reaches the port when no walk runs, and at most 19 clocks after (``2 x NUM_CTX + 3``) when one does. Until then reserve picks are judged against the old parts, and a grant in the round against the beats the old parts hold. Because the walk always completes, a stream of writes cannot keep the parts from following the settings. Reset clears the copy along with the parts, so a walk starts in the first clock after reset and the reset settings are in force 10 clocks later.

Each context also has a count of its own beats in flight. It rises by the read's beats at the grant and falls one clock after each beat, from the beat register, whose context is already looked up for the statistics. A context holds the larger of its count and its part. The sum of what all contexts hold is registered, so it lags the counts by one clock, and the read granted in the previous clock is added to it from a one-read record.

=================== ==============================================================================
Read                Issued in the clock when
=================== ==============================================================================
DWRR grant          the total count plus its beats fits the cap and, while the reserve is nonzero,
                    the held sum plus its beats fits the cap
reserve pick        the DWRR grant cannot issue, the context is floored, the total fits the cap,
                    its own count plus its beats fits its part, and its deficit after the charge
                    is at least minus its part
=================== ==============================================================================

A grant in the round can therefore use no context's unused part, whether the granted context has a floor or not, and a floored context that streams through the round cannot take the part of another floored context. An unfloored read is limited by ``BEAT_CAP`` less the floored beats in flight and the unused parts, so a part that its context fills with its own reads costs the others nothing.

A reserve pick is chosen round-robin among floored contexts, pops its queue, charges its bucket and is charged to the context's deficit in the DWRR arbiter. The deficit may go negative by at most the context's part. The debt is repaid by the quanta of later visits, and a context that is passed over while idle also has its quantum applied toward the debt, never beyond zero. An arrival at a context whose deficit plus one quantum cannot pay for its head read is a visit without a grant, and in that clock a reserve pick may issue. The beats a context receives through both paths are thus counted once against its weight, and the shares of the round stay exact whatever the floors.

A one-beat read is admitted to the part only when 9 beats fit, with the deficit limit lowered by 8 to match. A metadata read is followed under the same ID by its 8-beat tile read, which is the next head of the same queue because the MSHR file holds its context's reads until the tile read is presented. Nothing else can take that room first, so a compressed miss that is admitted to the reserve issues its tile read from the reserve as well. A one-beat coded tile read is admitted under the same rule, at the cost of 8 beats of headroom.

Because the parts and the round limit are kept from registered counts that never read low, a reserve pick never delays a waiting grant of another context. The reserve leaves room for one 8-beat read beside it, so a grant that waits for the cap is issued once no more than the parts are in flight, even while short reserve picks continue.

A ``FLOOR`` write to 0 takes the context's part away while its beats are still in flight. Those beats are then held by the context as unfloored beats, and for at most one memory latency a floored read can wait for them. Raising a floor works the other way and frees room.

Token buckets
~~~~~~~~~~~~~

Each context has a level of 16 integer and 8 fraction bits. Every clock it gains ``TB_RATE / 256`` beats, up to ``TB_DEPTH``, and a grant takes the read's beats. A read needs as many whole beats of credit as it has beats. A ``TB_RATE`` of 256 makes the bucket transparent and holds it full. Whether the rate is full is registered, which keeps the ``cfg_tb_rate`` input off the issue path, so a ``TB_RATE`` write reaches the bucket one clock later. A bucket is empty in the first clock after reset and full from the second.

The token check is registered a clock ahead. In each clock the bucket forms the check for both outcomes, the level after a charge against the head that a pop leaves and the level without one against the head that stays, and the charge selects one into the flag. Each outcome compares the level register with a threshold of the head's beats less the rate, in 1/256 beats, so no sum of the level precedes the compare. The flag always equals the check of the current level against the current head, which the bound checker asserts against its own model of every bucket.

Fairness and progress bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A visit gives a context ``8 x WEIGHT`` beats of credit, and what the context cannot spend on its next read is carried to its next visit. A context that stays backlogged and eligible is visited once per round, so over n rounds it receives ``8 x n x WEIGHT`` beats, give or take 7.

A single visit can spend up to 7 carried beats beyond its quantum. A backlogged context that holds credit in its bucket and owes no debt therefore has its next read issued after at most the sum over the other contexts of ``8 x WEIGHT + 7`` beats of other contexts, that is within 889 beats, plus the wait for the outstanding-beat cap to admit it. A floored context that owes d beats from reserve picks needs up to ``ceil(d / 8)`` further visits, each after at most the same beats of others. Reserve picks of other contexts are not counted in the round. They are issued only in clocks in which the granted read waits for the cap or its share, or cannot pay.

The bound follows from the structure of the grant clock, and the head register leaves it unchanged. The round is decided in one clock on the state of that clock, because the registered token check equals the check of the current level and the head is refilled in the clock of each pop. A backlogged context is never without a head, so the head register adds no clock and no beat of other contexts to its wait. It adds one clock only to a read that reaches an empty queue, which is then not yet backlogged.

Read data
---------

``m_axi_rready`` equals ``enable``. A beat accepted in clock t appears on ``m_beat_*`` in clock t + 1 with RID, RDATA and RLAST unchanged, and ``m_beat_error`` is high when RRESP is SLVERR or DECERR. Beats of different IDs may interleave and are passed on in arrival order. The context of each ID is recorded in the clock after its grant, before any beat of the read can arrive, and is reported with each beat on ``fill_stat_ctx``.

Reset cap
---------

The reset ``BEAT_CAP`` of 128 is the 32 tile reads a port needs in flight at 400 ns of memory latency. The smoke test measures what the reserve costs at that cap, with two saturated contexts issuing 8-beat reads and a fixed latency of 128 clocks.

=============================================== ===============
Floors                                          Beats per clock
=============================================== ===============
none                                            0.934
``FLOOR`` 16 on one of the saturated contexts   0.921
``FLOOR`` 16 on a third context that is idle    0.691
=============================================== ===============

These figures were taken with ``make mem-port-smoke`` on RTL older than the release, with no commit recorded. A part that its own context keeps full costs nothing. The part of an idle floored context is held back from the others, so 32 of the 128 beats stand unused, which is the price of the floored context's latency.

Queue depth
-----------

Each context holds up to 8 reads in its head register, its queue and the request stage together. Holding every read of 64 MSHR entries would take 128 reads per context, but only the head of a queue takes part in arbitration. Under load the port issues about one read every eight clocks, and the MSHR file can refill a queue one read per clock, so 8 reads keep a backlogged context's head present. A read that finds its queue full waits in its MSHR entry, and only its own context sees ``s_rd_ready`` low.

State
-----

============================= ========= ==============================================
Register group                Instances Contents
============================= ========= ==============================================
request stage                 1         one read of 44 bits, one-hot context flag
context occupancy             per ctx   4 bits, ``s_rd_ready`` flag
head register                 per ctx   valid flag, one read of 44 bits, 4-bit length in beats
context queue (``ctc_fifo``)  per ctx   7 reads of 44 bits (ID, address 39:5, length)
token bucket                  per ctx   24-bit level, primed flag, full-rate flag, token check
DWRR pointer and deficits     1         context index, 10-bit signed deficit per context
reserve pick pointer          1         context index
issue enable                  1         ``enable`` one clock late
outstanding-beat count        1         10 bits
context beat count            per ctx   10 bits
held sum                      1         13 bits, with the last grant's length
reserve walk                  1         state, context index, copy of ``cfg_floor`` and
                                        ``cfg_beat_cap``, floor sum, R, unit ``R * 1024 / S``, parts
                                        being formed (10 bits per context)
reserve settings              1         parts (10 bits per context), floored flag per context, reserve
read address register         1         ``ctc_skid``, two reads
ID context table              64        3 bits each, written from a one-clock record
beat register                 1         valid, ID, data, error, last, context
============================= ========= ==============================================

Control state, the ID context table included, is reset. The beat data is not.

Checks and results
------------------

The bound checker (``ctc_mem_port_chk``) asserts:

* the MSHR contract on ``s_rd`` (presented only when ready for its context, aligned, at most 8 beats, inside 4 KiB),
* a read taken on ``s_rd`` held in the stage in the next clock with its payload and only its context's flag, the stage written only into a queue with room, and a stage not written loaded into its head in the next clock, only when that head is free and its queue empty,
* a pop only from a valid head, a valid head kept unchanged until its pop, a head length equal to the length of the head read, no read in a queue behind an empty head, each occupancy equal to the queue count plus the stage flag plus the head flag and at most ``QUEUE_DEPTH``, and ``s_rd_ready[c]`` high exactly while the occupancy is below ``QUEUE_DEPTH``,
* each registered token check equal to the check of the checker's own bucket level against the head, while the head is valid,
* issue only when ``enable`` was high in the previous clock,
* ARVALID held with a stable payload until ARREADY, the fixed AR fields, and no burst across 4 KiB,
* at most two reads outstanding per ID, the second only as an 8-beat read behind a 1-beat read,
* a beat only for an ID with a read outstanding, and RLAST exactly on the last beat of the oldest read of its ID,
* every grant within the cap, and the bus count never above the port's own count,
* one read per clock, a reserve pick only for a floored context, the parts within the reserve, and, with the parts and the cap unchanged for four clocks, a reserve pick within its own part and a grant in the round within the cap less the unused parts, both against the checker's own per-context counts from grant to R handshake,
* the parts, the reserve and the floored flags equal to those that the checker forms from ``cfg_floor`` and ``cfg_beat_cap`` by the formula of the interface specification (floor sums up to 64), and the reserve at most the cap less 8, whenever no walk runs and none is due; these change only in the clock after a walk ends, a walk ends ``NUM_CTX + 1`` clocks after it starts, and settings unchanged for ``2 x NUM_CTX + 3`` clocks are in force,
* ``m_beat_*`` one clock after each R handshake with the same fields, and ``m_axi_rready`` equal to ``enable``.

The smoke test (``make mem-port-smoke``) drives an MSHR model and a C++ AXI slave that returns reads after random latency, interleaves beats of different IDs and answers some beats with SLVERR or DECERR.

=============================================== =================================================
Case                                            Result
=============================================== =================================================
random reads, cap 64, 5% error reads            every beat delivered in order, peak 64 beats
cap 8                                           never exceeded
weights 3:1, two saturated contexts             context 0 share 0.7497, 0.999 beats per clock
weights 1:1, two saturated contexts             context 0 share 0.5033, 0.998 beats per clock
one context, one-beat reads every clock         1.000 reads per clock
one context, ``TB_RATE`` 64, ``TB_DEPTH`` 16    0.2505 beats per clock, never above the bucket
light context beside a saturated one, cap 128   no floor: waits up to 114 clocks, other context 128 beats
light context with ``FLOOR`` 16, cap 128        waits at most 3 clocks, other context at most 96 beats
the same, other context with ``FLOOR`` 1        waits at most 3 clocks, other context at most 98 beats
weights 3:1, weight-1 context ``FLOOR`` 1,      context 0 share 0.7499, 0.556 beats per clock
cap 128
reset in mid-traffic                            outputs quiet, traffic resumes
``FLOOR`` and ``BEAT_CAP`` written under        every beat delivered, parts checked in every clock,
traffic                                         600 writes, 153 within 12 clocks of the one before
=============================================== =================================================

The saturated cases use a latency of 100 to 300 clocks and a cap of 256 beats, except the floored 3:1 case, which uses the reset cap and is therefore limited by the cap. In the light-context cases the light context presents a tile read in 2% of clocks over 40,000 clocks, and the wait runs from presenting a read to its AR handshake, taken over the reads that fit in 30 beats together with the context's earlier reads still in flight or queued, two beats short of the light context's part because the port releases beats late. The 1:1 share is measured against contexts with 40 and 24 IDs, and the context with fewer IDs is not always backlogged at the port.

In the settings case a context streams raw reads beside three light contexts, two of them floored at the start, for 30,000 clocks, at a latency of 100 to 300 clocks with 2% error reads. Every 20 to 120 clocks, and in a quarter of the cases within 12 clocks of the write before, ``FLOOR`` of one light context is set to 0 to 16 or ``BEAT_CAP`` to 16, 48, 64, 96 or 128, so that writes land while a walk runs. The bound checker judges the parts in force in every clock, and its cover points ``setting_during_walk`` (a setting changed while a walk runs) and ``pick_during_walk`` (a reserve pick under the old parts while a walk runs) are both reached. A read granted under a higher cap may reach AR after the cap is lowered, so the testbench judges the beats outstanding at each AR handshake against the higher cap for 4 clocks after a lowering.

The figures of the smoke test were taken on RTL older than the release, with no commit recorded. The target passed in the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (verification manual, Coverage), whose figures were not copied here.
