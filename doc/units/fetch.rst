Fetch
=====

The fetch unit (``kh_fetch``) takes fetch blocks from the FTQ in order and offers each block to the
micro-op cache as a lookup. When the lookup's result comes back, the router decides the path of the
block: the cache supplies it, the decode path supplies it, or the cache supplies its start and the
decode path the rest. For every segment the router writes one token into the order queue of
delivery, in program order. Decode segments are split into 32-byte windows, which are translated in
the iTLB, read from the L1I and handed to the aligner in program order.

The unit is split into three modules and a package. ``kh_fetch`` holds the router and drives the
micro-op cache ports, ``kh_fetch_window`` holds the decode segment queue and drives the iTLB request
port, and ``kh_fetch_buffer`` holds the fetch buffer, the L1I request port and the aligner port. The
segment type that the router and the segment queue share is in ``kh_fetch_pkg``. Every file must be
listed in ``rtl/kh_ifu.f``, with ``kh_fetch_pkg.sv`` first and ``kh_fetch.sv`` last.

Blocks and lookups
------------------

The router is shown the FTQ's oldest waiting entry while ``ftq_fetch_queue_valid`` is high. When
nothing waits, it takes P3's block in its write cycle instead, through the write bypass: while
``ftq_fetch_bypass_open`` and ``bpu_fetch_write_valid_p3`` are high and the unit is not in safe state,
the block shown is ``bpu_fetch_block_p3``. The FTQ raises the flag from its registers, and the P3
block and valid come straight from the prediction pipeline (``doc/units/bpu_ftq.rst``, section Write
bypass). A block shown is accepted when ``fetch_ftq_ready`` is high. It enters an eight-entry flight
queue, where it stays until it is routed, and ``fetch_ftq_ready`` is high while
that queue has a free entry. On acceptance the router checks the block end against the start,
because a predicted end is only a hint. An end that is not within the 32 bytes after ``start_pc`` is
replaced by the end of the start window, with ``END_WINDOW``, ``CFI_NONE`` and ``next_pc`` set to that
window end. Everything after this point, including the lookup, sees the checked block, and the
continuity check in delivery repairs the path. The one exception is the ``next_pc`` of the segment's
last window, which keeps the predicted value, where the next block starts. The aligner needs it to
tell whether a straddler at the window end will be joined by a continuing window.

The lookup of a block is shown in the cycle after the block is accepted, and lookups leave in FTQ
order without waiting for results. The router keeps issuing lookups while results are outstanding,
so several blocks can be in the cache pipeline at once.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Port
     - Direction
     - Use
   * - ``fetch_ucache_lookup_valid``
     - out
     - A lookup is shown. It stays shown with the same contents until accepted, except that it is
       withdrawn in a squash cycle.
   * - ``fetch_ucache_lookup``
     - out
     - ``pc`` is the block's ``start_pc``, ``block`` is the checked block and ``ftq_index`` its FTQ
       index
   * - ``ucache_fetch_lookup_ready``
     - in
     - The cache takes the lookup
   * - ``ucache_fetch_result_valid``, ``ucache_fetch_result``
     - in
     - Result of the oldest lookup not yet answered, held until taken
   * - ``fetch_ucache_result_ready``
     - out
     - The router takes the result. It depends on registers only: a lookup is outstanding, two token
       entries and one segment entry are free.
   * - ``fetch_ucache_result_accept``
     - out
     - Given with a taken result. High when the router uses the hit as a cache segment, so the cache
       hands its uops to delivery. Low for a miss and for a hit that is not used.

A lookup is made for every block, also for a block that the rules below will send to decode, so the
result stream stays aligned with the flight queue. The one exception is the first block after a
squash, which the router can route against the cache's early lookup (section Early routing).

Early routing
-------------

After a back-end or decoder redirect the cache looks the restart PC up on its own and holds the
result in U2 (``doc/units/uop_cache.rst``, section Early lookup). The router routes a block in the
cycle it accepts it, against that result, when all of the following hold:

- the flight queue is empty, which after a squash means that the block is the first one,
- the block comes through the write bypass in its write cycle,
- ``ucache_fetch_early_ready`` is high, and the token and segment queues have room,
- the unit is not in safe state.

The router then raises ``fetch_ucache_early_take`` with P3's block on ``fetch_ucache_early_block``,
which the cache uses in place of a lookup's block. The block passes the router as a wire, without
the end check, and the cache checks the end against the start by the same rule, selects the result
of that end and cuts the lanes and attaches the predictions. Routing follows the rules below
unchanged. The block is not sequential, so the required start is its ``start_pc`` and a hit is
accepted when ``lookup_pc`` equals it. A miss, or a hit that ends before the block end, writes a
decode segment as usual. The block enters the flight queue already looked up and routed.

