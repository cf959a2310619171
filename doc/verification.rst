Verification
============

Reference model
---------------

The reference model is the SystemVerilog package ``kh_ref_pkg`` in ``dv/model/kh_ref_pkg.sv``. It holds
the world that the testbench builds around the IFU and tells you, for every committed instruction, the
uop that the IFU must deliver. Expected values in the testbenches come from this package, except for
those listed in Values taken from the design below.

The world is static package state that ``world_reset()`` clears. It contains:

- a sparse memory by physical byte address, which you fill byte by byte or from an image in the format
  that ``objcopy -O verilog`` writes; bytes that were never written read as zero,
- a page map from virtual to physical page numbers, with a page-fault and an access-fault flag per
  page; with ``translation_on`` clear the PC is the physical address, and with it set an unmapped page
  is a page fault,
- a fault map with a status per 8-byte chunk and an access fault per 32-byte window, each persistent or
  transient, which ``clear_faults()`` removes the way a trap handler repairs memory,
- a committed-PC trace, read from a file with one hexadecimal PC per line.

``l1i_read()`` returns what the L1I answers for one window: the 32 bytes, the four chunk statuses and
the window access fault. A transient fault is returned by the first read of its chunk or window after
injection and then disappears.

The reference decoder, ``decode()``, turns 16 or 32 instruction bits into a uop. It is written as
opcode tables of match and mask patterns in the notation of the instruction listings of the ISA manual,
with compressed instructions first matched against their own table and expanded to the 32-bit form,
so it shares no structure with the RTL decoder. It follows these documents:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Document
     - Sections used
   * - The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA
     - RV32I and RV64I Base Integer Instruction Sets, the "M", "A", "F", "D" and "C" extensions
       (including the RVC instruction set listings and the HINT encodings), the "Zicsr" and "Zifencei"
       extensions, and the RV32/64G instruction set listings
   * - The RISC-V Instruction Set Manual, Volume II: Privileged Architecture
     - Machine-mode privileged instructions (MRET, WFI), supervisor instructions (SRET, SFENCE.VMA), and
       Sv39 for the address layout of a PC
   * - Khulna-IFU interface specification
     - Micro-op format (classes and function codes, operands and immediates, control transfers, legal
       encodings, expansion of compressed instructions, trap uops) and the L1I chunk status

``expected_uop(pc)`` applies the trap rules of the interface specification to the current world. It
examines the halfwords of the instruction at ``pc`` in address order, and within one halfword it takes
a page fault first, then an access fault from the page map or the window, then a persistent poison or
uncorrectable status. The first fault found becomes a fetch-fault trap uop with tval equal to the
address of that halfword. Without a fault the result is the decode of the bits in memory. A corrected
status or a transient uncorrectable status leaves the normal uop, because the one refetch reads clean.

``compare_uop()`` compares every field except ``ftq_index`` and ``last_in_block``. For a JAL it expects
``pred_taken`` set and ``pred_target`` equal to the PC plus the immediate. For every other uop it takes
``pred_taken`` and ``pred_target`` from the expected uop, so the scoreboard must fill them in from the
path it follows before calling.

What the model does not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- It has no notion of time, prediction or the FTQ. ``decode()`` and ``expected_uop()`` leave
  ``ftq_index``, ``last_in_block``, ``pred_taken`` and ``pred_target`` at zero.
- ``expected_uop()`` ignores every transient fault. A transient poison or window access fault traps or
  not depending on which fetch reads it first, and a wrong-path fetch can use it up, so the model cannot
  predict the outcome. Inject transient faults as uncorrectable status only, or have the scoreboard
  track which fetch consumed them.
- Redirect target faults are not modelled. The back-end model expects the trap uop at the target.
- The page map is a flat table of pages. There is no page-table walk, no permission bit other than the
  two fault flags, and no check that a virtual address is canonical, which the back end reports.
- CSR addresses, privilege and the dynamic rounding mode are legal in decode, as the interface
  specification assigns their checks to the back end.
- The model does not execute instructions. Committed-PC traces come from the kernel flow below or from
  the testbench's program generator.
- ``instruction_length()`` returns 2 for a PC whose page faults, because its bits cannot be read.

An encoding with bits 1:0 equal to 11 is treated as a 32-bit instruction even when bits 4:2 are 111,
so a trap uop for such an encoding carries 32 bits in ``inst`` and ``tval``.

You can run the model's own checks with ``dv/model/ref_selftest.f`` (top ``tb``). The self-test checks
decode examples, the fault priority and transient behaviour of the world, fixed BTB set and tag
examples whose expected values come from the prediction document, and, given ``+kernel_dir=DIR``, that every PC of each kernel
trace decodes without a trap and follows the control flow of the instruction before it. It fails when
``+kernel_dir`` is missing.

Predictor sets, tags and parity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The package has its own versions of the BTB set and tag functions, of the parity bits of the predictor
arrays and of the history lengths of the tagged tables (``reference_btb_set``,
``reference_btb_next_set``, ``reference_btb_tag``, ``even_parity`` and ``tagged_history_length``),
written from the prediction document (sections Main BTB, Bimodal and tagged tables, Global history,
Indirect target cache and Return stack). The testbenches take these values from them, and
``make test-bpu_functions`` compares the design's functions in ``kh_bpu_pkg`` with them.

Values taken from the design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These values come from the design's packages:

- The rows and tags of the bimodal table, the tagged tables and the indirect target cache
  (``bimodal_row``, ``tage_index``, ``tage_tag``, ``itc_index`` and ``itc_tag`` of ``kh_bpu_pkg``).
  The prediction document gives only bit 0 of the bimodal row and the history length of each table,
  not the PC bits of a hash or how they meet the folded history, so no independent version can be
  written. ``kh_train_tests``, ``kh_ecc_tests``, ``kh_override_tests``, ``kh_predict_tests``,
  ``kh_review_predict_tests``, ``kh_quality_tests`` and ``dv/unit/tage_maint`` use them, and an error
  in these functions would be in the expected values as well. ``make test-bpu_functions`` checks the
  bimodal row's bit 0 and that no history bit beyond a table's length changes its row or tag.
