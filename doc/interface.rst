Copan-TC interface specification
================================

Copan-TC is a read-only, two-level texture cache. Eight texture ports each present one quad of up to four texel coordinates per clock and receive, in request order, the 64-byte sector that holds each texel. Behind the ports sit eight 32 KiB L1 caches, a crossbar, and a 1 MiB L2 in four slices, each slice with its own AXI4 read master. Surfaces are described by 1,024 descriptor slots written over AXI4-Lite. A slot carries an 8-bit version, and every cached line is tagged with the version under which it was fetched, so software replaces a surface by writing a new version and never flushes the cache.

This document is the contract at the ports and registers. It is written so that the block can be verified from it alone. Internal structure is described in the architecture manual.

Clocking and reset
------------------

The block has one clock, ``clk``, with a target frequency of 320 MHz, and one synchronous, active-low reset, ``rst_n``. All ports are sampled on the rising edge of ``clk``. There is no other clock domain, so a reset always resets the whole block, and the AXI4 memory peers, the AXI4-Lite master and the texture units must be reset together with it.

From the first rising edge of ``clk`` with ``rst_n`` low, every ``valid`` and ``ready`` output is low and ``irq`` is low. The L1 tags are cleared by reset itself. After ``rst_n`` rises the block runs an initialization walk that clears every L2 tag, every metadata tag, every descriptor slot and every scrubber record. During the walk every ready output stays low. The walk ends at most 2,048 clocks after ``rst_n`` rises, after which ``STATUS.INIT_DONE`` reads 1 and the ports accept transfers. A transfer offered in the first clock after the walk ends is accepted under the normal rules.

A reset asserted during traffic abandons every request in flight. No texture response, AXI4-Lite response or AXI4 read is produced for work accepted before the reset, and all registers return to their reset values. Memory contents outside the block are not affected.

Top-level ports
---------------

Vectors of the eight texture ports are indexed by port number ``k`` (0 to 7) and those of the four memory ports by slice number ``p`` (0 to 3). A per-port field of width ``w`` occupies bits ``[k*w +: w]`` of its vector.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

======== ========= ===== ======================================================
Port     Direction Width Description
======== ========= ===== ======================================================
clk      input     1     Clock
rst_n    input     1     Synchronous reset, active low
irq      output    1     Level interrupt, ``|(ERR_STATUS & ERR_IRQ_EN)``
======== ========= ===== ======================================================

Texture request ports
~~~~~~~~~~~~~~~~~~~~~

=========================== ========= ========= ===============================================
Port                        Direction Width     Description
=========================== ========= ========= ===============================================
s_tex_req_valid             input     8         Quad offered on port k
s_tex_req_ready             output    8         Quad accepted when valid and ready are high
s_tex_req_slot              input     8 x 10    Descriptor slot
s_tex_req_lane_valid        input     8 x 4     Lanes that carry a coordinate
s_tex_req_x                 input     8 x 64    Lane i texel column in bits ``[16*i +: 16]``
s_tex_req_y                 input     8 x 64    Lane i texel row in bits ``[16*i +: 16]``
=========================== ========= ========= ===============================================

Texture response ports
~~~~~~~~~~~~~~~~~~~~~~

=========================== ========= ========= ===============================================
Port                        Direction Width     Description
=========================== ========= ========= ===============================================
m_tex_rsp_valid             output    8         Response on port k
m_tex_rsp_ready             input     8         Response taken when valid and ready are high
m_tex_rsp_lane_valid        output    8 x 4     Copy of the request's lane_valid
m_tex_rsp_lane_error        output    8 x 4     Lane completed with an error
m_tex_rsp_data              output    8 x 2048  Lane i sector in bits ``[512*i +: 512]``
=========================== ========= ========= ===============================================

Byte ``b`` (0 to 63) of a lane's sector is placed in bits ``[8*b +: 8]`` of that lane's data.

AXI4-Lite configuration port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The configuration port is an AXI4-Lite slave with a 16-bit address and 32-bit data. It carries ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr[15:0]``, ``s_axil_awprot[2:0]``, ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_wdata[31:0]``, ``s_axil_wstrb[3:0]``, ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp[1:0]``, ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr[15:0]``, ``s_axil_arprot[2:0]``, ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata[31:0]`` and ``s_axil_rresp[1:0]``. The protection inputs are ignored.

AXI4 memory ports
~~~~~~~~~~~~~~~~~

Each slice has a read-only AXI4 master. The vectors below hold four ports.

=========================== ========= ========= ===============================================
Port                        Direction Width     Description
=========================== ========= ========= ===============================================
m_axi_arvalid               output    4         Read address valid
m_axi_arready               input     4         Read address ready
m_axi_arid                  output    4 x 6     Read ID, the MSHR entry index
m_axi_araddr                output    4 x 40    Byte address, 32-byte aligned
m_axi_arlen                 output    4 x 8     Beats minus one (0 to 7)
m_axi_arsize                output    4 x 3     Always 5 (32 bytes)
m_axi_arburst               output    4 x 2     Always INCR (1)
m_axi_arcache               output    4 x 4     Always 4'b0011
m_axi_arprot                output    4 x 3     Always 0
m_axi_rvalid                input     4         Read data valid
m_axi_rready                output    4         Read data ready
m_axi_rid                   input     4 x 6     Read data ID
m_axi_rdata                 input     4 x 256   Read data beat
m_axi_rresp                 input     4 x 2     Read response
m_axi_rlast                 input     4         Last beat of a burst
=========================== ========= ========= ===============================================

Handshake rules
~~~~~~~~~~~~~~~

Every valid/ready pair follows the AXI rules on both sides. Once a valid output is asserted it stays asserted, with its payload unchanged, until the transfer completes. The block never makes a ready output depend combinationally on the valid input of the same channel. Inputs must follow the same rules, and the behaviour of the block is undefined if they do not.

Surface layout
--------------

A surface is a two-dimensional array of texels of 1, 2, 4 or 8 bytes (``t`` bytes). It is stored in tiles of 256 bytes, each 32 bytes wide and 8 rows high, so a tile holds ``32/t`` by 8 texels. Tiles are laid out row by row. The base address is 4 KiB aligned and the pitch, the distance between two rows of tiles, is a multiple of 512 bytes.

