Registers
=========

The register block (``kh_regs``) is an APB4 slave with a 12-bit address and 32-bit data, clocked by
``clk`` and reset by ``rst_n`` like the rest of the unit. It holds the control, status, error and BIST
registers of the safety controller (``doc/units/safety.rst``) and the two uop counters of delivery.
``kh_safety`` instantiates the block, and its port is the APB port of ``kh_ifu``.

Every register is 32 bits wide at a word-aligned offset. Bits that the map does not name read as
zero and ignore writes.

Access
------

Every access takes one access phase, because ``PREADY`` is high in every cycle after the first
cycle after reset, and the block adds no wait state. ``PRDATA`` and ``PSLVERR`` are decoded from
``PADDR``, ``PWRITE`` and ``PSTRB`` in the access phase and are valid in that cycle. ``PRDATA`` is zero
outside a read access phase and for a read that answers an error. A write takes effect at the clock
edge that ends its access phase, and a read returns the values held at the start of that cycle.
``PPROT`` is ignored.

``PREADY`` is low while ``rst_n`` is low and in the first cycle after reset (the first cycle in which
``rst_n`` is high), and rises at the end of that cycle. An access whose setup phase falls in that
cycle is therefore answered normally. A reset in the middle of an access ends it without effect.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only. Writes to the field are ignored
   * - RW
     - Read and write
   * - W1C
     - Reads the bit. Writing 1 clears it, writing 0 leaves it
   * - W1S
     - Writing 1 sets or triggers it, writing 0 leaves it. The read value is given with the field

Error responses
---------------

The block answers with ``PSLVERR`` high, and changes nothing, for:

- an address that the map does not list, including any address with bits 1:0 not zero,
- a write with ``PSTRB`` other than ``4'b1111``,
- a write to a register whose fields are all RO (``ID``, ``STATUS``, ``SAFE_STATUS``,
  ``BIST_STATUS``, ``BIST_SLICE``, ``DECODE_UOPS`` and ``CACHE_UOPS``).

An erroneous read returns zero. ``PSTRB`` is not looked at on a read, because APB4 requires it to be
zero then. A write to a register that has at least one writable field is accepted whatever the RO
fields in its data hold.

Register map
------------

The map below is also kept as a table in ``rtl/regs/kh_regs.csv``, one row per field with the
columns register, offset, field, msb, lsb, access, reset and description. That file is the source
for software: ``scripts/gen_regs_header.py`` generates the C header ``include/kh_ifu_regs.h`` from it,
with an offset, a mask, a shift and a reset value for every field, and marks the header as generated
by that script. The offsets in ``rtl/pkg/kh_safety_pkg.sv`` must equal those of the table. After you
change the table, run ``make regs-header`` and commit the table and the header together. ``make lint``
fails when the committed header differs from a fresh generation or when a ``REG_*`` offset of the
package differs from the table.

