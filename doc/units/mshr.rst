MSHR file
=========

``ctc_mshr`` holds the 64 tile misses of one L2 slice. Every miss from the tag pipeline is accepted in the clock it is offered and then merged into an entry with the same slot, version and tile address, given a new entry, or parked until its context may allocate. Each entry fetches its tile under its own index as AXI ID, keeps the beats in its 256 bytes of fill storage, passes every sector it serves through the fill decompressor, answers its targets one sector per clock on ``m_fill`` and installs both lines through the tag pipeline. A compressed entry learns its metadata code from the metadata cache, from a metadata read of its own, or from the read of another entry that needs the same metadata line. ``init_done`` rises one clock after reset, because reset alone clears every entry.

The unit is split along its stages. ``ctc_mshr`` holds the entry state, the install and target counts and the line readiness, and it instantiates these submodules:

=================== =====================================================================
Module              Contents
=================== =====================================================================
ctc_mshr_cam        Broadcast register and compare stage
ctc_mshr_decide     Decision stage, free entry choice and release pick, with the quota and
                    floor permission (``ctc_mshr_quota``) and the retry store
                    (``ctc_mshr_retry``)
ctc_mshr_fetch      Metadata lookup and resolve stage, the metadata lines in flight
                    (``ctc_mshr_meta``), the per-context read queues (``ctc_mshr_reads``)
                    and the read address and length
ctc_mshr_window     Sector positions of coded tiles, fill storage
                    (``ctc_mshr_fill_store``) and decompressor input
ctc_mshr_service    Line slots, fills and installs, with the target pool
                    (``ctc_mshr_targets``)
=================== =====================================================================

``bcast_desc`` is not used, because a broadcast marks entries by slot alone.

Ports
-----

The ports are those of the architecture manual, with these added toward the metadata cache (``ctc_meta_cache``):

====================== === ====== ================================================================
Signal                 Dir Width  Meaning
====================== === ====== ================================================================
m_look_valid           out 1      Lookup of the compressed miss on ``s_miss`` in the same clock
m_look_line            out 35     Metadata line address, ``CTC_REQ_META_ADDR[39:5]``
m_look_slot            out 10
m_look_version         out 8
m_look_nibble          out 6      ``{CTC_REQ_META_ADDR[4:0], CTC_REQ_META_NIBBLE}``
s_look_valid           in  1      Three clocks later: the lookup was performed
s_look_hit             in  1      The line was present
s_look_code            in  4      The tile's code
m_meta_inst_valid      out 1      Install of a metadata line read from memory
m_meta_inst_ready      in  1      Must be high whenever ``m_meta_inst_valid`` is
m_meta_inst_line       out 35
m_meta_inst_slot       out 10
m_meta_inst_version    out 8
m_meta_inst_ctx        out 3
m_meta_inst_data       out 256
m_meta_inst_tag        out 3      Place of the line in flight, returned with the answer
s_meta_inst_done_valid in  1      The install was written, skipped or refused
s_meta_inst_done_tag   in  3
====================== === ====== ================================================================

Toward the translation unit (``ctc_l2_xlate``), which sits between ``m_rd`` and the memory port and between the memory port and ``s_beat``, the unit has these ports:

====================== === ====== ================================================================
Signal                 Dir Width  Meaning
====================== === ====== ================================================================
m_rd_meta              out 1      With ``m_rd_valid``: the read is a metadata read
s_fault_valid          in  1      The tile read of entry ``s_fault_id`` ends with an error
s_fault_id             in  6      An entry whose tile read has been issued and not ended
id_hold                in  64     Bit i: entry i must not be released
====================== === ====== ================================================================

With ``s_fault_valid`` and ``id_hold`` low the unit behaves exactly as without them.

Parameters
----------

============= ============================ ================================================
Parameter     Default                      Meaning
============= ============================ ================================================
ENTRIES       64 (``CTC_MSHR_ENTRIES``)    Entries, which are also the AXI IDs
ENTRY_W       6 (``CTC_MSHR_IDX_W``)       log2 of ``ENTRIES``
TARGETS       256 (``CTC_TARGET_POOL``)    Target nodes shared by all lists
TARGET_W      8                            log2 of ``TARGETS``
NUM_CTX       8 (``CTC_NUM_CTX``)          Contexts, at most 8 because the request
                                           carries 3 bits
