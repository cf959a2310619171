Safety controller
=================

The safety controller protects the predictor arrays and the micro-op cache, tests them while the
unit runs, retires worn BTB ways and takes the unit into safe-state fetch when a fault cannot be
contained. It has five modules. ``kh_safety`` takes the error reports of the arrays, keeps the scrub
queues (a ``kh_safety_scrub`` for each RAM array of the prediction pipeline), the retirement state
and the safe-state sequence, and sends fault events to the safety manager. ``kh_bist`` runs the init
sweep after reset and the BIST slices, whose March C- operations ``kh_bist_march`` steps.
``kh_regs`` is the APB register block (``doc/registers.rst``). ``kh_ifu`` instantiates
``kh_safety``, which instantiates ``kh_bist`` and ``kh_regs``. ``kh_safety`` takes the safe-state pin
``sm_ifu_safe_request_async`` as it comes from the safety manager and passes it through a two-flop
synchronizer (``u_safe_request_sync``, a ``kh_sync`` reset to 0). The modules are in
``rtl/safety/`` and ``rtl/regs/``, and the types in ``rtl/pkg/kh_safety_pkg.sv`` (package
``kh_safety_pkg``, compiled after ``kh_bpu_pkg``).

``kh_regs`` holds every register field, the counters, the sticky bits, the records and the retirement
mask among them. ``kh_safety`` sends it the increments, the bits to set and the records of each cycle
(``regs_status_t``) and keeps the event queue and the safe-state sequence itself. The ports by which
the controller reaches the other units are listed, unit by unit, in section Unit ports.

Arrays
------

Eleven arrays are maintained. Each has an identifier (``array_id_e``), which is also its fault source
code. The controller's array vectors are indexed by it, so entries 0 to 8 belong to the prediction
pipeline and 9 and 10 to the micro-op cache.

.. list-table::
   :header-rows: 1
   :widths: 6 18 20 16 20 10 10

   * - ID
     - Array
     - Banks x rows x bits
     - Code
     - Error units
     - Groups
     - Slices
   * - 0
     - uBTB (flops)
     - 1 x 32 x 69
     - Parity per entry
     - Entries 0 to 31
     - 1
     - 1
   * - 1
     - Main BTB
     - 4 x 256 x 256
     - SECDED per way
     - Ways of set A (0 to 3) and set B (4 to 7)
     - 4 (ways)
     - 16
   * - 2
     - Bimodal table
     - 2 x 1,024 x 6
     - Parity per slot
     - Slots 0 and 1
     - 1
     - 32
   * - 3 to 6
     - Tagged tables 1 to 4
     - 2 x 256 x 32 each
     - Parity per slot
     - Slots 0 and 1
     - 1
     - 8 each
   * - 7
     - Indirect target cache
     - 2 x 128 x 49
     - Parity per entry
     - Unit 0
     - 1
     - 4
   * - 8
     - Return stack (flops)
     - 1 x 32 x 41
     - Parity per entry
     - Entries 0 to 31
     - 1
     - 1
   * - 9
     - Micro-op cache tags
     - 2 x 16 x 664
     - Interleaved code per tag
     - Ways of the entry set (0 to 7) and of the next set (8 to 15)
     - 8 (ways)
     - 2
   * - 10
     - Micro-op cache lines
     - 2 x 128 x 736
     - Interleaved code per line
     - As for the tags
     - 1
     - 4

A row of the micro-op cache tags is one row of the eight way arrays of a tag bank, side by side:
bits ``83 w + 82`` to ``83 w`` hold way ``w``. Tag bank ``b``, row ``r`` holds set ``2 r + b``. Data bank
``b``, row ``r`` holds the line of set ``r[6:2]`` and way ``{r[1:0], b}``. Every other array's row is
laid out as in its own unit document.

Maintenance port
----------------

Every array has one maintenance port to the controller. The port is two packed structs:
``array_maint_t`` from the controller and ``array_report_t`` back. They carry the request, its
response, the offline rows of the slice under test and the array's error report.

.. list-table:: ``array_maint_t``
   :header-rows: 1
   :widths: 24 22 54

   * - Field
     - Type
     - Meaning
   * - ``request_valid``
     - 1
     - A request is offered in this cycle
   * - ``request``
     - ``maint_request_t``
     - Operation, ``forced``, ``all_banks``, ``background``, bank and row
   * - ``offline``
     - ``maint_offline_t``
     - ``valid``, bank and 64-row slice of the rows under test (level)

.. list-table:: ``array_report_t``
   :header-rows: 1
   :widths: 24 22 54

   * - Field
     - Type
     - Meaning
   * - ``request_ready``
     - 1
     - The array takes the offered request in this cycle
   * - ``response_valid``
     - 1
     - A read or scrub ends in this cycle
   * - ``response``
     - ``maint_response_t``
     - Operation, bank, row and, for a read, the compare result
   * - ``offline_ready``
     - 1
     - The offline rows are out of use, so the slice can start (level)
   * - ``error``
     - ``array_error_t``
     - Errors that a lookup found (one-cycle report)

