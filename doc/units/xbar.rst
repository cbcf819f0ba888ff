Crossbar
========

``ctc_xbar`` carries miss requests from the L1s to the slices and sector fills back. The request network buffers each L1's requests per slice, gathers them per context at each slice, and feeds each slice one request per clock through a deficit-weighted round robin over contexts. The fill network gives each L1 one sector per clock, chosen round-robin among the slices that hold a fill for it. Both directions have a register stage at each side, so no combinational path crosses the crossbar.

The parameters are ``NUM_L1``, ``NUM_SLICE`` (1, 2 or 4) and ``NUM_CTX`` (up to 8). The ports are those of the architecture manual. The module is split into ``ctc_xbar`` (input registers, slice selection and L1 queues), ``ctc_xbar_port`` (one per slice, context queues and arbitration) and ``ctc_xbar_fill``.

Request network
---------------

The slice of a request is the XOR of the sixteen 2-bit groups of ``CTC_REQ_TILE``, computed as the request enters the input register of its L1. With fewer than four slices the low bits of that hash are used. Behind the input register each L1 has one queue per slice, so a request for a busy slice holds up only later requests of the same L1 to that slice once its queue is full.

At each slice a round-robin arbiter per context picks among the L1 queue heads of that context and moves one into the slice's queue for that context. A context queue takes one request per clock, so eight heads of different contexts can move in one clock. The deficit-weighted round robin then picks one context queue per clock, skipping contexts whose ``s_ctx_blocked`` bit is set, and loads the output register.

.. table:: Request pipeline

   ===== ======================= ==================================================
   Clock Stage                   Action
   ===== ======================= ==================================================
   0     input register          accept ``s_req``, compute the slice
   1     L1 queue                push into the queue of the L1 and slice
   2     context arbiter         L1 queue head moves to the slice's context queue
   3     context DWRR            context queue head moves to the output register
   4     output register         ``m_req_valid`` to the slice
   ===== ======================= ==================================================

A request accepted in clock t is presented to its slice in clock t + 4 at the earliest. Requests of one L1 to one slice and one context keep their order. Requests of one L1 in different contexts may pass each other at the slice.

Blocked contexts
~~~~~~~~~~~~~~~~

``s_ctx_blocked`` is used in the clock it arrives, so no grant is given to a context in a clock in which its bit is high. Up to two requests of that context may already sit in the output register and its skid entry. A slice must therefore be able to take up to two requests of a context from the clock in which it raises the block. The bound checker asserts this limit.

Fill network
------------

Each slice's fill enters an input register. For each L1 a round-robin arbiter picks among the slices whose registered fill names that L1 (``CTC_FILL_L1``) and loads the L1's output register. A fill accepted in clock t reaches ``m_fill_valid`` in clock t + 2. Fills from one slice to one L1 keep their order. When several slices hold fills for one L1, that L1 still takes one per clock and the slices are served in turn.

Deficit round robin
-------------------

``ctc_dwrr_arb`` is shared with the memory port. It has a pointer to the requester being visited and one signed deficit counter per requester, and it decides within the clock from these registers and its ``req``, ``weight`` and ``cost`` inputs. A requester is eligible when its ``req`` bit is high. The caller clears that bit for a requester that is blocked or has no tokens.

The visited requester is granted again while it is eligible and its deficit covers the cost of its head. Otherwise the next eligible requester after the pointer is granted and becomes the visited one. On that arrival it receives a quantum of ``weight x QUANTUM`` unless its deficit already covers the largest cost. A grant that is taken (``advance``) subtracts the cost from the deficit. A weight of 0 counts as 1.

Because a requester keeps its deficit while it is skipped and receives a new quantum only when the old one is spent, a requester that becomes ineligible in the middle of its visit resumes later with the credit it had left, and no requester accumulates more than ``QUANTUM x weight + MAX_COST - 1``.

The memory port also charges grants made outside the round through ``charge`` and ``charge_grant``. Such a charge may take a deficit below zero, but only while ``debt_ok`` shows that the deficit after it stays at or above minus the requester's ``debt_limit`` (at most ``DEBT_MAX``). An arrival at a requester whose deficit plus one quantum does not cover its head is a visit without a grant: the pointer moves, the quantum is added, and ``grant_paid`` is low for that clock. When the pointer moves past requesters that are not eligible, each of them with a negative deficit gets one quantum toward it, never beyond zero. The crossbar ties the charge inputs low, so its deficits never go negative and every grant is paid.

.. table:: Arbiter parameters per use

   ============ ======= ======== ======== ========= ======== =========================
   Use          QUANTUM MAX_COST COST_W   DEFICIT_W DEBT_MAX Cost of a grant
   ============ ======= ======== ======== ========= ======== =========================
   crossbar     1       1        1        4         0        one request
   memory port  8       8        4        7         255      beats of the read (1 to 8)
   ============ ======= ======== ======== ========= ======== =========================

