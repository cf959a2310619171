Delivery unit
=============

``kh_deliver`` takes uops from the decode path and from the micro-op cache, puts them back in
program order with the segment tokens that the router writes, checks that every uop follows the one
before it, and hands up to 6 uops a cycle to rename. It has three stages:

1. The two path queues and the segment order queue are written from their inputs.
2. The merge stage reads the head of the order queue and of both path queues, removes the
   ``segment_end_only`` entries and loads up to 6 uops into the check register.
3. The check stage compares the uops with the resume PC and writes those that pass into the
   delivery queue, which presents them to rename.

The two path queues and the segment order queue are placed in ``kh_deliver_paths``, with the
flops that present their heads to the merge. The merge logic is placed in its own module,
``kh_deliver_merge``. It holds no state: it reads the queues that ``kh_deliver_paths`` keeps and
returns the lanes for the check register and the count to pop from each queue. ``kh_deliver``
holds the check register and the delivery queue.

The head, tail and count of each of the four queues are kept by an instance of
``kh_queue_pointers`` (see Queue pointers).

A uop that either path hands over in cycle *t* can reach rename in cycle *t* + 3. The check has
its own stage so that the merge's selection and the check's compares are not in one cycle at
400 MHz.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Parameter
     - Default
     - Meaning
   * - ``DECODE_QUEUE_DEPTH``
     - 8
     - Entries of the decode-path queue, ``segment_end_only`` entries included. At least 4,
       because ``deliver_decode_ready`` asks for room for a whole group
   * - ``CACHE_QUEUE_DEPTH``
     - 24
     - Entries of the micro-op cache path queue. At least 12, because ``deliver_ucache_ready`` asks
       for room for a whole transfer. The default of 24 lets a transfer of 12 enter while the merge
       still holds up to 12 of the one before
   * - ``ORDER_QUEUE_DEPTH``
     - 16
     - Segment tokens held, one or two per FTQ entry
   * - ``MERGE_SEGMENTS``
     - 4
     - Segments that one merge step can close, across both paths. At most 6, and at most
       ``ORDER_QUEUE_DEPTH``, because the paths of that many tokens at the head are read
   * - ``DELIVERY_QUEUE_DEPTH``
     - 12
     - Uops held for rename. At least 6, because the check advances only with room for every lane
       of the check register. The default of 12 lets 6 uops a cycle enter while 6 leave

The formal jobs run the unit at smaller sizes than the defaults (``doc/verification.rst``, section
Jobs).

The queue depths need not be powers of two. Where an index has more values than its array has
entries (the cache-path and delivery queues, the cache input lanes, the check lanes and the merge's
tables of segment ends), the read is guarded by a compare with the array size. The compare always
holds, because pointers wrap at the depth, lane numbers are constants and at most
``MERGE_SEGMENTS`` tokens are counted, and it lets synthesis see that no read passes the end of its
array. The queue pointer checker asserts that every pointer stays below its depth.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Meaning
   * - ``soc_deliver_boot_pc``
     - in
     - Loaded into the resume PC in the first cycle after reset
   * - ``be_deliver_redirect_valid``, ``be_deliver_redirect_target``
     - in
     - Back-end redirect and its target, straight from the block port
   * - ``ftq_squash``
     - in
     - The FTQ's squash of a safe-state restart or a decoder redirect. The unit joins it with the
       back-end redirect (``squash_join`` in ``kh_pkg``): the squash is valid when either is, takes
       the back end's target when the back end's redirect is valid, and is a back-end squash exactly
       then. Below, "the squash" is this joined squash.
   * - ``fetch_deliver_token_valid``, ``fetch_deliver_token``, ``deliver_fetch_token_ready``
     - in, in, out
     - One segment token per segment, in program order. Ready while the order queue has a free
       entry.
   * - ``decode_deliver_valid``, ``decode_deliver_uop``, ``deliver_decode_ready``
     - in, in, out
     - Up to 4 lanes, contiguous from lane 0. Ready while the decode-path queue has room for 4,
       from a flop (see Readies).
   * - ``ucache_deliver_valid``, ``ucache_deliver_uop``, ``deliver_ucache_ready``
     - in, in, out
     - Up to 12 lanes of one cache segment, contiguous from lane 0, taken all together. Ready while
       the cache-path queue has room for 12, from a flop (see Readies).
   * - ``deliver_regs_decode_count``, ``deliver_regs_cache_count``
     - out
     - Uops that entered the delivery queue from each path (32 bits, wrapping)
   * - ``deliver_ftq_redirect_valid``, ``deliver_ftq_redirect``
     - out
     - Decoder redirect, from a register, held until the squash arrives
   * - ``deliver_ftq_redirect_source_valid``, ``deliver_ftq_redirect_source``
     - out
     - Source of the decoder redirect (``decoder_redirect_source_t``), from registers loaded with
       the redirect (see Branch and continuity check). These registers have no reset, so read them
       only while ``deliver_ftq_redirect_valid`` is high
   * - ``deliver_ftq_resume``
     - out
     - Resume point for the safe-state restart (``resume_point_t``), from registers
   * - ``ifu_rename_valid``, ``ifu_rename_uop``, ``rename_ifu_ready``
     - out, out, in
     - Up to 6 lanes, contiguous from lane 0. Ready takes every valid lane.