- The SECDED code of a BTB way (``kh_ecc_pkg::secded_encode``), with which the top-level tests plant
  ways and recognize clean ones. ``make test-ecc`` checks the code against a reference encoder, and the
  BTB unit testbench compares it with its own code tables.
- The types, constants and ``window_base`` of ``kh_pkg``, which this package imports as well.

Decoder unit testbench
~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/decoder/decoder.f`` (top ``tb``) drives one decoder lane, the compressed expander followed
by the decoder, and compares every field against ``decode()``. It sweeps all 49,152 compressed
encodings, the opcode, funct3 and funct7 space of the 32-bit encodings, the OP-FP funct7, rs2 and
funct3 space and the SYSTEM encodings, then checks random words from the opcode tables, the same with
one or two bits flipped, and fully random words. The plusargs ``+valid_words``, ``+flipped_words``,
``+random_words`` and ``+sweep_repeats`` set the counts. Each mismatch is printed with its encoding, the
expected and the seen fields, at most three per instruction, and the run ends with ``TEST PASSED`` or
``TEST FAILED``.

Other unit testbenches
~~~~~~~~~~~~~~~~~~~~~~

``make test`` runs every testbench under ``dv/unit`` (``make test-NAME`` runs one):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - What it checks
   * - ``ecc``
     - SECDED (64,57) and the interleaved detection code against a reference encoder built from the
       parity-check matrices: every single-bit error, random double-bit errors, every burst of up to
       24 bits
   * - ``ram``
     - The RAM wrapper's tiling in depth and width and its backdoor hooks, on seven shapes
   * - ``align``
     - The aligner against a reference written from ``doc/units/align.rst``: straddlers joined, given
       up and past a taken end, decode remainders at halfword 1 and in a block's second window
   * - ``bpu_functions``
     - The set, tag, parity and history-length functions of ``kh_bpu_pkg`` against those of the
       reference model, with the BTB set of a PC in the start window, in the next window and in any
       other window. Of the direction and ITC hashes it checks bit 0 of the bimodal row and that no
       history bit beyond a table's length changes its row or tag. It fails on the set of a PC in
       another window, which is a known issue
   * - ``history_repair``
     - The FTQ's history repair against a reference history for every combination of two conditional
       slots, the folded histories of the four tagged tables and the indirect target cache, and the
       return-stack repair
   * - ``bist``
     - The BIST scheduler against array models that withhold ``request_ready`` from idle requests at
       random, answer reads with the compare two cycles later and carry stuck cells and one-shot
       upsets, and against a reference order built from the Slices table. It checks the init sweep
       (every row once, done in the 1,025th cycle), every operation of every run against March C-,
       one first run of each of the 92 slices per pass, the slot spacing, the cycle of the switch to
       forced operations and the hold, a late run, the rerun, transient, hard-fault and retirement
       outcomes with their records, an upset at one row in each of four runs of one slice, the
       enable, and safe-state entries in the middle of a run, while a run waits for
       ``slice_clear``, while it waits for ``offline_ready`` and while it drains its reads after an
       upset that the new pass must drop, each followed by a back-to-back pass (57,957, 57,980,
       58,338 and 57,962 cycles at seed 1, ``make test-bist`` at ``999e491``). It then refuses a
       retirement of way 2 at a retire limit of two with two ways retired, outside safe state and
       again in a safe-state pass, which must end with one rerun, and puts an upset in way 0 into the
       rerun that confirms a stuck bit in way 2, which must retire way 2 with one transient and no
       fatal fault. Over four runs it returns scrub responses with a miscompare on the array under
       test, which must change no outcome. Last, after a second reset, it refuses three in ten sweep
       requests: every array must still take every row once, and ``bist_safety_init_done`` must
       rise in the cycle after the last row is taken
   * - ``regs``
     - The register block against a model built at run time from ``rtl/regs/kh_regs.csv`` and the
       rules of ``doc/registers.rst``: every field's reset value and access type, every error
       response, the saturating and wrapping counts, each rule of a write meeting a hardware update
       (the run fails when a rule saw no such write), random traffic with random hardware updates,
       and a reset in the middle of an access followed by an access in the first cycle after reset
   * - ``safety``
     - ``kh_safety`` against a reference written from ``doc/units/safety.rst`` and
       ``doc/registers.rst``, every output and APB read compared in every cycle: scrub counting and
       dedup, two BTB rows a cycle, the hold levels, offline rows, event order and handshake, sticky
       bits against W1C writes, retirement, every safe-state cause with its source priority and the
       exit. ``kh_bist`` and ``kh_regs`` are stand-in models in ``dv/unit/safety``, so the test covers
       ``kh_safety`` alone
   * - ``tage_maint``
     - The maintained bank port of the direction tables and the ITC against a cycle model written
       from ``doc/units/safety.rst``, on three shapes of random traffic, and the maintenance wiring
       of ``kh_tage`` and ``kh_itc`` in directed cases (``doc/units/tage.rst``, section Unit test)
   * - ``ftq_restart``
     - The FTQ's safe-state restart and one-block mode against a reference queue, under random
       writes, pops, commits and redirects, with phases in and out of safe state and with commits
       stalled: ready, the restart's flags and target fault, the priority of coinciding redirects, the
       kept entry, the pointers after every cycle and which committed entries are trained
   * - ``ftq_source_train``
     - The FTQ's training of a transfer that the decoder found, with the source's entry routed, read
       by training in the redirect's cycle or already committed: the transfer record reaches the BTB
       training, and a source that training has already read is counted and not learnt
   * - ``btb``
     - The main BTB against a model of the table, its kept copies and its ECC stages, under random
       lookups, training writes, maintenance, offline slices, retired ways and flipped bits
       (``doc/units/btb.rst``, section Unit testbench)
   * - ``flop_arrays``
     - The uBTB and the return stack against a model of both, with maintenance, a March C- run and
       flipped bits (``doc/units/ubtb.rst``, section Unit test)
   * - ``uop_cache_offline``
     - The micro-op cache with BIST slices taken offline, maintenance reads and writes, and flipped
       bits, against a model of its lines (``doc/units/uop_cache.rst``, section Unit test)

