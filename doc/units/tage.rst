Direction tables
================

``kh_tage`` holds the bimodal table and the four tagged tables of the prediction pipeline. Each
table is split into two banks on bit 0 of its row, and each bank is a ``kh_ram_1rw``. A lookup
reads one bank of every table, the bank that its row names, and leaves the other bank of each
table free for a training write in the same cycle. The entry formats, the hash functions and the
provider rules are given in the prediction document (sections Bimodal and tagged tables, and Global
history).

.. list-table::
   :header-rows: 1
   :widths: 22 20 20 38

   * - Table
     - Rows
     - Bank
     - Macros per bank
   * - Bimodal
     - 2048 of 6 bits
     - 1024 x 6
     - Two ``fakeram_512x8``, stacked in depth
   * - Tagged tables 1 to 4
     - 512 of 32 bits
     - 256 x 32
     - One ``fakeram7_256x32``

Lookup
------

In P0 the unit hashes the start PC and the history of the block into the bimodal row and into the
row and tag of each tagged table, and reads the bank of each row. The tags are kept for P1. In P1
the bimodal counters come straight from the bank outputs onto ``tage_bpu_bimodal_p1``, and the four
tag compares run. When P1 moves into P2 (``bpu_tage_advance_p1``), the hit bits and the slots are
registered. P2 then picks the provider and the alternate of each block slot from the registered hit
bits and the bimodal directions, which are registered with them.

The unit keeps a flag of its own that says P1 holds a lookup. The P2 registers load only when that
flag is set and P1 moves, so after a bubble the P2 outputs keep the last lookup's result. The
pipeline must read them only with a valid P2 block.

In the first P1 cycle the row comes from the bank output. At the end of that cycle each bank keeps
the row of its last lookup in flops, and a held P1 reads that kept copy, so the hold blocks no bank.
Every write to the row, from any user, updates the copy in the same cycle, and the copy reads as
zero once its row goes offline. A held P1 therefore shows a new result when its row is written.

A few cases are settled here that the prediction document leaves open:

- Without a tagged hit, the provider and the alternate are both 0 and ``alternate_used`` is clear.
- A bimodal slot with a parity error shows a zero counter, with ``taken`` clear and ``error`` set.
- ``tage_bpu_slots_p2`` gives every slot as it was read, whether it hit or missed, except that a slot
  with a parity error shows as zero. The FTQ merges its training into these slots and writes the
  row back with fresh parity, so a corrupt slot must never reach it.
- A lookup that loses its bank to maintenance, or whose row is offline, reads an all-zero row. Every
  tagged slot then misses, and the bimodal slots show a zero counter, not taken, without ``error``.

Training writes
---------------

Each of the five channels (``bpu_tage_bimodal_update_*`` and one ``bpu_tage_tagged_update_*`` per
tagged table) writes one whole row. The unit adds the parity bit of every slot and writes every
update that it accepts. It neither reads the row nor compares it. The FTQ decides the counters, the
``useful`` bits and the allocation, and it skips a write whose row equals the row it was formed on.

