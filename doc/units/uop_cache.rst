Micro-op cache
==============

``kh_uop_cache`` keeps decoded uops by their PC so that a fetch block can skip the L1I, the aligner
and the decoders. It holds 256 lines in 32 sets of 8 ways. The set is PC bits 9:5, so every window
has one set. A line holds up to 6 uops of one window, starting at its entry PC, and is tagged by PC
bits 39:10 and the entry halfword (PC bits 4:1). A lookup reads up to two lines in a cycle: the
line at the entry PC and the line that continues it, which can be in the same window or in the next
one.

The unit has five files and a package, compiled in this order:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Contents
   * - ``rtl/uop_cache/kh_uop_cache_pkg.sv``
     - Tag entry and line layouts, their codes, the lookup stage records, way helpers
   * - ``rtl/uop_cache/kh_uop_cache_compare.sv``
     - Compare of a maintenance read with its background
   * - ``rtl/uop_cache/kh_uop_cache_result.sv``
     - Stage U2 of the lookup: line checks, lane build, result, early-lookup routing and the uop
       register to delivery
   * - ``rtl/uop_cache/kh_uop_cache_lookup.sv``
     - Stages U0 and U1 of the lookup: port use, early lookup, tag compare, lane placement, data
       reads, straddle state and the stage registers into U2. It instantiates the result stage
   * - ``rtl/uop_cache/kh_uop_cache_fill.sv``
     - Line assembly, fill queue, way choice, fill epoch and notice blocking
   * - ``rtl/uop_cache/kh_uop_cache.sv``
     - Arrays, valid flops, replacement bits, notices, maintenance ports and the error reports

The result stage sums each branch target in ``kh_prefix_adder`` (``rtl/shared/kh_prefix_adder.sv``),
which the decode unit shares.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 22 38

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``be_ucache_redirect_valid``
     - in
     - 1
     - Back-end redirect from the block port (``be_ifu_redirect_valid``)
   * - ``be_ucache_redirect_target``, ``be_ucache_target_fault``
     - in
     - 40, ``target_fault_e``
     - Its target and target fault
   * - ``ftq_squash``
     - in
     - ``squash_t``
     - The FTQ's squash of a safe-state restart or a decoder redirect. The unit joins it with the
       back-end redirect (``squash_join`` in ``kh_pkg``). The joined ``valid`` empties the
       pipeline, drops the open fill line, clears the short-line marks and lifts notice blocking
   * - ``safety_ucache_safe_state``
     - in
     - 1
     - Safe state, which allows no early lookup
   * - ``be_ucache_flush_valid``
     - in
     - 1
     - Clears every valid flop and both kinds of mark, drops the fill buffer and advances the fill
       epoch
   * - ``regs_ucache_enable``
     - in
     - 1
     - Low: every lookup misses and nothing is filled
   * - ``fetch_ucache_lookup_valid``, ``fetch_ucache_lookup``, ``ucache_fetch_lookup_ready``
     - in, in, out
     - ``uop_cache_lookup_t``
     - Lookup of one fetch block, ``pc`` at the block start
   * - ``ucache_fetch_result_valid``, ``ucache_fetch_result``, ``fetch_ucache_result_ready``
     - out, out, in
     - ``uop_cache_result_t``
     - Result of the oldest lookup
   * - ``fetch_ucache_result_accept``
     - in
     - 1
     - With the result handshake: hand the hit's uops to delivery
   * - ``ucache_deliver_valid``, ``ucache_deliver_uop``, ``deliver_ucache_ready``
     - out, out, in
     - 12 x ``decode_uop_t``
     - Uops of an accepted hit, lanes contiguous from lane 0, all taken together
   * - ``decode_ucache_fill_valid``, ``decode_ucache_fill_uop``
     - in
     - 4 x ``decode_uop_t``
     - Uops that delivery takes from decode
   * - ``l1i_ucache_evict_valid``, ``ucache_l1i_evict_ready``, ``l1i_ucache_evict_paddr``
     - in, out, in
     - 40
     - L1I eviction notice. Ready is high in every cycle after reset
   * - ``safety_ucache_maint``, ``ucache_safety_report``
     - in, out
     - 2 x ``array_maint_t``, 2 x ``array_report_t``
     - Maintenance ports, index 0 for the tags (array 9) and 1 for the lines (array 10)

Lookup
------

