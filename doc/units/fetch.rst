Fetch
=====

The fetch unit (``kh_fetch``) takes fetch blocks from the FTQ in order, splits each block into one or
two 32-byte windows, translates each window in the iTLB, reads it from the L1I and hands the windows
to the aligner in program order. It also writes one segment token per block into the order queue of
delivery. Every segment goes to the decode path for now, so every token is ``{PATH_DECODE,
ftq_index}``.

The unit is split into two modules. ``kh_fetch`` holds the router and drives the iTLB request port,
and ``kh_fetch_buffer`` holds the fetch buffer, the L1I request port and the aligner port. Both files
must be listed in ``rtl/kh_ifu.f``, with ``kh_fetch_buffer.sv`` ahead of ``kh_fetch.sv``.

Routing
-------

A block is accepted when ``ftq_fetch_valid`` and ``fetch_ftq_ready`` are both high. The router has a
two-entry block queue and a two-entry token queue, and ``fetch_ftq_ready`` is high when both have a
free entry. It depends on registered state only, so it does not wait on the iTLB, delivery or the
aligner in the same cycle. With both queues draining, a block is accepted every cycle.

On acceptance the block is split. A block touches two windows when its end lies in the window after
its start window and not on that window's base. The router checks the end against the start, because
a predicted end is only a hint: an end that is not within the 32 bytes after ``start_pc`` is treated
as the end of the start window, with ``END_WINDOW`` and ``next_pc`` set to that window's end. The
continuity check in delivery then repairs the path.

The head block of the queue offers one window a cycle for a slot in the fetch buffer. A two-window
block offers its first window and then its second, and it leaves the queue when its last window gets
a slot. The fields of each window are set as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Field
     - First window
     - Second window
   * - ``base_pc``
     - Window base of ``start_pc``
     - Next window base
   * - ``start_halfword``
     - ``start_pc[4:1]``
     - 0
   * - ``end_halfword``
     - ``end_pc[4:1]`` for a block that ends inside the window, else 16
     - ``end_pc[4:1]``
   * - ``block_last``
     - 1 for a one-window block
     - 1
   * - ``continues``
     - See below
     - 1
   * - ``retry``
     - The block's ``retry``
     - 0
   * - ``end_kind``, ``end_cfi``, ``next_pc``
     - The block's fields when ``block_last``, else ``END_WINDOW``, ``CFI_NONE`` and the next window base
     - The block's fields
   * - ``branch_valid``
     - Slots with ``branch_offset`` below 16
     - Slots with ``branch_offset`` of 16 or more
   * - ``branch_halfword``
     - ``branch_offset[3:0]``
     - ``branch_offset[3:0]``
   * - ``branch_taken``
     - ``branch_taken`` of a valid slot, else 0
     - ``branch_taken`` of a valid slot, else 0
   * - ``page_fault``, ``access_fault``
     - From the target fault, the iTLB or the L1I
     - From the target fault, the iTLB or the L1I
   * - ``data``, ``chunk_status``
     - From the L1I, zero for a faulting window
     - From the L1I, zero for a faulting window
   * - ``ftq_index``
     - The block's FTQ index
     - The block's FTQ index

The first window of a block has ``continues`` set when the block starts on a window base and the
previous accepted block ended exactly there, at a window end. The router keeps the end of the last
accepted block for this, and a squash clears it, so the first window after a squash never continues.

A block with a target fault makes no iTLB or L1I request. Its windows take a slot like any other
window and are ready at once, with ``page_fault`` set for ``TARGET_FAULT_PAGE`` or ``access_fault``
set for ``TARGET_FAULT_ACCESS``, and with zero data.

iTLB and L1I requests
---------------------

Each window gets a slot in the fetch buffer when its iTLB request is accepted. The request carries
the window base as its VA and the ID ``{epoch, slot}``. When the iTLB response arrives without a
fault, the window's L1I request follows with the same ID and the PA ``{ppn, VA[11:5], 5'b0}``. A
window with an iTLB page fault or access fault makes no L1I request and is ready with that fault.
An L1I access fault sets ``access_fault`` on the window. The chunk status is passed on unchanged.

Both ports follow these rules.

* A request stays valid with a stable address and ID until it is accepted. This also holds across a
  squash: a request shown but not accepted in the squash cycle stays on the port, and its response is
  later dropped.
* Responses return in request order, at least one cycle after their request was accepted, and the
  unit has no ready on them. The response ID must be that of the oldest request without a response.
* Both responses are registered before any use, so a response is acted on in the cycle after it
  arrives.

The iTLB request of a window never waits for the L1I of an older window. When no L1I request is
queued, a fresh translation goes to the L1I port in the same cycle that it is acted on. Otherwise it
joins an eight-entry queue of slot numbers, which cannot overflow because every entry holds a
different slot.

Fetch buffer
------------