QUOTA_W       7 (``CTC_QUOTA_W``)          Quota and floor width, wide enough to hold
                                           ``ENTRIES``
RETRY_DEPTH   16                           Retry store places per context (a power of two)
RETRY_PTR_W   4                            log2 of ``RETRY_DEPTH``
RETRY_WINDOW  8                            Clocks over which sent retries are counted for
                                           pacing
TAG_STAGES    6                            Register stages of the tag pipeline a request
                                           can occupy
XBAR_STAGES   2                            Crossbar registers after its context arbiter
LINE_W        35                           Metadata line address width
NIBBLE_W      6                            Code position within a metadata line
CODE_W        4                            Metadata code width
META_SLOTS    8                            Metadata lines in flight that other entries can
                                           wait on
META_SLOT_W   3                            log2 of ``META_SLOTS``
============= ============================ ================================================

The shipped build uses the defaults. The first six parameters exist so that the formal jobs can run the unit at a reduced size, and ``ctc_l2_slice`` leaves them at their defaults. ``TARGETS`` must be a power of two and must not be below the sector misses that the L1s can hold (see Targets).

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
         entry is free, or it is written to its context's retry store. A compressed miss is
         compared with the metadata lines in flight.
Resolve  The metadata lookup of an allocated compressed entry returns. The entry takes its code,
         waits on a metadata line in flight, or reads the line itself. Every read the entry
         needs is put into its context's read queue here, for raw entries too.
======== =========================================================================================

A compressed miss is looked up in the metadata cache in the clock it arrives on ``s_miss``, so the answer meets the entry in the Resolve stage. Outdated misses are not looked up. A merged miss does not use the answer.

An entry is visible to the CAM while it is valid, not outdated, not failed and has an install still to do or in flight. An allocation made in the decision stage is not yet in the entry keys that the compare stage reads in the same clock, so the compare stage also compares its miss with the decision stage's key and sets the match bit of the entry being allocated. Two misses on one key in consecutive clocks therefore share an entry. The next free entry is chosen a clock ahead, as the lowest free index excluding the one being allocated.

A commit broadcast is registered and applied in the following clock. Every entry of that slot becomes outdated, whether or not the version changed. Misses in the compare stage, in the decision stage and on ``s_miss`` in that clock are treated as outdated too, because their version was checked against the shadow before the commit. An outdated miss neither merges nor is merged into. It allocates an entry that is outdated from the start, which fetches and serves its own targets and installs nothing.

Entry state
-----------

=============== ===== ================================================================
Field           Bits  Meaning
=============== ===== ================================================================
valid           1     Entry in use
outdated        1     No merges and no installs
failed          1     Read error, translation fault, metadata read error or reserved code;
                      targets get errors
comp            1     Compressed descriptor
read_queued     1     Waiting in its context's read queue for its tile read
read_busy       1     Tile read issued, last beat not yet received
read_count      2     Reads issued under the ID whose last beat has not arrived
read_done       1     Last beat of the tile read received
beats           4     Tile beats received, which select the fill storage bank and row
first_beats     12    First beat of each coded sector, from the header in beat 0
line0_last      3     Last beat holding bits of line 0 of a coded tile
clear           32    Clear value of the request, for constant tiles
pending         9     Targets added and not yet taken on ``m_fill``
inst_need       2     Line still to be installed
inst_busy       2     Installs handed to the service path and not yet answered
slot, version   18    Key, with the tile address
tile            32
ctx             3
=============== ===== ================================================================

The metadata fields (code, whether it is known, whether the entry reads or waits on a metadata line, the line address and the code position) are kept in ``ctc_mshr_meta``.

Two fields are written only at allocation and read at one place, so they are kept in 1R1W tables (``ctc_ram_1r1w`` with ``FLOP_LIMIT`` 0, one ``fakeregfile_64x64`` each under ASAP7) instead of flops. Each table is read a clock before its value is used, as the table below gives, and neither read adds a clock to a miss.