Sticky status bits are numbered by fault source and severity: bit ``4 s + v`` of the 64 bits formed
by ``ERROR_STATUS_1`` above ``ERROR_STATUS_0`` belongs to source ``s`` (``fault_source_e``) and
severity ``v`` (``fault_severity_e``). Within each 4-bit field, bit 0 is corrected, 1 detected, 2
retired and 3 fatal.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 16 18 8 7 12 31

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - ``MINOR``
     - 7:0
     - RO
     - 0x00
     - Minor revision
   * - 0x000
     - ``ID``
     - ``MAJOR``
     - 15:8
     - RO
     - 0x01
     - Major revision
   * - 0x000
     - ``ID``
     - ``PART``
     - 31:16
     - RO
     - 0x4B48
     - Part code
   * - 0x004
     - ``CONTROL``
     - ``PREDICT_ENABLE``
     - 0
     - RW
     - 0x1
     - Predictors in use outside safe state
   * - 0x004
     - ``CONTROL``
     - ``UCACHE_ENABLE``
     - 1
     - RW
     - 0x1
     - Micro-op cache in use outside safe state
   * - 0x004
     - ``CONTROL``
     - ``EVENT_ENABLE``
     - 11:8
     - RW
     - 0xF
     - Severities sent to the safety manager as events
   * - 0x004
     - ``CONTROL``
     - ``PENDING_ENABLE``
     - 15:12
     - RW
     - 0xE
     - Severities whose sticky bits drive the pending level
   * - 0x008
     - ``STATUS``
     - ``INIT_DONE``
     - 0
     - RO
     - 0x0
     - The init sweep has ended
   * - 0x008
     - ``STATUS``
     - ``SAFE_STATE``
     - 1
     - RO
     - 0x0
     - The unit is in safe state
   * - 0x008
     - ``STATUS``
     - ``BIST_RUNNING``
     - 2
     - RO
     - 0x0
     - A slice is offline
   * - 0x008
     - ``STATUS``
     - ``FAULT_PENDING``
     - 3
     - RO
     - 0x0
     - Level of the pending output to the safety manager
   * - 0x008
     - ``STATUS``
     - ``PIN``
     - 4
     - RO
     - 0x0
     - Safe-state request pin after its synchronizer
   * - 0x008
     - ``STATUS``
     - ``EVENT_QUEUED``
     - 5
     - RO
     - 0x0
     - Events wait for the safety manager
   * - 0x00C
     - ``SAFE_CONTROL``
     - ``REQUEST``
     - 0
     - W1S
     - 0x0
     - Write 1 to enter safe state. Reads 0
   * - 0x00C
     - ``SAFE_CONTROL``
     - ``REENABLE``
     - 1
     - W1S
     - 0x0
     - Write 1 to allow the exit from safe state. Reads the latched permission
   * - 0x010
     - ``SAFE_STATUS``
     - ``SAFE_STATE``
     - 0
     - RO
     - 0x0
     - The unit is in safe state
   * - 0x010
     - ``SAFE_STATUS``
     - ``CLEAN_PASS``
     - 1
     - RO
     - 0x0
     - A clean BIST pass that started after the last entry has ended
   * - 0x010
     - ``SAFE_STATUS``
     - ``REENABLE``
     - 2
     - RO
     - 0x0
     - Latched exit permission
   * - 0x010
     - ``SAFE_STATUS``
     - ``SOURCE``
     - 7:4
     - RO
     - 0x0
     - Fault source of the last entry
   * - 0x010
     - ``SAFE_STATUS``
     - ``ENTRIES``
     - 31:16
     - RO
     - 0x0000
     - Entries since reset (saturating)
   * - 0x014
     - ``SLICE_INTERVAL``
     - ``INTERVAL``
     - 23:0
     - RW
     - 0x00A000
     - Cycles between slice slots. Values below 1024 act as 1024
   * - 0x018
     - ``BIST_CONTROL``
     - ``ENABLE``
     - 0
     - RW
     - 0x1
     - Periodic BIST outside safe state
   * - 0x01C
     - ``BIST_STATUS``
     - ``PASSES``
     - 15:0
     - RO
     - 0x0000
     - Completed passes (wrapping)
   * - 0x01C
     - ``BIST_STATUS``
     - ``TRANSIENTS``
     - 31:16
     - RO
     - 0x0000
     - Miscompares that did not repeat (saturating)
   * - 0x020
     - ``BIST_FAULT``
     - ``BIT``
     - 9:0
     - RO
     - 0x000
     - Bit of the last hard fault
   * - 0x020
     - ``BIST_FAULT``
     - ``ROW``
     - 19:10
     - RO
     - 0x000
     - Row of the last hard fault
   * - 0x020
     - ``BIST_FAULT``
     - ``BANK``
     - 21:20
     - RO
     - 0x0
     - Bank of the last hard fault
   * - 0x020
     - ``BIST_FAULT``
     - ``ARRAY``
     - 25:22
     - RO
     - 0x0
     - Array of the last hard fault
   * - 0x020
     - ``BIST_FAULT``
     - ``VALID``
     - 31
     - W1C
     - 0x0
     - A hard fault is recorded
   * - 0x024
     - ``BIST_SLICE``
     - ``SLICE``
     - 6:0
     - RO
     - 0x00
     - Slice of the current or last run
   * - 0x024
     - ``BIST_SLICE``
     - ``RERUN``
     - 8
     - RO
     - 0x0
     - The current or last run is a rerun
   * - 0x024
     - ``BIST_SLICE``
     - ``LATE``
     - 23:16
     - RO
     - 0x00
     - Runs that ended after their slot (saturating)
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``UBTB``
     - 3:0
     - W1C
     - 0x0
     - Sticky status of the micro BTB by severity
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``BTB``
     - 7:4
     - W1C
     - 0x0
     - Sticky status of the main BTB by severity
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``BIMODAL``
     - 11:8
     - W1C
     - 0x0
     - Sticky status of the bimodal table by severity
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``TAGGED_1``
     - 15:12
     - W1C
     - 0x0
     - Sticky status of tagged table 1 by severity
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``TAGGED_2``
     - 19:16
     - W1C
     - 0x0
     - Sticky status of tagged table 2 by severity
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``TAGGED_3``
     - 23:20
     - W1C
     - 0x0
     - Sticky status of tagged table 3 by severity
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``TAGGED_4``
     - 27:24
     - W1C
     - 0x0
     - Sticky status of tagged table 4 by severity
   * - 0x028
     - ``ERROR_STATUS_0``
     - ``ITC``
     - 31:28
     - W1C
     - 0x0
     - Sticky status of the indirect target cache by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``RAS``
     - 3:0
     - W1C
     - 0x0
     - Sticky status of the return stack by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``UOP_TAG``
     - 7:4
     - W1C
     - 0x0
     - Sticky status of the micro-op cache tags by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``UOP_LINE``
     - 11:8
     - W1C
     - 0x0
     - Sticky status of the micro-op cache lines by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``ERROR_LIMIT``
     - 15:12
     - W1C
     - 0x0
     - Sticky status of the error count limits by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``RETIRE_LIMIT``
     - 19:16
     - W1C
     - 0x0
     - Sticky status of the retirement limit by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``REQUEST``
     - 23:20
     - W1C
     - 0x0
     - Sticky status of the safe-state register request by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``PIN``
     - 27:24
     - W1C
     - 0x0
     - Sticky status of the safe-state pin by severity
   * - 0x02C
     - ``ERROR_STATUS_1``
     - ``BIST_LATE``
     - 31:28
     - W1C
     - 0x0
     - Sticky status of late BIST runs by severity
   * - 0x030
     - ``ERROR_COUNT``
     - ``CORRECTED``
     - 15:0
     - RW
     - 0x0000
     - Units corrected in place (saturating)
   * - 0x030
     - ``ERROR_COUNT``
     - ``DETECTED``
     - 31:16
     - RW
     - 0x0000
     - Units found in error and discarded (saturating)
   * - 0x034
     - ``ERROR_LIMIT``
     - ``CORRECTED_LIMIT``
     - 15:0
     - RW
     - 0x0000
     - Safe state when CORRECTED reaches this value. 0 disables
   * - 0x034
     - ``ERROR_LIMIT``
     - ``DETECTED_LIMIT``
     - 31:16
     - RW
     - 0x0000
     - Safe state when DETECTED reaches this value. 0 disables
   * - 0x038
     - ``WAY_COUNT``
     - ``WAY0``
     - 7:0
     - RW
     - 0x00
     - Recent corrected errors of BTB way 0 (saturating and one less every 32768 cycles)
   * - 0x038
     - ``WAY_COUNT``
     - ``WAY1``
     - 15:8
     - RW
     - 0x00
     - Recent corrected errors of BTB way 1 (saturating and one less every 32768 cycles)
   * - 0x038
     - ``WAY_COUNT``
     - ``WAY2``
     - 23:16
     - RW
     - 0x00
     - Recent corrected errors of BTB way 2 (saturating and one less every 32768 cycles)
   * - 0x038
     - ``WAY_COUNT``
     - ``WAY3``
     - 31:24
     - RW
     - 0x00
     - Recent corrected errors of BTB way 3 (saturating and one less every 32768 cycles)
   * - 0x03C
     - ``WAY_LIMIT``
     - ``LIMIT``
     - 7:0
     - RW
     - 0x40
     - A way retires when its count reaches this value. 0 disables
   * - 0x040
     - ``RETIRE``
     - ``MASK``
     - 3:0
     - RW
     - 0x0
     - Retired BTB ways
   * - 0x044
     - ``RETIRE_LIMIT``
     - ``LIMIT``
     - 2:0
     - RW
     - 0x2
     - Hardware retires a way only while RETIRE holds fewer ways
   * - 0x048
     - ``UNCORRECTABLE_0``
     - ``WAY0_SET``
     - 9:0
     - RO
     - 0x000
     - Set of the last uncorrectable error in way 0
   * - 0x048
     - ``UNCORRECTABLE_0``
     - ``WAY0_VALID``
     - 15
     - W1C
     - 0x0
     - WAY0_SET is valid
   * - 0x048
     - ``UNCORRECTABLE_0``
     - ``WAY1_SET``
     - 25:16
     - RO
     - 0x000
     - Set of the last uncorrectable error in way 1
   * - 0x048
     - ``UNCORRECTABLE_0``
     - ``WAY1_VALID``
     - 31
     - W1C
     - 0x0
     - WAY1_SET is valid
   * - 0x04C
     - ``UNCORRECTABLE_1``
     - ``WAY2_SET``
     - 9:0
     - RO
     - 0x000
     - Set of the last uncorrectable error in way 2
   * - 0x04C
     - ``UNCORRECTABLE_1``
     - ``WAY2_VALID``
     - 15
     - W1C
     - 0x0
     - WAY2_SET is valid
   * - 0x04C
     - ``UNCORRECTABLE_1``
     - ``WAY3_SET``
     - 25:16
     - RO
     - 0x000
     - Set of the last uncorrectable error in way 3
   * - 0x04C
     - ``UNCORRECTABLE_1``
     - ``WAY3_VALID``
     - 31
     - W1C
     - 0x0
     - WAY3_SET is valid
   * - 0x050
     - ``DECODE_UOPS``
     - ``COUNT``
     - 31:0
     - RO
     - 0x00000000
     - Uops that entered the delivery queue from decode (wrapping)
   * - 0x054
     - ``CACHE_UOPS``
     - ``COUNT``
     - 31:0
     - RO
     - 0x00000000
     - Uops that entered the delivery queue from the micro-op cache (wrapping)

