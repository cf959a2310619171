Main BTB
========

``kh_btb`` holds the 4,096 branch entries that P1 uses to form a block. Its sets, entry format and
place in the pipeline are given in the prediction document (section Main BTB), which this page does
not repeat.

Organisation
------------

The 1024 sets lie in four banks on set bits 1:0. Each bank is a ``kh_ram_1rw`` of 256 rows by 256
bits (one macro of 256 x 256), addressed by set bits 9:2, and a row holds the four ways of one set.
A lookup reads the set of the start window (A) and the set of the next window (B), both from
``btb_set`` with the lookup PC as the start. The start half moves only set bit 9 of set A, and set B
is the next window's first-half set, so the bank bits of the two sets are those of consecutive
windows. They always lie in different banks and are read in the same cycle. Set A takes one XOR on
the P0 PC flops, and set B comes from the window-end increment.

Every way is stored as a 64-bit SECDED (64,57) code. ``kh_btb`` encodes each way of a training write
with ``secded_encode`` and checks every way it returns. The hit is taken from the raw entry, and the
check runs beside the tag compare.

Reuse buffer
~~~~~~~~~~~~

The buffer holds the sets and the rows of the last launched lookup (``reuse_set_q``,
``reuse_row_q``), each set with its own valid bit (``reuse_valid_q``). When a lookup names a valid
buffered set, that set's bank is not read and P1 gets the buffered row. A row read from a bank is
copied into the buffer at the end of its read cycle, so from the second P1 cycle on the buffer alone
feeds P1. Every bank write to a buffered set, from training, a maintenance write, an invalidate or a
scrub, replaces the buffered row at the same clock edge as the bank, so the buffer never holds an
older row than its bank. A set whose lookup lost its bank or hit an offline row is not valid, and a
buffered set is dropped while its row is offline.

Sequential code reads one bank a lookup, because set B of one block is set A of the next. A loop of
one block reads no bank.

Bank users
~~~~~~~~~~

Each bank serves one user a cycle, in this order:

1. the write of a scrub (two cycles after the scrub was taken),
2. a forced maintenance request,
3. a scrub or invalidate that is not forced, and the cycle after a scrub's read, which the scrub
   holds,
4. the lookup,
5. the training write,
6. a maintenance read or write that is not forced.

The scrub's write cycle is kept even against a forced request, which then waits one cycle, as the
port priority of ``doc/units/safety.rst`` states. This keeps
every response exactly two cycles after its request, so a read's response and a scrub's response can
never fall in the same cycle. A forced request may take the bank in the cycle between a scrub's read
and its write, so BIST must not write a row whose scrub is in progress, which it never does.

A lookup set whose bank goes to a higher user reads as a miss, reports no error and is not kept in
the buffer. ``request_ready`` is computed from the request's bank, row, operation and ``forced`` bit
and from the other users of the cycle, never from ``request_valid``.

Maintenance
~~~~~~~~~~~

A read or scrub is taken in M0, checked in M1 from the bank's read data and answered from flops in M2.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Behaviour
   * - ``MAINT_WRITE``
     - Writes all 256 bits of the row with ``background``, check bits included
   * - ``MAINT_READ``
     - Compares all 256 bits with ``background``, leaving retired ways out. The response in M2 gives
       ``mismatch``, ``mismatch_groups`` (bit *w* for way *w*) and the lowest differing bit of the row
   * - ``MAINT_SCRUB``
     - Decodes every way in M1. A way with odd parity is corrected and re-encoded, a way with even
       parity and a nonzero syndrome is written as zero, and retired ways are written back as read.
       The write and the response are made in M2
   * - ``MAINT_INVALIDATE``
     - Writes the row as zero, in every bank at once when ``all_banks`` is set

While ``offline.valid`` is high, the 64 rows of ``offline.slice`` in ``offline.bank`` are not read by
lookups, a training write to them is taken and dropped, and a scrub or invalidate to them is taken and
not performed. A dropped scrub still answers in M2 without a write, so the controller never waits on
it. ``offline_ready`` is high from the cycle after ``offline.valid`` rises until it falls.