Operations
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - ``op``
     - Effect
   * - ``MAINT_WRITE``
     - Writes every bit of the row with ``background``, check bits included
   * - ``MAINT_READ``
     - Reads the row and compares every bit with ``background``
   * - ``MAINT_SCRUB``
     - Reads the row, repairs it and writes it back: a SECDED way with one flipped bit is
       corrected, and every unit with an uncorrectable or parity error is written as zero. Units
       without an error keep what was read
   * - ``MAINT_INVALIDATE``
     - Writes the row as zero. With ``all_banks`` set, the row of every bank is written in one cycle

A request is offered for one cycle at a time. The controller may change or withdraw it in any cycle,
so the usual valid stability rule does not apply. ``request_ready`` depends on the request's bank,
operation and ``forced`` bit and on the array's own users in that cycle, never on
``request_valid``.

The response of a read comes exactly ``MAINT_READ_LATENCY`` (2) cycles after the cycle in which the
read was taken, so the compare can be registered. The response of a scrub comes in the cycle its
write is made, at most ``MAINT_SCRUB_LATENCY_MAX`` (4) cycles after it was taken. A scrub holds its
bank from its read to its write, so no lookup, training write or idle operation falls between them.
Writes and invalidates have no response.

The compare of a read sets ``mismatch`` when any compared bit differs from ``background``,
``mismatch_bit`` to the lowest such bit of the row and ``mismatch_groups`` to the groups holding any
such bit. The groups are the ways of the BTB and of the micro-op cache tags. Every other array has
one group (bit 0). The BTB leaves its retired ways out of the compare.

Flop arrays (uBTB and return stack) have no port to share. They take every request at once and keep
the same response latency. The micro-op cache arrays take only writes and reads.

Port priority
~~~~~~~~~~~~~

Each bank serves one user a cycle, in this order:

1. a scrub in progress, which holds its bank from its read to its write,
2. a forced request (``forced`` set), a BIST operation near its deadline or an init sweep write,
3. a scrub or invalidate that is not forced,
4. a lookup,
5. a training write,
6. a BIST operation that is not forced, which therefore takes only idle cycles.

A forced request therefore waits at most two cycles for a scrub, which ``FORCE_MARGIN`` covers. It
is refused in those cycles, and BIST offers it again. The BTB keeps only the scrub's write cycle and
lets a forced request take the cycle between its read and its write, which is safe because BIST
never writes a row whose scrub is in progress and the init sweep runs while no lookup reports
errors. A lookup that loses its bank reads as a miss and reports no error. The controller raises
``forced`` only in a cycle in which it also holds P0 of the prediction pipeline, or in which
prediction is disabled, so a forced request never meets a lookup. A training write that
loses its bank keeps waiting, as it does for a lookup.

Kept copies
~~~~~~~~~~~

A held P1 must never need a bank, because a forced request can take any bank. Every array of the
prediction pipeline therefore keeps the rows of its last lookup in flops from the end of the read
cycle, as the BTB reuse buffer already does. Every write to a row, from any user, updates or drops
every copy of that row in the same cycle.

Offline rows
~~~~~~~~~~~~

While ``offline.valid`` is high, the 64 rows of slice ``offline.slice`` in bank ``offline.bank`` (the
whole bank when it has fewer rows) belong to BIST:

- a lookup of an offline row reads as a miss and reports no error,
- a training write to an offline row is taken and dropped, so its queue does not stall,
- a scrub or invalidate to an offline row is dropped,
- copies of offline rows are dropped when ``offline.valid`` rises.

A flop array is offline as a whole. Every write to it is dropped (uBTB writes from P3, return-stack
pushes and repairs), and the return-stack pointer keeps moving.

The array raises ``offline_ready`` once no lookup in flight still needs an offline row. The arrays of
the prediction pipeline raise it in the cycle after ``offline.valid`` rises. The micro-op cache
raises it as described in section Micro-op cache rows under test.

Error reports
-------------

An array reports in ``error`` the units in which a lookup found an error. The report is driven from
flops, one cycle after the check. ``corrected`` marks units repaired in the read data (a BTB way with
one flipped bit) and ``detected`` units that were discarded. The units and ``index`` of each array are
these:

.. list-table::
   :header-rows: 1
   :widths: 26 28 46

   * - Array
     - ``index``
     - Units
   * - Main BTB
     - Set A (bits 9:0) and the start half of the lookup (bit 10)
     - Ways of set A, then ways of set B, which is ``kh_bpu_pkg::btb_next_set`` of set A and the
       start half (set A + 1 for a block that starts in the first half). Only sets read from a bank
       are reported, not sets served from the reuse buffer
   * - Bimodal table
     - Row (11 bits)
     - Slots 0 and 1
   * - Tagged tables
     - Row (9 bits)
     - Slots 0 and 1
   * - Indirect target cache
     - Row (8 bits)
     - Unit 0
   * - uBTB, return stack
     - 0
     - The entries cleared
   * - Micro-op cache tags
     - Entry set (5 bits)
     - Lines with a tag code error or a valid-flop mismatch, entry set first
   * - Micro-op cache lines
     - Entry set (5 bits)
     - Lines with a line code error, entry set first

