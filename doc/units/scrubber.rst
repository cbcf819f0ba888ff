Version scrubber
================

``ctc_scrubber`` keeps three versions for every descriptor slot and uses them to decide when a VERSION write may be committed. The current version ``c`` is the last version acknowledged for the slot. The oldest version ``o`` is the oldest that a resident L1 line, L2 line or metadata line of the slot may carry. The snapshot ``s`` is the value of ``c`` at the last walk of the slot. Resident lines of a slot carry versions in the circular interval from ``o`` to ``c``. A version write of ``n`` that differs from ``c`` and lies in that interval would make old lines hit again, so it is held through ``commit_hold`` of the descriptor table until background passes have shrunk the interval to ``c`` alone.

The ports are exactly those of the architecture manual (Scrubber). The unit has two further parameters, ``SWEEP_STEPS`` (default ```CTC_SWEEP_STEPS``, 2,048) and ``GAP_CLOCKS`` (default 8), so that the formal proof can run with short passes. The other parameters default to the shipped sizes (``NUM_L1`` 8, ``NUM_SLICE`` 4, ``NUM_SLOT`` 1,024, ``VER_W`` 8).

Records
-------

Each slot has one record in a 1,024 x 25 RAM behind ``ctc_ram_1r1w`` (eight ``fakeregfile_128x64`` macros under ASAP7).

===== ======== ================================================================
Bits  Field    Meaning
===== ======== ================================================================
7:0   current  ``c``, taken from the acknowledge of every version write
15:8  oldest   ``o``
23:16 snapshot ``s``
24    used     The slot has been committed since reset
===== ======== ================================================================

After reset an initialization walk writes a zero record into one slot per clock, and ``init_done`` rises 1,024 clocks after reset ends. No line of a slot can be resident before its first commit, because its descriptor is all zero and therefore disabled. The first commit of a slot therefore sets ``c``, ``o`` and ``s`` all to the committed version and sets ``used``. Later commits change ``c`` alone.

The record port serves one operation per clock in this priority:

======== ==================== ============================================================
Priority Operation            Record change
======== ==================== ============================================================
1        L1 sweep answer      none, ``c`` of the answered slot is compared
2        Commit               ``c`` set to the acknowledged version
3        Write check          none, the pending write is compared with ``o`` and ``c``
4        Walk step            ``o`` set to ``s``, then ``s`` set to ``c``
======== ==================== ============================================================

Each operation reads its record in one clock, and a commit or walk step writes it back in the next. The record written in the previous clock is forwarded to a read of the same slot, because the RAM returns the old contents for a read of the address written in the same clock. An L1 answer always gets the port in the clock it arrives. A sweep step or walk step is not started while a commit or a write check waits, so the port is free for them at most two clocks later, once the answers of the sweep steps already started have been compared.

Passes
------

A pass is a walk over all 1,024 slots followed by a sweep over 2,048 indices and a gap of 8 clocks. A step is one slot of the walk or one index of the sweep. Steps are paced by a credit counter that gains ``SCRUB_RATE`` every clock and spends 256 per step, so the unit takes ``SCRUB_RATE`` steps per 256 clocks (16 at reset, one step every 16 clocks). While a write is held it takes one step every clock. The gap counts clocks, not steps.

The walk sets ``o`` to ``s`` and ``s`` to ``c`` for every slot in turn. Sweep index ``i`` goes to every slice as ``m_slice_sweep_index`` and to L1 number ``i[10:8]`` as line ``i[7:0]``, so each L1 line, L2 line and metadata line is visited once per sweep. The index is held on ``m_slice_sweep_valid`` of each slice until that slice has taken it, and the next index is offered in the clock after the last slice takes the current one. An L1 answers one clock after the request. The scrubber reads ``c`` of the answered slot in that clock and, when the line's tag is valid and its version differs from ``c``, sends ``m_l1_inv`` two clocks later with the slot and version of the answer. The L1 clears the line only if it still holds that slot and version. The slices compare against their own version shadows.

The gap starts once the last index has been taken by every slice. It covers the 8 clocks in which a slice may still write the result of an accepted step and the three clocks of the last L1 invalidate, so every line of a version older than ``s`` is gone when the next walk moves ``o`` to ``s``. Texture responses are never waited for, so a texture unit that holds its response ready low does not stop a pass.

A slice takes a step in the clock it is offered unless it takes an install in that clock or leaves the slot to a lookup, and it leaves at most one slot of each step to lookups (see the L2 tag and metadata cache manuals). At full rate a pass therefore takes at most 1,024 walk clocks, 2 x 2,048 sweep clocks and 8 gap clocks, 5,128 clocks in all, plus the clocks in which a slice installs while a step waits for it and the clocks in which a commit or a write check takes the record port. With no lookup waiting in any slice it takes 3,080 clocks. The L1s read their tags for a sweep request from the tag flops through a port of their own and never refuse one, so L1 lookups are not delayed by the sweep.

Version writes
--------------

The descriptor table shows a version write on ``pending_valid`` from the clock after it is taken until it issues its commit read, and it commits only while ``commit_hold`` is low. The scrubber raises ``commit_hold`` as long as ``pending_valid`` is high and the write has not been found clear.

============ ===============================================================================
State        Meaning
============ ===============================================================================
Idle         No write seen. A write on ``pending_valid`` takes the record port for its check.
Read         The record of the pending slot is being read.
Held         The write aliases. Passes run at full rate.
Clear        The write may commit. The state returns to Idle when ``pending_valid`` falls.
============ ===============================================================================

The check compares ``pending_version`` with the record. A write aliases when the slot is used, ``pending_version`` differs from ``c``, and it lies in the circular interval from ``o`` to ``c``. The check reads the record in the first clock in which no L1 answer is due and no commit waits, compares it in the next clock, and leaves Read in the clock after. No sweep step is started once the write waits, so at most two answers can come first, those of the steps started in the two clocks before ``pending_valid`` rose. At most one commit can wait, that of the previous version write, because ``ctc_ctrl`` keeps one descriptor write in flight. The record is therefore read at most three clocks after ``pending_valid`` rises, and a write that does not alias goes to Clear with ``commit_hold`` falling two to five clocks after ``pending_valid`` rises. ``STATUS.COMMIT_HELD`` reads 1 during those clocks, as it does for every version write that waits on the scrubber.

A write that aliases is held. The scrubber keeps a copy of ``o`` and ``c`` of the held slot and updates ``o`` when the walk passes the slot. No other commit can arrive while the write waits, because ``ctc_ctrl`` keeps one descriptor write in flight, so ``c`` does not change. The write is released when the copy of ``o`` equals ``c`` and no L1 reports a miss of the old epoch. The first walk of the slot after the hold sets ``o`` to ``s`` and ``s`` to ``c``, and the second sets ``o`` to ``c``. That second walk comes at most two passes after the walk that preceded the check.

Note that the write must wait for the interval to shrink to ``c`` alone, as the interface specification requires, and not merely until ``pending_version`` has left it. Lines of the versions between ``o`` and ``c`` may still be resident when the held version leaves the interval, and the interval from ``o`` to the new ``c`` would then also span versions that no line carries.

The miss epoch is a single bit driven to every L1, which tags each miss with it. On entering Held the scrubber flips ``epoch``, and the misses outstanding at that moment are exactly those of the old epoch. ``epoch_pending`` of each L1 is registered, and the scrubber waits two clocks after the flip before it trusts the registered value, so a miss allocated in the clock of the flip is counted. The release also needs no L1 to report a pending miss of the old epoch. A held write is therefore committed at most two full-rate passes after it is held, plus up to 5 clocks before it enters Held and 3 clocks from the second walk of its slot to the release. The interface specification states this as 10,264 clocks (two passes of 5,128 clocks and 8 clocks), plus the install clocks of the passes and the time the outstanding misses take to return.

A write shown on ``pending_valid`` before ``enable`` rises is held until the record clearing walk has ended and is then checked. In the block this cannot happen, because the descriptor table takes no write during the walk.

A version write with ``wstrb[0]`` clear keeps the committed version. The descriptor table does not show it on ``pending_valid`` and does not apply ``commit_hold`` to it.

Commits
-------

``commit_done`` is a one-clock pulse with ``m_dwr_done`` of a version write, one clock before its B response. Every slice shadow holds the new descriptor by then, and the L1 descriptor caches write it in the first clock of B, so L1 lookups see it from the clock after B. The scrubber registers the slot and version, so the commit waits for the record port from B on. Its record is read in B at the earliest and written in the next clock, and a read in that clock is forwarded the new record, so the scrubber uses the new ``c`` from the same clock as the L1 lookups, or later while sweep answers hold the port. Taking the new ``c`` any earlier would let an L1 that has not applied the broadcast allocate a line of the old version after a walk had already moved past it (counterexample V2 of the protocol models).

Verification
------------

The bound checker ``dv/checkers/ctc_scrubber_chk.sv`` is compiled into every top-level test and into the unit testbench in ``dv/scrub``. The formal proof of the aliasing rule is described in the formal verification manual. Assertions that look back one clock are checked from the second clock after a reset, and ``l1_inv_matches_answer`` from the third, because a reset of one clock clears the scrubber and the L1s together.

====================== ===========================================================================
Assertion              Statement
====================== ===========================================================================
slice_valid_held       A sweep step stays offered to a slice until taken, with its index stable
l1_answer_next_clock   Every L1 answers a sweep request in the next clock and at no other time
l1_inv_matches_answer  An invalidate carries the slot and version of a valid answer two clocks
                       earlier
init_quiet             Nothing is swept before the records are cleared
walk_after_gap         A walk step comes at least 8 clocks after the last slice step was taken
check_waits_three      A write waits at most three clocks for the record port once the records are
                       cleared and ``enable`` is high
commit_only_clear      A write is committed only after its check found it clear
release_when_closed    A held write is released only when its copy of ``o`` equals ``c`` and no
                       L1 reports a miss of the old epoch
held_only_aliasing     A write is held only when it aliases
epoch_flips_on_hold    ``epoch`` changes only when a write is held
commit_single          A commit is never reported while the previous one waits for the port
commit_not_before_l1   No commit record is written in the clock of ``commit_done`` or in the
                       next one, the clock in which the L1s apply the broadcast
resident_in_interval   Every valid L1 line that a sweep finds, of a slot with no version write in
                       progress, belongs to a used slot and carries a version between ``o`` and
                       ``c``
pass_bound             A pass that ran at full rate throughout took at most 5,128 clocks, not
                       counting the second and later clocks in which a step waits for a slice
hold_bound             A write is held at most 10,264 clocks, not counting clocks in which an L1
                       reports a miss of the old epoch or the second and later clocks in which a
                       step waits for a slice
====================== ===========================================================================

The checker counts the first clock in which a step waits for a slice and leaves out the later ones. ``ctc_l2_sweep_chk`` asserts that a slice refuses a step in at most one clock without an install, so the clocks left out are install clocks, as the interface specification allows.

Both ends of the check window are asserted by ``ctc_latency_chk``, which is bound to ``ctc_scrubber`` in the top-level, ``scrub-small``, ``scrub-shipped`` and ``scrub-smoke`` builds. ``check_not_before_two`` requires ``commit_hold`` high in the first two clocks of a version write on ``pending_valid``, and ``check_within_five`` requires it low from the fifth clock after ``pending_valid`` rose unless the write is held. The clocks are counted only while ``init_done`` and ``enable`` are high. On the RTL of ``fdcb49e`` no assertion failed in those four targets, ``top-versions`` or ``top-scrub-reset``, and ``scrub-small`` reaches both ends: with either bound moved one clock inward the checker fails in that target. ``check_waits_three`` bounds the wait for the record port, and the unit testbench also fails a write that cannot alias when ``commit_hold`` is still high 5 clocks after ``pending_valid`` rose. A copy of the ``scrub-small`` testbench that counted these clocks for every such write found 2 clocks for 353 writes, 3 for 14, 4 for 99 and 5 for one, on the RTL of ``2687b6a``.

The top-level tests exercise the scrubber with the sweep ports of the L1s and slices connected. The figures are from the run of ``make -j6 ci`` on ``2687b6a``, the final RTL, in which all four targets passed (verification manual, Versions and partitions).

==================== ===========================================================================
Target               Result
==================== ===========================================================================
top-wrap             A version write that returns to the version of resident lines after 256
                     bumps at ``SCRUB_RATE`` 1 is held, ``STATUS.COMMIT_HELD`` reads 1, and the
                     write is answered within the hold bound plus 1,024 clocks. Quads then
                     return the new contents.
top-wrap-traffic     Seven held writes under traffic from every texture port. The longest was
                     held 7,203 clocks against an allowance of 11,656 clocks, which is the hold
                     bound plus the clocks its outstanding misses took to return and 64 clocks
                     of write path.
top-throughput-scrub 4.000 lookups per clock on every L1 with a pass at the reset rate
                     completed during the trace (target 3.80)
top-versions         Commits racing traffic, repeated until at least 50 quads were accepted
                     within 4 clocks of a B response, with the check of every version write
==================== ===========================================================================
