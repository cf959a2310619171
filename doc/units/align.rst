Aligner
=======

The aligner (``kh_align``) cuts the head window of the fetch buffer into instructions and hands up
to four of them a cycle to the decoders. It finds every instruction start of the window's segment
at once, routes the first four starts to lanes 0 to 3 in program order, and pops the window in the
cycle in which its last instruction leaves. A window with more than four instructions takes one
cycle for every four, and a joined or given-up half from the window before takes lane 0 of its
first cycle. The lanes go through one output register, so decode sees them one cycle after the
window was presented.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``be_align_redirect_valid``
     - in
     - 1
     - Back-end redirect from the block port (``be_ifu_redirect_valid``)
   * - ``be_align_redirect_target``
     - in
     - 40
     - Its target (``be_ifu_redirect.target``)
   * - ``ftq_squash``
     - in
     - ``squash_t``
     - The FTQ's squash of a safe-state restart or a decoder redirect. The unit joins it with the back-end redirect (``squash_join`` in ``kh_pkg``), and only the joined ``valid`` is used. It drops the held half and the window position
   * - ``fetch_align_valid``
     - in
     - 1
     - The fetch buffer presents its head window
   * - ``fetch_align_window``
     - in
     - ``fetch_window_t``
     - Data, status, segment bounds and prediction of the head window
   * - ``align_fetch_ready``
     - out
     - 1
     - The head window is popped in this cycle
   * - ``align_decode_valid``
     - out
     - 4
     - Valid lanes, contiguous from lane 0, straight from the output register
   * - ``align_decode_inst``
     - out
     - 4 x ``align_inst_t``
     - Instruction of each lane
   * - ``decode_align_ready``
     - in
     - 1
     - Decode takes every valid lane in this cycle

The head window must stay on ``fetch_align_window`` until it is popped or squashed, because a
window that takes several cycles is read again in each of them.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Register
     - Reset
     - Contents
   * - ``busy_a0``
     - 0
     - The head window has been partly handed out
   * - ``position_a0``
     - 0
     - Halfword at which the head window resumes
   * - ``held_valid_a0``
     - 0
     - A straddling first half is held
   * - ``held_a0``
     - none
     - PC, bits, fault, ``retried``, FTQ index, ``block_last`` and branch slot of the held half.
       Written on every step that sees a straddler that will be held, also before its window is
       done, and read only while ``held_valid_a0`` is set
   * - ``lane_valid_a1``
     - 0
     - Valid lanes of the output register
   * - ``lane_inst_a1``
     - none
     - ``align_inst_t`` of each lane. Loaded whenever a window is present and the register is free,
       also in a squash cycle, where the valid bits are cleared

Instruction boundaries
----------------------

A halfword whose two low bits are ``2'b11`` starts a 32-bit instruction, and any other halfword
starts a 16-bit one. The segment of a window begins at ``start_halfword`` and takes every
instruction whose first halfword lies below ``end_halfword``. A 32-bit instruction that starts at
``end_halfword - 1`` still takes its second halfword from the same window.

Whether halfword *h* + 1 starts an instruction depends only on whether *h* starts one and on the
length bits of *h*, so the start flags form a chain over the 16 halfwords. The aligner solves this
chain as a parallel prefix in four levels, ranks the starts with a prefix count, and routes them
to the free lanes by rank. Only the fields that differ between starts (halfword, bits, length,
fault, prediction and end flags) pass through the one-hot lane select, and the window's PC, FTQ
index and next PC are joined after it, so the late select drives as few bits as it can. A lane
without a start therefore carries the window's fields, and nothing reads it. The first start that
finds no free lane becomes the resume position of the next cycle, and the window is popped in the
cycle in which no start is left over. Faults do not change the length rule, so a faulting halfword
with ``2'b11`` in its low bits is taken as a 32-bit instruction.