A RAM array checks and reports a row once, in the cycle after its bank read. Kept copies, held P1
cycles and sets served from the BTB reuse buffer are not reported again. The uBTB reports the
corrupt entries that a launched lookup clears. The return stack reports its top
entry when a valid P2 block moves into P3 and the top has odd parity, and writes that entry as zero in
the same cycle unless a repair writes the stack. The BTB reports no error in a retired way.

Scrubs
------

``kh_safety`` keeps a scrub queue of ``SCRUB_QUEUE_DEPTH`` (8) rows for each RAM array of the
prediction pipeline (BTB, bimodal table, four tagged tables and ITC). A reported unit whose row has
no scrub queued or in progress is counted and its row queued. A unit whose row has one is neither
counted nor queued again, because the scrub will repair it. The BTB reports two sets, so up to two
rows a cycle enter its queue. The uBTB, the return stack and the micro-op cache repair their own
entries and have no queue.

The head of a queue is offered as ``MAINT_SCRUB`` whenever the array gets no forced request in that
cycle. It leaves the queue in the cycle after it is taken, from a flop, so the array's ready never
reaches the queue's shift, and its row stays in progress until its response. Rows are mapped from
the reported index by bank bits: set bits 1:0 for the BTB and index bit 0 for the others.

A report enters the queue at the end of the cycle in which it is shown, and ``safety_bpu_hold_p0``
is computed from the queue flops. The hold is high, so that no lookup is launched, in two cases:

- while a BTB scrub is queued or in progress, so that a cancelled block replays only on the
  repaired row. The report of a BTB check in P1 is shown in the cycle of P2, so the hold already
  stops the replay in its first P0 cycle,
- while any queue holds ``SCRUB_HOLD_LEVEL`` (2) or more rows, so that scrubs are never dropped for
  lack of room. The depth covers the lookups already in flight when the hold takes effect, and the
  checker asserts that no row is pushed into a full queue.

A scrub is dropped only when its row goes offline, because the slice then rewrites the row.

A queue offers its head only while no scrub of the head's bank is in progress, so a bank has at most
one scrub in progress, and a response ends the scrub of its bank and row. A reported row that is
offline is counted but not queued, a queued row leaves the queue when it reaches the head while its
row is offline, and a scrub in progress is forgotten when its row goes offline. Queued rows of a
slice cannot exist when it goes offline, because the slice waits for them, so the late drop only
keeps the offline compare off the queue's shift. ``safety_bist_slice_clear`` is computed from the
queue flops and the slice that ``kh_bist`` shows.

Main BTB
--------

The BTB hit is taken from the raw way and the SECDED check runs beside it. A block whose lookup read
an active way with ``error`` set is cancelled in P2 and replayed: P2 drops the block instead of moving
it to P3, P1 is cleared, and P0 restarts at the P2 block's start PC with ``ghist_p2`` and the block's
``retry``, ``target_fault`` and ``sequential`` bits. The replay waits in P0 while the scrub of the
row is queued or in progress (section Scrubs), so it reads the repaired row. The replayed block is
marked, and a marked block takes a way with ``error`` as a miss and is never cancelled again, so a
stuck bit cannot hold the pipeline in a loop. A cancelled block writes nothing into the FTQ, so no
corrupt way reaches the training metadata.

A scrub corrects a way with one flipped bit and writes a way with two as zero, so that way becomes a
clean empty way. Retired ways are written back as read.

Retirement
~~~~~~~~~~

Each of the four ways has a corrected-error counter (``WAY_COUNT``) and the set of its last
uncorrectable error (``UNCORRECTABLE_0`` and ``UNCORRECTABLE_1``). Both count the units that the scrub
rules above count. A way is retired when either of these holds:

- its counter reaches ``WAY_LIMIT`` (limit zero disables this rule),
- an uncorrectable error hits the set that its record holds. Otherwise the error replaces the record.

Every 32,768 cycles (a ``WAY_DECAY_WIDTH``-bit timer from reset) each nonzero counter loses one,
unless the way counts an error or software writes ``WAY_COUNT`` in that cycle. Random upsets
therefore never add up to a retirement. One upset every 10,000 cycles over the prediction arrays
lands in a given BTB way about once in 54,000 cycles, which is slower than the decay. A stuck bit is
counted at every read of its set and reaches the limit quickly.

A retirement is made only while fewer than ``RETIRE_LIMIT`` ways are retired. A retirement that would
pass the limit is refused, and the unit enters safe state with source ``FAULT_SOURCE_RETIRE_LIMIT``.
When the refused way is the one that BIST asks to retire, ``kh_safety`` raises
``safety_bist_retire_refused`` in the cycle of the fault pulse, so that ``kh_bist`` does not run the
slice again for a way that stays active. Software sets and clears ways in ``RETIRE`` freely, and the
limit does not apply to it.

The counted units reach the counters and these rules one cycle after their report, from flops. A
counter reaches ``WAY_LIMIT`` when the stored count plus the increment of the cycle is at least the
limit, so a lowered limit retires the way at its next corrected error. When a way has uncorrectable
units in both sets of one report, either set can hit the record, and otherwise set B replaces it.
Ways that retire in one cycle, by count, by record or by BIST, are taken in way order while fewer than
``RETIRE_LIMIT`` are retired, and the rest are refused. A way already retired is not retired again.

