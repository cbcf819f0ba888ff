Copan-TC architecture manual
============================

The block is built from eleven units. Eight L1s (``ctc_l1``, each a tag and miss unit ``ctc_l1_tag`` and a data and return unit ``ctc_l1_data``) serve the texture ports. A crossbar (``ctc_xbar``) carries miss requests to four L2 slices and sector fills back. Each slice (``ctc_l2_slice``) holds a tag pipeline (``ctc_l2_tag``), an MSHR file (``ctc_mshr``), a metadata cache (``ctc_meta_cache``), a fill decompressor (``ctc_decomp``) and an AXI4 read master (``ctc_mem_port``). The descriptor table (``ctc_desc_table``), the version scrubber (``ctc_scrubber``) and the control block (``ctc_ctrl``) are single instances.

.. code-block:: text

    s_axil --> ctc_ctrl --> ctc_desc_table --commit broadcast--> L1 descriptor caches, slice version shadows
                                 |
                            ctc_scrubber --sweep--> L1 tags, L2 tags, metadata tags
    tex k --> ctc_l1_tag --> ctc_l1_data (reorder queue) --> tex k response      k = 0..7
                 |    ^ fills
                 v    |
             ctc_xbar   8x4 requests, 4x8 fills
                 |    ^
                 v    |
    ctc_l2_tag <--> ctc_mshr <--> ctc_meta_cache
                       ^
                 ctc_decomp <-- ctc_mem_port <--> m_axi p                      p = 0..3

Shared definitions (widths, packet fields, encodings) are in ``rtl/include/ctc_defs.vh``. The common cells in ``rtl/common`` are the FIFO, the skid buffer, the round-robin and deficit-weighted arbiters, the RAM wrappers and the initialization walk (``ctc_init_walk``). The walk counts from 0 to its last address, one step per clock from the end of reset, and then holds ``done``. The descriptor table, the scrubber, the L2 tag pipeline and the metadata cache clear their RAMs with it. Packets between units are flat vectors whose fields are named there (``CTC_REQ_*`` for miss requests, ``CTC_FILL_*`` for sector fills, ``CTC_DESC_*`` for descriptors).

Unit manuals
------------

Each unit has its own manual in ``doc/units``:

=============== =====================
Unit            Manual
=============== =====================
ctc_desc_table  ``units/desc_table.rst``
ctc_ctrl        ``units/ctrl.rst``
ctc_l1_tag      ``units/l1_tag.rst``
ctc_l1_data     ``units/l1_data.rst``
ctc_xbar        ``units/xbar.rst``
ctc_l2_slice    ``units/l2_slice.rst``
ctc_l2_tag      ``units/l2_tag.rst``
ctc_mshr        ``units/mshr.rst``
ctc_meta_cache  ``units/meta_cache.rst``
ctc_decomp      ``units/decomp.rst``
ctc_mem_port    ``units/mem_port.rst``
ctc_l2_xlate    ``units/l2_xlate.rst``
ctc_scrubber    ``units/scrubber.rst``
=============== =====================

Global signals
--------------

The top registers the AND of every unit's ``init_done`` into ``enable`` and returns it to every unit. The L1s and the MSHR files clear their state by reset and raise ``init_done`` one clock after it, so the descriptor table and scrubber walks of 1,024 clocks set when ``enable`` rises. A unit keeps each ready output toward a top-level port low while ``enable`` is low. Configuration reaches the units as static vectors from ``ctc_ctrl`` (``cfg_*``), one field per context where the register is per context.

Descriptor table and control
----------------------------

``ctc_ctrl`` decodes AXI4-Lite and forwards descriptor-window accesses to ``ctc_desc_table`` over a request and done pair. It has at most one descriptor write and one descriptor read in flight, and it gives the AXI4-Lite response the clock after ``done``.