Every ready and valid output other than ``deliver_ftq_redirect_source_valid`` is low while
``rst_n`` is low and in the first cycle after it rises.

Readies
-------

``deliver_decode_ready`` and ``deliver_ucache_ready`` are driven by flops of ``kh_deliver_paths``,
so the ready chain through ``kh_decode`` and ``kh_uop_cache`` starts at a register. Each flop is
loaded with the room that its queue will have after the clock edge. The room is found for every
pop count that the merge can give, the pop count picks one result, and a squash sets the flop,
because it empties the queue. On the decode path the count plus the group's lanes is compared with
the limit. On the cache path the lanes are contiguous, so a transfer fits when the lane just past
the room is invalid, and the lane valids reach the flop through a single select. Both flops are
cleared by reset, as ``active_q`` is, and ``active_q`` is set at every later edge. A ready is
therefore high in exactly the cycles in which the unit is out of reset and the queue holds no more
than its depth less 4 (decode path) or 12 (cache path) entries.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Register
     - Reset
     - Loaded with
   * - ``decode_ready_q``
     - 0
     - Decode-path queue count after the edge at most ``DECODE_QUEUE_DEPTH`` - 4
   * - ``cache_ready_q``
     - 0
     - Cache-path queue count after the edge at most ``CACHE_QUEUE_DEPTH`` - 12

Queue pointers
--------------

``kh_queue_pointers`` steps the head by the pop count and, when ``push`` is high, the tail by the
push count, both with ``ring_add`` of ``kh_pkg`` so that the depth need not be a power of two. The
count moves by the pushes less the pops. ``flush`` empties the queue at the clock edge, whatever is
pushed or popped in that cycle. The module does not check for room, so the unit that drives it must
push no more than the free entries and pop no more than the count.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - 8
     - Entries of the queue, at least 2
   * - ``PUSH_COUNT_WIDTH``
     - 1
     - Width of ``push_count``
   * - ``POP_COUNT_WIDTH``
     - 1
     - Width of ``pop_count``

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Meaning
   * - ``flush``
     - in
     - Empty the queue
   * - ``push``, ``push_count``
     - in
     - Entries written at the tail in this cycle
   * - ``pop_count``
     - in
     - Entries removed at the head in this cycle
   * - ``head``, ``tail``, ``count``
     - out
     - The pointer and count registers

