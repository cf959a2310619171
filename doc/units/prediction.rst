Prediction
==========

The prediction pipeline (``kh_bpu``) forms one fetch block a cycle from five predictors and writes it,
with the metadata needed to repair and train the predictors, into the fetch target queue
(``kh_ftq``). The micro BTB (``kh_ubtb``) guesses the next block in the cycle the PC is known, the
main BTB (``kh_btb``) and the bimodal table check the guess one cycle later, and the tagged tables
(``kh_tage``), the indirect target cache (``kh_itc``) and the return stack (``kh_ras``) check it once
more. A later stage that disagrees with the guess overrides it, which costs one bubble from P1 and
two from P2. The FTQ restores the history and the return stack on every redirect and trains the
arrays when the back end commits a block.

Every predicted block is a hint. Any field read from any array can be wrong, so every consumer
range-checks what it reads. The router already treats an end outside the 32 bytes after the start as
a window end, and the continuity check in delivery corrects the path.

All types, sizes and hash functions below are in ``rtl/pkg/kh_bpu_pkg.sv`` (package ``kh_bpu_pkg``,
compiled after ``kh_pkg``). The FTQ uses the same hash functions, so you never copy a hash into a
module.

Pipeline
--------

The pipeline has four stages. P0 holds the PC and launches every array read. The SRAM arrays sit
behind ``kh_ram_1rw``, whose read data appears in the cycle after the read, so every array's data
arrives in P1.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Stage
     - Reads and results
     - Work
   * - P0
     - uBTB lookup (flops, combinational). Launches the BTB read of two sets, the bimodal row, one row
       of each tagged table and one ITC row
     - Picks the next PC and the history after this block, from the uBTB guess or the window end
   * - P1
     - BTB ways and bimodal counters. Tagged-table and ITC rows arrive too, and their tag compares
       run here and are registered into P2 inside ``kh_tage`` and ``kh_itc``
     - Forms the block from the BTB hits in range with bimodal directions. Overrides the guess if
       the end, the next PC or the history bits differ (one bubble)
   * - P2
     - TAGE directions, ITC result, return-stack top (flops)
     - Replaces the directions and the indirect or return target. Overrides if anything it changes
       differs from P1 (two bubbles). Pushes or pops the return stack
   * - P3
     - None
     - Writes the block, its checkpoint and its metadata into the FTQ, and trains the uBTB

``kh_bpu`` holds P0, the stage registers and P3, and instantiates the five predictors.
``kh_bpu_select`` decodes the eight BTB ways in P1, orders them by position and picks the block's
candidates, and ``form_block`` in ``kh_bpu_pkg`` builds the block from them, in P1 and again in P2.
``kh_bpu_resolve`` replaces the transfer target in P2, decides the P2 override and the cancel of a
block that read a way in error, and forms the final block.

Each stage has a valid bit and carries the block's start PC, the end of its start window,
``retry``, ``target_fault``,
``sequential`` and the global history at the start of the block (``ghist_p1`` and so on). P1 also
carries the uBTB guess, P2 the block candidates that P1 found, and P3 the final block and its
metadata.

The whole pipeline holds while P3 holds a block and ``ftq_bpu_ready`` is low. P0 launches reads only in
a cycle in which it moves into P1, so a read is never launched for a held block. While P1 holds, its
read data must stay on the RAM outputs, so a bank whose data P1 still needs takes no write in that
cycle (``*_hold_p1``). The tagged-table and ITC results move from P1 to P2 on ``*_advance_p1``.

Every lookup is launched even for a block flagged ``sequential``, so that the FTQ gets the rows it
needs to train. Only the use of the results is suppressed.

P0 samples ``safety_bpu_enable`` when a block moves into P1. A block launched with it low reads no
array and is formed as a sequential block: it ends at the window end, it writes no uBTB entry, it
neither pushes nor pops the return stack, and it reaches P3 with ``bpu_ftq_trainable_p3`` low. While
``safety_bpu_hold_p0`` is high, P0 holds and launches nothing, as for a forced BTB write. Both inputs
come from the safety controller's flops.

A block that carries a target fault is the last block formed until the next restart. Its first
instruction becomes a trap uop, so nothing behind it is delivered. When it moves from P0 into P1, P0
stops (``fault_stop_p0``): it launches no lookup and passes no block to P1 until a restart clears the
flag. This keeps fetch from sending iTLB and L1I requests into the region after the faulting target.
A BTB cancel of the faulting block also clears the flag, because its replay reloads P0 with the same
target fault and sets the flag again when it launches.

Block formation
---------------

Positions in a block are counted in halfwords from the window base of ``start_pc``. The start is at
``s = start_pc[4:1]`` (0 to 15), the start window ends at 16, and an instruction at position ``p``
with a length of ``l`` halfwords (1 or 2) ends at ``p + l``. The BTB entry of set A (the start window)
has the position of its offset, and that of set B (the next window) its offset plus 16. A BTB way is a
candidate when it hits, its ``cfi`` is a transfer kind and ``s <= p < s + 16``. A candidate *fits*
when ``p + l <= s + 16``, so that its end lies within the 32 bytes after the start.

P1 reduces the eight ways to three candidates:

- ``c0``: the conditional branch with the lowest position,
- ``c1``: the conditional branch with the next lowest position,
- ``u``: the unconditional transfer (jump, call, indirect, return) with the lowest position.