A retired way is masked from lookup, from allocation and from the BIST compare. The BTB forces its
``hit`` and ``error`` low, reports no error in it and leaves it out of the compare. The FTQ forms no
training allocation into it (``doc/units/bpu_ftq.rst``, Training). A training write that was formed
before a way retired is still written whole, so it can reach the array with an allocation in that
way after the retirement (known issue ``retire_inflight_411``). Lookups and the compare mask the way
by then. BIST still writes retired ways, so their cells see the March patterns.

Init sweep
----------

After reset, ``kh_bist`` writes every row of the BTB, the bimodal table, the tagged tables and the ITC
as zero. Each array gets a forced ``MAINT_INVALIDATE`` with ``all_banks`` for rows 0 up to its bank
depth, one row a cycle, all arrays at once, so the sweep takes 1,024 cycles (the bimodal bank depth).
The uBTB and the return stack are cleared by reset, and the micro-op cache needs no sweep because its
valid flops are reset. An all-zero word is a clean empty entry in every array.

Prediction is disabled until the sweep ends (``STATUS.INIT_DONE``). Fetch meanwhile runs on
sequential window-end blocks, and the micro-op cache works as usual. The first BIST slot starts when
the sweep ends.

BIST
----

BIST runs March C- over 64-row slices of every array in a fixed order. The number of slices is counted
from the arrays as they are built: one slice for every 64 rows or part of 64 rows of each RAM bank,
and one slice for each flop array of up to 64 entries. A RAM bank of fewer than 64 rows is one slice
of all its rows. The eight way arrays of a micro-op cache tag bank are read and written together and
count as one bank of 16 rows.

.. list-table:: Slices
   :header-rows: 1
   :widths: 40 14 14 16 16

   * - Array
     - Rows
     - Slices
     - Slice numbers
     - Operations
   * - Main BTB, four banks of 256 rows
     - 1,024
     - 16
     - 0 to 15
     - 10,240
   * - Bimodal table, two banks of 1,024 rows
     - 2,048
     - 32
     - 16 to 47
     - 20,480
   * - Tagged tables, four tables of two banks of 256 rows
     - 2,048
     - 32
     - 48 to 79
     - 20,480
   * - Indirect target cache, two banks of 128 rows
     - 256
     - 4
     - 80 to 83
     - 2,560
   * - uBTB and return stack (flops)
     - 64
     - 2
     - 84, 85
     - 640
   * - Micro-op cache tags, two banks of 16 rows
     - 32
     - 2
     - 86, 87
     - 320
   * - Micro-op cache lines, two banks of 128 rows
     - 256
     - 4
     - 88 to 91
     - 2,560
   * - Total
     - 5,728
     -
     - 92
     - 57,280

Within an array the slices go bank by bank, and within a bank by row. The tagged tables go table by
table. ``SLICES`` (92) is a constant of the package, and the scheduler holds the order as a constant
table of array, bank and first row.

March C- makes ten operations a row: write 0 up, then read 0 and write 1 up, read 1 and write 0 up,
read 0 and write 1 down, read 1 and write 0 down, and read 0. A run of a 64-row slice therefore takes
640 operations and leaves every row at zero, which re-initializes the rows.

Slots and deadlines
~~~~~~~~~~~~~~~~~~~

``kh_bist`` opens a slot every ``SLICE_INTERVAL`` cycles (1,024 at least, whatever the register holds).
Each slot serves one run of one slice, the next slice in the order or a rerun of the last. A full
pass takes at least 92 slots. At the reset value of 40,960 cycles that is 3,768,320 cycles, which
leaves 425,984 cycles, ten more slots, for reruns and late runs within the 4,194,304 cycles that the
requirements allow. A test at the reset value measures the pass. The reset value covers up to 102
slots, and any change to the array list must keep the count within that.

A run proceeds in this order:

1. It waits until no scrub of its rows is queued or in progress, and then raises ``offline``.
2. It waits for ``offline_ready``.
3. It offers its operations one at a time in March order, each as an idle request, which the array
   takes in a cycle in which the bank has no other user.
4. Once the cycles left in the slot are no more than the operations left plus ``FORCE_MARGIN`` (16),
   the run is forced: every later operation is offered with ``forced`` set, and
   ``safety_bpu_hold_p0`` is high in those cycles while prediction is enabled. A forced run stays
   forced to its end.
5. After the response of its last read it lowers ``offline``.

A run that ends after its slot is late. The next slot then opens when the run ends, the
``BIST_SLICE.LATE`` count grows and the event ``FAULT_SOURCE_BIST_LATE`` with ``SEVERITY_DETECTED`` is
recorded. Runs of the flop arrays and of the micro-op cache are never forced, because their ports
have no other user while they are offline.

While ``BIST_CONTROL.ENABLE`` is low outside safe state, slots open but no run starts, and the slice
order keeps its place.