=================== === ========== ===========================================================
Signal              Dir Width      Meaning (direction seen from ``ctc_desc_table``)
=================== === ========== ===========================================================
s_dwr_valid         in  1          Descriptor word write, held until ``s_dwr_ready``
s_dwr_ready         out 1          Write taken
s_dwr_slot          in  10         Slot
s_dwr_word          in  3          Word within the slot (``CTC_DW_*``)
s_dwr_data          in  32         Write data
s_dwr_strb          in  4          Byte strobes
m_dwr_done          out 1          Write finished, one clock pulse
m_dwr_error         out 1          With ``m_dwr_done``: staging conflict (SLVERR)
s_drd_valid         in  1          Descriptor word read, held until ``s_drd_ready``
s_drd_ready         out 1          Read taken
s_drd_slot          in  10         Slot
s_drd_word          in  3          Word
m_drd_done          out 1          Read finished, one clock pulse
m_drd_data          out 32         With ``m_drd_done``: committed word
commit_hold         in  1          A version commit must wait while high (scrubber)
commit_held         out 1          A version write is waiting on ``commit_hold``
m_bcast_valid       out 1          Commit broadcast to the slices, one clock pulse
m_bcast_slot        out 10         Committed slot
m_bcast_desc        out 128        New descriptor (``CTC_DESC_*``)
m_l1_bcast_valid    out 1          Commit broadcast to the L1s, with ``m_dwr_done``
m_l1_bcast_old_desc out 128        Descriptor of the slot before the commit
s_refill_valid      in  8          Descriptor refill request from L1 k
s_refill_ready      out 8          Refill request taken
s_refill_slot       in  8 x 10     Requested slot
m_refill_rsp_valid  out 8          Refill answer for L1 k, one clock pulse
m_refill_rsp_slot   out 10         Answered slot (shared by all L1s)
m_refill_rsp_desc   out 128        Answered descriptor (shared by all L1s)
init_done           out 1          Slot clearing walk finished
=================== === ========== ===========================================================

Every receiver registers its broadcast and applies it one clock later. The slices take ``m_bcast_*`` two clocks before ``m_dwr_done``, so their shadows hold the new version before the B response. The L1s take ``m_l1_bcast_valid`` and ``m_l1_bcast_old_desc`` with ``m_dwr_done``, together with ``m_bcast_slot`` and ``m_bcast_desc``, which hold from the write back until then, and apply the broadcast in the first clock of the B response, so a quad accepted in that clock or later sees the new descriptor and an earlier one the old. The table sends refill answers and L1 broadcasts in the order of its RAM accesses and never both in one clock, so an L1 installs whatever it receives in arrival order.

``ctc_ctrl`` owns the registers, the statistics counters and ``irq``. Its statistics inputs are event vectors from the units:

=================== ====== ==============================================================
Input               Width  Meaning
=================== ====== ==============================================================
l1_stat_valid       8      L1 k reports this clock
l1_stat_ctx         8 x 3  Context of the report
l1_stat_hits        8 x 3  L1 hits (0 to 4) of one quad
l1_stat_misses      8 x 3  L1 misses (0 to 4) of one quad
l2_stat_hit         4      Slice p answered a request from its data array at first lookup
l2_stat_miss        4      Slice p missed a request at first lookup
l2_stat_ctx         4 x 3  Context of the hit or miss
fill_stat_beat      4      Memory port p received a beat
fill_stat_ctx       4 x 3  Context of the beat
ctx_blocked         4 x 8  Context blocked at slice p
err_event           6      One-clock pulses, one per ERR_STATUS bit (ORed over units)
=================== ====== ==============================================================

L1
--

``ctc_l1`` has these ports:

