Indirect target cache
=====================

``kh_itc`` predicts the target of an indirect jump or an indirect call from the block's start PC and
the global history. Its index and tag functions, entry format and training rule are given in the
prediction document (sections Indirect target cache and Training at commit), which this page does
not repeat. Here you find how the module is built, when its ports act and where a testbench finds
each entry.

Organisation
------------

The 256 entries (12,544 bits) lie in two banks on index bit 0. Each bank is a ``kh_ram_1rw`` of 128
rows by 49 bits, addressed by index bits 7:1, which maps to one macro of 128 x 64. A lookup reads
one row of one bank.

P0 computes the index and the tag and launches the read. In P1 the row arrives from the bank, and
the tag compare and the parity check run on it. The hit and the target are registered into P2 when
P1 advances. A P1 cycle without a launched lookup gives a miss.

A training write takes its bank when no lookup reads that bank in the same cycle, and, while P1
holds, when the bank is not the one whose read data P1 holds. The write carries the whole entry
without parity, and ``kh_itc`` adds the parity bit.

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
     - High when the bank of ``bpu_itc_update.index`` is neither read by this cycle's lookup nor
       held by P1. It depends on the lookup, the hold and the index, never on
       ``bpu_itc_update_valid``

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
error, use ``flip_bit(i / 2, bit)``. A poke or a flip is seen by the next lookup launched after it.
The banks start with random contents, so a testbench that needs a known table pokes every row
first.

Checker
-------

``kh_itc_checker`` is bound by ``kh_itc_bind``. It asserts that no hit is reported after reset, that
the control inputs, ``ready`` and the hit are known, that a lookup, an offered write and a hit's
target are known, that a P1 cycle without a lookup gives a miss, that the result holds while P1 does
not advance, that no lookup is launched and P1 does not advance while it holds, that a waiting write
keeps its entry, that ``ready`` follows the rule above as the checker computes it from the ports,
that no bank is read and written in one cycle, that the held bank is never written, and that a bank
is written only for a taken write, and then only the bank of its index.

Known limits
------------

- The banks are not initialized after reset. Until the BIST initialization is built, an entry with
  random contents can hit and give a random target, which the back end corrects as a misprediction.
- An entry with a parity error is read as a miss but stays in the table until a training write
  replaces it. The rewrite on error is not built yet.
- ``itc_bpu_update_ready`` is unknown when ``bpu_itc_update.index`` is unknown, even while
  ``bpu_itc_update_valid`` is low.
- No unit test of the ITC is committed. A scratch testbench with an independent model of the table
  (random lookups, holds, advances and training writes over a small set of PCs and histories,
  planted rows and flipped bits) was run with the checker bound, but it is not part of
  ``make test``.
