Safety controller rules
=======================

The safety controller (``kh_safety``, ``kh_bist`` and ``kh_regs``) is not built yet. This page gives
the rules it must follow where they bind other units, so that the units built now leave room for them.

BIST slices
-----------

BIST runs March C- (ten operations a row) over 64-row slices of every array in a fixed order. The
number of slices is counted from the arrays as they are built, one slice for every 64 rows or part of
64 rows of each RAM bank, and one slice for each flop array of up to 64 entries.

.. list-table:: Slices
   :header-rows: 1

   * - Array
     - Rows
     - Slices
   * - Main BTB, four banks of 256 rows
     - 1,024
     - 16
   * - Bimodal table, two banks of 1,024 rows
     - 2,048
     - 32
   * - Tagged tables, four tables of two banks of 256 rows
     - 2,048
     - 32
   * - Indirect target cache
     - 256
     - 4
   * - uBTB and return stack (flops)
     - 64
     - 2
   * - Micro-op cache tags and lines
     - Set by its banks
     - Counted from ``doc/units/uop_cache.rst``
   * - Total without the micro-op cache
     -
     - 86

A new slice is due every SLICE_INTERVAL cycles. A full pass takes the number of slices times
SLICE_INTERVAL, which must stay within 4,194,304 cycles. The reset value of SLICE_INTERVAL is 40,960,
which covers up to 102 slices, so the micro-op cache may add up to 16. A test at the reset value
measures the pass.

Micro-op cache rows under test
------------------------------

March C- leaves a row at zero, and an all-zero word is a valid codeword of the line code. When a slice
of a micro-op cache array starts, both valid flops of every line that has its tag or its data in the
slice's rows are cleared, a lookup that is already reading those rows reports a miss, and fills to
those lines wait until the slice ends. A line is therefore never hit on rows that BIST has written.