The scheduler reads ``SLICE_INTERVAL`` and ``BIST_CONTROL.ENABLE`` when a slot opens, so a change
acts from the next slot. The slice is shown on ``bist_safety_slice`` from the cycle after its slot
opens until ``offline`` falls. A run is late when its slice is still shown in the last cycle of its
slot. A late run is forced at once, because its slot has no cycles left. In safe state every run
opens a slot of its own as it starts, and runs are never forced or late. After the exit, the next
slot opens one interval after the start of the last run in safe state.

The init sweep advances each array on its own ``request_ready``. It ends when every array has taken
its last row, and ``bist_safety_init_done`` rises in the next cycle, the 1,025th after reset when no
request is refused.

Throughput loss
~~~~~~~~~~~~~~~

Only forced operations cost prediction cycles, one each, because P0 holds for them. A slot has at
most 640 of them, so the loss is at most 640 / 40,960 = 1.56 % at the reset interval, against the
2 % that the specification allows. The contents that a slice clears are relearned, and a micro-op cache
slice sends every block through decode while it runs. The whole loss on the kernels is measured by
the ``bist_loss_*`` tests and by ``make bist-pass``.

Miscompares and hard faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run records its first miscompare (bank, row and ``mismatch_bit``) and the OR of the
``mismatch_groups`` of its reads. A run with a miscompare is rerun in the next slot. When the
rerun reports a read with the recorded row and bit, the slice has a hard fault. When it does not,
the first miscompare was transient: ``BIST_STATUS.TRANSIENTS`` grows and the array's sticky bit with
``SEVERITY_DETECTED`` is set. A rerun that miscompares elsewhere records its own first miscompare and
is rerun again. After ``RERUN_LIMIT`` (4) runs of one slice in a row with miscompares, the last
recorded miscompare is taken as a hard fault, so that an upset storm cannot hold the order on one
slice.

The groups of a hard fault found by a rerun are the OR of the ``mismatch_groups`` of the reads that
repeat the recorded row and bit. The rerun's other reads do not add to them, so an upset in another
way during the rerun cannot turn a fault confined to one way into a fatal one. When those other reads
name a group that no repeating read names, the rerun also counts a transient, as above and in the
same cycle as the fault. They are not rerun, because the slice is tested again anyway: in the next
slot after a retirement, and in the next pass after any other hard fault. A fault that persists in
another way is therefore counted once as a transient before a later run records and confirms it. A
hard fault taken at ``RERUN_LIMIT`` has the groups of every read of its last run.

A hard fault is stored in ``BIST_FAULT``. It is then handled as follows:

- In the BTB, when the fault's groups name exactly one active way, that way is retired under the
  rules of section Retirement, with ``SEVERITY_RETIRED``. The slice runs again in the next slot,
  with the way masked.
- When ``kh_safety`` refuses that retirement at ``RETIRE_LIMIT``, the order moves on to the next
  slice, as for a fault that retires no way. Outside safe state the refusal enters safe state and
  starts a new pass. In safe state the slice fails again in every pass and voids the clean pass, so
  the unit stays in safe state until software changes ``RETIRE`` or ``RETIRE_LIMIT``, while the other
  slices keep running.
- Any other hard fault sets the array's sticky bit with ``SEVERITY_FATAL``, and the unit enters safe
  state with the array as its source.

A run ends when ``offline`` falls, and its outcome is shown in the next cycle as one-cycle pulses of
``kh_bist``: ``bist_safety_transient_valid`` for a transient, ``bist_safety_fault_valid`` with the
record for every hard fault, and ``bist_safety_fault_retire`` with the one-hot way in the same cycle
when the fault retires a BTB way. A transient and a hard fault can be shown in the same cycle. A
rerun repeats the recorded miscompare only when the bank, the row and ``mismatch_bit`` all match. The
run after a retirement is shown as a rerun (``BIST_SLICE.RERUN``) but starts with no recorded
miscompare. After a hard fault that does not retire a way, the order moves on to the next slice.
``bist_safety_pass_start`` pulses when the first run of slice 0 in a pass is shown, and
``bist_safety_pass_end`` with the outcome of the last slice when it needs no rerun.

No run starts in the cycle in which ``bist_safety_fault_retire`` is high, because the refusal comes
only in that cycle and decides which slice runs next. A slot that would open in that cycle opens in
the next one, and the later slots keep that one-cycle shift.

``safety_bist_new_pass`` ends a run at once. The run offers no operation from the cycle of the new
pass on, ``offline`` falls in the next cycle, its outcome is dropped together with any pending rerun,
and the responses still in flight are ignored. A run that has already ended still shows its outcome.
The next run starts a pass at slice 0.

Micro-op cache rows under test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

March C- leaves a row at zero, and an all-zero word is a valid codeword of the line code. When a
slice of a micro-op cache array goes offline, both valid flops of every line that has its tag or its
data in the slice's rows are cleared. A tag slice covers every line of its 16 sets, and a line slice
the 64 lines of its rows. While either micro-op cache array is offline, the cache reads none of its
arrays: every lookup answers as a miss without a read, and fills wait until the slice ends. The cache
raises ``offline_ready`` once no lookup that read an array is left in U1 or U2 and no fill write is in
progress. A line is therefore never hit on rows that BIST has written, and a result that was shown as
a hit never changes.