=================== === ========== ===========================================================
Signal              Dir Width      Meaning
=================== === ========== ===========================================================
l1_id               in  3          L1 number, strapped by the top
enable              in  1          Block initialized
init_done           out 1          High from the first clock after reset (no walk)
s_tex_req_*         in             One texture request port (top-level fields, one port)
m_tex_rsp_*         out            One texture response port
bcast_valid         in  1          Commit broadcast (registered inside)
bcast_slot          in  10
bcast_desc          in  128
bcast_old_desc      in  128        Descriptor of the slot before the commit
m_refill_valid      out 1          Descriptor refill request
m_refill_ready      in  1
m_refill_slot       out 10
s_refill_rsp_valid  in  1          Refill answer for this L1
s_refill_rsp_slot   in  10
s_refill_rsp_desc   in  128
m_req_valid         out 1          Miss request to the crossbar
m_req_ready         in  1
m_req_data          out 138        ``CTC_REQ_*``, ``CTC_REQ_L1`` equal to ``l1_id``
s_fill_valid        in  1          Sector fill from the crossbar
s_fill_ready        out 1
s_fill_data         in  521        ``CTC_FILL_*``
epoch               in  1          Miss epoch from the scrubber
epoch_pending       out 2          Misses of epoch 0 or 1 outstanding in the miss table
stat_valid          out 1          Statistics report of one quad
stat_ctx            out 3
stat_hits           out 3
stat_misses         out 3
err_slot_disabled   out 1          Pulse per quad with a disabled-slot lane
err_bad_format      out 1          Pulse per quad with a bad-format lane
=================== === ========== ===========================================================

Inside, ``ctc_l1_tag`` and ``ctc_l1_data`` meet at the reorder queue and the sector state. A line is named by its 8-bit index ``{bank, set, way}`` (bank in bits 7:6, set in 5:2, way in 1:0).

=================== ========= ======= =============================================================
Signal              Direction Width   Meaning
=================== ========= ======= =============================================================
rob_push_valid      tag>data  1       One quad enters the reorder queue
rob_push_ready      data>tag  1       The reorder queue has a free entry
rob_push_lane_valid tag>data  4       Lane carries a coordinate
rob_push_lane_error tag>data  4       Lane failed before any lookup (descriptor error)
rob_push_lane_line  tag>data  4 x 8   Line index of each lane
rob_push_lane_half  tag>data  4       Sector half of each lane
line_alloc_valid    tag>data  1       A line was (re)allocated: both its sectors become invalid
line_alloc_line     tag>data  8
miss_alloc_valid    tag>data  1       A miss was sent: fill with this ID writes this sector
miss_alloc_id       tag>data  5
miss_alloc_line     tag>data  8
miss_alloc_half     tag>data  1
fill_done_valid     data>tag  1       A fill was written: the miss ID is free
fill_done_id        data>tag  5
fill_done_line      data>tag  8
fill_done_half      data>tag  1
fill_done_error     data>tag  1       The fill carried an error
retire_valid        data>tag  1       The head quad was returned
retire_lane_valid   data>tag  4
retire_lane_line    data>tag  4 x 8   Lines whose reference counts drop
=================== ========= ======= =============================================================

``line_alloc`` of a line is always sent before any ``miss_alloc`` that names it, and a line is only reallocated when no quad in the reorder queue uses it and none of its sectors is pending. The data unit keeps the valid and error state of every sector, and a head lane is ready when its sector is valid or errored, or when the lane carries a descriptor error. The tag unit increments a line's reference count once per lane at ``rob_push`` and decrements it once per lane at ``retire``.

Crossbar
--------

=================== === ========== ===========================================================
Signal              Dir Width      Meaning
=================== === ========== ===========================================================
cfg_weight          in  8 x 4      Context weights
s_req_valid         in  8          Miss request from L1 k
s_req_ready         out 8
s_req_data          in  8 x 138
m_req_valid         out 4          Request into slice p
m_req_ready         in  4
m_req_data          out 4 x 138
s_ctx_blocked       in  4 x 8      Contexts blocked at slice p
s_fill_valid        in  4          Fill from slice p
s_fill_ready        out 4
s_fill_data         in  4 x 521    ``CTC_FILL_L1`` selects the L1
m_fill_valid        out 8          Fill into L1 k
m_fill_ready        in  8
m_fill_data         out 8 x 521
=================== === ========== ===========================================================

The crossbar computes the slice from ``CTC_REQ_TILE`` with the hash of the interface specification. Each L1 input feeds four queues, one per slice, and each slice output is fed by eight context queues. A round-robin arbiter per slice and context chooses among the L1 queue heads of that context, and a deficit-weighted round robin over contexts sends one request per clock into the slice, skipping contexts that the slice reports blocked. A slice tolerates requests of a context that arrive after it raised the block, because of this pipeline.