A block accepted without the early result raises ``fetch_ucache_early_drop``, which makes the cache
discard any early lookup still in U1 or U2, and is looked up as usual. The router never waits for
the early result.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Port
     - Direction
     - Use
   * - ``ftq_fetch_bypass_open``
     - in
     - The FTQ's write bypass is open. From the FTQ's registers
   * - ``bpu_fetch_write_valid_p3``, ``bpu_fetch_block_p3``
     - in
     - P3's block in its write cycle, straight from the P3 flops
   * - ``ucache_fetch_early_ready``
     - in
     - The cache holds an early result and its uop register is free
   * - ``fetch_ucache_early_take``
     - out
     - The accepted block is routed against the early result
   * - ``fetch_ucache_early_block``
     - out
     - P3's block as written, unchecked, with ``pc`` its ``start_pc`` and its FTQ index
   * - ``fetch_ucache_early_drop``
     - out
     - A block was accepted without the early result

Routing
-------

The head block of the flight queue is routed in the cycle that its result is taken. The router keeps
three facts about the previous segment: whether it went to decode and ended at a window end where a
straddling half may be carried over, whether it was a cache segment, and the end PC that the cache
reported for it. It also notes whether a block has been routed since the last squash or reset. A
block is sequential when its ``start_pc`` equals the checked end of the previous accepted block.
Every block is routed by the first rule that applies.

1. A block with a target fault goes to decode, from its start.
2. A sequential block after a decode segment that ended at a window end, and was not marked
   ``cache_follows`` (below), goes to decode as a continuation. Its first window has ``continues``
   set. Only the aligner knows whether a straddling half is carried over, so the cache result is not
   used.
3. The required start is the previous cache segment's end PC when the previous segment was a cache
   segment, the block is sequential and that end lies before the block end. Otherwise it is the
   block's ``start_pc``. A cache segment whose last line straddled ends two bytes into the next
   window, so the required start of the next block can be its window base plus 2.
4. A hit whose ``lookup_pc`` equals the required start is accepted as a cache segment. When the
   result's ``block_done`` is low, the rest of the block, from the result's ``end_pc`` to the block
   end, is a decode segment.
5. Any other result goes to decode, from the required start.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Case
     - Tokens
     - Decode segment
   * - Target fault
     - decode
     - From ``start_pc``, with the fault on every window
   * - Continuation after a decode segment that ended at a window end
     - decode
     - From ``start_pc`` (a window base), first window ``continues=1``
   * - Miss, or hit at another PC than the required start
     - decode
     - From the required start, ``continues=0``
   * - Hit at the required start, ``block_done=1``
     - cache
     - None
   * - Hit at the required start, ``block_done=0``
     - cache, then decode
     - From ``end_pc``, ``continues=0``

A decode segment that starts at the window base plus 2 has ``start_halfword`` 1 in its first window.
A remainder can start anywhere in the block, including halfword 1 after a straddling line and
anywhere in the block's second window. When it starts in the second window, it is a single window.
Rule 3 keeps the block start when the previous cache segment's end lies at or beyond the block end,
because the decode segment would otherwise be empty. This happens only after a misprediction, and
the continuity check repairs it.

After the decision the previous-segment facts are updated. A decode segment, with or without a cache
segment ahead of it, records whether the block ends at a window end. A cache segment that finishes
its block records the result's ``end_pc``.

A decode segment that ends at a window end is marked ``cache_follows`` when its block was routed
with a result whose ``next_base_line`` is set, it is not the first block routed since a squash or
reset, and its window end is not the one held in the no-follow register. The cache holds a line at
that window end, so the next block is expected to hit there, and the segment then records that it
did not end at a window end, which keeps rule 2 off the next block. The mark goes to the segment's
last window, where the aligner gives up a straddler at the window end at once instead of holding it
(``doc/units/align.rst``, section Straddling instructions). Routing does not depend on the hint
being right:

- Without a straddler, the next block is routed by rules 3 to 5 from its start, from the cache when
  it still hits there and from decode without ``continues`` otherwise.
- With a straddler, the line at the window end is stale or was decoded from another entry. The
  straddler leaves as an incomplete lane, and delivery refetches it and drops every uop behind it.
  The block that ends at that window end after the refetch is the first one routed since the squash,
  so it is not marked, and rule 2 joins the two halves.