Safe state
----------

In safe state the predictors and the micro-op cache are out of use, and fetch runs on one sequential
window at a time. BIST runs slices back to back, because no lookup or training competes for the ports,
so a pass takes about 58,000 cycles.

Entry
~~~~~

Any of these enters safe state. When several come in one cycle, the source recorded is the first
in this list:

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Cause
     - Source recorded
   * - BIST hard fault other than a retired way
     - The array
   * - Retirement refused at the limit
     - ``FAULT_SOURCE_RETIRE_LIMIT``
   * - ``ERROR_COUNT.CORRECTED`` or ``DETECTED`` reaches its nonzero limit
     - ``FAULT_SOURCE_ERROR_LIMIT``
   * - Safe-state pin high after its synchronizer
     - ``FAULT_SOURCE_PIN``
   * - ``SAFE_CONTROL.REQUEST`` written with 1
     - ``FAULT_SOURCE_REQUEST``

The pin is a cause in the cycle in which it rises after its synchronizer, so a pin held high is one
cause. ``ERROR_COUNT`` reaches a limit when the stored count plus the increment of the cycle is at
least the limit, so every counted unit at or above the limit is a cause. Every cause present sets its
own sticky bit with ``SEVERITY_FATAL``, in safe state too, and the entry records the source of the
first in the list.

The cause is registered in ``kh_safety``. In the next cycle the safe-state level, the mode outputs and
a one-cycle restart command all rise from flops. ``deliver_safety_resume.halted`` is sampled in the
cycle in which the cause is registered. The restart squashes everything behind the
delivery queue and restarts fetch at the resume PC, as a decoder redirect would:

- ``kh_ftq`` drives ``ftq_squash`` with ``from_backend`` = 0 and ``target`` = the resume PC, and
  restarts P0 there with ``sequential`` = 1, ``retry`` = 0 and ``restore`` = 0. When no uop has
  entered the delivery queue since the last back-end redirect, the resume PC is that redirect's
  target, and the restart carries its target fault, so a faulting target is never fetched.
- The FTQ keeps every entry up to and including the entry of the youngest kept uop and discards the
  rest. That entry is the one of the last uop that entered the delivery queue since the last back-end
  redirect, or, without such a uop, the entry that the last mispredict kept. After a flush with no uop
  since, or when that entry is already committed, no uncommitted entry is kept. The kept entry is
  truncated: its undelivered tail is refetched in a new entry, and it is no longer trained.
- Delivery keeps its delivery queue and drops everything else, as for any squash from inside the unit.

A back-end redirect in the same cycle wins over the restart, and its own restart then runs in safe
state. The restart wins over a decoder redirect in the same cycle, which restarts at the same PC. While
delivery is halted behind a trap uop, the mode changes without a restart, because the back end must
redirect after the trap and that redirect restarts fetch. The FTQ also ignores a restart in a cycle in
which delivery shows ``halted``, because the controller sampled the halt one cycle earlier and a trap
uop can enter the delivery queue in between.

The first safe-state block uses the reserved FTQ entry and the reserved fetch-buffer slot, so a full
FTQ of uncommitted entries and a fetch buffer held by squashed requests cannot delay it.

.. list-table:: Entry budget, from the request to the first safe-state iTLB request valid
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Pin synchronizer (pin requests only)
     - 2
   * - Cause registered in ``kh_safety``
     - 1
   * - Restart command and squash, restart registered by the prediction pipeline
     - 1
   * - P0 loaded with the resume PC
     - 1
   * - P0 to P3, block written into the reserved FTQ entry
     - 4
   * - Entry routed, window given the reserved slot, iTLB request valid
     - 3
   * - Total, against the requirement of 64
     - 12 (14 for the pin)

The time that delivery spends halted behind a trap uop waiting for the back end's redirect is not
part of the budget, because no fetch is allowed then. A test measures the budget with the FTQ full of
uncommitted entries, commit stalled, every fetch slot held by a squashed request, and the request in
each of the 20 cycles after a back-end redirect.

In safe state
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Behaviour
   * - Prediction pipeline
     - ``safety_bpu_enable`` is low: no lookup is launched, every block is a window-end block, the
       uBTB is not written, the return stack is neither pushed nor popped, and no block is trainable
   * - FTQ
     - Takes a block from P3 only while no entry waits for the router and ``fetch_ftq_idle`` is high,
       so one block is in flight. Only the first block after a restart may take the sixteenth entry,
       so a later restart, a quick re-entry after an exit among them, finds it free once that block
       has committed
   * - Router and fetch buffer
     - No micro-op cache lookup. Every block goes to decode from its start. All 8 slots may be used.
       A safe-state block covers one window, so the next window is requested only after the
       aligner has handed the previous one to the decoders
   * - Micro-op cache
     - ``regs_ucache_enable`` is low: no lookup hits and nothing is filled. Its slices run as
       elsewhere
   * - BIST
     - Runs back to back whatever ``BIST_CONTROL.ENABLE`` holds. At entry the running slice ends
       and the next run starts a new pass at slice 0