Kernel traces
~~~~~~~~~~~~~

The C kernels in ``dv/tests/cases/kernels`` (int8 convolution, FIR filter, quicksort and a Kalman
filter) are built at test time by ``scripts/kernel_trace.py BUILD_DIR``. For each kernel it writes the
memory image (``NAME.hex``), the entry PC (``NAME.boot``) and the committed-PC trace (``NAME.trace``).
The trace is recorded by QEMU user mode with one instruction per translation block and no block
chaining, which stands in for Spike. The script fails when a tool is missing, when a line of QEMU's log
cannot be parsed, when the kernel exits with a non-zero status, or when the trace does not start at
the entry PC, does not end at the exit system call, leaves the image, moves to a PC other than the
fall-through after an instruction that is not a control transfer, or falls outside 10,000 to 40,000
instructions.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make netlist-sim`` synthesizes ``kh_ifu`` as ``make synth`` does and simulates the netlist with the
PDK's cell models, timing off, and the macro models of ``dv/ram``, whose port names are those of the
platform's macros. The testbench ``dv/netlist/netlist_tb.sv`` (top ``netlist_tb``) has the block's
port-level models alone, because the unit probes and test modules of ``tb`` reach into the RTL
hierarchy. No random start is asked for, so every register of the netlist starts unknown, and reset
is asserted from time 0 for five cycles.

======================  ==========================================================================
Test                    What it checks
======================  ==========================================================================
netlist_kernel_fir      The fir kernel to the end of its trace, with the back-end model checking
                        every delivered uop against the reference model, as ``kernel_fir`` does
netlist_reset_known     From reset release on, 1,000 cycles of fetch from the fir kernel's entry,
                        with every control output (iTLB and L1I valid, evict ready, rename valid,
                        APB read data, ready and error, fault valid, event, pending and safe state)
                        checked for x or z on both clock edges
======================  ==========================================================================

The control-output check also runs through the whole kernel test. ``make netlist-sim-planted``
shows that the check can fail: ``scripts/netlist_plant.py`` writes a copy of the netlist in which
the register behind ``ifu_sm_fault_pending`` has no reset and holds its power-up value (a
deliberate test bug, never applied to the product), and the target passes only if
``netlist_reset_known`` fails on that copy with the unknown output. At commit ``88f33eb`` both tests
pass, the kernel test with 37,158 uops checked in 9,968 cycles (``make netlist-sim``).

Test verdicts and known failures
--------------------------------

``scripts/run_test.sh`` runs each test under a time limit and writes three files into the result
folder (``build/test`` for ``make test``): the verdict in ``NAME.result``, the log's error lines in
``NAME.failures``, and the output in ``NAME.log``. An error line is a line that matches the
simulator's error-line pattern (``sim_error_line`` in ``tools/flow.mk`` for ``make test``,
``COV_ERROR_LINE`` in ``dv/coverage/coverage.mk`` for the Verilator runs). Each ``$error``,
``$fatal``, failed assertion and run-time error of the simulator, such as a failed ``$cast`` or an
access through a null handle, prints one. ``NAME.failures`` holds only the matching lines, so it
misses any further line of a message and any error that the simulator prints in a form that the
pattern does not know. A run passes when it exits 0 within the limit and prints ``TEST PASSED``, no
``TEST FAILED`` and no error line.

The top-level testbench reports each failed check through ``fail()`` in ``dv/tb/kh_tb_pkg.sv``, and
a unit testbench that uses pins through its own ``fail()``. Their ``$error`` prints the message
after the marker ``test failure:``. That line, in the form that the simulator gives it
(``sim_failure_line`` and ``COV_FAILURE_LINE``, which take it only from the testbench files), is the
testbench's own failure line. Every other error line counts against the run, even one that carries
the marker, such as a bound checker's ``$error``.

A test that fails on a known issue stays in the test list and gets a line in
``dv/tests/known_issues.txt``, with one or more pins after its name and then the reason:

==================  ==============================================================================
Pin                 Matches
==================  ==============================================================================
``pin="TEXT"``      a failure message equal to the text
``pin-re="REGEX"``  a failure message that the Python regular expression matches as a whole
==================  ==============================================================================

A pin names the exact message that the test is known to print. Where the two simulators print
different figures, the line holds one pin for each message. A ``pin-re`` may hold only literal text
(with metacharacters escaped), digit classes (``\d`` or a range such as ``[0-9]`` or ``[0-3]``,
alone or followed by ``+`` or a count such as ``{1,3}``) and choices of literal numbers such as
``(4|2)``. The summary refuses any other ``pin-re`` and fails, as it does for a line that names a
test without a pin and for a pin on a name that is no test.

``scripts/test_summary.py`` reports a listed test that fails as ``KNOWN``, which does not fail
``make test``, only when the run ended at the testbench's own ``TEST FAILED`` and every error line
is a testbench failure line whose message a pin matches. Any other failure of the test makes it
``FAIL``. ``make coverage`` judges its Verilator runs by the same rules. A listed test that passes
is reported with a note, so that you can remove its line.

A shortfall of a test's own stimulus or of a performance figure is checked last in the test, with a
message that names what was measured. The test's checks of correctness, such as the reference model
on every uop, the retired-way check of ``review_train_retire`` and the jump counts of
``train_queue_burst``, then still fail it with lines that no pin matches.

