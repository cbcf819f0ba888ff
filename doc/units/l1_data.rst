L1 data array and return ordering
=================================

``ctc_l1_data`` holds the 32 KiB of sector data of one L1, writes sector fills from the crossbar, and returns quads to the texture port in request order. The tag unit pushes every accepted quad into a 64-entry reorder queue with the line and sector half of each lane. The head quad leaves the queue once each of its lanes has its sector, the banks are read, and the assembled quad is offered on ``m_tex_rsp``. Nothing in the unit needs clearing after reset apart from control state, so ``init_done`` rises one clock after ``rst_n``.

The unit is split into ``ctc_l1_data_fill`` (fill register, miss map, sector state), ``ctc_l1_data_rob`` (reorder queue, head register, pass selection, retire), ``ctc_l1_data_out`` (bank data stage and response slots) and the eight bank RAMs in ``ctc_l1_data``. ``ctc_l1`` connects it to ``ctc_l1_tag`` with the signals of the architecture manual's L1 section.

Ports
-----

The tag-side signals (``rob_push_*``, ``line_alloc_*``, ``miss_alloc_*``, ``fill_done_*``, ``retire_*``) are those of the architecture manual. The remaining ports are:

=================== === ====== ==============================================================
Signal              Dir Width  Meaning
=================== === ====== ==============================================================
enable              in  1      Block initialized, gates ``s_fill_ready`` and ``rob_push_ready``
init_done           out 1      High from the first clock after reset ends
s_fill_valid        in  1      Sector fill from the crossbar
s_fill_ready        out 1      Registered copy of ``enable``, never dropped for a stall
s_fill_data         in  521    ``CTC_FILL_*``, the L1 number is ignored
m_tex_rsp_valid     out 1      Response of the oldest quad
m_tex_rsp_ready     in  1
m_tex_rsp_lane_*    out 4      Lane valid and lane error
m_tex_rsp_data      out 2048   Lane i sector in bits ``[512*i +: 512]``
=================== === ====== ==============================================================

Storage
-------

A line index ``{bank, set, way}`` addresses the banks as bank (bits 7:6) and row (bits 5:0). Each bank has two sector halves, so the data sits in eight one-port RAMs of 64 x 512 bits (``ctc_ram_sp``, two ``fakeram7_64x256`` each under ASAP7). Everything else is flops.

================== ============================ ===============================================
State              Size                         Contents
================== ============================ ===============================================
Bank RAMs          8 x 64 x 512                 Sector data, index ``{bank, half}``, row
Miss map           32 x 9                       Line and half of each miss ID
Sector state       512 x 2                      Done and error per ``{line, half}``
Reorder queue      64 x 44                      Lane valid, descriptor error, half, line
Next register      1 quad                       Copy of the entry behind the head
Head register      1 quad + pending, done and   Copy of the oldest queue entry and of its
                   error masks                  lanes' sector state
Pass register      1 read pass                  Per-RAM enable and row, lane routing
Data stage         1 read pass                  Lane routing for the bank outputs
Response slots     2 x (2048 + 8)               Assembled quads, head drives ``m_tex_rsp``
================== ============================ ===============================================

Pipeline
--------

=========== ================================================================================
Stage       Work
=========== ================================================================================
Fill        ``s_fill`` is taken and its miss ID looks up the miss map. The fill register
            holds ID, line, half, error and data.
Write       The fill register writes its bank half, sets the sector done (and error) bit at
            the same edge, and drives ``fill_done`` for that clock.
Push        ``rob_push`` writes the queue entry at the tail.
Next        The entry behind the head is copied into the next register, straight from
            ``rob_push`` when the queue holds nothing else.
Head        The next register moves into the head register, and in the same clock the
            sector state of its lanes is copied into the head. The head changes every
            clock while it is consumed.
Issue       When the copied state shows every pending lane done, the lanes of one read
            pass are chosen and moved into the pass register.
Read        The pass register drives the bank RAMs. On the last pass ``retire`` is
            registered for the following clock.
Data        Bank outputs are routed to lanes and written into the open response slot. The
            last pass closes the slot.
Response    The oldest closed slot drives ``m_tex_rsp``.
=========== ================================================================================

An all-hit quad pushed in clock ``t`` is offered on ``m_tex_rsp`` in clock ``t + 5``, and a fill taken in clock ``t`` answers a waiting head quad in clock ``t + 6``. One quad leaves per clock when every quad needs a single pass and responses are taken.

``make l1-data-smoke`` holds both latencies. Its case ``all_hit_rate`` fails when any of its 4,096 all-hit quads is answered in another clock than 5 after its push, and its case ``fill_latency`` sends 64 quads one at a time to fresh lines and fails when a response does not come 6 clocks after the last fill taken while its quad waited. At the ports of ``ctc_l1``, ``make test-l1`` (test ``l1-latency``) requires 14 clocks from acceptance to response for every hit, which is the push at ``a + 9`` and these 5 clocks, and 6 clocks from the fill to the response of a single-lane miss. All three checks passed on the RTL of ``fdcb49e``.

The head copies the done and error bits of its lanes every clock, one clock behind the sector state, so the issue decision does not pass through the 512-to-1 sector multiplexers. The copy for a new head is taken from the next register in the clock before it moves up.

Read passes
-----------

A lane joins the current pass when the lowest pending lane that uses the same bank half reads the same row. Lanes on one sector therefore share a read, lanes on the two halves of one line, or on different banks, go in one pass, and each further row on one bank half costs one extra clock. Lanes with a descriptor error and invalid lanes are never read. A lane whose sector was filled with an error is still read, and its data is unspecified. Lane errors of the response are the descriptor error of the lane or the error bit of its sector.

