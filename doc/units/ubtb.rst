Micro BTB
=========

``kh_ubtb`` guesses the next fetch block in the cycle its start PC is known. Its entry format, hit
rule and training source are given in the prediction document (section Micro BTB), which this page
does not repeat.

Organisation
------------

The 32 entries are flops (``entry_q``), each a ``ubtb_entry_t`` of 69 bits. Reset clears every
entry to all zeros, which is a clean empty entry. Every entry is compared with the lookup tag
(``pc[19:1]``) in parallel, and its parity is computed from its own flops beside the compare, so
the parity tree does not depend on the PC. The guess is an AND-OR of the hitting entries' fields,
``tagged_direction`` included, and ``index`` is the OR of their numbers. The loop from the P0 PC
register through the tag compare and the one-hot select back to the next-PC multiplexer in
``kh_bpu`` therefore holds one 19-bit compare, one 32-way AND-OR and that multiplexer.

The entry width is kept odd on purpose. With an even width, an all-ones BIST background has even
parity and reads as a clean valid entry, so every entry would hold the same tag during a March run
of ones.

A second set of 32 tag compares serves the P3 write. A write stores the block into the lowest
numbered valid entry with the block's tag, or into the pseudo-LRU victim when no entry has it, and
clears every other valid entry with that tag. A clear (``invalidate``) empties every valid entry
with the tag and touches nothing else.

When a launched lookup matches the tag of an entry with odd parity, that entry is cleared at the
end of the cycle. The lookup reads it as a miss. A P3 write to the same entry in that cycle wins.

Replacement
~~~~~~~~~~~

The pseudo-LRU tree has 31 node bits in ``tree_q[31:1]`` in heap order (node *n* has the children
2 *n* and 2 *n* + 1, and leaves 32 to 63 are entries 0 to 31). A node bit of 0 sends the victim
search to the lower half, and 1 to the upper half. A touch sets every node on the path to an entry
so that it points away from it. In one cycle the lookup hit is applied first and the stored entry
second, so a newly written entry is the most recently used. Clears do not touch the tree.

Maintenance
~~~~~~~~~~~

The safety controller reaches the entries through ``safety_ubtb_maint`` and ``ubtb_safety_report``
(array 0 of the safety document). The port logic is ``kh_flop_maint``, which the return stack uses
too. The array is one bank and one slice of 32 rows, and row *i* is entry *i* with all 69 bits,
parity included.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Effect
   * - ``MAINT_WRITE``
     - Writes every bit of the entry with ``background`` at the end of the cycle, also while offline
   * - ``MAINT_READ``
     - Takes the entry as it stands in the cycle of the request and compares every bit with
       ``background`` in the next cycle. The response comes 2 cycles after the request, with
       ``mismatch``, the lowest differing bit in ``mismatch_bit`` and group 0
   * - ``MAINT_SCRUB``
     - Responds like a read, without a compare. In the response cycle the entry is written as zero
       if it has odd parity
   * - ``MAINT_INVALIDATE``
     - Writes the entry as zero at the end of the cycle

``request_ready`` is always high, because the flops have no other user of a port. ``bank``,
``forced``, ``all_banks`` and the offline bank and slice are ignored. A maintenance write or clear
of an entry wins over a write from P3 or a clear in the same cycle.

While ``offline.valid`` is high the whole array belongs to BIST. Every lookup misses, so no entry
is cleared, reported or touched in the tree, and every write from P3 (a store or a clear) is dropped.
Scrubs and invalidates write nothing, and a scrub still gives its response. ``offline_ready`` is high
from the cycle after ``offline.valid`` rises for as long as it stays high.

Error report
~~~~~~~~~~~~

The corrupt entries that a launched lookup clears are reported in ``ubtb_safety_report.error`` in
the next cycle, from flops: ``valid``, ``detected`` with a bit for each entry cleared, ``index`` 0 and
no ``corrected`` units. An entry that a P3 write overwrites in the same cycle is still reported,
because the lookup found it corrupt.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Timing
   * - ``bpu_ubtb_lookup_pc_p0``, ``ubtb_bpu_guess_p0``
     - in, out
     - Combinational. The guess reflects the entries stored at the start of the cycle
   * - ``bpu_ubtb_lookup_valid_p0``
     - in
     - The lookup is launched. Only then does a hit touch the tree and a corrupt matching entry
       get cleared
   * - ``bpu_ubtb_write_valid_p3``, ``bpu_ubtb_write_p3``
     - in
     - The entry is written at the end of the cycle. ``hit`` and ``index`` are not used, because the
       write finds its entry by tag (see Known limits)
   * - ``bpu_ubtb_write_drop_p3``
     - in
     - Drops the write of this cycle: its entry, the clears of its tag and its touch of the tree.
       ``kh_bpu`` raises it when the FTQ does not take the P3 block or a restart arrives. It is the
       last select of every entry, because both causes arrive late in the cycle
   * - ``safety_ubtb_maint``, ``ubtb_safety_report``
     - in, out
     - Maintenance port (section Maintenance). The offline level acts in its own cycle, and the
       report comes from flops