``make verdict-check`` checks these rules without a simulation. ``scripts/verdict_check.py`` plants
logs of both simulators, each with error lines as the simulator prints them
(``tools/sim_error_lines.txt`` and ``dv/coverage/verilator_error_lines.txt``), passes them through
``run_test.sh`` and then through the summary or the coverage report with planted lists, and compares
each verdict with the one that the rules above give. The cases cover a pinned failure, another or an
extra message, a failed assertion, a ``$fatal``, a checker's error that carries the pinned message,
a run-time error of the simulator after ``TEST FAILED`` or in a passing run, a run without
``TEST FAILED``, a crash, a time-out, a pin that matches only part of a message, a ``pin-re`` of any text
or with a choice of text, a listed test without a pin, a pin on a name that is no test, and the
``fails`` lines of ``dv/coverage/verilator_tests.txt``. A case that shows a script letting a failure
pass would be marked with its known issue and reported as a gap, which does not fail the target
while that issue stays listed. No case is marked so. On copies of ``scripts/`` with deliberate test
bugs the check failed for each bug that changes a verdict: a ``pin-re`` searched instead of matched
whole, error lines other than the testbench's failure line skipped, any ending of a run taken as the
test's own verdict, the check for a pin on a name that is no test left out, the marker taken from
any error line, the ``pin-re`` check left out, and an error-line pattern of ``make test`` without
the run-time errors.

Seed soak
---------

``make soak`` runs the randomized lines of the test list again on seeds other than their own, to look
for corrupted uops and hangs that the listed seeds miss. It is not part of CI. Each line that
``SOAK_TEMPLATES`` names runs once for every seed in ``SOAK_SEEDS`` (1001 to 1020 unless you give
others), with the line's plusargs and, for a ``+random_start`` line, a random start state drawn from
that seed. The logs go to ``build/soak/LINE_seedN.log``. ``scripts/soak_summary.py`` then prints the
runs, passes and failures of each line, the uops committed and cycles run by the passing runs, and the
first error of every failing run. It fails on a failed run, a result it cannot read, and a line of
``SOAK_TEMPLATES`` that is not in the test list or has no run. Every run checks each delivered uop
against the reference model, and a hang ends it at the cycle watchdog or the cycle limit. A failing
seed becomes a line of the test list.

The default lines of ``SOAK_TEMPLATES`` are ``random_101``, ``random_start_11``,
``ucache_random_201`` and ``btb_bogus_random_301``, and the lines of the tests whose program, faults
or stimulus are drawn from the seed: ``garbage_1``, ``loops``, ``isa``, ``illegal``, ``poison``,
``access_fault``, ``redirect_offsets``, ``rename_backpressure``, ``reset_mid``,
``reset_first_cycle``, ``target_fault`` and ``apb_safety``. The other lines also draw latencies and
stalls from the seed, but they are not in the soak.

The last whole soak ran on the tree of commit ``22dde8a``. Its design RTL is the present one (only
checkers and cover points in ``rtl/checkers`` have changed since), and its testbench is older. Every default line ran on seeds 2001 to 2006, and the first four lines also on
2007 to 2030 (``make -j2 soak`` with ``SOAK_SEEDS`` set to 2001 to 2006, then with
``SOAK_TEMPLATES`` set to the four lines and ``SOAK_SEEDS`` to 2007 to 2030). No test line used
these seeds. No run failed, so no seed was added to the test list. Every run of ``random_start_11``
took exactly the cycles of the ``random_101`` run with the same seed, and the two logs differ only
in the test name and the simulator's note on the random start state.

.. list-table:: Seed soak at ``22dde8a`` (``make soak``)
   :header-rows: 1
   :widths: 30 12 12 12 17 17

   * - Test
     - Seeds
     - Passed
     - Failed
     - Uops committed
     - Cycles
   * - ``random_101``
     - 30
     - 30
     - 0
     - 240,000
     - 1,195,313
   * - ``random_start_11``
     - 30
     - 30
     - 0
     - 240,000
     - 1,195,313
   * - ``ucache_random_201``
     - 30
     - 30
     - 0
     - 133,987
     - 642,475
   * - ``btb_bogus_random_301``
     - 30
     - 30
     - 0
     - 252,000
     - 615,921
   * - ``garbage_1``
     - 6
     - 6
     - 0
     - 12,000
     - 89,729
   * - ``loops``
     - 6
     - 6
     - 0
     - 120,000
     - 181,826
   * - ``isa``
     - 6
     - 6
     - 0
     - 36,000
     - 91,482
   * - ``illegal``
     - 6
     - 6
     - 0
     - 18,000
     - 158,965
   * - ``poison``
     - 6
     - 6
     - 0
     - 18,000
     - 45,646
   * - ``access_fault``
     - 6
     - 6
     - 0
     - 18,000
     - 41,976
   * - ``redirect_offsets``
     - 6
     - 6
     - 0
     - 48,000
     - 86,597
   * - ``rename_backpressure``
     - 6
     - 6
     - 0
     - 24,000
     - 121,714
   * - ``reset_mid``
     - 6
     - 6
     - 0
     - 52,842
     - 153,372
   * - ``reset_first_cycle``
     - 6
     - 6
     - 0
     - 42,035
     - 123,042
   * - ``target_fault``
     - 6
     - 6
     - 0
     - 24,000
     - 90,067
   * - ``apb_safety``
     - 6
     - 6
     - 0
     - 24,000
     - 105,339
   * - All
     - 192
     - 192
     - 0
     - 1,302,864
     - 4,938,777

``ucache_random`` has changed since ``22dde8a``, so its row does not describe the present test. The
present test was soaked on seeds 3001 to 3010 on the tree of commit ``c72e26c``, whose design RTL
and ``ucache_random`` are the present ones, and every run passed (known issue
``soak_ucache_random_reach``).

Formal proofs
-------------

``make formal`` runs SymbiYosys on the jobs in ``formal/``, one folder for each unit. A job's wrapper
instantiates the unit, leaves its inputs free except for the assumptions listed below, follows what
the rules need (a chosen uop, entry or row, an epoch, a waiting time) and states each property as a
labelled immediate assertion. Yosys reads the RTL through its built-in slang front end, so the
wrappers reach internal signals by hierarchical names. The script ``scripts/formal.py`` runs the
jobs in parallel (``FORMAL_JOBS``, 8 by default), stops a job after ``FORMAL_TIMEOUT`` seconds (240)
and writes ``build/formal/report.txt``, one line per property with its job, engine and result.