Errors and retired ways
~~~~~~~~~~~~~~~~~~~~~~~

In P1, each way of a set read from a bank is checked. One cycle later ``error`` reports the set A
index in ``index[9:0]`` and the start half of the lookup in ``index[10]``, from which
``btb_next_set`` gives set B, and for set A in units 0 to 3 and set B in units 4 to 7, ``corrected``
for a way with odd parity and ``detected`` for a way with even parity and a nonzero syndrome. Sets
served from the buffer and held P1 cycles are not reported again.

A way whose bit is set in ``safety_btb_retired_ways`` never shows ``hit`` or ``error``, is never
reported, and is left out of every compare.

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
     - Launch a lookup. The banks are read at the end of this cycle. The valid arrives late, from
       ``ftq_bpu_ready`` and the forced training write, so the bank ports, both ready outputs and the
       reuse buffer's next state are formed for a cycle with and without a lookup, and the valid
       selects one of the two last
   * - ``btb_bpu_ways_p1``
     - out
     - Valid in the cycle after the launch and in every following cycle until the next launch.
       ``hit`` is a valid entry with the tag of its window. ``error`` is a nonzero syndrome or a
       parity error, whatever ``hit`` is. ``entry`` is the raw stored entry
   * - ``btb_bpu_read_p1``
     - out
     - Per set (A, B), with ``btb_bpu_ways_p1``: the row is the set's own, read from its bank or found
       in the buffer (``reuse_valid_q``). When it is low, ``entry`` can hold the buffer's row of
       another set, and ``hit`` and ``error`` are low. It also falls when the row of a held set goes
       offline
   * - ``btb_bpu_offline_p1``
     - out
     - Per set (A, B): the row was offline at the lookup or went offline while P1 held. BIST leaves
       the row at zero when its slice ends, and writes to it are dropped until then
   * - ``bpu_btb_hold_p1``
     - in
     - Not used by the logic, because a held P1 reads the buffer (see Known limits)
   * - ``bpu_btb_update_valid``, ``bpu_btb_update``
     - in
     - A training write of one whole set. ``force_write`` needs no action here, because
       ``kh_bpu`` launches no lookup in its cycle
   * - ``btb_bpu_update_ready``
     - out
     - High when neither the lookup nor a maintenance user takes the bank of
       ``bpu_btb_update.set``, or when that row is offline. It never depends on
       ``bpu_btb_update_valid``. A forced write waits only for maintenance on its bank
   * - ``safety_btb_maint``, ``btb_safety_report``
     - in, out
     - The maintenance port of ``doc/units/safety.rst``
   * - ``safety_btb_retired_ways``
     - in
     - Retired ways, one bit per way

While P1 holds, the ways change only when a training write replaces one of P1's two sets. The new
row is then seen from the next cycle on, which is the row that a lookup launched in that cycle would
read.

A block that read a way with ``error`` set is cancelled in P2 and replayed (see the prediction
document, section Main BTB).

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

The set of a branch depends on the block that reads it. A block starting at ``start`` finds the
branch at ``pc`` in set ``btb_set(start, pc)``, so a testbench that does not know which blocks will
read a window plants the way in the window's set for both start halves (``start`` = the window base
and the window base + 16). To plant an entry, read the row with ``peek``, replace the way with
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

``kh_btb_checker`` is bound by ``kh_btb_bind``. It asserts that the hit bits, both ready outputs and
the report flags are known, that a waiting write keeps its set and ways, that a forced write and
every write without a lookup are taken unless maintenance holds the bank, that exactly the named bank
is written when a training write is taken and the row is online, that each bank has one user a cycle,
that no lookup or training write reaches an offline row or a busy bank, that a read or scrub answers
exactly two cycles after it is taken and nothing else answers, that ``offline_ready`` follows
``offline.valid`` by one cycle, that retired ways never hit, show an error or are reported, that a set
is reused exactly when the buffer holds it, that set A is the start window's set with the start
half added to its top bit, that set B is ``btb_next_set`` of set A and the start half, that the
buffer holds the last lookup's two sets in that relation, and that the ways of a held P1 stay stable unless a write, an offline slice or the retired
ways change them. It also stops elaboration if ``btb_entry_t`` does not fill the 57 data bits of the
code.