A lookup takes three cycles, and a new one can start every cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - U0
     - The lookup is taken and every tag array is read: the entry set from its bank and the set
       after it from the other bank (tags are banked on set bit 0).
   * - U1
     - All 8 ways of the entry set are compared with the entry PC. In parallel, every way's end PC
       is compared as a continuation candidate against the ways of the entry set and against offsets
       0 and 1 of the next window's set, and the entry hit then selects one candidate. The two lines
       are read from the data banks. The tag codes of all 16 ways are checked here too. From the
       counts of the two lines, each of the 12 output lanes is assigned its slot, which is
       registered for U2.
   * - U2
     - The line codes, tag codes and both valid flops of the lines are checked, the uops are built
       and truncated to the block, and the result of the block's end goes to the router.

The registers from U1 into U2 stay in ``kh_uop_cache_lookup``, and ``kh_uop_cache_result``
(instance ``u_result``) reads them through its ports. The result stage holds the kept verdict of the
U2 checks and the uop register. It returns the step signals of U2 (``u2_advance``,
``u2_result_advance`` and ``early_routed``) and the block end of the lookup in U2, which the
straddle state needs when an early lookup is routed.

The data array is banked on way bit 0. The fill places a line that continues the previous line
written in the other bank, so both can be read in one cycle. If the two lines are in one bank
anyway, only the first is read and the lookup ends at that line's end.

The pipeline holds while the router does not take the result or the uop register is full and
delivery does not take it. A held stage keeps its array outputs: no fill touches an array whose
read data a held stage still needs. The verdict of the U2 checks and the enable are kept from the
first U2 cycle, so a held result never changes, also when the enable register is written.

A hit needs at least one uop before the block end from a line with clean codes and both valid flops
set. A line that holds fewer than 6 uops and ends inside its window is short: it was cut before its
window end, for example at a predicted-taken end of another path, and a longer line with the same
entry PC can take its place (see Fill and replacement). A lookup is a miss when its first line is
short and its lines stop before the block end, or when its second line lies in the next window, is
short and stops before the block end. The block then goes to decode whole and the fill writes the
longer line, which the miss marks as wanted. A short second line in the first line's window is left
unread instead, as for two lines in one bank. The hit ends at the first line, and the rest of the
block is decoded from the short line's entry PC, so the longer line is the only line that closes,
and the stop marks it. U1 decides this from the two tag entries and the block end, and a miss
clears the lane flags as they are registered, so the U2 hit has no term for it. ``lookup_pc`` is
the entry PC used. When the previous lookup's tag match ended with a straddling uop inside its block
and this lookup starts at that straddler's next window base, the cache enters at base+2 instead.
``end_pc`` is the PC after the last uop delivered, and ``block_done`` is set when that is at or past
the block's ``end_pc``. Uops whose PC is at or past the block's ``end_pc`` are never delivered.

