Direction tables
================

``kh_tage`` holds the bimodal table and the four tagged tables of the prediction pipeline. Each
table is split into two banks on bit 0 of its row, and each bank is a ``kh_ram_1rw``. A lookup
reads one bank of every table, the bank that its row names, and leaves the other bank of each
table free for a training write in the same cycle. The entry formats, the hash functions and the
provider rules are given in the prediction document (sections Bimodal and tagged tables, and Global
history). This page adds what you need to drive the unit, test it and find its bits.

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

The unit keeps a flag of its own that says a lookup's data is on the bank outputs. The P2 registers
load only when that flag is set and P1 moves, so after a bubble the P2 outputs keep the last lookup's
result instead of taking stale bank data. The pipeline must read them only with a valid P2 block.

A few cases are settled here that the prediction document leaves open:

- Without a tagged hit, the provider and the alternate are both 0 and ``alternate_used`` is clear.
- A bimodal slot with a parity error reports its stored counter unchanged, with ``taken`` clear and
  ``error`` set. The counter goes into the metadata as it was read.
- ``tage_bpu_slots_p2`` gives every slot as it was read, whether it hit, missed or failed its parity
  check. The FTQ merges its training into these slots, so a slot that is written again gets fresh
  parity.

Training writes
---------------

Each of the five channels (``bpu_tage_bimodal_update_*`` and one ``bpu_tage_tagged_update_*`` per
tagged table) writes one whole row. The unit adds the parity bit of every slot and writes every
update that it accepts. It neither reads the row nor compares it. The FTQ decides the counters, the
``useful`` bits and the allocation, and it skips a write whose row equals the row stored at
prediction.

``ready`` of a channel is high when the bank that the update's row names (row bit 0, or index bit 0)
has no lookup in this cycle, and, while ``bpu_tage_hold_p1`` is high, is not the bank whose data P1
holds. ``ready`` never depends on ``valid``, so you can hold ``valid`` low and watch ``ready``. An
update must stay on the channel, unchanged, until ``ready`` is high.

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
     - High while P1 holds a valid block and does not move. The banks of the last lookup keep their
       read data
   * - ``bpu_tage_advance_p1``
     - in
     - P1 moves into P2. Registers the hit bits and the slots of a lookup in P1
   * - ``tage_bpu_bimodal_p1``
     - out
     - Combinational from the bank outputs in the cycle after the lookup. Stable while P1 holds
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
     - Combinational from the lookup's banks and the hold, for the cycle it is high in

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
(bimodal) until a training write rewrites the row. An all-zero row is clean and empty in every table.

The hash of the tagged tables folds the history, so the same block reads different rows under
different histories. The checkpoint history of a block is in ``bpu_ftq_meta_p3.ghist``.

Checker
-------

``kh_tage_checker`` is bound by ``kh_tage_bind``. It asserts that the control inputs, the ready
outputs and the directions are known after reset, that a lookup is launched only when P1 moves and a
hold comes only with a lookup in P1, that the bimodal results stay stable through a hold and the P2
outputs while P1 does not move, and that each training update stays on its channel, unchanged and
known, until ``ready``. It recomputes the lookup banks from the package hashes and asserts the
``ready`` rule above for all five channels, so a training write never meets a lookup of its bank or
the bank that P1 holds. It also asserts that each slot's provider is at most 4, that the alternate
lies below a tagged provider, and that a bimodal provider has a bimodal alternate that is not used.

Known limits
------------

- A write waits while lookups keep reading its bank. A loop of one block reads the same bimodal row
  and, once its history settles, the same tagged rows every cycle, so updates to those rows wait
  until the loop ends, and the FTQ drops them when its queue of four fills. Unlike the BTB, these
  tables have no forced write.
- Scrubs, error counters, BIST slices and the lookup that loses its bank to them are not built. A
  slot with a parity error stays in error until a training write rewrites its row.