Every squash from delivery whose target is the last halfword of its window, as the refetch of a
given-up straddler is, loads the no-follow register with the following window. Reset clears it, and
back-end squashes leave it. Only the FTQ's squash loads it, so the window is formed from that
squash's target, and the back-end redirect only holds the load off. A segment that ends at that window end is not marked again on later
passes, so a stale line behind a straddler costs one refetch rather than one a pass. A decoder
redirect to the last halfword for another reason, such as a branch target there, only keeps rule 2
at that window end.

The hint comes from a register of the cache and is written into registers of the router, so it is
not on the path from the result to ``fetch_ucache_result_accept``.

Tokens are written into a four-entry token queue, up to two a cycle, so a block with a cache segment
and a remainder writes ``{PATH_UOP_CACHE, ftq_index}`` and then ``{PATH_DECODE, ftq_index}`` in one
cycle. The queue offers one token a cycle to delivery. ``retry`` is carried to the first window of a
decode segment that starts at the block start, and dropped when a cache segment takes the block
start.

Decode segments
---------------

Decode segments wait in a two-entry segment queue. The head segment offers one window a cycle for a
slot in the fetch buffer. A two-window segment offers its first window and then its second, and it
leaves the queue when its last window gets a slot. The fields of each window are set as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Field
     - First window of the segment
     - Second window of the segment
   * - ``base_pc``
     - Window base of the segment start
     - Next window base
   * - ``start_halfword``
     - Halfword of the segment start
     - 0
   * - ``end_halfword``
     - ``end_pc[4:1]`` of the block when the block ends inside the window, else 16
     - ``end_pc[4:1]``
   * - ``block_last``
     - 1 when the segment has one window
     - 1
   * - ``continues``
     - 1 for a continuation (routing rule 2), else 0
     - 1
   * - ``cache_follows``
     - The segment's mark when ``block_last``, else 0
     - The segment's mark
   * - ``retry``
     - The block's ``retry`` when the segment starts at the block start
     - 0
   * - ``end_kind``, ``end_cfi``, ``next_pc``
     - The block's fields when ``block_last``, else ``END_WINDOW``, ``CFI_NONE`` and the next window base
     - The block's fields
   * - ``branch_valid``
     - Slots in this window of the block (``branch_offset`` below 16 for the block's first window,
       16 or more for its second)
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

A segment has a second window only when it starts in the block's first window and the block ends in
the next window, not on its base.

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
RESERVED_SLOTS`` slots are occupied, so at most 7 slots are in use. In safe state all 8 slots may be
allocated (section Safe state).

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

The unit gets the back-end redirect from the block port (``be_fetch_redirect_valid`` and
``be_fetch_redirect_target``) and the FTQ's squash of a safe-state restart or a decoder redirect
(``ftq_squash``), and joins them with ``squash_join`` of ``kh_pkg``, back end first. In a cycle with
the joined squash the unit accepts no block, routes no result, gives no
``fetch_ucache_result_accept`` and withdraws its lookup. At the clock edge it empties the flight,
segment and token queues, clears the previous-segment facts, marks every slot squashed, moves the
head to the tail and advances the 3-bit epoch. A token or window handed over in the squash cycle is
dropped by its receiver too. The cache drops its own pipeline on the same squash, so every result
after the squash answers a lookup made after it. Because no lookup of the old path is shown in the
squash cycle, this holds even for a lookup that the cache would have taken in that cycle. The first
block after a squash is not sequential, so it is routed from its start.

Slots of the old path are reclaimed in ring order, one a cycle. A squashed slot is freed once no
response is pending for it, so a slot that is waiting for an iTLB or L1I response keeps its place
until that response returns and is dropped. A squashed slot that is already free of pending work can
wait behind an older one that is not.

A response is used only when its slot is not squashed and its epoch is the current one. The squashed
flag alone decides exactly, because the epoch wraps after eight squashes while a slow response may
still be pending.

Safe state
----------

The safety controller drives ``safety_fetch_safe_state``, and the FTQ reads ``fetch_ftq_idle`` to keep
exactly one block in flight.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Use
   * - ``safety_fetch_safe_state``
     - in
     - Safe-state level, from a register of the controller
   * - ``fetch_ftq_idle``
     - out
     - From a register. High while the unit holds no block in the flight queue, no decode segment
       and no window of the current path that the aligner has not popped. Squashed slots waiting
       for their responses do not count. It is high in the cycle after a squash

While the level is high the router works as follows:

- No lookup is started. A lookup already shown stays on the port until the cache takes it, and its
  block is routed with its result as usual.