The result depends on the block only through its end, counted in halfwords from the lookup window's
base, and through its target fault, which turns a hit into a miss. A lookup from the port is cut at
its block end, which U2 holds in a register. An early lookup gets its block only when it is routed,
so U2 registers ``hit``, ``end_pc`` and ``block_done`` for each of the 32 ends that a block can have
(in its first window, at the next window's base or in the next window) in the first cycle that the
lookup spends in U2, and the end of the routed block then selects one. Only the decode of that end
and the select lie between the early block port and the result. The uop lanes are cut at the same
end on their way into the uop register.

Every result, hit or miss, also carries ``next_base_line``: U1 found a line with a valid flop set
whose tag names the base of the window after the lookup PC's window (entry halfword 0). It is taken
from the continuation compare of the next set, registered into U2 and held with the result. It is a
hint for the router (``doc/units/fetch.rst``, section Routing), so its codes are not checked, and
the line can be gone by the next lookup. An early lookup, a lookup that read no tags and a result
shown while the enable (as kept from the first U2 cycle) is low report 0.

The uops of an accepted hit are loaded into a register of 12 lanes and presented to delivery in the
next cycle. ``end_pc`` takes its window from the lookup's window, ``next_window`` or the windows
after it, picked by the delivered end, rather than from an add. The lane contents are loaded
whenever a lookup is in U2 and the register is free, and only the valid bits mark the lanes of an
accepted hit, so the late hit, block end and squash stay off the wide load enable. Each uop gets the
lookup's FTQ index, ``segment_last`` on the last lane, ``last_in_block`` on the last lane when
``block_done`` is set, and the prediction fields and ``next_pc`` that the aligner and the decoders
would give it in this block (the rules of the decode unit, section *Followed path*). Each lane's
branch target is summed with a written-out parallel prefix of carries, and its fall-through is added
within the window, with the window after it taken from the stage registers. Synthesis builds plain
adders at this place as ripple chains, which do not fit the cycle behind the data read.

Early lookup
------------

The cache makes an early lookup for a back-end redirect without a target fault outside safe state,
and for the FTQ's squash when ``ftq_ucache_early_valid`` is high and no back-end redirect arrives in
the same cycle. In that squash cycle it registers the joined target and looks it up in the next cycle
without a block. The squash has emptied U1 and U2, so U0 is free.
The early lookup takes U0 ahead of the router, also while the fill asks for the ports, and reads the
tags as any lookup does. While an array is offline it is taken without a read and misses. Because no
block end is known, U1 reads the continuation line whenever the tags name one, and the straddle state
for the lookup after it is set only when the early lookup is routed, from the block end.

The early lookup waits in U2 and raises ``ucache_fetch_early_ready`` from its second cycle there,
once the results of every block end are registered, while the uop register is free. The first block
after the squash is written by P3 two cycles after the early lookup reaches U2 at the earliest, so
the wait costs no cycle. The early lookup never appears on ``ucache_fetch_result_valid``. When the
router raises ``fetch_ucache_early_take``, U2 takes the block and its FTQ index from
``fetch_ucache_early_block`` instead of the request, so the lanes are cut at the block end and carry
the block's predictions and index as for any lookup, and ``fetch_ucache_result_accept`` loads the
uop register. The router passes P3's block unchecked, so the cache checks its end against its start
as the router does (``doc/units/fetch.rst``, section Blocks and lookups): an end that is not within
the 32 bytes after ``start_pc`` counts as the end of the start window, with ``END_WINDOW``. The
result shown is the one that U2 registered for that end. The lines of a taken hit are reported for
replacement in that cycle. The checks of U2 and their error reports work as for any lookup. U1 and
the holds of the array ports follow only results taken on the result port, so an early lookup keeps
its data banks through the cycle it is routed and the router's decision stays off the fill's path.

The early lookup is dropped, in U1 or U2, by a squash, by ``fetch_ucache_early_drop``, by an
eviction notice, by a flush and while an array is offline, so that neither a line that may change
nor the controller waits on it. A waiting fill is not a reason to drop it: the first block after the
squash arrives without help from the fill and ends the wait, and in the meantime only the data banks
that the early lookup read are held.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Port
     - Direction
     - Use
   * - ``ftq_ucache_early_valid``
     - in
     - Look up ``ftq_squash.target`` early, for a decoder redirect that no restart outranks,
       outside safe state
   * - ``ucache_fetch_early_ready``
     - out
     - An early lookup waits in U2 from its second cycle there and the uop register is free
   * - ``fetch_ucache_early_take``, ``fetch_ucache_early_block``
     - in
     - Route the early result with this block, P3's block as written
   * - ``fetch_ucache_early_drop``
     - in
     - Discard the early lookup

Line format
-----------

Each tag entry and each line is a code word of data and check bits. Word bit *j*, data or check,
belongs to interleave group *j* mod 8, and each group carries a detection-only extended Hamming code
(``kh_ecc_pkg``): its Hamming rows, then its overall parity.

.. list-table:: Tag word, 83 bits
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 3:0
     - Entry halfword offset (PC bits 4:1)
   * - 33:4
     - PC bits 39:10
   * - 38:34
     - End halfword relative to the window base, 1 to 17 (17: the last uop straddles)
   * - 41:39
     - Uop count, 1 to 6
   * - 42
     - Straddle flag
   * - 82:43
     - Check bits. Word bit 43 + *k* is row *k* div 8 of group (43 + *k*) mod 8, with rows 0 to 3
       Hamming and row 4 parity

.. list-table:: Line word, 736 bits
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 112 *i* + 111 : 112 *i*
     - Slot *i* (0 to 5), the uop *i* places after the entry PC
   * - 735:672
     - Check bits. Word bit 672 + *k* is row *k* div 8 of group *k* mod 8, with rows 0 to 6
       Hamming and row 7 parity

.. list-table:: Slot, 112 bits
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 3:0
     - Halfword offset of the uop's PC in the line's window
   * - 4
     - ``compressed``
   * - 36:5
     - ``inst``
   * - 41:37
     - ``op``
   * - 46:42
     - ``fn``
   * - 47, 48
     - ``word``, ``use_imm``
   * - 55:49, 62:56, 69:63, 76:70
     - ``rd``, ``rs1``, ``rs2``, ``rs3`` (each ``valid`` in its top bit, then ``fp``, then the index)
   * - 108:77
     - ``imm``
   * - 111:109
     - ``cfi``

Slots past the count hold zero. The PC, FTQ index, prediction and block flags are not stored.

Fill and replacement
--------------------

The fill takes the uops that delivery takes from decode, except in a squash cycle, and cuts them
into lines. A line ends after 6 uops, after the window's last instruction (which may straddle),
after a ``last_in_block`` uop with ``pred_taken``, and before a uop that does not follow the last one
sequentially. Trap uops, refetch lanes and ``segment_end_only`` lanes end the line and are never
cached. Of the lines that end in a cycle, the first wanted line (below) enters a queue of two lines,
or the first line when none is wanted, and the others are dropped.

Two kinds of mark make a line wanted. A hit that stops before its block end after its first line
sets the stop mark to its end PC, with the data bank of that first line. Its continuation was
missing, in error, short or in the first line's data bank. A hit that used two lines stopped at the
lookup's limit and sets nothing, because the line after it is not read by this block's lookup and
can well be present. The stop mark is one register, loaded by hits taken on the result port, and the
last such hit wins.

A lookup that misses at a short line (see Lookup) marks the line that ends the miss in a short-line
mark. The fill keeps one such mark for each of the 16 FTQ entries, and every result that the router
takes on the result port writes the mark of its FTQ index: it is set for a miss at a short line and
cleared for any other result. A squash and a flush clear all 16 marks. A mark holds PC bits 5:1 of
the marked line's entry PC, which is enough because every lane of a block lies in the 64 bytes from
its first window's base (bit 5 tells the two windows apart), and it has two cases:

- The first line is short. The marked line enters at the result's ``lookup_pc``, which is base+2
  when the lookup entered behind a straddler. The mark names no bank.
- The second line lies in the next window and is short. The marked line enters at the next
  window's base, or at base+2 when the first line straddles (end halfword 17). The mark keeps the
  data bank of the first line's way as U1 matched it, and the marked line must avoid that bank.

U1's short-line verdict alone sets the mark, so the miss marks its line also when U2 finds a line
error or the enable is low. An early lookup never misses at a short line and writes no mark.

Every decode uop carries its block's FTQ index. A line is wanted when the uop that opens it has the
stop mark's PC, or when that uop's FTQ entry holds a short-line mark that equals the uop's PC bits
5:1. The flag and the mark's bank are taken in the cycle the line opens. A line that is cut before a
uop that is never cached (a trap uop, a refetch lane or a ``segment_end_only`` lane) loses the flag
when it closes, because such a line is as short on every pass as the line it would replace. It then
takes no precedence in its cycle or in a full queue, avoids no bank for a mark and leaves the stop
mark set.

A line that finds the queue full is dropped, unless it is wanted and the line in the second entry is
not. It then takes the second entry, and the line it replaces is dropped, also when the wanted line
is then not pushed, for example into a blocked set or beside an eviction notice. The head keeps its
entry in every case, because its tag read may be under way.

The stop mark is cleared by a flush, and when a wanted line that starts at its PC enters the queue,
so each stop gives precedence to one line. A line marked for an earlier stop leaves a newer stop
mark in place, and a new stop mark wins over a clear in the same cycle. A short-line mark is not
cleared when its line is queued. It lasts until the next result of its FTQ entry, a squash or a
flush. A line lost after that is marked again on the next pass, because the hit stops or the lookup
misses again.

The queue head is written in two steps, each in a cycle with the tag port free (no lookup in U0 and
no U1 hold): the tag arrays of its set are read, and the next cycle the way is chosen and, when the
data bank is free too, the line is written. Otherwise the write waits with its way kept. The way is,
in order: the way that already holds a line with the same entry PC unless the line must move
(below), the first allowed way with both valid flops clear, the first allowed way whose
not-recently-used bit is clear, and otherwise the first allowed way.

When the way that holds the same entry PC has both valid flops set and ends no earlier than the
head, and the line need not move, the head is skipped as present. Two lines with one entry PC decode
the same bytes from the same start, so the shorter one is a prefix of the longer, and a lookup cuts
the longer one at its block end. The head leaves the queue in its compare cycle without a write,
needing no free tag port or data bank then, and counts as the previous line written for the bank rule
below, with the bank of the way that holds it. A present line therefore costs one free tag-port cycle,
and a line cut short at a predicted-taken end does not replace a longer line that serves both paths,
except by a move (below), which costs one more decode of the rest of the block.

A line that continues another is allowed only ways in the other data bank, so that one lookup reads
both. The fill knows three such predecessors:

- the previous line written,
- the last line of the last hit that ended before its block end (its end PC and bank are kept from
  the result the router took),
- for a wanted line whose mark names a bank, the line that the mark's bank belongs to: the first
  line of the hit that set the stop mark, or the first line of the lookup that missed at a short
  second line.

A line wanted by both the stop mark and its FTQ entry's short-line mark takes the stop mark's bank.
A line wanted only by the mark of a short first line has no third predecessor. When the predecessors
name both banks, the previous line written takes precedence over the mark, and the mark over the
last stop. The wanted line carries its mark's bank from the cycle it opens, so a later stop cannot
change which bank it avoids. If the set already holds the line in the bank it must avoid, the line
moves: it is written into a way of the other bank and the copy's valid flops are cleared in the same
cycle. A move waits until no lookup is left in U1 or U2, because such a lookup could still hit the
copy. Rewriting the copy in place would keep both lines in one bank for good, with the rest of every
block taken from decode and the copy rewritten on every pass.

Replacement is NRU. A hit or a fill sets a line's bit, and when every bit of a set is set, only the
new ones stay. A write sets both valid flops, the straddle flop and the NRU bit of the line.

Protection
----------

A line hits only with both valid flops set and clean tag and line codes. In U2 every way of the two
sets read that was valid in U1 and is still valid is checked for a valid flop mismatch and a tag
code error, and the lines read for a line code error. Every line with an error has both valid flops
cleared at the end of the U2 cycle, and the lookup reports a miss if the error was in its first
line, or ends at its first line if the error was in the continuation. One cycle later the errors are
reported to the safety controller from flops, and ``detected_error_count`` (32 bits, wrapping, reset
to 0) adds the number of lines found in error.

.. list-table:: Error reports
   :header-rows: 1
   :widths: 26 74

   * - Port
     - Lines reported
   * - ``ucache_safety_report[0].error``
     - Lines with a tag code error or with valid flops that disagree
   * - ``ucache_safety_report[1].error``
     - Lines with a line code error and no tag error
   * - Both
     - ``index`` is the entry set of the lookup. Units 0 to 7 are the ways of the entry set and 8 to
       15 those of the next set. Every unit is ``detected``, none ``corrected``

A line with both kinds of error is reported with the tags only, so the two reports together name
each line once and add up to the counter's increment.

Flush and eviction
------------------

A flush clears every valid flop in one cycle, advances the 2-bit fill epoch and drops the open line,
the queue and a pending write. A queued line carries the epoch it was built in and is dropped if it
no longer matches.

A notice for the 64-byte line at ``paddr`` names the set pair ``paddr`` bits 9:6. It clears every
valid flop of both sets and the valid flops of straddle-flagged lines of the set before them,
cancels queued and open fill lines of all three sets, and until the next squash blocks fills into
the two sets and fills of straddling lines into the set before them. A lookup whose U2 check is in
the notice cycle or earlier keeps its hit. A lookup checked in a later cycle misses.

The queue head that is written in the notice cycle itself is written anyway, so that the notice
input does not reach the array enables. The notice then clears the written line as it clears the
others: in the pair, and in the set before it when the line straddles. A line of the set before the
pair that does not straddle stays valid, because none of its bytes lie in the evicted line.

The notice arrives late in the cycle, so the fill buffer does not decode it into a mask of sets.
Each queued line, the open line and the closed line chosen for the queue compare their own set with
the notice's pair (set bits 4:1 equal to the pair, or an odd set whose bits 4:1 plus one equal the
pair), and the result selects the queue's line registers after the compare alone. The choice among
the lines closed in a cycle looks at neither the notice nor the blocked sets. The chosen line can
therefore be one into a blocked set, which is not pushed, and the other lines of its cycle are then
dropped.