For a lane at texel coordinates ``(x, y)``:

================ ============================================================
Quantity         Value
================ ============================================================
byte column      ``bx = x * t``
tile column      ``tx = bx >> 5``
tile row         ``ty = y >> 3``
tile offset      ``offset = ty * pitch + tx * 256``
tile address     ``tile = base + offset`` (modulo 2\ :sup:`40`)
line             ``line = (y >> 2) & 1``
sector half      ``half = (bx >> 4) & 1``
sector address   ``tile + line * 128 + half * 64``
texel in sector  byte ``(y & 3) * 16 + (bx & 15)``
================ ============================================================

A tile therefore holds two 128-byte lines (tile rows 0 to 3 and 4 to 7), and each line holds two 64-byte sectors (the left and right 16 bytes of each row). Inside a tile the bytes are sector-major: the byte at tile row ``r`` and byte column ``c`` is at ``line * 128 + half * 64 + (r & 3) * 16 + (c & 15)``. The lane's response is the whole 64-byte sector at the sector address, in this order.

The L1 bank of a line is address bits [8:7], which equal ``{tx[0], line}`` because the base and pitch are aligned. The L2 slice of a tile is the XOR of the sixteen 2-bit groups of the tile address bits [39:8]:

.. code-block:: text

   slice = A[9:8] ^ A[11:10] ^ A[13:12] ^ ... ^ A[39:38]

Both lines of a tile therefore always reach the same slice.

Tile metadata, 4 bits per tile, is stored at byte ``meta_base + (offset >> 9)``, in the low nibble (bits 3:0) when ``(offset >> 8) & 1`` is 0 and in the high nibble (bits 7:4) otherwise.

Texture requests and responses
------------------------------

A quad names one slot and up to four lanes. Each valid lane is looked up independently, and lanes that fall in the same sector are served by one lookup. A quad with no valid lane is accepted and answered with ``lane_valid`` zero. Each texture port returns exactly one response per accepted quad, in the order the quads were accepted, with ``lane_valid`` equal to that of the request. Ordering between different ports is free.

The data of a valid lane without error is the sector described above, decoded under the quad's descriptor (see Versions). The data of an invalid lane, or of a lane with ``lane_error`` set, is unspecified. ``lane_error`` is 0 for every invalid lane.

A lane completes with an error when:

* its slot is not enabled,
* its descriptor selects compression with a texel size other than 4 bytes,
* the tile's metadata code is reserved (9 to 15), or its payload does not fit its code,
* a memory read that its data depends on returned SLVERR or DECERR,
* the translation of its tile address faulted (see Address translation).

The first two are detected before any memory access, and the lane causes no memory read. Each error sets its bit in ``ERR_STATUS`` no later than the clock in which the first response that carries it is valid, and a read, metadata-read or walk error at most 4 clocks after the beat that carried it.

Each port accepts one quad per clock when the quad's descriptor is held in the port's descriptor cache, the quad's lines fall in distinct L1 banks or share lines, every lane hits, and responses are taken. A quad whose lanes need two different lines of one bank takes one extra clock for each extra line.

Descriptors
-----------

Fields
~~~~~~

================ ======= =======================================================
Field            Bits    Meaning
================ ======= =======================================================
enable           1       Slot may be sampled
base             40      Surface base address, 4 KiB aligned
pitch            16      Distance between tile rows, in units of 512 bytes
texel size       2       log2 of the texel size in bytes (0 to 3)
compression      1       0 raw, 1 lossless format
metadata base    40      Metadata base address, 4 KiB aligned
context          3       Client context, 0 to 7
clear value      32      Texel value of constant tiles
version          8       Version number, compared on every lookup
================ ======= =======================================================

Register words of a slot
~~~~~~~~~~~~~~~~~~~~~~~~

Slot ``s`` occupies eight words at ``0x8000 + 32*s``.

====== ========== ===================================================================
Offset Name       Bits
====== ========== ===================================================================
0x00   BASE_LO    [31:12] base address bits 31:12, [11:0] read as zero
0x04   BASE_HI    [7:0] base address bits 39:32
0x08   PITCH      [15:0] pitch in 512-byte units
0x0C   FORMAT     [0] enable, [2:1] texel size, [4] compression, [10:8] context
0x10   META_LO    [31:12] metadata base bits 31:12
0x14   META_HI    [7:0] metadata base bits 39:32
0x18   CLEAR      [31:0] clear value
0x1C   VERSION    [7:0] version, writing this word commits the slot
====== ========== ===================================================================

Bits not listed read as zero and are ignored on write. Reads return the committed descriptor, never staged values.

Staging and commit
~~~~~~~~~~~~~~~~~~

Writes to words 0x00 to 0x18 are staged in a single staging buffer that belongs to one slot at a time. A staged write to slot ``s`` is accepted (OKAY) when the buffer is empty or already belongs to ``s``, and the buffer then belongs to ``s``. A staged write to another slot while the buffer holds staged words returns SLVERR, has no effect, and sets ``ERR_STATUS.CONFIG``.

A write to the VERSION word of slot ``s`` commits. The new descriptor of ``s`` is its committed descriptor with every word staged for ``s`` replaced and the version taken from ``wdata[7:0]`` (kept unchanged when ``wstrb[0]`` is clear). The staging buffer is emptied if it belonged to ``s``. A version write to a slot that does not own the buffer commits the version alone and leaves the buffer untouched. Byte strobes apply to every word, and a byte whose strobe is clear keeps its staged or committed value. A staged write with every strobe clear still stages its word and takes the buffer.

A commit is atomic: every request sees either the old descriptor or the new one as a whole, never a mix.

Versions
--------

Ordering point
~~~~~~~~~~~~~~