``kh_deliver_paths`` connects the first three instances and ``kh_deliver`` the last, as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Instance
     - Flush
     - Push
     - Pop
   * - ``u_decode_pointers``
     - Squash
     - Accepted decode group, its lane count
     - Entries the merge takes
   * - ``u_cache_pointers``
     - Squash
     - Accepted cache transfer, its lane count
     - Entries the merge takes
   * - ``u_order_pointers``
     - Squash
     - Accepted token, one entry
     - Tokens the merge closes
   * - ``u_delivery_pointers``
     - Back-end squash only
     - Lanes the check accepts
     - Lanes rename takes

Merge
-----

The merge follows the order queue. A token for the decode path takes entries from the head of the
decode-path queue up to and including the entry that closes the segment (``segment_last`` or
``segment_end_only``). A token for the micro-op cache path takes entries from the head of the
cache-path queue up to and including the uop with ``segment_last``. The token is popped when its
segment closes. If the segment is not closed within the entries present, or within the slots left in
the step, the merge takes what fits and keeps the token, and the next step goes on from there. Uops
wait in their queue until their token arrives.

A merge step has 6 slots and looks at the first ``MERGE_SEGMENTS`` tokens and the first 6 entries of
each path queue. The tokens are served in order, and each token starts in the slot after the last
entry of the token before it, whichever path that token names. A step therefore closes up to
``MERGE_SEGMENTS`` segments, and it switches between the paths as often as the tokens do. It ends at
the sixth slot, at a token that has not arrived, or after a token whose segment is not yet complete
in its queue.
``segment_end_only`` entries use a slot, close their segment and are then dropped, and the remaining
uops are packed into the check register from lane 0, in token order.

To keep the step within one cycle at 400 MHz, the merge does not follow the tokens one after
another. It numbers every entry of a path queue by the count of segments closed ahead of it in that
queue, so the entries of the *n*-th segment of a path carry the number *n*. For every token it counts
the tokens of each path ahead of it, which gives the segment number that the token owns in its queue,
and the entries of both paths that come before it in the step. A token starts when every token ahead
of it is complete and leaves a slot free, and an entry is taken when its token has started and its
slot is below 6. Every token and entry is decided in parallel from these counts.

The path of each of the first ``MERGE_SEGMENTS`` tokens is also held in a flop of
``kh_deliver_paths`` (``order_cache_q``), so the merge starts from flops instead of reading the
order queue through its head pointer. In every cycle these flops are loaded, for each pop count the
merge can give, with the paths at the head that the pop leaves, including a token written in that
cycle, and the pop count (or a flush) picks one set. They therefore always equal the queue entries
at the head, and the merge's result is the same as with a read of the queue.

For the same reason the entry numbers of the six cache-path slots at the head (the head plus 0 to 5,
modulo ``CACHE_QUEUE_DEPTH``) are held in flops (``cache_window_q``). They are loaded for each pop
count and picked by it, in the same way, so the merge reads the cache-path queue without the modulo
sum on its head pointer.

The micro-op cache never hands over a ``refetch`` or a ``segment_end_only`` lane, so the cache-path
queue does not store those flags.

The 12 entries at the tail of the cache-path queue are written in every cycle in which
``deliver_ucache_ready`` is high, with the cache lanes in order, whether they are valid, taken or
dropped. Ready leaves those entries free, and only an accepted transfer moves the tail, so an
entry that is not taken stays free. The lane valids, the skip and the squash therefore do not reach
the wide write enables. A skip that keeps lanes from lane 6 writes lanes 6 to 11 at the tail.

Merge skip
~~~~~~~~~~

When the decode-path, cache-path and order queues and the check register are all empty, and in the
same cycle the token port offers a cache token and the cache presents its lanes, delivery loads lanes
0 to 5 straight into the check register as cache-path uops, without ``refetch`` or ``incomplete``.
A segment of at most 6 lanes then uses neither queue. For a longer segment, the lanes from lane 6 go
into the cache-path queue from lane 0 of its tail and the token goes into the order queue, so the
merge closes the segment from there as it would any partly merged segment. A uop that the cache hands
over in cycle *t* reaches rename in cycle *t* + 2 instead of *t* + 3.

