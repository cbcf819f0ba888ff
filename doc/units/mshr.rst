MSHR file
=========

``ctc_mshr`` holds the 64 tile misses of one L2 slice. Every miss from the tag pipeline is accepted in the clock it is offered and then merged into an entry with the same slot, version and tile address, given a new entry, or parked until its context may allocate. Each entry fetches its tile as one 8-beat burst under its own index as AXI ID, keeps the beats in its 256 bytes of fill storage, answers its targets one sector per clock on ``m_fill`` and installs both lines through the tag pipeline. ``init_done`` rises one clock after reset, because reset alone clears every entry.

The unit is split into the compare stage (``ctc_mshr_cam``), the quota and floor permission (``ctc_mshr_quota``), the retry store (``ctc_mshr_retry``), the target pool (``ctc_mshr_targets``), the per-context read queues (``ctc_mshr_reads``), the fill storage (``ctc_mshr_fill_store``) and the line service (``ctc_mshr_service``). The entry state and the decision stage are in ``ctc_mshr``. The ports are those of the architecture manual. ``bcast_desc`` is not used, because a broadcast marks entries by slot alone, and ``err_meta_read`` stays low until metadata reads exist.

Parameters
----------

============= ======= ==============================================================
Parameter     Default Meaning
============= ======= ==============================================================
RETRY_DEPTH   16      Retry store places per context (a power of two)
RETRY_PTR_W   4       log2 of ``RETRY_DEPTH``
RETRY_WINDOW  8       Clocks over which sent retries are counted for pacing
TAG_STAGES    6       Register stages of the tag pipeline a request can occupy
XBAR_STAGES   2       Crossbar registers after its context arbiter
============= ======= ==============================================================

Elaboration fails when ``RETRY_DEPTH`` is below the bound given under Retry store.

Miss pipeline
-------------

======== =========================================================================================
Stage    Work
======== =========================================================================================
Compare  The miss is registered and its key ``{slot, version, tile}`` is compared with all 64
         entries that the CAM can see. The result is registered as a 64-bit match vector.
Decision The match vector is ANDed with the entries still visible. A miss that is not outdated
         and matches merges. Otherwise it allocates if its context's permission is set and an
         entry is free, or it is written to its context's retry store.
======== =========================================================================================

An entry is visible to the CAM while it is valid, not outdated, not failed and has an install still to do or in flight. An allocation made in the decision stage is not yet in the entry keys that the compare stage reads in the same clock, so the compare stage also compares its miss with the decision stage's key and sets the match bit of the entry being allocated. Two misses on one key in consecutive clocks therefore share an entry. The next free entry is chosen a clock ahead, as the lowest free index excluding the one being allocated.

A commit broadcast is registered and applied in the following clock. Every entry of that slot becomes outdated, whether or not the version changed. Misses in the compare stage, in the decision stage and on ``s_miss`` in that clock are treated as outdated too, because their version was checked against the shadow before the commit. An outdated miss neither merges nor is merged into. It allocates an entry that is outdated from the start, which fetches and serves its own targets and installs nothing.

Entry state
-----------

=============== ===== ================================================================
Field           Bits  Meaning
=============== ===== ================================================================
valid           1     Entry in use
outdated        1     No merges and no installs
failed          1     Read error or compressed request; targets get errors
read_queued     1     Waiting in its context's read queue
read_busy       1     Burst issued, last beat not yet received
read_done       1     Last beat received
beats           4     Beats received, which select the fill storage row and bank
pending         9     Targets added and not yet taken on ``m_fill``
inst_need       2     Line still to be installed
inst_busy       2     Installs handed to the service path and not yet answered
slot, version   18    Key, with the tile address
tile            32
ctx             3
=============== ===== ================================================================

An entry is released when it has no pending targets, no read queued or in flight, no install in flight, and no install still needed unless it is outdated or failed. One entry is released per clock.

Quotas and floors
-----------------

Each context's permission is a register computed from the occupancy of the previous clock, with ``r = max(floor, 1)``, following the allocation rule of the interface specification. The allocation made in the same clock is folded in (the allocating context's count rises by one, the free count falls by one and the other contexts' shortfall sum is adjusted), so a context allocating on consecutive clocks never passes its quota or a floor. Releases are left out for one clock, which can only deny an allocation one clock longer. Quotas and floors are registered once from ``cfg_quota`` and ``cfg_floor``.

Retry store
-----------

Each context has a FIFO of ``RETRY_DEPTH`` requests in one 1R1W array of ``8 * RETRY_DEPTH`` by 138 bits. ``ctx_blocked[c]`` is a register that is high while context c has a parked request. A parked request of an outdated miss is stored with ``CTC_REQ_OUTDATED`` set, so it stays outdated when it returns.