L2 slice
--------

``ctc_l2_slice`` ports: ``enable``, ``init_done``, the ``cfg_*`` vectors it uses, ``bcast_valid/slot/desc``, ``s_req_valid/ready/data`` (138 bits), ``ctx_blocked[7:0]``, ``m_fill_valid/ready/data`` (521 bits), one AXI4 read master ``m_axi_*`` with the top-level fields, and the statistics and error outputs ``stat_hit``, ``stat_miss``, ``stat_ctx[2:0]``, ``fill_stat_beat``, ``fill_stat_ctx[2:0]``, ``err_decode``, ``err_read``, ``err_meta_read``.

Tag pipeline and MSHR file
~~~~~~~~~~~~~~~~~~~~~~~~~~

One operation enters ``ctc_l2_tag`` per clock: an install (highest priority), a sweep step, a retried request, or a new request. A sweep step takes every slot that no lookup can use and shares the others with the lookups, so that after a step has taken a slot from a waiting lookup the next contested slot goes to a lookup. The tag pipeline compares the 16 ways, marks lines of the same slot and address under another version stale, answers hits from the data array, and passes every miss to ``ctc_mshr``, which always accepts it in the same clock.

=================== ========= ======= =============================================================
Signal              Direction Width   Meaning
=================== ========= ======= =============================================================
s_retry_valid       mshr>tag  1       Retried request, ahead of new requests
s_retry_ready       tag>mshr  1
s_retry_data        mshr>tag  138
s_inst_valid        mshr>tag  1       Install one line of an entry
s_inst_ready        tag>mshr  1
s_inst_entry        mshr>tag  6
s_inst_slot         mshr>tag  10
s_inst_version      mshr>tag  8
s_inst_ctx          mshr>tag  3
s_inst_tile         mshr>tag  32
s_inst_line         mshr>tag  1
s_inst_data         mshr>tag  1024    Both sectors of the line
m_inst_done_valid   tag>mshr  1       Install finished (written, skipped or refused)
m_inst_done_entry   tag>mshr  6
m_miss_valid        tag>mshr  1       A request missed; never refused
m_miss_data         tag>mshr  138
m_miss_outdated     tag>mshr  1       Request version differs from the shadow, or request outdated
=================== ========= ======= =============================================================

``m_inst_done`` is raised only when every lookup that read the tags before the install's write has already delivered its miss to the MSHR file, so an entry that leaves the CAM at ``m_inst_done`` can never be missed by a lookup that read old tags. Every tag and way-state write is forwarded to, or stalls, every younger operation on the same set over the full distance from tag read to write.

The MSHR file searches its 64 entries by ``{slot, version, tile}`` among entries that are not outdated, merges, allocates under quota and floor, or parks the request in its context's retry store and raises ``ctx_blocked``. It owns the target pool, the fill storage (1R1W register files, so a beat write and a sector read proceed in the same clock), target service to the fill output and the install requests. It marks entries outdated from the broadcast.

Memory port
~~~~~~~~~~~

=================== ========== ======= =============================================================
Signal              Direction  Width   Meaning
=================== ========== ======= =============================================================
s_rd_valid          mshr>port  1       Read request
s_rd_ready          port>mshr  8       Per context: a request of that context is taken
s_rd_id             mshr>port  6       Entry index, used as ARID
s_rd_addr           mshr>port  40      32-byte aligned address
s_rd_len            mshr>port  8       Beats minus one
s_rd_ctx            mshr>port  3       Context, for arbitration, buckets and statistics
m_beat_valid        port>mshr  1       Beat received; never refused
m_beat_id           port>mshr  6
m_beat_data         port>mshr  256
m_beat_error        port>mshr  1       RRESP was SLVERR or DECERR
m_beat_last         port>mshr  1
=================== ========== ======= =============================================================

The MSHR file presents a read only when ``s_rd_ready`` is high for its context. The port keeps a queue per context, chooses among them by deficit-weighted round robin in beats, gated by each context's token bucket and by the outstanding-beat cap, and drives ``m_axi_ar*``. ``m_axi_rready`` is high while ``enable`` is high.

