Fill decompressor
=================

``ctc_decomp`` turns one sector of fill storage into the 64 bytes that the L1 and the install path receive. It takes one sector per clock and delivers it three clocks later. Raw, coded, constant and failed sectors share one datapath, which is steered by a few control fields computed at the input, so the output needs no select by kind. ``ctc_decomp_locate`` is the combinational helper that tells the MSHR file which beats of a tile hold a sector and whether the tile can be decoded at all.

The ports are those of the architecture manual. The only parameter is ``TAG_W`` (default 16), the width of the side band carried from ``s_tag`` to ``m_tag``.

Locating a sector
-----------------

A coded tile is a 48-bit header followed by 64 residual groups of ``W = w0 + w1 + w2 + w3`` bits in sector-major texel order, so sector ``s`` occupies stream bits ``48 + 16*s*W`` to ``48 + 16*(s+1)*W - 1``. ``ctc_decomp_locate`` counts in 16-bit units, in which the sector starts in unit ``3 + s*W`` and ends in unit ``2 + (s+1)*W``, and divides by the 16 units of a beat. ``s*W`` and ``(s+1)*W`` are formed from ``W``, ``2W`` and ``3W = W + 2W`` and selected by the sector, so the logic is a 6-bit sum, one 8-bit add and one 9-bit compare.

============= ================================ ================================ ======================================
Kind          ``first_beat``                   ``last_beat``                    ``error``
============= ================================ ================================ ======================================
Raw           ``2*s``                          ``2*s + 1``                      0
Coded         ``floor((3 + s*W) / 16)``        ``floor((2 + (s+1)*W) / 16)``    a width above 8, a code outside 1 to 7, or ``48 + 64*W > 256*code``
Constant      0                                0                                0
Failed        0                                0                                0
============= ================================ ================================ ======================================

The size rule is the interface specification's ``ceil((48 + 64*W)/8) > 32*code`` without the division. When ``error`` is high both beats are 0, so the MSHR file waits only for the header beat, which it needs to decide the error in the first place. A coded sector with ``W = 0`` has no residual bits, and both beats are 0.

For a tile without error ``last_beat`` never exceeds ``first_beat + 2``, ``code - 1`` or ``2*s + 1``. The first bound makes three beats enough for the window. The second means the sector never waits for a beat that is not read, and the third means a coded sector is never complete later than the same sector of a raw tile.

Pipeline
--------

===== ============== ==========================================================================================
Clock Stage          Work
===== ============== ==========================================================================================
0     input          ``ctc_decomp_locate`` checks the tile, and the tile controls are formed from the header, sector and kind
1     align, expand  the window is shifted to the sector's first bit and each texel's group is moved to its own 32-bit slot
2     fields         each channel is cut from its slot, masked to its width and added to its base, into the output register
3     output         ``m_valid`` with ``m_data``, ``m_error`` and ``m_tag``
===== ============== ==========================================================================================

The input clock only adds 4-bit widths and decodes small fields, so the wide window goes straight into its register. The stage registers are ``stage1_*`` and ``stage2_*``, and the output register is a ``ctc_skid`` (``u_output``).

Tile controls
~~~~~~~~~~~~~

=============== ====== ====================================== ============== ================ ================
Control         Bits   Coded                                  Raw            Constant         Failed or error
=============== ====== ====================================== ============== ================ ================
align           4      ``(3 + s*W) mod 16``                   0              any              any
gap             5      ``(32 - W) mod 32``                    0              any              any
offsets         3 x 5  ``w0``, ``w0 + w1``, ``w0 + w1 + w2``  8, 16, 24      any              any
masks           4 x 8  ``2^wj - 1``                           all ones       0                0
bases           4 x 8  header bases                           0              ``s_clear``      0
error           1      0                                      0              0                1
=============== ====== ====================================== ============== ================ ================

A constant or failed sector therefore comes out as its bases, which gives the clear value repeated 16 times or zero. ``m_error`` is high for a failed input and for a coded input whose tile has a locate error, and its data is then zero.

Align and expand
~~~~~~~~~~~~~~~~

Because the header is three 16-bit units and every sector is a whole number of them, a sector always starts at a multiple of 16 bits within its first beat, at ``16 * align``. The aligner is a 4-level shifter in steps of 16 bits. The last 16 bits of the window are never read, since the largest start is bit 240.

Texel ``t`` of the aligned sector starts at bit ``t*W`` and must move to bit ``32*t``, a left shift of ``t*gap``. For a given texel this shift takes only 32 values, so each texel has its own 5-level shifter controlled by the bits of ``gap``, with steps of ``t``, ``2t``, ``4t``, ``8t`` and ``16t`` bits. No multiply and no shifter wider than the texel's own region is needed. With ``W = 0`` the gap wraps to 0 and the slots hold unrelated bits, which the empty masks discard.