A request, a pin or a fault that comes in safe state records its sticky bit and event and clears the
re-enable permission, so software must write ``SAFE_CONTROL.REENABLE`` again after it. A BIST hard
fault in safe state also voids the clean pass in progress.

Exit
~~~~

The unit leaves safe state in the cycle after all of these hold:

- a full BIST pass that started at slice 0 after the last entry has ended with no hard fault that
  would enter safe state (``SAFE_STATUS.CLEAN_PASS``),
- software has written ``SAFE_CONTROL.REENABLE`` with 1 since the last entry (the permission is
  latched and cleared by the exit),
- the safe-state pin is low.

The exit uses the same restart as the entry, with the mode outputs falling in the restart cycle, and
flushes the micro-op cache in that cycle (``safety_ucache_flush_valid``). Prediction and the cache then
follow ``CONTROL``, and BIST returns to slots.

A pass counts when ``bist_safety_pass_start`` comes after the cycle of ``safety_bist_new_pass``, and it
is clean when ``bist_safety_pass_end`` follows with no BIST hard fault that would enter safe state in
between: a hard fault other than a retired way, or a BIST retirement refused at the limit. Such a
fault also clears a clean pass that has already ended. The permission is latched only in safe state.
A cause in the cycle in which every exit condition holds stops the exit and clears the
permission, so a request, a pin edge, an error limit or a hard fault in the last safe cycle is never
lost.

``safety_bpu_enable`` is high out of safe state once ``STATUS.INIT_DONE`` and
``CONTROL.PREDICT_ENABLE`` are set, and ``safety_ucache_enable`` out of safe state while
``CONTROL.UCACHE_ENABLE`` is set. ``safety_ucache_enable`` is an AND of flops.
``safety_bpu_enable`` leaves the unit from a flop of its own, which is loaded in every cycle with the
values that the three terms take at the clock edge, so it shows the same value as their AND in
every cycle. ``kh_bist`` gives the next value of its flag as ``bist_safety_init_done_next``, and
``kh_regs`` gives that of the field as ``predict_enable_next`` of ``regs_control_t``.

Fault reporting
---------------

Every fault has a source (``fault_source_e``) and a severity (``fault_severity_e``).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Severity
     - Recorded for
   * - ``SEVERITY_CORRECTED``
     - A BTB way corrected in place
   * - ``SEVERITY_DETECTED``
     - A unit discarded after a parity, detection-code or double-bit error, a transient BIST
       miscompare, or a late BIST run
   * - ``SEVERITY_RETIRED``
     - A BTB way retired by hardware
   * - ``SEVERITY_FATAL``
     - An entry into safe state, with the source of its cause

Sources 0 to 10 are the arrays. The others are ``FAULT_SOURCE_ERROR_LIMIT`` (11),
``FAULT_SOURCE_RETIRE_LIMIT`` (12), ``FAULT_SOURCE_REQUEST`` (13), ``FAULT_SOURCE_PIN`` (14) and
``FAULT_SOURCE_BIST_LATE`` (15).

Each pair of source and severity has a sticky bit in ``ERROR_STATUS_0`` and ``ERROR_STATUS_1``.
Setting a bit that was clear, or that software clears in the same cycle, queues one event for that
pair when the severity is enabled in ``CONTROL.EVENT_ENABLE``. A pair already queued is not queued
twice, and an unsent event whose bit software clears is dropped. The controller presents the queued
event of highest severity, and among those the lowest source, on ``ifu_sm_fault`` with
``ifu_sm_fault_valid``, from flops, and holds it unchanged until ``sm_ifu_fault_ready`` is high.

``ifu_sm_fault_pending`` is high while any sticky bit of a severity enabled in
``CONTROL.PENDING_ENABLE`` is set. ``ifu_sm_safe_state`` is high in safe state. Both come from flops.

``ERROR_COUNT`` adds the units counted by the scrub rules in each cycle, corrected and detected
apart, and saturates. The micro-op cache, uBTB and return stack units count in ``DETECTED`` as
reported. BIST miscompares do not count there.

The counted units are registered and reach ``ERROR_COUNT``, ``WAY_COUNT``, the sticky bits and the
limits one cycle after their report. Only the BTB reports corrected units, and units above an
array's count in the table of section Error reports are ignored. ``kh_regs`` shows the sticky bits
that a write clears in its access phase (``error_clear`` of ``regs_control_t``), from which
``kh_safety`` queues an event again or drops it. An event is presented at the earliest in the cycle
in which ``ifu_sm_fault_pending`` can first show its bit, and a presented event stays until it is
taken even when software clears its bit. The choice of the next event reads the queue flops alone,
so an event whose bit software clears in the cycle it is chosen is still presented.
``ifu_sm_fault_pending`` follows the stored sticky bits one cycle later.

Unit ports
----------

Each unit below keeps its behaviour while the controller's inputs are idle (no request, no offline
rows, prediction enabled, not in safe state).

Prediction arrays
~~~~~~~~~~~~~~~~~

