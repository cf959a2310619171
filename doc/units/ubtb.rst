Micro BTB
=========

``kh_ubtb`` guesses the next fetch block in the cycle its start PC is known. Its entry format,
hit rule and training source are given in the prediction document (section Micro BTB), which this
page does not repeat. Here you find how the module is built, when its ports act and where a
testbench finds each entry.

Organisation
------------

The 32 entries are flops (``entry_q``), each a ``ubtb_entry_t`` of 69 bits. Reset clears every
entry to all zeros, which is a clean empty entry. Every entry is compared with the lookup tag
(``pc[20:1]``) in parallel, and its parity is computed from its own flops beside the compare, so
the parity tree does not depend on the PC. The guess is an AND-OR of the hitting entries' fields,
and ``index`` is the OR of their numbers. The loop from the P0 PC register through the tag compare
and the one-hot select back to the next-PC multiplexer in ``kh_bpu`` therefore holds one 20-bit
compare, one 32-way AND-OR and that multiplexer.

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

Testbench backdoor
------------------

The uBTB instance is ``u_bpu.u_ubtb`` in ``kh_ifu``. The names below are relative to it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Location
   * - Entry *i* (0 to 31)
     - ``entry_q[i]``, 69 bits laid out as ``ubtb_entry_t`` (parity 68, valid 67, tag 66:47, end
       46:42, history 41:39, ``next_pc[39:1]`` 38:0)
   * - Replacement tree
     - ``tree_q[31:1]``, node *n* at bit *n*. Bit 0 is not used

To plant an entry, assign ``entry_q[i]`` from the testbench with the parity bit set to the XOR of
bits 67:0, after a clock edge. The value holds until the design writes or clears that entry. Keep
every tag in one entry only, because the design never stores a tag twice and the checker asserts
it. To inject an error, invert one bit of ``entry_q[i]``. The next launched lookup with that entry's
tag (as stored, after the flip) reads a miss and clears it.

Checker
-------

``kh_ubtb_checker`` is bound by ``kh_ubtb_bind``. It asserts that no entry hits after reset, that
the valids and the tree are known, that a guess and a write are known when valid, that a hit comes
from a clean valid entry with the lookup tag and carries its ``next_pc``, that a clean valid match
always hits, that exactly the corrupt matching entries of a launched lookup are cleared, that a
write stores into exactly one entry (the valid tag holder when there is one) and clears the other
holders, that the stored entry has the written fields and even parity, that no two clean valid
entries share a tag, that a written entry holds the written value in the next cycle, that cleared
entries are empty, that a clean valid entry changes only by a write, and that the tree changes only
with a launched hit or a write.

Injected single-bit errors leave odd parity, so every check of stored state looks only at entries
with even parity. Two flips in one entry restore even parity and can fire the checks that a clean
entry changes only by a write and that tags are unique.

Known limits
------------

- The write record carries the P0 hit and index, which this module does not use. The tag compare
  of the write finds the entry even when the entry that hit in P0 has since been replaced, and it
  keeps a loop of one block, whose later lookups all miss before the first write, from storing its
  tag more than once.
- A lookup whose launch is suppressed (``sequential``) neither touches the tree nor clears a
  corrupt entry.
- No unit test of the uBTB is committed. A scratch testbench with an independent model of the
  entries and of the tree (random lookups, writes and clears over a small set of PCs, with flipped
  bits) was run with the checker bound, but it is not part of ``make test``.
