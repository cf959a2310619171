Delivery unit
=============

``kh_deliver`` takes decoded uops from the decode path, puts them back in program order with the
segment tokens that the router writes, checks that every uop follows the one before it, and hands
up to 6 uops a cycle to rename. It has three stages:

1. The path queues and the segment order queue are written from their inputs.
2. The merge stage reads the head of the order queue and the decode-path queue, removes the
   ``segment_end_only`` entries and loads up to 6 uops into the check register.
3. The check stage compares the uops with the resume PC and writes those that pass into the
   delivery queue, which presents them to rename.

A uop that the decode unit hands over in cycle *t* can reach rename in cycle *t* + 3. The check has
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
     - Entries of the decode-path queue, ``segment_end_only`` entries included. At least 6.
   * - ``ORDER_QUEUE_DEPTH``
     - 16
     - Segment tokens held, one per FTQ entry
   * - ``DELIVERY_QUEUE_DEPTH``
     - 12
     - Uops held for rename. At least 12, so that 6 uops a cycle can enter while 6 leave.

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
   * - ``ftq_squash``
     - in
     - Squash broadcast from the FTQ
   * - ``fetch_deliver_token_valid``, ``fetch_deliver_token``, ``deliver_fetch_token_ready``
     - in, in, out
     - One segment token per fetch block, in program order. Ready while the order queue has a free
       entry.
   * - ``decode_deliver_valid``, ``decode_deliver_uop``, ``deliver_decode_ready``
     - in, in, out
     - Up to 4 lanes, contiguous from lane 0. Ready while the decode-path queue has room for 4.
   * - ``deliver_ftq_redirect_valid``, ``deliver_ftq_redirect``
     - out
     - Decoder redirect, from a register, held until the squash arrives
   * - ``deliver_resume_pc``
     - out
     - The resume PC register
   * - ``ifu_rename_valid``, ``ifu_rename_uop``, ``rename_ifu_ready``
     - out, out, in
     - Up to 6 lanes, contiguous from lane 0. Ready takes every valid lane.

Every ready and valid output is low while ``rst_n`` is low and in the first cycle after it rises.

Merge
-----

The merge follows the head of the order queue. While the head token names the decode path, it takes
entries from the head of the decode-path queue up to and including the entry that closes the segment
(``segment_last`` or ``segment_end_only``) and then pops the token. If the segment is not closed
within the entries present, it takes what is there and keeps the token. A merge step reads at most 6
entries and closes at most two segments, so 6 uops a cycle are reached whenever the blocks hold 6
uops or more. Uops wait in the queue until their token arrives.

``segment_end_only`` entries close a segment and are then dropped, and the remaining uops are packed
into the check register from lane 0. A token for the micro-op cache path cannot arrive yet. If one
does, the merge stops at it and the checker reports it.

The micro-op cache path queue plugs in at the merge. The count of leading decode-path tokens then
becomes a run of tokens of either path, and each of the two segments of a step selects its lanes
from the queue that its token names.

Branch and continuity check
---------------------------

The check compares all lanes in parallel. Lane 0 must have the resume PC and lane *i* + 1 must have
the ``next_pc`` of lane *i*. Lanes are accepted in order until the first lane that stops the group:

* A lane whose PC does not match is not delivered. The decoder redirect names its ``ftq_index`` and
  ``pc``, with ``target`` set to the expected PC and ``retry`` low.
* A ``refetch`` lane with a matching PC is not delivered. The redirect has ``target`` equal to its
  own ``pc`` and ``retry`` high.
* A trap uop with a matching PC is delivered, and the unit halts behind it.

The lanes behind the stopping lane are dropped. The check stage advances only when the delivery
queue has room for every lane in the check register, so an accepted lane is never lost.

The decoder redirect is raised from a register in the next cycle and held until ``ftq_squash``
arrives. From the cycle the redirect is raised, and from the cycle after a trap uop is accepted,
every token and decode group is accepted and dropped, the merge stops and the check register is
emptied, until a squash.

Resume PC
---------

The resume PC is the PC that the next uop must have. It is loaded from ``soc_deliver_boot_pc`` in
the first cycle after reset and from ``ftq_squash.target`` on every squash. Otherwise it is
advanced to the ``next_pc`` of the last uop that enters the delivery queue in a cycle. Note that a
trap uop carries ``next_pc`` zero, so the resume PC reads zero behind an accepted trap until the
next squash.

Squash
------

In a cycle with ``ftq_squash.valid``, the unit drops the path queues, the order queue, the check
register, the halt and the pending decoder redirect at the clock edge, and it drops the inputs
presented in that cycle. When ``ftq_squash.from_backend`` is set it also clears the delivery queue.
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
     - Counts within their depths, no write without room, no pop past the count, decode ready only
       with room for 4
   * - Tokens
     - Every token names the decode path, and every merged uop has the FTQ index of its token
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
     - Boot PC after reset, squash target after a squash, ``next_pc`` of the last accepted lane,
       otherwise unchanged, and every accepted lane has the expected PC

``kh_ifu_checker``, bound to ``kh_ifu`` by ``kh_ifu_bind``, checks the top's ports: every valid and
ready low while ``rst_n`` is low, no X on valids and status levels after reset, rename lanes
contiguous from lane 0, and iTLB and L1I requests held with a stable address and ID until ready.