=============== ======= ====================================== ==========================================
Table           Size    Read issued                            Value used
=============== ======= ====================================== ==========================================
clear           64 x 32 With the sector request of the service At the window's request register (Service)
metadata line   64 x 35 When the entry becomes the head of its At the entry's metadata read (Memory reads)
                        context's read queue
=============== ======= ====================================== ==========================================

A table read returns the old value when the same entry is written in the same clock. Neither table is read in the allocation clock of the entry it names, and the bound checker asserts this for both.

An entry is released when it has no pending targets, no read queued, no read under its ID without its last beat, no wait on a metadata line, no install in flight, no install still needed unless it is outdated or failed, and its bit of ``id_hold`` low. One entry is released per clock. The translation unit holds the bit while a page table read under the entry's ID is queued or outstanding, so the ID is not handed to a new entry whose fill storage the walk beat could reach.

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

A target is the L1 number and miss ID of a request, held in a pool of 256 nodes of 16 bits (successor and target, 4,096 bits of flops). Each entry has four lists, one per sector, with a head and a non-empty bit. A target is prepended in the decision stage, and a list ends at the node that points to itself. The pool equals the 256 sector misses that the eight L1s can hold, so it never runs out. The bound checker asserts this.

Free nodes are marked in a 256-bit free vector. One free node is kept outside the vector in a pick register, so a node is ready for an add in every clock. When an add takes the pick, or the pick is empty, the register is loaded in the same clock with the lowest free node of the registered vector and that node's bit is cleared. The search is a binary tree of 8 levels, each a 2-to-1 multiplexer and an OR, so it fits in one clock with the decode that clears the bit. A walked node's bit is set at the end of its clock and can be picked in the next clock. When the vector is empty, a node walked in that clock goes straight to the pick register. An add can therefore be made in every clock, a walked node can be handed out again from the next clock, and ``node_available`` is the valid bit of the pick register. After reset node 0 is in the pick register and the other nodes are free.

The pool (256 x 16) and the list heads (256 x 8) are kept in flops, not behind ``ctc_ram_1r1w``. A slot walks a node and follows its successor in the same clock, so its targets leave on consecutive clocks, and a failed line can be walked in the clock after its pick. A registered read would add a clock to every walk. The heads are read at three addresses in one clock (the merge head and the two lists of the detached line), in the clock that chooses them, and the wrapper has one registered read port. Both arrays are also within the 4,096 bits that the wrapper keeps in flops on ASAP7.

Memory reads
------------

An entry joins its context's read queue, a list linked through the entries, in the Resolve stage. A read is presented on ``m_rd`` only for a context whose ``m_rd_ready`` bit is high, chosen round-robin, so every read presented is taken. The pick uses ``enable`` registered once in ``ctc_mshr_reads``, which keeps the wiring of the enable input off the pick. Reads can therefore start one clock after ``enable`` rises, which costs nothing because no entry is allocated before then.

