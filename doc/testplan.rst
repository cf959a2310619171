Top-level testbench and test plan
=================================

The top-level testbench, module ``tb`` in ``dv/tb/tb.sv``, places ``kh_ifu`` among models of the
blocks around it and checks every uop that the unit delivers on the committed path against the
reference model (``kh_ref_pkg``, described in the verification guide). It is written in plain
SystemVerilog modules with tasks, without a class library, and draws its random choices from the
simulator seed, so a test and a seed reproduce a run exactly.

Testbench
---------

The testbench drives a 400 MHz clock and holds ``rst_n`` low for a few cycles at the start. Reset is
asserted at an arbitrary time and released on a falling clock edge. The boot strap is the first PC of
the committed path, except in the test that sends a redirect in the first cycle after reset.

A test builds a world in ``kh_ref_pkg`` before the first reset: the code in memory, the page map and
the injected faults, together with the committed-PC trace that the back-end model follows. The
models read the world at the time they answer, so a trap handler that repairs memory is seen by every
later fetch.

.. list-table:: Files
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/tb/tb.sv``
     - Top level, test set-up, end-of-test requirements and reports
   * - ``dv/tb/kh_tb_pkg.sv``
     - Knobs, the committed-PC trace, statistics and the failure counter
   * - ``dv/tb/kh_prog_pkg.sv``
     - Instruction encoders and the program generator
   * - ``dv/tb/kh_l1i_bfm.sv``, ``kh_itlb_bfm.sv``
     - L1I and iTLB models
   * - ``dv/tb/kh_backend_bfm.sv``
     - Back-end model and scoreboard
   * - ``dv/tb/kh_apb_bfm.sv``, ``kh_reg_map_pkg.sv``
     - APB master, and the register map read from ``rtl/regs/kh_regs.csv``
   * - ``dv/tb/kh_sm_stub.sv``
     - Safety-manager model
   * - ``dv/tb/kh_port_monitor.sv``
     - Port protocol monitor
   * - ``dv/tb/kh_safe_fetch_monitor.sv``
     - Safe-state fetch monitor
   * - ``dv/tb/kh_uop_cache_probe.sv``
     - Performance counters, detected-error count and backdoor access to the micro-op cache
   * - ``dv/tb/kh_cache_tests.sv``
     - Programs, mid-run events and end checks of the micro-op cache tests
   * - ``dv/tb/kh_predict_tests.sv``
     - Programs, planted BTB entries, measurements and end checks of the prediction tests
   * - ``dv/tb/kh_safety_tests.sv``, ``kh_reg_tests.sv``
     - Safe-state, BIST and fault-event tests, and the register tests
   * - ``dv/tb/kh_ecc_tests.sv``
     - Upsets in the predictor arrays and the micro-op cache, way retirement and the degraded
       throughput runs
   * - ``dv/tb/kh_restart_tests.sv``, ``kh_latency_tests.sv``
     - Redirect refill tests and the redirect-to-rename latency test
   * - ``dv/tb/kh_train_tests.sv``
     - Training tests of short loops and the BTB training tests
   * - ``dv/tb/kh_review_tests.sv``, ``kh_review_predict_tests.sv``, ``kh_review_restart_tests.sv``
     - Top-level tests of the design review's cases of the safety controller, prediction and the
       restart path
   * - ``dv/tb/kh_interface_tests.sv``, ``kh_interface_more_tests.sv``
     - Tests of requests that meet and of port rules that no other test checks
   * - ``dv/tb/kh_hot_loop_tests.sv``
     - Hot-loop test of the micro-op cache share
   * - ``dv/tb/kh_rename_tests.sv``
     - Rename backpressure over a kernel, by lane count, pattern and duty
   * - ``dv/tb/kh_cached_redirect_tests.sv``
     - Redirects into loops held in the micro-op cache
   * - ``dv/tb/kh_cache_review_tests.sv``
     - Loops that clear a micro-op cache line through the backdoor or straddle every window end
   * - ``dv/tb/kh_cache_limit_tests.sv``
     - Loops with a micro-op cache line cut short before a trap uop or in the next window, and loops
       that lose a line to a code error
   * - ``dv/tb/kh_no_follow_tests.sv``
     - A loop with two stale micro-op cache lines behind straddlers
   * - ``dv/tb/kh_btb_row_tests.sv``
     - Random code under fast BIST slices, with every BTB row read and checked against the program
   * - ``dv/tb/kh_redirect_tests.sv``
     - Back-end redirects placed from one cycle before to two cycles after another event, and runs
       of redirects in consecutive cycles
   * - ``dv/tb/kh_cycle_probe.sv``
     - Cycle accounting at the rename port for the throughput report
   * - ``dv/tb/kh_ram_registry.sv``
     - Registry of every ``kh_ram_1rw`` instance, bound into the wrapper, for backdoor access by path
   * - ``dv/tb/kh_ram_backdoor.sv``
     - The registry's handles in the Verilator build of ``make coverage``, one downward path a RAM
   * - ``dv/tb/kh_tb.f``
     - File list of the testbench, after ``rtl/kh_ifu.f`` and ``rtl/kh_ifu_checkers.f``

To run a test, compile ``rtl/kh_ifu.f``, ``rtl/kh_ifu_checkers.f`` and ``dv/tb/kh_tb.f`` (paths from
the repository root) with top ``tb``, and pass the test's plusargs and seed from the test list. Every
test prints its knobs, its program size, a progress line every 2000 committed uops, a throughput line
(committed uops over cycles since reset), an event count and the cache share, and ends with
``TEST PASSED`` or ``TEST FAILED``. The cache share is ``deliver_regs_cache_count`` over the sum of
``deliver_regs_decode_count`` and ``deliver_regs_cache_count``, read at the end of the run, so it
covers the uops since the last reset, including uops that a redirect later discarded. Every failure is also raised with ``$error``, so the simulator's exit status is
non-zero. A test passes only when the simulator exits with status zero and the log ends with
``TEST PASSED``, because the assertions of the design's bound checkers fail the run without passing
through the testbench. A test stops at its first testbench failure unless ``+max_errors=N`` allows
more. ``+verbose`` lists every uop taken, commit index, trap uop and redirect.

``+commit_skip_repeat`` leaves out a commit index equal to the previous one. The specification allows
the repeat, so the test list never sets it; it only helps to separate other failures from a design
that rejects repeated indices.

Bus-functional models
---------------------

L1I and iTLB
~~~~~~~~~~~~

Both models take requests with a random ``ready``, queue them and answer in request order, one answer
per cycle, each after a random latency of M to N cycles counted from the cycle the request was taken.
The L1I answers with ``kh_ref_pkg::l1i_read()`` at the answer time, which uses up transient faults,
and the iTLB with ``kh_ref_pkg::translate()``. While a response is not valid its payload is random, so
a design that samples it outside ``valid`` fails. The L1I model also sends eviction notices for random
64-byte lines, holds each until ``ifu_l1i_evict_ready`` takes it, and fails a notice that is not taken
within 200 cycles. Both models count the windows read and the faults returned, for the end-of-test
requirements.

Back end and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~

The back-end model walks the committed-PC trace. It takes the rename lanes in order, drops every lane
taken in the same cycle as one of its redirects, and sorts each uop into one of these cases:

- On the committed path the uop must be at the next trace PC. Its expected value is
  ``kh_ref_pkg::expected_uop()``, with ``pred_taken`` and ``pred_target`` filled in by the scoreboard:
  set and the PC plus the immediate for a JAL, the unit's own choice for a branch (whose target must
  then be the PC plus the immediate) and for a JALR, and clear for everything else.
  ``kh_ref_pkg::compare_uop()`` compares the two.
- A uop at another PC is reported as duplicated (same PC as the previous uop), lost (a later trace PC),
  old-path or stray (the first uop after a redirect is not at its target), or stray.
- When the path that the unit follows after a correct uop differs from the trace, the model sends a
  mispredict 1 to ``+mispredict_max_delay`` cycles (20 by default) after that uop. The uops in between
  are on the wrong path and are checked only for continuity.
- After a trap uop nothing may be delivered until the model redirects.

A test can replay its committed path. The trace then holds several passes, and the last instruction
of each pass but the final one is followed by a flush with ``cache_flush`` to the first PC of the next
pass once it commits, as a system call that returns to the program's entry would be. The unit's own
successor of that instruction is not checked, and nothing it delivers before the flush is.

Uops commit in order a fixed ``+commit_latency`` cycles after delivery, and a mispredicted transfer
commits only after its redirect. The commit index follows the rule of the interface specification: the
entry of a uop with ``last_in_block``, or the entry before a uop whose entry differs from that of the
previous committed uop. The scoreboard also fails a uop that shares the FTQ entry of a previous uop
with ``last_in_block`` set.

A trap uop acts as the trap handler when it commits. For a fetch fault the model repairs the world
(``clear_faults()`` on both halfwords and a remap of a faulting page) and flushes to the same PC, with
``cache_flush`` set. For an illegal instruction it flushes to the next trace PC. With
``+trap_cache_flush=0`` these flushes leave ``cache_flush`` clear, as for a trap that is taken and
returned in one privilege mode with translation off, which the interface specification allows.
Random flushes follow any committed uop, so their targets fall at every offset: a single flush to the next trace PC, a pair of flushes in consecutive cycles whose second one
decides the restart PC, or a flush with a target fault to a random PC (non-canonical for a page fault),
after which exactly one trap uop at that PC is expected before the handler flushes back to the trace.
A triple sends two flushes to random trace PCs before the one to the next trace PC, in three
consecutive cycles. A test can also plan ``rename_ifu_ready`` and the commit port cycle by cycle. A
planned commit update replaces the model's own update of that cycle, which the next update covers.

``rename_ifu_ready`` is low in a given percentage of cycles, optionally in bursts of 5 to 40 cycles.
A test can also ask for a stall of a given number of cycles from the next one. A planned ready level
comes first, then a stall that a test asked for, then the random stalls, and a stall that was asked
for or is under way waits while a plan runs. A cycle watchdog fails a test in which nothing commits
for ``+watchdog_cycles`` cycles (20000 by default), and a cycle limit of 200 cycles per trace
instruction fails a test that runs too long.

Rewritten code, directed flushes and eviction notices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The micro-op cache tests rewrite code while it runs, so that a stale micro-op cache line shows as a
wrong uop. Only operand fields are rewritten (registers and immediates of OP-IMM arithmetic, ADDIW,
LUI, AUIPC, loads, stores, C.LI and C.ADDI), so the length, the kind and the legality of every
instruction stay the same and the committed-PC trace stays valid. The reference memory is rewritten
at one of two events:

- A directed flush. The back-end model sends a flush to the oldest uncommitted trace PC, with or
  without ``cache_flush``, and rewrites the code in the same cycle. This is what software does with
  FENCE.I after a store to code. Every uop after the flush must come from the new bytes.
- A directed eviction notice. The L1I model holds its answers from the cycle before it raises the
  notice until the notice is taken, so that every answer is clearly before or after it, and rewrites
  the line's bytes in the cycle the notice is taken. The interface specification lets the decode
  path deliver uops of bytes returned before the notice, so until the back end's next redirect the
  scoreboard also accepts the old uop of a rewritten instruction, and for a 32-bit instruction the
  two mixes of old and new halfwords. After that redirect only the new uop is accepted.

The log counts directed flushes, directed notices, rewritten instructions and the old uops accepted
before a redirect.

Micro-op cache probe
~~~~~~~~~~~~~~~~~~~~

The probe reads the two performance counters and ``u_uop_cache.detected_error_count`` of
``kh_ifu``, and reaches the micro-op cache arrays through the backdoor map of the micro-op cache
description: it finds the set and way of a valid line by its lookup PC, flips bits of a line or a
tag with the RAM hooks, and sets a valid flop with ``$deposit``. A path switch is a cycle in which
only one counter rises while the other rose last.

APB master and safety manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The APB master runs APB4 reads and writes with tasks and in the background. The register map comes
from ``rtl/regs/kh_regs.csv``, which ``kh_reg_map_pkg`` parses at the start of the run (``+regs_csv``
names another file), and a line that it cannot parse fails the test. Every answer is checked against
the map: no wait state, ``PSLVERR`` exactly as the error rules of the register specification give it,
zero read data on an error and zero in every bit that no field names. Background writes use a full
strobe half of the time and a random one otherwise. The tasks ``read_register`` and
``write_register`` send every strobe, wait for any access in progress, and return the read data and
``PSLVERR`` to the caller without judging them, for the array protection tests, which check the
values themselves.

The safety-manager model drives ``sm_ifu_fault_ready`` high in a set share of cycles (50 % unless a
test or ``+sm_ready_percent`` changes it) and can hold it low. It toggles
``sm_ifu_safe_request_async`` between clock edges at the knob's rate, or holds the level a test
gives it. It checks that an event holds valid and payload until ready, that the levels and a valid
payload are never unknown, and that every event pairs its source and severity as the fault table
allows (corrected and retired only from the BTB, detected from an array or a late run, fatal from
any source but a late run). It records every event taken and every rise and fall of
``ifu_sm_safe_state``. At the end of a test it requires a fatal event if the unit entered safe state
while fatal events were enabled. The order of events is checked where a test knows what is queued
(``sm_order``): events raised while ready is held low must drain in falling rank, highest severity
first and then lowest source.

Port protocol monitor
~~~~~~~~~~~~~~~~~~~~~

The monitor checks that every valid and ready output is low just after reset is asserted and at every
clock edge in reset, that no valid or ready output is unknown out of reset, that the iTLB, L1I and
fault-event requests keep valid and payload stable until ready, that request payloads are known, and
that the rename lanes are contiguous from lane 0. While ``rename_ifu_ready`` is low, every valid
lane must stay valid with its uop unchanged in the next cycle. More lanes may become valid, and a
back-end redirect releases the lanes from the next cycle on. The models check that request addresses are window
aligned.