Maintenance and rows under test
-------------------------------

The safety controller tests the two arrays slice by slice through ``safety_ucache_maint``. The cache
takes only ``MAINT_WRITE`` and ``MAINT_READ``. Its rows are laid out as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Array
     - Rows
     - Row ``r`` of bank ``b``
   * - Tags (0)
     - 2 x 16 x 664
     - Row ``r`` of the eight way arrays of tag bank ``b`` side by side, bits ``83 w + 82`` to ``83 w``
       for way ``w``. It holds set ``2 r + b``. One slice is a whole bank
   * - Lines (1)
     - 2 x 128 x 736
     - The line of set ``r[6:2]``, way ``{r[1:0], b}``. A slice is 64 rows (``offline.slice`` 0 or 1)

A write stores ``background`` in every bit of the row, check bits included. A read takes the row
from the arrays in the next cycle, compares every bit with ``background`` there and answers 2 cycles
after it was taken with ``mismatch``, the lowest differing bit of the row and the groups (the ways of
a tag row, group 0 for a line row). Writes have no response.

While ``offline.valid`` of either array is high:

- both valid flops of every line with its tag or its data in the slice's rows are cleared in every
  cycle. A tag slice covers all ways of the 16 sets of its bank, a line slice 64 lines (the ways
  with way bit 0 equal to the bank in the sets with set bit 4 equal to the slice),