Software writes meeting hardware updates
----------------------------------------

A software write and a hardware update of the same register can fall into one cycle, the cycle of the
write's access phase. The outcome is fixed per register. The rule favours the hardware wherever the
update records a fault, so that no fault is lost to a write.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Outcome when software writes in the cycle of a hardware update
   * - ``CONTROL``, ``SLICE_INTERVAL``, ``BIST_CONTROL``, ``ERROR_LIMIT``, ``WAY_LIMIT``,
       ``RETIRE_LIMIT``
     - Hardware never updates them. A new value acts from the cycle after the write
   * - ``SAFE_CONTROL``
     - ``REQUEST`` meets a hardware entry cause: the unit enters safe state once, and the entry
       records the source of highest priority (BIST hard fault, retirement limit, error limit, pin,
       register request, in this order). ``REENABLE`` meets any safe-state cause in safe state, a
       request in the same write included: the cause wins and the permission stays clear.
       ``REENABLE`` meets the exit: the exit clears the permission, and the write is lost. Outside
       safe state ``REENABLE`` is ignored
   * - ``ERROR_STATUS_0``, ``ERROR_STATUS_1``
     - A bit that hardware sets in the cycle that software clears it stays set, and its event is
       queued again. Other bits clear as written
   * - ``ERROR_COUNT``, ``WAY_COUNT``
     - The written value plus the hardware increment of that cycle is stored, saturating, so an
       error counted in the cycle of a write that clears the counter leaves it at the increment.
       The decay of ``WAY_COUNT`` every 32,768 cycles skips a way that is written or counts in that
       cycle. The error limit and the way limit of that cycle are checked against the count held
       before the write plus the increment, so such an error can still reach a limit
   * - ``RETIRE``
     - The written mask OR the ways that hardware retires in that cycle is stored, so a retirement
       is never undone by a write in the same cycle
   * - ``BIST_FAULT``, ``UNCORRECTABLE_0``, ``UNCORRECTABLE_1``
     - A hardware record in the cycle that software clears ``VALID`` wins: the new record is stored
       with ``VALID`` set. The two ways of an ``UNCORRECTABLE`` register are handled apart, so a
       record of one way does not stop the clear of the other
   * - ``STATUS``, ``SAFE_STATUS``, ``BIST_STATUS``, ``BIST_SLICE``, ``DECODE_UOPS``,
       ``CACHE_UOPS``, ``ID``
     - Read only. The write answers ``PSLVERR`` and the hardware update takes place

