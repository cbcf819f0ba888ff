Mutation testing
================

The mutation table holds one-line faults that are planted on purpose, each in a private copy of the RTL, to show that a unit's own tests notice a broken line. These are deliberate test bugs. None of them is ever present in ``rtl/``, and the product has no switch that enables one. The table is ``dv/mutants/mutants.tsv`` and is run by ``make mutants``.

The table holds 38 rows that apply to the current RTL, 19 in control logic and 19 in data paths. Thirty of them cover the eleven units of the cache. The metadata cache, the fill decompressor and the version scrubber have two rows each, and the other eight units share the rest. The translation unit, which was added later, has eight rows.

Table
-----

======== =======================================================================
Column   Contents
======== =======================================================================
id       Row name (``M01`` upward), never reused
unit     Unit whose RTL holds the line (see Units)
file     RTL file, relative to the repository root
line     Line number at the time of the draw
old      Text of the line, without its indentation
new      Text that replaces it in the copy
operator Fault operator (see Operators)
class    ``control`` or ``data``
test     Make target that must fail with the fault in place
seed     Seed of the draw that produced the row
======== =======================================================================

Rows are only ever appended. A row is removed only when its mutant does not build or its line is gone from the RTL. The test of a row can be changed to a stronger test of the same unit, and the row itself stays.

Units
-----

``dv/mutants/units.tsv`` names the RTL files of each unit and the test that its rows run. The test is the strongest test of the unit that passes at the time of the draw.

========== ================================================================ ==================
Unit       RTL files                                                        Test
========== ================================================================ ==================
desc       ``rtl/desc/ctc_desc_table.v``                                    desc-unit
l1_tag     ``rtl/l1/ctc_l1_tag*.v``, ``ctc_l1_addr_gen.v``,                 l1-tag-smoke
           ``ctc_l1_desc_cache.v``, ``ctc_l1_miss_table.v``