``ready`` of a channel is high when the bank that the update's row names (row bit 0, or index bit 0)
has no lookup of a row that is online, no forced request, scrub or invalidate and no scrub in
progress in this cycle. An update whose row is offline is taken at once and dropped. ``ready`` never
depends on ``valid``, so you can hold ``valid`` low and watch ``ready``. An update must stay on the
channel, unchanged, until ``ready`` is high.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Timing
   * - ``bpu_tage_lookup_valid_p0``
     - in
     - Launches a lookup of ``bpu_tage_lookup_pc_p0`` and ``bpu_tage_lookup_ghist_p0``. Must be high
       only in a cycle in which P1 moves, and the PC and history must come from flops, because they
       feed the hashes, the bank addresses and ``ready``
   * - ``bpu_tage_hold_p1``
     - in
     - High while P1 holds a valid block and does not move. Checked by the checker only, because a
       held P1 reads the kept copies
   * - ``bpu_tage_advance_p1``
     - in
     - P1 moves into P2. Registers the hit bits and the slots of a lookup in P1
   * - ``tage_bpu_bimodal_p1``
     - out
     - Combinational from the bank outputs in the cycle after the lookup, then from the kept copy.
       Stable while P1 holds, unless the row is written or goes offline
   * - ``tage_bpu_direction_p2``
     - out
     - Combinational from the P2 registers (provider pick over four hit bits). Stable while
       ``bpu_tage_advance_p1`` is low
   * - ``tage_bpu_slots_p2``
     - out
     - P2 registers
   * - ``*_update_valid``, ``*_update``
     - in
     - One training row per channel, held until ``ready``
   * - ``*_update_ready``
     - out
     - Combinational from the lookup's bank, the maintenance request and the offline rows, for the
       cycle it is high in
   * - ``safety_tage_maint``, ``tage_safety_report``
     - in, out
     - Maintenance ports, index 0 for the bimodal table and 1 to 4 for the tagged tables (section
       Maintenance)

Maintenance
-----------

Every bank of the five tables has a bank port (``kh_maint_bank``) in front of its RAM. The port
arbitrates the maintenance request, the lookup and the training write, keeps the copy of the last
lookup's row and checks the parity of every row that it reads. ``kh_maint_array`` groups the two
banks of a table, answers the table's maintenance port and picks the bank of the lookup in P1. The
indirect target cache uses the same two modules.

Port priority
~~~~~~~~~~~~~

A bank serves one user a cycle, in this order:

1. a scrub in progress (its read was taken one or two cycles earlier),
2. a forced request, a scrub or an invalidate,
3. a lookup of an online row,
4. a training write to an online row,
5. a read or write that is not forced (an idle BIST operation).

A forced request waits for the two cycles of a scrub in progress in its bank, because the scrub's
write must come within ``MAINT_SCRUB_LATENCY_MAX`` cycles and may not be separated from its read.
The safety controller raises ``forced`` only while no lookup is launched, so a forced request never
meets a lookup, but a lookup that does meet one loses the bank.

``request_ready`` depends on the request's bank, operation and ``forced`` bit and on the bank's own
users, never on ``request_valid``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - ``request_ready`` is high when
   * - Forced, ``MAINT_SCRUB`` or ``MAINT_INVALIDATE``
     - No scrub is in progress in the bank
   * - ``MAINT_INVALIDATE`` with ``all_banks``
     - No scrub is in progress in either bank. Both banks are written in the same cycle
   * - ``MAINT_READ`` or ``MAINT_WRITE``, not forced
     - No scrub is in progress in the bank, and the bank has no lookup and no training write of an
       online row
   * - Any other request with ``bank`` 2 or 3
     - Never

``row`` bits above the bank depth are ignored (bank depth 1,024 for the bimodal table, 256 for a
tagged table).

Operations
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``op``
     - Timing in the bank
   * - ``MAINT_WRITE``
     - Writes ``background`` into every bit of the row, parity bits included, at the end of the
       cycle in which it is taken
   * - ``MAINT_READ``
     - Reads the row in the cycle taken (T). The compare runs in T + 1 and the response is shown in
       T + 2 from flops, with ``mismatch``, the lowest mismatching bit of the row and group 0
   * - ``MAINT_SCRUB``
     - Reads the row in T, holds the bank in T + 1, and in T + 2 writes the row back with every slot
       that failed its parity check as zero. The response is shown in T + 2, with the mismatch
       fields zero
   * - ``MAINT_INVALIDATE``
     - Writes the row as zero at the end of the cycle in which it is taken