- a lookup is taken as usual but reads no tag, and a lookup in U1 treats every way as absent, so
  both answer as a miss without a data read and check nothing,
- the fill writes nothing and reads no tag. Its queue keeps filling and drops lines as usual when
  full, and the head waits with its way kept until the slice ends. The fill's request for the
  ports is ignored, so lookups are not held back.

The cache is quiet once no lookup that read the tags is left in U1 or U2 and the fill is not
comparing a tag read of the previous cycle. ``offline_ready`` of an offline array is high while the
cache is quiet, and ``request_ready`` is high for a write or read to an offline array while the cache
is quiet. A lookup checked in U2 before its rows went offline keeps its verdict, and its data stays
in the array outputs because no request is taken until it leaves U2. A result shown as a hit
therefore never changes, and no line is hit on rows that a slice has written.

Testbench backdoor
------------------

Names are relative to the ``kh_uop_cache`` instance (``u_uop_cache`` in ``kh_ifu``). Call the
``kh_ram_1rw`` hooks on the array instances (for example ``flip_bit(row, bit)``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item of set *s*, way *w*
     - Location
   * - Tag entry
     - ``g_tag_bank[s % 2].g_tag_way[w].u_tag_ram``, row *s* div 2, bits 82:0 (16 x 83, flops)
   * - Line
     - ``g_data_bank[w % 2].u_data_ram``, row 4 *s* + *w* div 2, bits 735:0 (128 x 736, 12 macros
       of 128 x 64)
   * - Valid flops
     - ``line_valid_a_q[8s + w]`` and ``line_valid_b_q[8s + w]``
   * - Straddle flag, NRU bit
     - ``line_straddle_q[8s + w]``, ``line_used_q[8s + w]``
   * - Error counter
     - ``detected_error_count``

A valid flop can be flipped with ``$deposit`` on the whole vector. The next lookup that reads the
line's set counts the mismatch.

Checker
-------

``kh_uop_cache_checker`` is bound by ``kh_uop_cache_bind``. It asserts that the outputs are quiet in
reset and known afterwards, that the result and the uop lanes hold until taken, that results come in
lookup order, that lanes are contiguous and carry ``segment_last`` on the last lane only, that uops
follow only an accepted hit, taken as a result or by an early routing, and none follow a miss or
``accept`` low, that an early result is shown only after a squash that asked for it, for that
squash's target, and never together with a result, that a squash empties the pipeline, that every
line used by a hit had both valid flops set, that a flush leaves every valid flop clear, that no
fill is written into a blocked set, that a fill never leaves two valid lines with one tag in a set,
that a skipped line is held with both valid flops set, the same entry PC and an end no earlier in
the set that was compared, with no write in that cycle, that a line that continues another is
neither skipped nor written in the data bank it must avoid, that ``next_base_line`` is known with
every result, that a move writes the other bank than its copy's while no lookup is in flight and
clears the copy,
that a line with a detected error is invalid in the next cycle, and that the error count grows by
the number of lines in error and otherwise holds. It also asserts that a lookup in U2 holds, as
``next_window``, the window after the window of its PC, because the result stage forms the windows
after a lane's window and the end PC's window from that register, and that a lookup from the port
ends within 32 halfwords of its window base, because the result is selected among those ends.

The checker compares every result on the result port, and every early result routed with a block
that starts in the lookup's window, with a cut of its own. It takes the U2 lanes before the cut (the
uops of lines with clean codes and both valid flops, and the kept enable), checks the block end
against the block start by the router's rule, and delivers the uops before that end. The result must
hit exactly when the first lane is delivered, the enable is high and the block has no target fault,
with ``end_pc`` after the last delivered uop and ``block_done`` when ``end_pc`` reaches the block
end, and a miss must report its ``lookup_pc`` without ``block_done``. An early block that starts in
another window is not judged, because its lanes count from another window base and the router
never takes it from the cache. It also asserts that no block reaches the router while an early
lookup is in its first cycle in U2, when its result is not offered yet. The rule of one line a tag leaves
out a line whose tag word failed its code check when the fill compared the set (see Known limits).