- A block that was not looked up is routed in the cycle after it was accepted, without a result, to
  decode from its ``start_pc``. A continuation after a window-end decode segment still has
  ``continues`` set. Such a block gives one decode token and no accept.
- A window gets a slot only while no live window is in the buffer, so the next window is requested
  only after the aligner has popped the previous one. A two-window block therefore fetches its
  windows one after the other.
- All 8 slots may be allocated. The buffer opens the reserved slot one cycle after the level rises,
  because the restart squashes the old path in the cycle the level rises, so no window of the old
  path can take the reserved slot.

A fresh iTLB request that is shown and not yet accepted keeps its credit when the level changes, so
no request is withdrawn. The level can change without a squash when delivery is halted behind a trap.

From the cycle in which the FTQ writes the first safe-state block, the router accepts it in the next
cycle, routes it in the one after and shows the iTLB request in the third, with the reserved slot when
the other 7 are held by squashed requests. These are the 3 cycles that the entry budget of the safety
controller specification (section Safe state, Entry) gives to routing.

Timing
------

Every output of the unit comes from registers or from logic on registers, except
``fetch_ucache_result_accept``, which depends on the result in the same cycle, the lookup valid,
which is withdrawn in a squash cycle, and the early routing outputs (``fetch_ucache_early_take``,
``fetch_ucache_early_drop`` and ``fetch_ucache_early_block``), which follow the P3 inputs and the FTQ's
port in the same cycle. ``fetch_ucache_result_ready`` and ``fetch_ftq_ready`` depend on registers only.

The bypass valid is an AND of P3's valid, the FTQ's flag and the safe-state level, so no logic
of the FTQ lies between P3 and the router. The early block is a wire from the P3 inputs to the cache
port, and the end check and the select of the result by the block end lie in the cache. The routing
select reads the flight pointers only. The figures are in the synthesis summary of ``make synth``.

The lookup of a block is shown one cycle after the block is accepted. The flight queue holds 8
blocks and ``fetch_ftq_ready`` does not count a block routed in the same cycle, so one block a cycle
is sustained while the cache answers at most 6 cycles after it takes the lookup. Each cycle of
further delay lowers the rate to ``8 / (c + 2)`` blocks a cycle for a result taken ``c`` cycles after
the lookup.

With an iTLB that answers ``t`` cycles after acceptance and an L1I that answers ``l`` cycles after
acceptance, the first window of a decode segment is offered to the aligner ``4 + t + l`` cycles after
the block was routed. When the aligner pops at once, a slot can be allocated again ``4 + t + l``
cycles after it was allocated, so the seven normal slots sustain one window a cycle up to ``t + l =
3``. This is the required rate with a 2-cycle L1I and a 1-cycle iTLB, with no slot to spare. Each
further cycle of latency lowers the rate to ``7 / (4 + t + l)`` windows a cycle.

While ``rst_n`` is low every valid and ready output is low and every response is ignored.

Checker
-------