The checker keeps its own model of which lookup sets hold their own row, built from the bank ports
(enable, write enable, address and data of each bank), the maintenance port and the lookup PC. A
launched set has its own row when its bank was enabled for a read at the set's row and no taken
maintenance read or scrub owned that bank, or when it names a held set that has its own row. A set
in an offline row has none, and a held set loses its row in the cycle its row goes offline. The
model keeps each such set's row as P1 shows it: the bank's read data in the cycle after the read,
and after that the last row that a bank write to the set put in, or the row it was read with. A
launched set in an offline row, and a held set whose row goes offline, count as offline sets until
the next launch.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Rule
   * - ``a_read_sets_match_model``
     - ``btb_bpu_read_p1`` equals the model's sets with their own row in every cycle, held P1
       cycles included
   * - ``a_offline_sets_match_model``
     - ``btb_bpu_offline_p1`` equals the model's sets whose row was offline at the lookup or went
       offline while P1 held
   * - ``g_read_set[i].a_read_row_matches_model``
     - While set *i* has its own row, the entries of its four P1 ways equal the model's row
   * - ``g_read_set[i].a_unread_set_no_hit``
     - A set without its own row shows no ``hit`` and no ``error`` on any of its ways

The cover properties ``g_lost_set[i].c_lost_forced``, ``c_lost_scrub`` and ``c_lost_offline``
record a launched set *i* (0 for set A, 1 for set B) that got no row of its own because a forced
request took its bank, because a scrub took it (the scrub's request, the cycle it holds or its
write), or because its row was offline. In ``kh_ifu`` a forced request and a queued BTB scrub both
hold P0, so the top level reaches only the offline case, which is also a test-plan cover point
(``doc/testplan.rst``, section Cover points). The unit testbench reaches the scrub and offline
cases. It launches no lookup beside a forced request either, as the controller's contract
requires, so no testbench reaches ``c_lost_forced`` (known issue ``btb_lost_forced_unreached``).

Unit testbench
--------------

``make test-btb`` runs ``dv/unit/btb`` (top ``tb``). Its model keeps the table, the two kept copies
and the M1 and M2 stages, and computes the code with its own Hamming tables, which it compares once
with ``kh_ecc_pkg``. The pool windows have rows in the sets of both start halves, and lookups start
at any halfword of a pool window. Over 40,000 random cycles it offers every operation, forced and not, training
writes that are forced after a wait, lookups and held P1 cycles, offline slices, retired ways and one
or two flipped bits in pool rows, and checks every cycle the ways of P1, both ready outputs, the
responses, the error report and ``offline_ready``. A directed part then scrubs each way with one
flipped bit, with two, and as a retired way with two, and the whole table is compared at the end. The
test fails when a rule in its coverage list was never exercised.

Known limits
------------

- ``bpu_btb_hold_p1`` is unused, because the buffer takes every row at the end of its read cycle and
  a held P1 never needs a bank. The port stays in the list that ``kh_bpu`` connects.
- A branch that blocks reach from both halves of its window is held twice, once in each set, so
  code whose windows are entered at both halves fills the table up to twice as fast. No test
  measures the table's reach on code larger than the kernels.
- A three-bit error in one way has odd parity, so it is reported as corrected and a scrub
  rewrites it with a wrong correction. This is the limit of the (64,57) code.
- ``btb_bpu_update_ready`` is unknown when ``bpu_btb_update.set`` is unknown, even while
  ``bpu_btb_update_valid`` is low.
- The unit testbench drives the controller's side as the specification allows it, and is not run
  against ``kh_safety``.