The monitor also follows every request to its response. It fails a cycle with more than 8 iTLB or
more than 8 L1I requests taken and not answered, and a response with no request outstanding. A
response belongs to the oldest request without one, as the interface requires. The monitor keeps the
translation that each ID last returned without a fault, forgets it when the iTLB takes a new request
with that ID, and fails an L1I request whose ID names no such translation or whose address is not
``{ppn, vaddr[11:5], 5'b0}`` of it. Responses of a cycle are taken before its requests, so an L1I
request shown in the cycle of its translation is judged on that translation.

Around every back-end redirect the monitor checks four more rules in every cycle:

- No rename lane is valid in the cycle after the redirect. The lanes come from flops, and a uop of the
  new path cannot be in them one cycle after its target was given.
- The first lane 0 presented after the redirect, whether rename takes it or not, is at the
  redirect's target. A later redirect replaces the target, so in a run of redirects the last one
  decides.
- After a redirect with a target fault, no iTLB or L1I request starts until the next back-end
  redirect, except an iTLB request for the next target's window in that redirect's own cycle. A
  request that was valid and not taken before the redirect may stay.
- A translation outstanding at the redirect, taken in its cycle or held valid across it, leads to no
  L1I request. From its response on, an L1I request with its ID fails until the iTLB takes a new
  request with that ID. A response in the redirect's own cycle counts as dropped from the next
  cycle on.

The log gives the number of each of these that the monitor checked.

Safe-state fetch monitor
~~~~~~~~~~~~~~~~~~~~~~~~

The interface specification allows at most one window of the current path to be requested from the
iTLB and the L1I at a time in safe state, while requests of the old path can still be out. The
monitor runs in every test and follows each window whose iTLB request first shows after the cycle
in which ``ifu_sm_safe_state`` rose, from that cycle until its L1I response, or until its iTLB
response when that carries a fault. Responses are matched to requests in order, and an L1I request
to its window by ID. A back-end redirect and the entry move every window shown up to that cycle to
the old path, and the exit ends the watch.

When a new safe-state iTLB request shows while a window of the current path is still out, the
monitor fails unless a decoder redirect explains it. That is the case when one of the last four
windows of the path since the last back-end redirect holds a direct jump (JAL, C.J) into the new
window, or when the new window is one of those four and one of them was answered with an
uncorrectable chunk, which asks for a refetch. The jumps are decoded by ``kh_ref_pkg`` from the data
the L1I returned, at every halfword of the window, and a straddler's second half is read from the
reference memory. The windows that such a restart leaves out move to the old path. The log gives the
safe-state windows, the restarts at a jump and the refetches that came while a window was out, and
the most requests of the old path out at a new safe-state request.

The FTQ entry that the specification reserves for the safe-state entry is not visible at these
ports. Its effect, the entry budget with a full FTQ, is measured by ``safe_r10_full`` and
``safe_ftq_all_entries``. The older observer of ``kh_safety_tests`` stays in the tests of its section.

Knobs
~~~~~

Every test sets its own knobs, and a plusarg of the same name overrides them.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Plusarg
     - Default
     - Meaning
   * - ``+l1i_min_latency``, ``+itlb_min_latency``
     - 1, 1
     - Shortest response latency in cycles. A test that gives both bounds the same value gets a
       fixed latency
   * - ``+l1i_max_latency``, ``+itlb_max_latency``
     - 6, 4
     - Longest response latency in cycles
   * - ``+l1i_ready_percent``, ``+itlb_ready_percent``
     - 80, 80
     - Cycles with request ``ready`` high
   * - ``+evict_percent``
     - 0
     - Chance of a new eviction notice per cycle
   * - ``+rename_stall_percent``, ``+rename_burst_percent``
     - 0, 0
     - Cycles with rename not ready, and the share of stalls that start a burst
   * - ``+commit_latency``
     - 6
     - Cycles from delivery to commit
   * - ``+mispredict_max_delay``
     - 20
     - Longest delay of a mispredict after the wrong successor
   * - ``+flush_permille``, ``+flush_pair_permille``, ``+flush_triple_permille``,
       ``+target_fault_permille``
     - 0, 0, 0, 0
     - Chance per committed uop of a flush, a flush pair, a flush triple or a target-fault flush
   * - ``+apb_permille``, ``+safe_pin_permille``
     - 0, 0
     - Chance per cycle of an APB access and of a safe-state pin toggle
   * - ``+code_evict_permille``, ``+patch_percent``
     - 0, 0
     - Chance per cycle of an eviction notice for the line of the next expected PC, and the share of
       that line's rewritable instructions that are rewritten with it
   * - ``+fill_flush_permille``
     - 0
     - Chance per L1I answer of a flush with ``cache_flush`` and rewritten code while the decode
       path delivers that window
   * - ``+switch_flush_percent``
     - 0
     - Chance of a flush at a switch between the decode path and the micro-op cache
   * - ``+length``
     - 4000
     - Committed instructions in a generated trace
   * - ``+watchdog_cycles``, ``+max_errors``
     - 20000, 1
     - Watchdog limit and failures before the test stops
   * - ``+trap_cache_flush``
     - 1
     - ``cache_flush`` on the back-end model's flush after a trap uop
   * - ``+flip_ready``
     - off
     - Invert every ready input and the eviction notice's valid inside each cycle and fail an output
       that follows, as ``ports_independent`` does (not in the Verilator build)

Prediction tests
~~~~~~~~~~~~~~~~

``kh_ram_registry.sv`` binds a small module into every ``kh_ram_1rw``. It records the instance's
path and shape and gives the tests ``peek`` and ``poke`` on it, so the testbench names no array
instance in its source, and a test whose array is not found fails at run time with a list of the
arrays found. The prediction tests reach the BTB banks (``u_bpu.u_btb.g_bank[s % 4].u_ram``) and the
bimodal banks (``u_bpu.u_tage.g_bimodal_bank[r % 2].u_ram``) at the places their backdoor maps give.

A planted BTB way is a clean ``btb_entry_t`` with its check bits from ``kh_ecc_pkg::secded_encode``,
its tag from ``btb_tag`` of the window and a target inside the code. The plants are bogus by
construction, and the instruction starts that decide where they lie come from the reference model,
walked forward from a committed PC:

- a not-taken second branch: two branch ways, the second starting inside a 32-bit instruction or
  starting at one as a 16-bit branch, so that its end falls inside it, with both bimodal counters of
  the window set to strongly not taken,
- an end inside an instruction: a transfer of any kind inside a 32-bit instruction, or a 16-bit one
  at its start,
- a wrong kind: a transfer kind that differs from the instruction's own, at an instruction start,
- a wrong target: the instruction's own kind and length with another target, placed at a JALR when
  the window holds one and with a target that is never a committed PC,
- a 2-byte jump at halfword 15 of a window in which a 32-bit instruction starts there.

At a JALR, half of the wrong kinds are another JALR kind, again with a target that is never a
committed PC. Only a JALR predicted taken at its block end follows a BTB target (returns take the
return-stack top and indirect jumps the ITC target when they have one), so a planted target counts as
followed only when a uop of a JALR at the planted PC carries it as ``pred_target`` with ``pred_taken``
set.

The map is checked against the ways that the design trained: every clean valid way that does not
carry a planted target must name, through its bank, row, tag and offset, a real transfer of its kind
and length in the code. A test that plants must find at least one such way and at most one contrary
way in four. Every uop is checked by the scoreboard throughout, and the watchdog
(``+watchdog_cycles``, 5000 in these tests) fails a unit that stops delivering.

The measurements take committed uops over cycles between two trace positions, and the rise of
``deliver_regs_decode_count`` and ``deliver_regs_cache_count`` over the same cycles, printed as
``measure:`` lines. The throughput and return-stack tests also count the back end's mispredict
redirects by transfer kind after their warm-up.

Prediction quality
~~~~~~~~~~~~~~~~~~

``predict_quality`` (``dv/tb/kh_quality_tests.sv``) checks that the trained predictors do their
documented work, with rename always ready, mispredict redirects 1 to 4 cycles late, commit latency
6, L1I latency 1 to 2 cycles and iTLB latency 1 cycle, both always ready. Periodic BIST runs as in
every test. ``predict_quality_bist_off`` runs the same program with ``+bist_off``, which turns
periodic BIST off at the start, because a BTB slice under test reads as misses and drops the
training writes to it, so that its figures show the predictors alone. Its program is one outer
loop of 400 rounds, and the first 100 rounds are the warm-up. A round runs, in order:

- a pattern branch whose direction follows ``11010010`` (round 0 first), repeating every 8 rounds,
- a loop of 6 passes and a loop of 8 passes, each closed by a backward branch,
- two selector branches whose directions step through 00, 01, 11, 10, one step a round,
- a jump to a block that holds only an indirect jump (``jalr x0, 0(x6)``), whose declared target is
  one of four, chosen by the two selector directions of the round,
- a chain of 48 taken transfers, each in its own window at its own offset (JAL, C.J, BNE and C.BNEZ
  in turn, the branches always taken), whose last jump goes back to the start of the round.

The program builder computes the global history that the design keeps once every branch has a BTB
way (one bit per executed conditional branch) and fails the test unless each branch's outcome
follows from its PC and the newest 44 history bits, the indirect jump's target follows from the
newest 15 bits, and the four target contexts fall into ITC rows that no other target shares
(``itc_index``). The outcomes are therefore within what tagged table 3 and the ITC can hold, and the
test asks the following of every measured site after the warm-up.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Predictor
     - Requirement
     - Reason for the bound
   * - Direction tables
     - Each of the five conditional branches is mispredicted in at most 5 % of its executions
     - With every outcome a function of 44 history bits, the tables reach zero mispredictions once
       each of the 8 round phases has an entry in table 3 or 4. The 5 % allow for aliasing in the
       512 rows. A bimodal table alone mispredicts at least every loop exit (1 in 6 and 1 in 8
       executions) and about half of the pattern and selector branches
   * - BTB
     - No decoder redirect whose source is one of the 30 jumps or 23 always-taken branches, and no
       mispredict at them
     - 53 transfers in 53 windows fit the 1024 sets of 4 ways. A JAL that misses in the BTB is
       corrected by the decoder and never by the back end, so the test watches the decoder redirects
       at the FTQ's documented inputs (``u_ftq.deliver_ftq_redirect_valid`` and
       ``deliver_ftq_redirect_source``). It requires at least one decoder redirect in the warm-up,
       so the probe is known to see them
   * - ITC
     - The indirect jump is mispredicted in at most 5 % of its executions
     - Its four contexts have their own ITC rows and a fixed target each, so a trained ITC predicts
       every execution. A BTB target alone is wrong in every round, because the target changes
       every round

Every uop is checked by the scoreboard throughout. The log prints a ``quality:`` line for each
branch and for the indirect jump, the totals of the jumps and the always-taken branches, the decoder
redirects before and after the warm-up and the uops per cycle after the warm-up, which is reported
and not compared.

The plusarg ``+quality_disable=btb``, ``tage`` or ``itc`` sticks the valid bit of every entry of that
array at zero through the RAM hooks (``stick_bit``), with the BTB and ITC bits that their backdoor
maps give and bits 14 and 30 of every tagged-table row. It is not used by the test list and serves to
show that each requirement can fail. You can pass it through the Makefile's ``SIM_FLAGS``, for
example ``make run-test TEST=predict_quality SIM_FLAGS=+quality_disable=tage``, and such a run
replaces the log and result of ``predict_quality`` in ``build/test``. The figures below are from
``make run-test TEST=predict_quality`` and from that command with ``btb``, ``tage`` and ``itc``, at
``999e491`` with seed 1:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - After the warm-up
     - Normal
     - BTB disabled
     - Tagged tables disabled
     - ITC disabled
   * - Pattern branch, mispredicted of 300
     - 0
     - 149
     - 223
     - 0
   * - Loop of 6 branch, of 1800
     - 0
     - 1500
     - 300
     - 0
   * - Loop of 8 branch, of 2400
     - 0
     - 2100
     - 300
     - 0
   * - Selector branches, of 300 each
     - 0 and 0
     - 150 and 150
     - 225 and 150
     - 0 and 0
   * - Indirect jump, of 300
     - 0
     - 300
     - 0
     - 300
   * - Decoder redirects at the 30 jumps (8100 executions)
     - 0
     - 8100
     - 0
     - 0
   * - Always-taken branches mispredicted, of 6900
     - 0
     - 6900
     - 0
     - 0
   * - Uops per cycle
     - 1.327
     - 0.125
     - 0.962
     - 1.219
   * - Verdict
     - Pass
     - Fail
     - Fail
     - Fail

Four rows of the mutant table name this test. In the run of ``make mutants`` on commit ``68d9006``
(``dv/mutants/README.rst``), the ITC row that inverts the reset (row 24) was killed by the
indirect-jump requirement (300 of 300 mispredicted), the BTB row that inverts the mismatch flag of a
maintenance read (row 36) by the pattern and loop requirements, and the row that inverts the bank
compare of a lookup in ``kh_maint_array`` (row 37) by the TAGE checker. Row 21 (a wider tag array in
P1) survives this test and is proved equivalent to the design (``dv/mutants/equivalence.rst``). Row
22 (a bimodal direction with ``||`` for ``&&``) is run by ``predict_bimodal`` below, because in this
test the tagged tables override the bimodal direction once they hold an entry for the context, and
every measured branch has a context that table 1 or a longer table learns during the warm-up.

Bimodal direction
~~~~~~~~~~~~~~~~~

``predict_bimodal`` (``dv/tb/kh_bimodal_tests.sv``) checks the bimodal table alone. One cycle after
reset it sticks the valid bit of every tagged-table entry at zero, as ``+quality_disable=tage`` does,
and it fails if any tagged table ever hits (``u_tage.tagged_hit_p2``), so every direction comes from
the bimodal counters. The knobs are those of ``predict_quality``. Its program is a loop of 400
rounds, and the first 100 are the warm-up. A round runs a branch that is taken only in the last round
of every 8, a branch in another window that is taken in every round but that one, and a chain of 40
taken jumps, one a window, back to the start of the round.

With a 2-bit saturating counter, the 7 majority outcomes of a period bring the counter to its strong
state, so the single minority outcome is mispredicted and moves the counter only to its weak state,
which still predicts the majority. The test therefore requires that, after the warm-up, each branch
is mispredicted at most once for every minority outcome (38 of 300 executions). The bound holds only
if each training write lands before the next lookup of the same branch, because the FTQ writes the
counter read at prediction plus or minus one. The chain of 40 jumps makes a round last about 90
cycles, far longer than the commit latency and the training path.

Row 22 of the mutant table (the bimodal direction with ``||`` for ``&&``) runs this test. Seed 1
gave 261 of 300 mispredicts at the branch taken 1 time in 8, against 38 for the design, in a run
recorded with commit ``a748725`` whose command was not recorded. In ``make mutants`` on commit
``68d9006`` the test killed the row on its mispredict bound (``dv/mutants/README.rst``).

Override pairs
~~~~~~~~~~~~~~

``override_tagged`` (``dv/tb/kh_override_tests.sv``) checks that a right uBTB guess whose direction
TAGE decided against the bimodal counter costs no override. The knobs are those of
``predict_quality``, and periodic BIST is off. Its program is a loop of 400 rounds, and the first
100 are the warm-up. A round runs one block with a conditional branch that is taken in every round
over one instruction, and a chain of 20 taken jumps, each in its own window, back to that block.
Every 8 cycles the testbench writes the branch's bimodal slot (slot 0 of ``bimodal_row`` of the
block's start) back to strongly not taken through the RAM backdoor whenever training has moved it.
The tagged tables therefore learn the taken direction while the bimodal counter keeps saying not
taken, and once a tagged table provides the direction the counter is no longer trained.

From that point the block's guess, which the uBTB learned from P3, is right, and P1's block differs
from it only through the bimodal direction. Without ``tagged_direction``, P1 overrides the guess and
P2 overrides back in every round, and the next block is written two cycles late (the P1 override's
bubble is one of the two that the P2 override squashes). With it, the pair happens once, when the
bit is learned. The test requires, after the warm-up:

- at least 250 lookups and 250 FTQ writes of the block, the bimodal counter read not taken and TAGE
  giving taken at every one of them, and no mispredict,
- no P1 override and no P2 override of the block, and therefore no P1-then-P2 pair,
- no cycle in which the pipeline moved and wrote no block between the block's write and the next
  write,

and at least one P1-then-P2 pair of the block during the warm-up, which shows that the stimulus
reached the disagreement. The log prints ``override:`` lines with these counts. Against the
prediction RTL from before commit ``f8b5c65``, which added ``tagged_direction``, the test failed
with 300 pairs, 300 overrides in each stage and 600 bubbles behind 300 writes of the block after
the warm-up. That run was recorded with commit ``7387e41``, and its command was not recorded.

Array protection
~~~~~~~~~~~~~~~~

The array protection tests (``dv/tb/kh_ecc_tests.sv``) upset the predictor arrays and the micro-op
cache through the backdoors that the unit documents give, and read the results through APB. The RAM
arrays are reached through ``kh_ram_registry.sv`` at their documented places, and the uBTB and return
stack entries (``u_bpu.u_ubtb.entry_q[i]`` and ``u_bpu.u_ras.entry_q[i]``) are read, changed in one
bit and written back whole from the testbench, without ``force``. Every upset is made at a falling
clock edge. The register offsets, array numbers, fault sources and severities are written into the
test module from the register map and the safety specification, not taken from the design's
package. The register accesses use ``read_register`` and ``write_register`` of the APB master, which
send every strobe and return ``PSLVERR``, and a test fails on any ``PSLVERR``. Each test reads ``ID``
first and then waits for ``STATUS.INIT_DONE``. ``WAY_COUNT`` loses one every 32,768 cycles, so its
fields are compared exactly only between two readings in the same period, and ``ecc_retire_count``
requires its rounds to end before the first decay.

Every array protection test runs with seed 1, as ``dv/tests/top_tests.txt`` lists it. The tests
watch the safety-manager port from their own module: every event taken (valid and ready
high) is counted by source and severity, and the cycle in which ``ifu_sm_safe_state`` rises is
recorded.

The four BTB tests run a loop of five windows (158 bytes at 0x00_8003_4420) closed by a backward
branch, whose BTB set (549, bank 1, row 137) lies in a slice that BIST reaches only after 40,000
cycles. A loop of more than two windows makes every pass read the branch's set from its bank, because
the reuse buffer holds only the two sets of the last lookup. The trace is extended by 100 passes at
a time while the test's steps run, and ends once they are done. After 3,000 committed uops and 4,000
cycles, the test finds the way that holds a clean entry for the branch (tag, offset and kind) and
upsets it. It then samples the way every cycle and takes the first value that differs from the upset
one as the scrub's write. ``SETTLE_CYCLES`` (600) later it reads the counters.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Upset
     - Bits of the way
   * - Double-bit error
     - Target bits 3 and 10 (way bits 24 and 31)
   * - Single-bit error
     - A target bit (way bit 24 + round in ``ecc_retire_count``), Hamming check bit 59, and the
       overall parity bit 63

The upset tests run a kernel and replay it, with a flush after each pass, until their episodes end.
An episode upsets one unit of one array where a recent block looked, chosen from the last 64 blocks
that P3 wrote (``bpu_ftq_write_valid_p3``, with the start PC of ``bpu_ftq_block_p3`` and
``bpu_ftq_meta_p3.ghist``) through the package hashes: the BTB set of the start PC, its bimodal row,
the tagged-table rows and the ITC row of the start PC and history, a valid uBTB entry whose tag a
recent block start carries (a bit below the tag, so the entry still matches), the return-stack entry
at ``pointer_q``, and a valid micro-op cache line of a recent block start (``kh_uop_cache_probe``).
The episode then reads ``ERROR_COUNT`` every 32 cycles for up to 3,000 cycles. An upset that is
counted is found. An upset that is not counted in that time is taken back if its unit still holds
it, and a uBTB entry is then left empty, because a valid entry that turned clean without a write
would fail the uBTB checker. ``SETTLE_CYCLES`` later the total of ``ERROR_COUNT`` must have grown by at most one, a found
upset must be counted as corrected for the BTB and as detected for every other array, and the sticky
bit of its array and severity must be set.

For the two flop arrays the test also decides from the documented ports when a report is due, sampled
at every falling edge while the upset is in place: for the return stack, the corrupted entry is at
``pointer_q`` while ``bpu_ras_update_valid_p2`` is high and ``bpu_ras_update_drop_p2`` and
``bpu_ras_repair_valid`` low (a valid P2 block moves into P3), and for the uBTB, a launched lookup (``bpu_ubtb_lookup_valid_p0``) carries the
corrupted entry's tag in ``bpu_ubtb_lookup_pc_p0[19:1]`` in a cycle without a P3 write that is not
dropped. An upset whose
report was due must be counted. The other arrays' reads depend on the reuse buffer, the port priority
and the offline rows, so their upsets are only measured.

The degraded-throughput test writes ``RETIRE`` with 0101 (ways 0 and 2) right after reset and
reads it back, and from then on upsets one random unit every 10,000 cycles, taking the arrays in turn
from a start that differs per kernel (0 for the convolution, 3 for FIR, 6 for quicksort and 9 for
Kalman), so that the four kernels together reach all eleven arrays. Its healthy twin (``ecc_healthy``)
runs the same passes with neither. Both replay the kernel for about 160,000 instructions at a commit
latency of 6, with the knobs of ``throughput_*``, and print a ``measure: ecc`` line over the passes after
the first. Over the same passes they print the cycle accounting of the kernel runs, labelled
``ecc mode=MODE kernel=NAME commit_latency=6``, and a ``window events:`` line. That line gives the uops
delivered from decode and from the micro-op cache, the BTB writes of the FTQ's training with its
dropped and forced writes, and the back end's mispredict redirects by transfer kind, with the
mispredicted branches that were taken counted apart. No probe counts BTB lookups that miss, so the
BTB writes and the decoder redirects stand in for them.

The plusargs ``+degraded_no_upsets`` and ``+degraded_no_retire`` run ``ecc_degraded`` with only the
retired ways or only the upsets. ``make build/throughput/KERNEL_retired.result`` and
``make build/throughput/KERNEL_upsets.result`` run them, and ``make throughput`` does not. A run
without the upsets fails when one is injected, and a run without the retired ways fails when
``RETIRE`` reads back other than 0.

Program generator
-----------------

``kh_prog_pkg`` writes code into the reference memory through its own copy of the page map and records
every instruction slot. Random code mixes every uncompressed class and every legal compressed form of
the three quadrants, with a chosen share of compressed instructions, control transfers and illegal
encodings. Direct transfers are then pointed at instruction starts within their reach, unconditional jumps
forward only so that jumps alone never form a loop, and every region ends with a jump back to its
start.

The committed path is a walk of the code with the reference decoder: a branch is taken at a declared
rate when its target lies in the region, a JAL always goes to its target, a call pushes its return
address, a return pops it (nine times in ten), and other indirect jumps and the handler after an
illegal instruction go to a random instruction start. Because the unit does not compute outcomes, any
declared outcome is a valid trace.