A job in prove mode runs k-induction, and its properties pass as "proved (unbounded)". A job in bmc
mode checks every trace up to its stated depth, and its properties pass as "holds to depth N
(bounded)". Every wrapper also holds labelled cover statements of the cases its properties are
about (a uop that leaves, a redirect that keeps entries, a forced run that ends after a stall, and
so on). A job ``NAME_cover`` runs them in cover mode, and each passes as "reached in step N". A
cover that is not reached fails, so an assumption that shuts one of these cases out fails the target.

A failed, undecided or timed-out job, an elaboration error, an unreached cover, or a property whose
label has no concurrent assertion in ``rtl/checkers`` fails the target. A property with a known
counterexample or a cover known to be unreached is listed in ``dv/tests/known_issues.txt`` as
``formal:NAME`` with a pin on its result, for example ``pin="FAIL (counterexample)"``. It is still run
and reported, and it does not fail the target only while its result matches the pin. A time-out, an
error and an undecided property fail the target whatever the list says, so a property with a known
counterexample needs a job of its own. A listed name that no job holds fails the target. CI runs
``make formal`` before lint and test.

Jobs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 22 30 18 16

   * - Job
     - Module
     - Sizes
     - Engine
     - Result
   * - ``apb``
     - ``kh_regs``
     - as built
     - smtbmc yices, induction depth 4
     - unbounded
   * - ``deliver``
     - ``kh_deliver`` with its merge and queue pointers
     - decode queue 4, cache queue 12, order queue 4, delivery queue 12, 2 merge segments
     - smtbmc bitwuzla, induction depth 3
     - unbounded
   * - ``deliver_power_of_two``
     - ``kh_deliver``
     - as ``deliver``, with a delivery queue of 8
     - smtbmc bitwuzla, induction depth 3
     - unbounded
   * - ``ftq``
     - ``kh_ftq`` with its training stage
     - as built (16 entries)
     - smtbmc bitwuzla, induction depth 4
     - unbounded
   * - ``scrub_one_row``
     - ``kh_safety_scrub``
     - ``TWO_SETS`` 0, queue of 8
     - smtbmc bitwuzla, induction depth 6
     - unbounded
   * - ``scrub_two_sets``
     - ``kh_safety_scrub``
     - ``TWO_SETS`` 1 (BTB), queue of 8
     - smtbmc bitwuzla, induction depth 6
     - unbounded
   * - ``bist``
     - ``kh_bist_march``
     - any row mask, 24-bit slot counter
     - smtbmc bitwuzla, induction depth 3
     - unbounded
   * - ``safety``
     - ``kh_safety`` with ``kh_regs``, ``kh_bist`` and the scrub queues
     - as built
     - smtbmc bitwuzla, induction depth 2
     - unbounded

Each job except ``deliver_power_of_two`` has a cover job on the same wrapper, at a depth of 6 to 24
cycles. No cover of a slice start is given, because the init sweep takes 1,024 cycles before the
first run. A run of ``make formal FORMAL_JOBS=2`` on commit ``11054b6`` proved all 54 properties
unbounded and reached all 17 covers, in 222 s of wall time with 2 jobs at once on a shared 8-core
machine. The longest jobs are ``ftq_cover`` at 157 s, most of it spent writing the trace of its
step-18 cover, and ``deliver`` at 56 s. Every other job takes 49 s at most.

The second delivery job runs the delivery queue at a power-of-two depth (8). The read of a queue
entry compares its index with the depth, and at such a depth a compare with the depth cut to the
pointer's width would be zero and present no uop.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - Rule
   * - ``deliver_in_order``
     - A uop chosen freely among those that enter the delivery queue leaves at rename at the place
       given by the uops ahead of it, with the payload it entered with. Because the choice is free,
       no uop is lost, duplicated or reordered. A back-end squash empties the queue after that
       cycle's transfer.
   * - ``deliver_tracked_held``, ``deliver_queue_pointers``, ``deliver_check_lanes_contiguous``
     - The chosen uop sits in the queue entry its place names, the four queues' pointers agree with
       their counts, and the check lanes are contiguous and counted. These close the induction.
   * - ``deliver_no_old_path_merge``, ``deliver_no_old_path_accept``, ``deliver_no_old_path_held``
     - Every squash starts a new epoch, which the wrapper writes into ``imm[2:0]`` of every input uop.
       No lane that leaves the merge or the skip path, no lane accepted into the delivery queue and
       no uop held in the decode queue, the cache queue or the check register carries an older
       epoch.
   * - ``ftq_pointers_never_cross``
     - The train, commit, route and enqueue pointers stay in that order within 16 entries.
   * - ``ftq_owned_once``, ``ftq_write_to_free_entry``, ``ftq_route_owned``
     - Every entry belongs to at most one of training, the back end and the router, and is free
       otherwise. The prediction pipeline writes only a free entry or the entry that training reads
       in that cycle, and the router reads only entries it owns.
   * - ``unrouted_count_matches``, ``occupancy_flags_match``
     - The count of entries that wait for the router, the flag of a caught-up router and the two
       occupancy flags, all formed a cycle early, equal the pointer expressions they stand for. The
       flag of 16 entries feeds only the register of ready in safe state, so the proof registers it
       itself.
       These close the induction.
   * - ``ftq_redirect_frees_younger``, ``ftq_flush_frees_all``
     - After a mispredict or a decoder redirect the enqueue and route pointers sit one past the named
       entry, so exactly the younger entries are freed. A flush frees every entry.
   * - ``ftq_checkpoint_kept``, ``ftq_checkpoint_named_entry``
     - An entry chosen freely keeps the history and return-stack checkpoints it was written with,
       and a redirect that names it restores the history from that checkpoint, shifted as its
       position requires, and its return stack unless a call that the decoder took names another
       entry.
   * - ``ftq_restart_squashes``
     - A safe-state restart that is not halted and meets no back-end redirect squashes and restarts
       prediction in the same cycle, and the restart PC that the FTQ registers for the next cycle is
       the resume PC.
   * - ``btb_no_retired_allocation``
     - A BTB training write leaves every retired way as it was in the row it was formed on, except
       the way that holds the transfer, under any retire mask, including one that retires every way.
   * - ``scrub_queued_once``
     - No row is queued twice or queued while its scrub is in progress.
   * - ``scrub_queue_rows_valid``
     - The valid entries form a prefix, name banks of the array, and a head taken in the cycle
       before is in progress. This closes the induction.
   * - ``scrub_never_dropped``, ``scrub_no_overflow``
     - A row chosen freely that is reported, queued or in progress stays queued or in progress until
       its response or until its slice goes offline, and no push meets a full queue.
   * - ``scrub_slice_busy_exact``, ``scrub_none_over_slice``, ``scrub_no_offer_offline``
     - ``slice_busy`` is high exactly while a row of the shown slice is pending, no scrub is in
       progress on an offline slice, and no head in an offline slice is offered.
   * - ``bist_forced_within_slot``
     - A forced run issues its last operation with at least ``FORCE_MARGIN - 2 - STALL_LIMIT``
       (10) cycles of its slot left for the drain.
   * - ``bist_unforced_margin``, ``bist_forced_margin_kept``
     - Before the force the slot is at least the operations and 15 cycles ahead, and after it the
       slot plus the stalls stays at least 14 cycles ahead. These close the induction.
   * - ``safe_restart_within_budget``, ``safe_restart_next_cycle``
     - A safe-state cause outside safe state raises ``safety_ftq_restart_valid`` in the next cycle,
       within the 64-cycle entry budget.
   * - ``bist_slice_start_clean``
     - A slice goes offline only in the cycle after ``kh_bist`` showed it with
       ``safety_bist_slice_clear`` high, and stays the same while offline. This is the slice start
       that the scrub jobs assume, proved here with ``kh_bist`` and the scrub queues in place.
   * - ``fault_event_presented``, ``fault_event_held``
     - A queued event is presented in the cycle after the output is free, and a presented event
       stays unchanged until the safety manager takes it.
   * - ``apb_no_ready_in_reset``, ``apb_no_error_in_reset``, ``apb_no_write_in_reset``
     - While ``rst_n`` is low no transfer completes, no error is given and no write strobe reaches
       the controller.
   * - ``apb_error_exactly``, ``apb_refused_read_zero``, ``apb_refused_write_no_strobe``
     - PSLVERR is high exactly in a completing access to an unmapped address, a write to a register
       whose fields are all read-only, or a write with a partial strobe. The wrapper's map is written
       from ``rtl/regs/kh_regs.csv``. A refused access reads zero and writes nothing.