l1_data    ``rtl/l1/ctc_l1_data*.v``                                        l1-data-smoke
xbar       ``rtl/xbar/*.v``                                                 xbar-smoke
l2_tag     ``rtl/l2/ctc_l2_tag*.v``                                         l2-tag-smoke
mshr       ``rtl/l2/ctc_mshr*.v``                                           mshr-smoke
mem_port   ``rtl/l2/ctc_mem_port*.v``                                       mem-port-smoke
ctrl       ``rtl/ctrl/*.v``                                                 desc-unit
meta_cache ``rtl/l2/ctc_meta_cache*.v``                                     meta-cache-smoke
decomp     ``rtl/l2/ctc_decomp*.v``                                         test-decomp
scrubber   ``rtl/scrub/ctc_scrubber*.v``                                    top-wrap
xlate      ``rtl/l2/ctc_l2_xlate*.v``                                       xlate-random-reset
========== ================================================================ ==================

The scrubber unit testbench (``test-scrub``) did not pass when the scrubber rows were drawn, so ``units.tsv`` names ``top-wrap``, the strongest scrubber test that passed then. The rows themselves now name ``scrub-smoke`` (see Running), a directed test of ``ctc_scrubber`` alone that checks the sweep order and the pacing of passes against ``SCRUB_RATE``.

The translation unit names ``xlate-random-reset``. Of the seven random tests of its testbench, which all passed at the draw, it covered the most lines of its model with coverage counters (632 of 659 lines with every point covered, against 538 to 623 for the others), because it mixes walk and data read errors, invalidations, switches of translation and resets.

The common cells in ``rtl/common`` and the wrappers ``ctc_l1``, ``ctc_l2_slice`` and ``ctc_top`` belong to no unit.

A row can name a reduced build of its unit's test when its line is elaborated only at reduced sizes. The units are parameterized for this, and a reduced build is a normal test configuration with its own make target (``xbar-smoke-one-slice`` is the crossbar smoke test with ``NUM_SLICE`` = 1 and ``NUM_L1`` = 2, ``desc-unit-ctx4`` is the descriptor and control test with ``NUM_CTX`` = 4).

Drawing
-------

``scripts/mutants/draw.py --seed S unit...`` draws three rows per named unit (``--count`` changes the number) and appends them to the table. For each unit it lists the eligible lines, shuffles them with ``shuf`` driven by a byte stream made from the seed and the unit name, and takes the first line of the class that the table is short of, so the classes alternate. The operator of a row is drawn the same way from the operators that apply to its line, with the row name in place of the unit name. A line that is already in the table is never drawn again. ``--list`` prints the eligible lines of a unit with their class and operators and writes nothing.

A line is eligible when it is logic: a continuous or procedural assignment, a net declared with a value, an ``if`` condition, a case item with its statement, or a continuation line of one of these. Declarations, port lists, instance connections, loop headers, comments and blank lines are not eligible. Neither are reset branches, because most register reset values are don't-care and would only give equivalent mutants. Conditions on parameters alone are skipped too. A line is also eligible only when at least one operator applies to it.

A line is control when it is a condition, when the assigned name ends in a handshake or state word (such as ``valid``, ``ready``, ``grant``, ``pop`` or ``state``), or when its value is a logical or compare expression. Names that end in a data word (such as ``addr``, ``line``, ``data``, ``count`` or ``payload``) are data. Every other line is data.

The first draw used seed 4242 over the units in build order (M01 to M24). The second used seed 5150, first with ``--count 2`` over ``meta_cache decomp`` and then over ``scrubber`` (M25 to M30), and then for the replacements of the removed rows, ``--count 1`` over ``desc`` (M31) and ``--count 2`` over ``mshr`` (M32 and M33). A third draw with seed 6060 and ``--count 1`` over ``l2_tag`` replaced M13 (M34), a fourth with seed 7070 and ``--count 1`` over ``l1_data`` replaced M08 (M35), a fifth with seed 8080 and ``--count 1`` over ``mshr`` replaced M18 (M36), and a sixth with seed 9090 and ``--count 1`` over ``mshr`` replaced M36 (M37). The sixth draw was made with M36 already out of the table, so that the class it filled was the one M36 left short, and its row was numbered M37 by hand, because ``draw.py`` would have given it the retired number M36. A seventh draw with seed 3131 and ``--count 8`` over ``xlate`` gave the translation unit rows (M38 to M45), four of each class, and the table was committed with them before any of them ran. A draw reads the RTL as it stands, so it can be repeated exactly only on the same RTL.

Seven rows were removed because their lines are gone, and ``run.sh`` reports them as ``line-gone``:

==== ======== ===========================================================================
Id   Unit     Reason
==== ======== ===========================================================================
M03  desc     ``commit_held`` is now formed from ``pending_valid``, the version write that
              is shown to the scrubber, so the old line no longer exists
M16  mshr     The read row of the fill service was split into ``read_entry`` and
              ``read_sector`` when the compressed fill path was added
M17  mshr     ``err_decode`` now comes from the metadata unit and from decoded fills, so
              the old assignment no longer exists
M13  l2_tag   The data array access is now registered, so the bank read select of the
              old line no longer exists, and its waiver left with it
M08  l1_data  The reorder queue head now keeps a register of the entry behind it, so the
              fetch pointer of the old line no longer exists
M18  mshr     The target pool takes its node width from a parameter, so the head select
              of the old line is now written on ``detach_head[NODE_W-1:0]``
M36  mshr     It survived ``mshr-smoke``. Its line tested ``beats_reg != 0`` beside
              ``beats_reg > line0_last``, which implies it, so the mutant differs only at
              a beat count of 15 that a tile read of at most 8 beats never reaches. The
              redundant term was removed, and the line with it
==== ======== ===========================================================================

Their replacements were drawn in the same units, so the unit shares and the balance of classes are unchanged.

When the tag pipeline moved from ``ctc_l2_tag.v`` into ``ctc_l2_tag_pipe.v``, the rows M14 and M15 were pointed at their lines in the new file with the same old and new text. The new file matches the l2_tag pattern of ``units.tsv``, so later draws take their lines from it.

Operators
---------

================= ========================================================================
Operator          Change
================= ========================================================================
invert-condition  ``if (c)`` becomes ``if (!(c))``
drop-not          The first ``!`` or ``~`` is removed
swap-eq           The first ``==`` becomes ``!=``, or the reverse
swap-and-or       The first ``&&`` becomes ``||``, or the reverse
swap-bitwise      The first binary ``&`` becomes ``|``, or the reverse
relational-bound  The first ``<``, ``<=``, ``>`` or ``>=`` moves its bound by one
const-off-by-one  The first sized constant outside a bit select is incremented modulo its width
bit-index         The first constant bit index moves by one
swap-mux          The two values of a ``?:`` are swapped
tie-enable        An enable, valid or ready assignment is tied to its inactive value
drop-term         The right-hand term of the first ``+``, ``-`` or ``^`` is dropped
================= ========================================================================

Running
-------

``scripts/mutants/run.sh ID`` copies ``rtl/`` to ``build/mutants/ID/rtl``, links every other top-level entry of the repository next to it and replaces the row's line in the copy. The named test is then made inside that tree, so that every ``rtl/`` path of the test fragments resolves to the copy and nothing in ``mk/`` or ``dv/`` has to know about mutants. Lint warnings are not fatal in these builds, because a fault that only trips a width warning must still reach the test. The outcome is appended to ``build/mutants/results.tsv``.

If the old text is no longer at its line but occurs exactly once in the file, the fault is planted where it now stands and the line used is recorded. ``run.sh --base TEST`` builds and runs a test on an unmodified copy with the same flags.

============ ===================================================================
Outcome      Meaning
============ ===================================================================
killed       The test failed, an assertion fired or the cycle watchdog expired
survived     The test passed with the fault in place
timeout      The run passed ``MUTANT_TIMEOUT`` seconds (2,700 in ``make mutants``)
no-build     The copy did not build
line-gone    The old text is not in the file, or is there more than once
============ ===================================================================

A time-out, a build error or a missing line is never a kill. A mutant that does not build or whose line is gone leaves the table, and a later draw adds its replacement.

``make mutants`` first runs every named test unmodified, then every row whose unit is listed in ``MUTANT_UNITS``. Each of these runs is a make target of its own (``mutant-base-<test>`` and ``mutant-<id>``), and ``make mutants`` makes them all with ``-k`` under the job server of the make that started it. ``make -jN mutants`` therefore runs at most N at once, and under ``make -jN ci`` the mutants share the N slots with the other targets. A copy is compiled with one job. Runs whose test is a top-level run start first, because a build of ``ctc_top`` with one build job takes 10 to 20 minutes on a shared machine, and ``run.sh`` alone stops a run after 900 seconds. A single run can be made alone (``make mutant-M01``), which appends its outcome to ``build/mutants/results.tsv``, and only ``make mutants`` prints the table. No row names a top-level run at present. The scrubber rows M29 and M30 name ``scrub-smoke``, the scrubber's own test, which checks the sweep order and the pacing of passes and kills both rows within a minute, where ``top-wrap`` needs a build of the whole top and does not measure the pace of a pass. A unit joins ``MUTANT_UNITS`` in the change where its own tests first pass. The target prints one line per row and ``N passed, N failed``. A row passes only when its test passes unmodified, and then when it is killed, when it survived or timed out and is waived, or when it survived and the eqy job ``dv/mutants/<id>.eqy`` proves the mutated copy equal to the product (outcome ``equivalent``). Every other row fails. ``dv/mutants/waivers.tsv`` holds the waivers with their reasons, and it may hold at most two. Any other survivor must get a test that kills it or be proved equivalent with eqy or mcy.

Results
-------

``make mutants`` ran within both runs of ``make ci`` on ``2687b6a``, the final RTL (verification manual, Run time in CI), and printed ``mutants: 30 passed, 0 failed`` in each, with the outcomes below. Every unmodified test passed. 27 rows were killed, M22 was proved equivalent by its eqy job, and M14 and M35 survived and are waived. One row took 16 to 340 seconds with its build in the run on six cores. After the runs became make targets, ``make -j2 mutants`` was run alone on the same RTL on a shared 8-core machine. It took 629 seconds of wall clock, gave the same outcomes, and never had more than two runs or more than two compile, simulation or solver processes at once in process samples taken every 2 to 3 seconds.

==== ========== ================ ==================== ================
Id   Unit       Operator         Test                 Outcome
==== ========== ================ ==================== ================
M01  desc       swap-mux         desc-unit            killed
M02  desc       bit-index        desc-unit            killed
M04  l1_tag     drop-not         l1-tag-smoke         killed
M05  l1_tag     swap-and-or      l1-tag-smoke         killed
M06  l1_tag     swap-and-or      l1-tag-smoke         killed
M07  l1_data    swap-and-or      l1-data-smoke        killed
M09  l1_data    tie-enable       l1-data-smoke        killed
M10  xbar       const-off-by-one xbar-smoke           killed
M11  xbar       tie-enable       xbar-smoke           killed
M12  xbar       const-off-by-one xbar-smoke-one-slice killed
M14  l2_tag     const-off-by-one l2-tag-smoke         survived, waived
M15  l2_tag     drop-not         l2-tag-smoke         killed
M19  mem_port   const-off-by-one mem-port-smoke       killed
M20  mem_port   const-off-by-one mem-port-smoke       killed
M21  mem_port   invert-condition mem-port-smoke       killed
M22  ctrl       const-off-by-one desc-unit            equivalent
M23  ctrl       swap-eq          desc-unit            killed
M24  ctrl       const-off-by-one desc-unit            killed
M25  meta_cache swap-eq          meta-cache-smoke     killed
M26  meta_cache bit-index        meta-cache-smoke     killed
M27  decomp     relational-bound test-decomp          killed
M28  decomp     bit-index        test-decomp          killed
M29  scrubber   invert-condition scrub-smoke          killed
M30  scrubber   drop-term        scrub-smoke          killed
M31  desc       const-off-by-one desc-unit            killed
M32  mshr       tie-enable       mshr-smoke           killed
M33  mshr       swap-mux         mshr-smoke           killed
M34  l2_tag     swap-and-or      l2-tag-smoke         killed
M35  l1_data    const-off-by-one l1-data-smoke        survived, waived
M37  mshr       swap-mux         mshr-smoke           killed
==== ========== ================ ==================== ================

In those runs the lines of M01, M02, M04, M09, M14, M15, M19, M20, M21, M26, M29, M30, M31, M32, M33 and M37 had moved since their draws and were followed, because the text of every row is still found exactly once in its file. After the MSHR file was split, its rows were run alone with ``scripts/mutants/run.sh`` against ``mshr-smoke``, which passed unmodified. M32, M33 and M37 were killed, and M36 survived and then left the table as stated above. M32 stops every install of the MSHR file, and ``mshr-smoke`` fails it on its cycle watchdog. M35 sets the row of every idle data bank of the reorder queue to all ones instead of zero. A bank is enabled only by a fill write, which takes the write address, or by a read of a lane that goes, which takes that lane's row, so the default row never reaches a RAM access. No proof was run for it, and it is waived with that reason in ``dv/mutants/waivers.tsv``.

When the translation counters of ``ctc_ctrl_stats`` joined its one counter array, M24 was run alone with ``scripts/mutants/run.sh`` against ``desc-unit``, which passed unmodified. Its line had moved to 161 and was followed, and the row was killed.

Rows that survived an earlier run are killed by checks added to their tests:

==== ============================================================================================
Id   Check
==== ============================================================================================
M12  With one slice, every request reaches slice 0 exactly once.
M40  Reads released by a walk answer leave while two other contexts each have a walk read picked in
     every clock (``xlate-ready-toggle``, run at the start of ``xlate-random-reset``).
M42  A miss waiting for a walk slot walks before a later miss of another page (``xlate-slot-order``,
     run at the start of ``xlate-random-reset``).
==== ============================================================================================

The checks added for M03 (``STATUS.COMMIT_HELD`` and a held version write in ``desc-unit``) and for M17 (``err_decode`` never pulsing more often than compressed misses were sent, in ``mshr-smoke``) stay in their tests, although their rows have left the table.

The L1 and slice testbenches were also run against the rows of the first draw, ``test-l1`` against M04 to M09 and ``test-l2`` against M13 to M21. They kill every row that the smoke tests kill, and M13 and M14 survive them as well. The rows keep the smoke tests, which are faster.

M22 cannot be killed by any test. Its line is in the generate branch for contexts at or above ``NUM_CTX``, so the shipped build (``NUM_CTX`` = 8) does not contain it. In a reduced build the words of an absent context are selected only when the address decodes to a present context, so a read of an absent WEIGHT word returns SLVERR with zero data and a write is refused, whatever the word holds. ``desc-unit-ctx4`` checks exactly this and M22 survives it. An eqy run on ``ctc_ctrl_regs`` with ``NUM_CTX`` = 4, comparing ports and registers only, proves the mutant equivalent, and the same run with M23 planted finds the difference. ``make mutants`` runs this proof from ``dv/mutants/M22.eqy`` whenever M22 survives its test, and counts the row as passed only when eqy finishes with PASS.

Translation unit rows
~~~~~~~~~~~~~~~~~~~~~

Like every other row, M38 to M45 are deliberate test bugs, planted only in copies under ``build/mutants``. They were first run on a shared 8-core machine with ``make -j2 mutant-base-xlate-random-reset mutant-M38 mutant-M39 ... mutant-M45`` on the testbench as it stood at the draw. After the two cases below were added, ``make -j2 mutants MUTANT_UNITS=xlate`` ran them again and printed ``mutants: 8 passed, 0 failed`` after 317 seconds of wall clock. The unmodified test passed both times, and a run with its build took 45 to 70 seconds. The seconds below are those of the second run. ``make mutants`` over every unit was not run with these rows.

==== ============================ ================ ======= ========= ========= =======
Id   Line                         Operator         Class   First run Second    Seconds
==== ============================ ================ ======= ========= ========= =======
M38  ``ctc_l2_xlate.v:372``       tie-enable       control killed    killed    70
M39  ``ctc_l2_xlate_walk.v:168``  swap-mux         data    killed    killed    62
M40  ``ctc_l2_xlate.v:145``       tie-enable       control survived  killed    63
M41  ``ctc_l2_xlate_walk.v:337``  const-off-by-one data    killed    killed    67
M42  ``ctc_l2_xlate_walk.v:202``  drop-not         control survived  killed    59
M43  ``ctc_l2_xlate_walk.v:210``  swap-mux         data    killed    killed    69
M44  ``ctc_l2_xlate_walk.v:394``  tie-enable       control killed    killed    70
M45  ``ctc_l2_xlate.v:433``       const-off-by-one data    killed    killed    50
==== ============================ ================ ======= ========= ========= =======

M38 never reports a failed read on ``m_fault``, so its entries never end, and the test fails when its final drain still finds 64 live entries after 40,000 clocks. That limit is counted in clocks, so the row is a kill. The other rows fail a check of the reference at once (a fault report, an address, a level-2 read without its level-1 read, or a missing ``walk_valid``) or a read that neither leaves nor fails within 20,000 clocks.

M40 keeps the turn of the port on the walk reads after the first lookup that is picked again, so a read released by a walk answer waits as long as any walk read waits to be picked. It survived each of the 23 tests of the unit's testbench at the draw. ``xlate-ready-toggle`` makes the queues of contexts 1 and 2 ready in alternate clocks after their level-1 reads have left, so that each level-2 read is picked in every clock in which its queue is ready and is never sent. The six reads of context 3 that its walk answer releases must then leave within 32 clocks. The unit releases them within 12 clocks, and the mutant holds them until the test gives up after 200 clocks.

M42 lets a miss start a walk only while misses of its context are queued for a slot. Every miss that finds a free slot goes through the queue first, which is slower but keeps the order, and a miss whose lookup falls in the clock in which a slot frees, while another miss is queued, takes that slot ahead of it. ``xlate-slot-order`` keeps both slots of context 3 busy with walks of 100 and 400 clocks, queues a miss of a third page, and takes a miss of a fourth page from 8 clocks before to 4 clocks after the first slot frees, one case per clock. The queued miss must walk first. The mutant survived each of the 23 tests of the testbench at the draw and fails this one at 1 clock after.

Both cases are also targets of their own, and the rows keep ``xlate-random-reset``, which now runs the two cases before its random traffic.