The fetch buffer is a ring of 8 slots (``FETCH_SLOTS``) with three pointers: the tail, where slots
are allocated, the head, which is the window offered to the aligner, and the reclaim pointer, behind
which slots are free. Slots are allocated in ring order, so windows leave in program order.

The parameter ``RESERVED_SLOTS`` (default 1) keeps slots for the first fetch in safe state. It is a
credit, not a fixed slot number: normal fetch allocates only while fewer than ``FETCH_SLOTS -
RESERVED_SLOTS`` slots are occupied, so at most 7 slots are in use. No input uses the reserved slot
yet.

Each slot has a state and a squashed flag.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - State
     - Entered when
     - Left when
   * - ``SLOT_TRANSLATING``
     - The iTLB request is accepted, or a squash catches it unaccepted on the port
     - The iTLB response is acted on
   * - ``SLOT_QUEUED``
     - The translation has no fault and the L1I port does not take it at once
     - The L1I request is accepted, or a squash drops it before it was shown
   * - ``SLOT_FETCHING``
     - The L1I request is accepted
     - The L1I response is acted on
   * - ``SLOT_READY``
     - A target-fault window is allocated, the iTLB response has a fault or is stale, the L1I
       response is acted on, or a squash drops a queued request
     - The slot is allocated again

The head window is offered to the aligner while its slot is ``SLOT_READY``. The aligner pops it by
raising ``align_fetch_ready`` while ``fetch_align_valid`` is high, and the window stays unchanged until
then. A popped slot is freed in the same cycle.

Squash
------

In a cycle with ``ftq_squash.valid`` the unit accepts no block, and at the clock edge it empties the
block and token queues, marks every slot squashed, moves the head to the tail and advances the
3-bit epoch. A block, token or window handed over in the squash cycle is dropped by its receiver too.

Slots of the old path are reclaimed in ring order, one a cycle. A squashed slot is freed once no
response is pending for it, so a slot that is waiting for an iTLB or L1I response keeps its place
until that response returns and is dropped. A squashed slot that is already free of pending work can
wait behind an older one that is not.

A response is used only when its slot is not squashed and its epoch is the current one. The squashed
flag alone decides exactly, because the epoch wraps after eight squashes while a slow response may
still be pending.

Timing
------

Every output of the unit comes from registers or from logic on registers, with no path from an input
to an output in the same cycle. With an iTLB that answers ``t`` cycles after acceptance and an L1I
that answers ``l`` cycles after acceptance, a window is offered to the aligner ``4 + t + l`` cycles
after its block was accepted. When the aligner pops at once, a slot can be allocated again ``4 + t +
l`` cycles after it was allocated, so the seven normal slots sustain one window a cycle up to ``t + l
= 3``. This is the required rate with a 2-cycle L1I and a 1-cycle iTLB, with no slot to spare. Each
further cycle of latency lowers the rate to ``7 / (4 + t + l)`` windows a cycle.

While ``rst_n`` is low every valid and ready output is low and every response is ignored.

Checker
-------

``kh_fetch_checker`` is bound to ``kh_fetch`` by ``kh_fetch_bind.sv`` and reads the occupancy of the
fetch buffer from ``u_buffer``. It holds these assertions.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``a_reset_quiet``
     - Every valid and ready output is low in reset
   * - ``a_known_outputs``, ``a_known_inputs``
     - No unknown valid or ready bit after reset
   * - ``a_itlb_request_held``, ``a_l1i_request_held``
     - A request shown and not accepted is shown again next cycle with the same address and ID
   * - ``a_itlb_request_current``, ``a_l1i_request_current``
     - A request shown for the first time carries the current epoch
   * - ``a_itlb_vaddr_aligned``
     - The iTLB VA is a window base
   * - ``a_itlb_response_in_order``, ``a_l1i_response_in_order``
     - Each response carries the ID of the oldest request without a response
   * - ``a_l1i_after_translation``
     - An L1I request follows a fault-free translation of its slot, with the same epoch and the PA
       built from that translation
   * - ``a_outstanding_within_slots``
     - Outstanding iTLB and L1I requests never exceed the occupied slots
   * - ``a_reserved_slot_free``
     - Occupied slots never exceed ``FETCH_SLOTS - RESERVED_SLOTS``
   * - ``a_align_window_held``
     - An offered window stays offered and unchanged until popped, unless a squash intervenes
   * - ``a_align_window_shape``
     - Window base aligned, ``start_halfword`` below ``end_halfword``, ``end_halfword`` at most 16,
       a continuing window starts at halfword 0, and a window that is not the block's last ends at 16
   * - ``a_align_continues_in_order``
     - A continuing window follows the previous popped window of the same path
   * - ``a_token_held``, ``a_token_decode_path``, ``a_token_in_order``
     - A token stays until taken unless a squash intervenes, names the decode path, and follows the
       order in which blocks were accepted
