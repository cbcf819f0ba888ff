Address translation unit
========================

``ctc_l2_xlate`` translates the tile reads of one slice. It sits in ``ctc_l2_slice`` on the read path between the MSHR file (``u_mshr``, its ``m_rd_*``) and the memory port (``u_mem_port``, its ``s_rd_*``), and on the beat path between the memory port (``m_beat_*``) and the MSHR file (``s_beat_*``). Metadata reads and the reads of contexts with translation off pass straight through in the same clock. A tile read of a context with translation on is looked up in that context's micro-TLB, and on a miss the unit walks the page table with reads of its own, which it sends on the same port and whose beats it keeps. The page table format, the faults and the ordering point of an invalidation are those of the interface specification, section Address translation.

Parameters and ports
--------------------

``NUM_CTX`` is ```CTC_NUM_CTX``, ``ENTRIES`` is ```CTC_MSHR_ENTRIES`` and ``ENTRY_W`` is ```CTC_MSHR_IDX_W``.

================ === ============== ===================================================================
Port             Dir Width          Meaning
================ === ============== ===================================================================
clk, rst_n       in  1              Clock and synchronous reset
enable           in  1              Block initialized, as for every slice unit
cfg_xlate_enable in  NUM_CTX        ``XLATE[c].ENABLE``
cfg_xlate_base   in  NUM_CTX x 28   Page table base bits 39:12 of each context
inval_valid      in  1              Invalidation pulse, one clock, in every slice in the same clock
inval_mask       in  NUM_CTX        Contexts named by the pulse
inval_done       out 1              One clock pulse when this slice's part of the invalidation is done
s_rd_valid       in  1              Read from the MSHR file
s_rd_ready       out NUM_CTX        Per context, the unit takes a read of that context
s_rd_id          in  ENTRY_W        MSHR entry, also the AXI ID
s_rd_addr        in  40             Metadata line address, or tile address with bits 7:0 zero
s_rd_len         in  8              Beats minus one
s_rd_ctx         in  3              Context
s_rd_meta        in  1              Metadata read, never translated and never delayed by a walk
m_rd_valid       out 1              Read to the memory port
m_rd_ready       in  NUM_CTX        The memory port's per-context queue ready, a registered flag
m_rd_id          out ENTRY_W        AXI ID
m_rd_addr        out 40             Physical address
m_rd_len         out 8              Beats minus one
m_rd_ctx         out 3              Context charged for the read
s_beat_*         in                 Every beat from the memory port (``valid``, ``id``, ``data``,
                                    ``error``, ``last``), without ready
m_beat_*         out                The same beats to the MSHR file, walk beats removed, in the same clock
m_fault_valid    out 1              A tile read handed over on ``s_rd`` ends with an error because its
                                    walk faulted, at most one per clock
m_fault_id       out ENTRY_W        Entry of that tile read
id_hold          out ENTRIES        Bit i is set while a walk read under ID i waits to be sent or is
                                    outstanding, and the MSHR file does not free entry i while it is set
walk_valid       out 1              A walk started, one clock pulse
walk_ctx         out 3              Context of that walk
fault_valid      out 1              A walk faulted, one clock pulse per walk
fault_ctx        out 3              Context of the fault
fault_page       out 24             ``VA[39:16]`` of the fault
fault_kind       out 2              0 level-1 entry invalid, 1 level-2 entry invalid, 2 walk read error
================ === ============== ===================================================================

Both read ports follow one rule. A read of context ``c`` is shown on ``s_rd`` only while ``s_rd_ready[c]`` is high, and on ``m_rd`` only while ``m_rd_ready[c]`` is high, and a read that is shown is taken in that clock. ``s_rd_ready`` is formed from flops. The unit's own reads (walk reads, and tile reads released by a walk or leaving the lookup stage) have priority on ``m_rd``. The unit picks one of them a clock ahead, and ``s_rd_ready`` is low for every context in the clock after a pick, also when the picked read is not sent because the queue of its context is no longer ready. A pick is only made for a context whose queue is ready, so a full queue holds back no other context. A queue whose ready changes in every clock can have its reads picked again and again without being sent, and the reads of every other context then wait on ``s_rd`` until the pattern ends.

Reads
-----

A metadata read, and every read of a context whose ``cfg_xlate_enable`` bit is 0, leaves on ``m_rd`` in the clock it is taken, unchanged. A tile read of a context with translation on enters a registered lookup stage and is compared with that context's 8 micro-TLB entries. On a hit it leaves one clock after it was taken, with the address ``{page, VA[15:0]}``. On a miss it joins the walk of its context and page, or starts a walk in a free walk slot of its context, or waits for a slot in order of arrival. A context's misses replace only its own entries, in round-robin order.

The MSHR file issues at most one metadata read and then at most one tile read per entry, both under the entry's ID, so the beats of one ID arrive as the metadata read, the walk reads, and the tile read. A tile read that has been handed over is never withdrawn by the MSHR file. It ends with its last beat on ``m_beat`` or with ``m_fault``, also when the entry no longer needs its data.

Walks
-----

Each context has two walk slots. A walk reads the level-1 entry, unless the context's cached level-1 entry matches ``VA[39:28]``, and then the level-2 entry. A walk read is sent on ``m_rd`` with ``m_rd_len`` 0, the entry address with bits 4:0 cleared, the ID of the entry that started the walk and that entry's context, so the memory port charges it to that context. ``walk_valid`` pulses when a walk starts.

A returning beat is a walk beat when a walk read of its ID has no read of that ID ahead of it. Each walk read counts, when it is sent, the reads of its ID that are still outstanding, and the count falls with every last beat of that ID. Walk beats never reach ``m_beat``. Every other beat passes to ``m_beat`` in the clock it arrives.

A good answer installs the page, and the level-1 entry of the walk, and releases every tile read waiting on the walk, which then leaves on ``m_rd`` with its physical address. A walk that reads an invalid entry, or whose read ends with an error, installs nothing, raises ``m_fault`` once for each waiting tile read, and reports one fault on ``fault_*``. Faults are not cached.

``id_hold[i]`` is set from the clock a walk read under ID ``i`` is created until its beat has returned, whether or not the walk is still wanted. The entry that started a walk therefore keeps its ID while the walk's reads are in flight, even when its own tile read has already ended with a fault of another walk.

Invalidation
------------

In the clock of ``inval_valid`` the unit drops the micro-TLB entries and the cached level-1 entries of the contexts in ``inval_mask`` and discards every walk of those contexts. A discarded walk installs nothing, reports no fault and releases no read. A walk read that it has created is still sent, its beat is absorbed when it returns, and its slot stays busy until then. Every tile read of those contexts still inside the unit, in the lookup stage, waiting on a walk or a slot, or released and waiting for ``m_rd``, is looked up again. A read in the lookup stage in the clock of the pulse is not sent in that clock, because the micro-TLB entries are cleared only at its end. With translation still on it starts a new walk, which counts as a new walk on ``walk_valid``.

``inval_done`` pulses once every tile read of those contexts that left on ``m_rd`` with a translated address before the pulse has received its last beat. It does not wait for discarded walks or for reads still inside the unit. The control block sends no second pulse before ``inval_done`` of every slice for the first.

The interface specification bounds the wait for B by the memory port's progress for the reads queued at the write and their memory latency, plus ``XLATE_DRAIN_EXTRA`` clocks. ``XLATE_DRAIN_EXTRA`` is the sum of the clocks from the write's execution to ``inval_valid``, from the last beat of the last drained read on ``s_beat`` to ``inval_done``, and from the last slice's ``inval_done`` to B. It does not depend on traffic. The memory port also holds each beat for one clock between ``m_axi_r*`` and ``s_beat``, and that clock belongs in the sum as well, because the memory latency of the bound ends at the AXI port. In the RTL the parts are 1 clock from the write's execution to ``inval_valid`` (``ctc_ctrl``), 1 clock from the last R beat to ``s_beat``, 2 clocks from that beat to ``inval_done``, and 1 clock from the last ``inval_done`` to B, so ``XLATE_DRAIN_EXTRA`` is 5 clocks. These parts were read from the RTL. The top-level translation tests check every invalidating write against the last R beat at the memory ports, with this sum as the allowance (verification manual, Address translation).

Reset
-----

Reset clears every micro-TLB entry, cached level-1 entry, walk, waiting read, drain mark and fault output. While ``rst_n`` is low or ``enable`` is low, ``s_rd_ready`` and ``m_rd_valid`` are low.

Checks
------

The bound checker ``ctc_l2_xlate_chk`` asserts these rules:

============================ ==================================================================
Rule                         Form
============================ ==================================================================
Handshakes                   ``s_rd_valid`` only with ``s_rd_ready[s_rd_ctx]``, ``m_rd_valid`` only with
                             ``m_rd_ready[m_rd_ctx]``
Release or fail once         Every tile read that waits on a walk leaves on ``m_rd`` or ends on
                             ``m_fault`` exactly once, or is looked up again after a pulse
No walk beat as fill         A walk beat never appears on ``m_beat``
ID hold                      ``id_hold`` covers every walk read waiting to be sent or outstanding
Translations after a pulse   No read of an invalidated context leaves in the clock of the pulse or
                             later with a translation installed before it
============================ ==================================================================

Status
------

The rules of this manual were first checked in the translation protocol model (``make model-ctc_xlate``, described in the protocol models manual), which has one slice, two walk slots, two MSHR entries and no clock. The RTL is tested by the unit testbench (``dv/xlate``, the ``xlate-*`` targets) and by the ``top-xlate-*`` tests.