``kh_fetch_checker`` is bound to ``kh_fetch`` by ``kh_fetch_bind.sv`` and reads the occupancy of the
fetch buffer from ``u_buffer``, that of the segment queue from ``u_window`` and the checked end of
P3's block from ``bypass_block``. It forms the block shown from the FTQ's queue and the write bypass
by the rule of section Blocks and lookups. It holds these assertions.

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
   * - ``a_slots_within_ring``
     - Occupied slots never exceed ``FETCH_SLOTS``
   * - ``a_reserved_slot_free``
     - A slot beyond ``FETCH_SLOTS - RESERVED_SLOTS`` is allocated only in safe state, or for a
       request shown before the level fell
   * - ``a_safe_no_new_lookup``
     - In safe state a lookup is shown only if it was shown and not taken in the cycle before
   * - ``a_direct_route_unlooked``
     - A block routed without a result is routed in safe state, outside a squash, was never looked
       up and gets no accept
   * - ``a_safe_one_window``
     - In safe state a window gets a slot only while no live window is in the buffer
   * - ``a_idle_matches_state``, ``a_idle_after_squash``
     - ``fetch_ftq_idle`` is high exactly when the flight queue, the segment queue and the live
       part of the buffer are empty, and it is high after a squash
   * - ``a_align_window_held``
     - An offered window stays offered and unchanged until popped, unless a squash intervenes
   * - ``a_align_window_shape``
     - Window base aligned, ``start_halfword`` below ``end_halfword``, ``end_halfword`` at most 16,
       a continuing window starts at halfword 0, and a window that is not the block's last ends at 16
   * - ``a_align_continues_in_order``
     - A continuing window follows the previous popped window
   * - ``a_lookup_in_order``
     - Every accepted block is looked up once, in order, with ``pc`` equal to its ``start_pc``,
       except blocks routed in safe state without a lookup
   * - ``a_lookup_held``
     - A lookup shown and not taken is shown again next cycle unchanged, unless a squash intervenes
   * - ``a_lookup_block_end``
     - The looked-up block ends after its start and within 32 bytes of it
   * - ``a_lookup_quiet_in_squash``
     - No lookup and no accept in a squash cycle
   * - ``a_result_outstanding``, ``a_result_ready_outstanding``
     - A result and the router's ready come only while a lookup is outstanding
   * - ``a_result_held``
     - A result shown and not taken stays unchanged, unless a squash intervenes
   * - ``a_result_hit_shape``
     - A hit has ``lookup_pc`` at the block start or its window base plus 2, ``end_pc`` after
       ``lookup_pc`` and at most 2 bytes past the block end, and ``block_done`` exactly when
       ``end_pc`` reaches the block end
   * - ``a_accept_on_hit``
     - Accept comes only with a taken hit or an early routing, never for a target-fault block
   * - ``a_early_first_block``
     - An early routing takes a block accepted through the write bypass while no lookup or result is
       outstanding, outside safe state, with the cache ready, and hands the cache P3's block
       unchanged with its start and index
   * - ``a_early_block_end``
     - The router's checked end of an early routed block lies after its start and within 32 bytes
       of it
   * - ``a_early_drop_on_block``
     - A drop comes only with an accepted block that is not routed early
   * - ``a_early_result_shape``
     - An early hit has the same shape against the accepted block and its checked end as
       ``a_result_hit_shape``
   * - ``a_token_held``
     - A token stays until taken unless a squash intervenes
   * - ``a_token_in_order``
     - Tokens match the routed results: a cache token for every accepted hit, then a decode token
       for every block or remainder that goes to decode
   * - ``a_segment_in_order``
     - Decode segments reach the aligner in the order they were routed
   * - ``a_segment_windows_one_block``
     - The second window of a segment continues the first and has the same FTQ index
   * - ``a_remainder_start``
     - The first window of a remainder starts at the result's ``end_pc``, with ``continues`` and
       ``retry`` low
   * - ``a_decode_segment_start``
     - Any other decode segment starts at the block start, or 2 bytes after it without
       ``continues``
   * - ``a_cache_follows_shape``
     - A window with ``cache_follows`` is ``block_last`` and ends at halfword 16
   * - ``a_cache_follows_no_join``
     - The first window of a continuation never follows a popped window with ``cache_follows``
   * - ``a_cache_follows_routed``
     - A segment is marked only when a block has been routed since the last squash and the result
       routed with it has ``next_base_line``
   * - ``a_cache_follows_not_refetched``
     - No segment is marked that ends at the window after the target of the last squash to a
       window's last halfword

The checker does not rebuild the required start of each block, so an accept given for a hit at the
wrong start is caught by the testbench model, not by these assertions.

Known limits
------------

Rule 2 still applies after a window-end decode segment when the cache held no line at that window
end, which is the usual case when a straddling instruction crosses it (the cache then holds the line
at the window base plus 2). The next block is then decoded in full even when it would hit, and rule 2
ends only when a decode segment finds a line at its window end, a block ends before a window end, or
a taken transfer or a redirect comes. Such continuations are counted as ``continuation_hit`` and
``continuation_miss`` in the cycle accounting of ``make throughput``. The fill's dropped lines are not
counted by cause, so the runs do not show how many of the continuation misses they explain. A loop
whose window ends are crossed by straddlers one after another is therefore decoded in full up to
its back edge, although the cache holds its lines at base plus 2. ``next_base_line`` reports only a
line at halfword 0, because using a line at halfword 1 would need a continuation window of one
halfword ahead of a cache segment in the same block, which the router, the window builder and the
aligner do not form.

A stale line at the window base behind a straddler costs one refetch, after which the no-follow
register holds that window end. The register has one entry, and every delivery squash to the last
halfword of a window loads it, a decoder redirect to a branch target there included. A loop with two
or more such window ends, or with such a redirect on every pass, therefore reloads it in turn, and
each stale line then costs one refetch a pass. The stale line is not cleared. It can also be written
again by the fill, since the fill takes the decode lanes that delivery accepts and drops behind a
redirect. No test measures how often this happens.
