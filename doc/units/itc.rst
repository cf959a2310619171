Indirect target cache
=====================

``kh_itc`` predicts the target of an indirect jump or an indirect call from the block's start PC and
the global history. Its index and tag functions, entry format and training rule are given in the
prediction document (sections Indirect target cache and Training at commit), which this page does
not repeat.

Organisation
------------

The 256 entries (12,544 bits) lie in two banks on index bit 0. Each bank is a ``kh_ram_1rw`` of 128
rows by 49 bits, addressed by index bits 7:1, which maps to one macro of 128 x 64. A lookup reads
one row of one bank.

P0 computes the index and the tag and launches the read. In P1 the row arrives from the bank, and
the tag compare and the parity check run on it. The hit and the target are registered into P2 when
P1 advances. A P1 cycle without a launched lookup gives a miss, and so does an entry with a parity
error, a lookup that lost its bank to maintenance and a lookup of an offline row.

Each bank sits behind the same bank port as the direction tables (``kh_maint_bank``, grouped by
``kh_maint_array``), with the port priority, kept copy, offline rows, scrub, read compare and error
report described in the direction tables document (section Maintenance). An entry is one parity
unit, so a scrub writes an entry with a parity error as zero and keeps any other entry. A held P1
reads the bank's kept copy, so the hold blocks no bank, and a write to the held entry, from
training or maintenance, changes the result that P1 registers.

A training write takes its bank when no lookup of an online row reads that bank in the same cycle
and no forced request, scrub, invalidate or scrub in progress takes it. A write to an offline row is
taken and dropped. The write carries the whole entry without parity, and ``kh_itc`` adds the parity
bit.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Timing
   * - ``bpu_itc_lookup_valid_p0``, ``bpu_itc_lookup_pc_p0``, ``bpu_itc_lookup_ghist_p0``
     - in
     - Launch a lookup. The bank is read at the end of this cycle
   * - ``bpu_itc_hold_p1``
     - in
     - P1 holds its lookup. No lookup may be launched in such a cycle
   * - ``bpu_itc_advance_p1``
     - in
     - Register the P1 result into P2 at the end of the cycle
   * - ``itc_bpu_result_p2``
     - out
     - From flops. Holds until the next advance. ``hit`` is a valid entry with the lookup tag and
       even parity
   * - ``bpu_itc_update_valid``, ``bpu_itc_update``
     - in
     - A training write of one entry, written at the end of the cycle in which it is taken
   * - ``itc_bpu_update_ready``
     - out
     - High when the bank of ``bpu_itc_update.index`` is free of a lookup of an online row and of
       maintenance, or when the update's row is offline. It depends on the lookup, the maintenance
       request, the offline rows and the index, never on ``bpu_itc_update_valid``
   * - ``safety_itc_maint``, ``itc_safety_report``
     - in, out
     - Maintenance port (array 7). ``error.index`` is the 8-bit ITC index with the bank in bit 0,
       and ``error.detected`` bit 0 marks the entry

Testbench backdoor
------------------

The ITC instance is ``u_bpu.u_itc`` in ``kh_ifu``. The names below are relative to it. Call the
``kh_ram_1rw`` hooks on the bank instances (see ``dv/ram/README.rst``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item of index *i*
     - Location
   * - Entry
     - ``g_bank[i % 2].u_ram``, row *i* div 2, bits 48:0 laid out as ``itc_entry_t`` (parity 48,
       valid 47, tag 46:39, ``target[39:1]`` 38:0)
   * - P2 result
     - ``hit_p2``, ``target_p2``

To plant an entry, ``poke`` the row with the parity bit set to the XOR of bits 47:0. To inject an
error, use ``flip_bit(i / 2, bit)``. A poke or a flip is seen by the next lookup launched after it,
not by a held P1, which reads its kept copy. The banks start with random contents until the init
sweep of the safety controller clears them, so a testbench that needs a known table before that
pokes every row first.

Checker
-------

``kh_itc_checker`` is bound by ``kh_itc_bind``. It asserts the following.

- No hit is reported after reset. The control inputs, ``ready`` and the hit are known, and so are a
  launched lookup, an offered write and the target of a hit.
- A P1 cycle without a lookup gives a miss, and the result holds while P1 does not advance.
- No lookup is launched and P1 does not advance while P1 holds.
- A waiting write keeps its entry until ``ready``.
- Without maintenance, ``ready`` is low exactly when the lookup reads the update's bank. A lookup of
  an online row always blocks an online update of its bank, and an update of an offline row is
  always ready.
- A taken update of an online row writes its own bank.

The bank ports carry ``kh_maint_bank_checker`` as in the direction tables.

Timing
------

With its maintenance port live, the unit alone meets 2.5 ns at ASAP7's slow corner under the
unit-level constraints ``syn/kh_unit.sdc``, with a worst slack of 231.6 ps from the lookup history
to ``itc_bpu_update_ready`` and 514.1 ps to a register (ideal clocks, wires by fan-out):

.. code-block:: shell

   make synth TOP=kh_itc SYNTH_SDC=syn/kh_unit.sdc SYNTH_UNITS=u_maint SYNTH_DIR=build/synth_itc

Known limits
------------

- ``itc_bpu_update_ready`` is unknown when ``bpu_itc_update.index`` is unknown, even while
  ``bpu_itc_update_valid`` is low.
- ``make test-tage_maint`` covers the ITC shape of the bank port with random traffic and the ITC's
  own wiring with directed cases (parity error, report index, kept copy through a training write and
  an invalidate, offline row). It has no random test of the ITC's prediction results.