Lane fields
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``pc``
     - Address of the first halfword
   * - ``bits``, ``compressed``
     - Both halfwords of a 32-bit instruction, or the halfword with the upper 16 bits zero
   * - ``fault``, ``fault_pc``
     - Status of the first faulting halfword in address order, and its address. Zero when neither
       halfword faults
   * - ``retried``
     - The window has ``retry`` set and the instruction starts at ``start_halfword``
   * - ``ftq_index``
     - FTQ index of the window that holds the first halfword
   * - ``last_in_block``, ``segment_last``
     - Both set on the last instruction of a ``block_last`` window
   * - ``pred_taken``, ``pred_cfi``, ``pred_target``
     - See `Predictions`_
   * - ``incomplete``
     - The lane stands for a 32-bit instruction whose second half will not be fetched. See
       `Straddling instructions`_
   * - ``segment_end_only``
     - The lane only closes its segment. See `Segment closes`_

A halfword takes the window's page fault first, then its access fault, then its 8-byte chunk's
status (poison before uncorrectable). A corrected chunk counts as no fault.

Predictions
-----------

In a ``block_last`` window whose ``end_kind`` is ``END_TAKEN``, the instruction that ends exactly at
``end_halfword`` gets ``pred_taken`` set, ``pred_cfi`` = ``end_cfi`` and ``pred_target`` =
``next_pc``. Otherwise an instruction that starts at a valid branch slot gets ``pred_cfi`` =
``CFI_BRANCH`` and that slot's ``branch_taken``, with ``pred_target`` zero. Where both apply, the
block end wins. Every other instruction has all three fields zero.

Straddling instructions
-----------------------

A 32-bit instruction that starts at halfword 15 of a segment ending at 16 straddles into the next
window. When its window is popped, its first half is held with the PC, status, FTQ index,
``block_last`` flag and branch slot of that window. The next window decides what happens to it.

- If the next window has ``continues`` set, the held half is joined with its halfword 0 and the
  instruction goes out first, in lane 0. Its fault is that of the held half, or else that of
  halfword 0 of the new window (which can lie in another page). The new window's segment then
  starts at ``start_halfword + 1``.
- If the next window does not continue, the held half is given up, and lane 0 carries an
  incomplete lane for it.

A joined instruction is last in its block when its own window was ``block_last``, or when the new
window belongs to the same block, is ``block_last`` and has no further instruction start. In the
second case it also takes the ``END_TAKEN`` prediction of the new window when ``end_halfword`` is 1.

A half is held only when a continuing window can follow, that is when the window is not
``block_last``, or its ``next_pc`` is the next window's base and ``cache_follows`` is low. Otherwise
(a predicted taken end inside the straddler, or a window after which the router takes the next block
from the micro-op cache) no window would ever join or drop the half. The aligner then gives the
straddler up at once, and an incomplete lane goes out in its place.

An incomplete lane has ``incomplete`` set, the PC and FTQ index of the first half, and the
``last_in_block`` and ``segment_last`` flags that the whole instruction would have had, so it closes
the block. Every other field is zero. Decode turns it into a refetch lane, and delivery then either
redirects to the expected PC, when the straddler is off the followed path, or refetches the
straddler without ``retry``. The first block after that restart is formed sequentially, so it ends
at the window end, its straddler is held, and the next block continues into the next window, where
the two halves are joined.

The incomplete lane is what keeps a stale BTB entry from stalling fetch. Such an entry can predict a
2-byte jump at halfword 15 whose target is the straddler itself, so that every block holds only the
straddler's first half. The incomplete lane reaches the continuity check in delivery, and the
refetch that follows joins the two halves.

Segment closes
--------------