The B response of a VERSION write is the ordering point of its commit. Let ``B`` be the first clock in which ``s_axil_bvalid`` of that write is high, and let a quad be accepted in clock ``t`` when ``s_tex_req_valid`` and ``s_tex_req_ready`` are both high in clock ``t``. A quad accepted in clock ``t`` uses the descriptor of its slot left by the last commit whose ``B`` is at most ``t``, or the descriptor left by reset when there is none. So a quad accepted in clock ``B`` or later uses the new descriptor, and a quad accepted in clock ``B - 1`` or earlier uses the old one, however long it waits before it is looked up and however many later commits of its slot pass while it waits. There is no window in which either descriptor may be used. Each quad uses one descriptor for all its lanes, and the response data is the decode of the surface under that descriptor, with the surface memory read as stated below.

Every slice holds the new descriptor before ``B``, so a miss of a quad that uses the old descriptor reaches its slice as an outdated request (see Outdated quads). No commit waits for texture traffic: a texture port that holds ``m_tex_rsp_ready`` low, or a quad that waits for its descriptor, never delays the B response of a VERSION write.

After reset every slot holds the descriptor left by the initialization walk, whose enable bit is 0, and no quad is held across the reset.

Software must change the memory of a surface only while no request of the slot is outstanding under any version, and must then commit a new version before it samples the new contents. The version protocol model shows that the weaker rule, no request under the current version only, lets a request of an older version read the new contents, which no hardware can prevent. A version write whose value equals the current one still commits, but software must not use it to change base, pitch, texel size, compression, metadata base or clear value, because lines fetched under the old layout would remain valid.

Outdated quads
~~~~~~~~~~~~~~

A quad is outdated when a commit of its slot has its ``B`` after the clock in which the quad was accepted and while the quad still waits for its lookup in the tags of its L1. Such a quad uses the old descriptor, as stated above. An outdated quad still returns data under that descriptor, but it does not use or create shared state. Its lanes never hit in the L1. Its sectors are fetched into L1 lines that stay invisible to other lookups, and at the slice its requests neither hit, nor merge with other requests, nor install lines. This holds through any number of later commits of the slot, a wrap of the version included, so an old descriptor can never meet lines of a reused version.

Lines and misses
~~~~~~~~~~~~~~~~

An L1 or L2 lookup hits only a line whose address, slot and version all equal those of the request. A miss request carries the version of its quad. Requests merge in a slice only when slot, version and tile address are equal and neither is outdated.

Every slice keeps a version shadow of all slots, updated by each commit before its B response. An MSHR entry is outdated when its version differs from the shadow at allocation, or when a later commit of its slot reaches the slice. An outdated entry serves its own targets with the data it fetched but takes no further merges and installs nothing. A non-outdated entry installs each line of its tile unless a line with the same address, slot and version is already present. Consequently no line or metadata line carrying an old version is created after the B response of a commit.

Version reuse
~~~~~~~~~~~~~

Versions are 8 bits and wrap from 255 to 0. The scrubber keeps, per slot, the current version ``c`` and the oldest version ``o`` that may still be resident. Resident lines of a slot carry versions in the circular interval from ``o`` to ``c``. After reset no line of a slot can be resident until its first commit, so the first commit of a slot sets both ``o`` and ``c`` to the committed version, and later commits change ``c``. A VERSION write of ``n`` aliases when ``n`` differs from ``c`` and lies in that interval. An aliasing write is held: its B response is withheld, and the AXI4-Lite write channel takes at most two further address and data transfers, which wait behind it, until the interval has shrunk to ``c`` alone and every miss that was outstanding in any L1 when the write was held has returned. The write is then committed as usual. While a write is held the scrubber offers a sweep step to every slice in every clock, and a slice gives lookups at least every other issue slot that they can use (see Progress bound). A pass then takes at most 1,024 walk clocks, 2,048 steps of at most two clocks each and a gap of 8 clocks, that is 5,128 clocks, plus the clocks in which a slice takes an install while a step waits for it. A held write is answered at most 10,264 clocks after it is held (two passes, 5 clocks for the check and 3 for the release), plus those install clocks and the time its outstanding misses take to return. ``STATUS.COMMIT_HELD`` reads 1 while a write is held. Reads continue to be served while a write is held.

Every VERSION write with ``wstrb[0]`` set is checked against ``o`` and ``c`` before it commits. The check holds the write for two to five clocks, and ``STATUS.COMMIT_HELD`` reads 1 during them even when the write does not alias. The longest check comes when two L1 sweep answers and the record of the previous commit are served before it, and the commit must go first so that the check sees the version it made current. A VERSION write with ``wstrb[0]`` clear keeps the version and is never held.

Protocol rules
~~~~~~~~~~~~~~

The implementation keeps these rules, and the protocol models (``make model``) check the version protocol and the slice tag pipeline against the ones they model:

* Every slice shadow holds a committed version before its B response, and the L1 descriptor caches apply it in the first clock of B. The scrubber takes the version at B or later, never before the L1 descriptor caches.
* Broadcasts and descriptor refill answers reach each L1 in one stream, in the order in which the descriptor table accessed its record. A refill answer read before a commit's write is applied before that commit's broadcast, and one that carries the new descriptor is applied after it.
* While no version write of a slot is in progress, every resident L1 and L2 line of the slot carries a version in the circular interval from ``o`` to ``c``.
* A tag or way-state write of a set is visible to every later operation on that set over the whole distance from tag read to write, by forwarding or a stall.
* An MSHR allocation is visible to the CAM search of the next miss, and an entry stays visible until its installs are visible to every later lookup and every miss that matched it has merged.
* The install check and the sweep compare use the shadow in force when the tag is written.

Lossless format
---------------

Compression applies to 32-bit texels with four 8-bit channels, channel ``j`` being bits ``[8j +: 8]`` of the texel. The metadata code of a tile selects its encoding:

======= ========================================================== ==========
Code    Meaning                                                    Bytes read
======= ========================================================== ==========
0       Constant: every texel equals the descriptor's clear value  0
1 to 7  Coded payload at the tile address                          code x 32
8       Raw tile                                                   256
9 to 15 Reserved, decode error                                     0
======= ========================================================== ==========

A coded payload is a bit stream in which bit ``i`` is bit ``i & 7`` of byte ``i >> 3``. It begins with a 48-bit header:

