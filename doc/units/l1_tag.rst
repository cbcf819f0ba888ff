L1 tag and miss unit
====================

``ctc_l1_tag`` accepts the quads of one texture port, attaches the descriptor of the quad's slot, computes the sector address of every lane, looks the lines up in four tag banks and sends one miss request per missing sector. Every quad then enters the reorder queue of ``ctc_l1_data`` with the line and sector half of each lane. The unit holds the tags, the sector state and a reference count of every line, the 16-entry descriptor cache and the 32-entry miss table. Its ports are those of the architecture manual's L1 section and its sweep ports, with the L1 number strapped on ``l1_id``.

The unit is split into ``ctc_l1_accept`` (input stage with the descriptors held for waiting quads), ``ctc_l1_desc_cache`` (descriptor cache and refill), ``ctc_l1_addr_gen`` (multiply, base add, set hash and lane comparison), ``ctc_l1_tag_split`` (division of a quad into bank passes), ``ctc_l1_tag_commit`` (compare and commit stages, request queue, push buffer, statistics), four ``ctc_l1_tag_bank`` instances (tag and line state of one bank) and ``ctc_l1_miss_table``.

Pipeline
--------

An all-hit quad accepted in clock ``a`` is pushed into the reorder queue in clock ``a + 9``. ``make l1-tag-smoke`` holds this delay: its case ``all_hit_throughput`` fails when any of its 2,000 all-hit quads is pushed in another clock. It passed on the RTL of ``fdcb49e``. The front stages (D, P, B) move together and stop only when the buffer E is full. E has a registered room flag, so no stall travels from the tag stage to the port in one clock.

The split stage R sees a registered ready as well. A pass that R hands over while C is held goes into a one-entry spare in front of C, and R stops from the next clock until the spare has moved into C. C takes the spare before any new pass, so passes keep their order and a held M costs no clock once it moves again. The completion of M therefore reaches only the load enables of C and of the spare.

======= ====================== ===================================================================
Stage   Register               Work
======= ====================== ===================================================================
A       ``u_accept``           Two-entry input stage, each entry with a held descriptor.
                               ``s_tex_req_ready`` is its registered ready ANDed with ``enable``.
D       ``d_*``                Descriptor cache compare on the slot, descriptor captured.
P       ``p_*``                Per lane ``ty * pitch`` (13 x 16 bits), tile column, line, sector
                               half, descriptor error check.
B       ``b_*``                Per lane tile address and metadata address (two three-input adds).
E       ``out_*``, ``spare_*`` Set hash and the six lane-pair line compares, two entries.
R       ``r_*``                One bank pass per clock from the remaining lanes.
C       ``c_*``, ``spare_*``   Four-way tag compare in each bank, with forwarding from M.
                               One spare pass.
M       ``m_*``                Hit, victim, miss, line state and reference count update, push.
======= ====================== ===================================================================

A quad whose lanes fall in distinct banks, or share lines, is one pass and the unit takes one quad per clock. Each extra line in one bank costs one pass. ``make l1-tag-smoke`` measured 1.000 quads per clock on warm bilinear footprints and 0.505 on quads with two lines in one bank, on RTL older than the release, with no commit recorded. The target passed in the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (verification manual, Coverage), whose figures were not copied here.

Descriptor cache
----------------

The cache holds 16 entries of slot and descriptor in flops. The quad at the head of A compares its slot with every entry. On a miss the quad waits in A and one refill request is sent on ``m_refill``. Only one refill is outstanding. Broadcasts and refill answers are registered on arrival and written one clock later. The descriptor table sends them in the order of its RAM accesses and never both in one clock, so they are written in arrival order. A refill answer is also forwarded to the compare in the clock it is written. A broadcast is not, because it is written in the first clock of the commit's B response, and a quad that reads the cache in that clock was accepted before B. A broadcast changes only an entry that holds its slot. A refill answer takes the entry of its slot if present, else the lowest empty entry, else the entry under a rotating pointer.

A descriptor with ``enable`` clear gives every valid lane ``rob_push_lane_error`` and raises ``err_slot_disabled`` for one clock. A compressed descriptor whose texel size is not 4 bytes does the same with ``err_bad_format``. Such quads make no lookup and no request.

Held descriptors
----------------

Each of the two entries of A has a held flag and a held descriptor. In the clock a broadcast is written, every entry of A that holds a quad of the broadcast slot and has no held descriptor takes the old descriptor carried by the broadcast and sets its flag. A quad accepted in that clock enters A at its end and takes nothing, because it was accepted in B. A held descriptor moves with its quad from the second entry to the head and is not replaced by later broadcasts of the slot.