The router writes one order token for every decode segment, and delivery counts one close per token.
Every decode segment is therefore closed exactly once on the lanes, by ``segment_last`` on its last
instruction or by a lane with ``segment_end_only`` set. A block whose first part came from the
micro-op cache has a decode segment only for its remainder, which starts at the cache segment's end
PC (in either window of the block, and at halfword 1 after a straddling cache line). That remainder
is closed once like any other segment. Note that one FTQ index can reach the aligner in two
segments back to back, because the FTQ wraps while every block in between goes to the micro-op
cache. A ``segment_end_only`` lane carries ``segment_last`` too, along with ``pc`` and
``ftq_index``, and all its other fields are zero. Such a lane is emitted only when a
``block_last`` window has no instruction start in its segment and is not closed by a joined
instruction of its own block (``pc`` is the window's ``start_halfword`` address).

A block whose last instruction straddles is closed when the held half is joined or given up.

Squash and reset
----------------

In a cycle with a squash, from the back end or from the FTQ, the aligner pops nothing and at the
clock edge clears the held half, the window position and the output register. The fetch unit drops
the head window on the same squash. The lanes of the output register stay on
``align_decode_valid`` in the squash cycle, because the squash does not gate the port. Decode drops
them at its capture, so no lane of the old path enters decode, and the aligner counts none of them
as taken. While ``rst_n`` is low no lane is valid.

Checker
-------

``kh_align_checker`` is bound to every instance by ``kh_align_bind``. It asserts the following.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property group
     - Checks
   * - Reset and unknowns
     - No valid lane during reset, no unknown value on a valid or ready, on a presented window or
       on a valid lane
   * - Fetch handshake
     - A pop only with a presented window and never in a squash cycle, the window held until it
       is popped, ``end_halfword`` in 1 to 16, a continuing window starting at halfword 0
   * - Decode handshake
     - Lanes contiguous from lane 0, none in the cycle after a squash, held until taken, and none
       counted as taken in a squash cycle
   * - Lane contents
     - PC steps by the instruction length between lanes of one block, ``compressed`` matching the
       length bits, ``fault_pc`` inside the instruction, ``segment_last`` equal to
       ``last_in_block``, end-only lanes closing their segment, incomplete lanes at halfword 15
       with no fault, last in their block and not end-only
   * - Held half
     - Loaded only when a popped window ends with a 32-bit start at halfword 15 and is not
       ``block_last`` or has ``next_pc`` at the next window's base and ``cache_follows`` low, cleared
       by every other pop and by a squash, dropped only when it was the last instruction of its block
   * - Given-up halves
     - A dropped held half leaves as an incomplete lane 0 at its own PC in the next cycle, and a
       lane at the straddler's PC of a popped ``block_last`` window whose ``next_pc`` is not the
       next window's base or whose ``cache_follows`` is set is an incomplete lane
   * - Segment closes
     - Every popped ``block_last`` window is closed once, no close comes ahead of a popped
       ``block_last`` window of its own FTQ index, and no block opens before the previous one is
       closed
   * - Open segments
     - A segment opens when its first window is taken (a window that does not continue, or one of
       another FTQ index than the window before it), and every lane belongs to an open segment of its
       FTQ index. A lane after its segment's close fails ``one_close_per_segment``

Segments are told apart by the windows that open them and not by the FTQ index alone, so a segment
of an index that follows the close of the same index is accepted.

Unit testbench
--------------

``dv/unit/align/align.f`` (top ``tb``, run by ``make test-align``) drives the aligner with its
checker bound and compares every lane taken by decode (``pc``, ``ftq_index``, ``compressed``,
``segment_last``, ``segment_end_only``, ``incomplete`` and ``last_in_block``) with a reference
written in the testbench from the rules of this page. Decode stalls on a fixed pattern. The
windows cover these cases:

- A remainder at halfword 1 whose FTQ index returns at once, as after a wrap with only cache blocks
  in between
- A remainder in the second window of a block, after a segment of the same index
- A remainder that starts mid-window and runs into a second window with a joined straddler
- A straddling block end joined into the next block, and a dropped straddler followed by its index
- A straddler past a taken block end, given up at once, also as the last window of the run
- Three blocks in a row whose only instruction is a straddler past a taken block end
- A second window that holds only the joined half, and a window of more than four instructions

Instruction bits, faults, predictions, squashes and random windows are not covered by this
testbench, only by the top-level tests.
