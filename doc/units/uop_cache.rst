Micro-op cache
==============

``kh_uop_cache`` keeps decoded uops by their PC so that a fetch block can skip the L1I, the aligner
and the decoders. It holds 256 lines in 32 sets of 8 ways. The set is PC bits 9:5, so every window
has one set. A line holds up to 6 uops of one window, starting at its entry PC, and is tagged by PC
bits 39:10 and the entry halfword (PC bits 4:1). A lookup reads up to two lines in a cycle: the
line at the entry PC and the line that continues it, which can be in the same window or in the next
one.

The unit has three files and a package, compiled in this order:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Contents
   * - ``rtl/uop_cache/kh_uop_cache_pkg.sv``
     - Tag entry and line layouts, their codes, way helpers
   * - ``rtl/uop_cache/kh_uop_cache_lookup.sv``
     - Lookup pipeline, result and the uop register to delivery
   * - ``rtl/uop_cache/kh_uop_cache_fill.sv``
     - Line assembly, fill queue, way choice, fill epoch and notice blocking
   * - ``rtl/uop_cache/kh_uop_cache.sv``
     - Arrays, valid flops, replacement bits, notices and the error counter

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 22 38

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ftq_squash``
     - in
     - ``squash_t``
     - Only ``valid``: empties the pipeline, drops the open fill line and lifts notice blocking
   * - ``be_ucache_flush_valid``
     - in
     - 1
     - Clears every valid flop, drops the fill buffer and advances the fill epoch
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
   * - ``ucache_safety_error_valid``
     - out
     - 1
     - High for one cycle when detected errors are counted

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
       and truncated to the block, and the result goes to the router.

The data array is banked on way bit 0. The fill places a line that continues the previous line
written in the other bank, so both can be read in one cycle. If the two lines are in one bank
anyway, only the first is read and the lookup ends at that line's end.

The pipeline holds while the router does not take the result or the uop register is full and
delivery does not take it. A held stage keeps its array outputs: no fill touches an array whose
read data a held stage still needs. The verdict of the U2 checks is kept from the first U2 cycle,
so a held result never changes.

A hit needs at least one uop before the block end from a line with clean codes and both valid flops
set. ``lookup_pc`` is the entry PC used. When the previous lookup's tag match ended with a
straddling uop inside its block and this lookup starts at that straddler's next window base, the
cache enters at base+2 instead. ``end_pc`` is the PC after the last uop delivered, and
``block_done`` is set when that is at or past the block's ``end_pc``. Uops whose PC is at or past
the block's ``end_pc`` are never delivered.

The uops of an accepted hit are loaded into a register of 12 lanes and presented to delivery in the
next cycle. Each uop gets the lookup's FTQ index, ``segment_last`` on the last lane,
``last_in_block`` on the last lane when ``block_done`` is set, and the prediction fields and
``next_pc`` that the aligner and the decoders would give it in this block (the rules of the decode
unit, section *Followed path*).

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
cached. The first line that ends in a cycle enters a queue of two lines; a second line ending in the
same cycle, or a line that finds the queue full, is dropped.

The queue head is written in two steps, each in a cycle with the tag port free (no lookup in U0 and
no U1 hold): the tag arrays of its set are read, and the next cycle the way is chosen and, when the
data bank is free too, the line is written. Otherwise the write waits with its way kept. The way is,
in order: the way that already holds a line with the same entry PC, the first way with both valid
flops clear, the first way whose not-recently-used bit is clear, and otherwise the first allowed
way.
Replacement is NRU. A hit or a fill sets a line's bit, and when every bit of a set is set, only the
new ones stay. A line that continues the previous line written is allowed only ways in the other
data bank. A write sets both valid flops, the straddle flop and the NRU bit of the line.

Protection
----------

A line hits only with both valid flops set and clean tag and line codes. In U2 every way of the two
sets read that was valid in U1 and is still valid is checked for a valid flop mismatch and a tag
code error, and the lines read for a line code error. Every line with an error has both valid flops
cleared at the end of the U2 cycle, and the lookup reports a miss if the error was in its first
line, or ends at its first line if the error was in the continuation. One cycle later
``ucache_safety_error_valid`` is high and ``detected_error_count`` (32 bits, wrapping, reset to 0)
adds the number of lines found in error.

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
reset and known afterwards, that the result and the uop lanes hold until taken, that results come
in lookup order, that lanes are contiguous and carry ``segment_last`` on the last lane only, that
uops follow only an accepted hit and none follow a miss or ``accept`` low, that a squash empties the
pipeline, that every line used by a hit had both valid flops set, that a flush leaves every valid
flop clear, that no fill is written into a blocked set, that a fill never leaves two valid lines
with one tag in a set, that a line with a detected error is invalid in the next cycle, and that the
error count grows by the number of lines in error and otherwise holds.

Known limits
------------

- The fill writes at most one line every two free tag-port cycles and drops lines beyond its queue
  of two, so at full decode rate many lines are not cached on their first pass.
- Uops of a hit checked before a notice are delivered after it, like uops already in the delivery
  queue.

Proposed changes
----------------

This section is a proposal for review, part of the shorter redirect refill described in
``doc/units/bpu_ftq.rst`` (Proposed changes). No RTL implements it yet.

Early lookup
~~~~~~~~~~~~

In the redirect cycle R the cache registers ``ftq_ucache_early_pc`` when
``ftq_ucache_early_valid`` is high. The squash empties the pipeline at the same edge, so U0 is free
in R+1 and the early lookup takes it there, ahead of any lookup from fetch. U1 runs in R+2 as today.
U2 runs in R+3 without a block: it checks the codes and valid flops and builds the uops of both lines
up to their own end, and writes them into an early result register of 12 lanes, each with its
halfword position relative to the window base of the lookup PC (0 to 33). The result also keeps
``lookup_pc``, the straddle state of the last line and ``hit``.

When fetch routes the early entry (``ftq_fetch_early``, in R+4 or later), the cache compares each
lane's position with the block end, drops the lanes at or past it, sets ``block_done``,
``segment_last`` and ``last_in_block`` from that compare, and loads the uop register when the
router accepts. The lane positions are precomputed in U2 so that R+4 holds only 12 compares of 6
bits and the lane select. ``ucache_fetch_early_ready`` is high while the early result is held and
the uop register is free.

The early result is dropped by any squash, by a flush and by an eviction notice for its sets,
exactly as a result in U2 is today. A second early lookup replaces the first. Fetch's own lookup of
the early entry is not made, so the result stream stays aligned with the flight queue. The early
lookup touches the NRU bits only when its result is accepted.

Known limits behind the cache share
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cycle accounting of ``make throughput`` charges a path switch to the decode path to 3,939 of
quicksort's 48,629 measured cycles at commit latency 6, after 4,445 blocks whose hit ended before
the block end (``cache_remainder`` in the report). Such a hit ends at its first line when the line
that continues it is missing, was dropped by the fill queue, or sits in the same data bank. A hit
with ``block_done`` low whose ``end_pc`` lies in the block could instead hold U2 for one cycle and
read the line at ``end_pc`` as a second pass of U0 to U2, before the router takes the result. A
third line is never read, so the hold is at most three cycles against the seven or more of a switch
to the decode path (see the refill timeline in ``doc/units/bpu_ftq.rst``). The proposal needs the
cycle accounting again after the change, because a held U2 delays the younger lookups.