While a context is blocked the crossbar sends none of its requests, so the number of its requests between the crossbar's arbiter and the decision stage never grows. Every request parked during the block was in one of these places when the block was raised: the crossbar registers after the arbiter (``XBAR_STAGES``, 2), one clock for the block to reach the arbiter, the tag pipeline (``TAG_STAGES``, 6 against the 4 stages the tag pipeline now has), the compare and decision stages (2), and the retry path (the array read and a 2-entry output queue, 3). The bound is therefore 2 + 1 + 6 + 2 + 3 = 14 requests, within the 16 places. The bound checker asserts that a park never finds the store full.

Retries leave one per clock through ``m_retry``, chosen round-robin among contexts whose permission is set. A context's retries are paced by its headroom (the entries it could take now, ``min(q - n, F - S)``, where ``S`` is the other contexts' shortfall). A retry is sent while fewer retries of that context went out in the last ``RETRY_WINDOW`` clocks than its headroom, and at least one per window while the permission holds. A retry that misses again and finds no entry is parked again.

Targets
-------

A target is the L1 number and miss ID of a request, held in a pool of 256 nodes of 16 bits (successor and target, 4,096 bits of flops). Each entry has four lists, one per sector, with a head and a non-empty bit. A target is prepended in the decision stage, and a list ends at the node that points to itself. Nodes come from a counter until all 256 have been used once, and after that from a 256-entry recycle queue. The pool equals the 256 sector misses that the eight L1s can hold, so it never runs out. The bound checker asserts this.

Memory reads
------------

An allocated entry of a raw tile joins its context's read queue, a list linked through the entries. A read is presented on ``m_rd`` only for a context whose ``m_rd_ready`` bit is high, chosen round-robin, so every read presented is taken. The read is one 8-beat burst at ``{tile, 8'h00}``. An entry whose request has ``CTC_REQ_COMP`` set is failed at allocation, pulses ``err_decode``, fetches nothing and answers its targets with errors.

Fill storage
------------

Beats are written by RID into two banks of 256 rows by 256 bits (``ctc_ram_1r1w``, eight ``fakeregfile_128x64`` each under ASAP7). Even beats go to one bank and odd beats to the other, in row ``{entry, beats[2:1]}``, so a sector is one row of both banks and a beat write and a sector read proceed in the same clock. Beats of different IDs may interleave in any order.

Service
-------

A line is ready when both of its sectors have arrived and a list of the line is not empty, or when the whole tile has arrived without error and the line still needs its install. Lines of failed entries are ready as soon as they have targets. A registered 128-bit ready vector feeds a round-robin pick of one line per clock. The pick detaches the line's two lists (a target prepended in the same clock goes with them) and takes the line's install.

Two line slots of 1,024 bits each hold the picked lines. A slot reads each sector it needs once (a sector with targets, or both sectors for an install), one read per clock, and walks its lists one target per clock onto ``m_fill``, older slot first. The same reads give the install data, which is offered on ``m_inst`` once both sectors are in. A slot is freed when its lists are walked, its install is taken and its last target has left ``m_fill``. Targets that merge after the data has arrived form new lists, and the line is picked again and read again. An entry's targets are answered in any order, each exactly once, and the eight targets of one line leave on consecutive clocks while ``m_fill`` is taken.

Errors
------

A beat with ``s_beat_error`` fails its entry and pulses ``err_read`` once per read. Every target not yet taken from a list is answered with ``CTC_FILL_ERROR`` set. Installs wait for the whole tile, so a failed tile installs nothing, even when an error arrives after its first line has served targets. A failed entry leaves the CAM at once, so later misses on the tile allocate a new entry and fetch again. The entry is released only after the last beat of its burst.

An install handed to a line slot before a commit of its slot lands is still offered. The tag pipeline refuses it when the version changed, and a commit that keeps the version does not change the line's contents.

Bound checker
-------------

``dv/checkers/ctc_mshr_chk.sv`` is bound into every simulation of the unit.

============================ ==============================================================
Property                     Checks
============================ ==============================================================
unique_key                   No two entries visible to the CAM share a key
single_match                 The decision stage sees at most one matching entry
targets_conserved            Targets added equal targets served plus targets pending
pool_bound                   At most 256 targets pending, and a node exists for every add
free_after_reads             An entry is released only with no read queued or in flight
free_after_targets           An entry is released with no target or install pending
quota_kept                   An allocation finds its context below its quota
floor_kept                   An allocation keeps every other context's reserve reachable
id_not_reissued              A read is issued only for a queued entry with no read in flight
retry_no_overflow            A park never finds its context's store full
fill, inst and retry         Valid held and payload stable until taken
============================ ==============================================================

Known limits
------------

The metadata cache and decompressor are not built yet, so every compressed request fails with a decode error.