The skip is not taken for a decode-path token, because the decode queue must collect a segment that
ends only at its ``segment_end_only`` entry, nor in a cycle that drops its inputs (a squash, a pending
decoder redirect or a halt). The decision to skip and the lane shift read registers only (the counts,
the check register's valid bit, the token queue and the uop register), so the squash stays off the
lane select. The uop counters count the skipped lanes from the check register as cache-path uops.
The delivery queue stays in front of rename, so ``ifu_rename_valid`` does not depend on the check's
compares.

Branch and continuity check
---------------------------

The check compares all lanes in parallel. Lane 0 must have the resume PC and lane *i* + 1 must have
the ``next_pc`` of lane *i*. Lanes are accepted in order until the first lane that stops the group:

* A lane whose PC does not match is not delivered. The decoder redirect names its ``ftq_index`` and
  ``pc``, with ``target`` set to the expected PC and ``retry`` low.
* A ``refetch`` lane with a matching PC is not delivered. The redirect has ``target`` equal to its
  own ``pc``. ``retry`` is high, except for an ``incomplete`` lane, whose straddler is fetched again
  without the mark so that an uncorrectable status on that fetch still gets its one refetch.
* A trap uop with a matching PC is delivered, and the unit halts behind it.

The lanes behind the stopping lane are dropped. The check stage advances only when the delivery
queue has room for every lane in the check register, so an accepted lane is never lost.

The redirect source gives the ``ftq_index``, ``pc``, ``compressed`` and ``cfi`` of the uop in front
of the rejected lane, whose ``next_pc`` the lane failed. That uop is an earlier accepted lane of the
same group, or else the last uop that entered the delivery queue since the last squash.
``deliver_ftq_redirect_source_valid`` is high only for a PC mismatch that has such a uop. A refetch
redirect, and a mismatch on the first uop after a squash, carry no source.

The decoder redirect is raised from a register in the next cycle and held until the squash
arrives. From the cycle the redirect is raised, and from the cycle after a trap uop is accepted,
every token, decode group and cache transfer is accepted and dropped, the merge stops and the check
register is emptied, until a squash.

Resume PC
---------

The resume PC is the PC that the next uop must have. It is loaded from ``soc_deliver_boot_pc`` in
the first cycle after reset and from the squash target on every squash. Otherwise it is
advanced to the ``next_pc`` of the last uop that enters the delivery queue in a cycle. The squash
selects last, ahead of the register and of the delivery queue's write enables, because the back-end
redirect arrives late from the block port. Note that a
trap uop carries ``next_pc`` zero, so the resume PC reads zero behind an accepted trap until the
next squash.

Resume point
~~~~~~~~~~~~

``deliver_ftq_resume`` tells the FTQ where a safe-state restart continues. All of its fields come from
registers.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - ``halted``
     - A trap uop has been accepted and no squash has followed. The safety controller then changes
       mode without a restart
   * - ``entry_valid``, ``entry``
     - FTQ index of the last uop that entered the delivery queue. A back-end squash clears
       ``entry_valid``, and a squash from inside the unit (decoder redirect or restart) keeps it,
       because the delivery queue is kept too
   * - ``pc``
     - The resume PC

No uop enters the delivery queue in a squash cycle, so the resume point that you read in that cycle
is final. The FTQ relies on this when a restart and a decoder redirect meet.

Uop counters
------------

``deliver_regs_decode_count`` and ``deliver_regs_cache_count`` count the uops that enter the delivery
queue from the decode path and from the micro-op cache path. Each uop carries its path from the
merge through the check register for this purpose. Uops that the check rejects, and
``segment_end_only`` entries, are not counted. The counters reset to zero, wrap at 32 bits and are not
cleared by a squash.

The counters are updated one cycle after the uops enter the delivery queue, so that the adders stay
off the check path. A read therefore lags the delivery queue by two cycles.

Squash
------

In a squash cycle the unit drops both path queues, the order queue, the check register, the halt
and the pending decoder redirect at the clock edge, and it drops the inputs presented in that cycle.
A back-end squash also clears the delivery queue.
A transfer to rename in the same cycle still takes place, and the back end drops it.

Checker
-------

``kh_deliver_checker`` is bound to every instance by ``kh_deliver_bind``. It asserts:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Property
   * - Reset
     - Readies, valids and the redirect are low while ``rst_n`` is low, and none is X afterwards
   * - Queues
     - Decode ready only with room for 4, cache ready only with room for 12, and the lanes that
       the check accepts fit in the delivery queue
   * - Readies
     - Decode ready equals ``active_q`` with room for 4 in the decode-path queue, and cache ready
       ``active_q`` with room for 12 in the cache-path queue, in every cycle out of reset
   * - Cache lanes
     - Lanes contiguous from lane 0, ``segment_last`` on the last valid lane only, no ``refetch`` or
       ``segment_end_only`` lane
   * - Merge
     - A walk of the tokens in order, taking for each token entries from the queue that it names up
       to the close of its segment, within 6 slots and ``MERGE_SEGMENTS`` tokens, gives exactly the
       entries taken from each queue, the tokens popped and the uops in the check lanes, in order.
       Every merged uop has the FTQ index of its token. The merge fires whenever that walk takes an
       entry and the check register is free.
   * - Merge skip
     - A skip comes only with every queue and the check register empty, a cache token on the port,
       cache lanes and no squash or blocked path, with the token's FTQ index on lane 0. The check
       register then holds exactly lanes 0 to 5 of the cache port, and the cache-path and order
       queues are written only for lanes beyond lane 5, with that many entries
   * - Counters
     - Each counter equals its value of the cycle before plus the uops of its path that entered the
       delivery queue two cycles before, and both are zero in reset
   * - Lanes
     - Decode input, check register, accepted lanes and rename lanes are contiguous from lane 0
   * - Redirect
     - Raised only by a failed check in the cycle before, held with a stable payload until the
       squash, low after a squash, with the payload of the first rejected lane, and no merge,
       check or queue write while it is pending
   * - Trap
     - No lane accepted behind a trap in its group, and no delivery queue write after it until a
       squash
   * - Resume PC
     - ``deliver_ftq_resume.pc`` holds the boot PC after reset, the squash target after a squash
       and the ``next_pc`` of the last accepted lane, and is otherwise unchanged. Every accepted lane
       has the expected PC
   * - Resume point
     - ``halted`` equals the trap state. ``entry_valid`` is low after reset
       and after a back-end squash, and after a write it holds the FTQ index of the last accepted
       lane. Otherwise both are unchanged. No delivery queue write in a squash cycle

No assertion covers ``deliver_ftq_redirect_source`` or its valid bit.

``kh_queue_pointers_checker`` is bound to every instance of ``kh_queue_pointers`` by
``kh_queue_pointers_bind``. It asserts that the queue is empty after reset and after a flush, that
the count stays within the depth and both pointers below it, that the tail lies the count past the
head (modulo the depth), that no push exceeds the free entries and no pop the count, and that
without a flush the count moves by the pushes less the pops. Entries popped in a cycle do not count
as free for that cycle's push.

``kh_deliver_order_checker``, bound by ``kh_deliver_order_bind``, also asserts that the merge's head
flops equal a read of the queues through the head pointers. Every ``order_cache_q`` flag of a token
present in the order queue must match that token's path, and every ``cache_window_q`` entry number
must be the cache-path head plus its slot, modulo the depth. These assertions run in simulation. The formal
jobs do not include them.

``kh_ifu_checker``, bound to ``kh_ifu`` by ``kh_ifu_bind``, checks the top's ports: every valid and
ready low while ``rst_n`` is low, no X on valids and status levels after reset, rename lanes
contiguous from lane 0, and iTLB and L1I requests held with a stable address and ID until ready.