Fill decompressor
~~~~~~~~~~~~~~~~~

``ctc_decomp`` sits between the fill storage and the install and target paths of the MSHR file. It takes one sector request per clock and returns the 64 decoded bytes of that sector at most three clocks later, with a valid and ready pair on every stage. A coded sector's bits can start anywhere in the tile, so the MSHR file reads a window of three consecutive beats, beginning at the beat that ``ctc_decomp_locate`` names, and keeps the 48-bit header of every coded entry from its first beat. ``ctc_decomp_locate`` is combinational and is used by the MSHR file both to address the window and to decide when a sector's bits have all arrived.

=================== ========= ======= =============================================================
Signal              Direction Width   Meaning (``ctc_decomp``)
=================== ========= ======= =============================================================
s_valid             in        1       Sector to decode
s_ready             out       1
s_kind              in        2       ``CTC_DECOMP_RAW``, ``CTC_DECOMP_CODED``, ``CTC_DECOMP_CONSTANT``, ``CTC_DECOMP_FAILED``
s_sector            in        2       Sector of the tile, ``{line, half}``
s_code              in        4       Metadata code of a coded tile (1 to 7)
s_header            in        48      Stream bits 0 to 47 of a coded tile
s_clear             in        32      Clear value of a constant tile
s_window            in        768     Three beats of the tile from the located first beat, beat ``i`` in bits ``[256*i +: 256]``
s_tag               in        TAG_W   Carried unchanged to ``m_tag``
m_valid             out       1       Decoded sector
m_ready             in        1
m_data              out       512     Byte ``b`` of the sector in bits ``[8*b +: 8]``
m_error             out       1       Decode error (width above 8, payload larger than ``32 * code``) or a failed input
m_tag               out       TAG_W
=================== ========= ======= =============================================================

A raw sector's window starts at beat ``2 * sector`` and its data is the first two beats. A constant sector is the clear value repeated, and a failed one returns ``m_error`` with unspecified data. ``ctc_decomp_locate`` has the inputs ``kind`` (2), ``sector`` (2), ``code`` (4) and ``widths`` (16, the header's four residual widths) and the outputs ``first_beat`` (3), ``last_beat`` (3, the last beat that holds bits of the sector, never above ``first_beat + 2``) and ``error`` (the tile cannot be decoded, which is the same for every sector of a tile).

Sweep ports
~~~~~~~~~~~

The scrubber sweeps every L1 line, L2 line and metadata line once per pass. An L1 never refuses a sweep read. A slice can hold a step back for its installs and for one contested slot in two. The bounds of a pass and of a held write that follow are given in the scrubber manual.

Each L1 reads the tag of a named line from its tag flops and answers one clock later. The scrubber compares the answer with its own copy of the slot's current version and, when they differ, sends an invalidate that clears the line's tag valid bit only if the line still holds the same slot and version. Invalidation never frees a line that a quad in the reorder queue uses or that has a sector pending, and lanes already waiting on the line still take its data.

=================== ========= ======= =============================================================
Signal              Direction Width   Meaning (``ctc_l1``, seen from the L1)
=================== ========= ======= =============================================================
sweep_valid         in        1       Read the tag of ``sweep_line``; always taken
sweep_line          in        8       Line index ``{bank, set, way}``
sweep_rsp_valid     out       1       One clock after ``sweep_valid``
sweep_rsp_tag_valid out       1       The line's tag valid bit
sweep_rsp_slot      out       10      The line's slot
sweep_rsp_version   out       8       The line's version
inv_valid           in        1       Invalidate ``inv_line``; always taken
inv_line            in        8
inv_slot            in        10      Cleared only if the line is valid with this slot
inv_version         in        8       and this version
=================== ========= ======= =============================================================