Every result taken on the result port writes the short-line mark of its lookup's FTQ entry, which
the checker takes from the lookup port in lookup order. From the next cycle, unless a squash or a
flush came in, the entry must hold a valid mark after a miss by the short-line rules and a clear
mark after any other result. The mark must hold PC bits 5:1 of the result's ``lookup_pc`` when the
first line is short, or else of the short second line's entry PC in the next window, with the
second-line flag set only in that case and the first line's data bank in both. A squash or a flush
must clear all 16 marks, and a mark that no result wrote must hold.

The checker also cuts the fill's uops into lines itself. A line is wanted when, at its first uop,
the stop mark equals the uop's PC or the uop's FTQ entry holds a valid short-line mark with the
uop's PC bits 5:1. A line wanted by both marks takes the stop mark's bank. A line cut before a uop
that is never cached loses the flag. The checker asserts that the fill pushes the first wanted line
closed in a cycle, with its flag and the bank it avoids, or the first line closed, not wanted, when
no line closed in that cycle is wanted.

For the short-line rules the checker keeps the tag entries and valid flops of both sets as a lookup
leaves U1 and finds its first line and the line that continues it. It asserts that a result misses
when its first line is short and its lines stop before the block end, or when its second line lies
in the next window, is short and stops before the block end, and that a hit whose short second line
in the first line's window stops before the block end ends at its first line. A result with more
than one line at its entry PC or more than one continuation is not judged.