Even parity is kept per slot (each slot's bits, parity included, XOR to zero), so an all-zero row
is a clean empty row. Its tagged slots are invalid, and its bimodal counters are strongly not taken.

Offline rows
~~~~~~~~~~~~

While ``offline.valid`` is high, the rows of slice ``offline.slice`` (row bits above bit 5) in bank
``offline.bank`` belong to BIST. A bank of 64 rows or fewer is offline as a whole.

- A lookup of an offline row reads an all-zero row, uses no bank cycle and reports no error.
- A training write to an offline row is taken at once and dropped.
- A scrub or invalidate to an offline row is taken and dropped. A dropped scrub still answers in
  T + 2, so that the controller can end its in-progress mark for the row.
- A kept copy of an offline row reads as zero from the cycle after ``offline.valid`` rises.
- ``offline_ready`` is ``offline.valid`` delayed by one cycle.

Error reports
~~~~~~~~~~~~~

A bank checks the row of each lookup read in the first P1 cycle and reports it from flops in the next
cycle, once. Kept copies and held P1 cycles are not reported again. A table reports at most one row
a cycle, because a lookup reads one bank of it.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Table
     - ``error.index``
     - ``error.detected``
   * - Bimodal
     - Bimodal row (11 bits, bank in bit 0)
     - Bits 0 and 1 for slots 0 and 1
   * - Tagged tables
     - Table index (9 bits, bank in bit 0)
     - Bits 0 and 1 for slots 0 and 1

``error.corrected`` is always zero.

Testbench backdoor
------------------

Names are relative to ``kh_ifu``, whose prediction pipeline is ``u_bpu``. Call the ``kh_ram_1rw``
hooks on the array instances (``peek``, ``poke``, ``flip_bit``, ``stick_bit`` and
``release_bit``), after time 0. Rows and bits are those of the wrapper. A changed word is seen by
the next lookup that reads its row. A lookup already in P1 keeps the word it read.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Entry
     - Location
   * - Bimodal row *r*
     - ``u_bpu.u_tage.g_bimodal_bank[r % 2].u_ram``, row *r* div 2, where *r* is
       ``bimodal_row(start_pc)`` (11 bits)
   * - Bimodal slot *k*
     - Bits ``3k+1`` to ``3k`` (counter) and ``3k+2`` (parity) of that row
   * - Tagged table *t* (1 to 4), row *i*
     - ``u_bpu.u_tage.g_table[t-1].g_bank[i % 2].u_ram``, row *i* div 2, where *i* is
       ``tage_index(start_pc, ghist, t-1)`` (9 bits)
   * - Tagged slot *k*
     - Bits ``16k+15`` to ``16k`` of that row: ``useful`` at ``16k``, counter at ``16k+3`` to
       ``16k+1``, tag at ``16k+13`` to ``16k+4``, ``valid`` at ``16k+14`` and parity at ``16k+15``

To plant a tagged entry, compute the row and ``tage_tag(start_pc, ghist, t-1)`` with the package
functions, fill a ``tage_slot_t`` with ``parity`` set to ``tage_parity`` of its data, and poke the
row with both slots. A flipped bit of a slot makes it read as a miss (tagged) or as a static not-taken
(bimodal) until a training write or a scrub rewrites the row. An all-zero row is clean and empty in
every table. The banks start with random contents until the init sweep of the safety controller
clears them.

The hash of the tagged tables folds the history, so the same block reads different rows under
different histories. The checkpoint history of a block is in ``bpu_ftq_meta_p3.ghist``.

Checker
-------

``kh_tage_checker`` is bound by ``kh_tage_bind``. It asserts the following.

- The control inputs, the ready outputs and the directions are known after reset.
- A lookup is launched only when P1 moves, and a hold comes only with a lookup in P1.
- The bimodal results stay stable through a hold without a write to the bimodal banks or an offline
  row, and the P2 outputs stay stable while P1 does not move.
- Each training update stays on its channel, unchanged and known, until ``ready``.
- The checker recomputes the lookup and update banks and the offline rows of each of the five
  tables from the ports. Without maintenance, ``ready`` is low exactly when the lookup reads the
  update's bank. A lookup of an online row always blocks an online update of its bank, and an update
  of an offline row is always ready.
- Each slot's provider is at most 4, the alternate lies below a tagged provider, and a bimodal
  provider has a bimodal alternate that is not used.

``kh_maint_bank_checker`` is bound to every bank port by ``kh_maint_bank_bind``. It asserts the
port priority (one user a cycle, the ready rule of each request type, a lookup losing its bank only
to maintenance), the offline rules, the scrub sequence and its response in T + 2, the read response
in T + 2, that no response comes without a read or scrub two cycles earlier, ``offline_ready``, the
drop of an offline kept copy, and that an error report follows a lookup read.

Unit test
---------

``make test-tage_maint`` runs the testbench in ``dv/unit/tage_maint`` with the checkers bound. It
has two parts.

- Three banked arrays (``kh_maint_array``) of the tagged-table shape (2 x 256 x 32, two slots), the
  ITC shape (2 x 128 x 49, one unit) and a small shape (2 x 32 x 6, two slots, offline as whole
  banks) run 30,000 cycles each of random lookups, training writes, maintenance requests of every
  kind, offline slices and upsets of stored bits. A cycle model written from the safety
  specification predicts ``request_ready``, the training ``ready``, the P1 row and its slot errors,
  every response and error report and ``offline_ready`` in each cycle, and the whole RAM at the end.
  The test fails when any of ten cases (lost lookups, offline lookups, scrub repairs, read mismatches,
  error reports, copy updates, forced requests, invalidates of all banks, dropped training writes and
  refused idle requests) is never seen.
- A directed check of ``kh_tage`` and ``kh_itc`` sweeps all six arrays with forced invalidates,
  plants parity errors and checks the zero counters and slots, the error reports with their index,
  a scrub and a read compare through the port, a lookup that loses its bank, a training write and an
  invalidate during a hold, and an offline row.

The test was checked to fail on five deliberate test bugs, each applied to a copy of the file that
the repository does not keep, so these runs cannot be repeated from it. The four in
``kh_maint_bank.sv`` were run without the bound checkers, so that the cycle model alone had to find
them:

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 50 50

   * - Bug
     - First failure
   * - The scrub holds its bank only in its write cycle
     - ``request_ready`` and training ``ready`` in the cycle after the scrub's read
   * - A write to the kept row leaves the copy unchanged
     - P1 row of the ITC shape
   * - The read compare encodes every mismatching bit, not only the lowest
     - ``mismatch_bit`` of a read response
   * - ``offline_ready`` follows ``offline.valid`` in the same cycle
     - ``offline_ready``
   * - ``kh_tage.sv`` registers a tagged slot with a parity error into ``tage_bpu_slots_p2`` as read
     - Slot 1 of table 2 in the directed check

These runs are not part of ``make test``.

Timing
------

With its maintenance ports live, the unit alone meets 2.5 ns at ASAP7's slow corner under the
unit-level constraints ``syn/kh_unit.sdc`` (inputs at 20 % and outputs at 40 % of the period):

.. code-block:: shell

   make synth TOP=kh_tage SYNTH_SDC=syn/kh_unit.sdc SYNTH_UNITS=u_bimodal_maint \
       SYNTH_DIR=build/synth_tage

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Path group
     - Slack (ps)
     - Worst path
   * - Registers
     - 178.9
     - Lookup history to the kept copy of table 4
   * - Outputs
     - 70.9
     - Lookup valid to ``tage_bpu_tagged_update_ready``

The slack is measured with ideal clocks and wires estimated by fan-out.

Known limits
------------

- A write waits while lookups keep reading its bank. A loop of one block reads the same bimodal row
  and, once its history settles, the same tagged rows every cycle, so updates to those rows wait
  until the loop ends. The FTQ merges them into one queued write per row behind the waiting head
  (``doc/units/bpu_ftq.rst``, Forwarding and merging), so they do not fill the queue. These tables
  have no forced write.