``c0`` and ``c1`` are kept only when they lie before ``u``. Two ways at the same position are a
corrupt pair, and the lower way index wins. With the directions ``d0`` of ``c0`` and ``d1`` of ``c1``,
the block ends at the first of these that applies.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - End
     - Slots
   * - ``c0`` and ``d0``
     - ``END_TAKEN`` at the end of ``c0``, ``next_pc`` its target
     - ``c0`` taken
   * - ``c1`` and ``d1``
     - ``END_TAKEN`` at the end of ``c1``
     - ``c0`` not taken, ``c1`` taken
   * - ``c1`` and not ``d1``
     - ``END_SECOND_BRANCH`` at the end of ``c1``, ``end_cfi`` = ``CFI_BRANCH``, ``next_pc`` =
       ``end_pc``
     - ``c0`` and ``c1`` not taken
   * - ``u``
     - ``END_TAKEN`` at the end of ``u``, ``end_cfi`` its kind
     - ``c0`` not taken, if present
   * - None
     - ``END_WINDOW`` at position 16
     - ``c0`` not taken, if its position is below 16

A transfer that would end the block but does not fit (a 32-bit instruction at ``s + 15``) cannot end
it, because the router would reject the end. The block then ends just before it, with ``end_pc`` at
its position, ``next_pc`` = ``end_pc``, ``end_cfi`` = ``CFI_NONE`` and the transfer left out of the
block and its slots. The kind is ``END_WINDOW`` when that position is 16 and ``END_SECOND_BRANCH``
otherwise. The next block starts at the transfer and can predict it.

A block therefore extends into the next window only when it ends there at a predicted-taken transfer
or at a second branch. Slot 0 is ``c0`` and slot 1 is ``c1``. A slot's ``branch_offset`` is its
position, and ``branch_taken`` its direction in the final block.