Notes on fields
---------------

Clearing ``VALID`` in ``BIST_FAULT`` or ``UNCORRECTABLE_0`` and ``UNCORRECTABLE_1`` leaves the other
fields of the record as they were, so the last fault stays readable. The writes to
``SAFE_CONTROL`` and the clears of ``ERROR_STATUS_0`` and ``ERROR_STATUS_1`` reach the controller in
the cycle of their access phase (``regs_control_t`` fields ``safe_request``, ``reenable`` and
``error_clear``), which is the cycle that the rules above compare with the hardware update.

``SLICE_INTERVAL`` is stored as written. The BIST scheduler uses 1,024 in place of any smaller value,
because a run needs 640 operations and its margin. The reset value, 40,960, keeps a full pass of the
92 slices within 4,194,304 cycles (``doc/units/safety.rst``, section BIST).

The fields of ``WAY_COUNT`` and ``ERROR_COUNT`` saturate at their maximum and never wrap. Each
nonzero field of ``WAY_COUNT`` also loses one every 32,768 cycles after reset, so it counts recent
corrected errors (``doc/units/safety.rst``, section Retirement). A ``WAY_COUNT`` written at or above
``WAY_LIMIT`` retires nothing until the way's next corrected error.
``BIST_STATUS.PASSES`` and the uop counters wrap. ``SAFE_STATUS.ENTRIES``, ``BIST_STATUS.TRANSIENTS`` and
``BIST_SLICE.LATE`` saturate.

Software can write ``RETIRE.MASK`` freely, retiring a way with a 1 and bringing it back with a 0, and
such a write is never refused. Hardware retires a way only while fewer than ``RETIRE_LIMIT.LIMIT``
ways are set in ``RETIRE.MASK``, counting the ways that software retired. When several ways reach
retirement in one cycle, they are taken in way order until the limit, and each refused way is a
safe-state cause (``doc/interface.rst``, section Safety manager and safe state).

``DECODE_UOPS`` and ``CACHE_UOPS`` show ``deliver_regs_decode_count`` and ``deliver_regs_cache_count``
as described in ``doc/interface.rst`` (section Performance counters). The register block reads the
counters directly. A uop is counted at the clock edge one cycle after the edge at which it enters the
delivery queue, because delivery registers the count of each cycle before it adds it.