Response slots
--------------

The two response slots act as a skid buffer with a registered full flag. While both slots are closed, the data stage and the pass register hold and no new pass is issued. The held pass keeps its data in the bank RAM outputs, which hold through fill writes and idle clocks. A pop from full costs one idle clock at the data stage but none at the port, because the second slot is already closed.

Hazards
-------

* A fill and a read pass that need the same bank half in one clock are resolved in favour of the fill, and the pass waits one clock. Fills are never stalled.
* The sector state is set at the edge that writes the bank, so a lane found ready is read at least one clock after its data landed and the response carries the filled data.
* ``line_alloc`` and a fill of the same line in one clock leave both sectors not done, because the reallocation is newer than the fill.
* The head's copy of the sector state is one clock late. A sector that a queued lane names only goes from not done to done, and its done and error bits are copied together, so the late copy only delays the read. ``line_alloc`` comes no later than the push of a quad on the new line, so even a quad pushed into an empty queue is copied from the cleared state.
* ``retire`` is sent only after the last pass has read the banks. The tag unit can then reallocate the line and a new fill can overwrite the row without changing the response, whose data is already in the bank outputs or in a response slot.

Rules on the tag side
---------------------

The unit relies on these rules, and the bound checker asserts them:

* ``miss_alloc`` of an ID comes at least one clock before the fill of that ID, and an ID is allocated again only after its fill was taken.
* ``line_alloc`` of a line comes in the same clock as, or before, any ``miss_alloc`` or ``rob_push`` that uses the new allocation.
* A line is reallocated only when no lane in the queue uses it and none of its sectors is pending.

``retire_lane_valid`` is ``lane_valid`` without the lanes that carried a descriptor error, so the tag unit counts one reference per such lane at ``rob_push`` and drops it at ``retire``. Every quad is retired, including quads without a valid lane.

Checker
-------

``dv/checkers/ctc_l1_data_chk.sv`` is bound to ``ctc_l1_data``. It keeps a shadow of the miss IDs, the sector state, the line reference counts and the queued quads.

===================================== ===========================================================
Assertion                             Rule
===================================== ===========================================================
push, fill, rsp valid held / stable   Valid stays high and the payload stable until taken
rsp_error_lanes_valid                 ``m_tex_rsp_lane_error`` is 0 for every invalid lane
rob_count_bound, no_push_when_full    The queue holds 0 to 64 quads and refuses a push when full
rob_copies_queued, rob_next_moves_up  Head and next hold queued entries, and next moves into an
                                      empty head in the following clock
queue_pointers, head_in_queue         The push pointer is the head pointer plus the count, and the
                                      head holds a quad only while the queue is not empty
slots_bound, slots_flags              At most two response slots are used, and the valid and full
                                      flags and the write slot agree with that number
no_read_under_fill                    A bank half is never read in a clock its fill is written
line_free, line_not_pending           Reallocation rules of the tag side
miss_id_free, fill_id_allocated       A fill answers an allocated miss ID, IDs are not reused early
fill_done_sector                      ``fill_done`` names the sector of its miss ID
retire_in_order                       Retires follow pushes in order with the same lines
retire_when_ready                     Every retired lane's sector was written before the read
response_after_retire, response_lanes Responses follow retires, lane flags match the quad
in_flight_bound                       At most 68 quads between push and response
quads_counted                         Quads pushed and not answered equal those in the queue, the
                                      read pass, the data stage and the response slots
===================================== ===========================================================

Smoke test
----------

``dv/l1_data_smoke`` drives ``ctc_l1_data`` alone with a C++ stand-in for the tag unit. The stand-in allocates lines, sends misses, counts references, answers fills in random order after random latency, and checks every response against sector data computed from the line, half and allocation number. ``make l1-data-smoke`` runs it on the behavioural RAMs and ``make l1-data-smoke-asap7`` on the ASAP7 macro models, whose outputs must hold through fill writes.

================== =================================================================== ========
Case               Stimulus                                                            Result
================== =================================================================== ========
all_hit_rate       4,096 all-hit quads, one line per bank, responses always taken      0.999 quads per clock
bank_conflicts     Lanes on one bank, on shared lines and shared sectors                pass
out_of_order_fills Misses answered in random order after 5 to 120 clocks                pass
errors             Fill errors, descriptor errors, quads without a valid lane           pass
backpressure_mix   All of the above with responses taken 60% of clocks                  pass
reset_in_traffic   Reset with quads and fills in flight, then fresh traffic             pass
================== =================================================================== ========

The figures were taken on RTL older than the release, with no commit recorded. Both targets passed in the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (verification manual, Coverage), whose figures were not copied here.

``make l1-wrapper-smoke`` runs the whole ``ctc_l1`` (``l1_id`` of 3) with stand-ins for the descriptor table and the crossbar. Fills come from a memory image in random order 10 to 40 clocks after each miss request, and every response is compared with the sector that the interface specification's address formulas select.

================ =============================================================== =====================
Case             Stimulus                                                        Result
================ =============================================================== =====================
l1_first_touch   2x2 footprints covering a 32 x 32 texel region, all misses      pass, 64 miss requests
l1_mixed_quads   Partial quads, a disabled slot, scattered lanes, 50% ready      pass
l1_all_hit_rate  2,000 bilinear footprints in the resident region                0.993 quads per clock
l1_scrub_under\_ 1,500 quads with 70% ready while a stand-in scrubber reads one  pass, 315 invalidates,
traffic          line per clock and invalidates every valid line it reads        506 miss requests
================ =============================================================== =====================

These figures too were taken on RTL older than the release, with no commit recorded, and ``l1-wrapper-smoke`` passed on ``2687b6a``.