A head quad with a held descriptor, or one whose slot is broadcast in the current clock, leaves A with that old descriptor. It needs neither the cache nor a refill, and it is marked outdated. A refill answer that arrives for its slot afterwards is still installed in the cache but is not used by the quad. Every other quad leaves A with the descriptor the cache returns, so a quad always uses the descriptor that was current in the clock it was accepted.

Reset clears both held flags and both held descriptors together with the cache valid bits and the refill state.

With ``head_take`` and ``spare_take`` tied to 0 in a copy of the RTL of ``fdcb49e``, so that waiting quads took the new descriptor from the cache, ``build/l1/Vdut --seed 1`` failed l1-commit-point, l1-outdated and l1-refill-race, each by ``head_takes_old``.

Addresses
---------

With ``t`` the tile address in 256-byte units (address bits 39:8), each lane computes the following, where the products and sums come from the interface specification:

============== ============================================================================
Quantity       Value
============== ============================================================================
tile           ``t = base[39:12] * 16 + ty * pitch * 2 + tx`` (mod 2\ :sup:`32`)
bank           ``{t[0], line}`` (address bits 8:7)
set            ``t[4:1] ^ t[8:5] ^ t[12:9] ^ t[16:13]``
tag            ``{t[31:5], slot, version}``, 45 bits
metadata       ``meta_base + ty * pitch + (tx >> 1)``, nibble ``tx[0]``
============== ============================================================================

The set folds three higher nibbles into bits 4:1, so rows of tiles whose pitch is a power of two still spread over the sets. Because the set and ``t[31:5]`` determine ``t[4:1]``, the tag omits those bits.

Passes
------

Two lanes share a line when their tile and line bit are equal. For each bank the split stage takes the lowest remaining lane and every remaining lane on its line. The union of these lanes is one pass, with at most one lookup per bank. The lookup of a bank carries the sector halves its lanes need and their count. A quad with a descriptor error or without a valid lane is one pass without lookups.

Line state
----------

Each bank holds 16 sets of 4 ways in flops.

================== ========= ================================================================
State              Per line  Contents
================== ========= ================================================================
Tag                45        ``t[31:5]``, slot, version
Valid              1         Tag visible to lookups
Sector state       2 x 2     Invalid (0), pending (1) or valid (2) for each half
Reference count    9         Lanes at or past the commit stage that name the line
Victim pointer     2 per set Next way of the round robin
================== ========= ================================================================

Tag valid bits, sector states and reference counts are cleared by reset. The unit has no init walk and ``init_done`` rises in the first clock after ``rst_n``.

Commit
------

The lookup of a bank hits a way whose tag matches and whose valid bit is set. A needed half that is valid or pending is served by that line (a pending half waits for the fill already requested). Without a hit the bank allocates a way whose reference count is zero and which has no pending half. It takes the lowest such way that is invalid, and otherwise the first such way from the set's pointer, which then moves past it. With no eligible way the bank is blocked.

One miss is sent per clock, for the lowest bank with a needed invalid half that is not blocked, provided the miss table has a free entry and the request queue has room. A miss on an allocating bank writes the tag and valid bit, sets the half pending and the other half invalid, and sends ``line_alloc``. A miss on a found line sets the half pending. Once a bank has sent a miss it keeps that line for the rest of the pass and never requests the same half again, so if the fill fails its lanes receive the error.

A pass completes in the clock in which no bank is blocked and at most the miss sent in that clock was missing, and, for the last pass of a quad, the push buffer has room. On completion each lookup adds its lane count to its line's reference count. Completed passes collect the way of every lane, and the last pass pushes the quad. A blocked pass waits for a retire, a fill, a free miss ID or queue room, and sends the misses of its other banks meanwhile.

Every way a pass can need is either free, held by quads already in the reorder queue, or held by earlier passes of the same quad, which hold at most three ways of a set. Queued quads retire without help from the tag stage, so a pass never waits on its own references.

Misses, fills and retires
-------------------------

The miss ID is the lowest free miss table entry. The entry records the ``epoch`` input, and ``epoch_pending[e]`` is the OR of the busy entries of epoch ``e``. The request carries the quad's slot, version, context, compression, clear value, tile, line, half, metadata address and nibble, ``l1_id`` and the outdated flag. It is registered once and then enters a four-entry queue toward ``m_req``.

=============== ================== =========================================================
Event           Clock              Meaning
=============== ================== =========================================================
Commit          ``m``              Line state written, miss ID taken
``line_alloc``  ``m + 1``          Both halves of the line become invalid in the data unit
Push            ``m + 1`` or later ``rob_push_valid`` of the quad's last pass
``miss_alloc``  ``m + 2``          The fill of this ID writes this sector
``m_req``       ``m + 2`` or later Request offered to the crossbar
=============== ================== =========================================================