Assumptions
~~~~~~~~~~~

Every wrapper starts in reset and, except that of ``apb``, then stays out of it. The ``apb`` wrapper
(``formal/apb/kh_regs_formal.sv``) leaves ``rst_n`` free after the first cycle, so that reset can
be asserted again in any cycle, as its properties of an access in reset need. The other assumptions
are:

- ``deliver``: input lanes are contiguous from lane 0, cache lanes carry no refetch or end-only
  lane and close the segment on their last lane, and every valid input carries the current epoch.
- ``ftq``: a mispredict or a decoder redirect names a routed entry, as the interface requires.
- ``scrub_*``: a head is taken only when offered, reports stop two cycles after the hold rises (the
  lookups already in P1 and P2), and a slice goes offline only in the cycle after it was shown with
  ``slice_busy`` low, and stays the same while offline (``bist_slice_start_clean`` proves this
  of ``kh_bist`` and ``kh_safety``).
- ``bist``: the run starts with its slot at least the operations and ``FORCE_MARGIN`` ahead, stays
  forcible, is offered without a break until its last operation and takes no load meanwhile, and a
  forced operation waits at most ``STALL_LIMIT`` cycles in all (``MAINT_SCRUB_LATENCY_MAX``, 4, for a
  scrub already in progress on its bank).
- ``safety``: delivery is never halted behind a trap uop.

Bound checkers
~~~~~~~~~~~~~~

Each property is also a concurrent assertion of the same label in a bound checker, which every test
that builds its unit runs in the simulator: ``kh_deliver_order_checker``, ``kh_ftq_owner_checker``,
``kh_ftq_checker`` (``unrouted_count_matches``, ``occupancy_flags_match`` and
``btb_no_retired_allocation``), ``kh_scrub_queue_checker``, ``kh_bist_slot_checker``,
``kh_bist_start_checker``, ``kh_safety_progress_checker`` and ``kh_regs_apb_checker``. In
simulation the delivery checker follows every uop with a model queue instead of one chosen uop, and
it checks the old-path rules as "nothing is left in the queues or the check register after a
squash", because a testbench cannot mark its uops with an epoch. The FTQ
checker keeps the checkpoints of every entry. The scrub checker judges the slice rules only for a
slice that started after its rows showed no scrub, and the BIST checker judges only runs that meet
the job's assumptions, because the unit testbenches also drive late runs and offline slices directly.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The entry budget is proved from the cause to ``safety_ftq_restart_valid`` and the FTQ's squash. The
  path from the squash through the router to the first safe-state iTLB request is measured by the
  safe-state tests, not proved, and a request while delivery is halted is the known issue
  ``entry_budget_halted``.
- The BIST proof covers the March sequencer with the slot counter modelled in the wrapper. That the
  scheduler reaches the run in time, which depends on ``offline_ready``, is not proved.
- An event is presented in the cycle after the output is free, but the latency of one event among
  others of higher priority is not bounded.

Coverage
--------

The simulator of ``make test`` counts no line or branch coverage, so ``make coverage`` builds the
testbenches of ``make test`` once more in Verilator 5.052 and runs their tests on the same plusargs
and seeds. Verilator counts three things:

- lines and branches (``--coverage-line``) of the RTL of ``rtl/kh_ifu.f``. The config
  ``dv/coverage/coverage.vlt`` turns the count off for ``dv/`` and ``rtl/checkers/``, and the
  report reads only the files of ``rtl/kh_ifu.f``,
- the test-plan cover points (``--coverage-user``) of ``rtl/checkers/kh_cover_points.sv``,
- the cover properties of the unit checkers, which the report lists without judging them.