============ ===============================================
Stream bits  Field
============ ===============================================
[8j +: 8]    base of channel j (j = 0 to 3)
[32+4j +: 4] residual width ``w_j`` of channel j, 0 to 8
============ ===============================================

From bit 48 the stream holds one residual group per texel, for the 64 texels in sector-major order (the texel at byte ``4k`` of the raw tile is texel ``k``). A group holds the residuals of channels 0, 1, 2 and 3 in that order, each ``w_j`` bits wide, least significant bit first. The value of channel ``j`` is ``(base_j + residual_j) mod 256``. A channel whose width is 0 equals its base.

A coded tile needs ``ceil((48 + 64 * (w_0 + w_1 + w_2 + w_3)) / 8)`` bytes. The encoder chooses code 8 whenever this exceeds 224 bytes, and otherwise the smallest code ``n`` with ``32n`` at least the size. A decoder reports a decode error when any width exceeds 8 or the size exceeds ``32 * code``. Bytes of the last beat beyond the payload are ignored. With this order every sector's bits end no later in the stream than that sector's raw bytes would end, so a coded fill does not wait longer for memory than a raw one.

Memory reads
------------

Each slice issues reads on its own AXI4 master. A read is an INCR burst of 32-byte beats under the ID of the MSHR entry that needs it:

* A raw tile is read as one 8-beat burst at the tile address.
* A coded tile with known code ``n`` is read as one ``n``-beat burst at the tile address.
* A constant tile is not read when its code is known from a resident metadata line.
* On a metadata miss, the 32-byte metadata line is read as a 1-beat burst at ``(meta_base + (offset >> 9))`` rounded down to 32 bytes, followed under the same ID by an 8-beat read of the whole tile.
* A metadata miss whose line is already being read in the slice for the same slot and version reads only the tile, as one 8-beat burst, and takes its code from that line when it arrives.
* With translation on for the context, a tile read whose page is not held in the slice waits for a walk, which reads one or two page table entries as 1-beat reads under the ID of the entry that started it (see Address translation).

A slice tracks up to eight metadata lines in flight. A miss that finds all eight in use, and a miss of an outdated request, reads its metadata line itself. A metadata line that is resident is normally not read again, but a lookup that meets a metadata install or a metadata sweep step in the same clock counts as a miss, so the line can be read twice. The data returned never depends on these choices. The tile read that follows a metadata miss is issued before the code is known, so it is made even when the code turns out to be 0 or reserved. Its data is then not used, but the entry still waits for its last beat, and an error on it fails the requests of the tile that have not been answered.

Reads never cross a 4 KiB boundary. An ID is issued again only after the last beat of every read previously issued under it has been received, page table reads included. Beats of different IDs may interleave in any order, as AXI4 allows, and are accepted. ``m_axi_rready`` is high whenever the block is out of reset and initialized.

An RRESP of SLVERR or DECERR on any beat of a data read fails the read: every request waiting on that tile and not yet answered completes with an error, nothing of the tile is installed, and ``ERR_STATUS.READ`` is set. Requests already answered keep their data. An error on a metadata read fails every entry waiting on that metadata line in the same way and sets ``ERR_STATUS.META_READ``. The entry and its ID are released only after the last beat of every read issued under the ID.

Each port holds at most ``BEAT_CAP`` beats outstanding (issued and not yet received), part of which is reserved for contexts with an MSHR floor (see Beat reserve).

Address translation
-------------------

Each context can read memory through a page table of its own. While ``XLATE[c].ENABLE`` is 1, the base of every slot of context ``c`` is a virtual address, and so is every tile address computed from it (see Surface layout). The metadata base stays physical, so metadata reads are never translated. Lines, tags, the slice hash and the merging of requests keep the virtual tile address, so lookups, hits and versions behave as without translation. Only the reads that a slice issues to memory for tiles are translated. While ENABLE is 0, tile addresses are physical.

Page table
~~~~~~~~~~

Virtual and physical addresses are 40 bits, and pages are 64 KiB. The table has two levels of 4,096 entries. Each entry is 8 bytes, stored little endian, and its bits not listed below are ignored.

======= ================= ================================================ ==========================================
Level   Index             Entry address                                    Entry bits
======= ================= ================================================ ==========================================
1       ``VA[39:28]``     ``table base + 8 * VA[39:28]``                   [0] VALID, [39:12] base of a level-2 table
2       ``VA[27:16]``     ``level-2 base + 8 * VA[27:16]``                 [0] VALID, [39:16] physical page
======= ================= ================================================ ==========================================