Progress bound
~~~~~~~~~~~~~~

Let W be the sum of the weights of the other contexts. A context whose queue head waits at a slice and is not blocked is granted after at most W grants to other contexts. Because a request costs one, no deficit is carried over a visit in the crossbar. The output register takes a grant in every clock in which it has room, so the request is presented to the slice within W + 1 clocks in which the slice takes requests (at most 106) of reaching the head of its context queue. The bound does not include the wait behind requests of other contexts in the L1's own queue for that slice.

In plain clocks the bound is W + 1 plus the clocks in which the slice refuses requests. The tag pipeline issues an install first, and shares the other slots between sweep steps and lookups, a retry going before a new request. It takes a lookup only while the lookups in flight and the hit output queue leave room for another hit (7 places, counting the lookups in the 5 stages from Read to Data). Each refusal therefore has one of four causes:

* An install takes one clock per line. A slice has 64 MSHR entries, and each fill installs at most both lines of its tile, so the installs in the interval are at most 2 x (64 + the misses taken in it). Installs of 64 coded one-beat tiles take 128 clocks in a row.
* A sweep step takes one clock. A step that takes a slot a lookup could use is followed by a lookup before the next step can take such a slot, so the steps that refuse the request are at most one more than the requests and retries taken in the interval. The scrubber offers ``SCRUB_RATE`` steps per 256 clocks, or one every clock while a write is held for aliasing, and in both cases at most every other slot that a lookup can use goes to a step.
* A retry takes one clock and is issued ahead of new requests. The interface specification bounds the retries of an interval by the requests in the retry stores at its start, the requests parked at their first lookup in it, 8 per MSHR allocation and per ``QUOTA`` or ``FLOOR`` write in it, and 10 more.
* With one hit per clock, each clock in which the slice's fill output is held stops its input for one clock. An L1 takes one fill per clock and the fill arbiter serves the slices in turn, so a fill waits at most 3 clocks for fills of the other three slices.

With only hits and no context of the slice blocked, the first and last causes give at most 4 x (W + 1) + 128 clocks, and the sweep adds the smaller of W + 2 and the ``SCRUB_RATE`` steps of the interval. For W = 22 that is 236 clocks at the reset rate of 16 and 244 clocks while a write is held. The port checker asserts the bound in taken clocks, and the L2 tag checker asserts the share of the sweep steps.

Over a period in which every context stays backlogged, each context receives exactly its weight in grants per round of W + w grants.

State
-----

============================== ====================== =================================
Register group                 Instances              Contents
============================== ====================== =================================
input register (``ctc_skid``)  one per L1             two requests with their slice
L1 queue (``ctc_fifo``)        one per L1 and slice   two requests
context arbiter pointer        one per slice, context L1 index
context queue (``ctc_fifo``)   one per slice, context two requests
DWRR pointer and deficits      one per slice          context index, 6-bit signed deficit each
output register (``ctc_skid``) one per slice          two requests
fill input register            one per slice          two fills
fill arbiter pointer           one per L1             slice index
fill output register           one per L1             two fills
============================== ====================== =================================

All arbiter and queue control state is reset. The data registers are not.

Checks and results
------------------

The bound checker (``ctc_xbar_chk``) asserts the handshake rules on every port, that every request leaves on the slice given by its tile hash, that every fill leaves on the L1 it names, and the two-request limit after a block. Its port checker asserts the progress bound: a context queue head that is neither blocked nor granted may see at most W clocks in which the output register takes a request, with W taken from the largest weights seen since reset. The arbiter checker (``ctc_dwrr_arb_chk``) asserts the grant shape, the deficit and debt limits, that charges stay within ``debt_ok``, and the progress bound for every instance, widened by one round for every ``QUANTUM`` of the largest debt seen.

The smoke test (``make xbar-smoke``) drives eight L1s and four slices with a fixed seed.

==================================================== ====================================
Case                                                 Result
==================================================== ====================================
random requests and fills, backpressure, blocking    each delivered once, to the right port
two L1s per slice, every clock                       1.000 requests per clock per slice
random slices at 0.45 requests per clock per L1      carried in full
random slices, every L1 every clock                  0.943 per clock on the least busy slice
four slices offering fills to disjoint L1s           1.000 fills per clock per slice
four slices offering fills to one L1                 1.000 fills per clock into that L1
weights 1 to 8 into one slice                        shares exact, weight-1 gap 36 clocks
reset in mid-traffic                                 outputs quiet, traffic resumes
==================================================== ====================================

The figures were taken on RTL older than the release, with no commit recorded. The target passed in the run of ``make -j6 ci`` on ``2687b6a``, the final RTL (verification manual, Coverage), whose figures were not copied here.

With every L1 missing every clock to random slices, twice what the slices can take, an L1 waits on a full queue for one slice while another slice runs out of work. This costs about 6% of slice throughput and comes from the single request port of each L1.