For the bank rule the checker follows the previous line written and the stop of the last hit taken
on the result port, with the bank of the last line that hit used, and takes the mark and its bank
from the queue head. A flush clears the previous line and the stop, because it clears the lines
they name. The banks are judged in the head's compare cycle, and a head whose predecessors name
both banks is not judged.

For the maintenance ports it asserts that the error reports name exactly the lines found in error,
split into tag and line errors with the entry set as ``index``, that a request is ready only for a
write or read to an offline array while no reading lookup is in flight, that a read answers exactly
2 cycles later with its bank and row, that ``offline_ready`` is high only for an offline array with
no reading lookup in flight, that no lookup or fill uses an array while one is offline, and that the
lines of the rows under test are invalid from the cycle after the slice goes offline.

Unit test
---------

``make test-uop_cache_offline`` runs the cache with its checker bound (``dv/unit/uop_cache_offline``)
and acts as router, decode and safety controller. Decode fills whole windows of 4-byte instructions,
each with an encoding computed from its PC that no background can give. The router looks up window
bases and second lines and takes results and uops at random, and about one cycle in 200 squashes
and one online cycle in 500 flushes the cache. Every 300 cycles one of the six slices
(two of the tags, four of the lines) goes offline and is written, read with one flipped bit, written
and read with the other background, and written to zero, with a refused invalidate and scrub first.

A model built from the row layout above tracks each line: filled when a fill writes its tag at the
array port, invalid when its slice goes offline, and written by maintenance. The test checks that
the lines of the slice are clear the cycle after the slice goes offline and that no other line
changes then, that every lookup taken while offline misses, that a hit comes only from a line the
model holds filled and not written by maintenance when the lookup read its tags, that every
delivered uop carries its PC's encoding, that no fill writes while offline, that ``offline_ready``
is low while a lookup taken online is in flight and high from the second offline cycle once none is,
and that every read answers 2 cycles later with the mismatch, bit and groups that the model predicts.

