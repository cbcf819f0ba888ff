Metadata cache
==============

``ctc_meta_cache`` holds the tile metadata of one L2 slice: 8 KiB in 32-byte lines, 16 sets of 16 ways. A line carries the 4-bit codes of 64 consecutive tiles of one surface. It is tagged with its address, slot and version, like an L2 line, and a lookup hits only when all three match. The MSHR file looks up every compressed miss beside its compare stage and installs the metadata lines that it reads from memory. The cache runs one operation per clock through a three-stage pipeline and never stalls.

Ports
-----

=================== === ============ ================================================================
Signal              Dir Width        Meaning
=================== === ============ ================================================================
enable              in  1            Block initialized
init_done           out 1            Shadow walk finished
cfg_part_mode       in  2            ``CONTROL.PART_MODE``
cfg_stereo_a        in  3            ``CONTROL.STEREO_A``
cfg_stereo_b        in  3            ``CONTROL.STEREO_B``
cfg_way_mask        in  8 x 16       ``WAY_MASK`` of each context
bcast_valid         in  1            Commit broadcast
bcast_slot          in  10
bcast_desc          in  128          Only ``CTC_DESC_VERSION`` is used
s_look_valid        in  1            Lookup of a compressed miss, never refused
s_look_line         in  35           Metadata line address (byte address bits 39:5)
s_look_slot         in  10
s_look_version      in  8
s_look_nibble       in  6            Code position in the line, ``{addr[4:0], nibble}``
m_look_valid        out 1            Three clocks after ``s_look_valid``: the lookup was performed
m_look_hit          out 1            The line was present
m_look_code         out 4            The code, valid with ``m_look_hit``
s_inst_valid        in  1            Install of a line read from memory
s_inst_ready        out 1            High whenever the cache runs
s_inst_line         in  35
s_inst_slot         in  10
s_inst_version      in  8
s_inst_ctx          in  3            Context whose allocation mask applies
s_inst_data         in  256          The metadata line
s_inst_tag          in  3            Returned with the answer
m_inst_done_valid   out 1            Three clocks after the install: written, skipped or refused
m_inst_done_tag     out 3
sweep_valid         in  1            Sweep step from the scrubber
sweep_ready         out 1
sweep_index         in  11           Metadata line ``sweep_index[7:0]`` when ``sweep_index[10:8]`` is 0
=================== === ============ ================================================================

Storage
-------

================== ======================= ======================= =================================
Array              Size                    Wrapper                 ASAP7 macros
================== ======================= ======================= =================================
Tags               32 x 784 (16 rows used) ``ctc_ram_1r1w``        18 x ``fakeregfile_32x46``
Way state          16 x 64                 flops                   none
Data               256 x 256               ``ctc_ram_1r1w``        8 x ``fakeregfile_128x64``
Version shadow     2 copies of 128 x 64    ``ctc_l2_tag_shadow``   2 x ``fakeregfile_128x64``
================== ======================= ======================= =================================

The data array is a 1R1W register file because a lookup reads it in the same clock that an install two operations ahead writes it. The tag wrapper has no 16-row geometry, so the tags take the 32-row register file with the upper half unused.

The set of a line is ``line[3:0] ^ slot[3:0]``, with ``line`` the 35-bit line address, so that the first lines of surfaces whose metadata bases are 4 KiB aligned do not all share one set. A way stores ``line[34:4]``, the slot and the version (49 bits). Way ``w`` occupies bits ``[49*w +: 49]`` of a tag word. The way state holds a valid bit, a stale bit and a 2-bit RRPV per way, in the same layout as the L2 tags. The data row of a line is ``{set, way}``.

Pipeline
--------

======= ==================================================================================
Stage   Work
======= ==================================================================================
Issue   An install is taken if one is offered, else a metadata sweep step or a lookup
        (see Sweep).
        The tag row of the set is read.
Compare The tag word is taken, with the write of the previous clock forwarded, and the 16
        ways are compared on address and slot, and on version. A sweep step reads the
        shadow version of the slot held by its way.
Write   The state word is read from the flops and the compare result of the way written in
        the previous clock is replaced by a compare with its new tag. Hit, stale marks,
        victim and the new tag and state words are decided and written. A hit reads the
        data row, an install writes it.
======= ==================================================================================

``m_look_*`` and ``m_inst_done_*`` are registered one clock after Write, three clocks after Issue. The code is selected from the data row in that clock. The result equals running the operations one at a time in issue order, because a write reaches each of the two operations behind it, at Compare or at Write.

A lookup that loses the issue slot to an install or a sweep step returns ``m_look_valid`` low. The MSHR file treats it as a miss, which costs at most one extra metadata read, because an install in the same clock is usually the line being looked for and the MSHR file finds that line among its lines in flight.

Lookups and installs
--------------------

A lookup hits a valid way whose address, slot and version equal the request's. A hit sets the way's RRPV to 0. The MSHR file sends no lookup for an outdated miss. Every lookup and every live install marks stale each valid way with the same address and slot and another version.

An install is skipped when the line is already present. It is refused, and writes nothing, when its allocation mask is empty or when a broadcast of its slot was applied in the two clocks before it was issued or while it is in the pipeline. The broadcast check keeps a line of an old version from being created after the commit's B response, because the MSHR file stops sending installs of a slot one clock after the broadcast reaches it. Otherwise the victim is chosen inside the mask exactly as in the L2 tags: the lowest invalid way, then the lowest stale way, then the lowest way at the largest RRPV after aging the mask. The new line gets RRPV 2. The allocation mask follows the partition mode and the way masks, so a context that streams compressed tiles in its own ways cannot evict the metadata of a context with other ways.

Sweep
-----

A sweep step with ``sweep_index[10:8]`` equal to 0 names metadata line ``sweep_index[7:0]``, set ``[3:0]`` and way ``[7:4]``. At Write the line is invalidated when it is valid and its version differs from the shadow version of its slot. The shadow is read at Compare, and a broadcast of the same slot that lands at Compare or Write replaces the value read. A step whose way was written by the install one clock ahead judges the installed line, whose slot is not the one read at Compare. The line's own version stands for its shadow, because the install was refused under any broadcast of its slot applied before its write, and a broadcast of that slot that lands at Write replaces it as usual. Other steps are taken and do nothing. Every accepted step has written its result three clocks after it was taken.

A metadata step takes the slot whenever no install and no lookup is offered. When a lookup is offered, the step takes the slot unless the previous slot that a step took from a lookup has not yet been followed by a lookup, which ``sweep_yield_reg`` records. At most every other lookup offered while steps wait is therefore lost. ``sweep_ready`` is low in a clock that takes an install, and for a metadata step in a clock that it leaves to a lookup, so a step is refused in at most one clock without an install.

Initialization
--------------

The way state is cleared by reset. The shadow is cleared by a walk of 128 clocks after reset, and ``init_done`` rises after the walk. No operation is taken before ``enable`` and ``init_done`` are both high.

Checks
------

The bound checker ``ctc_meta_cache_chk`` asserts one operation per clock, none before initialization, install priority, the fixed latency of lookups and installs, a single valid copy of every line, and that installs land inside the allocation mask and only when the line is absent.