============================================= ===================================================
Entry                                         Reads under its ID
============================================= ===================================================
raw descriptor, or code 8 from the cache      one 8-beat read at ``{tile, 8'h00}``
code ``n`` from 1 to 7 from the cache         one ``n``-beat read at ``{tile, 8'h00}``
code 0, or 9 to 15, from the cache            none
metadata miss, line not in flight             a 1-beat read at ``{line, 5'h00}``, then an 8-beat
                                              tile read
metadata miss, line in flight                 one 8-beat tile read
============================================= ===================================================

An entry that reads its metadata line stays at the head of its queue after the metadata read, so its tile read follows it into the memory port, and the port keeps the order of one context. ``m_rd_meta`` is high for the metadata read. An entry enters a read queue once in its life, in the Resolve stage of its allocation, and leaves it with its tile read. In between it issues at most its one metadata read, so every entry issues at most one metadata read and then at most one tile read, both under its ID and in that order. The translation unit relies on this to tell its own beats from those of the entry. The two reads return in order because they share the ID, so the first beat under the ID while the metadata read is open is the metadata beat.

The line address of a metadata read comes from the metadata line table. ``ctc_mshr_reads`` reports each entry that becomes the head of a queue. A pop that leaves an entry behind the head reads that entry's line from the table, and the new head can be granted in the next clock, when the read returns. In that clock the line is taken from the read data, and after it from a head register of the context, which is loaded from the read data. A push into an empty queue loads the head register from the Resolve stage, one clock after the table write of the Decision stage. Since a queue is only entered in the Resolve stage, a pop never reads the table in the allocation clock of the entry it names. A metadata read therefore leaves in the same clock as it would from flops. ``mshr-smoke`` (case ``queued_metadata_reads``) holds the read port of one context while twelve compressed misses on separate metadata lines queue behind each other, then releases it, so every metadata read after the first leaves in the clock after its entry became head.

Metadata lines in flight
------------------------

``ctc_mshr_meta`` keeps up to eight metadata lines that are being read, each with its key ``{line, slot, version}``, its context and, once the beat has arrived, its 256 bits. In the Decision stage a compressed miss is compared with the lines in flight, and with the line being registered in the Resolve stage in the same clock. In the Resolve stage the allocated entry:

1. takes the code when the cache hit,
2. else waits on the matching line and issues its 8-beat tile read at once,
3. else reads the line itself and registers it in a free place, or reads it without registering when all eight places are used or the entry is outdated.

The metadata beat of an entry is registered, and in the next clock the entry takes its own code from it. A registered line is kept with its data and offered to the metadata cache as an install, unless the entry is outdated or a broadcast of its slot has arrived. Waiting entries take their codes one per clock, the lowest entry first, from the data held in the place. A place is released once its data has arrived, its install has been answered, no entry waits on it, and no miss in the Decision or Resolve stage has matched it. A miss that looked up the cache before the install was written therefore still finds the line.

Waiting entries issue their tile reads as 8-beat reads before they know the code, so a waiting entry's fill does not wait for a second round trip. Their codes normally arrive long before their own beats.

Fill storage
------------

Beats are written by RID into four banks of 128 rows by 256 bits (``ctc_ram_1r1w``, four ``fakeregfile_128x64`` each under ASAP7). Beat ``k`` of an entry goes to bank ``k mod 4``, row ``{entry, k[2]}``, so any three consecutive beats lie in three banks and are read in one clock, while a beat write proceeds in the same clock. Beats of different IDs may interleave in any order. The 48-bit header of every entry is written from its first tile beat into a 64 by 48 array (``ctc_ram_1r1w``, one ``fakeregfile_64x64`` under ASAP7, whose upper 16 bits are unused), and the four first beats of its coded sectors and the last beat of its line 0 are computed from the header with ``ctc_decomp_locate`` in the same clock.

================= ================================================================================
Kind              Line ready for service
================= ================================================================================
raw               line 0 after four beats, line 1 after the last beat
coded (1 to 7)    line 0 once the beat after ``line0_last`` is in, line 1 after the last beat
constant          as soon as the code is known
failed            as soon as the line has targets
================= ================================================================================

Service
-------

A line is ready when both of its sectors have arrived and a list of the line is not empty, or when the whole tile has arrived without error and the line still needs its install. Lines of failed entries are ready as soon as they have targets. A registered 128-bit ready vector feeds a round-robin pick of one line per clock. The pick detaches the line's two lists (a target prepended in the same clock goes with them) and takes the line's install.

Four line slots of 1,024 bits each hold the picked lines. They are taken in ring order, and a line is picked only when the next slot of the ring is free. Four slots are needed because a slot is held for about nine clocks from its pick to its last target (two clocks to the decompressor, up to three in it, and the walk), and a line must be picked every four clocks at one beat per clock. A slot requests each sector it needs once (a sector with targets, or both sectors for an install), one request per clock. ``ctc_mshr_window`` registers the request, so the line pick never reaches the storage address in the clock it is made. The clear value table is read with the request, so the entry's clear value is out when the window looks up the registered request. The window then chooses the kind (failed, raw, constant or coded) and the first beat of the sector from the entry, reads the three-beat window and the header, and hands them to ``ctc_decomp`` in the next clock. The decoded sector returns to its slot, tagged with the slot's list, at most three clocks later. The slots walk their lists one target per clock onto ``m_fill``, oldest slot first, and the oldest slot with an install keeps ``m_inst`` until the install is taken. The same decoded sectors give the install data, which is offered on ``m_inst`` once both sectors are in, so both lines of a tile are filled from one decode. A slot is freed when its lists are walked, its install is taken and its last target has left ``m_fill``. The oldest slot is searched from the current oldest among the slots that stay busy, without the slot being allocated in the same clock, because an allocated slot is always the youngest in ring order. This keeps the line pick off the search (``ctc_mshr_chk.busy_in_ring``). The install choice is registered. It is formed a clock ahead from the next state of the slots, searched from the current oldest slot among the slots that stay busy and keep their install, and the slot allocated in that clock is taken only when none of them has an install, because it is the youngest. The register holds the slot, its entry and line, and the valid and drop flags, so ``m_inst`` leaves the unit from flops and the tag pipeline's read address does not pass through the search. The registered choice always equals a search of the current slot state, so the install order and the clock in which an install is offered are the same as with a choice formed in the clock of use. Targets that merge after the data has arrived form new lists, and the line is picked again and read again. An entry's targets are answered in any order, each exactly once, and the eight targets of one line leave on consecutive clocks while ``m_fill`` is taken.

Errors
------

A tile beat with ``s_beat_error`` fails its entry and pulses ``err_read``, also when the entry had already failed on its metadata read or its code. Every target not yet taken from a list is answered with ``CTC_FILL_ERROR`` set. Installs wait for the whole tile, so a failed tile installs nothing, even when an error arrives after its first line has served targets. A failed entry leaves the CAM at once, so later misses on the tile allocate a new entry and fetch again. The entry is released only after the last beat of its burst.

A translation fault (``s_fault_valid``) ends the entry's tile read as its last beat would: the read count of the ID falls by one and the tile read is no longer open. The entry fails as for a read error, so its targets not yet served are answered with errors and nothing is installed, but ``err_read`` does not pulse, because the control block reports the fault itself. A metadata read issued before the tile read is still delivered and its line installed, because other entries may wait on it. A fault and the metadata beat of the same ID may arrive in one clock, and then the count falls by two. ``mshr-smoke`` (case ``translation_fault_and_hold``) faults the tile read of an entry while every bit of ``id_hold`` is set, and checks that both targets are answered with errors, that nothing is installed and ``err_read`` stays low, and that the next miss of the context, held at a quota of one, reads only after the hold drops.

An error on the metadata beat fails the entry that read it and every entry waiting on that line, pulses ``err_meta_read``, and installs nothing. The place stays dead, so later misses on the line read it again. A reserved code (9 to 15) fails the entry when the code is learned and pulses ``err_decode``. A payload that does not fit its code is found by the decompressor, which returns the sector with ``m_error``. Its targets are answered with errors, the line's install is dropped, and ``err_decode`` pulses. Every sector of such a tile fails the same way. In every case the entry and its ID are released only after the last beat of every read under the ID.

An install handed to a line slot before a commit of its slot lands is still offered. The tag pipeline refuses it when the version changed, and a commit that keeps the version does not change the line's contents.

Fill cost
---------

``mshr-smoke`` (case ``fill_cost_within_four_clocks``) measures the clocks from a miss to its first fill, one miss alone in the unit, against memory with a fixed latency of 100 clocks and a beat every clock. A raw miss takes 126 to 131 clocks, depending on its sector. The table gives the largest difference of a compressed miss over the raw miss of the same sector.

============================== ========================= =========================
Code                           Metadata resident         Metadata missing
============================== ========================= =========================
8                              0                         +2
7                              0
4                              0                         +2
1                              -2                        +2
0                              -104
============================== ========================= =========================

With the metadata missing, the tile read leaves one clock behind the metadata read under the same ID, and its code is known two clocks after the metadata beat. Both cases meet the requirement of at most four clocks. The tag pipeline in front of the unit adds the same clocks to every miss.

The same test (case ``mixed_stream_keeps_up``) streams 256 tiles of raw, coded and constant kinds through the unit, one sector asked per tile, with reads returned oldest first. It moves 1,440 beats in 1,465 clocks after the first latency, 0.983 beats per clock, so the decompressor path does not hold back the fill storage.

The figures of this section were taken on RTL older than the release, with no commit recorded. ``mshr-smoke`` at ``51d060c``, with the registered install choice, gives the same table, the same raw miss times and the same 1,440 beats in 1,465 clocks. ``mshr-smoke`` passed in the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (verification manual, Coverage), whose figures were not copied here. The fill cost target itself is measured at the top level by ``top-fill-cost`` (verification manual, Targets).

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
free_after_last_beat         An entry is released only after the last beat of every read under its ID
free_after_metadata          An entry is released only when it waits on no metadata line
free_without_hold            An entry is released only with its ``id_hold`` bit low
fault_for_open_tile          A translation fault names a valid entry whose tile read is open
fault_fill_error             A target still waiting on its entry in the clock after a fault of
                             the entry's tile read is answered with an error
fault_before_install         A tile read faults only when its entry has offered no install since
                             allocation
fault_installs_nothing       No install is offered for an entry whose tile read has faulted
meta_flag_exact              ``m_rd_meta`` is high exactly for the read of an entry whose
                             metadata read is queued
beat_for_open_read           Every beat belongs to a read under its ID that has not ended
meta_beat_single             A metadata beat is the last beat of its read
tile_after_meta              A tile read behind a metadata read is the second read under the ID
free_after_targets           An entry is released with no target or install pending
quota_kept                   An allocation finds its context below its quota
floor_kept                   An allocation keeps every other context's reserve reachable
id_not_reissued              A read is issued only for a queued entry with no read in flight
read_after_enable            A read is presented only when ``enable`` was high in the previous clock
retry_no_overflow            A park never finds its context's store full
clear_read_live              A sector request names a valid entry that is not being allocated
clear_read_value             The clear value at the window equals the one written at allocation
inst_in_busy                 Only a busy line slot holds an install
inst_choice_oldest           The registered install choice names the oldest busy slot with an install
inst_choice_live             An install offered or dropped names a busy slot that still holds it
inst_choice_valid            ``m_inst_valid`` and the drop equal the sector state of the chosen slot
inst_choice_entry            The registered entry and line are those of the chosen slot
fill, inst and retry         Valid held and payload stable until taken
============================ ==============================================================

The ring order (``busy_in_ring``, ``oldest_busy``) and the five install properties above are also proved by induction in the ``ctc_mshr-pool`` job, together with the target pool. The checker also holds the concurrent form of every property of the MSHR formal jobs that has one, paired with the proof assertions in the formal verification manual (Concurrent forms), and ``retry_within_parks`` and ``reparks_within_events`` for the retry term of the crossbar bound, with ``retry_loop_latency`` for the return time of a retry that misses. Its cover properties are ``sibling_in_flight``, ``error_several_targets``, ``file_full``, ``quota_reached``, ``floor_reached`` and ``retry_parked_again``, and ``fault_with_metadata_open`` and ``free_held_by_walk`` for the translation inputs, which only top-level runs with translation on can reach. The formal jobs drive ``s_fault_*`` and ``id_hold`` freely within the contract of the translation unit (formal verification manual, Translation inputs).

``ctc_mshr_meta_chk`` asserts that every waiting entry and every reading owner points at a live place, that a place whose line has not arrived has an owner whose read is queued, open or in the answer register (``place_has_reader``), that a miss joins only a live place, that metadata installs are always taken and each answer matches an install in flight, that a waiting entry takes its code only from a place whose data has arrived, that every metadata read address carries the line written at the entry's allocation (``issue_line_value``), and that a head load never reads an entry in the clock it is written (``line_read_after_write``). ``ctc_mshr_window_chk`` asserts that the decompressor takes every sector it is offered, that no decoded sector appears without a request, and that at most six sectors are between the service and the decoded output.