Fields
~~~~~~

Channel ``j`` of a slot starts at ``offset_j`` (0 for channel 0) and is cut with a 5-level shifter, masked and added to its base modulo 256. Bits of a slot above the group, and bits of the window beyond the payload, reach the adders only through masks that clear them, so the bytes past the payload in the last beat and the beats past the end of the tile can hold anything.

Flow control
------------

Every stage advances in the same clock, when ``advance`` is high, and ``advance`` is the registered input ready of the output skid. ``s_ready`` equals ``advance``, so it never depends on ``s_valid`` or on ``m_ready`` in the same clock. When the output is held, the sector in the last stage moves into the skid register, ``advance`` falls one clock later and the whole pipeline waits. This is the same as a pipeline with a valid and ready pair on every stage followed by a two-entry output buffer, except that bubbles are not squeezed out while the output is held.

======================= ======================================================================
Property                Value
======================= ======================================================================
Throughput              one sector per clock while ``m_ready`` is high
Latency                 3 clocks from the input handshake to ``m_valid``, plus every clock in which ``m_valid`` is high and ``m_ready`` low
Sectors inside          at most 4 (two stages, the output register and the skid register)
Order                   outputs leave in input order, one per input
Reset                   ``s_ready`` and ``m_valid`` are low from the first edge with ``rst_n`` low, and ``s_ready`` rises at the first edge with ``rst_n`` high
======================= ======================================================================

Only the two stage valid bits and the skid control are reset. The data registers are loaded only with a valid sector.

Checks and results
------------------

The bound checker (``ctc_decomp_chk``) is bound into every simulation of the unit.

=============================== ==============================================================
Property                        Checks
=============================== ==============================================================
quiet_after_reset               ``s_ready`` and ``m_valid`` low in the clock after a reset edge
s_valid_held, s_payload_stable  input valid held with a stable payload until taken
m_valid_held, m_payload_stable  output valid held with a stable payload until taken
no_output_without_input         no ``m_valid`` while no sector is inside
occupancy_bound                 at most 4 sectors inside
occupancy_matches_stages        sectors inside equal the stage, output and skid valid bits
ready_while_room                ``s_ready`` only while fewer than 4 sectors are inside
output_in_order                 ``m_tag`` equals the tag of the oldest sector inside
failed_reports_error            a failed input leaves with ``m_error``
latency_bound                   the latency of every sector minus the output stalls during it is at most 3
=============================== ==============================================================

The smoke test (``make decomp-smoke``) drives ``ctc_decomp`` and a separate ``ctc_decomp_locate`` through a small wrapper with a fixed seed. Tiles are produced by the encoder of the reference model and the expected sectors come from its decoder. Windows are cut from the payload at the beat the stream layout gives, and the window bytes past the payload are random. Output ready is random, and input payloads are random while ``s_valid`` is low.

=================================================================== ==============================================
Case                                                                Result
=================================================================== ==============================================
locate, coded with widths 0 to 10 and codes 1 to 7, every sector    409,948 combinations match, bounds hold
locate, raw, constant and failed                                    match
raw (6 tiles), coded (57 tiles, W = 0 to 27) and constant (3 tiles) every byte as decoded by the model
decode errors (width 9, payloads over code, code 12, read error)    ``m_error`` on every sector
288 sectors mixed, 60% output stalls                                in order, none lost
288 sectors back to back, output always ready                       288 clocks, latency 3 on every sector
reset in traffic, then a request in the first clock after it        outputs quiet in reset, request served
=================================================================== ==============================================

The figures were taken on RTL older than the release, with no commit recorded. The target passed in the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (verification manual, Coverage), whose figures were not copied here.

Synthesis
---------

``make synth-unit UNIT=ctc_decomp SYNTH_UNITS=ctc_decomp`` synthesizes the unit alone with the project constraints.

=========================== ==================
Figure                      Value
=========================== ==================
Standard cells              43,044
Cell area                   4,685 um\ :sup:`2`
Worst setup slack at ``WC`` +1,831 ps
Worst internal path         stage 2 to output register, +2,276 ps
=========================== ==================

These figures are from a synthesis of the unit before the release, with no commit recorded. Since the figures were added to this manual, the unit's RTL has changed only in the name of a loop index, but the flow scripts have changed, and the unit was not synthesized alone again. The worst path runs from the header input to the tile controls and uses the input delay of the constraints. The synthesis manual (Results, Units) gives the unit after placement at ``a193a74``.