A slice sweeps against its own version shadow, so the four slices sweep in parallel without the scrubber. One step names one L2 line and, in the first 256 steps of a pass, one metadata line. The slice offers a step to the tag pipeline and the metadata tag pipeline at once, keeps it offered to each until that pipeline has taken it, and raises ``sweep_ready`` in the clock in which the last of the two takes it, because either pipeline may be busy with an install or may leave the slot to a waiting lookup. The step enters the tag pipeline (and the metadata tag pipeline) as an operation of its own, under the pipeline's forwarding rules, and invalidates the line if it is valid and its version differs from the shadow of its slot in the write stage. Every accepted step has written its result within 8 clocks of being taken.

=================== ========= ======= =============================================================
Signal              Direction Width   Meaning (``ctc_l2_slice``, seen from the slice)
=================== ========= ======= =============================================================
sweep_valid         in        1       Sweep step
sweep_ready         out       1       Step taken when valid and ready are high
sweep_index         in        11      L2 line: set ``sweep_index[6:0]``, way ``sweep_index[10:7]``; metadata line ``sweep_index[7:0]`` (set ``[3:0]``, way ``[7:4]``) when ``sweep_index[10:8]`` is 0
=================== ========= ======= =============================================================

``ctc_l2_tag`` and ``ctc_meta_cache`` each have the same three signals.

Scrubber
~~~~~~~~

``ctc_scrubber`` keeps the records of every slot, holds an aliasing version write through ``commit_hold`` of the descriptor table, and drives the sweep ports and the miss epoch of the L1s. The descriptor table shows it the version write it is about to commit.

=================== ========= ======= =============================================================
Signal              Direction Width   Meaning (``ctc_desc_table``)
=================== ========= ======= =============================================================
pending_valid       out       1       A version write waits for its commit read
pending_slot        out       10      Its slot
pending_version     out       8       The version it will commit (strobes applied)
commit_hold         in        1       The commit must wait while high
commit_held         out       1       ``pending_valid`` and ``commit_hold``
=================== ========= ======= =============================================================

The scrubber takes the new current version of a slot only once every L1 and every slice holds it. The descriptor table reports that moment on ``commit_done`` with the slot and version, together with ``m_dwr_done`` and one clock before the B response. A sweep request to a slice is held on that slice's ``sweep_valid`` until the slice takes it, and the next index is offered once every slice has taken the current one.

=========================== === ======================= ===========================================================
Signal                      Dir Width                   Meaning (``ctc_scrubber``; parameters ``NUM_L1``, ``NUM_SLICE``, ``NUM_SLOT``, ``VER_W``)
=========================== === ======================= ===========================================================
enable                      in  1                       Block initialized
init_done                   out 1                       Record clearing walk finished
cfg_scrub_rate              in  9                       ``SCRUB_RATE``
pending_valid               in  1                       From the descriptor table
pending_slot                in  10
pending_version             in  VER_W
commit_hold                 out 1                       To the descriptor table
commit_done                 in  1                       A version write was acknowledged (``m_dwr_done`` of a version write), one clock pulse
commit_slot                 in  10
commit_version              in  VER_W
epoch                       out 1                       Miss epoch to every L1
epoch_pending               in  NUM_L1 x 2              Misses of epoch 0 or 1 outstanding, per L1
m_l1_sweep_valid            out NUM_L1                  Sweep request to L1 k
m_l1_sweep_line             out 8                       Shared by all L1s
s_l1_sweep_rsp_valid        in  NUM_L1
s_l1_sweep_rsp_tag_valid    in  NUM_L1
s_l1_sweep_rsp_slot         in  NUM_L1 x 10
s_l1_sweep_rsp_version      in  NUM_L1 x VER_W
m_l1_inv_valid              out NUM_L1                  Invalidate in L1 k
m_l1_inv_line               out 8                       Shared by all L1s
m_l1_inv_slot               out 10
m_l1_inv_version            out VER_W
m_slice_sweep_valid         out NUM_SLICE               Sweep step to slice p, held until taken
s_slice_sweep_ready         in  NUM_SLICE
m_slice_sweep_index         out 11                      Shared by all slices
=========================== === ======================= ===========================================================

The descriptor table adds ``commit_done``, ``commit_slot`` and ``commit_version`` to its ports, beside ``pending_valid``, ``pending_slot`` and ``pending_version``.