The cover points are bound into ``kh_ifu`` and listed in ``rtl/kh_ifu_checkers.f``, so the
simulator of ``make test`` runs them too. Each prints its hit count at the end of a run
(``cover point: PATH COUNT``) in both simulators, and the report sums these lines over the
top-level runs of the simulator and of Verilator. The report does not take the test-plan counts from
Verilator's data files, because there a cover point inside a generate loop (``g_array``,
``g_lanes``) has one name for all its iterations.

Verilator runs the top-level tests as well. By default it copies every task and function into
each call site, and the testbench and reference model call theirs from many sites, so a build of
``tb`` that way took 17 minutes and 6.8 GB to verilate and wrote 1.6 GB of C++. Every task and
function of ``dv/tb`` (the RAM registry and its backdoor classes apart), of
``dv/model/kh_ref_pkg.sv`` and of the unit testbenches in ``dv/unit/regs``, ``dv/unit/safety``,
``dv/unit/btb`` and ``dv/unit/uop_cache_offline`` therefore carries the
``/*verilator no_inline_task*/`` metacomment below its header, and Verilator writes each one once as
a C++ function. The simulator of ``make test`` reads the metacomment as a plain comment. Two
exceptions apply:

- a task that assigns a signal which an ``always_ff`` also drives (the ``preset_first_cycle`` tasks
  of the BFMs and ``set_valid_flop`` of the micro-op cache probe) has no metacomment, and neither
  has any task that calls it, because Verilator rejects blocking and nonblocking assignments to one
  signal across a function call (``BLKANDNBLK``),
- Verilator flags a non-inlined function that uses module or package variables (``IMPURE``), and
  ``make coverage`` turns that flag off.

Add the metacomment to a new testbench task unless one of these rules applies. The top-level build
also splits its C++ into small files and compiles it at ``-O1`` (``-O0`` for the code that runs once),
which ``COV_TOP_OPTIONS`` and ``COV_TOP_CXX`` in ``dv/coverage/coverage.mk`` set.

.. list-table:: Top-level build of make coverage (``build/coverage/top/Vtb``, 4 build jobs, load average about 40)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - Wall time
     - Peak memory
     - C++ written
   * - Every task inlined
     - 17 min to verilate
     - 6.8 GB
     - 1.6 GB
   * - Metacomments and ``COV_TOP_OPTIONS``
     - 2.5 min
     - 1.3 GB
     - 66 MB

The wall time is the whole build, verilation and C++ compile. For the inlined build only the
verilation was timed. Peak memory is the largest resident size of any one process of the build, and
Verilator itself allocated 0.5 GB of it.

Four unit testbenches called their own tasks from many sites as well, and with every task inlined
the build of ``unit_regs`` under the options of ``make coverage`` was still verilating after 15
minutes. With the metacomments they build as follows, and each passes at the seed of ``make test`` (``make build/coverage/runs/unit_NAME.result``).
Most of the C++ of ``unit_uop_cache_offline`` is the micro-op cache itself. The machine was shared,
so the CPU time of the build (verilation and C++ compile, user and system) is the steadier figure.

.. list-table:: Unit builds of make coverage (``make build/coverage/unit_NAME/Vtb``, 4 build jobs, load average 70 to 97)
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Testbench
     - Wall time
     - CPU time
     - Peak memory
     - C++ written
   * - ``unit_regs``
     - 38 s
     - 27 s
     - 0.31 GB
     - 0.5 MB
   * - ``unit_safety``
     - 3.8 min
     - 88 s
     - 0.33 GB
     - 5.4 MB
   * - ``unit_btb``
     - 1.2 min
     - 53 s
     - 0.31 GB
     - 3.7 MB
   * - ``unit_uop_cache_offline``
     - 3.0 min
     - 135 s
     - 0.43 GB
     - 24 MB

A Verilator run goes on past an error to the testbench's own verdict, as in ``make test``, because
``+verilator+error+limit`` is raised, so it prints every failure that the testbench reports. A run
that passed or failed as pinned leaves coverage data, and its data counts in the figures.

The target lives in ``dv/coverage/coverage.mk``, which the Makefile includes. It builds one binary a
testbench under ``build/coverage`` (``top`` and ``unit_NAME``), runs each test into
``build/coverage/runs/NAME.log``, ``.result`` and ``.dat`` with the verdict rules of ``make test``,
and then writes ``build/coverage/report.txt``. Verilator writes the C++ of a build, and a sub-make
compiles it in the job slots of the calling make, so ``-j8`` bounds the compiles and the runs
together. The simulator's top-level runs of ``make test`` are prerequisites of the target, so a call
that names ``coverage`` and ``test`` runs each of them once for both. ``COV_SIM_RUNS=0`` reads the
logs that an earlier ``make test`` left instead:

.. code-block:: sh

   make -j8 coverage lint elab test
   make -j8 coverage COV_SIM_RUNS=0

Name ``coverage`` first, so that the top-level build, the longest single job, starts before the
test runs take the job slots. Every top-level run writes every line and branch point of ``kh_ifu``
into its data file, hit or not, so these runs give the full set of points, and a unit that no run
reaches counts as missed. The report fails when no top-level run left data.

.. list-table:: Files
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``dv/coverage/coverage.mk``
     - Builds, runs and the report, with the Verilator command line and the C++ options
       (``COV_TOP_CXX``, ``COV_UNIT_CXX``)
   * - ``dv/coverage/coverage.vlt``
     - Turns line and branch counting off outside the RTL
   * - ``dv/coverage/exclusions.txt``
     - Every exclusion from the figures, one rule a line with its reason
   * - ``dv/coverage/verilator_tests.txt``
     - Tests that Verilator does not run (``skip``) or that fail only in Verilator (``fails``, with
       pins), each with its reason
   * - ``scripts/coverage_report.py``
     - Merges the data of every run and writes the report
   * - ``rtl/checkers/kh_cover_points.sv``, ``kh_cover_points_bind.sv``
     - The test-plan cover points (``doc/testplan.rst``, section Cover points)