The table base is ``{XLATE_HI[c][7:0], XLATE[c][31:12], 12'b0}``. Table bases are 4 KiB aligned, and each table occupies 32 KiB. The physical address of a byte is ``{page[39:16], VA[15:0]}``. A tile never crosses a page, so each tile read needs one translation.

Walks
~~~~~

Each slice translates on its own and holds, per context, 8 page translations and one level-1 entry. A context's misses replace only its own translations. A tile read whose page is held leaves for the memory port one clock later than it would without translation. Otherwise the slice walks the table. The walk reads the level-1 entry, unless the slice holds the context's level-1 entry for ``VA[39:28]``, and then the level-2 entry. A walk read is a 1-beat read (``ARLEN`` 0) at the entry address with bits 4:0 cleared, and the entry is the 64-bit word at byte ``8 * addr[4:3]`` of the beat. The answer is held as a translation and releases every tile read waiting on the walk.

A walk issues its reads under the ID of the MSHR entry whose tile read started it, and charges them to that entry's context. They count against the beat cap, the context's token bucket and its share of the memory port, and each beat adds 32 to ``FILL_BYTES``. Under one ID the reads are issued in this order: the entry's metadata read, the walk reads, and the entry's tile read. The ID is not given to another entry until every walk read under it has returned, even when its entry has ended. A metadata read is never delayed by a walk, because the entry issues it before its tile read is translated.

Misses of one context on one page in one slice share one walk. Each context has two walks in flight per slice, and a tile read that finds both busy waits for one. Misses of the same page in different slices walk separately. A context's walks use only its own walk slots and translations, so they delay other contexts only through the shared memory port, as any of its reads do.

Faults
~~~~~~

A walk faults when it reads an entry with VALID 0, or when a walk read is answered with SLVERR or DECERR. The fault fails every tile read waiting on the walk: requests of the tile not yet answered complete with ``lane_error`` set, and nothing of the tile is installed. Requests already answered, for example from a constant metadata code, keep their data. An entry whose tile read faulted still receives its metadata read, so the entries waiting on that metadata line take their code from it. Faults are not remembered, and the next miss on the page walks again.

Each fault sets ``ERR_STATUS.XLATE`` and counts once in ``XLATE_FAULTS`` of its context, however many tile reads it fails. A walk read error does not set ``ERR_STATUS.READ``. ``XLATE_FAULT`` records the first fault. While its VALID bit is 0, a fault writes its context, its virtual page (``VA[39:16]``) and its kind, and sets VALID. A W1C write that clears ``ERR_STATUS.XLATE`` also clears VALID. A fault in the clock of that write is recorded and leaves both bits set. When faults occur in several slices in one clock, the one of the lowest slice number is recorded.

==== =================================
Kind Fault
==== =================================
0    Level-1 entry with VALID 0
1    Level-2 entry with VALID 0
2    SLVERR or DECERR on a walk read
==== =================================

Invalidation
~~~~~~~~~~~~

A slice keeps a translation until it is invalidated. A write to ``XLATE_INVAL`` invalidates every context whose bit is set in its mask. A write to ``XLATE`` or ``XLATE_HI`` of context ``c``, whatever its strobes and even when the value is unchanged, invalidates ``c`` in the same way, and the new enable bit and table base apply to every tile read that is passed on to the memory port after the write. When the write executes, every slice drops the translations and the level-1 entries of the named contexts and discards every walk of those contexts. A tile read of those contexts that the slice still holds, waiting for a walk, a walk slot or the memory port, is translated again.

The B response of the write is its ordering point. It is given once every tile read of the named contexts that was translated and passed on to the memory port before the write executed has received its last beat. From B on, for each named context:

* every tile read translated before the write has ended, so software may reuse the physical pages of the old mapping,
* every tile read issued uses a translation that a walk read from memory after the write executed,
* every fault reported comes from a walk that started after the write executed.

A tile read issued while translation was off for its context is not translated, and B does not wait for it. A write that turns translation on therefore gives no guarantee about the physical pages that the context read untranslated before it, and software must not reuse those pages before its own reads of them have been answered.

The write covers every change of a page table entry that is visible to the block's memory reads before the write executes. Changes made after that may be seen before B or not, and changes made without an invalidation may be seen by some reads and not by others until the next invalidation of the context. Page table reads of discarded walks may still be issued, and may return after B. Their answers are never used.

An invalidation removes no cache line. Lines keep their virtual addresses and remain valid whatever the mapping, so a remapping that changes what a surface reads is a change of its memory, and software follows the rule of Versions for it: no request of the slot outstanding, then a new version before the new contents are sampled. A remapping to a copy with the same contents needs only the invalidation.

A write to ``XLATE_INVAL`` with a mask of 0 is answered as any register write. Otherwise the B response comes at most ``XLATE_DRAIN_EXTRA`` clocks after the later of the clock in which the write executes and the last R beat of the tile reads that it waits for, and so at most ``P + L + XLATE_DRAIN_EXTRA`` clocks after the write executes. ``P`` is the time in which each memory port issues the tile reads of the named contexts that it holds when the write executes, each within the bound of Progress bound for the reads ahead of it and the time its context's token bucket needs to gain its beats. ``L`` is the longest memory latency of those reads, from the read address to the last beat. ``XLATE_DRAIN_EXTRA`` is a fixed number of clocks, given in the manual of ``ctc_l2_xlate``. While a write waits for its B, later writes wait behind it (the write channel takes at most two further address and data transfers), and reads are served.

Reset
~~~~~

Reset writes 0 to ``XLATE`` and ``XLATE_HI`` of every context, so translation is off and every tile address is physical. It clears every translation, walk and fault record, and walk reads in flight are abandoned with every other read (see Clocking and reset).

Quality of service
------------------

Partitioning
~~~~~~~~~~~~

``CONTROL.PART_MODE`` selects how L2 and metadata lines are allocated:

=========== ===== ==============================================================
Mode        Value Allocation
=========== ===== ==============================================================
shared      0     Every context may allocate in all 16 ways
partitioned 1     Context c allocates only in ``WAY_MASK[c]``
stereo      2     As partitioned, but contexts ``STEREO_A`` and ``STEREO_B`` both
                  allocate in the union of their masks
=========== ===== ==============================================================

Lines are hit wherever they reside, whatever the mode. A mask or mode write changes only later allocations: no line is moved or dropped. A context whose allocation mask is empty installs nothing and is served from the MSHR only. Allocations that are in the slice pipeline when a write's B response is given may use the old or new setting; allocations that start 8 clocks after it use the new one.

MSHR quotas and floors
~~~~~~~~~~~~~~~~~~~~~~

Each context c has a quota ``q[c]`` (1 to 64) and a floor ``f[c]`` (0 to ``q[c]``) of MSHR entries per slice. Let ``r[c] = max(f[c], 1)``. The sum of ``r`` over all contexts must be at most 64. A QUOTA or FLOOR write that would break either rule returns SLVERR, has no effect and sets ``ERR_STATUS.CONFIG``. With ``n[c]`` entries in use by c in a slice and ``F`` entries free, c may allocate when ``F > 0``, ``n[c] < q[c]``, and either ``n[c] < r[c]`` or ``F`` exceeds the sum over the other contexts d of ``max(0, r[d] - n[d])``. A context therefore always reaches at least one entry. A request that cannot allocate waits in its context's retry store in the slice. While a context has requests waiting, the slice reports it blocked to the crossbar, which stops sending that context's requests to that slice. Requests of other contexts that enter through other texture ports are not delayed by it. The miss requests of one texture port leave it in order, so a port whose quads mix contexts can hold a later request of another context, or for another slice, behind a request of a blocked context (head-of-line blocking within the port). Lowering a quota below the entries in use frees nothing and only stops allocation.

Weights and bandwidth
~~~~~~~~~~~~~~~~~~~~~

``WEIGHT[c]`` (1 to 15) drives two deficit-weighted round-robin arbiters: the crossbar's choice among contexts into each slice, charged in requests, and each memory port's choice among contexts, charged in beats. Each memory port also gates each context by a token bucket. The bucket gains ``TB_RATE[c] / 256`` beats of credit per clock up to ``TB_DEPTH[c]`` beats, and a read of ``n`` beats is issued only when the bucket holds at least ``n``, which it then loses. ``TB_RATE`` of 256 makes the bucket transparent. A bucket is empty in the first clock after reset and full from the second. The outstanding-beat cap counts a read's beats from the clock its address is issued, so the beats in flight never exceed ``BEAT_CAP``, and lowering the cap below the beats in flight stops issue until enough have returned. A port holds one issued read behind the read it offers on AR, so a read issued before a ``BEAT_CAP`` write takes effect can first be offered after that, in the clock after the read ahead of it is taken. The reset cap of 128 beats is the 32 lines in flight that a port needs at 400 ns of memory latency.

Beat reserve
~~~~~~~~~~~~

Part of each port's cap is reserved for the contexts that have an MSHR floor, in the same way as the floor reserves MSHR entries. While any context has a nonzero ``FLOOR``, the reserve is ``R = min(BEAT_CAP / 4, BEAT_CAP - 8)`` beats, rounded down, and otherwise it is 0. A context is counted as floored while its own ``FLOOR`` is nonzero. Each floored context c owns the part ``p[c] = floor(floor(R * floor(1024 / S)) * FLOOR[c] / 1024)`` of the reserve, where ``S`` is the sum of the ``FLOOR`` values. A context without a floor owns nothing. With the reset cap, ``R`` is 32 beats, and a compositor with ``FLOOR`` 16 beside a context with ``FLOOR`` 1 owns 30 beats against 1.

At each port a context holds the larger of its own beats in flight and its part.

=============== ============================================================================
Reads of        Issued when
=============== ============================================================================
any context     the beats in flight plus the read's beats are at most ``BEAT_CAP``
any context,    also, while ``R`` is nonzero, the beats held by all contexts plus the read's
in the round    beats are at most ``BEAT_CAP``
reserve pick    the context is floored, its own beats in flight plus the read's beats are at
                most ``p[c]`` (plus 8 for a one-beat read), and its deficit after the read is
                at least ``-p[c]`` (``-(p[c] - 8)`` for a one-beat read)
=============== ============================================================================

The weighted round robin chooses one read at a time, and a chosen read that does not fit waits until it does. A read of a floored context whose bucket holds its beats does not wait behind it when it fits the context's own part. It is issued past the waiting read, outside the round, and its beats are charged against the context's deficit, which may go negative by at most ``p[c]`` and is repaid by the quanta of later visits. A floored context therefore never waits for other contexts' reads to return while its own reads stay inside its part, and no other context, floored or not, can take that part from it. Beyond its part its reads take their turns in the round like any other. A one-beat read is admitted only with room for 9 beats, so a metadata read and the 8-beat tile read that follows it under the same ID are issued from the part together.

Each beat counts against its context from the grant of its read until two clocks after it is received, so both limits can leave up to two beats unused. A ``FLOOR`` or ``BEAT_CAP`` write changes the parts, the reserve and the set of floored contexts 10 clocks after it reaches the port, or up to 19 clocks after when it arrives while the parts of an earlier change are being formed. All three change together in one clock, and until then those of the earlier settings stay in force. The cap itself applies from the clock the write reaches the port. A ``FLOOR`` write to 0 removes the context's part while its reads are in flight, and those beats then count as held by a context without a floor. For at most one memory latency after such a write, a read of another floored context can wait for them.

Progress bound
~~~~~~~~~~~~~~

A backlogged context that is not blocked, whose token bucket holds credit, and whose quota allows it to allocate is served within one arbitration round of each arbiter. At a memory port, its next read is issued after at most the sum over the other contexts of ``8 * weight + 7`` beats of their reads, that is within 889 beats, plus the wait for the outstanding-beat cap (and, while the reserve is nonzero, for the beats held by all contexts) to admit it. The wait counts from the clock in which the read is at the head of its context queue at the port. A read that the port takes into an empty queue is at the head in the second clock after it is taken, and a backlogged context always has a read at the head. A floored context that owes ``d`` beats from reserve picks needs up to ``ceil(d / 8)`` further turns, each within the same number of beats of other reads. Reads issued from the beat reserve are not part of the round. They pass only a read that waits for the cap or share, or a visit that cannot pay for its read, so they add to that wait and never to the beats counted in the bound. The 7 beats per context are deficit carried from one turn to the next, which keeps the shares exact when reads of different lengths mix. The weights in the bound are those in force. When a weight is lowered, a context's carried credit is cut to ``8 * weight + 7`` beats of the new weight from the clock in which the new weight reaches the arbiter, so the bound holds with the new weight from that clock. The crossbar cuts its carried credit in the same way.

In the crossbar, once its request is at the head of its port's queue for that slice, it sends the request into the slice within ``W + 1`` clocks in which the slice takes requests (at most 106), where ``W`` is the sum of the other contexts' weights. In plain clocks the bound is ``W + 1`` plus the clocks in which the slice refuses requests in that interval. The slice refuses requests in a clock for one of these reasons, in the priority order of its tag pipeline:

================= ===============================================================================
Refusal           Clocks in the interval, at most
================= ===============================================================================
install           2 per MSHR entry whose fill installs in the interval (64 entries, plus one per
                  miss taken in the interval)
sweep step        one per request or retry taken in the interval, plus one, and never more than
                  the steps offered (``SCRUB_RATE`` per 256 clocks, or one per clock while a
                  write is held)
retry             ``R``, given below
hit output full   3 per request taken, because an L1 takes one fill per clock and serves the
                  four slices in turn
================= ===============================================================================

A sweep step takes an issue slot that a lookup could use only when the previous such slot went to a lookup, so while a request waits the steps take at most one clock more than the lookups taken. This holds at every scrub rate, including while a write is held.

A retry takes the oldest request out of its context's retry store, so the retries issued in an interval are at most the requests in the slice's retry stores when it begins (``S``, at most 128) plus the requests parked in it. A request is parked at its first lookup when its context cannot allocate (``M`` in the interval), or again when its retry finds at the decision stage that its context can no longer allocate. A retry is issued only while its context may allocate, and no context is issued more retries in any 8 clocks than its headroom, or one if that is larger. A retry can therefore be parked again only when an allocation or a ``QUOTA`` or ``FLOOR`` write comes between its issue and its decision. At most 8 retries are between those two points at once (2 in the retry output queue and 6 in the tag pipeline and the MSHR decision stages), so each allocation or limit write parks at most 8 retries again, and at most 8 retries that were already on their way when the interval began are parked again in it. The quota state that a retry is issued on is registered, so an allocation reaches it two clocks later. With ``A`` entries allocated from two clocks before the interval to its end (at most the 64 entries free then plus the entries freed since) and ``Q`` limit writes reaching the slice in the same clocks, and 2 retries that may wait in the output queue at its start, the retries that the tag pipeline takes in the interval are at most ``R = S + M + 8 * (A + Q) + 10``. Retries are not bounded by the freed entries alone, because retries that hit or merge need no entry and because one freed entry that every blocked context may take lets each of them issue a retry, of which all but one are parked again.

With only hits, no context blocked in the slice and no retries, the bound is ``4 * (W + 1) + 128`` clocks plus the smaller of ``W + 2`` and the sweep steps at ``SCRUB_RATE``. That is 236 clocks for ``W`` = 22 at the reset rate and 244 clocks while a write is held.

Register map
------------

All registers are 32 bits wide at word-aligned addresses, and ``addr[1:0]`` is ignored. An access to an address not listed returns SLVERR, has no effect, and sets ``ERR_STATUS.CONFIG``. Byte strobes apply to register writes as to descriptor words: a byte whose strobe is clear keeps its value, and the rules below are checked on the merged value. Reads and writes are served independently, and the order between a read and a write that are in flight at the same time is free. A configuration write takes effect in every unit at most 8 clocks after its B response. A write to ``XLATE`` or ``XLATE_HI`` takes effect before its B response (see Invalidation), and the beat reserve is the other exception. A ``FLOOR`` or ``BEAT_CAP`` write changes its parts, its size and the set of floored contexts 10 clocks after the B response, or up to 19 clocks after it while an earlier change is being formed (see Beat reserve).

Global registers
~~~~~~~~~~~~~~~~

====== ============ ==== ============= ======================================================
Offset Name         Acc  Reset         Bits
====== ============ ==== ============= ======================================================
0x0000 ID           RO   0x43544331    Block identifier
0x0004 STATUS       RO   0             [0] INIT_DONE, [1] COMMIT_HELD
0x0008 CONTROL      RW   0             [1:0] PART_MODE, [6:4] STEREO_A, [10:8] STEREO_B
0x000C ERR_STATUS   W1C  0             [6:0] one sticky bit per error class (below)
0x0010 ERR_IRQ_EN   RW   0             [6:0] interrupt enable per ERR_STATUS bit
0x0014 BEAT_CAP     RW   128           [9:0] outstanding-beat cap per memory port, 8 to 512, also
                                         sets the beat reserve ``min(BEAT_CAP / 4, BEAT_CAP - 8)``
0x0018 SCRUB_RATE   RW   16            [8:0] scrub steps per 256 clocks while no write is held, 1 to 256
0x001C STATS_CTRL   WO   0             [0] write 1 to clear every statistics counter
0x0020 XLATE_INVAL  WO   0             [7:0] mask of the contexts to invalidate
0x0024 XLATE_FAULT  RO   0             [23:0] virtual page ``VA[39:16]``, [26:24] context,
                                         [29:28] kind, [31] VALID, of the first fault
====== ============ ==== ============= ======================================================

A PART_MODE of 3, a BEAT_CAP outside 8 to 512 or a SCRUB_RATE outside 1 to 256 returns SLVERR with no effect. Writes to ID, STATUS and XLATE_FAULT are ignored and return OKAY, and STATS_CTRL and XLATE_INVAL read as zero. The read data of an access that returns SLVERR is zero. An error that occurs in the clock of a W1C write to ERR_STATUS stays set, and ``irq`` follows ERR_STATUS and ERR_IRQ_EN one clock later.

============= === ==============================================================
ERR_STATUS    Bit Set by
============= === ==============================================================
SLOT_DISABLED 0   A lane named a slot that is not enabled
BAD_FORMAT    1   A lane named a compressed slot whose texel size is not 4 bytes
DECODE        2   A reserved metadata code or a payload that does not fit its code
READ          3   SLVERR or DECERR on a data read
META_READ     4   SLVERR or DECERR on a metadata read
CONFIG        5   An AXI4-Lite access that returned SLVERR
XLATE         6   A walk fault (see Faults)
============= === ==============================================================

Per-context registers
~~~~~~~~~~~~~~~~~~~~~

Context c has eight words at ``0x0100 + 32*c``.

====== ============ ==== ====== =========================================================
Offset Name         Acc  Reset  Bits
====== ============ ==== ====== =========================================================
0x00   WAY_MASK     RW   0xFFFF [15:0] L2 and metadata ways c may allocate in when partitioned
0x04   WEIGHT       RW   1      [3:0] arbitration weight, 1 to 15
0x08   QUOTA        RW   64     [6:0] MSHR entries per slice, 1 to 64
0x0C   FLOOR        RW   0      [6:0] reserved MSHR entries per slice, 0 to QUOTA, also
                                 sizes the context's part of the beat reserve
0x10   TB_RATE      RW   256    [8:0] token bucket credit per clock in 1/256 beat, 1 to 256
0x14   TB_DEPTH     RW   1024   [15:0] token bucket depth in beats, 8 to 65535
0x18   XLATE        RW   0      [0] ENABLE, [31:12] page table base bits 31:12, [11:1]
                                 read as zero
0x1C   XLATE_HI     RW   0      [7:0] page table base bits 39:32
====== ============ ==== ====== =========================================================

A WEIGHT of 0, a TB_RATE outside 1 to 256 or a TB_DEPTH below 8 returns SLVERR with no effect, as do the quota and floor writes described under Quality of service. Every write to XLATE or XLATE_HI invalidates the context's translations, and its B response waits as described under Invalidation.

Statistics
~~~~~~~~~~

Context c has eight 48-bit counters at ``0x1000 + 64*c``. Counter ``i`` occupies offset ``8*i`` (bits 31:0) and ``8*i + 4`` (bits 47:32). Reading the low word of a counter captures its high word in a single capture register, which a read of the high word of the same counter returns until the next low-word read, statistics clear or reset. A high-word read of another counter returns that counter's live value. Counters saturate at their maximum, are cleared by reset and by ``STATS_CTRL``, and ignore writes (writes return SLVERR).

=== ============ ===================================================================
i   Name         Counts, for requests of context c
=== ============ ===================================================================
0   L1_HITS      Distinct sectors of a quad found valid or already requested in the L1
1   L1_MISSES    Distinct sectors of a quad for which the L1 sent a miss request
2   L2_HITS      Miss requests answered from the L2 data array at their first lookup
3   L2_MISSES    Miss requests that missed the L2 at their first lookup
4   FILL_BYTES   32 per beat received from memory, page table reads included
5   STALL_CYCLES Clocks in which the context was blocked at one or more slices
6   XLATE_WALKS  Walks started in any slice, each once whether it reads one level or
                 two, and again when it is restarted after an invalidation
7   XLATE_FAULTS Walks that ended in a fault, each once
=== ============ ===================================================================

Lanes with a descriptor error and the lanes of outdated quads are counted in neither L1 counter, although outdated quads send miss requests.

Errors
------

Every error completes the affected lanes with ``lane_error`` set, sets its sticky bit in ``ERR_STATUS`` and is counted nowhere else. No error stops the block or needs a reset.

.. list-table::
   :header-rows: 1

   * - Case
     - Effect
     - ERR_STATUS
   * - Slot not enabled
     - Lanes return an error, no memory access
     - SLOT_DISABLED
   * - Compressed descriptor with texel size other than 4 bytes
     - Lanes return an error, no memory access
     - BAD_FORMAT
   * - Metadata code 9 to 15, or a payload larger than its code
     - Every target of the tile returns an error, nothing is installed
     - DECODE
   * - SLVERR or DECERR on a data read
     - Every target not yet answered returns an error, nothing of the tile is installed
     - READ
   * - SLVERR or DECERR on a metadata read
     - Every entry waiting on that metadata line fails as above
     - META_READ
   * - Page table entry with VALID 0, or SLVERR or DECERR on a walk read
     - Every tile read waiting on the walk fails as for a data read error, and the fault is recorded in XLATE_FAULT
     - XLATE
   * - Unmapped AXI4-Lite address, a configuration write that breaks its rule, or a staged write to a second slot
     - SLVERR, no effect
     - CONFIG

Where requests meet
-------------------

================================================== ==========================================================================
Case                                               Outcome
================================================== ==========================================================================
Two lanes of one quad in one sector                One lookup; both lanes return the same sector
Two quads, or two ports, on one sector             Each quad gets the sector; a pending sector is not requested again (1)
Two L1s, or both lines of a tile, in one slice     Merged into one MSHR entry and one memory read when slot and version match
Same tile and slot, different versions             Separate entries and reads; the older version's line is marked stale
Commit against a fill for the old version          The fill serves its own requests; it installs nothing once its entry is outdated
Sibling line of a tile resident under another      The tile is fetched again under the request's version; both versions may
version                                            be resident until the stale one is evicted
Staged write to slot s while the buffer holds t    SLVERR, no effect
Descriptor read against a commit of the same slot  The read returns the old or the new committed word (order free)
Mask or mode write against allocation              Allocations in flight may use either setting (see Partitioning)
Quota or floor write against allocation            Same as mask writes; entries in use are never taken away
Error on a read against merged targets             Targets not yet answered get an error; answered targets keep their data
Fill error against a later lookup                  Lanes waiting on the fill get an error; later lookups miss and fetch again (1)
Two contexts blocked at one slice                  Each waits for its own entries; other ports' contexts proceed
Two misses of one context on one page in a slice   One walk; both tile reads wait for it
Misses of one page in two slices                   Each slice walks on its own
Invalidation against a walk in flight              The walk is discarded; its reads may still be issued and return after B;
                                                   the tile reads waiting on it are translated again
Invalidation against a tile read inside a slice    Translated again after the write
Invalidation against a translated read in flight   B waits for its last beat
Page table change without an invalidation          Reads may use the old or the new entry until the next invalidation
                                                   (order free)
Walk fault against a metadata line being read      The faulting entry's metadata read completes; entries waiting on the line
                                                   take their code from it
Invalidation write while another waits for B       It waits behind the first, as every later write does
Reset against traffic                              Everything in flight is abandoned; nothing is answered after reset
================================================== ==========================================================================

(1) A fill error abandons its whole L1 line, so later lookups of either sector of that line allocate a new line and request the sector again, even while the other sector's first fill is still pending. The lanes already waiting on that pending fill still take its data. Outdated quads also request sectors that are pending, because they never use shared lines.

A lookup is later than a fill error when its quad is accepted after the clock in which the L1 takes the errored sector fill from the crossbar, because that transfer is the first point at which the L1 can know of the error. A quad accepted in that clock or earlier may still find the line before it is abandoned. It then takes the error, waits on the pending fill of the other sector, or requests that sector for the abandoned line, so the sector can be requested twice. The fill transfer is not visible at the top-level ports, but it always precedes the first response that carries its error.