The target of a BTB way is ``{start_pc[39:37], target, 1'b0}``. In P2 the target of ``u`` is replaced
by the return-stack top when ``u`` is a return and the top is valid, and by the ITC target when ``u``
is an indirect jump or an indirect call and the ITC hits.

The first block after a decoder redirect has ``sequential`` set, unless the decoder took a transfer
to the restart PC and that PC is not at halfword 15 of its window. A sequential block is formed as an
``END_WINDOW`` block from its start to the end of its window, with no slots, whatever the uBTB, BTB,
TAGE or ITC return, and it neither pushes nor pops the return stack. This breaks the loop of a stale
entry that predicts a taken end inside the instruction at the restart PC (a 2-byte jump at halfword 15
where a 32-bit instruction starts): the restart would meet the same entry again and deliver nothing.
Such a restart continues after a non-transfer, or starts at halfword 15, where the straddling first
instruction is dropped before it is delivered. A restart at the target of a transfer that the decoder
took delivers at least its first instruction whatever the block predicts, so its block is predicted
normally. This keeps the return of a one-block function predicted when its call missed in the BTB.

History bits of a block
~~~~~~~~~~~~~~~~~~~~~~~

A block shifts one bit into the global history per slot, oldest slot first: 0 for not taken, 1 for
taken. Because only the last slot can be taken, five shifts exist (``history_shift_e``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Shift
     - Block
   * - ``HISTORY_NONE``
     - No slot
   * - ``HISTORY_ZERO``, ``HISTORY_ONE``
     - One slot, not taken or taken
   * - ``HISTORY_ZERO_ZERO``, ``HISTORY_ZERO_ONE``
     - Two slots, the second not taken or taken

Overrides
---------

P1 compares its block with the uBTB guess. A uBTB miss counts as the guess of a plain window-end
block (end at position 16, ``next_pc`` = window end, ``HISTORY_NONE``). P1 overrides when its end
position, its ``next_pc`` or its history shift differ from the guess. To keep P1 within the clock, each
way's end, position and target are compared with the guess in parallel with the tag compare, and the
candidate selection only picks among these match bits. The window-end case is compared from the guess
alone.

A guess whose entry has ``tagged_direction`` set (see Micro BTB) may differ from P1's block in its
directions alone. P1 therefore also forms the guess match for the other pairs of directions
(``d0``, ``d1``), from the same match bits and without the bimodal counters, and the counters only
select one of the results at the end. When P1's block differs from such a guess but some pair of
directions forms the guess, P1 does not override. P0 then follows the guess, and P1 hands that pair
to P2 in place of the bimodal directions. The pair is ``d0`` taken if that forms the guess, else
``d1`` taken if that does, else both not taken.

P2 compares only what it changes against the directions that P0 followed, which are the bimodal
directions unless P1 handed over the guess's pair: the direction of each slot that decides the end
(``d0`` when ``c0`` is present, and ``d1`` when ``c1`` is present and ``d0`` stays not taken), and
the target of ``u`` when ``u`` ends the block. The return-stack top and the ITC target are compared
with the BTB target of ``u`` from flops at the start of P2. When P2 overrides, it forms the block
again from the candidates with its own directions and targets, using the same case table as P1.

A block whose lookup read a BTB way with ``error`` set is cancelled in P2 rather than overridden
(see Main BTB).

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Event
     - P0 next cycle
     - Stages cleared
   * - FTQ restart
     - Any. One cycle later the restart PC and the FTQ's history, from the FTQ's registers
     - P1, P2, P3, in both cycles
   * - P2 cancel (BTB error)
     - P2 block's start PC, ``ghist_p2``, ``retry``, ``target_fault`` and ``sequential``, marked
     - P1 and P2 (nothing moves to P3)
   * - P2 override
     - P2 block's ``next_pc``, ``ghist_p2`` shifted by the P2 block
     - P1 (P2's block moves on to P3)
   * - P1 override
     - P1 block's ``next_pc``, ``ghist_p1`` shifted by the P1 block
     - None (P1 gets a bubble, P1's block moves on to P2)
   * - Forced BTB write or ``safety_bpu_hold_p0``
     - P0 holds, no read is launched
     - None (P1 gets a bubble)
   * - uBTB hit
     - Guess ``next_pc``, history shifted by the guess
     - None
   * - None of these
     - Window end, history unchanged
     - None

The rows are in priority order. A restart from the FTQ beats every override in the same cycle,
because it comes from a redirect that names an older instruction, and the blocks that the override
would keep are squashed anyway. What P0 loads in the redirect cycle itself is replaced by the
registered restart in the next cycle. A P2 override beats a P1 override in the same cycle, because it
squashes the block that P1 holds. Overrides act only in a cycle in which the pipeline moves. Both
overrides clear ``retry``, ``target_fault`` and ``sequential`` for P0, because those belong only to
the first block after a restart, which is already in a later stage.

Override pairs
~~~~~~~~~~~~~~

The cycle events of ``make throughput`` count the P2 overrides that come in the cycle after a P1
override of the same block (``p2_after_p1``), and among them those whose P2 block equals the uBTB
guess, for a hit and for a miss (``p2_after_p1_guess_hit``, ``p2_after_p1_guess_miss``). In a pair
that ends on a guess that hit, P1 overrode a right guess with the bimodal direction and P2 restored
the tagged tables' direction, which is the case that ``tagged_direction`` removes.

``make throughput`` at commit latency 6 gives the figures below. Quicksort keeps about half of its
pairs on data-dependent branches, whose wrong guesses clear the bit before the next right one can
use it. The counts also include pairs that a return-stack or
ITC target causes, which the bit cannot remove, and the probe does not tell them apart.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Kernel
     - Pairs
     - Pairs on a hit guess
     - P1 overrides
     - P2 overrides
     - Override cycles
     - Uops a cycle
   * - conv_int8
     - 17
     - 14
     - 1,198
     - 624
     - 430 of 7,232
     - 2.262
   * - fir
     - 0
     - 0
     - 301
     - 148
     - 0 of 5,832
     - 4.778
   * - quicksort
     - 743
     - 698
     - 2,342
     - 3,022
     - 909 of 39,913
     - 0.591
   * - kalman
     - 0
     - 0
     - 0
     - 0
     - 0 of 1,840
     - 5.491

To keep the next-PC multiplexer short, each stage precomputes its five possible history shifts from
its own ``ghist`` flops, and the late decision only selects one. The P1 override is the last select
in front of the P0 registers, because it arrives latest.

Global history
--------------

The global history (``ghist_t``) is 130 bits long, the length of the longest tagged table, with the
newest bit at position 0. P0 holds the history at the start of its block, and every stage carries the
history at the start of its block. The history is updated speculatively in P0 from the uBTB guess,
rebuilt from ``ghist_p1`` or ``ghist_p2`` on an override, and restored from the FTQ on a restart.

Each table folds the newest ``L`` bits into ``W`` bits, bit ``i`` of the fold being the XOR of history
bits ``j < L`` with ``j mod W = i`` (``ghist_fold``). The folds are computed from the history flops
in P0 every cycle, so no folded register needs updating or repair.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Table
     - ``L``
     - Use
   * - Tagged table 1
     - 5
     - ``tage_index``: fold to 9 bits. ``tage_tag``: folds to 10 and 9 bits
   * - Tagged table 2
     - 15
     - As table 1
   * - Tagged table 3
     - 44
     - As table 1
   * - Tagged table 4
     - 130
     - As table 1
   * - ITC
     - 15
     - ``itc_index``: fold to 8 bits

The checkpoint of a block is its start history, which P3 writes into the FTQ entry. The history is
kept whole rather than as a pointer into a circular buffer with folded copies, because a restore then
needs no read of the buffer, and 130 bits are about as large as a pointer with 13 folded registers.

Repair
~~~~~~

On a mispredict at instruction X in entry E, the FTQ sends the checkpoint of E shifted by one zero for
each valid slot of E before X, and then X's own direction when X is a conditional branch. X's bit is
taken from the back end's ``taken``. Only a corrupt entry can have two slots before X, and X's bit is
then left out, so at most two bits are shifted. On a decoder redirect at uop X, the
FTQ shifts one zero for each valid slot of E before X. On a flush, ``restore`` is low and the
pipeline keeps its own history and return stack, because no entry holds the state of the flush
target.

Micro BTB
---------

``kh_ubtb`` holds 32 fully associative entries in flops, tagged by start PC. An entry predicts a whole
block: where it ends, where the next block starts and which bits it shifts into the history. The
lookup is combinational in P0, so a hit sets the next PC with no bubble. A hit requires ``valid``, a
tag match and even parity over the entry. An entry with a parity error reads as a miss. When two
entries match, which only a corrupt tag can cause, the result is the OR of both and P1 corrects it.

.. list-table:: ``ubtb_entry_t`` (69 bits)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``next_pc``
     - 38:0
     - ``next_pc[39:1]`` of the block
   * - ``history``
     - 41:39
     - ``history_shift_e`` of the block
   * - ``end_halfword``
     - 46:42
     - End position of the block (1 to 31)
   * - ``tag``
     - 65:47
     - ``start_pc[19:1]``
   * - ``valid``
     - 66
     - Entry in use
   * - ``tagged_direction``
     - 67
     - The guess was right and TAGE decided a direction of the block against the bimodal counter
   * - ``parity``
     - 68
     - Even parity over bits 67:0, so an all-zero entry is a clean empty entry

The uBTB is trained from P3. When P3 writes a block into the FTQ and the block differs from the
guess that P0 made for it (end, ``next_pc`` or history, with a miss taken as the window-end guess),
the block is written into the uBTB. A block that is a plain window-end block clears the entry it hit
instead, because a miss predicts it as well. Blocks flagged ``sequential`` are not written. A write
first looks for an entry with the same tag and overwrites it, so a tag is never held twice, else it
takes the tree pseudo-LRU victim. The tree is touched by every hit of a launched lookup and by every
write. Reset clears every ``valid`` bit.

The block also carries ``tagged_direction``. P3 sets it when the guess that P0 made for the block
was right (end, ``next_pc`` and history) and TAGE gave a slot that decides the end a direction other
than the bimodal counter's. Without the bit, this is the case in which P1 overrides a right guess
with the bimodal direction and P2 overrides back, which costs two bubbles (the P1 override's bubble
is one of the two that the P2 override squashes). Any block whose guess was wrong writes the bit
low, so a branch whose direction keeps changing does not make P1 wait. The uBTB is also written when
only the bit changes, and a plain window-end block with the bit set is stored rather than cleared,
because a miss cannot carry the bit. With the bit set, a right guess costs no bubble. A wrong guess
whose bimodal direction TAGE confirms costs the two bubbles of a P2 override instead of the one of a
P1 override, and clears the bit.

.. list-table:: ``kh_ubtb`` ports
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``bpu_ubtb_lookup_valid_p0``
     - in
     - P0 moves into P1 with this lookup (touches the replacement tree)
   * - ``bpu_ubtb_lookup_pc_p0``
     - in
     - Start PC in P0
   * - ``ubtb_bpu_guess_p0``
     - out
     - ``ubtb_guess_t``: hit, entry index, ``tagged_direction``, end, history, ``next_pc``.
       Combinational
   * - ``bpu_ubtb_write_valid_p3``
     - in
     - Write or clear an entry. Formed from P3's flops
   * - ``bpu_ubtb_write_drop_p3``
     - in
     - Drop the write of this cycle, because the FTQ does not take the block (``ftq_bpu_ready``
       low) or a restart arrives. Each entry takes it in its last select
   * - ``bpu_ubtb_write_p3``
     - in
     - ``ubtb_write_t``: the P0 hit and index, ``invalidate``, the block's start,
       ``tagged_direction``, end, history and ``next_pc``

Main BTB
--------

``kh_btb`` holds 4,096 entries in 1024 sets of 4 ways. A set is one 256-bit row, and each way holds
one branch. The set that holds a start window's branches depends on the half of the window in which
the block that reads them starts. ``btb_set(start_pc, pc)`` takes the window address of ``pc``,
``pc[14:5]``, and, when ``pc`` lies in the start window of ``start_pc``, adds ``start_pc[4]`` to its
top bit. Blocks that start in the first half of a window (halfword offsets 0 to 7) and blocks that
start in the second half (8 to 15) therefore keep that window's branches in different sets, and a
window whose blocks start at several offsets does not crowd one set. The start half goes into the
top bit so that only windows 16 KB apart meet in one set, and a kernel shorter than that never
shares a set with another of its windows. The sets are split into four banks on set bits 1:0
(``pc[6:5]``), each bank a ``kh_ram_1rw`` of 256 rows by 256 bits addressed by set bits 9:2.

A lookup reads set A, ``btb_set(start_pc, start_pc)``, for the start window, and set B,
``btb_set(start_pc, window end)``, for the next window. Set B is the next window's first-half set,
the set A of a block that starts at the window end, so a block learns a transfer in its next window
from the block that follows it. Set B is ``btb_next_set(set A,
start_pc[4])``, which is set A + 1 when the block starts in the first half. Its bank bits are those
of the window after set A's, so the two sets lie in different banks and are read in the same cycle.
The error report gives set A with the start half (see ``doc/units/btb.rst``), from which the safety
controller computes set B with the same function. The ways come back in P1 as ``btb_bpu_ways_p1``:
index 0 to 3 are ways 0 to 3 of set A and index 4 to 7 ways 0 to 3 of set B. A way hits when it is
valid and its tag equals ``btb_tag`` of its window's address. The tag takes ``pc[14]`` into its top
bit, so two windows that meet in one set through different halves differ in tag. The hit is taken
from the raw data. The SECDED check runs in parallel and sets ``error`` for any nonzero syndrome or
parity. Retired ways never show ``hit`` or ``error``.

The error flags are registered into P2 beside the hits. A block whose lookup read any way with
``error`` set is cancelled in P2: it is not written into the FTQ, it neither pushes nor pops the return
stack, P1 is cleared, and P0 restarts at the block's start PC with ``ghist_p2`` and the block's
``retry``, ``target_fault`` and ``sequential`` bits. The replay is marked and carries the eight error
bits of the first pass. In its P1 those ways are taken as misses, which costs only an AND with flops
on the hit path. A marked block is never cancelled. When it meets an error in a way that it did not
mask, P2 forms the window-end block, as if the BTB had missed. The metadata of a block written into
the FTQ shows every way in error as an empty way, so training cannot write a corrupt way back with new
check bits. With the safety controller, the replay waits in P0 on ``safety_bpu_hold_p0`` until the
row's scrub is done, and then reads the repaired row.

A lookup set that lost its bank or hit an offline row gets the reuse buffer's row of another set in
P1 (``btb_bpu_read_p1`` low). Its ways miss, and the metadata shows them as empty ways.
``btb_known`` of the metadata is set for a set that was read, and for an offline set
(``btb_bpu_offline_p1``), whose row BIST leaves at zero, so that its empty ways are its row.

.. list-table:: BTB way (64 bits, SECDED (64,57))
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Content
   * - ``valid``
     - 0
     - Entry in use
   * - ``offset``
     - 4:1
     - Halfword offset of the branch's first halfword in its window
   * - ``cfi``
     - 7:5
     - ``cfi_kind_e`` of the branch, never ``CFI_NONE`` in a valid entry
   * - ``compressed``
     - 8
     - 16-bit branch. The branch ends at ``offset + 1`` or ``offset + 2``
   * - ``tag``
     - 20:9
     - ``pc[26:15] ^ pc[38:27]`` of the window, with ``pc[14]`` added into bit 11 (``btb_tag``)
   * - ``target``
     - 56:21
     - ``target[36:1]``. Bits 39:37 come from the block's start PC
   * - Hamming
     - 62:57
     - ``kh_ecc_pkg::secded_encode`` of bits 56:0
   * - Parity
     - 63
     - Overall parity of the code

Way ``w`` of a row sits at bits ``64w+63`` to ``64w``. An all-zero row holds four clean empty ways.
Writes always carry the whole row. ``kh_btb`` computes the check bits of every way it writes.

Set reuse
~~~~~~~~~

``kh_btb`` keeps the two rows of its last launched lookup, with their sets, in a reuse buffer. A set
that the buffer holds is not read from its bank, and P1 gets the buffered row. Writes to a buffered
set update the buffer in the same cycle. Sequential code reads each window's set in two consecutive
lookups, so it reads one bank a cycle, and a loop of one block reads none.

A branch in a window is held once in the first-half set, which blocks starting in the first half and
blocks of the window before read, and once more in the second-half set when blocks start in the
second half before it. Each copy is trained by the mispredicts of the blocks that read it, so a copy
that no block reads again stays until it is replaced.

In fir, blocks start at halfwords 1, 5 and 8 of the window at 0x101c0, which holds three
always-taken branches. With one set for the window, that set needed three ways and lost one of them
on every pass once two ways were retired. With the start half, the blocks at halfwords 1 and 5 share
one set for two branches and the block at halfword 8 uses another. With BTB ways 0 and 2 retired
and one upset every 10,000 cycles, the degraded runs of ``make throughput`` give fir its healthy
figure (``README.rst``, section Measured results).

.. list-table:: ``kh_btb`` ports
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``bpu_btb_lookup_valid_p0``
     - in
     - Launch a lookup of the start PC's two sets
   * - ``bpu_btb_lookup_pc_p0``
     - in
     - Start PC
   * - ``bpu_btb_hold_p1``
     - in
     - P1 holds, so the banks of the last lookup must keep their read data
   * - ``btb_bpu_ways_p1``
     - out
     - Eight ``btb_way_t``: hit, error, raw entry
   * - ``btb_bpu_read_p1``
     - out
     - Per set (A, B): the P1 row is the set's own, read from its bank or found in the buffer
   * - ``btb_bpu_offline_p1``
     - out
     - Per set (A, B): the row was offline at the lookup or went offline while P1 held
   * - ``bpu_btb_update_valid``
     - in
     - Training write of one set
   * - ``bpu_btb_update``
     - in
     - ``btb_update_t``: ``force_write``, set, four ways of data
   * - ``btb_bpu_update_ready``
     - out
     - The write is taken in this cycle

Bimodal and tagged tables
-------------------------

``kh_tage`` holds the bimodal table and four tagged tables. Each row holds two slots, and slot ``k``
predicts the ``k``-th conditional branch of the block that starts at the row's PC. Every table is
split into two banks on row bit 0, so that a training write finds the other bank free in about half
of the cycles.

The bimodal table has 2048 rows, indexed by ``bimodal_row(start_pc)``, whose bit 0 is ``pc[5]`` so that
consecutive windows alternate banks. Each bank is a ``kh_ram_1rw`` of 1024 rows by 6 bits. A slot is a
2-bit counter with its parity, and the direction is bit 1 of the counter. A slot with a parity error
reads as not taken with ``error`` set. Its result reaches P1 as ``tage_bpu_bimodal_p1``.

.. list-table:: Bimodal slot (3 bits, slot ``k`` at bits ``3k+2`` to ``3k``)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``counter``
     - 1:0
     - 0 and 1 predict not taken, 2 and 3 taken
   * - ``parity``
     - 2
     - Even parity over the counter

Tagged table ``t`` (1 to 4) has 512 rows with history length 5, 15, 44 or 130, indexed by
``tage_index(start_pc, ghist, t-1)`` and tagged by ``tage_tag(start_pc, ghist, t-1)``. Each bank is a
``kh_ram_1rw`` of 256 rows by 32 bits.

.. list-table:: Tagged slot (16 bits, slot ``k`` at bits ``16k+15`` to ``16k``)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``useful``
     - 0
     - The slot gave a correct prediction that its alternate got wrong
   * - ``counter``
     - 3:1
     - 0 to 3 predict not taken, 4 to 7 taken. 3 and 4 are weak
   * - ``tag``
     - 13:4
     - ``tage_tag`` of the block
   * - ``valid``
     - 14
     - Slot in use
   * - ``parity``
     - 15
     - Even parity over bits 14:0

A tagged slot hits when it is valid, its tag matches and its parity is even. The tag compares run in
P1 and are registered into P2. For each block slot, the provider is the hitting table with the
longest history, and the alternate is the next hitting table below it, or the bimodal table. The
direction is the provider's, except when the provider is a tagged table with a weak counter and a
clear ``useful`` bit, in which case the alternate's direction is used. Without a tagged hit, the
bimodal table is the provider and the alternate. ``tage_bpu_direction_p2`` reports, per block slot, the
direction, the provider (0 for bimodal, 1 to 4), the alternate and whether the alternate was used,
and ``tage_bpu_slots_p2`` reports the slots read from every tagged table with their parity removed.

.. list-table:: ``kh_tage`` ports
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``bpu_tage_lookup_valid_p0``
     - in
     - Launch a lookup
   * - ``bpu_tage_lookup_pc_p0``, ``bpu_tage_lookup_ghist_p0``
     - in
     - Start PC and history of the block
   * - ``bpu_tage_hold_p1``
     - in
     - P1 holds, so the banks of the last lookup must keep their read data
   * - ``bpu_tage_advance_p1``
     - in
     - P1 moves into P2, so register the compare results
   * - ``tage_bpu_bimodal_p1``
     - out
     - Two ``bimodal_result_t``: direction, error, counter
   * - ``tage_bpu_direction_p2``
     - out
     - Two ``tage_direction_t``
   * - ``tage_bpu_slots_p2``
     - out
     - The two slots read from each tagged table
   * - ``bpu_tage_bimodal_update_*``
     - in, out
     - Bimodal training write (``valid``, ``bimodal_update_t``) and ``ready``
   * - ``bpu_tage_tagged_update_*``
     - in, out
     - One training channel per tagged table (``valid``, ``tage_update_t``) and ``ready``

Indirect target cache
---------------------

``kh_itc`` holds 256 direct-mapped entries, indexed by ``itc_index(start_pc, ghist)`` and tagged by
``itc_tag(start_pc)``. It is split into two banks on index bit 0, each a ``kh_ram_1rw`` of 128 rows by
49 bits. The tag compare runs in P1 and is registered into P2. An entry hits when it is valid, its tag
matches and its parity is even. P2 uses the target for a block that ends at an indirect jump or an
indirect call. Returns use the return stack.

.. list-table:: ITC entry (49 bits)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``target``
     - 38:0
     - ``target[39:1]``
   * - ``tag``
     - 46:39
     - ``itc_tag`` of the block
   * - ``valid``
     - 47
     - Entry in use
   * - ``parity``
     - 48
     - Even parity over bits 47:0

.. list-table:: ``kh_itc`` ports
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Meaning
   * - ``bpu_itc_lookup_valid_p0``, ``bpu_itc_lookup_pc_p0``, ``bpu_itc_lookup_ghist_p0``
     - in
     - Launch a lookup for the start PC and history
   * - ``bpu_itc_hold_p1``, ``bpu_itc_advance_p1``
     - in
     - As for ``kh_tage``
   * - ``itc_bpu_result_p2``
     - out
     - ``itc_result_t``: hit and full target
   * - ``bpu_itc_update_*``
     - in, out
     - Training write (``valid``, ``itc_update_t``) and ``ready``

Return stack
------------

``kh_ras`` is a circular stack of 32 entries in flops with a 5-bit pointer to the top. It is read and
updated in P2, in block order, so a call is pushed before the next block reads the top, however short
the called function. ``ras_bpu_checkpoint_p2`` gives the pointer and the top entry as they are before
the P2 block's update. The top reads as invalid when its parity is odd.

When P2 moves a block into P3, ``kh_bpu`` pushes the block's ``end_pc`` if the block ends
``END_TAKEN`` at a call or an indirect call, and pops if it ends ``END_TAKEN`` at a return. A push
increments the pointer and writes the new top. A pop decrements it. P3 writes the checkpoint that
P2 read into the FTQ entry.

.. list-table:: Return-stack entry (41 bits)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - ``address``
     - 38:0
     - Return address ``[39:1]``
   * - ``valid``
     - 39
     - Entry in use
   * - ``parity``
     - 40
     - Even parity over bits 39:0

On a restart with ``restore``, the stack takes ``ras_repair_t``: it writes the checkpoint's top entry
back at the checkpoint's pointer, and then pushes ``push_address`` (the pointer becomes pointer + 1 and
that entry is written) or pops (pointer - 1), or sets the pointer to the checkpoint's. Reset clears
every ``valid`` bit and the pointer.

.. list-table:: ``kh_ras`` ports
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``ras_bpu_checkpoint_p2``
     - out
     - ``ras_checkpoint_t``: pointer and top entry before the P2 update. Combinational from flops
   * - ``bpu_ras_update_valid_p2``
     - in
     - The P2 block moves into P3
   * - ``bpu_ras_update_drop_p2``
     - in
     - Drop the update of this cycle, because a restart arrives (``ftq_bpu_restart_valid``). Each
       entry takes it in its last select, and the pointer and the error report ignore the update
   * - ``bpu_ras_push_p2``, ``bpu_ras_pop_p2``, ``bpu_ras_push_address_p2``
     - in
     - The block's push or pop, and the address to push
   * - ``bpu_ras_repair_valid``, ``bpu_ras_repair``
     - in
     - Restore, one cycle after the restart (``ras_repair_t``). Wins over a P2 update in the same
       cycle

Array ports
-----------

Every bank of a macro serves one user a cycle, in the order of ``doc/units/safety.rst`` (section
Port priority): a scrub in progress, a forced request, a scrub or invalidate, a lookup, a training
write and a BIST operation on an idle cycle. A training write is taken (``ready`` high) when its
bank has no lookup and no maintenance user in this cycle, and, while P1 holds, when its bank is not
one whose read data P1 still needs. ``ready`` depends on the lookup and
the hold, never on ``valid``. A lookup that later loses its bank to a BIST slice or a scrub reads as a
miss.

Check bits are computed on every write and checked on every read. An error reads as a miss (for the
bimodal table, as a static not-taken). The BTB instead cancels and replays the block (see Main BTB).
The maintenance port, scrubs and retired ways of the BTB are described in ``doc/units/btb.rst``.

A BTB training write that has waited 16 cycles arrives with ``force_write`` set. ``kh_bpu`` then holds
P0 for that cycle, so no lookup is launched and the write takes its bank, which costs P1 one bubble.

Fetch target queue
------------------

The FTQ stores, for every block, the checkpoint and the training metadata that P3 writes with it
(``bpu_meta_t`` on ``bpu_ftq_meta_p3``). The checkpoint must be read in the redirect cycle, so it is
kept in flops. The rest is read only at training.

.. list-table:: ``bpu_meta_t``
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Content
   * - ``ghist``
     - 130
     - History at the start of the block
   * - ``ras``
     - 45
     - Return-stack pointer and top entry before the block's push or pop
   * - ``btb_hit``
     - 8
     - Hits of the eight ways read
   * - ``btb_ways``
     - 456
     - Data of the eight ways read, in the order of ``btb_bpu_ways_p1``. Ways of a set that was
       not read are zero
   * - ``btb_known``
     - 2
     - Set A (bit 0) and set B (bit 1) hold their row in ``btb_ways``: read from their bank or the
       reuse buffer, or offline, so that BIST leaves the row at zero. Clear for a set that lost its
       bank to another user and for a block formed without a lookup
   * - ``bimodal_counters``
     - 4
     - Bimodal counters of both slots
   * - ``tage_slots``
     - 120
     - Both slots read from every tagged table, without parity
   * - ``tage_directions``
     - 16
     - Per slot: direction, provider, alternate, alternate used
   * - ``itc``
     - 41
     - ITC hit and target

Restart
~~~~~~~

``ftq_bpu_restart`` and ``ftq_bpu_repair`` (``bpu_repair_t``) leave the FTQ from registers that it
loads in the cycle of ``ftq_bpu_restart_valid``, and ``kh_bpu`` reads them in the next cycle, when P0
loads the restart. They hold until the next restart. For a mispredict or a decoder redirect the
repair holds ``restore`` = 1, the repaired history (see Repair) and the return-stack checkpoint of X's
entry. A mispredict at a call or an indirect call also sets ``push`` with X's PC plus its length, and
a mispredict at a return sets ``pop``. A decoder redirect whose source is a call or an indirect call
that the decoder took (the redirect's target differs from the source's fall-through) sets ``push``
with the source's PC plus its length, on the return-stack checkpoint of the source's entry instead of
X's. That checkpoint comes before any push that P2 made for the call, so a call that the BTB
predicted with a wrong target is not pushed twice. A flush sends ``restore`` = 0.

Training at commit
~~~~~~~~~~~~~~~~~~

The FTQ trains each committed entry once, in order, from a train pointer that follows the commit
pointer. It uses the final block, after any truncation, and the entry's outcome record. Every write
carries the whole row, merged from the row stored at prediction, so no array is read for training.
A write whose row equals the stored row is skipped. Row indices and tags are recomputed from
``start_pc`` and ``ghist`` with the package's hash functions. Training never holds an entry, and P3
never writes an entry that the train pointer has not read (``make formal``, property
``ftq_write_to_free_entry``), so no training is lost to a reused entry.

A BTB write is formed on the youngest queued or recent write of its set, or else on the row that the
block's lookup read. A set whose row was offline at the lookup counts as an empty row, because
writes to it are dropped while it is offline and BIST leaves it at zero when the slice ends. When
the lookup's set lost its bank to another user (``btb_known`` clear) and no such write is found,
training has no row of the set to merge into, so it writes nothing for the set, which keeps the
set's own ways. The transfer is learned at a later commit of a block whose lookup reads the set.
Only a run of a slice that ends normally leaves its rows at zero. A run is cut short only by the new
pass of a safe-state entry, and the exit waits for a clean pass that runs March C- over every row,
so a row that the cut run did not reach is cleared before prediction uses the BTB again.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Array
     - Training
   * - BTB
     - For a back-end mispredict at X: the set is ``btb_set`` of the entry's start PC and X's PC (the
       set that the block's lookup read for X's window), and X's way is the valid
       way with ``btb_tag`` of that window and ``offset`` = ``X.pc[4:1]``. A found way takes X's kind,
       length and, when X was taken, its target (the truncated entry's ``next_pc``). A taken X without
       a way is allocated in the first invalid way, else in the way a 2-bit round-robin counter names.
       The outcome record keeps X's ``compressed`` bit from the redirect for this
   * - Bimodal
     - For each slot of the final block whose provider is the bimodal table, or whose alternate was
       the bimodal table and was used: the counter moves toward the outcome, saturating
   * - Tagged
     - The provider's counter moves toward the outcome. When the provider and the alternate disagreed,
       ``useful`` is set if the provider was right and cleared if not. On a wrong final direction, the
       first table above the provider whose slot has ``useful`` clear is allocated with the new tag, a
       weak counter (4 for taken, 3 for not taken) and ``useful`` clear. When none has it clear, the
       ``useful`` bits of that slot above the provider are cleared
   * - ITC
     - For a block that ends ``END_TAKEN`` at an indirect jump or indirect call: the entry is written
       with the tag and ``next_pc``, unless the ITC hit with that target
   * - uBTB, return stack
     - None. The uBTB learns from P3, and the return stack is repaired on restarts

A conditional branch X that was mispredicted without a slot trains slot ``k``, where ``k`` is the
number of valid slots before it. The slot taken from ``tage_directions`` is the one TAGE computed for
that slot position.

Each array has its own queue of four writes (BTB, bimodal, four tagged tables, ITC). A write that finds
its queue full is dropped and counted, because the contents are hints. The head of each queue waits
for ``ready``. The BTB queue counts the cycles its head has waited and sets ``force_write`` once it has
waited 16.

Training from decoder redirects uses the uop whose successor failed the check (its PC, length, kind
and FTQ index), which delivery sends as ``decoder_redirect_source_t`` beside the redirect. With that
source, the FTQ allocates or corrects the BTB way of a direct transfer that the decoder followed, and
clears the way that predicted a taken end at an instruction that is not a transfer (see Training from
decoder redirects in ``doc/units/bpu_ftq.rst``).

Ports
-----

These ports are added to ``kh_bpu`` and ``kh_ftq`` and connected by the same names.

.. list-table::
   :header-rows: 1
   :widths: 32 10 58

   * - Port
     - Type
     - Meaning
   * - ``ftq_bpu_repair``
     - ``bpu_repair_t``
     - Checkpoint restore, from a register loaded with ``ftq_bpu_restart_valid`` and valid in the
       next cycle
   * - ``bpu_ftq_meta_p3``
     - ``bpu_meta_t``
     - Metadata, valid with ``bpu_ftq_write_valid_p3``
   * - ``ftq_bpu_btb_update_valid``, ``ftq_bpu_btb_update``, ``bpu_ftq_btb_update_ready``
     - ``btb_update_t``
     - BTB training
   * - ``ftq_bpu_bimodal_update_valid``, ``ftq_bpu_bimodal_update``, ``bpu_ftq_bimodal_update_ready``
     - ``bimodal_update_t``
     - Bimodal training
   * - ``ftq_bpu_tage_update_valid``, ``ftq_bpu_tage_update``, ``bpu_ftq_tage_update_ready``
     - 4 x ``tage_update_t``
     - Tagged-table training, one channel per table
   * - ``ftq_bpu_itc_update_valid``, ``ftq_bpu_itc_update``, ``bpu_ftq_itc_update_ready``
     - ``itc_update_t``
     - ITC training

Timing
------

The paths to watch at 400 MHz are the uBTB next-PC loop (tag compare of 32 entries, one-hot select of
``next_pc`` and the P0 multiplexer), the P1 override and P2. In P1 the tag compare, the per-way
compares with the guess and the position compares of the eight ways run side by side, and only
one-hot selects and the directions follow them. The guess matches of all four direction pairs come
from the same per-way match bits, the bimodal directions select one of them last, and the
``tagged_direction`` hand-over adds one gate to the override and reaches P2 through flops. A block
position becomes an address by choosing
between the start window and the window end that the stage carries, so no adder follows a late
position. The SECDED check runs in parallel and is used only in P2. In P2 every compare is between
flops, the provider selection is a priority pick over four hit bits, and the FTQ write is a stage of
its own.

Known limits
------------

The pipeline forms at most one block a cycle, and a block holds at most one taken transfer and 32
bytes. Between mispredicts, code whose blocks hold fewer than 6 uops is therefore limited by the
block rate rather than by delivery.
