Main BTB
========

``kh_btb`` holds the 4,096 branch entries that P1 uses to form a block. Its sets, entry format and
place in the pipeline are given in the prediction document (section Main BTB), which this page does
not repeat. Here you find how the module is built, when its ports act and where a testbench finds
each entry.

Organisation
------------

The 1024 sets lie in four banks on set bits 1:0. Each bank is a ``kh_ram_1rw`` of 256 rows by 256
bits (one macro of 256 x 256), addressed by set bits 9:2, and a row holds the four ways of one set.
A lookup reads the set of the start window (A) and the set of the next window (B). The two sets are
consecutive, so they always lie in different banks and are read in the same cycle.

Every way is stored as a 64-bit SECDED (64,57) code. ``kh_btb`` encodes each way of a training write
with ``secded_encode`` and checks every way it returns. The hit is taken from the raw entry, and the
check runs beside the tag compare.

Reuse buffer
~~~~~~~~~~~~

The buffer holds the sets and the rows of the last launched lookup (``reuse_set_q``,
``reuse_row_q``, valid from the first lookup after reset). When a lookup names a set that the buffer
holds, that set's bank is not read and P1 gets the buffered row. A row read from a bank is copied into
the buffer at the end of its read cycle, so from the second P1 cycle on the buffer alone feeds P1. A
training write to a buffered set replaces the buffered row at the same clock edge as the bank, so the
buffer never holds an older row than its bank.

Sequential code reads one bank a lookup, because set B of one block is set A of the next. A loop of
one block reads no bank.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Timing
   * - ``bpu_btb_lookup_valid_p0``, ``bpu_btb_lookup_pc_p0``
     - in
     - Launch a lookup. The banks are read at the end of this cycle
   * - ``btb_bpu_ways_p1``
     - out
     - Valid in the cycle after the launch and in every following cycle until the next launch.
       ``hit`` is a valid entry with the tag of its window. ``error`` is a nonzero syndrome or a
       parity error, whatever ``hit`` is. ``entry`` is the raw stored entry
   * - ``bpu_btb_hold_p1``
     - in
     - Not used by the logic, because a held P1 reads the buffer (see Known limits)
   * - ``bpu_btb_update_valid``, ``bpu_btb_update``
     - in
     - A training write of one whole set. ``force_write`` needs no action here, because
       ``kh_bpu`` launches no lookup in its cycle
   * - ``btb_bpu_update_ready``
     - out
     - High when the lookup of this cycle reads no row from the bank of ``bpu_btb_update.set``. It
       depends on the lookup and on the set, never on ``bpu_btb_update_valid``. The write is taken
       in a cycle in which valid and ready are both high

While P1 holds, the ways change only when a training write replaces one of P1's two sets. The new
row is then seen from the next cycle on, which is the row that a lookup launched in that cycle would
read.

An entry with ``error`` set and ``hit`` set makes P2 drop the BTB prediction, so the block reads as a
BTB miss. Correction, scrub and replay are not built yet.

Testbench backdoor
------------------

The BTB instance is ``u_bpu.u_btb`` in ``kh_ifu``. The names below are relative to it. Call the
``kh_ram_1rw`` hooks on the bank instances (see ``dv/ram/README.rst``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item of set *s*, way *w*
     - Location
   * - Row of the set
     - ``g_bank[s % 4].u_ram``, row *s* div 4, bits 255:0
   * - Way *w*
     - Bits 64 *w* + 63 to 64 *w* of that row
   * - Entry fields
     - Bits 56:0 of the way, laid out as ``btb_entry_t``
   * - Hamming check bits
     - Bits 62:57 of the way
   * - Overall parity
     - Bit 63 of the way
   * - Buffered sets and rows
     - ``reuse_valid_q``, ``reuse_set_q[i]``, ``reuse_row_q[i]`` (*i* = 0 for set A, 1 for set B of the
       last lookup), rows laid out as a bank row

To plant an entry, read the row with ``peek``, replace the way with
``kh_ecc_pkg::secded_encode(entry)`` and write the row back with ``poke``. An all-zero way is a clean
empty way. To inject an error, use ``flip_bit(s / 4, 64 * w + bit)``. One flipped bit sets
``error`` on that way, and so do two.

A poke or a flip is seen by the next lookup that reads the set from its bank. A set that the buffer
holds is not read again until a lookup has been launched without it, so a change to such a set
stays hidden. To make it visible at once, deposit the same row into ``reuse_row_q[i]`` as well,
in a cycle in which ``read_bank_p1[i]`` is zero (otherwise the buffer takes the bank's read data at
the end of that cycle). The banks start with random contents, so a testbench that needs a known
table pokes every row first.

Checker
-------

``kh_btb_checker`` is bound by ``kh_btb_bind``. It asserts that the hit bits are known after reset,
that ``ready`` is known while a write is offered, that a waiting write keeps its set and ways, that a
forced write and every write without a lookup are taken, that exactly the named bank is written when
a write is taken, that no bank is read and written in one cycle, that reads come only from lookups
and number two less the reused sets, that no lookup is launched while P1 holds, that a set is reused
exactly when the buffer holds it, that the buffer holds the last lookup's two consecutive sets, that
a row is on a bank output for one cycle only, and that the ways of a held P1 stay stable unless a
write replaces one of its sets. It also stops elaboration if ``btb_entry_t`` does not fill the 57
data bits of the code.

Known limits
------------

- ``bpu_btb_hold_p1`` is unused, because the buffer takes every row at the end of its read cycle and
  a held P1 never needs a bank. The port stays in the list that ``kh_bpu`` connects.
- A way that hits with ``error`` set is returned with its raw, possibly corrupt, entry, and
  ``kh_bpu`` stores it in the block's metadata. A training write that merges from that stored row
  writes the corrupt entry back with new check bits, so it becomes a clean entry. Correction or a
  cleared way on error is needed before training relies on stored rows.
- ``btb_bpu_update_ready`` is unknown when ``bpu_btb_update.set`` is unknown, even while
  ``bpu_btb_update_valid`` is low.
- No unit test of the BTB is committed. A scratch testbench with an independent model of the table
  and of the code (random lookups, holds, training and forced writes, planted rows and flipped bits)
  was run, but it is not part of ``make test``.