Coverage in CI
~~~~~~~~~~~~~~

CI ends with ``make -jN coverage lint elab test``, where N is the machine's core count, so a line or
branch figure below 90 %, a cover point that is never hit and not listed, a failing run that no pin
matches, a missing data or time file and a line that the report cannot parse each fail CI. The
specification aims at half an hour for the whole of CI.

A whole run of ``.ci/run`` in a fresh clone of commit ``bf96212``, with an empty HOME and no other
jobs on the 8-core machine, passed in 2,809 s, 1,009 s over that aim (``dv/tests/known_issues.txt``,
``ci_duration``). The long top-level runs start first (``COV_LONG_RUNS`` in
``dv/coverage/coverage.mk``), so that none of them is left running alone at the end.

.. list-table:: The run of ``.ci/run`` on commit ``bf96212``
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Wall time
     - CPU time
   * - Package check, verdict and budget checks, kernels, ``make mutants-ci`` and ``make formal``
     - 370 s
     - not measured
   * - ``make -j8 coverage lint elab test``
     - 2,439 s
     - not measured
   * - Verilator builds (17), first start to last end
     - 652 s
     - 1,723 s
   * - Verilator runs (198), first start to last end
     - 2,260 s
     - 10,689 s
   * - Whole run
     - 2,809 s
     - not measured

The build and run rows come from the build and run time files that the coverage report reads
(section Reading the report).

Differences from the simulator of make test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator draws its random numbers from its own generator, so a test with the same seed can take
other random choices than in ``make test``. A ``+random_start`` test runs with
``+verilator+rand+reset+2``, which starts every variable of the model, not only those of
``kh_ifu``, at a random value drawn from the seed. The binaries are built with ``--x-assign unique``
and ``--x-initial unique`` for that reason. Verilator simulates two states, so the checks for
unknown values cannot fail there.

Verilator 5.052 evaluates ``$past`` of a signal declared inside a generate loop with the signal of
the loop's first iteration (``dv/verilator_cases/past_in_generate.sv`` reproduces it). Inside a
generate loop of a checker, take ``$past`` of a vector indexed by the genvar, which Verilator samples
correctly, rather than of a signal declared in the loop.

The testbench holds two Verilator paths, each under ```ifdef VERILATOR``:

- the micro-op cache probe and the flop-array unit test write a valid or entry flop with a plain
  assignment where the simulator uses ``$deposit``,
- the RAM registry records only the path and shape of each wrapper, and
  ``dv/tb/kh_ram_backdoor.sv`` makes the ``peek`` and ``poke`` handles from downward paths, because
  Verilator links no upward call from a bound module whose wrapper sits in a generate loop of a
  parameterized unit. A wrapper without a handle fails the run at time 1 ns, so add a line there when
  you add a RAM. Verilator appends the name of the unnamed block to ``%m`` in the registrar, so the
  registrar cuts its path at ``.u_tb_registrar`` instead of at a fixed length.

Three constructs give other results in Verilator 5.052 than in the simulator of ``make test``, so
the testbenches and checkers avoid them:

- ``$past`` of a signal declared inside a generate loop reads the signal of the loop's first
  instance. A checker therefore declares a signal that it samples as an array outside the loop and
  indexes it with the loop variable (``take_reads`` and ``error_line_index`` of
  ``kh_uop_cache_checker``),
- a conditional between two string literals of different lengths pads the shorter one with null
  bytes, which ``%s`` prints as spaces in Verilator. Choose the string with ``if`` and ``else``,
- a variable declared with an initializer in a loop of an ``initial`` block is static, and Verilator
  initializes it once. Assign it in a statement of its own.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` is the one place where code leaves the figures. A rule is
``KIND | FILE GLOB | PATTERN | REASON``, and rules match source text, never line numbers, so they
follow the code when it moves:

- ``region`` with the pattern ``simulation only`` takes out the code under ```ifndef SYNTHESIS`` and
  the ```else`` part of an ```ifdef SYNTHESIS``,
- ``region`` with the pattern ``function NAME`` takes out that function from its header to its
  ``endfunction``, for functions that only compute parameters at elaboration,
- ``line`` takes out every line whose text matches the regular expression.

The report fails if a rule matches no line, and if a file of the RTL holds a
``verilator coverage_off`` pragma, so that every exclusion is listed with its reason in that one
file.

Reading the report
~~~~~~~~~~~~~~~~~~

``build/coverage/report.txt`` has six parts:

- Runs: the verdict of every Verilator run, and every test that Verilator skips, with its reason. A
  failed run fails the target unless it failed as pinned (section Test verdicts and known
  failures), by the pins of its ``fails`` line in ``verilator_tests.txt`` or, for a test that fails
  in both simulators, by those of the known-issue list. A top-level test that did not run and is not
  listed as ``skip`` fails the target, and so does a ``fails`` line without a pin.
- Lines and branches: hit and total per file of ``rtl/kh_ifu.f`` and summed, after the
  exclusions. A line counts once however many instances and runs reach it, and is hit when any of
  them executes it. A branch is one arm of an ``if``, ``case`` or ``?:`` in the source, hit when any
  instance takes it. ``build/coverage/missed.txt`` lists every missed line and branch with its text.
- Exclusions: each rule with the source lines and points it removed.
- Test-plan cover points: the hits of each cover point, summed over the top-level runs of both
  simulators. A cover point that is never hit fails the target unless ``dv/tests/known_issues.txt``
  holds a line named ``cover:NAME`` with the reason.
- Cover properties of the unit checkers, summed over the Verilator runs, for information.
- Time: for the builds and for the Verilator runs, the count, the wall and CPU seconds summed over
  them, and the span from the first start to the last end, with the three longest. A build that make
  did not redo keeps the times of its last build.

The target fails when the summed line or branch figure is below 90 %, when a cover point is never
hit and not listed, when a run fails other than as pinned, and when a run leaves no coverage data or
times, a passing top-level run prints no cover point line, a data line cannot be parsed or a rule
matches nothing. The verdict is the last line.