The kernel tests take the image, trace and entry PC that the kernel flow writes
(``+kernel=NAME`` reads ``NAME.hex``, ``NAME.trace`` and ``NAME.boot`` from ``+kernel_dir``, by default
``build/kernels``).

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Feature
     - Test
     - What it checks
   * - Real code
     - ``kernel_*``
     - The four kernels (int8 convolution, FIR, quicksort, Kalman filter) run to their exit call with
       moderate latencies and every uop matches the reference. The logs give each kernel's throughput
       and cache share, which are not compared with the targets because the latencies are random
   * - Loops and throughput
     - ``loops``
     - A long random program with branches taken 85 % of the time
   * - Every class and quadrant
     - ``isa``
     - Every uop class from ``OP_ALU`` to ``OP_FP_OP``, the four quadrants and the six transfer kinds
       are delivered and match the reference
   * - Illegal and reserved encodings
     - ``illegal``
     - A quarter of the code is illegal: each becomes a trap uop with the raw bits, at least 50 traps
   * - Garbage bytes
     - ``garbage_*``
     - Random bytes decode as the reference decodes them, including jumps out of the region
   * - Straddles
     - ``straddle``
     - A 32-bit instruction at every window end of six pages under translation with scattered
       physical pages. A transient uncorrectable status on a second half gives the normal uop after the
       window was read again, at a window end and at a page end. Persistent uncorrectable status,
       poison and an L1I access fault on the second half, and a page fault and an iTLB access fault on
       the second page, give a trap whose tval is the second half's address
   * - Poison
     - ``poison``
     - Persistent poison on 4 % of the chunks, repaired by the handler
   * - Access faults
     - ``access_fault``
     - L1I window access faults and iTLB access faults on pages, both returned and trapped
   * - Redirects at every offset
     - ``redirect_offsets``
     - Compressed and full-size branches, jumps, calls and indirect jumps at every halfword offset of a
       window, with landings at every offset; a mispredict at every offset and a flush target at every
       offset are required
   * - Rename backpressure
     - ``rename_backpressure``
     - Rename not ready half of the time, partly in bursts
   * - Rename backpressure by lane count, pattern and duty
     - ``rename_duty_*``
     - A kernel (conv_int8, FIR, quicksort) with the iTLB answering in 1 or 2 cycles and the L1I in
       1 to 3, both ready in 90 % of cycles, in seven phases by trace position. The first third of
       the trace, or up to half until each aim has had 4 stalls, holds stalls of 1 to 24 cycles
       (half of them 1 to 4) started when exactly 0 to 6 lanes are valid, in the cycle the sixth
       lane becomes valid and in the cycle the lanes empty, and holds that end in the cycle after 1
       to 6 or more lanes are valid. An aim that finds no match in 50 cycles gives way to another.
       The other phases share the rest of the trace: fixed runs of 1 low and 1 high, 1 and 2, 2 and
       1, 3 and 3, 1 and 5, and 6 and 1, forty of each in turn, then random stall lengths at 10, 30,
       50, 70 and 90 % of cycles not ready. Every uop is checked by the scoreboard and the held lanes
       by the port monitor, and the ready inputs are inverted inside every cycle (``+flip_ready``).
       Fails unless rename was not ready with each of 1 to 6 lanes valid, a stall started with each
       of 0 to 6 lanes valid, a stall of each length from 1 to 24 ended, a stall started in a fill
       and in an empty cycle, each hold ended at its count, lanes were added behind a held lane, a
       redirect came over held lanes, and each duty phase ran 500 cycles or more within 5 points of
       its share. The log gives the lanes shown after a release that took six, which is what the
       delivery queue held behind them. FIR rarely shows 1 to 3 lanes while rename is ready (5 and
       4 stall starts with 1 and 2 lanes at seed 1), so its margin on those requirements is small
   * - Reset
     - ``reset_mid``
     - Three resets at random times while requests and uops are in flight, then a full run
   * - First cycle after reset
     - ``reset_first_cycle``
     - A flush, ready on the iTLB and L1I, an eviction notice and an APB read in the first cycle
       after reset, with a boot PC that is never followed
   * - Target faults
     - ``target_fault``
     - Flushes with ``TARGET_FAULT_ACCESS`` and ``TARGET_FAULT_PAGE`` give one trap uop at the
       target with tval equal to the target, both kinds required
   * - APB and safety manager
     - ``apb_safety``
     - Frequent APB accesses and safe-state pin toggles during a run, answered as specified
   * - Random start state
     - ``random_start_*``
     - A random program and knobs from a random start state of ``kh_ifu``; the test fails if the
       block's outputs are unknown before the first reset, that is when the start state was not applied
   * - Everything mixed
     - ``random_*``
     - Random latencies, backpressure, commit latency, flushes, flush pairs, target faults, evictions,
       APB traffic and pin toggles, bare or paged code of 8 to 32 KiB, and every repairable fault kind
   * - Straddle at a window end through the micro-op cache
     - ``ucache_r1_straddle_loop``
     - A loop whose first window ends with a 32-bit load straddling into the next 64-byte line, 120
       passes. The loop starts at halfword 10 to 14, so its first line ends with the load and each
       lookup of the loop reads the continuation line as its second line (a third line is never
       read). The log gives each phase's counters. Passes 1 and 2 come from decode. The cache counter
       must rise over passes 3 to 40. After pass 40 an eviction notice for the continuation line
       rewrites the load's upper half and the instructions after it, followed by a flush without
       ``cache_flush``. After pass 80 one bit of the cached continuation line is flipped, and the
       detected-error count must rise within 3000 cycles. Every uop is checked throughout
   * - Valid flop upset after a flush
     - ``ucache_r6_valid_flip``
     - A hot loop is rewritten and flushed with ``cache_flush``. In the second cycle after the
       redirect one of the two valid flops of the line that held the loop entry is set to 1 (not in
       the first, where the cache's checker asserts that every valid flop is clear). No old uop may
       be delivered, and the detected-error count must rise by exactly one
   * - Errors in lines and tags
     - ``ucache_r7_line_errors``, ``ucache_r7_line_errors_2``
     - 48 backdoor injections into the two lines of a hot straddle loop, laid out as in
       ``ucache_r1_straddle_loop``, and, every third one, into their tags: 1, 2 or 3 random bits or
       a burst of 2 to 24 adjacent bits. Every injection must raise the detected-error count within
       3000 cycles, and no wrong uop may be delivered
   * - FENCE.I during a fill
     - ``ucache_flush_during_fill``
     - Dense loops run in rounds. After 30 % of the L1I answers, once the decode path delivers that
       window, a flush with ``cache_flush`` follows 0 to 3 cycles later and rewrites half of the
       window's line; at least 10 such flushes
   * - Eviction racing a fill
     - ``ucache_evict_during_fill``
     - As ``ucache_flush_during_fill``, but with an eviction notice for the line being delivered
       that rewrites 60 % of its instructions, then a flush without ``cache_flush`` 0 to 30 cycles
       later; at least 10 notices
   * - Blocks longer than a line
     - ``ucache_long_blocks``
     - 18 loops of 1 to 3 windows holding 7 to 16 uops each (every count laid out), run 3 to 12 times
       in four rounds; the cache must deliver uops
   * - Hot loop from the micro-op cache
     - ``hot_loop_100_*``
     - 100 straight instructions from 0x8000_0000, 8 of them compressed at slots drawn from the seed
       with at most 9 in a window, a BNE at 0x8000_0180 taken in 4,999 passes of 5,000 and a JAL
       back. iTLB latency 2 and L1I latency 3, both always ready, rename always ready and commit 2 to
       8 cycles after delivery. The loop runs from reset and again after each of three flushes to
       0x8000_0000 with ``cache_flush``. In each run, at least 85 % of the uops counted by
       ``DECODE_UOPS`` and ``CACHE_UOPS`` (read over APB) in the 3,000 cycles after a warm-up of
       2,000 cycles must come from the micro-op cache. Every uop is checked by the reference model
   * - Path switches with redirects in flight
     - ``ucache_path_switch``
     - The ``loops`` program with random flushes, and a flush at 20 % of the path switches; switches
       in both directions and back-end redirects within 8 cycles of a switch in both directions are
       required
   * - PC bit 39
     - ``high_address``
     - The same loop shape at 0x00_8000_0200 and, with other operand fields, at 0x80_8000_0200, left
       through a JALR to the other copy, 12 rounds with translation off. A cache hit across the two or
       an address without bit 39 gives wrong uops; iTLB and L1I requests with bit 39 set are required
   * - Cache traffic mixed
     - ``ucache_random_*``
     - Hot loops run from the micro-op cache while random events clear, evict and rewrite their
       lines. The seed picks one of two programs. The first has 4 to 8 loops of random code, 24 to
       120 bytes each, entered at any halfword, bare or paged, with forward branches that fall
       through and an illegal instruction after some back edges. Its loops run 6 to 30 passes in turn
       until the trace holds 5,000 instructions. The second is the dense loops of
       ``ucache_long_blocks``, run 6 to 14 passes in two rounds. The ``random`` knobs and faults
       apply, except that random flushes (0 to 2 a thousand uops), target faults (0 or 1 a thousand
       uops) and notices for random lines (0 or 1 % of cycles) are drawn rarer. Three kinds of event
       are added: notices with rewritten bytes for the line at the next expected PC (1 or 2 a
       thousand cycles, then a pause of 100 to 300 cycles), flushes with ``cache_flush`` that rewrite
       a window just delivered by decode (1 to 6 a thousand L1I answers, 200 to 600 cycles apart),
       and flushes at 0 to 10 % of the path switches (200 to 600 cycles apart). The safe-state pin
       and background APB writes to ``CONTROL`` and ``SAFE_CONTROL`` are held back until 90 % of
       the trace has committed. Up to that point, at least 30 % of the uops counted by
       ``DECODE_UOPS`` and ``CACHE_UOPS`` must come from the micro-op cache, and path switches in
       both directions are required
   * - Loops that the micro-op cache holds
     - ``loop_shape_compressed_*``, ``loop_shape_nest_*``
     - Four rounds, each a loop placed at a new address after a flush with ``cache_flush``: 120
       instructions of which 72 are compressed, or a 24-instruction loop inside a 40-instruction
       one. Each loop ends in a BNE that falls through every 20 to 50 passes to a JAL back (the
       inner loop's BNE after 3 to 8 passes), with iTLB latency 2, L1I latency 3, rename always
       ready and commit 2 to 8 cycles after delivery. ``DECODE_UOPS`` and ``CACHE_UOPS``, read over
       APB for 3,000 cycles after a 2,000-cycle warm-up, must give at least 85 % from the cache in
       every round
   * - Hot loop after detected code errors
     - ``loop_shape_errors_*``
     - As the loops above, with 80 full-size instructions from a window base. Once the loop runs
       from the cache, eight of its lines get a detected upset in the same cycle: the first line of
       its second window and the line after the first line in its second to eighth windows, three
       in the tag and five in the line. Every upset must be detected, and the warm-up starts after
       the detections. The BNE is taken on every pass from the upsets to the end of the round,
       because the redirect of an exit lets the fill write the line that it drops on every pass in
       between. On the RTL of ``0130da0``, before the fill skipped present lines and the router used
       ``next_base_line``, ``loop_shape_errors_1`` gives 27.4 % to 27.6 % in its four rounds and
       ``loop_shape_errors_2`` gives 27.6 %, 100.0 %, 100.0 % and 27.4 %, while the design at
       ``faa5cb2`` gives 100.0 % in every round (``make run-test`` at ``faa5cb2``, in a copy of the
       tree with ``rtl/`` from ``0130da0`` for the older RTL). With exits, and for loops that start
       inside a window, the older RTL recovered in most rounds of probe runs, so the test does not
       cover those cases (known issue ``loop_shape_errors_scope``)
   * - Stale line at the window after a straddler
     - ``cache_review_u1_*``
     - A loop from 0x800C_0100 whose second window ends with a full-size straddler at W-2. Its upper
       half is a compressed instruction, and one jump from the entry to W fills a line tagged W,
       halfword 0, which must be valid after 10 passes. The line of the window's seventh uop is then
       cleared through the valid flops. In passes 14 to 60 the L1I may read the straddler's window at most twice, because
       every decoder redirect to W-2 reads it again, and the last 20 passes need 85 % from the cache
   * - Continuation line that loses its fill queue place
     - ``cache_review_u2_*``
     - Block C of seven full-size instructions at 0x800C_0100 jumps to block A at 0x800C_0124, whose
       seven full-size instructions end at a jump back at 0x800C_0140. After 10 passes C's second
       line M at 0x800C_0118 is cleared. After 20 more passes M must be valid again (backdoor tag
       check), or the last 10 passes must give at least 85 % from the cache
   * - Window ends that straddle up to the back edge
     - ``cache_review_u3_*``
     - A window of full-size code, then window B of 14 uops (11 compressed) ending with a straddler
       at halfword 15, three windows entered at halfword 1 that also end with a straddler, and a
       BNE back. Passes 20 to 50 must give at least 85 % from the cache
   * - Short second line in the next window
     - ``cache_limit_next_window_*``
     - A loop from 0x8010_0118 (halfword 12) whose head line of 3 uops ends with a straddler, then a
       BNE at halfword 3 of the next window, which is also the back edge of an inner loop from
       halfword 1 there, and a JAL back at halfword 5. The inner loop runs 300 trips through the
       init sweep, the loop runs 10 passes, and the inner loop 20 trips, on the second of which the
       line at 0x8010_0122 is cleared through the valid flops. On the last trip the head line and a
       short line of 2 uops at 0x8010_0122 must be valid. Passes 50 to 150 of the loop that
       follows must give at least 85 % from the cache (``DECODE_UOPS`` and ``CACHE_UOPS`` over APB)
   * - Line cut short before a trap uop
     - ``cache_limit_trap_line_*``
     - A loop of 14 full-size instructions from 0x8010_0208 whose sixth, the last of its first
       window, is illegal. Every pass traps, and the back-end model flushes to the next instruction
       without ``cache_flush``. ``STATUS.INIT_DONE`` must be set at pass 50, every pass must trap
       once, and passes 50 to 150 must give at least 85 % from the cache, which leaves room for
       the trap uop, the one uop of a pass that decode must deliver
   * - Lost line at a short line in the next window
     - ``cache_limit_line_error_*``, ``cache_limit_tag_error_*``
     - The loop of ``cache_limit_next_window`` at a window W drawn from 1,024 windows, with random
       ALU instructions, iTLB latency 2, L1I latency 3, rename always ready and commit 2 to 8 cycles
       after delivery. The program enters W at its base and runs six full-size ALU instructions once
       before it falls into the loop at W+0x18. Their line takes way 0 of W's set, so the head line,
       which continues it, is placed in data bank 1, and the line of 3 uops at W+0x22 in bank 0.
       The path is extended as the test runs. The loop runs with the BNE never taken until
       ``STATUS.INIT_DONE`` is set and a poll interval of 200 cycles takes no uop from decode. The
       BNE is then taken for 500 cycles. ``cache_limit_line_error`` then flips one random bit in every
       row of the data bank that holds the line at W+0x22 (``flip_bit`` of the RAM model), and
       ``cache_limit_tag_error`` one random bit of that line's tag entry, at the set and way read from
       the tag entries. A detected event from source 10 (line) or 9 (tag) must follow within 100
       cycles, with one line counted in error. After 1,500 more cycles the head line of 3 uops and a
       line of 2 uops to halfword 5 at W+0x22 must be valid in different data banks, as read from the
       tag entries and valid flops, and the BNE is never taken again. ``DECODE_UOPS`` and
       ``CACHE_UOPS`` over 3,000 cycles from 2,000 and from 15,000 cycles after the exit must give at
       least 85 % from the cache in both windows
   * - Lost line at a short first line
     - ``cache_limit_first_line_*``
     - As ``cache_limit_line_error``, with a head of six full-size instructions from halfword 5 of
       W, so that the head's block ends at the window end with the straddler and the next block
       enters W+1 at halfword 1, where the line of 2 uops left by the inner loop is its first line
   * - Two stale lines behind straddlers in one loop
     - ``no_follow_two_stale_1``
     - A loop from 0x800E_0100 in which windows A and E end with a full-size straddler whose upper
       half is a compressed instruction, and windows B and C behind them are entered at halfword 1.
       The entry jumps to C's base and falls through the back edge once to a jump to B's base, so
       lines tagged at halfword 0 of B and of C are filled, and both must be valid after 10 passes.
       A line of A and one of E are then cleared through the valid flops. In passes 14 to 60 the L1I
       may read A's window and E's window at most twice each, and the last 20 passes need 85 % from
       the cache
   * - Bogus BTB entries in real code
     - ``btb_bogus_kernel_*``
     - Each kernel runs while bogus entries of the first four kinds, and 2-byte jumps at halfword 15
       where the layout allows, are planted every 50 to 400 cycles from the 500th committed uop on,
       in the window of the next expected PC, the window after it and the window of the next JALR on
       the committed path (another JALR kind). A plant at a JALR clears the lower
       ways of its sets that hold an entry at the same position, because the lowest way there is the
       one predicted and an older plant would hide it. The trace is replayed until 60 planting
       rounds have run. Every uop must match the reference, the unit must never stop delivering, at
       least 60 rounds must run, and every kind must be planted, at least 20 entries in all, with a
       planted target followed by a JALR at least once
   * - Bogus BTB entries in random code
     - ``btb_bogus_random_*``
     - As ``btb_bogus_kernel_*`` on an 8 KiB random program with branches taken 70 % of the time
   * - BTB cancel and replay
     - ``btb_ecc_replay``
     - The fir kernel runs while single-bit and double-bit flips are made in BTB ways that hit, with
       no flip allowed to take a way to retirement. The trace is replayed until at least 10 flips of
       each kind have run. Every uop must match the reference, P2 must cancel blocks for a BTB error
       and write their replays into the FTQ, no way may retire and the unit must stay out of safe
       state
   * - 2-byte jump at a straddle
     - ``btb_straddle_jump``
     - A loop of eight windows, each ending with a 32-bit instruction at halfword 15, 900 passes. Every
       50 to 400 cycles each window gets a planted 2-byte jump at halfword 15, or one time in four a
       not-taken second branch pair. The unit must deliver every instruction and never loop; at least
       20 jumps must be planted
   * - 2-byte jump at a straddle to itself
     - ``btb_straddle_self``
     - As ``btb_straddle_jump`` with ``+straddle_self``, which aims every planted jump at the
       straddler itself, so blocks that hold only the straddler's first half follow one another
   * - Return stack
     - ``ras_leaf_calls``
     - A loop of 200 rounds with 12 call sites that call straight into one-block leaves (some twice in
       a row, links x1 and x5, 16-bit and 32-bit returns) and nested chains of depth 2 to 5. After 10
       rounds of warm-up no return may be mispredicted, and more than 100 returns must commit
   * - Trained predictors
     - ``predict_quality``
     - 400 rounds of a pattern branch of period 8, loops of 6 and 8 passes, two selector branches, an
       indirect jump with four targets chosen by the selectors and a chain of 48 taken direct
       transfers. After 100 rounds of warm-up each conditional branch and the indirect jump is
       mispredicted in at most 5 % of its executions, and no taken direct transfer needs a decoder
       redirect or is mispredicted (see Prediction quality)
   * - Bimodal table
     - ``predict_bimodal``
     - With the tagged tables disabled, 400 rounds of a branch taken 1 time in 8, a branch taken 7
       times in 8 and a chain of 40 taken jumps. After 100 rounds of warm-up each branch is
       mispredicted at most once for every minority outcome (see Bimodal direction)
   * - Override pairs
     - ``override_tagged``
     - 400 rounds of a block whose always-taken branch has its bimodal counter held at not taken,
       and a chain of 20 taken jumps. After 100 rounds of warm-up the block is never overridden and
       no bubble follows it (see Override pairs)
   * - Short loops at every offset
     - ``loop7_offsets``
     - A loop of 7 uops in 22 bytes (three 16-bit and three 32-bit instructions and a backward branch)
       at each of the 16 start offsets of a window, 300 passes each, with rename always ready. The
       log gives uops per cycle over passes 100 to 290 of each offset. Only correctness is checked.
       The specification gives 6 uops a cycle to a loop of up to 32 bytes and 6 or more uops with
       perfect prediction, which the loop misses at start halfwords 7 to 15 (known issue
       ``loop7_rate``)
   * - One block a pass for loops ending in the next window
     - ``review_loop7_blocks``, ``review_loop7_second_half``
     - The loop of ``loop7_offsets`` at start halfwords 0 to 15 (4-byte branch), and at halfwords 8
       to 15 with a 2-byte branch and four 32-bit instructions, so that the branch lies in the next
       window from halfword 7 or 8 on. Every loop runs 100 passes, then 300 passes each are
       measured in a second round. Over passes 100 to 200 of each loop, every block that P3 writes
       from the loop's windows must start at the head and end taken at the branch, with at least 60
       such blocks
   * - Return behind a tagged not-taken branch
     - ``review_return_defer``
     - A function of one block (a never-taken conditional branch and a return) is called twice from
       one site, repeated by a branch after the return, and then once from a second site, so the
       block's uBTB guess is right on the second call and the return-stack top differs from the BTB
       target on some returns. The branch's bimodal counter is held at strongly taken by backdoor, so
       only the tagged tables can give not taken. After 100 of 400 rounds no back-end mispredict is
       allowed at the branch, at the return or elsewhere except at the repeating branch, and every
       uop is checked by the reference model. The log gives the P1 and P2 overrides; whether P1
       left a block's direction to P2 is not observed
   * - BTB way seen from a window 16 KB away
     - ``review_btb_alias``
     - A jump at halfword 12 to a target off the path is kept planted in the set and with the tag of
       window 0x00_8001_41c0 as its first half reads it. Blocks starting at that window must follow
       the way at least once, and no block starting in the second half of window 0x00_8001_81c0
       (which holds a plain instruction at halfword 12) may predict the transfer
   * - RETIRE changes during training bursts
     - ``review_train_retire``
     - Eight jumps in two windows of one BTB set, so that every pass allocates. Commit is stalled
       for 60 cycles every 200, so that the stalled entries train in consecutive cycles when it
       resumes, and RETIRE is written with 0 to 2 ways 0 to 12 cycles after each release. Every BTB
       write the array takes is compared with the row it replaces: a way retired by every RETIRE
       value of the last 200 cycles must keep its content, and a way that the previous write of the
       set changed must not go back to its content before that write. The round-robin way steps
       past the way just allocated while at most two ways are retired, so only a write formed on
       an older copy of the row can do that
   * - Training queue held full
     - ``review_train_queue_full``
     - The program of ``review_train_retire`` without RETIRE writes, plus six filler windows whose
       planted jumps are cleared on every pass and a one-block loop that reads the bank of the
       allocating set on every lookup. The same follow check runs, and a write dropped on a full
       BTB queue is required
   * - Commit burst into one BTB bank
     - ``train_queue_burst``, ``train_queue_burst_short``
     - Twenty rounds, each a chain of 12 one-window blocks (5 with ``+short_chain``) in sets of BTB bank 0 that no earlier
       round used, each ending in a jump to the next, so that every jump is found by a decoder
       redirect. A loop of two blocks in bank 0 follows, whose lookups read the bank in every
       cycle, and leaves through an indirect jump to the next round. Commit is held while the chain
       fills the FTQ and then released in one burst. 300 cycles after the release, every chain jump
       that a decoder redirect found (source valid, no retry, no back-end redirect in that cycle)
       must be in its set, unless as many BTB writes were dropped on a full queue in the burst. A
       write dropped on a full BTB queue is required. Only the short chain fits the FTQ while commit
       is held, so that the loop runs through the whole burst. Each round uses new windows, so the
       relearning of a dropped allocation at the next redirect at its jump is not checked
   * - BTB sets under BIST slices
     - ``btb_set_ways_1`` to ``btb_set_ways_4``
     - 6 KB of code at 0x00_8000_0000, 35 % of it compressed and one instruction in five a transfer:
       loop branches of 2 to 5 trips, forward branches that are always, never or randomly taken,
       forward jumps and calls, returns, indirect jumps and indirect calls. The other instructions
       are legal and are neither system nor CSR instructions. Rename is always ready, commit comes 2
       to 8 cycles after delivery and mispredict redirects 1 to 20 cycles after it. After the init
       sweep ``SLICE_INTERVAL`` is written with 1,024, so that forced BIST operations take BTB banks
       from lookups once the first slot at the reset interval has opened. Six rounds follow, each
       9,000 cycles with BIST enabled and 3,000 with ``BIST_CONTROL.ENABLE`` clear, after which
       ``STATUS.BIST_RUNNING`` must be low and every row of the four BTB banks is read by
       ``peek``. Every way must hold a clean code, and every valid way must belong to its set: some
       window of the code whose first-half or second-half set is the way's set must have the way's
       tag and, at the way's halfword, a transfer of the way's length and of the kind that the
       reference decode gives, with the way's target when the transfer is direct. The windows,
       transfers and targets come from the generated program. Each read must find valid ways, and a
       way that fails is printed with the transfer of another set that it matches, if any
   * - Every BTB way retired
     - ``retire_all_ways_401`` to ``retire_all_ways_403``
     - Random code with many taken branches and jumps, shaped by the seed. Periodic BIST is switched
       off, ``RETIRE`` is written with 0xF after the init sweep, and 200 cycles later every BTB row is
       saved by backdoor. For 6,000 cycles no row may change, at least 1,000 uops and 100 taken
       transfers must commit, and ``ERROR_STATUS`` must stay zero, so no scrub was due. ``RETIRE`` is
       then written with 0, and training must allocate a way within 4,000 cycles
   * - Last active way retired under traffic
     - ``retire_inflight_411``
     - The code of ``retire_all_ways``. ``RETIRE`` is written with 0x7 after the init sweep, so way 3
       takes every allocation, and then 40 times with 0xF for 60 cycles and back to 0x7 after 100 to
       200 cycles. Every BTB write that the array takes is compared by backdoor with the row it
       replaces, against the retire mask at the array in that cycle. No write may allocate a retired
       way, and at least 100 allocations of way 3 while it is active are required. The test fails on
       the known issue ``retire_inflight_411``: a write formed before way 3 was retired still reaches
       the array after it
   * - Redirect latency
     - ``redirect_latency``
     - A ring of 10 stages in 1,280 bytes, with the iTLB and L1I at latency 1 and rename always
       ready. Eight stages land on compressed instructions at halfwords 0, 3, 8 and 15. The last two
       land on a 32-bit instruction at halfword 15, which straddles into the next window. The random
       branch of every stage but the last falls through to an instruction of the same size and
       halfword as the next stage's landing, so four straddlers are targets. The test asks for a
       flush whenever the oldest uncommitted instruction is a landing, at most every 150 cycles, and
       one flush in four also empties the micro-op cache. For every back-end and decoder redirect
       the cycle probe counts the cycles from the redirect cycle to the cycle in which rename takes
       the target's uop, and notes whether that uop came from the micro-op cache or the decode path.
       The test prints each figure by kind, offset and path, with the straddlers apart. It needs a
       micro-op cache hit for a mispredict and a flush at each of the four halfwords and at a
       straddler, and at least 4 mispredicts or flushes to a straddler through the decode path. It
       fails when a hit took longer than ``+latency_bound`` (8, the figure of
       ``doc/units/bpu_ftq.rst``, Redirect refill). No target is set for the other figures, so they
       are checked only when a bound is given: ``+decoder_latency_bound`` for decoder redirects,
       ``+decode_latency_bound`` for mispredicts and flushes through the decode path, and
       ``+straddle_latency_bound`` for those to a straddler. Every uop is checked by the reference
       model
   * - Restart with a nearly full FTQ
     - ``restart_ftq_full``
     - A chain of 8 stages, each falling through into the next landing and branching over it, whose
       branches all take the round's outcome, not taken in one round of four, with commit latency 40
       and rename always ready. Fails unless a mispredict keeps 11 or more FTQ entries, a block of the
       refill waits for the full FTQ and P2 overrides a block of the refill
   * - Restart with target faults
     - ``restart_target_fault``
     - The first 8 stages of the latency test's ring with 60 in 1000 redirects carrying a target
       fault. Fails unless a back-end redirect with a target fault was seen. The FTQ checker
       requires that none of them asks for an early lookup
   * - Restart into a cached loop
     - ``restart_cached_loop``
     - A one-block loop of 9 compressed instructions and a backward branch at halfword 12, taken in
       97 % of passes, entered by flushes. After three flushes, no decoder redirect may name a uop in
       the loop's window, and a block predicted taken must have been routed against the early lookup
   * - Redirects into cached loops
     - ``redirect_cached_*``
     - Four loops of 6 to 22 plain instructions at drawn halfword offsets, each closed by a backward
       branch whose fall-through jumps to the next loop, visited in turn for 1 to 12 passes, so that
       exits and re-entries mispredict to the loop start and to the jump. Directed flushes without
       ``cache_flush`` go to a landing (a loop start, a jump or one of two body instructions) that
       waits to commit and is not committed at the next edge, either within 8 cycles of the last
       back-end redirect or at least 20 cycles after the last flush, and only after something has
       committed since the last flush. Flush pairs and target faults
       whose handler returns without ``cache_flush`` come in as well, with rename stalls in 15 % of
       cycles. A flush frees every FTQ entry, so its first block finds the FTQ empty. For each
       redirect the cycle probe tells whether the target's uop came from the micro-op cache. Fails
       unless 40 flushes and 40 mispredicts had their target from the cache, 10 of them within 8
       cycles of the previous redirect, at 4 or more halfword offsets, with 5 or more flush pairs
   * - Restart while rename stalls
     - ``restart_rename_stall``
     - The first 8 stages of the latency test's ring, with a rename stall starting in 20 % of the
       cycles in which rename is ready and 60 % of the stalls lasting 5 to 40 cycles more. Fails
       unless rename stalled 20 cycles or more while blocks streamed to the router and a first block
       was routed early during a stall
   * - Cancel of the first block after a restart (L6)
     - ``restart_cancel``
     - The first 8 stages of the latency test's ring with directed flushes to its landings, each
       with one bit flipped in a way of the landing's BTB set that holds no entry for the landing's
       window. Fails unless three or more first blocks after a back-end restart are cancelled in P2
       and their replays are routed against the early lookup, or when a decoder redirect names the
       replay's windows within 100 cycles of the cancel
   * - Cancel of a first block with a target fault (S6)
     - ``restart_cancel_fault``
     - The first 8 stages of the latency test's ring with 60 in 1000 redirects carrying a target
       fault, and in the cycle of each such redirect one bit flipped in a way of the target's BTB
       set that holds no entry for its window. Fails unless three or more faulting first blocks are
       cancelled in P2, and the back end's model fails the run when the trap uop at a target does
       not come
   * - Restart that keeps 14 FTQ entries (L1, L7)
     - ``restart_keep14``
     - A chain of 8 one-window stages, each ending in a branch over the next, whose branches all take
       the round's outcome, drawn at random, with commit latency 120 and rename always ready. The
       restart after a mispredict at the start of a round lands on a block that holds the next
       branch, which the tagged tables override in P2. Fails unless such an override follows a
       mispredict that keeps 14 or more entries and such a first block waits in P3 for the full FTQ
   * - Kernel throughput
     - ``throughput_*``
     - One kernel with rename always ready, mispredict redirects 1 to 20 cycles late, commit latency
       6, L1I latency 1 to 2 cycles and iTLB latency 1 cycle, both always ready. The log gives uops per
       cycle and the cache share after a warm-up of the first quarter of the trace, the
       mispredicts by kind, the FTQ's training counters after the warm-up and since reset, and the
       cycle accounting of the measured span. Only correctness is checked
   * - Commit latency
     - ``commit_sweep_*``
     - As ``throughput_quicksort`` at a commit latency of 2, 4, 7, 10, 14 and 20 cycles
   * - Double-bit BTB error
     - ``ecc_btb_double``
     - Two target bits of the way that holds the loop branch are flipped. The first write to the way
       must be the scrub's zero, within 4,000 cycles. ``ERROR_COUNT`` must read corrected 0 and
       detected 1, ``ERROR_STATUS_0`` exactly its BTB detected bit and ``ERROR_STATUS_1`` zero,
       ``WAY_COUNT`` zero, the way's ``UNCORRECTABLE`` record valid with the set, ``RETIRE`` zero,
       exactly one event (BTB, detected) and ``ifu_sm_fault_pending`` high. The unit must not enter
       safe state, and every uop must match the reference, so no corrupt target reaches rename
   * - Single-bit BTB error
     - ``ecc_btb_single``
     - Three single-bit errors in the way of the loop branch: a target bit, a Hamming check bit and
       the overall parity bit. After each, the first write to the way must restore the original code,
       ``ERROR_COUNT.CORRECTED`` must grow by one and ``DETECTED`` hold, and only the way's
       ``WAY_COUNT`` field must grow, by one. At the end only the BTB corrected bit is sticky, one
       event (BTB, corrected) was sent, ``ifu_sm_fault_pending`` is low (corrected errors are not in
       ``PENDING_ENABLE``'s reset value) and no way is retired
   * - Retirement by count
     - ``ecc_retire_count``
     - ``WAY_LIMIT`` is written with 3, and three corrected errors are made in the way of the loop
       branch. ``RETIRE`` must stay zero after the first two and read that way alone after the third,
       with one event (BTB, retired) and the sticky bit. The branch must then be trained into another
       way within 20,000 cycles, and an upset in the retired way must leave ``ERROR_COUNT`` and
       ``WAY_COUNT`` unchanged. No safe state
   * - Retirement by repeated uncorrectable errors and the limit
     - ``ecc_retire_repeat``
     - ``RETIRE_LIMIT`` is written with 1. A double-bit error in the branch's way records the set in
       ``UNCORRECTABLE`` and retires nothing. A second one in the same way and set retires it (one
       event (BTB, retired), no safe state). A double-bit error in the next way at the same set
       records it, and a second one there is a retirement beyond the limit: ``ifu_sm_safe_state`` must
       rise within 4,000 cycles, ``SAFE_STATUS`` must show safe state, source 12 (retirement limit)
       and one entry, ``STATUS.SAFE_STATE`` must be set, ``RETIRE`` must still name the first way
       only, ``DETECTED`` must be 4, and the retirement-limit fatal bit and one event (retirement
       limit, fatal) must be seen. The run goes on for 3,000 uops in safe state, each checked
   * - Upsets in every array
     - ``ecc_upsets_*``
     - Each kernel, replayed, with three rounds of one upset episode in each of the eleven arrays
       (see Array protection). Every uop must match the reference, no upset may be counted twice, a
       found upset must be counted with its severity and sticky bit, every upset in the uBTB or the
       return stack whose report the port rules make due must be counted, an upset in each array must be found at least once, the final
       ``ERROR_COUNT`` total must equal the number of upsets found, every sticky bit that is set must
       have sent exactly one event and no event may come without its sticky bit, and the unit must
       stay out of safe state
   * - Degraded throughput
     - ``ecc_degraded_*``
     - Each kernel with two BTB ways retired and one upset every 10,000 cycles (see Array protection).
       The test fails on a wrong uop, the watchdog or the cycle limit, when ``RETIRE`` does not read
       back the written ways without ``PSLVERR``, or when no upset was injected, and its throughput is
       compared in ``make throughput``

Every test also runs the port monitor, the APB and safety-manager checks, the scoreboard and the
watchdog.

Cache share floor of the mixed cache traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ucache_random`` must reach the micro-op cache in every seed, or its flushes, notices and rewritten
code meet only the decode path. The floor of 30 % is set from the stimulus. A loop that runs 6 or
more passes needs decode for its first pass and for about one pass after each event that clears or
blocks its lines, such as a flush with ``cache_flush``, a trap or a notice for its set pair. The
drawn rates give some tens of such events in a run of about 5,000 instructions, and the fill's known
limits keep some blocks on decode in every pass (see the micro-op cache's Known limits). A floor
well below the share of an undisturbed loop therefore leaves room for a dense draw of events, and a
run that falls under it has lost its hot loops or its events have become too frequent.

The safe-state pin and the background writes to ``CONTROL`` and ``SAFE_CONTROL`` wait for the last
tenth of the trace, because this test never writes ``REENABLE`` or sets ``UCACHE_ENABLE`` again, so
safe state or a cleared enable would keep the cache out of use until the end of the run. The share
is taken from the counters when the late phase starts.

Throughput report
~~~~~~~~~~~~~~~~~

``make throughput`` runs the ``throughput`` test on the four kernels at a commit latency of 6 cycles
and at 2, 4, 7, 10, 14 and 20 cycles, and ``scripts/throughput_report.py`` writes
``build/throughput/report.txt``: uops per cycle and the cache share of each kernel and of the four
together (the sums of committed uops and of cycles), a table of the sweep, the mispredicts by
kind, and for every run the rise of the FTQ's training counters after the warm-up and since reset.
These are ``queue_drop_count`` of each training queue under ``u_ftq.u_train`` (``u_btb.u_btb_queue``,
``u_bimodal_queue``, ``g_tage_queue[0].u_tage_queue`` to ``g_tage_queue[3].u_tage_queue`` and
``u_itc_queue``) and ``u_ftq.u_train.u_btb.btb_force_count``. A run whose log lacks the counter
lines fails the report. The specification sets the targets at 4.0 uops a cycle and 85 % of uops from
the micro-op cache, and the report says for each whether it was met or missed. The figures are not
compared in CI. The target fails only when a run fails, a figure is missing from a log, or a run's
cycle classes are missing or do not add up to its measured cycles.

The cycle accounting comes from ``kh_cycle_probe``, which the testbench instantiates beside the
scoreboard. The back end hands it, every cycle, the number of correct-path uops that rename took,
and the probe reads internal nets of ``kh_bpu``, ``kh_ftq``, ``kh_fetch`` and ``kh_deliver`` to
find out why a cycle had fewer. It checks nothing. Each measured cycle falls in exactly one class.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - Cycles
   * - ``full``, ``partial``
     - Rename took 6, or 1 to 5, correct-path uops
   * - ``redirect_wait``
     - A mispredicted branch has reached rename and the back end has not yet sent its redirect.
       Wrong-path uops taken in these cycles count as none
   * - ``refill_backend``, ``refill_decoder``
     - From the redirect cycle up to the next correct-path uop
   * - ``after_last``
     - After the last uop of the trace
   * - ``path_switch``
     - A run of empty cycles ended by a uop whose path differs from the previous uop's
   * - ``decode_path``
     - A run of empty cycles ended by a uop from the decode path
   * - ``override``, ``ftq_full``
     - A run of empty cycles ended by the first uop of a micro-op cache block before whose write
       the prediction pipeline took a P1 or P2 override, or held a block on a full FTQ
   * - ``cache_supply``
     - Any other run of empty cycles ended by a micro-op cache uop
   * - ``unattributed``
     - A run of empty cycles that nothing ended. The report fails when this is not zero

The probe keeps the path of every uop in the delivery queue in a queue of its own, and the report
also fails when that copy loses track. The log adds the redirects, overrides and FTQ-full stall
cycles in the measured span (``cycle events:``) and the router's decision for every block
(``routed blocks:``), which the report tabulates over the sweep.

The report also runs ``ecc_healthy`` and ``ecc_degraded`` on each kernel and gives their uops per
cycle, the ratio of degraded to healthy, the number of upsets and the arrays they hit. The
requirements allow the degraded figure to be at most 15 % below the healthy one, and the report says
whether each kernel met that. A degraded run whose log does not show ``RETIRE`` read back as 0101, or
that made no upset, fails the report, because its figure would not be a degraded one. The cycle
accounting of these runs is checked as that of the kernel runs is, so a missing line, classes that do
not add up to the measured cycles, an unattributed cycle or a tracking error also fail the report.
The report gives their accounting and window events side by side.

Test list
~~~~~~~~~

``dv/tests/top_tests.txt`` holds one test a line: its name, its plusargs and its seed as the last
field. Lines starting with ``#`` are comments. The plusarg ``+random_start`` tells the runner to start
``kh_ifu`` from a random two-state register state seeded from the test's seed.

Training tests against designs without forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two training tests were each run once against a design that lacks the forwarding they check, to
show that they fail there. These are deliberate test bugs. Each was applied to a copy of ``rtl/``
outside the work tree and run with the testbench of the commit named in the table, the test's
plusargs and its seed. The changes are not in the product and not in the mutant table.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Test
     - Design run
     - What the test printed
   * - ``train_btb_cold_loop``
     - The RTL of commit ``dea7a72`` with BTB forwarding removed in ``kh_ftq_train``: each training
       is formed on the row read at prediction, with neither the BTB queue's look-up nor the write
       ahead in stage 3
     - ``BTB write 2 to set 0 at cycle 1831 drops the CFI_JUMP at 0080060000``. Writes 3 and 4 each
       dropped the jump written before, and write 5 dropped the first jump and the branch. At the
       end set 0 held the second and third jumps (``5 BTB writes to the loop's set, 5 of them
       dropped a transfer``). Both requirements failed: ``no BTB write to the loop's set dropped a
       transfer (5 did)`` and ``every taken transfer of the loop is held by exactly one way (2 of
       4)``. ``TEST FAILED``. ``train_btb_cold_windows`` printed four drops for set 1, ended holding
       the first two jumps and failed the same two requirements
   * - ``train_short_loop``
     - The RTL of commit ``5941ea4`` with forwarding removed in ``kh_ftq_queue``: the push register
       is never offered for a follow and every look-up reports a miss, in all five training queues
     - ``train: mismatch: bimodal row 10 slot 0 holds 110, expected counter 3`` and ``4 bimodal, 532
       tagged (18 allocated) and 12 ITC entries compared, 1 mismatches``, so the requirement ``every
       array entry equals the model`` failed. No write was dropped and no recent write evicted.
       ``TEST FAILED``

Both tests pass on the design (``make run-test TEST=train_btb_cold_loop`` and
``make run-test TEST=train_short_loop`` at ``999e491``). ``train_short_loop`` found one wrong
counter in the run above, so its margin against a design without forwarding is small (known issue
``train_short_loop_margin``).

``train_btb_set_b`` was run once in the same way against a copy of ``rtl/`` of commit ``e60742d``
whose BTB training always writes set A, also for a transfer in the second window of its block. This
is a deliberate test bug. It printed ``2 BTB writes to the loop's set`` and failed ``a training
through the second window of its block wrote the loop's set`` and ``every taken transfer of the
loop is held by exactly one way (2 of 3)``, because the first branch was in no way of set 1.
``TEST FAILED``.

Safety controller and register tests
------------------------------------

These tests run the safety controller and the register block at the top level through the ports,
with every uop checked by the scoreboard. They write ``SLICE_INTERVAL`` as 1,024 cycles after reset
so that a BIST pass takes about 94,000 cycles, except where the table says otherwise. Triggers and
slice starts are placed by cycle: the APB master can start an access in the current cycle, the
back-end model's state tells in which cycle its next mispredict redirect comes, and
``STATUS.BIST_RUNNING`` is read in back-to-back accesses to find the cycle a slice goes offline
within one cycle, slots being ``SLICE_INTERVAL`` apart.

A port observer in ``kh_safety_tests`` follows every safe-state entry. It takes the first iTLB
request that is not held over from before the entry as the first safe-state request and records its
latency from the trigger. From then until the exit it fails a request made while the previous
window has no L1I answer and no back-end redirect has come since (unless it goes to a jump target of
one of those windows), a request that is neither the same
window again, the next window nor the target window of a direct jump in one of the last four windows
since the last back-end redirect (the decoder redirects while later windows are out), and any uop from the micro-op
cache after the first 30 cycles. At the exit it fails unless ``REENABLE`` was written since the
entry, the pin has been low for the two synchronizer cycles, and at least 57,280 cycles (the
operations of one pass) have passed since the entry, and two cycles later no micro-op cache line may
be valid. The request rules apply only in the tests of this section, whose programs have no injected
faults. Other tests (``apb_safety``, ``random_*``) also enter safe state, but their L1I errors, fetch
faults and continuity refetches bring requests that the rules do not model, so there only the exit
and micro-op cache checks apply. The safe-state fetch monitor applies the rule of one window at a
time in every test, with those refetches and faults taken into account. For diagnosis, ``+safe_fetch_notes`` prints the request faults as
notes instead of failing, so that a test's other checks can be seen on a design without safe-state fetch. The test
list never sets it.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Feature
     - Test
     - What it checks
   * - Register reset values
     - ``reg_reset``
     - Every register read from the first cycle after reset, with fetch held so the uop counters stay
       at zero, against the table's reset values
   * - Register access types
     - ``reg_access``
     - Every RW field with all-ones, zero, alternating and random data; a refused write to ``ID``;
       ``UNCORRECTABLE_0.WAY0_VALID`` set by double-bit errors in BTB way 0 and cleared by a write of
       1 only; ``REENABLE`` latched by W1S and cleared by the entry; ``REQUEST`` reads 0 and enters
       safe state with source ``REQUEST``; the request's fatal status bit cleared by a write of 1 only
   * - Error responses
     - ``reg_errors``
     - Reads of all 1,024 word addresses and writes of every unmapped one, three misaligned offsets
       of every register, the 15 partial strobes of every writable register (its value unchanged),
       writes to every read-only register, ``DECODE_UOPS`` counting through a refused write, and a
       write of ``BIST_FAULT``'s RO fields taken without error or change
   * - Reset in mid-traffic
     - ``reg_reset_mid``
     - Reset asserted in the setup phase, the access phase and after an access, three times, each
       followed by every reset value read from the first cycle after reset
   * - Writes meeting hardware updates
     - ``reg_races``
     - A ``REQUEST`` write whose access phase is 3 cycles before to 3 cycles after the synchronized
       pin rise: one entry, source ``PIN`` up to the same cycle and ``REQUEST`` after it. A W1C of
       the pin's sticky bit placed 2 cycles before to 2 cycles after a pin pulse sets it in safe
       state (the update cycle is first measured by reads in both phases): the bit stays set, with
       one more event, up to the same cycle, and is clear with no event after it. ``ERROR_COUNT``
       and ``WAY_COUNT`` written to all ones under corrected errors stay saturated
   * - Re-enable meeting the exit
     - ``reg_reenable_exit``
     - In safe state by the pin after a clean pass and with ``REENABLE`` latched, the pin's fall
       decides the exit, whose cycle is first measured on ``ifu_sm_safe_state``. A ``REENABLE``
       write one cycle before and in the exit's cycle leaves the permission clear. The outcome of a
       write one cycle after is printed and not checked, because the specification does not say
       whether a write outside safe state latches the permission
   * - Writes meeting hardware updates, at the top
     - ``reg_race_rules``
     - Writes sprayed back to back, one access phase every other cycle, until a hardware update that
       a backdoor upset or a BIST result causes, with the update's cycle taken from a probe of the
       register block's inputs. A trial counts as a race when an access phase falls in an update
       cycle, and otherwise the last write lands after the update. Both outcomes are compared with
       the rules of ``doc/registers.rst`` for ``ERROR_COUNT`` and ``WAY_COUNT`` (a corrected BTB
       error), ``RETIRE`` (a BIST retirement of a stuck BTB bit), ``UNCORRECTABLE_*`` (a second
       record with the other way of the register set and cleared), ``BIST_FAULT`` and ``REENABLE``
       (the hard fault that every pass in safe state finds again). Fails unless every rule saw at
       least one race
   * - Cause in the exit cycle (S1)
     - ``safe_exit_request``, ``safe_exit_pin``, ``safe_exit_bist_fault``
     - With the exit decided by the pin's fall, a ``REQUEST`` write one cycle before and in the exit
       cycle must keep the unit in safe state with the permission clear and ``ENTRIES`` unchanged,
       and one cycle after it must re-enter with source ``REQUEST``. With the exit decided by
       ``REENABLE``, a pin rise whose synchronized level arrives one cycle before and in the exit
       cycle does the same, and one cycle after it re-enters with source ``PIN``. With the exit
       decided by the pin's fall, a bimodal bit stuck from the start of a pass gives a hard fault
       that a probe of the controller's causes times in two earlier passes. The fault placed one
       cycle before and in the exit cycle must keep the unit in safe state with the permission
       clear. The exit cycles are measured first on ``ifu_sm_safe_state``, and the synchronized pin
       and the fault's cycle are probed to confirm the placement
   * - Re-entry right after an exit (S4)
     - ``safe_exit_request``
     - Commit stalled for the last 400 cycles in safe state, so that the FTQ is full, then the exit
       and a ``REQUEST`` 1, 2 and 3 cycles after it. The first safe-state iTLB request must come
       within 64 cycles of the request
   * - Hold of P0
     - ``bpu_hold_p0``
     - In every cycle, no lookup while ``safety_bpu_hold_p0`` is high and no forced request to a
       prediction array unless P0 holds. Twelve upsets in BTB sets that lookups read: from the cycle
       after the P2 cancel to the scrub's write of the row the hold must be high, and P0 must launch
       again within 200 cycles. Then a parity upset in every bimodal row, whose scrubs must raise the
       hold while the unit keeps running
   * - Fault events
     - ``sm_order``
     - Parity upsets in every bimodal row and single-bit upsets in every BTB way, a request and a pin
       pulse, all with ready held low; the drain after release in rank order with one event of each
       fatal source; ``STATUS.EVENT_QUEUED`` and the pending level while held; pending low once
       every sticky bit is cleared; an unsent event dropped when its bit is cleared
   * - Entry by register
     - ``safe_request``
     - A ``REENABLE`` before the entry does not count. Two passes in safe state with no exit,
       ``CLEAN_PASS`` set, then the exit within 10 cycles of ``REENABLE``, and cache hits again after
       it
   * - Entry by pin
     - ``safe_pin``
     - Source ``PIN`` and ``STATUS.PIN``; no exit after ``REENABLE`` and two clean passes while the
       pin is high, then the exit within 10 cycles of its fall
   * - Entry by BIST hard fault
     - ``safe_bist_fault``
     - Bimodal bank 0, row 5, bit 1 stuck at zero: safe state with the bimodal table as source,
       ``BIST_FAULT`` naming the bit, the fatal status bit; held in safe state over a pass with
       ``CLEAN_PASS`` and the permission clear; released, ``BIST_FAULT.VALID`` cleared by W1C and
       the exit after a clean pass
   * - Entry by error limit
     - ``safe_error_limit``
     - ``DETECTED_LIMIT`` of 4 and one bit flipped in every bimodal row: safe state with source
       ``ERROR_LIMIT`` and ``DETECTED`` at 4 or more
   * - R3
     - ``safe_r3_redirect``
     - A request in each of the cycles 1 to 20 after a mispredict redirect, the even ones after a
       mispredicted return, whose redirect repairs the return stack; each trial starts from reset
   * - R10
     - ``safe_r10_full``
     - Commit stalled for 400 cycles and the L1I answering in up to 600 cycles before the request
   * - R8
     - ``bist_r8_btb_way``, ``safe_bist_fault``
     - BTB bank 0, row 7, way 2 stuck at zero: way 2 retired by BIST with one retired event and
       ``BIST_FAULT`` naming the bit, then two passes with no entry, no new transient and the mask
       unchanged. ``safe_bist_fault`` covers the stuck bit in another array
   * - Retirement refused at the limit
     - ``bist_retire_refused``
     - Way 0 retired through ``RETIRE``, a ``RETIRE_LIMIT`` of 1, a ``WAY_LIMIT`` of 0 and BTB bank 0,
       row 7, way 2 stuck at zero. BIST finds the bit and its retirement is refused: safe state with
       source ``RETIRE_LIMIT``, ``BIST_FAULT`` naming the bit, the mask unchanged, the fatal bit of
       the retirement limit set and neither the retired nor the fatal bit of the BTB. After
       ``REENABLE`` two passes refuse the way again and keep safe state with ``CLEAN_PASS`` and the
       permission clear. A limit of 2 then lets BIST retire way 2, ``REENABLE`` is written again,
       and safe state ends after a clean pass, with exactly one fatal event of the retirement limit
       and one retired event of the BTB
   * - All FTQ entries
     - ``safe_ftq_all_entries``
     - Commit held until the FTQ holds 15 entries whose uops have all been delivered, then a register
       request. The restart keeps the 15 entries and its first block takes the sixteenth. In every
       cycle with 16 entries held, safe state must be on and ``ftq_bpu_ready`` low. The resume window
       must be requested within 64 cycles of the request, and after commit is released the queue must
       drain below 15 entries within 500 cycles, with every uop checked to the end of the trace
   * - R9
     - ``bist_r9_upset``
     - A bit flipped in every row of slice 16 while it runs: a rerun, one transient and the bimodal
       detected status. Bits flipped in every row of slice 17 shortly before it starts, so that
       scrubs race its start: no entry and no hard fault
   * - Slice start and redirect
     - ``bist_slice_redirect``
     - A directed flush at each offset from 3 cycles before to 3 after a slice's offline rise, twice:
       no wrong uop, no late run, no transient, no hard fault, no entry
   * - R14
     - ``bist_full_pass``; ``make bist-pass``
     - One full pass: every slice from 0 to 91 in order, within 102 slots, no late run and no
       transient. ``make bist-pass`` runs the pass at the reset interval under the FIR kernel
       replayed (``BIST_PASS_KERNEL`` names another), compares its length with 4,194,304 cycles,
       and then runs the same trace without BIST to the same committed uop for the loss against 2 %
   * - BIST throughput loss
     - ``bist_loss_*``
     - Each kernel to 90 % of its trace without BIST and, after a reset, with a slot every 1,024
       cycles. The extra cycles per slot over 40,960 bound the loss at the reset interval from above
       and must be within 2 %

Every latency is printed as it is measured, and the end of a test prints the longest against the
requirement of 64 cycles. The BIST hard fault and the error limit have no trigger visible at the
ports, so their latency is taken from the rise of ``ifu_sm_safe_state``.

.. list-table:: Measured figures, seed 1
   :header-rows: 1
   :widths: 46 24 30

   * - Figure
     - Value
     - Measured by
   * - Safe-state entry, pin to first iTLB request
     - 11 cycles (limit 64)
     - ``make run-test TEST=safe_pin`` at ``999e491``
   * - Safe-state entry, register request, 20 placements after a redirect
     - 9 cycles at most (limit 64)
     - ``make run-test TEST=safe_r3_redirect`` at ``999e491``
   * - Safe-state entry, FTQ full, commit stalled, slow L1I
     - 9 cycles (limit 64)
     - ``make run-test TEST=safe_r10_full`` at ``999e491``
   * - Safe-state entry with 15 delivered entries held, register request to the resume window's
       iTLB request
     - 9 cycles (limit 64)
     - ``make run-test TEST=safe_ftq_all_entries`` at ``999e491``
   * - Full BIST pass at a SLICE_INTERVAL of 1,024
     - 94,058 cycles, 92 slices
     - ``make run-test TEST=bist_full_pass`` at ``999e491``
   * - BIST loss bound at the reset interval (conv_int8, FIR, quicksort, Kalman)
     - 1.885, 0.288, 0.340, -0.010 % (limit 2 %)
     - ``make run-test TEST=bist_loss_conv_int8``, ``make run-test TEST=bist_loss_fir``,
       ``make run-test TEST=bist_loss_quicksort`` and ``make run-test TEST=bist_loss_kalman`` at
       ``999e491``
   * - Full BIST pass at the reset interval under the FIR kernel
     - 3,729,544 cycles (limit 4,194,304)
     - ``make bist-pass`` at ``1aa1d14``
   * - Throughput loss over that pass against the run without BIST, on the release design
     - 0.109 % (limit 2 %)
     - ``make bist-pass`` at ``1aa1d14``
   * - Decay run, 4,001,099 cycles of FIR at one upset every 10,000 cycles, three in four in a BTB
       way that lookups read
     - 400 upsets, 300 corrected BTB errors (one a way about every 53,000 cycles), 33 detected,
       highest ``WAY_COUNT`` field 3 (limit 64), no way retired
     - ``make decay-run`` at ``1aa1d14``

The two runs of ``make bist-pass`` differ in their random L1I latencies and mispredict delays, so a
loss this small lies within their noise.

Interface tests
---------------

The tests of ``dv/tb/kh_interface_tests.sv`` and ``dv/tb/kh_interface_more_tests.sv`` place requests
that meet in one cycle, or check a port
rule that no other test checks, and compare the outcome with ``doc/interface.rst`` and
``doc/registers.rst``. Each runs with seed 1 and the scoreboard checks every uop throughout. A test
that places two events times them by the cycle of an APB access phase, the back-end model's
pending mispredict or a pin edge raised between clock edges, confirms the placement afterwards and
retries a placement that moved. In every test of the first file the observer also fails a cycle after
the first cycle after reset in which ``ifu_l1i_evict_ready`` or ``ifu_apb_pready`` is low. In every
test of the second file the observer fails a back-end redirect whose first uop taken by rename after
the redirect's cycle is not at its target.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``meet_first_cycle``
     - Three times, from reset: ready on the iTLB and L1I, an eviction notice and the setup phase of
       an ``ERROR_LIMIT`` write in the first cycle after reset. ``PREADY`` and
       ``ifu_l1i_evict_ready`` must be low at the end of that cycle and high at the end of the next,
       where the notice is still shown and taken, and the write must read back
   * - ``meet_two_causes``
     - A ``REQUEST`` write whose access phase falls one cycle before, in and one cycle after the
       synchronized pin rise, each from reset: one entry, source ``PIN`` up to the same cycle and
       ``REQUEST`` after it, both fatal sticky bits set, exactly one fatal event of each source,
       and the pending and safe-state levels high
   * - ``meet_limit_pin``
     - From reset, with fixed latencies so that the run repeats exactly, ``DETECTED_LIMIT`` of 1 and
       a parity upset in every bimodal row. A first run gives the cycle of the first error-limit
       cause, and three more place the pin's synchronized rise one cycle before, in and one cycle
       after it. The controller's cause nets (``u_safety.cause_limit`` and ``cause_pin``) confirm the
       placement. One entry, source ``ERROR_LIMIT`` unless the pin came first, both fatal bits and
       one fatal event of each source. A trial with both causes in one cycle is required
   * - ``meet_bist_request``
     - The same with bit 1 of bimodal bank 0, row 5 stuck at zero from a fixed cycle after reset, and
       a ``REQUEST`` whose access phase falls one cycle before, in and one cycle after the BIST hard
       fault's cause (``u_safety.cause_bist`` and ``cause_request``). One entry, source the bimodal
       table unless the request came first, both fatal bits and one fatal event of each source. A
       trial with both causes in one cycle is required
   * - ``meet_retire_request``
     - As ``meet_bist_request`` with bit 20 of way 2 of BTB bank 0, row 7 stuck at zero, while
       ``RETIRE`` holds way 0 from software, ``RETIRE_LIMIT`` is 1 and ``WAY_LIMIT`` is 0, so that
       BIST's retirement of way 2 is refused (``u_safety.cause_retire``). One entry, source
       ``RETIRE_LIMIT`` unless the request came first, both fatal bits, one fatal event of each
       source and ``RETIRE`` still holding way 0 alone. A trial with both causes in one cycle is
       required
   * - ``meet_request_reenable``
     - ``SAFE_CONTROL`` written with 3 outside safe state enters with source ``REQUEST`` and leaves
       ``REENABLE`` clear. After ``CLEAN_PASS``, the same write in safe state must not exit within 300
       cycles, must leave ``REENABLE`` clear, ``ENTRIES`` at 1, ``SOURCE`` and ``CLEAN_PASS`` as
       they were, set the request's fatal bit again and send one more event. ``REENABLE`` alone must
       then exit within 10 cycles
   * - ``meet_event_clear``
     - In safe state, with ``sm_ifu_fault_ready`` held low, a one-cycle pin pulse raised in cycle 0
       and a W1C of its fatal bit in each cycle from 1 to two past the event's first cycle. The
       event must come from cycle 4 or later, a clear in the cycle before the event's first cycle
       (its choice) must not drop it, a clear before that whose bit stays clear must drop it, a bit
       left set must have its event presented, and the set bits must come from the earliest clears.
       Then ready is released in each of the five cycles up to the pin's event, while a request's
       event is presented: both events must be taken once, the pin's from cycle 4 on
   * - ``meet_redirect_entry``
     - A ``REQUEST`` whose access phase falls 3, 2, 1 and 0 cycles before a back-end mispredict,
       each from reset. The entry must reach its first safe-state iTLB request within 64 cycles,
       the first iTLB request that starts after the redirect must be for the window of the last
       redirect's target, and the unit must be in safe state
   * - ``meet_redirect_exit``
     - After a clean pass in safe state, ``REENABLE`` is written so that ``ifu_sm_safe_state`` falls
       one cycle before, in and one cycle after the cycle of a back-end mispredict, from a first exit
       that measures the cycles from the access phase to the fall. The first iTLB request that starts
       after the redirect must be for the window of the last redirect's target, and the unit must be
       out of safe state with the micro-op cache empty
   * - ``meet_entry_halted``
     - Five times from reset, a ``REQUEST`` while delivery waits behind an illegal-instruction trap
       uop, with commit latency 150 so that the wait is long. ``ifu_sm_safe_state`` must be high 20
       cycles later while delivery still waits, and the first iTLB request after the trap's flush
       must be for the window of its target
   * - ``meet_decoder_redirect``
     - A random program with 20 % control transfers, flushes and flush pairs, until three back-end
       redirects have come in the cycle of a decoder redirect at the FTQ's input
       (``u_ftq.deliver_ftq_redirect_valid``). Then, from reset, a ``REQUEST`` at a random cycle
       during and after the init sweep, until a safe-state restart (``u_ftq.safety_ftq_restart_valid``)
       meets a decoder redirect or 100 requests were made. At least one such restart is required.
       The scoreboard checks that the first uop after the restart is at the back-end target or at
       the resume PC
   * - ``meet_commit_younger``
     - A random program with 20 % control transfers. In the cycle of every back-end mispredict the
       testbench replaces the commit port's update with one that names the entry after X's, which
       the unit must ignore. At least 50 such updates; the scoreboard, the FTQ's checkers and the
       watchdog judge the run
   * - ``meet_evict_lookup``
     - A loop of nine instructions in one 64-byte line runs from the micro-op cache, and twelve
       times a directed eviction notice for the line rewrites the operand fields of its eight
       32-bit instructions. An old uop of the line may follow the notice only from a lookup
       checked by then, so none may come after a uop of the new bytes or more than 500 cycles after
       the notice, a new uop must come within 3,000 cycles, and at least one trial must deliver old
       uops after the notice
   * - ``ports_independent``
     - A random program with long and random latencies, backpressure, flushes and eviction notices.
       In every cycle from the second after reset the testbench inverts ``itlb_ifu_req_ready``,
       ``l1i_ifu_req_ready``, ``rename_ifu_ready``, ``sm_ifu_fault_ready`` and
       ``l1i_ifu_evict_valid`` between clock edges and puts them back before the next edge. The
       iTLB, L1I and fault-event requests with their payloads, the rename lanes with their uops and
       ``ifu_l1i_evict_ready`` must not change meanwhile. The iTLB and the L1I must never have more
       than 8 requests without a response
   * - ``target_fault_stop``
     - The ``target_fault`` knobs. No iTLB request may start after a redirect with a target fault
       until the next redirect, for the target's window or any other
   * - ``itlb_fault_no_l1i``
     - A paged random program with page faults or iTLB access faults on 40 % of its pages. No L1I
       request may carry the ID of a translation that faulted until the iTLB takes a new request
       with that ID
   * - ``l1i_corrected``
     - A random program, bare or paged, with 30 % of its chunks returned ``L1I_CORRECTED``, half of
       them once and half always. Every uop must match the reference and no hardware-error trap may
       come
   * - ``control_enables``
     - No conditional branch or JALR uop may carry ``pred_taken`` in the first 1,025 cycles after
       reset, a window that covers the 1,024 cycles without prediction of the interface
       specification. ``INIT_DONE`` must read 0 at cycle 1,000 and 1 at cycle 1,030. With
       ``PREDICT_ENABLE`` and ``UCACHE_ENABLE`` clear, from the first back-end redirect after the
       write and for 4,000 cycles, no branch or JALR may carry ``pred_taken`` and the cache counter
       must not rise. Set again, the cache must deliver. With ``EVENT_ENABLE`` 0111 a request sets
       its fatal bit and sends no event, and ``ifu_sm_fault_pending`` and ``STATUS.FAULT_PENDING``
       follow ``PENDING_ENABLE`` within three cycles of each write and fall when the bits are cleared
   * - ``bist_controls``
     - With ``BIST_CONTROL.ENABLE`` clear, ``STATUS.BIST_RUNNING`` read every few cycles over ten
       slots of 1,024 cycles must stay low and ``BIST_SLICE.SLICE`` must not change. Set again with
       ``SLICE_INTERVAL`` at 100, slices 2 to 12 must start at least 924 cycles apart on average,
       with no late run, and the interval must read back as written
   * - ``meet_exit_decoder``
     - A loop of three instructions and a jump back, with iTLB and L1I latencies of one cycle, so
       that safe-state fetch ends every pass of the loop in a decoder redirect at the FTQ's input
       (``u_ftq.deliver_ftq_redirect_valid``) at a fixed spacing. After a clean pass, up to four
       times, ``REENABLE`` is written so that the exit's restart (``u_ftq.safety_ftq_restart_valid``)
       falls on a predicted decoder redirect. The first exit measures the cycles from the access
       phase to the restart. After every exit the first iTLB request that starts after the restart's
       cycle must be for the loop's window and the unit must be out of safe state. At least one
       restart in the cycle of a decoder redirect is required
   * - ``meet_forced_redirect``
     - A random program with 12 % control transfers and slots of 1,024 cycles. In a cycle where BIST
       holds prediction for a forced operation (``u_safety.u_bist.bist_safety_hold_p0``), the back
       end is asked for a flush with ``cache_flush``, which comes in the next cycle. Three flushes in
       the cycle of a forced operation are required, and after each the first iTLB request must be
       for the target's window. Afterwards ``BIST_SLICE.SLICE`` must have moved, and
       ``BIST_SLICE.LATE``, ``BIST_STATUS.TRANSIENTS``, ``BIST_FAULT.VALID`` and
       ``SAFE_STATUS.ENTRIES`` must be unchanged
   * - ``meet_redirect_response``
     - A random program with 20 % control transfers, iTLB and L1I latencies up to 12 cycles,
       mispredicts, flushes and flush pairs. At least 20 iTLB and 20 L1I responses must come in the
       cycle of a back-end redirect. No L1I request may carry the ID of an iTLB response that came
       with a redirect until the iTLB takes a new request with that ID
   * - ``target_fault_no_l1i``
     - The ``target_fault`` knobs. No L1I request may start after a redirect with a target fault
       until the next redirect

Flow control and restart rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules below change only in their cycles when registers move inside the block, so they are
checked in every test where a check is cheap and driven hard by the tests named. The list of
existing tests comes from a reading of their code and knobs.

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Rule (``doc/interface.rst``)
     - Checked by
     - Tests that drive it
   * - Rename: valid lanes contiguous from lane 0
     - Port monitor, every test
     - Every test
   * - Rename: while ``rename_ifu_ready`` is low every valid lane stays valid with its uop unchanged,
       and more lanes can become valid behind the last
     - Port monitor, every test, by comparing the lanes of consecutive cycles
     - ``rename_duty_*`` (stalls at 0 to 6 valid lanes, at the fill and empty cycles, holds to a lane
       count, fixed runs, duties of 10 to 90 %), ``rename_backpressure``, ``restart_rename_stall``,
       ``ports_independent``, ``redirect_cached_*``, ``random_*`` and ``ucache_random_*`` with a
       drawn stall share
   * - Rename: lanes from flops, never from ``rename_ifu_ready``
     - The inversion inside each cycle of ``ports_independent``
     - ``ports_independent``, ``rename_duty_*``
   * - Rename: the oldest undelivered uops, none lost or duplicated, at every fill of the delivery
       queue
     - Scoreboard, every test
     - ``rename_duty_*``. The ports show at most 6 of the 12 queued uops, so the fill behind them is
       seen only in the lanes shown after a release that took six, which the log gives, and in the
       cover point ``c_delivery_queue_full``
   * - Rename: a back-end redirect removes the lanes from the next cycle on
     - Scoreboard, every test
     - ``rename_duty_*`` (redirects over held lanes required), ``rename_backpressure``
   * - Request: valid stays high with its payload unchanged until taken, also across a redirect and
       a safe-state change
     - Port monitor, every test, by comparing the request of consecutive cycles
     - Every test with request backpressure (``random_*``, ``ports_independent``, the kernels)
   * - Request: valid never depends on ready of the same cycle
     - The inversion inside each cycle
     - ``ports_independent``, ``rename_duty_*``
   * - Request: at most 8 requests without a response on each port
     - Port monitor, every test
     - ``ports_independent`` (L1I latency up to 40), ``safe_r10_full`` (L1I latency up to 600)
   * - L1I: the address ``{ppn, vaddr[11:5], 5'b0}`` and the ID of a translation without a fault
     - Port monitor, every test
     - Every test, ``itlb_fault_no_l1i``, ``access_fault``, ``random_*``
   * - Safe state: at most one window of the current path requested at a time
     - Safe-state fetch monitor, every test
     - ``safe_*``, ``bist_*``, ``meet_*`` with safe state, ``apb_safety``, and ``random_*`` with pin
       toggles, faults and uncorrectable chunks
   * - Safe state: the first request within 64 cycles whatever the FTQ and the fetch buffer hold
     - ``kh_safety_tests``
     - ``safe_r10_full``, ``safe_ftq_all_entries``, ``safe_exit_request``
   * - Redirect to a target that hits in the micro-op cache
     - Scoreboard, every test
     - ``redirect_cached_*`` (flushes and mispredicts, near and spaced), ``restart_cached_loop``,
       ``redirect_latency``
   * - Redirect while the FTQ is empty
     - Scoreboard, every test
     - Every flush, which frees every entry: ``redirect_cached_*``, ``restart_cached_loop``,
       ``redirect_latency``, ``random_*``

Each new check was shown to fail once, on a copy of the testbench with a deliberate test bug run
against the unchanged design. The copies stayed outside the work tree and are not in the product or
the mutant table.

.. list-table::
   :header-rows: 1
   :widths: 26 42 32

   * - Check
     - Deliberate test bug and run
     - What the run printed
   * - Port monitor: L1I address from the translation
     - The monitor's copy of each translation with bit 0 of the PPN inverted, which stands for a
       design that sends the wrong physical window. ``kernel_fir``, seed 1
     - ``L1I request for 0000010220 with ID 0, whose translation gives 0000011220``, ``TEST FAILED``
   * - Port monitor: at most 8 requests without a response
     - The limit lowered to 7. ``ports_independent`` passed, because it keeps at most 7 requests
       out; ``safe_r10_full``, seed 1
     - ``0 iTLB and 8 L1I requests without a response, at most 7 are allowed``, ``TEST FAILED``
   * - Safe-state fetch monitor
     - The monitor takes each L1I answer N cycles late, which stands for a design that requests the
       next window N cycles before the answer of the last one. ``safe_request``, seed 1, with N of
       2, 4, 5, 6 and 7
     - Passed up to N = 6, so the next safe-state request comes 7 cycles after the last answer at
       the earliest. With N = 7: ``cycle 4186: safe-state iTLB request for 0080001280 while the
       window 0080001260 (ID 42, iTLB request from cycle 4172) of the current path has no L1I
       answer``, ``TEST FAILED``. ``random_101`` with N = 8 failed in the same way at cycle 106
   * - ``rename_duty_*`` requirements
     - The back-end model drops every stall that the test asks for. ``rename_duty_fir``, seed 1
     - ``rename not ready with exactly 1 lanes valid`` and the same for 2 to 6, ``a rename stall of
       exactly 2 cycles`` and longer, ``TEST FAILED``
   * - ``redirect_cached_*`` requirements
     - The test's directed flushes carry ``cache_flush``. ``redirect_cached_1``
     - ``40 flushes whose target came from the micro-op cache, saw 3`` and ``10 redirects from the
       micro-op cache within 8 cycles of the previous one, saw 1``, ``TEST FAILED``

The two tests check the uop stream through the scoreboard and the lanes through the port monitor,
so a delivery queue that drops or overwrites a uop when it fills shows as a lost or wrong uop, a
lane that changes under a stall as a monitor failure, and a first block taken from a stale lookup
after a redirect as a wrong first uop. No such design fault was planted, because the design was not
changed.

Traceability
~~~~~~~~~~~~

The table maps every port group, handshake and timing rule, register field with a side effect and
row of the table of requests that meet in ``doc/interface.rst`` to the top-level tests that check
it, from a reading of the test code. The port monitor, the bound checker of ``kh_ifu``
(``rtl/checkers/kh_ifu_checker.sv``), the scoreboard, the APB master and the safety-manager model
run in every test, and the table names them where they do the check. "None" marks a rule that no
top-level test checks.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Rule
     - Test
     - What is checked
   * - Reset: outputs low, transfers discarded, reset values
     - ``reset_mid``, ``reg_reset_mid``, every test
     - Every valid and ready output low in reset (port monitor, checker); the uop stream across
       three resets in traffic; every register at its reset value after resets in the setup and
       access phases
   * - First cycle after reset: boot PC, redirect, commit, ready, notice, APB
     - ``reset_first_cycle``, ``meet_first_cycle``, ``reg_reset``
     - A flush with a random commit index and ready on the iTLB and L1I in that cycle, with a boot PC
       that is never followed; the notice taken one cycle later; a write and a read whose setup
       phase is in that cycle answered without a wait state
   * - iTLB port: one request a window, IDs, responses in order
     - Every test
     - Window-aligned addresses (models), payload held until ready (checker); wrong windows show as
       wrong uops
   * - iTLB page and access faults
     - ``access_fault``, ``straddle``, ``random_*``, ``itlb_fault_no_l1i``
     - Trap cause and tval, also for the second page of a straddle; no L1I request with the ID of a
       faulting translation (``itlb_fault_no_l1i``)
   * - L1I port: physical address, IDs
     - Every paged test, every test
     - The model answers from the physical address, so a wrong address gives wrong uops. The port
       monitor fails an L1I request whose ID and address do not match a translation without a fault
   * - L1I chunk status
     - ``l1i_corrected``, ``straddle``, ``poison``, ``random_*``
     - Corrected gives the normal uop; uncorrectable gives one refetch, then a trap with cause 19 and
       the halfword's tval; poison gives the trap at once
   * - L1I window access fault
     - ``access_fault``
     - Trap with cause 1
   * - Eviction notices: ready high after the first cycle, one a cycle
     - The tests of ``dv/tb/kh_interface_tests.sv`` (``meet_first_cycle``, ``meet_two_causes``,
       ``meet_request_reenable``, ``meet_event_clear``, ``meet_redirect_entry``,
       ``meet_evict_lookup``, ``meet_redirect_exit``, ``meet_limit_pin``,
       ``meet_decoder_redirect``, ``meet_commit_younger``, ``meet_entry_halted``,
       ``meet_bist_request``, ``meet_retire_request``, ``l1i_corrected``, ``control_enables``,
       ``target_fault_stop``, ``itlb_fault_no_l1i``, ``ports_independent``, ``bist_controls``),
       every test
     - Ready high in every cycle from the second after reset (the tests named). Every other test
       fails a notice not taken within 200 cycles
   * - Eviction notices keep the cache inclusive
     - ``ucache_r1_straddle_loop``, ``ucache_evict_during_fill``, ``ucache_random_*``,
       ``meet_evict_lookup``
     - Bytes rewritten with the notice; old uops accepted only up to the next redirect, and in
       ``meet_evict_lookup`` only from lookups before the notice
   * - Rename port: lanes contiguous, held while not ready
     - ``rename_backpressure``, ``rename_duty_*``, every test
     - Port monitor and checker
   * - Rename lanes from flops, not from ``rename_ifu_ready``
     - ``ports_independent``, ``rename_duty_*``
     - Lanes and uops unchanged while ready is inverted inside a cycle
   * - Redirects: mispredict cut, flush, restart at ``target``
     - ``redirect_offsets``, ``random_*``, every test with mispredicts
     - First uop at the target; mispredicts and flush targets at all 16 halfword offsets
   * - ``cache_flush``
     - ``ucache_flush_during_fill``, ``ucache_r6_valid_flip``, ``ucache_random_*``
     - Every uop after the flush comes from the rewritten bytes
   * - ``target_fault``: one trap uop at the target
     - ``target_fault``, ``restart_target_fault``
     - Both kinds, cause 1 or 12, tval equal to the target
   * - ``target_fault``: no request at or after the target
     - Every test, ``target_fault_stop``, ``target_fault_no_l1i``
     - No new iTLB or L1I request until the next redirect (port monitor), and none for the target's
       window
   * - Commit port and its ignored updates
     - Every test, ``reset_first_cycle``, ``meet_commit_younger``
     - The model sends the documented updates, repeated indices included; a random index in the
       first cycle after reset; the entry after a mispredict's, younger or free
       (``meet_commit_younger``)
   * - APB4 port: no wait state, ``PSLVERR``, read data
     - ``reg_errors``, ``reg_access``, ``apb_safety``, every APB access
     - The APB master checks every answer against the register map
   * - Fault events: handshake, source and severity pairs, order
     - ``sm_order``, ``ecc_*``, every test
     - Held until ready, allowed pairs (safety-manager model); drain order in ``sm_order``
   * - Event presented at the earliest when ``ifu_sm_fault_pending`` can first show its bit
     - ``meet_event_clear``; none for ``SAFE_CONTROL.REQUEST``
     - A pin pulse in cycle 0 sets its bit in cycle 2 and presents its event from cycle 4. The
       earliest cycle of a ``REQUEST`` write's event is not checked (known issue
       ``request_event_timing``)
   * - ``ifu_sm_fault_pending`` follows ``PENDING_ENABLE``
     - ``sm_order``, ``ecc_btb_single``, ``control_enables``
     - High with a fatal bit, low with the field clear, low with corrected bits only, low once cleared
   * - Request rule: valid and payload held, also across a redirect and a safe-state change
     - Every test
     - Port monitor, checker and safety-manager model
   * - Request rule: valid outputs independent of ready in the same cycle; ready outputs do not wait
       for valid
     - ``ports_independent``, ``rename_duty_*``
     - iTLB, L1I and fault-event requests unchanged while their ready is inverted inside a cycle;
       ``ifu_l1i_evict_ready`` unchanged while the notice's valid is inverted
   * - Response rule: in order, at least one cycle later; at most 8 outstanding
     - Every test, ``ports_independent``
     - The models answer so; at most 8 iTLB and 8 L1I requests without a response (port monitor)
   * - Asynchronous pin: two flops, rising edge, exit waits for low
     - ``reg_races``, ``meet_two_causes``, ``meet_event_clear``, ``safe_pin``
     - The pin placed against a ``REQUEST`` and a W1C cycle by cycle; no exit while the pin is high
   * - Safe-state entry within 64 cycles
     - ``safe_pin``, ``safe_request``, ``safe_r3_redirect``, ``safe_r10_full``, ``meet_redirect_entry``,
       ``meet_request_reenable``
     - Request to the first safe-state iTLB request
   * - Safe-state fetch and exit conditions
     - ``safe_*``, ``bist_*``, every test for the exit and the requests
     - One window of the current path at a time (safe-state fetch monitor, every test); the next
       window or a jump target and no cache uop in the tests of that section; at every exit
       ``REENABLE`` since the entry, the pin low, a pass length since the entry and an empty cache
   * - Prediction off for the first 1,024 cycles
     - ``control_enables``
     - No ``pred_taken`` on a branch or JALR, ``INIT_DONE`` low then high
   * - Uncorrectable status: one refetch
     - ``straddle``
     - A transient uncorrectable second half gives the normal uop after the window was read again
   * - Nothing after a trap uop until a redirect
     - Every test
     - Scoreboard
   * - Array errors never change the stream
     - ``ecc_upsets_*``, ``btb_ecc_replay``, ``ucache_r7_line_errors``,
       ``ucache_r7_line_errors_2``
     - Every uop matches the reference while arrays are upset
   * - ``CONTROL.PREDICT_ENABLE``, ``UCACHE_ENABLE``
     - ``control_enables``
     - No ``pred_taken`` on a branch or JALR and no cache uop while clear; the cache delivers again
       when set
   * - ``CONTROL.EVENT_ENABLE``, ``PENDING_ENABLE``
     - ``control_enables``, ``ecc_btb_single``
     - No fatal event with its severity off; the pending level as above
   * - ``STATUS`` fields
     - ``reg_reset``, ``control_enables``, ``safe_pin``, ``sm_order``, ``safe_*``
     - ``INIT_DONE``, ``FAULT_PENDING``, ``PIN``, ``EVENT_QUEUED``, ``SAFE_STATE``;
       ``BIST_RUNNING`` is read to place slice starts
   * - ``SAFE_CONTROL``, ``SAFE_STATUS``
     - ``safe_request``, ``reg_access``, ``meet_request_reenable``, ``safe_*``
     - Entry by ``REQUEST``, ``REENABLE`` before the entry not counted, source, entries, clean pass
   * - ``SLICE_INTERVAL``
     - ``bist_full_pass``, ``bist_controls``, ``make bist-pass``
     - Pass length at 1,024 and at the reset value; 100 acts as 1,024 (``bist_controls``)
   * - ``BIST_CONTROL.ENABLE``
     - ``bist_controls``
     - No slice offline over ten slots while clear, slices again once set
   * - ``BIST_STATUS``, ``BIST_SLICE``, ``BIST_FAULT``
     - ``bist_full_pass``, ``bist_r9_upset``, ``bist_r8_btb_way``, ``safe_bist_fault``
     - Passes, slices in order, no late run, transients, the hard-fault record and its W1C
   * - ``ERROR_STATUS_0``, ``ERROR_STATUS_1``
     - ``reg_access``, ``reg_races``, ``ecc_*``
     - Sticky bit per source and severity, W1C, one event per set
   * - ``ERROR_COUNT``, ``ERROR_LIMIT``
     - ``ecc_btb_*``, ``ecc_upsets_*``, ``reg_races``, ``safe_error_limit``
     - Counts by severity, saturation, entry at ``DETECTED_LIMIT``. Entry at ``CORRECTED_LIMIT``:
       none
   * - ``WAY_COUNT``, ``WAY_LIMIT``, ``RETIRE``, ``RETIRE_LIMIT``
     - ``ecc_btb_single``, ``ecc_retire_count``, ``ecc_retire_repeat``, ``ecc_degraded_*``,
       ``review_train_retire``; ``make decay-run``
     - Count per way, retirement at the limit, refused retirement as a cause; the decay only outside
       CI
   * - ``UNCORRECTABLE_0``, ``UNCORRECTABLE_1``
     - ``ecc_btb_double``, ``ecc_retire_repeat``, ``reg_access``
     - The set of a double-bit error, retirement on a repeat, W1C of ``VALID``
   * - ``DECODE_UOPS``, ``CACHE_UOPS``
     - ``reg_errors``, every test
     - Counting through a refused write; the cache share in every log
   * - Meet: reset and any transfer
     - ``reset_mid``, ``reg_reset_mid``
     - As for reset above
   * - Meet: a request on any port in the first cycle after reset
     - ``reset_first_cycle``, ``meet_first_cycle``
     - As above
   * - Meet: back-end redirect and a decoder redirect
     - ``meet_decoder_redirect``, ``redirect_decoder_meet``
     - Three or more in one cycle, found by a probe; the stream after them. Flushes at T-1 to T+2
       (``redirect_decoder_meet``)
   * - Meet: two back-end redirects in consecutive cycles
     - ``redirect_chains``, ``redirect_offsets``, ``random_*``
     - Flush pairs; the first uop after them is at the second target. Runs of two and three,
       mispredicts followed by flushes, the first lane at the last target (``redirect_chains``)
   * - Meet: back-end redirect and an iTLB or L1I response
     - ``meet_redirect_response``, ``redirect_response_meet``, every test
     - Responses in the redirect's cycle, found by a probe, and at T-1 to T+2
       (``redirect_response_meet``): no L1I request for a translation outstanding at the redirect
       (port monitor), the first uop after the redirect at its target; an L1I response is seen only
       through the uop stream, where it gives no uop (scoreboard)
   * - Meet: back-end redirect and a request not yet taken
     - Every test
     - The request stays valid and unchanged (port monitor, checker)
   * - Meet: back-end redirect and rename ready with valid lanes
     - Every test, ``redirect_rename_meet``
     - The lanes are taken and dropped by the model; any old-path uop afterwards fails. No lane in
       the next cycle (port monitor). Ready falling and rising at T-1 to T+2
       (``redirect_rename_meet``)
   * - Meet: mispredict and a commit update
     - Every test with mispredicts, ``meet_commit_younger``, ``redirect_commit_meet``
     - Both in one cycle; an update naming the entry after X's in every mispredict cycle
       (``meet_commit_younger``), and younger entries at T to T+2 (``redirect_commit_meet``)
   * - Meet: flush and a commit update
     - ``random_*``
     - The stream after the flush
   * - Meet: ``cache_flush`` and a fill
     - ``ucache_flush_during_fill``, ``redirect_fill_meet``
     - Flushes 0 to 3 cycles after a window was delivered, cover point ``c_fence_during_fill``; no
       old uop after the flush. Flushes at T-1 to T+2 of a fill write, none written in the flush's
       cycle (``redirect_fill_meet``)
   * - Meet: eviction notice and a lookup of that line
     - ``meet_evict_lookup``
     - As in the table above
   * - Meet: eviction notice and a fill of that line
     - ``ucache_evict_during_fill``
     - Notices for the line being delivered; old uops only until the next redirect
   * - Meet: eviction notice and a back-end redirect
     - ``ucache_evict_during_fill``, ``ucache_random_*``
     - A flush 0 to 30 cycles after the notice; the same cycle is not required
   * - Meet: back-end redirect and a safe-state entry or exit
     - ``meet_redirect_entry``, ``safe_r3_redirect``, ``meet_redirect_exit``,
       ``redirect_entry_meet``
     - Entry: the request 3 cycles before to 20 after the redirect, and the first request after it
       at the target's window for 3 to 0 cycles before. Exit: the first request after the redirect
       at the target's window for an exit one cycle before, in and one cycle after it
   * - Meet: safe-state entry or exit and a decoder redirect
     - ``meet_decoder_redirect``, ``meet_exit_decoder``
     - An entry's restart in the cycle of a decoder redirect, found by a probe; the stream after it.
       An exit's restart placed on a decoder redirect; the first iTLB request at the resume window
   * - Meet: safe-state entry while delivery is halted behind a trap uop
     - ``meet_entry_halted``
     - The mode changes within 20 cycles and the trap's flush restarts fetch at its target
   * - Meet: two or more safe-state causes
     - ``meet_two_causes``, ``meet_limit_pin``, ``meet_bist_request``, ``meet_retire_request``,
       ``reg_races``
     - Register request and pin, error limit and pin, BIST hard fault and register request, refused
       retirement and register request
   * - Meet: a safe-state cause and the exit conditions
     - ``safe_exit_request``, ``safe_exit_pin``, ``safe_exit_bist_fault``
     - A cause one cycle before and in the exit cycle keeps safe state with the permission clear
   * - Meet: ``SAFE_CONTROL`` with ``REQUEST`` and ``REENABLE`` both 1
     - ``meet_request_reenable``
     - Outside and in safe state
   * - Meet: BIST slice and a scrub of one of its rows
     - ``bist_r9_upset``
     - Upsets in slice 17 shortly before it starts; no entry and no hard fault
   * - Meet: BIST slice and a lookup or training of its rows
     - ``bist_full_pass``, ``bist_slice_redirect``, every test
     - Only that the stream is right; the miss, the unreported error and the dropped training are
       not observed at the ports
   * - Meet: an array upset in a row under test
     - ``bist_r9_upset``
     - A rerun, one transient and the bimodal detected bit
   * - Meet: back-end redirect and a BIST slice start or forced operation
     - ``bist_slice_redirect``, ``meet_forced_redirect``
     - Flushes from 3 cycles before to 3 after a slice's start; no wrong uop, late run, transient
       or entry. Flushes in the cycle of a forced operation (``meet_forced_redirect``): the first iTLB
       request at the target's window, slices go on, no late run, transient, hard fault or entry
   * - Meet: a software write and a hardware update
     - ``reg_races``, ``reg_race_rules``, ``reg_reenable_exit``
     - Every rule of ``doc/registers.rst`` in its update cycle
   * - Meet: W1C of a sticky bit and hardware setting it
     - ``reg_races``, ``meet_event_clear``
     - The bit stays set and its event is sent again
   * - Meet: W1C in the cycle the event is chosen
     - ``meet_event_clear``
     - The event is still presented
   * - Meet: ``sm_ifu_fault_ready`` and a new fault
     - ``meet_event_clear``
     - Both events taken once, the new one from cycle 4 after its pulse

Redirect timing tests
---------------------

A back-end redirect takes effect at the end of its cycle, and the rules of the interface
specification that surround it must hold whichever event the redirect meets in the cycles around
it. The tests of ``dv/tb/kh_redirect_tests.sv`` place a back-end redirect from one cycle before
(T-1) to two cycles after (T+2) another event in cycle T, and send runs of two and three
redirects. Each runs with seed 1, and the scoreboard and the port monitor check every cycle
throughout.

Three of the tests place their flush against an event that the ports do not show. A first run from
reset records the event's cycles, with iTLB latency 1, L1I latency 2, both always ready, rename
always ready and mispredicts one cycle after their uop, so that every later run from reset repeats
it exactly. Up to three events between cycles 150 and 950 are chosen, at least 60 cycles apart and
with no back-end redirect within 4 cycles of them. Each is then met four times, each time from
reset, by a flush with ``cache_flush`` to the oldest uncommitted instruction in cycle T-1, T, T+1
or T+2. A flush that does not come in its cycle, or an event that moves although the flush comes
after it, is reported as not placed, and the test requires every offset to be placed for every
event. After each flush the first iTLB request that starts after the flush's cycle must be for the
target's window, because the micro-op cache is empty.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``redirect_decoder_meet``
     - A random program with 20 % control transfers, whose jumps the decoder redirects during the
       init sweep. The event is a decoder redirect at the FTQ's input
       (``u_ftq.deliver_ftq_redirect_valid``)
   * - ``redirect_entry_meet``
     - The same program with a ``SAFE_CONTROL.REQUEST`` whose access phase falls in cycle 300, 410,
       520, 640, 760 or 880 of a run, until three runs have a placeable event. The event is the
       safe-state restart (``u_ftq.safety_ftq_restart_valid``). After each flush
       ``ifu_sm_safe_state`` must be high, and the first safe-state iTLB request must come within
       64 cycles of the request
   * - ``redirect_fill_meet``
     - Eight dense loops of one or two windows, each run 4 to 12 times in turn. The event is a line
       written by the micro-op cache's fill (``u_uop_cache.fill_write``). Each flush rewrites half
       of the loops' instructions, so a line built from uops of before the flush shows as a wrong
       uop. No line may be written in the cycle of the flush, so the event is required to stay only
       for the flushes at T+1 and T+2
   * - ``redirect_response_meet``
     - A random program with iTLB and L1I latencies up to 12 cycles, mispredicts, flushes, flush pairs
       and rename stalls. At least 20 iTLB and 20 L1I responses must meet a back-end redirect at each
       offset from T-1 to T+2, and the monitor must have dropped a translation
   * - ``redirect_chains``
     - A random program with flush pairs and triples, rename stalls, and one or two flushes asked
       for in the cycle of 30 % of the mispredicts, so that they follow it in the next cycles. At
       least 20 runs of two and 20 of three redirects are required, and 10 of each that a mispredict
       leads
   * - ``redirect_rename_meet``
     - A random program. Every 30 cycles or more, a flush is asked for in cycle T while
       ``rename_ifu_ready`` falls or rises at T-1, T, T+1 or T+2 and keeps its new level to T+5, the
       eight cases in turn. Each case must be met at least 5 times with lanes valid in cycle T
   * - ``redirect_commit_meet``
     - A random program with commit latency 2 and mispredicts 1 to 3 cycles after their uop. The
       back end's own commit update in the cycle before a mispredict is counted, and in turn the
       update in the mispredict's cycle names X's entry plus one, the update one cycle later X's
       entry plus one and the update two cycles later X's entry plus two. Each is still free or not
       yet handed to fetch, because the FTQ takes at most one block a cycle, so the block must
       ignore it. At least 20 of each are required. The scoreboard, the FTQ's checkers and the
       watchdog judge the outcome, because an ignored update shows nothing at the ports

Rules around a redirect
~~~~~~~~~~~~~~~~~~~~~~~

The table lists, for each rule of the interface specification that holds around a back-end
redirect, the tests that check it and how. "Port, every cycle" is a check at the ports in every
cycle of every top-level test. "Placed" is a check in the cycles that a test sets up. "Stream" means
that the rule is seen only through the uops that the scoreboard compares with the reference model,
so a breach that changes no uop passes.

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - Rule
     - Tests
     - How it is checked
   * - A back-end redirect removes the lanes from the next cycle on
     - Every test, ``redirect_rename_meet``
     - Port, every cycle: no lane valid in the cycle after the redirect (port monitor). Placed:
       ``rename_ifu_ready`` falling or rising at T-1 to T+2
   * - Lanes taken in the redirect's cycle belong to the old path
     - Every test, ``redirect_rename_meet``
     - Stream: the scoreboard drops them, and any old-path uop after them fails. Placed: ready high
       and low in cycle T with lanes valid
   * - While rename is not ready, the lanes stay valid and unchanged, until a redirect
     - Every test, ``rename_backpressure``
     - Port, every cycle (port monitor and bound checker)
   * - From the next cycle on no uop of the old path is presented, and the first uop delivered is the
       one at the target or the target's trap uop
     - Every test, the tests of ``dv/tb/kh_interface_more_tests.sv``
     - Port, every cycle: the first lane presented after the redirect is at the target (port
       monitor). Stream: the first uop taken is at the target, or the trap uop with cause 1 or 12
       and tval equal to the target (scoreboard)
   * - A valid request stays valid and unchanged until taken, also across a redirect
     - Every test
     - Port, every cycle (port monitor and bound checker)
   * - Responses of requests outstanding at a redirect are dropped
     - Every test, ``meet_redirect_response``, ``redirect_response_meet``
     - Port, every cycle: no L1I request for a translation outstanding at the redirect (port
       monitor). An L1I response is seen only through the stream. Placed: responses at T-1 to T+2
   * - No iTLB or L1I request after a faulting target until the next redirect
     - Every test, ``target_fault``, ``target_fault_stop``, ``target_fault_no_l1i``, ``random_*``
     - Port, every cycle: no new iTLB or L1I request (port monitor) and none for the target's
       window (``tb.sv``)
   * - Back-end redirect and a decoder redirect
     - ``meet_decoder_redirect``, ``redirect_decoder_meet``
     - Stream, for meets in one cycle found by a probe. Placed: T-1 to T+2, first iTLB request at
       the back-end target's window
   * - Two back-end redirects in consecutive cycles
     - ``redirect_chains``, ``redirect_offsets``, ``random_*``
     - Port, every cycle: the first lane after the run at the last target. Stream: the first uop
       taken at the last target. Placed: runs of two and three, flushes and mispredicts
   * - Back-end redirect and an iTLB or L1I response
     - ``meet_redirect_response``, ``redirect_response_meet``
     - Placed: responses at T-1 to T+2. Port, every cycle, as for dropped responses above
   * - Back-end redirect and ``rename_ifu_ready``
     - ``redirect_rename_meet``, every test
     - As for the lanes above
   * - Mispredict and a commit update naming an entry younger than X's
     - ``meet_commit_younger``, ``redirect_commit_meet``
     - Placed: X's entry plus one at T, plus one at T+1, plus two at T+2, and the back end's own
       update at T-1. Stream, FTQ checkers and watchdog only, because an ignored update changes
       nothing at the ports
   * - Flush and a commit update
     - ``random_*``, every test with flushes
     - Stream
   * - Redirect with ``cache_flush`` and a micro-op cache fill
     - ``ucache_flush_during_fill``, ``redirect_fill_meet``
     - Stream with rewritten code: no uop from a line built before the flush. Placed: T-1 to T+2
       of a fill write, and no fill write in the flush's cycle (from ``u_uop_cache.fill_write``)
   * - Eviction notice and a back-end redirect
     - ``ucache_evict_during_fill``, ``ucache_random_*``
     - Stream; the notice and the redirect are 0 to 30 cycles apart, and one cycle is not required
   * - Back-end redirect and a safe-state entry or exit
     - ``meet_redirect_entry``, ``safe_r3_redirect``, ``meet_redirect_exit``,
       ``redirect_entry_meet``
     - Placed: the request 3 cycles before to 20 after a mispredict, the exit one cycle before to
       one after, and a flush at T-1 to T+2 of the entry's restart. The first iTLB request after
       the redirect at the target's window
   * - Back-end redirect and a BIST slice start or forced operation
     - ``bist_slice_redirect``, ``meet_forced_redirect``
     - Placed: flushes 3 cycles before to 3 after a slice start, and in the cycle of a forced
       operation. Stream, BIST status and the first iTLB request
   * - One window in flight in safe state
     - The tests of section Safety controller and register tests
     - Port, every cycle in safe state, in these tests only (port observer of ``kh_safety_tests``)
   * - Safe-state entry within 64 cycles
     - ``safe_pin``, ``safe_request``, ``safe_r3_redirect``, ``safe_r10_full``,
       ``safe_ftq_all_entries``, ``meet_redirect_entry``, ``redirect_entry_meet``
     - Placed: the request or pin to the first safe-state iTLB request

Planted faults
~~~~~~~~~~~~~~

Each new check was shown to fail on a copy of the testbench with one deliberate test bug, run with
``make run-test`` in a copy of the work tree outside it. None of these bugs is in the product. The
first two copies present the design with a fault that the planned change of the squash timing
could bring.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Bug in the copy
     - Test
     - First failure printed
   * - The port monitor sees the rename lanes of a redirect's cycle again in the next cycle, as a
       design whose delivery queue is squashed one cycle late would show them
     - ``redirect_rename_meet``
     - ``cycle 273: rename lanes 011111 valid in the cycle after the back-end redirect of cycle
       272``
   * - The monitor keeps the first target of a run of redirects, as a design in which the first of
       two redirects decides the restart PC would fetch
     - ``redirect_chains``
     - ``cycle 98: first lane presented after the back-end redirect of cycle 78 is at 0080000460,
       expected the target 0080000002``
   * - The monitor takes every back-end redirect as one with a target fault
     - ``redirect_offsets``
     - ``cycle 47: iTLB request for 0080000060 after the target-fault redirect to 008000006a in
       cycle 41``
   * - The monitor takes the first translation requested after a redirect as outstanding at it
     - ``redirect_response_meet``
     - ``cycle 59: L1I request for 0080000440 with ID 18, whose translation was outstanding at a
       back-end redirect``
   * - The placement waits one cycle too long before it asks for the flush
     - ``redirect_decoder_meet``
     - ``requirement not met: 3 flushes placed at offset -1 from an event (0)``
   * - The fill check looks at the cycle before the flush instead of its own
     - ``redirect_fill_meet``
     - ``event in cycle 181, flush at T+1: the micro-op cache wrote a line in the cycle of the
       redirect with cache_flush``
   * - The scoreboard takes the lanes that rename takes in a redirect's cycle
     - ``redirect_rename_meet``
     - ``cycle 29 lane 0: first uop after the redirect to 008000044a is at 008000002c (old-path or
       stray uop)``, at the first natural redirect, before the placed ones
   * - The back end leaves out the planned commit updates
     - ``redirect_commit_meet``
     - ``requirement not met: 20 mispredicts with a commit update at offset 0 (0)``

No copy was made for ``redirect_entry_meet``, which shares the placement of
``redirect_decoder_meet``. The FTQ's handling of an ignored commit update is judged only by the
bound checkers, which were not given a planted fault. A design that took the update at T+1 as a
commit would move its commit pointer past its enqueue pointer, which ``ftq_pointers_never_cross``
asserts against.

Cover points
------------

The cover points below are cover properties in ``rtl/checkers/kh_cover_points.sv``, bound into
``kh_ifu``, so every top-level test runs them. Each prints its hit count at the end of a run, and
``make coverage`` reports the hits of each, summed over the simulator's top-level runs and the
Verilator runs (``doc/verification.rst``, section Coverage). A cover point that no run hits fails
``make coverage`` unless ``dv/tests/known_issues.txt`` names it as ``cover:NAME`` with the reason.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Hit when
   * - ``c_straddle_second_half_uncorrectable``
     - The aligner joins the held first half of a straddler to the continuing window, and that
       window's first chunk returns uncorrectable
   * - ``c_straddle_refetched``
     - The aligner joins a straddler whose first half came from a refetch, the one refetch that an
       uncorrectable status of its second half asks for
   * - ``c_redirect_at_slice_start``
     - A back-end redirect comes in the cycle that BIST offers a new slice to the controller
       (``bist_safety_slice_valid`` rises)
   * - ``c_fence_during_fill``
     - A redirect with ``cache_flush`` (FENCE.I) comes while the fill assembles or queues a micro-op
       cache line
   * - ``c_fill_tail_replace``
     - A wanted line finds the fill queue full and is pushed into its second entry, in place of a
       line that is not wanted (``tail_replace`` of the fill)
   * - ``c_cache_follows_marked``
     - The router pushes a decode segment marked ``cache_follows``
   * - ``c_btb_hit_double_error``
     - A BTB way hits in P1 while its SECDED check finds a double-bit error
   * - ``c_btb_set_a_lost_offline``, ``c_btb_set_b_lost_offline``
     - A lookup is launched while set A (or set B) lies in an offline row, so P1 gets no row of
       that set and the training record keeps none of its ways
   * - ``c_btb_offline_set_recorded``
     - A block moves into P3 with a BTB set that is known only because its row was offline, so its
       training record holds that set as an empty row
   * - ``c_safe_entry_ras_repair``
     - Safe state is entered in the cycle of a return-stack repair or the cycle after it
   * - ``c_safe_cause_request``, ``_pin``, ``_bist``, ``_error_limit``, ``_retire_limit``
     - Safe state is entered with that cause present: the register request, the pin, a BIST hard
       fault, an error count at its limit, a refused retirement
   * - ``c_upset_btb_corrected``
     - The controller counts a corrected error of the BTB
   * - ``g_array[A].c_upset_detected``
     - The controller counts a detected error of array A (0 uBTB, 1 BTB, 2 bimodal, 3 to 6 tagged
       tables 1 to 4, 7 ITC, 8 return stack, 9 micro-op cache tags, 10 micro-op cache lines)
   * - ``c_bist_clean_pass``
     - A BIST pass ends with no transient and no hard fault since it started
   * - ``c_bist_transient``
     - BIST reports a transient
   * - ``c_bist_hard_fault_retired``
     - BIST reports a hard fault in a BTB way that the controller retires
   * - ``c_bist_hard_fault_not_retired``
     - BIST reports a hard fault that no retirement can mend
   * - ``c_bist_retirement_refused``
     - BIST reports a hard fault whose retirement the retire limit refuses
   * - ``c_ftq_full``
     - The FTQ refuses the predictor with 15 or more entries held
   * - ``c_ftq_all_entries``
     - All 16 FTQ entries are held
   * - ``c_delivery_queue_full``
     - The delivery queue holds 12 uops
   * - ``c_switch_to_cache``, ``c_switch_to_decode``
     - Delivery switches path: only the micro-op cache delivers after the decode path delivered
       last, or the reverse
   * - ``g_lanes[N].c_rename_backpressure``
     - Rename is not ready while exactly N lanes are valid, for N from 1 to 6

What the testbench does not check
---------------------------------

- The rules of the port monitor around a redirect see the ports only. A design that keeps an
  old-path uop inside and drops it before it reaches a lane, or uses an old L1I response for a
  line that it never delivers, passes them.
- Between a directed eviction notice and the back end's next redirect, the old uop of a rewritten
  instruction is accepted whichever path delivers it, so a stale micro-op cache hit in that interval
  passes. It is caught only if the stale line still hits after the redirect.
- Code is rewritten only in operand fields, so the tests never change an instruction's length or
  control-transfer kind under a cached line.
- The cache tests find lines through the backdoor map. A line that the map cannot find fails the
  test rather than skipping the injection.
- Transient poison and transient window access faults are not injected, because the reference model
  cannot tell which fetch uses them up.
- Wrong-path uops are checked for continuity only, not against the reference decode.
- No top-level test can lose a BTB lookup set to a forced request or to a scrub, because the
  controller raises ``forced`` only while it holds P0 and holds P0 while a BTB scrub is queued or in
  progress. These losses are cover properties of ``kh_btb_checker`` (``doc/units/btb.rst``, section
  Checker), and only the loss to an offline row is a test-plan cover point. The BTB unit testbench
  reaches the loss to a scrub, and no testbench reaches the loss to a forced request.
- FTQ-full stalls are read from internal nets by the cycle accounting probe, not at the ports. The
  FTQ's training counters are reported, not compared with a limit.
- The cycle classes charge a run of empty cycles to the uop that ends it. A run with two causes (an
  override in front of a block that also switches path) is charged to the first cause in the class
  order, so the classes rank causes rather than split them.
- A followed planted target is counted on every delivered uop, wrong-path uops included. In the
  Kalman kernel, whose one committed JALR is the return at its end, at least 40 of the 43 follows
  at that return in a run of seed 1 were on wrong paths, where the return-stack top did not replace
  the planted target.
- A replay pass ends in a flush with ``cache_flush``, which also empties the micro-op cache.
- The ``cache_review_*`` tests and ``no_follow_two_stale_1`` use iTLB latency 2, L1I latency 3,
  rename always ready and commit 2 cycles after delivery, and take the cache share from
  ``deliver_regs_decode_count`` and ``deliver_regs_cache_count``. A decoder redirect is seen only as
  the L1I read of the window it restarts in, which a decode segment of that window also causes, so
  the count of ``cache_review_u1`` bounds redirects and decode segments together. The backdoor can
  clear valid flops and flip bits but has no encoder for the tag and line codes, so the line at W is
  written by the design from a committed jump rather than planted.
- ``cache_limit_next_window`` reaches a valid head line beside a short line in the next window by
  clearing the longer line through the valid flops, which stands for a line lost to replacement, an
  error or an eviction notice. It does not show how often a program reaches that state on its own.
- ``cache_limit_line_error`` and ``cache_limit_tag_error`` reach the state of
  ``cache_limit_next_window`` through the program alone. The bank layout rests on the prologue's
  line being written into way 0 of W's set before the head line, and a run that misses it fails on
  the bank check, as a copy of the test without the prologue did on seed 1. The list runs seeds 1 to
  4 of the first and 1 and 2 of the second. The design review of the short-line marks gives their
  figures on the RTL before the marks.
- In ``cache_limit_line_error`` the other lines of the flipped data bank keep their flipped bit. The
  prologue's line is among them, but no lookup reads it again, so only the line at W+0x22 is counted
  in error.
- ``cache_limit_first_line`` does not reach a longer first line that closes after a held line. By
  the lookup rules its head's block hits once the head line is held, so the block from W+1 is
  decoded alone and its line of 3 uops is the only line that closes in its cycle. A decode group can
  hold a line of the block before only through a joined straddler, whose block is then decoded too,
  so no layout was found in which the longer first line closes after a held line on every pass. The
  test checks the share after a lost first line and passes on the RTL before the marks as well.
- ``cache_review_u2`` runs at about 0.46 uops a cycle, since each pass of 16 uops takes about 35
  cycles with its two jumps. It does not show that the fill queue is full when line M closes, and it
  passes wherever M is written again. Block A's jump at 0x800C_0140 is a third line, which A's lookup
  never reads, so it is decoded on every pass. A pass therefore takes 15 of its 16 uops from the cache
  with M and 13 (81.25 %) without it, and a line M that is never written again fails the test only
  through that shortfall from 85 %.
- A planted BTB row is not copied into the BTB's reuse buffer, so a plant in a set that the last
  lookup read is seen from the next lookup of another set on.
- Only the bimodal counters of the second-branch plants are set. The other plants take the
  directions the tables hold, so a planted branch is predicted taken or not taken as they say.
- ``predict_quality`` does not catch a wrong bimodal direction, because the tagged tables override
  it for every trained context of its branches, so row 22 runs ``predict_bimodal``. Its bounds are
  the test's own, derived from the documented table sizes and history lengths, because the
  specification gives no misprediction figure.
- ``predict_bimodal`` uses rounds long enough that its branch does not recur within a few cycles,
  so it does not measure how fast the bimodal table learns a branch in a short loop. The training of
  such loops is checked against a model by ``train_short_loop``, and no requirement gives a
  misprediction figure for them.
- The decoder redirects that ``predict_quality`` counts are read at the FTQ's inputs, because the
  ports show them only as a delay.
- The throughput line is reported, not compared with a target. The tests run with random latencies
  and stalls, so their figures are not the unit's throughput.
- ``reg_race_rules`` takes the cycle of each hardware update from a probe of the register block's
  inputs, because the ports do not show it. Each rule needs one race, so a rule is seen in the update
  cycle only once or twice per run. The rule of ``ERROR_STATUS_*`` and the saturation of the counters
  are in ``reg_races``.
- ``bpu_hold_p0`` checks the hold where a BTB scrub requires it and checks what it stops, but not that
  the hold is low wherever no scrub, full queue or forced operation calls for it, apart from P0
  launching again after each scrub.
- ``safe_exit_bist_fault`` places the hard fault from the distance that two earlier passes showed,
  which holds only while nothing else uses the arrays in safe state. A run whose fault moves fails on
  the placement check rather than on the rule.
- The ``REQUEST`` against pin race assumes the two synchronizer cycles of the entry budget. The
  sticky-bit race measures its own update cycle first, and the exit race takes the exit's cycle
  from ``ifu_sm_safe_state``, which comes from a flop of the safe-state level.
- The order of fault events is checked only in ``sm_order``, where nothing new is raised during the
  drain. Elsewhere the model checks the handshake and the source and severity pairs.
- The safe-state fetch checks accept any jump target of the previous window after a request, so a
  window fetched early from a wrong jump in the same window would pass.
- The throughput loss in CI is a bound derived from the compressed interval, assuming a slot costs no
  more at the reset interval. Only ``make bist-pass`` measures the loss at the reset interval, and it
  is not in CI.
- The upset tests decide whether a lookup read an upset only for the uBTB and the return stack, so an
  upset in another array that no lookup finds in 3,000 cycles is taken back and only reported.
  An upset that a lookup finds while it is taken back is counted after the episode's first reading
  and is then accepted as found.
- The scrub's write is seen in the backdoor as the first change of the way, so a training write that
  reached the way first would be taken for the scrub and fail the test.
- The degraded test's upsets are random units, which a lookup may never read, and their counts are
  not checked.
- ``meet_evict_lookup`` does not see the cycle in which a lookup is checked. It takes an old uop
  after a new uop of the line, or more than 500 cycles after the notice, as a lookup after the
  notice, and the 500 cycles are the test's own bound. A stale hit between the notice and the line's
  first new uop passes.
- In ``meet_event_clear`` the pin's event is chosen in the cycle after its bit is set, so no clear
  falls between the set and the choice, and the drop of an unsent event is seen only in
  ``sm_order``, where the event waits behind another.
- ``meet_limit_pin``, ``meet_bist_request`` and ``meet_retire_request`` rely on the run repeating
  exactly from reset and confirm the placement from the controller's cause nets, which the ports do
  not show.
- The safe-state fetch monitor takes a new request while a window is out as a decoder redirect
  when any halfword of the last four windows decodes as a direct jump into it, or when it repeats
  one of them after an uncorrectable chunk. A window requested early at such an address passes, and
  so does a second window of the current path after a decoder redirect for another cause, which
  the specification does not name for safe state.
- ``redirect_cached_*`` takes the path of each target's uop from the cycle probe, which reads the
  delivery queue's nets, because the ports do not show the path. Its requirements count redirects
  by that path and fail when the cache no longer supplies the targets.
- The delivery queue holds 12 uops and the ports show 6, so ``rename_duty_*`` sees the fill behind
  the lanes only in the lanes shown after a release that took six, which it reports and does not
  require.
- ``rename_duty_*`` inverts the ready inputs inside each cycle only in the simulator of
  ``make test``, as ``ports_independent`` does. In the Verilator build it runs without the inversion.
- ``ports_independent`` and ``meet_commit_younger`` write the models' outputs from the test, which
  the Verilator build of ``make coverage`` refuses, so that build leaves the writes out and skips
  the two tests (``dv/coverage/verilator_tests.txt``).