Testbench backdoor
------------------

The uBTB instance is ``u_bpu.u_ubtb`` in ``kh_ifu``. The names below are relative to it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Location
   * - Entry *i* (0 to 31)
     - ``entry_q[i]``, 69 bits laid out as ``ubtb_entry_t`` (parity 68, ``tagged_direction`` 67,
       valid 66, tag 65:47, end 46:42, history 41:39, ``next_pc[39:1]`` 38:0)
   * - Replacement tree
     - ``tree_q[31:1]``, node *n* at bit *n*. Bit 0 is not used

To plant an entry, assign ``entry_q[i]`` from the testbench with the parity bit set to the XOR of
bits 67:0, after a clock edge. The value holds until the design writes or clears that entry. Keep
every tag in one entry only, because the design never stores a tag twice and the checker asserts
it. To inject an error, invert one bit of ``entry_q[i]``. The next launched lookup with that entry's
tag (as stored, after the flip) reads a miss and clears it.

Checker
-------

``kh_ubtb_checker`` is bound by ``kh_ubtb_bind``. It asserts the following.

- No entry hits after reset, and the valids and the tree are known. A guess and a write are known
  when valid.
- A hit comes from a clean valid entry with the lookup tag and carries its ``next_pc`` and
  ``tagged_direction``, and a clean valid match always hits.
- Exactly the corrupt matching entries of a launched lookup are cleared.
- A write stores into exactly one entry (the valid tag holder when there is one) and clears the
  other holders. A write counts only while ``bpu_ubtb_write_drop_p3`` is low, for this and every
  check below. The stored entry has the written fields and even parity, and it holds the written
  value in the next cycle.
- No two clean valid entries share a tag, cleared entries are empty, and a clean valid entry changes
  only by a write.
- The tree changes only with a launched hit or a write.

Injected single-bit errors leave odd parity, so every check of stored state looks only at entries
with even parity. Two flips in one entry restore even parity and can fire the checks that a clean
entry changes only by a write and that tags are unique.

The checker also asserts that an offline array gives no hit, stores and clears nothing and keeps its
tree, and that the error report shows exactly the entries that the last cycle's lookup cleared.
``kh_flop_maint_checker``, bound to ``kh_flop_maint`` by ``kh_flop_maint_bind``, checks the port for
both flop arrays: ``request_ready`` is high, a read or scrub responds exactly 2 cycles after it was
taken with its operation, bank and row, a read's compare matches the checker's own compare of the
entry as it stood when the read was taken, a write or invalidate leaves the entry at its value in
the next cycle, a scrub leaves even parity, ``offline_ready`` follows the offline level one cycle
late, and an offline row with even parity changes only by maintenance.

Unit test
---------

``make test-flop_arrays`` runs the uBTB and the return stack side by side with their checkers bound
(``dv/unit/flop_arrays``). A model of both arrays, written from this page, the return stack page and
the maintenance rules of the safety document, predicts every guess, checkpoint, error report,
response and ``offline_ready``, and every entry, the tree and the pointer are compared with it after
each clock. Eight rounds each run 1,500 cycles of random lookups, P3 writes, pushes, pops, repairs
and maintenance requests of every kind, with a quarter of the P3 writes and of the stack updates
dropped, then take both arrays offline for a March C- run over all
32 rows while the random traffic goes on. Single bits of clean entries are flipped at random in the
design and the model. The test fails if no read, mismatch, error report of either array, hit,
dropped offline write or scrub repair was seen.

Known limits
------------

- The write record carries the P0 hit and index, which this module does not use. The tag compare
  of the write finds the entry even when the entry that hit in P0 has since been replaced, and it
  keeps a loop of one block, whose later lookups all miss before the first write, from storing its
  tag more than once.
- A lookup whose launch is suppressed (a ``sequential`` block, or prediction off) neither touches
  the tree nor clears a corrupt entry.
- A corrupt entry is found only by a lookup with its tag or by a scrub. The controller keeps no scrub
  queue for the uBTB, so a corrupt entry that no lookup matches stays until it is replaced or BIST
  rewrites it.