Between slices, every 20 cycles a random line is picked and, when it is valid, one bit of its tag
or its line is flipped. Every line named in an error report must be one with a flipped bit, a
flipped tag on the tag port and a flipped line (with a clean tag) on the line port, at the set and
way that ``index`` and the unit give. The test fails if no tag error or no line error was reported.
It does not check that every flipped line is reported, because a fill can overwrite it first.

Known limits
------------

- The fill takes one line a cycle into a queue of two, writes at most one line every two free
  tag-port cycles and skips a present line in one, so at full decode rate many lines are not cached
  on their first pass. A line that ends in the same cycle as a wanted line, or behind another line
  when none is wanted, is dropped, also when the line pushed instead is then skipped as present.
- Only stops and short-line misses mark a line, so a line whose block misses because the line is
  absent or in error gets no precedence, and neither does the first line of the rest of a block
  whose hit used two lines. Such a line is written only on a pass in which no wanted line and no
  earlier line end in its cycle and the queue has room for it.
- One register holds the stop mark. When several hits stop after their first line before their lines
  close, only the last one's line takes precedence. The others get it on later passes, once the
  marked lines are held and their blocks no longer stop. Short-line misses do not have this limit,
  because each FTQ entry keeps its own mark.
- A line that continues two first lines held in different data banks is moved to the other bank by
  each stop of the block whose first line shares its bank, so it moves back and forth while both
  blocks run, and each stop decodes the rest of its block.
- A present line is recognised by its tag entry and valid flops, without a code check. A line with a
  flipped bit in its data or in its tag's check bits is skipped like a clean one, and is refilled
  only after the next lookup of its set has reported and cleared it. A line skipped in the cycle
  in which an eviction notice or a lookup's error clear removes the line that holds it is not
  written either, and is filled again on a later pass.
- A line that ends inside its window before a uop that is never cached on any pass (a trap uop, or
  a refetch lane or segment close that recurs) is short for good. A block that runs past it misses
  on every pass and is decoded whole, or, when the line is its second line in the first line's
  window, takes its rest from decode on every pass. The miss or the stop marks the line on every
  pass, but the line loses its wanted flag when it is cut, so it takes no precedence over other
  lines.
- A block routed with an early lookup never misses at a short line, because the early lookup has no
  block end in U1. After a squash it can hit a short second line in the next window and take its
  rest from decode, and the longer line is never written, because decode does not start at its entry
  PC. A loop that is entered by a squash on every pass can therefore stay below 85% from the cache.
  A block of 6 uops whose 3-uop second line was lost once, and was replaced by a 2-uop line at the
  same entry PC, then takes 5 of its 6 uops from the cache on every pass (83.3%, a figure found by
  reasoning).
- An eviction notice blocks fills into its sets until the next squash (see Flush and eviction). A
  loop whose lines a notice cleared misses and stays on the decode path until a squash comes, for
  example at a mispredicted exit.
- A block that reaches decode without a result taken on the result port, for example a block routed
  without a lookup while delivery is halted in safe state, can meet a short-line mark that an older
  block left in its FTQ entry. At most one line of the block opens at the marked PC bits, and it is
  then wanted, possibly with a bank to avoid. This costs at most one wrong precedence in the queue
  or one wrong bank choice (a move that a later stop undoes), and no uop is wrong.
- Uops of a hit checked before a notice are delivered after it, like uops already in the delivery
  queue.
- While a slice runs, every block goes to decode and the fill queue drops the lines it cannot hold,
  so the lines that the slice cleared, and others, are refilled only after it.
- A result that the router does not take keeps ``offline_ready`` low, so a slice cannot start
  while the router stalls the cache.
- A hit ends at its first line when the line that continues it is missing, was dropped by the fill
  queue, is short in the same window or sits in the same data bank, and the rest of the block goes
  to decode. The router counts these blocks as ``cache_remainder`` in the cycle accounting of
  ``make throughput``.
- The fill does not check the tag codes of the set it compares. A line whose tag has a flipped bit
  is not recognised as holding the entry PC, so the fill can write a second copy of it into
  another way. The copy with the flipped tag misses and is reported and cleared by the next lookup
  of its set.