``kh_btb``, ``kh_tage`` (five arrays: the bimodal table and the four tagged tables), ``kh_itc``,
``kh_ubtb`` and ``kh_ras`` each take one ``array_maint_t`` and return one ``array_report_t`` per array.
The RAM arrays add the port priority, the kept copies, the offline rows, the scrub and the read
compare to each bank. The BTB also takes the retirement mask. The flop arrays take every request at
once and report the entries that they clear.

The training metadata must never carry a unit in error. ``tage_bpu_slots_p2`` and the bimodal
counters show zero for a slot with a parity error, because the FTQ would otherwise write the corrupt
slot back with new parity. The BTB needs no such change, because a block that read a way in error is
cancelled before P3.

A forced BTB training write is taken in its cycle unless a forced maintenance request takes the same
bank. It then stays on the channel, and the BTB checker must allow this.

Prediction pipeline
~~~~~~~~~~~~~~~~~~~

``kh_bpu`` passes the maintenance ports of its five predictors through and adds:

- ``safety_bpu_enable``: while low, blocks are formed as in safe state. P0 samples it when it
  launches a block, and the block carries the result to P3 as ``bpu_ftq_trainable_p3``.
- ``safety_bpu_hold_p0``: P0 holds and launches nothing, as for a forced BTB write.
- The BTB cancel and replay of section Main BTB.

Fetch target queue
~~~~~~~~~~~~~~~~~~

``kh_ftq`` adds the safe-state restart (``safety_ftq_restart_valid`` with ``deliver_ftq_resume``) and
its record of the entry that the last mispredict kept, the one-block mode and the reserved entry
(``safety_ftq_safe_state`` with ``fetch_ftq_idle``), the trainable flag of each entry
(``bpu_ftq_trainable_p3``) and allocation that skips retired ways (``safety_ftq_retired_ways``). A
restart takes effect like a decoder redirect in the priority order back-end redirect, restart,
decoder redirect.

Router and fetch buffer
~~~~~~~~~~~~~~~~~~~~~~~

``kh_fetch`` adds ``safety_fetch_safe_state``, under which it makes no lookup, routes every block to
decode from its start and may allocate all 8 slots, and ``fetch_ftq_idle``. That output is high from
flops while the unit holds no block, segment or window of the current path that the aligner has not
popped. Squashed slots waiting for responses do not count.

Delivery
~~~~~~~~

``kh_deliver`` shows its resume point as ``deliver_ftq_resume`` (``resume_point_t``): ``halted``
behind a trap uop, the FTQ entry of the last uop that entered the delivery queue since the last
back-end squash with its valid bit, and the resume PC. A back-end squash clears the entry's valid
bit, and a squash from inside the unit keeps it. The unit writes no uop into the delivery queue in a
squash cycle, and the restart relies on that, because the resume point it shows in that cycle is
then final.

Micro-op cache
~~~~~~~~~~~~~~

``kh_uop_cache`` takes two maintenance ports (tags and lines) and reports its detected errors on them,
split into tag and line errors. Its offline behaviour is given in section Micro-op cache rows under
test. ``regs_ucache_enable`` is driven by
``kh_safety`` and is low in safe state. The flush on exit reaches the cache on the flush input that a
back-end flush uses.

Top level
~~~~~~~~~

``kh_ifu`` instantiates ``kh_safety`` with the APB port and the safety-manager port, the asynchronous
safe-state pin among them, and connects the array vectors (entries 0 to 8 to ``kh_bpu``, 9 and 10 to
``kh_uop_cache``).

Tests
-----

The controller is tested by the unit testbenches ``unit_safety``, ``unit_bist`` and ``unit_regs``
and at the top level by the tests below. ``doc/testplan.rst`` gives what each test checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Tests
   * - BTB hit with a double-bit error, single-bit error with its scrub
     - ``ecc_btb_double``, ``ecc_btb_single``, ``btb_ecc_replay``
   * - Retirement by count, by a repeated uncorrectable set, and at the limit
     - ``ecc_retire_count``, ``ecc_retire_repeat``
   * - Stuck bit in one BTB way and in another array
     - ``bist_r8_btb_way``, ``safe_bist_fault``
   * - Upset in a slice under test, scrub racing a slice start
     - ``bist_r9_upset``
   * - Upsets in every array while the kernels run
     - ``ecc_upsets_*``
   * - Degraded throughput
     - ``ecc_degraded_*`` and ``make throughput``
   * - Full pass and its throughput loss
     - ``bist_full_pass``, ``bist_loss_*`` and ``make bist-pass``
   * - Safe-state entry from each cause, and in each of the 20 cycles after a back-end redirect
     - ``safe_request``, ``safe_pin``, ``safe_bist_fault``, ``safe_error_limit``,
       ``safe_r3_redirect``, ``safe_r10_full``
   * - Safe-state exit
     - ``reg_reenable_exit`` and the exit checks of every safe-state test
   * - Redirect in the cycle a slice starts
     - ``bist_slice_redirect``
   * - Registers
     - ``reg_reset``, ``reg_access``, ``reg_errors``, ``reg_reset_mid``, ``reg_races``, ``sm_order``