``fill_done`` and ``retire`` are registered and applied one clock later. ``fill_done`` frees the miss ID and marks the half valid. With ``fill_done_error`` the half becomes invalid and the line's valid bit is cleared, so later lookups allocate another way. ``retire`` subtracts one per retired lane, for up to four lanes in one clock. ``retire_lane_valid`` must exclude lanes pushed with a descriptor error, because those lanes were never counted.

Outdated quads
--------------

The descriptor cache reports each broadcast in the clock it is written. Every quad in D to M whose slot matches is then marked outdated, including a pass in the spare entry and a pass stalled in M. A quad that leaves A in that clock or later with an old descriptor is marked as it enters D. An outdated pass never hits. Each of its lookups allocates a line with its valid bit clear, which no other lookup can find, and its requests carry ``CTC_REQ_OUTDATED``. Lanes of one outdated quad that share a line share that private line. Passes of a quad that completed before the broadcast keep their lines.

Sweep reads and invalidates
---------------------------

The scrubber reads and clears tags through two ports that are always taken and never stall a lookup.

=================== === ====== ==============================================================
Signal              Dir Width  Meaning
=================== === ====== ==============================================================
sweep_valid         in  1      Read the tag of ``sweep_line``
sweep_line          in  8      Line index ``{bank, set, way}``
sweep_rsp_valid     out 1      The clock after ``sweep_valid``
sweep_rsp_tag_valid out 1      Tag valid bit of the line in the clock of ``sweep_valid``
sweep_rsp_slot      out 10     Slot of the line's tag
sweep_rsp_version   out 8      Version of the line's tag
inv_valid           in  1      Invalidate ``inv_line``
inv_line            in  8      Line index
inv_slot            in  10     The line is cleared only if it holds this slot
inv_version         in  8      and this version
=================== === ====== ==============================================================

A read returns the tag flops as they stand in the clock of ``sweep_valid``, registered. The slot and version of an invalid line are those of its last tag. A line allocated at the commit of clock ``m`` (``line_alloc`` in ``m + 1``) is therefore answered as the new tag by a read in ``m + 1`` or later.

An invalidate is registered and applied one clock later. It clears the tag valid bit when the line is valid and its tag holds ``inv_slot`` and ``inv_version`` at that moment, and it changes nothing else. A line cleared this way is treated exactly as one whose fill failed: lookups no longer find it, while its reference count and sector states stay as they are. Quads in the reorder queue and lanes waiting on a pending half still receive the line's data, and the line becomes a victim only once its count is zero and no half is pending. An invalidate given in clock ``i`` clears a line that was allocated at the commit of clock ``i`` or earlier. One given a clock before that meets the allocation at the same edge and leaves the new line valid.

Hazards
-------

======================================== ==========================================================
Case                                     Handling
======================================== ==========================================================
Tag written in M while the next lookup   The written way's compare result is replaced by the
compares the same set in C               compare of the two request tags.
Line state changed while a pass waits    M reads valid bits, sector states and reference counts
in M                                     from the flops every clock and keeps only the tag compare.
Reference count increment                Applied one clock after completion. The line it names is
                                         not eligible as a victim in that clock.
Fill or retire in the same clock as a    Fills touch only pending halves and allocation needs
commit on the same line                  none, so writes of one line never collide. Counts add up.
Broadcast and refill answer              Never in one clock. Written in arrival order.
Broadcast while a quad waits in A        The quad takes the old descriptor from the broadcast
                                         and is outdated. A quad entering A in that clock is
                                         not affected.
Refill answer for a quad that holds a    Installed in the cache, not used by the quad.
descriptor
Fill error on a line a pass has found    A pass that sent no miss on it looks up again and
                                         allocates; one that did keeps it and takes the error.
Commit just after a fill error           A pass that commits in the clock of ``fill_done_error``
                                         or the next one still finds the line and may request its
                                         other half. That miss belongs to the abandoned line, so
                                         a later lookup requests the same half again while the
                                         first request is pending.
Invalidate of a line a pass has found    As for a fill error. A pass that completes in the clock
                                         the bit is cleared keeps the hit and counts its lanes.
Invalidate and allocation of one line in The allocation is newer and sets the valid bit.
one clock
Invalidated line chosen as a victim      Only when its count is zero and no half is pending. It is
                                         preferred like any invalid way.
======================================== ==========================================================

Statistics
----------

Each pushed quad gives one report: ``stat_hits`` counts the distinct needed halves that were valid or pending without a miss from this quad, and ``stat_misses`` the halves it requested. Outdated passes and descriptor-error lanes count in neither.

Checker
-------

``dv/checkers/ctc_l1_tag_chk.sv`` binds one checker to ``ctc_l1_tag`` and one each to ``ctc_l1_accept``, ``ctc_l1_desc_cache``, ``ctc_l1_tag_commit``, ``ctc_l1_tag_bank`` and ``ctc_l1_miss_table``.

============================================ =================================================
Assertion                                    Rule
============================================ =================================================
req_ready_needs_enable                       ``s_tex_req_ready`` is low while ``enable`` is low
req, refill, miss, push held and stable      AXI valid and payload rules on every handshake
push_error_lanes_valid                       Error lanes are valid lanes
stat_sectors_bound                           At most four sectors are reported per quad
miss_queue_has_room, miss_pipe_taken_at_once The request queue never refuses a miss
push_has_room                                The push buffer never refuses a quad
pass_held, pass_stable                       A pass the commit unit refuses stays offered
                                             and unchanged
spare_behind_compare                         The spare entry holds a pass only while the
                                             compare stage is full
complete_rule                                A pass completes exactly when no bank is blocked,
                                             at most one half is missing and it is sent now,
                                             and the push buffer has room for a last pass
line_before_miss                             ``miss_alloc`` follows ``line_alloc`` by one clock
victim_unreferenced, victim_not_pending      A victim has a zero count and no pending half
complete_has_line                            A completing lookup has found or allocated its line
fill_on_pending                              A fill lands on a pending half
refcount_bound                               Counts stay at most 268, so none went below zero
tag_unique                                   No two valid ways of a set hold the same tag
alloc_on_free_entry, release_on_busy_entry   The miss table is never over-allocated
sweep_answered, sweep_answer_requested       A read is answered in exactly the next clock
invalidate_clears                            A matching invalidate clears the line
invalidated_line_not_hit                     No lookup hits a cleared line until it is
                                             allocated again
invalidated_line_stays_invalid               Nothing but an allocation sets a cleared line valid
head_takes_old, spare_takes_old,             A quad waiting in A when a broadcast of its slot is
spare_takes_old_moving                       written takes the broadcast's old descriptor
head_keeps_desc, spare_keeps_desc,           A held descriptor is kept until its quad leaves A,
spare_desc_moves, held_desc_used             moves with it and is the one the quad uses
stream_one_per_clock                         No broadcast and refill answer written in one clock
answer_matches_last_bcast                    A refill answer equals the last broadcast of its
                                             slot, so none is older or newer
============================================ =================================================

Smoke test
----------

``make l1-tag-smoke`` runs ``dv/l1_tag_smoke`` on ``ctc_l1_tag`` alone (``l1_id`` of 5), with C++ stand-ins for the descriptor table and the data unit. Fills return the requested sector's address as data after a random delay, and at retire every lane's data must equal the sector address computed from the interface specification. Requests are checked field by field against the same reference.

=================== ================================================================ =============
Case                Stimulus                                                         Expected
=================== ================================================================ =============
merge_one_sector    Four lanes in one sector, then again                             1 request, then a hit
footprint           2x2 footprint over two lines in two banks                        4 requests, then 4 hits
address_generation  Random lanes, texel sizes 1 to 8 bytes, pitches 1 to 65535,      data and fields
                    a base near the top of the address space
hit_under_miss      Two equal quads back to back                                     1 request
all_hit_throughput  2,000 warm bilinear footprints                                   at least 0.95 per clock
bank_conflict_rate  Two lines in one bank per quad                                   0.45 to 0.55 per clock
queue_full_stall    Reorder queue held full                                          port backs up, then drains
miss_table_full     40 sector misses with fills held                                 32 requests, then 40
descriptor_errors   Disabled slot, compressed 2-byte texels, compressed 4-byte       error lanes, one pulse each
outdated            Same-version commit during the pipeline                          private line, refetch, hit
commit_sweep        Version commit 1 clock before to 11 clocks after acceptance      old lines only before B
fill_error_refetch  Fill error on a requested sector                                 4 error lanes, refetch
descriptor_refill   20 slots through the 16-entry cache                              20 refills
random_traffic      3,000 quads, 6 slots, queue and crossbar backpressure, fill      data and rules
                    errors, version commits
reset_in_traffic    Reset with quads and fills in flight, a quad offered from the    outputs low, then
                    first clock after reset                                          101 reports
sweep_answers       Every line after reset, a resident line, the same line after an  tags and valid bits
                    invalidate, and a read every clock while it is allocated again
invalidate_wrong\_  Invalidates naming another version and another slot              line kept, a hit
version
invalidate_racing\_ An invalidate 0 to 14 clocks after a quad that hits the line is  1 request per pair
hit                 offered, then the quad again
invalidate_racing\_ An invalidate 0 to 35 clocks after a quad that allocates the     cleared from the
fill                line again is offered, fills 20 clocks after the request         allocation on,
                                                                                     filled data
invalidate_random\_ 1,500 quads under backpressure while lines are read at random    data and rules
traffic             and half of the valid ones read are invalidated
=================== ================================================================ =============
