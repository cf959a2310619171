Design review
=============

The architecture was reviewed before any RTL was written, from the requirements and the
architecture's description alone. Concrete cases were worked through the description, its budgets
were recomputed, and only faults that a failing case could show were reported. A second reading of
the description and the requirements later added the cases D1 to D5. Each case below either changed
the architecture or the specification, or its Fix column says why nothing was changed. The last
column names the project test, make target or unit that covers the case.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A loop window ends with a straddling load. Served from the micro-op cache, the next block starts
       at the window base, so the upper half of the load is decoded as an instruction.
     - High
     - A continuing segment starts at the previous segment's actual end PC, the line's end PC or the
       aligner's position. The continuity check catches what remains.
     - ``straddle`` (decode path); ``ucache_r1_straddle_loop`` (cache path)
   * - R2
     - A stale BTB entry ends a block not taken at a bogus second branch inside the real instructions,
       and a compressed instruction is lost.
     - High
     - Every uop is checked against the resume PC, and a predicted end must fall on the end of a
       transfer of the predicted kind. Fall-throughs of predicted branches are predicted boundaries.
     - ``btb_bogus_kernel_*`` and ``btb_bogus_random_*`` (entries planted through the BTB backdoor in
       running programs)
   * - R3
     - Safe-state entry three cycles after a mispredict finds an empty delivery queue and restarts on
       the old path.
     - High
     - A resume PC register is loaded by every redirect and advanced by every uop entering the
       delivery queue. Safe entry and exit restart there.
     - Resume PC in ``redirect_offsets`` and ``random_*``; safe-state entry in ``safe_r3_redirect``
   * - R4
     - A call is followed by a one-block leaf function. The return-stack read in P0 misses the push
       made in P2, so every short return mispredicts.
     - High
     - The return stack is read and updated in P2 in block order and checkpointed when P3 writes the
       block.
     - ``ras_leaf_calls``
   * - R5
     - A block predicts two branches not taken and the second is taken. Repair shifts "1" instead of
       "01" into the history.
     - Medium
     - Repair shifts a zero for each conditional slot before the branch, then its own bit.
     - ``unit_history_repair`` (``make test-history_repair``)
   * - R6
     - After a flush one upset sets a valid flop again, and a line of the old process hits with clean
       codes.
     - High
     - Two valid flops per line. A line hits only when both are set, and a mismatch is a detected error.
     - ``ucache_r6_valid_flip``
   * - R7
     - An aligned 4-bit burst gives a zero syndrome under one extended Hamming code, and wrong uops reach
       rename.
     - High
     - Eight bit-interleaved groups per line, each with its own detection code. Every error of up to 3
       bits and every burst of up to 24 bits is detected.
     - ``unit_ecc``; ``ucache_r7_line_errors`` and ``ucache_r7_line_errors_2``
   * - R8
     - A way retires for a stuck bit, and BIST then fails on the retired way and holds the unit in safe
       state.
     - High
     - Retired ways are written but masked from the compare. A hard fault confined to one active BTB way
       retires that way.
     - ``bist_r8_btb_way``; ``safe_bist_fault`` (stuck bit in another array)
   * - R9
     - An upset in a slice under test, or a scrub racing a slice start, makes a miscompare and enters
       safe state.
     - High
     - Writes to offline rows are dropped, a slice starts only with no scrub pending to its rows, and
       only a repeated miscompare at the same row and bit is a hard fault.
     - ``bist_r9_upset``
   * - R10
     - A full FTQ of uncommitted entries, stalled commit and every fetch slot held by squashed requests
       stop safe entry from fetching.
     - Medium
     - One FTQ entry and one fetch-buffer slot are reserved for the first safe-state block, and the
       bound ends at the first safe-state iTLB request.
     - ``safe_r10_full``
   * - R11
     - A 7-uop loop of 22 bytes needs two lines a cycle and runs at 3.5 uops a cycle.
     - High
     - Blocks of up to 32 bytes across two windows, two BTB sets read in P1, two micro-op cache lines
       read a cycle.
     - Measured, and not met at every offset. ``loop7_offsets`` reports 6.000 uops a cycle at start
       halfwords 0 to 6 and 3.500 at 7 to 15, where the backward branch starts in the next window,
       and does not check the figure (``make run-test TEST=loop7_offsets`` at ``999e491``, known
       issue ``loop7_rate``). ``make throughput`` measures the kernels
   * - R12
     - At one block a cycle with commit 1 to 20 cycles after delivery, the FTQ would need 17 to 26
       entries.
     - High
     - The specification states the commit latency that 16 entries sustain. The back-end model commits
       correct-path uops a fixed few cycles after rename.
     - ``commit_sweep_*`` and the sweep in ``make throughput``
   * - R13
     - Lookups take the bimodal and tagged-table ports every cycle, so training updates are dropped and
       BIST finds no idle cycle.
     - Medium
     - Two banks per table, training writes carry a whole row and are skipped when they equal the row
       they were formed on (L10), the BTB reuses a set read in the previous cycle, and a BTB write that
       waited 16 cycles takes the port.
     - Dropped training writes and forced BTB writes reported by ``make throughput``; BIST slices
       ending within their slots under kernel load in ``bist_loss_*`` and ``make bist-pass``
   * - R14
     - The BIST counts were wrong, and dividing a period by the number of slices is a divide on a
       signal.
     - Medium
     - Counts recomputed. SLICE_INTERVAL is a register, so no divide is needed.
     - ``bist_full_pass`` (compressed interval); ``make bist-pass`` (reset interval, outside CI)
   * - R15
     - The P1 override and P2 come to about 3.2 and 3.4 ns against 2.5.
     - Medium
     - Per-way comparisons with the earlier guess run beside the tag compare, P2 compares only what it
       changes, and the FTQ write moves to P3.
     - ``make synth`` (the paths that still fail are in the README's known issues)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Lines are tagged by PC alone, so after a trap into machine mode, or a return to user mode, a line
       cached under the other mode and translation hits at the same address. A user jump to a cached
       supervisor address also skips the iTLB and loses its page fault.
     - High
     - The back end must set the cache flush flag on every redirect that changes the privilege or the
       translation mode of fetch, as well as for FENCE.I, SFENCE.VMA and satp writes. The interface
       specification states this.
     - ``ucache_flush_during_fill`` for the flag's effect; setting it on a mode change is the back
       end's duty, which the interface specification states
   * - D2
     - A stale BTB entry predicts a 2-byte jump at the last halfword of a window where a 32-bit
       instruction starts. The aligner holds its first half, the jump target fails the continuity
       check, and fetch restarts at the same PC, where the same entry hits again. Fetch loops forever.
     - High
     - The aligner gives up a first half that no window will join as an incomplete lane, which the
       continuity check refetches without the retry mark, and a restart after a decoder redirect is
       formed sequentially, ignoring every predictor hit, unless the decoder took a transfer to a target
       that is not the last halfword of a window. Training from the decoder redirect clears the way.
     - ``btb_straddle_jump``, ``btb_straddle_self``, ``unit_align``
   * - D3
     - A BIST slice leaves micro-op cache rows at zero while the lines stay valid. An all-zero word is a
       valid codeword, so zeroed uops reach rename.
     - High
     - At slice start, both valid flops of every line with a tag or data row in the slice are cleared,
       lookups already reading them are cancelled, and fills to those lines wait until the slice ends.
     - ``unit_uop_cache_offline``; ``bist_full_pass`` and ``bist_loss_*`` with every uop checked by
       the reference model
   * - D4
     - PCs of 39 bits alias 40-bit physical code and drop the non-canonical bits of jump targets, so
       code at 0x80_8000_0000 hits lines of 0x00_8000_0000 and a jump to a non-canonical Sv39 address
       fetches instead of faulting.
     - High
     - PCs, tags and the iTLB address are 40 bits, and the back end flags targets that a PC cannot hold.
       The unit then delivers a fetch-fault trap uop at the target.
     - ``target_fault``; ``high_address``
   * - D5
     - The BIST budget counted 3,840 rows and left out three tagged tables and the micro-op cache, so a
       full pass at 65,536 cycles a slice takes about 6 million cycles.
     - High
     - Slices are counted from the arrays as built, 92 with the micro-op cache, and SLICE_INTERVAL's
       reset value of 40,960 gives a pass of 3,768,320 cycles.
     - ``bist_full_pass`` (compressed interval); ``make bist-pass`` (reset interval, outside CI)

Review of the safety controller
-------------------------------

The specification of the safety controller (``doc/units/safety.rst``) and the register map were
reviewed in the same way once the controller, BIST and the register block were built, from the
requirements, the interface specification and the safety, BTB and prediction documents, without the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Every exit condition holds, and in that cycle a register request, a pin edge or a BIST hard
       fault arrives. The exit is decided from flops, so the unit leaves safe state and the new cause
       is lost.
     - High
     - Any cause that comes in safe state clears the re-enable permission, and a cause in the cycle of
       the exit stops it.
     - ``unit_safety`` (its model follows the rule in every cycle); at the top level
       ``safe_exit_request`` (a register request), ``safe_exit_pin`` (a pin edge) and
       ``safe_exit_bist_fault`` (a BIST hard fault), each one cycle before and in the exit cycle
   * - S2
     - A safe-state restart in the cycles between a redirect with a target fault and its trap uop
       reloads P0 at the target without the fault, so the unit fetches the target and delivers its
       bytes as uops.
     - High
     - A restart made before any uop has entered the delivery queue since the last back-end redirect
       carries that redirect's target fault.
     - ``unit_ftq_restart`` (restarts with a target fault against its reference queue)
   * - S3
     - ``WAY_COUNT`` never decays. At one upset every 10,000 cycles over the prediction arrays a BTB
       way counts a corrected error about every 54,000 cycles, reaches the limit of 64 after about
       3.5 million cycles, and with two ways retired the third retirement enters safe state.
     - High
     - Each nonzero way count loses one every 32,768 cycles unless the way counts or is written in
       that cycle.
     - ``unit_safety`` (phase decay) and ``unit_regs`` (decay against writes and increments);
       ``make decay-run`` (4,000,000 cycles at the stated upset rate, outside CI)
   * - S4
     - In safe state every FTQ entry and fetch slot may be used, so a re-entry right after an exit,
       with commit stalled, finds the reserved entry and slot taken and waits for commit.
     - High
     - In safe state only the first block after a restart of the safety controller may take the
       sixteenth entry. Decoder and back-end redirects do not grant it, because in safe state every
       taken jump is a decoder redirect and a block behind one would fill the entry.
     - ``unit_ftq_restart`` (ready rule in and out of safe state); ``safe_exit_request`` (re-entries 1,
       2 and 3 cycles after an exit with commit stalled)
   * - S5
     - A micro-op cache fill sets its valid flops after a slice of its rows went offline, so after the
       slice the line hits on rows that BIST left at zero.
     - High
     - None needed in the cache as built: a fill writes its tag, its line and its valid flops in one
       cycle, waits while either array is offline, and the clear of the slice's lines holds in every
       cycle of the slice.
     - ``unit_uop_cache_offline`` (fills held, slice lines cleared, no hit on rows that BIST wrote)
   * - S6
     - A BTB cancel of a block with a target fault was thought to leave P0 stopped, so the trap uop
       never came.
     - Medium
     - None needed: the cancel clears the stop and its replay sets it again. The prediction document
       states this.
     - ``restart_cancel_fault`` (a BTB upset in the target's set of every redirect with a target
       fault, so that the faulting first block is cancelled in P2, and its trap uop still comes)
   * - S7
     - ``halted`` is sampled in the cycle the cause is registered, one cycle before the restart, so a
       trap uop entering the delivery queue in that cycle is followed by a restart and new fetches.
     - Medium
     - The FTQ ignores a restart in a cycle in which delivery shows ``halted``.
     - ``unit_ftq_restart`` (restarts with delivery halted, counted and required)
   * - S8
     - A safe-state request while delivery waits behind a trap uop for a long load is served only
       after the back end's redirect, which can be hundreds of cycles.
     - Low
     - None in the design: no fetch is useful before that redirect. The interface specification
       states that the 64 cycles leave out this wait, and ``ifu_sm_safe_state`` rises within the
       budget.
     - ``meet_entry_halted`` (``ifu_sm_safe_state`` high 20 cycles after a request while delivery
       waits, and fetch at the trap's target after its flush). The wait is the known issue
       ``entry_budget_halted``
   * - S9
     - A BIST retirement refused at the retire limit leaves BIST rerunning the same slice forever.
     - Low
     - ``kh_safety`` tells ``kh_bist`` of the refusal, and BIST moves on as for any other hard fault.
     - ``unit_bist`` (refused retirement in and out of safe state), ``unit_safety`` (phase retire)
   * - S10
     - An upset in another way during a confirming rerun widens the fault's groups, so a fault that
       should retire one way is taken as fatal.
     - Low
     - The groups of a hard fault come only from the reads that repeat the recorded row and bit.
       Other miscompares of that run count as a transient.
     - ``unit_bist`` (stuck bit in way 2 with an upset in way 0 during the rerun)
   * - S11
     - A forced BIST run starves a scrub that was taken before it, past its four-cycle limit.
     - Low
     - A scrub in progress holds its bank against forced requests, which wait at most two cycles.
     - ``unit_btb`` and ``unit_tage_maint`` (their models check ``request_ready`` in every cycle)

Review of the training change
-----------------------------

The change that merges training writes and forwards rows into newer trainings was reviewed from its
description before any of its RTL was written. The built design is described in
``doc/units/bpu_ftq.rst``, section Training.

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L8
     - A mark taken at prediction can be younger than writes that the prediction read missed, because
       a row reaches its array late when the bank is busy or P3 holds. Small pointers in a file of
       eight rows also alias after 16 writes.
     - High
     - No mark. Stage 1 forwards the youngest copy of the row from the entry in stage 2, the push
       register, the queue slots and a file of recent array writes. A recent write stays live until
       the train pointer reaches the enqueue pointer of its write cycle plus 3, compared for
       equality so that nothing aliases, and an eviction of a live row is counted.
     - ``train_short_loop`` (arrays equal the model at the end, no eviction counted)
   * - L9
     - Without a compare against stage 2, a loop of one block loses every other outcome, and a
       pattern r, q, r can write q's slots into r.
     - High
     - Stage 1 compares its rows with the rows of the entry in stage 2. On a match stage 2 trains on
       that entry's write, taken from the queue's push register.
     - ``train_short_loop``
   * - L10
     - Skipping an unchanged write against the stored row loses the second write of a bimodal
       taken-then-not-taken pair, and a provider update can land on a slot that now holds another
       tag.
     - High
     - The write is skipped only when it equals the row it was formed on. Stage 2 finds the provider
       and the alternate again from the tags of the forwarded rows, so a slot that no longer holds the
       entry's tag is a miss.
     - ``train_short_loop``
   * - L11
     - A merge into the head in the cycle the array takes it is lost, and a merge into a waiting head
       breaks the rule that a waiting write stays unchanged.
     - High
     - The head is never merged into. A write to the head's row takes a new slot or merges into a
       later one.
     - ``train_short_loop``, and the bound checkers of the tables and the ITC (a waiting write keeps
       its row)
   * - L13
     - The BTB is not covered by forwarding, so in a cold loop two trainings can allocate the same
       way of one set and one entry is lost.
     - Medium
     - BTB writes are merged and forwarded by set like the other rows. The look-up runs in stage 2
       on both windows' sets and the entry ahead is followed in stage 3, so a training sees every
       earlier write to its set.
     - ``train_btb_cold_loop`` (no write to the loop's set leaves out a transfer, every transfer
       held by one way at the end)

Review of the restart path
--------------------------

The change for a shorter redirect refill, which touched the prediction pipeline, the FTQ, fetch,
delivery and the micro-op cache, was reviewed from its description before any of its RTL was
written. The built design is smaller than the reviewed description and is described in
``doc/units/bpu_ftq.rst``, section Redirect refill. It writes no block into the FTQ ahead of P3, shows no lookup in the acceptance cycle
and builds no ``straddle_into``, so the cases that concern those parts have no mechanism left to
fail. The router never waits for the early result. The tests named below run at the top level with
the reference model and every bound checker.

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - P2 overrides the first block after a restart while the FTQ fills. The repair write waits for
       ``ftq_bpu_ready`` while the early block's uops are already delivered, and the later internal
       squash refetches them, so they are delivered twice.
     - High
     - No early write, repair or internal squash. P3 writes the first block once, after P2's
       decision, and the FTQ's write bypass shows it to the router in that cycle.
     - ``restart_ftq_full`` (commit latency 40, mispredicts that keep 11 or more entries, refill
       blocks waiting for the full FTQ, P2 overrides in the refill); ``restart_keep14`` (commit
       latency 120, the first block overridden in P2 after mispredicts that keep 14 or more entries,
       and waiting for the full FTQ)
   * - L2
     - The first block is shown as early while no early result exists: (a) the FTQ was full, or an
       eviction notice dropped the held result, (b) a target-fault redirect or safe state made no
       early lookup. The router waits forever.
     - High
     - The FTQ raises the early lookup only for a back-end or decoder redirect without a target
       fault, outside safe state. The router uses the early result only when
       ``ucache_fetch_early_ready`` is high in the cycle it accepts the block, and otherwise looks
       the block up. A notice, a flush or an offline array drops the held result.
     - (a) ``restart_ftq_full``, ``restart_rename_stall``; (b) ``restart_target_fault``.
       ``kh_ftq_checker`` (``early_lookup_rule``) and ``kh_uop_cache_checker`` (``a_early_asked``)
   * - L3
     - Early lanes lack the block's fields (``pred_taken``, ``pred_target``, the ``next_pc`` of the
       lane that ends an ``END_TAKEN`` block, ``ftq_index``), so a cached one-block loop entered by a
       redirect mispredicts every iteration.
     - High
     - U2 takes the block, its end and its FTQ index from the router when the early result is routed,
       and builds the lanes with the same logic as for any lookup.
     - ``restart_cached_loop`` (no decoder redirect inside the loop's window). With a deliberate test
       bug that keeps the early lookup's empty block in U2, applied to a copy of the RTL, the test
       failed with 20 such redirects. That figure was recorded with commit ``43cd2e2``, and the run's
       command was not recorded
   * - L4
     - A lookup shown in the acceptance cycle is lost when ``ucache_fetch_lookup_ready`` is low.
     - High
     - The lookup in the acceptance cycle was not built. Lookups are shown from the flight queue as
       before. The early routing has no lookup handshake, and a block accepted without it is looked
       up from the flight queue.
     - ``restart_rename_stall`` (rename stalls of 20 cycles or more while the FTQ streams, early
       routings during a stall)
   * - L5
     - A repair is raised although no early write was taken.
     - Medium
     - No repair exists.
     - No test, nothing to cover
   * - L6
     - A P2 cancel for a BTB error after the early write leaves the early entry with stale training
       rows and a continuity failure.
     - Medium
     - No early write. A cancel replays the block from P0 as before, and the router routes the
       replay, which starts at the restart PC, against the early result.
     - ``restart_cancel`` (a BTB upset in the restart target's set at each directed flush, so that the
       first block is cancelled in P2 and its replay is routed against the early result)
   * - L7
     - With the uBTB direction bit, P2 agrees with the guess while the early-written block, P1's,
       differs.
     - Medium
     - No early write. P3 writes P2's final block, with or without ``tagged_direction``, which only
       changes whether P1 overrides.
     - ``restart_ftq_full`` (P2 overrides in the refill); ``restart_keep14`` (P2 overrides of the
       first block itself)
   * - L12
     - ``first_p1`` must be set when P0 loads the restart and carried through P1 and P2, and cleared
       by a restart or a P2 cancel.
     - Low
     - No block is marked. The cache marks its early lookup from ``ftq_ucache_early_valid`` and
       clears it with the next squash, a drop or its routing.
     - ``kh_uop_cache_checker`` (``a_early_asked``, ``a_early_target``) in every top-level test
   * - L14
     - A ``straddle_into`` lookup reads a tag bank that another lookup reads in the same cycle.
     - Low
     - ``straddle_into`` was not built. The early lookup reads the tags through U0 like any lookup,
       one lookup a cycle.
     - No test, nothing to cover

Review of the BTB training forwarding
-------------------------------------

The change that merges and forwards BTB training writes (L13 above) was reviewed from its
description before its RTL was read, together with the prediction change that makes the BTB set
depend on the start of the reading block. The built design is described in
``doc/units/bpu_ftq.rst``, section Forwarding and merging.

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - With a set index that depends on the reading block's start, look-up keys, the follow compare
       and the written set formed from different PCs name different sets. A training then copies
       one set's ways into another, and copies of set B are never found.
     - Medium
     - Each window's set is formed once in stage 2 from the package's set function, registered, and
       used for the look-up, the follow compare and the written set.
     - ``train_btb_cold_loop`` and ``train_btb_cold_windows`` for transfers trained through the
       first window of their blocks, ``train_btb_set_b`` for a branch trained through the second
       window
   * - T2
     - The checker's retired-way property compares a write with the stored row, so it fails on a
       correct write formed on a forwarded copy when RETIRE changes between two trainings of a set.
     - Low
     - The property compares with the row the training was formed on.
     - The property runs in every test. ``review_train_retire`` changes RETIRE between trainings
       of one set and checks the retired ways by backdoor (known issue ``review_train_retire``)
   * - T3
     - A write dropped on a full queue is still the base of the next one or two trainings of its
       row, which may then write nothing, so the outcome is lost where a design without forwarding
       would have kept it.
     - Low
     - The push register is not offered to a look-up in the cycle its write is dropped, and a
       training that followed a dropped write writes its row even when unchanged. This holds for
       all five queues.
     - Not checked. ``train_queue_burst_short`` fills the BTB queue in every burst (19 of 19
       bursts, 20 writes dropped, ``make run-test TEST=train_queue_burst_short`` at ``999e491``),
       but it accepts as many missing jumps as writes dropped, so it cannot see a lost rewrite
       (known issue ``btb_dropped_write_rewrite``). ``review_train_queue_full`` never fills the
       queue (known issue ``review_train_queue_full``)
   * - T4
     - A cold loop of three compressed jumps and a branch in the first half of the window at
       0x80060000, with the head at the window base, was reported to end with its set holding only
       the branch after four BTB writes, of which the test's write follower saw one.
     - None
     - No change, because the failure does not reproduce. ``train_btb_cold_loop`` passes, and its
       set ends with all four transfers (``make run-test TEST=train_btb_cold_loop`` at
       ``999e491``). A trace of the training stages, recorded with commit ``bed16ca``, showed each
       training after the first formed on the previous write from the BTB queue's look-up, and
       neither cold test training through set B or meeting the write ahead in stage 3, so
       ``train_btb_set_b`` covers set B.
     - ``train_btb_cold_loop``, which fails against a copy of the RTL without BTB forwarding, and
       ``train_btb_set_b`` (``doc/testplan.rst``). Known issue ``btb_follow_unexercised``

Review of the prediction change
-------------------------------

The change that added ``tagged_direction`` to the uBTB and the start half to the BTB set index was
reviewed from its description and the specification, before its RTL was read. The cases below were
worked with a model of the index and block rules. The change was built with the fixes in
the table, and ``doc/units/prediction.rst`` describes the result.

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Set B read with the reader's start half. A loop whose head is in the second half of a window
       and whose backward branch lies in the next window never learns the branch in the first
       block's set B, because the branch is trained through the second block, so every iteration
       takes two blocks.
     - High
     - Set B is the next window's first-half set, the set A of a block that starts at the window
       end. The error report carries the start half in ``index[10]``, and the safety controller
       takes set B from ``btb_next_set`` for its scrub and the retirement record.
     - ``unit_safety`` checks the scrub rows and the record with a random start half in the
       report.
       ``loop7_offsets`` gives the figures of R11. The same figures for the design without the
       start half were recorded with commit ``97de78f``, and the run's command was not recorded.
       ``review_loop7_blocks`` and ``review_loop7_second_half`` count blocks per pass and still see
       two blocks a pass at some start offsets (known issues)
   * - B2
     - Under a P1 defer, the P2 target compare of a return or indirect jump and the BTB fallback
       judged against P1's bimodal block, not the block P0 followed.
     - Medium
     - The built P2 judges the target change with its own directions (``transfer_ends_p2``), so a
       deferred block that ends at the transfer compares its target, and the BTB fallback always
       overrides. ``kh_bpu_checker`` asserts that a P2 block that is neither overridden nor
       cancelled equals the block P0 followed.
     - ``p2_follows_or_overrides`` in every top-level test; ``review_return_defer`` (a return from
       two call sites behind a branch whose tagged direction differs from its bimodal counter). No
       directed test of the fallback case (known issue ``defer_p2_directed``)
   * - B3
     - The start-half bit folded into tag bit 0 let windows 16 KB or 48 KB apart across a 32 KB
       boundary share a set and a tag.
     - Low
     - The bit is folded into tag bit 11, so an alias needs a change in ``pc[26]`` or ``pc[38]``.
     - ``review_btb_alias``. No block of the second half of window 0x00_8001_81c0 follows the
       planted way (0 of 400). With the bit in tag bit 0, a deliberate test bug in ``btb_tag`` of
       a copy of the RTL, 375 of 775 follow it and the test fails
       (``make run-test TEST=review_btb_alias`` at ``999e491``, and in a copy of that tree)
   * - B4
     - The probe's ``p2_after_p1_guess_hit`` also counts pairs caused by a return-stack or ITC
       target, which the defer cannot remove.
     - Low
     - Not changed. The count overstates what the bit can remove.
     - Known issue ``override_pair_count``
   * - B5
     - The new entry layout and index were missing from several documents.
     - Low
     - The prediction, micro BTB, BTB, safety and FTQ documents, the test plan and L7 above state
       the built layout and index.
     - No test, nothing to cover
   * - B6
     - ``predict_quality`` had periodic BIST turned off after it failed under the first index.
     - Medium
     - ``predict_quality`` runs with periodic BIST and passes with the fixed index.
       ``predict_quality_bist_off`` runs the same program without periodic BIST.
     - ``predict_quality``, ``predict_quality_bist_off``

Review of the layout port budgets
---------------------------------

The per-port budgets of the unit layouts (README, section Layout) were reviewed from the generator,
the split table, the generated tables and the SDC, before the final layouts were run. The review
computed the register-to-register budget of each net kind end to end and tried the generator on
edited copies of the top level.

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - On every signal between units the driver's share and the reader's share added up to exactly
       the period, so the top-level wire between the two unit pins had no time. A block port had
       the external 40% and the unit's 60%, with nothing for the wire from the block pin.
     - High
     - ``kh_pnr.sdc`` adds 50 ps to every maximum port delay, so a signal between units keeps
       100 ps and a block port 50 ps for the wire and the skew of P2.
     - ``make pnr`` (every port path of every unit)
   * - P2
     - The skew between the clock pins of two units was neither budgeted nor stated. Hold on every
       signal between units had no margin, because the driver's guaranteed earliest change equalled
       the reader's assumed earliest arrival.
     - High
     - ``kh_pnr.sdc`` takes 20 ps off every minimum port delay, so a signal between units keeps
       40 ps for hold. The README states the skew (40 ps) and the wire delay that the top level
       must hold.
     - ``make pnr``. The top level's clock tree is not built, so the skew limit is not checked
   * - P3
     - The cells of the top level (the safe-state synchronizer, the flush AND and OR, the fill AND)
       are timed by no layout run.
     - High
     - The synchronizer moved into ``kh_safety`` and the gates into ``kh_uop_cache``, so every
       cell is laid out with a unit (Review of the timing change).
     - ``make pnr``
   * - P4
     - The README still gave every unit port the earlier flat shares.
     - Medium
     - The Layout section describes the tables, the glue and reset shares, the hold share and the
       margin.
     - No test, nothing to cover
   * - P5
     - One glue share covered the two gate levels of the back end's cache flush.
     - Low
     - Each gate level of the top level gets 4%, and the reset 8% for its buffer tree.
     - ``make pnr-budgets`` and the table check of ``.ci/run``
   * - P6
     - The generator passed top-level logic it does not parse (an added ``always_ff``, an instance
       of another module, an assign to a slice), so a signal could go without a budget.
     - Low
     - The generator stops on every statement it cannot map to drivers and readers, on a clock pin
       not tied to ``clk`` and on a signal without a driver and a reader.
     - Fifteen edited copies of the top level, each refused; they are not a committed test
   * - P7
     - The SDC printed its port count twice, so the summary's count check could not fail.
     - Low
     - The SDC prints budgeted port bits against all port bits, and the summary compares them.
     - ``make pnr-summary``

Review of the micro-op cache routing and fill change
----------------------------------------------------

The change that lets a block after a window-end decode segment hit the cache (``next_base_line``
and ``cache_follows``), skips lines that the cache already holds and gives the missing continuation
of a stopped hit a place in the fill queue was reviewed twice from its description, first as
proposed (U1 to U5) and then with the short-line rules and the first mends (U6 to U14). Neither
review read the RTL. The built design is described in ``doc/units/fetch.rst`` (Routing) and
``doc/units/uop_cache.rst`` (Fill and replacement). ``hot_loop_100_1``, ``loop_shape_nest_1``,
``loop_shape_errors_1`` and ``loop_shape_errors_2`` fail on the RTL of commit ``0130da0``, from
before the change, and pass with it (``make run-test`` on a copy that holds that RTL and the present
testbench). ``loop_shape_errors_*`` shows it only for a loop from a window base without exits (known
issue ``loop_shape_errors_scope``).

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A stale line at the base of the next window behind a straddler at the window end costs a
       refetch on every pass: the segment is marked, the straddler is given up and refetched, and
       the next pass marks it again.
     - Medium
     - The router keeps one window whose end was refetched (``no_follow``) and marks no segment
       that ends there. One entry, so two such window ends in one loop still refetch in turn.
     - ``cache_review_u1_*``; ``no_follow_two_stale_1`` fails as listed (known issue)
   * - U2
     - The ``wanted`` mark also named lines that were present (a stop at the two-line limit) and
       was read long after the stop, so a missing line lost its queue place on every pass.
     - Medium
     - The mark has its own registers, loaded only by a stop at a missing, erroneous or same-bank
       continuation, and cleared when its own line is queued.
     - In part. ``cache_review_u2_*`` clears a continuation line and checks that it is written again
       or that the cache share holds. Its fill queue is never full, so the case itself is not reached.
   * - U3
     - After a window end crossed by a straddler the next window's lines start at halfword 1, which
       ``next_base_line`` does not report, so a chain of such window ends stays on decode.
     - Medium
     - Not changed. A one-halfword continuation ahead of a cache segment in one block would need the
       router, the window builder and the aligner to form a new segment kind.
     - ``cache_review_u3_*`` and ``loop_shape_compressed_*`` fail as listed (known issue
       ``ucache_straddle_chain``)
   * - U4
     - A checker property that the set still holds a skipped line would fire on a notice or an
       error clear in the skip cycle.
     - Low
     - The property reads the state that the fill compares in the skip cycle, which a clear in that
       cycle does not change yet.
     - ``kh_uop_cache_checker`` in every test
   * - U5
     - ``next_base_line`` was not defined while the cache is disabled.
     - Low
     - It is gated by the enable that gates the hit.
     - No directed test
   * - U6
     - A lookup that stopped at a short second line missed, and the whole decode of the block closed
       the longer first-window line and the next line in one cycle, so the longer line was dropped on
       every pass.
     - Medium
     - A short second line in the first line's window is treated as unread, so the hit ends at the
       first line and the remainder writes the longer line. A short second line in the next window
       still misses, and the miss marks the longer line (M1).
     - ``kernel_conv_int8``, ``cache_limit_next_window_1``, ``cache_limit_line_error_*`` and
       ``cache_limit_tag_error_*``
   * - U7
     - A marked line whose present copy sat in the stop's own bank was skipped as present, so the
       stop repeated on every pass.
     - Medium
     - The mark keeps the stop's bank, and a marked line avoids it, so such a copy is moved.
     - No directed test
   * - U8
     - The one-entry ``no_follow`` register was reloaded by any squash to a window's last halfword.
     - Medium
     - Only squashes from delivery load it. A decoder redirect to a branch target there still does.
     - Known issue of ``no_follow_two_stale_1``, which measures two stale lines. No test drives the
       redirect.
   * - U9
     - A short first line followed by a full second line ended the hit at the two-line limit, so the
       first line was never lengthened.
     - Medium
     - A short first line misses whenever the lines used stop before the block end.
     - No directed test
   * - U10
     - The push of one marked line cleared a mark loaded for another.
     - Low
     - The mark is cleared only by the push of its own line.
     - No directed test
   * - U11
     - The rule that a longer line is never shortened did not hold for a move.
     - Low
     - The rule text names the move.
     - No test, nothing to cover
   * - U12
     - The checker's skip property accepts a skipped line that must move, and no property covers the
       short-line miss.
     - Low
     - The checker follows the predecessors of each fill line and asserts that a line is neither
       skipped nor written in the bank it must avoid (``a_fill_skip_not_moved``,
       ``a_fill_bank_allowed``), and it asserts the short-line miss (``a_short_line_miss``) and the
       unread short second line (``a_short_second_unread``) from the tags that the lookup read.
     - ``kh_uop_cache_checker`` in the top-level tests; known issue ``ucache_checker_gaps`` for the
       cases it does not judge
   * - U13
     - The short-line miss added a gate to the hit, at the head of the result and accept path.
     - Low
     - The miss clears the lane flags on their way into the U1 to U2 register, so the hit keeps its
       terms.
     - ``make pnr`` (``uop_cache``) and ``make synth``
   * - U14
     - The known limits of the fetch and cache documents still described the old rule 2 and left
       out the U8 case.
     - Low
     - Both documents state the built rules and their limits.
     - No test, nothing to cover

Review of the short-line marks
------------------------------

The change that lets a lookup which misses at a short line mark the line that ends the miss, and
lets the fill push the first wanted line closed in a cycle, was reviewed twice from its description
and ``doc/units/uop_cache.rst``, first with one mark register shared with the stops (M1 to M5) and
then with one short-line mark for each FTQ entry (M6 to M10). Neither review read the RTL. The
built rules are in ``doc/units/uop_cache.rst`` (Fill and replacement, Known limits).

``cache_limit_line_error`` and ``cache_limit_tag_error`` fail on the RTL of commit ``20a12fd``, from
before the marks, on each of seeds 1 to 8, with 0.0 % from the cache in both measured windows
(7,014 decode uops and none from the cache in each), and the line of 2 uops is still valid at their
end. With the marks both pass on the same seeds with 100.0 % (``make run-test`` of each, in a tree
of ``20a12fd`` with the present testbench and at the testbench's commit ``e93a252``).
``cache_limit_next_window_1`` fails on ``20a12fd`` at 0.0 % and passes with the marks at 100.0 %.
``cache_limit_first_line`` passes on both, so it does not show the fault (``doc/testplan.rst``).

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - With one mark register, every block routed between a missed block's result and its decode
       overwrote the mark. A loop of up to eight blocks that each miss at a short line stayed at
       0.0 % from the cache, because about six blocks are in flight between routing and the fill.
     - High
     - One short-line mark for each FTQ entry, written by every result taken on the result port and
       matched against the FTQ index that each decode uop carries.
     - Known issue ``ucache_short_mark_blocks``: no test runs several such blocks in one loop
   * - M2
     - A block whose line is short for good (cut before a trap uop) marked its line on every pass
       and took the shared mark from a repairable block beside it, which then stayed on decode.
     - Medium
     - The per-entry marks of M1, and M6.
     - ``cache_limit_trap_line_1`` keeps its figure of 57.1 % (fails as listed); no test runs the
       two blocks together
   * - M3
     - An eviction notice blocks fills into its sets until the next squash, so a correctly predicted
       loop whose lines a notice cleared stays on the decode path.
     - Medium
     - Not changed. Lifting the block without a squash would need a new rule for when the windows
       fetched before the notice have passed the fill.
     - Known issue ``ucache_notice_until_squash``
   * - M4
     - A block routed with an early lookup never misses at a short line. A loop entered by a squash on
       every pass hits its short second line and takes 5 of its 6 uops from the cache (83.3 %).
     - Medium
     - Not changed. Treating such an early result as a miss puts a compare on the early acceptance
       path, the worst path of the unit's layout.
     - Known issue ``ucache_early_short_line``
   * - M5
     - The description left open which sentences it replaced, when a line is judged wanted, the
       notice compare with two closed lines, and the bank when two rules name both banks.
     - Low
     - ``doc/units/uop_cache.rst`` states each rule.
     - No test, nothing to cover
   * - M6
     - A line that is short for good is wanted on every pass and takes a full queue's second entry
       from a line that another block needs, on every pass.
     - Medium
     - A line cut before a uop that is never cached loses its wanted flag when it closes.
     - ``kh_uop_cache_checker`` (``a_fill_push_first``) in ``cache_limit_trap_line_1``
   * - M7
     - A block that reaches decode without a result taken on the result port, such as one routed
       while delivery is halted in safe state, can meet a mark left in its FTQ entry by an older
       block.
     - Low
     - Not changed. It costs at most one wrong precedence or bank choice, and no uop is wrong.
     - Known issue ``ucache_stale_short_mark``
   * - M8
     - No rule gave the bank of a line that the stop mark and its FTQ entry's mark both name.
     - Low
     - The stop mark's bank applies.
     - No directed test
   * - M9
     - The checker had no property for the short-line marks or for the choice among closed lines.
     - Low
     - The checker asserts the mark that a taken short-line miss writes and the line that the fill
       pushes.
     - ``kh_uop_cache_checker`` in the top-level tests; known issue ``ucache_checker_gaps`` for what
       it does not judge
   * - M10
     - A line whose block misses because the line is absent or in error, and the rest of a block
       whose hit used two lines, get no mark.
     - Low
     - Not changed. Such a line is written once it ends first in its cycle with room in the queue.
     - Known issue ``ucache_unmarked_lines``

Review of the training of unread BTB sets
-----------------------------------------

The change that marks each BTB lookup set whose row P1 did not get from its bank or the reuse
buffer, stores the mark in the FTQ metadata with the set's ways zeroed, and lets training write no
row for a window without a known row, was reviewed from ``doc/units/btb.rst``,
``doc/units/prediction.rst``, ``doc/units/bpu_ftq.rst``, ``doc/units/safety.rst`` and the diff of
the change. The review opened no other RTL file. The built rules are in ``doc/units/prediction.rst``
(Main BTB, Training at commit, ``bpu_meta_t``) and ``doc/units/bpu_ftq.rst`` (Training, Forwarding
and merging).

``btb_set_ways_1`` to ``btb_set_ways_4`` fail on the RTL from before the change (commit
``37076a2``) on each of seeds 1 to 8, with one to five ways of another set's windows found in the
last three of the six reads, and pass with the change on the same seeds (``make run-test`` of each,
seeds 5 to 8 from a copy of the test list). The healthy quicksort run at seed 1 takes 6 decoder
redirects with the change, where it took 1,586 with a way of another set in set 17.

The review worked these cases through and found them right: a set lost at launch while P1 advances
(R1) or holds (R3), a reuse hit on a set whose slice goes offline in the same cycle (R5), a block
that launched no lookup, whose mark is cleared with ``predict_p1`` while a sequential block keeps
its training (R7), override, cancel, replay and restart (R8), a BIST slice between a lookup and its
training, after which training writes back the set's own ways from before the slice (R9), the write
of the entry ahead, the rewrite of a dropped queue write and the round-robin counter, which holds
for a write that is not made (R10), the cost of a write that is not made, which loses only the
outcome of the block that did not read the set (R11), and the BTB queue's copies, each a row of its
own set (R13). The faults and open points:

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2
     - The FTQ's source-training unit test wrote its blocks with all-zero metadata, which now means
       that no set was read, so no decoder-found jump was written and every round failed.
     - Medium
     - The testbench writes its blocks with ``btb_known`` set, as blocks whose lookups read empty
       sets.
     - ``make test-ftq_source_train``
   * - R4
     - A read set whose row goes offline while P1 holds is marked unread although its row is still
       its own. The first comment and port text of the change said that the mark is low exactly
       when the row is another set's.
     - Low
     - The comment in ``kh_btb`` and the port text in ``doc/units/btb.rst`` say that a held set
       whose row goes offline reads as unread too. Training then writes nothing for it, which is
       safe.
     - No directed test
   * - R6
     - A training write to a set in the cycle in which a lookup takes the set from the reuse
       buffer. The mark is right only if the buffer takes that write at the same edge, which the
       change relies on and does not touch. Not checked by the review.
     - Open
     - Not changed.
     - ``kh_btb_checker`` (``a_read_sets_match_model``,
       ``a_read_row_matches_model``) in the top-level tests
   * - R12
     - The end search of a taken-end training does not clear a 4-byte claim that starts 2 bytes
       before a 2-byte source. The change removes the way of another set that put such a claim in
       quicksort, not the gap.
     - Low
     - Not changed.
     - Known issue ``btb_claim_before_source``
   * - R14
     - The known-issue list and ``README.rst`` still described the fault as open.
     - Low
     - Both give the figures measured with the change.
     - None

Dropping the training of every unread set also dropped that of sets that were offline during a BIST
slice, which cost the healthy quicksort runs at seeds 4 and 5 about 0.4% against the design before
the change. The change was therefore extended: a set whose row was offline at the lookup, or went
offline while P1 held, is known as an empty row, because writes to an offline row are dropped and
BIST leaves the row at zero. A second review worked this extension from the same documents and its
diff (K1 to K12). It found these cases right: training during the slice and from its copy after the
slice (K1), an older block that writes the set after the slice has ended but before the block's
enqueue, which the block always finds as a live copy (K2), a held set that goes offline, read or
lost before (K3, K4), a rerun, a retired way, BIST switched off and a late run (K6), safe state
(K7), the edges of the offline flag (K8), and no new path for a way of another window (K9).

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K5
     - The first text of the extension listed a cost for a run cut short by a new pass, whose rows
       that March C- has not reached keep their ways. A new pass comes only with a safe-state entry,
       and the exit waits for a clean pass over every row, so the cost cannot arise.
     - Low
     - ``doc/units/prediction.rst`` (Training at commit) states this premise instead.
     - None
   * - K10
     - No assertion checks that a write formed on the empty row of an offline set meets a row that
       is offline or zero, the BTB checker's offline model restates the RTL rule, and the cover
       properties for a set lost to another user are no longer reached at the top level.
     - Low
     - Not changed. The cover point for such a set's training was replaced by
       ``c_btb_offline_set_recorded``.
     - Known issue ``btb_offline_base_unchecked``
   * - K11
     - Offline sets now always form writes, which can replace live copies of other sets in the
       recent-write file of eight rows.
     - Low
     - Not changed. It costs relearning only.
     - Not measured
   * - K12
     - The extension came without a review entry and without the measured recovery.
     - Low
     - This entry, and the figures in ``README.rst`` (Measured results).
     - None

Review of the timing change
---------------------------

The unit layouts of ``make pnr`` missed on paths that ran through two to five units without a
register: the back end's redirect through the FTQ's ranking mux to ``ftq_squash`` and on into every
unit behind it, the squash through ``kh_align`` to ``align_decode_valid``, the P3 block through
``kh_ftq`` and ``kh_fetch`` into the cache's early result, ``fetch_ftq_idle`` through ``kh_ftq`` to
``ftq_bpu_ready``, and the delivery ready through ``kh_decode``. Two forms of a change were
reviewed from ``doc/interface.rst``, the unit documents, the README and the text of the change,
without the RTL or the testbench.

The first form registered the squash, the restart and the early lookup in ``kh_ftq`` and the early
result in the cache, which adds a cycle to every redirect. Its review found ten faults (T1 to T10).
Among them, a safe-state restart read a resume point that delivery was still changing (T1), two
loads of the resume point met in one cycle (T2), an old-path window could take the reserved fetch
slot (T4), old-path requests could start after a redirect (T5), a dropped early lookup could leave
the router waiting (T6), and the cached redirect would take 9 cycles where ``redirect_latency``
checks the 8 of ``doc/units/bpu_ftq.rst`` (T10). The first form was not built into the release, so
T1 to T6, T9 and T10 have no effect on it.

The second form adds no cycle. The back end's redirect reaches fetch, the aligner, the decoders,
the cache and delivery straight from the block port, and each unit joins it with the FTQ's squash
of its own causes through ``squash_join`` of ``kh_pkg`` (``doc/units/bpu_ftq.rst``, Redirects).
The cache forms the result of every block end while its early lookup waits in U2, and the arriving
block selects one. The P3 block and valid reach ``kh_fetch`` straight from ``kh_bpu``, which forms
the bypass from a registered flag of ``kh_ftq``. Delivery drives its two readies from registers,
``kh_ftq`` drives the restart PC and the repair from registers, and the aligner drives its lanes
from their register while decode drops a squash cycle's lanes at its capture. The cache flush and
fill gates and the safe-request synchronizer moved from ``kh_ifu`` into the cache and the safety
controller. Its review (U1 to U10) found no rule of the ports broken. The faults and open points:

.. list-table::
   :header-rows: 1
   :widths: 5 34 7 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T7, U6
     - Ready in safe state waited on ``fetch_ftq_idle`` in the same cycle. A register of that term
       alone would let a second block be written while fetch takes the first.
     - Medium
     - ``kh_ftq`` registers ready in safe state from its own record: fetch counts as idle in the
       next cycle after a squash, or while it is idle and takes no block. Ready rises one cycle
       after fetch finishes a block, so safe-state fetch takes one more cycle a block. That cost
       was not measured (known issue ``safe_ready_cycle``).
     - ``kh_ftq_checker`` (ready rules), the safe-state fetch monitor, ``safe_request``,
       ``safe_r10_full``, ``safe_ftq_all_entries``, ``make test-ftq_restart``
   * - T8, U7
     - A share that moves without a change of the logic behind it eases a path. The proposal raised
       the shares of five registered outputs whose logic did not change.
     - Medium
     - The rule for registered outputs was derived from the layouts and applied to every
       registered output below it: the register, its inverter and the output buffer take about
       100 ps at the fast corner and 245 ps at the slow one in the small units, so a registered
       output needs 14% to hold 120 ps at the fast corner with padding, and the 1,100 output bits
       of ``kh_decode`` 16%. Every reader was laid out with the smaller share, and ``make pnr-top``
       times each whole path (README, Port budgets).
     - ``make pnr``, ``make pnr-top``
   * - U1
     - With the back end's redirect at the block port's 40% instead of the squash's 32%, every
       squash path inside a unit has 200 ps less.
     - Medium
     - Delivery selects the squash last in its resume PC and its queue writes, and the router
       forms its no-follow window with the back end's redirect last.
     - ``make pnr`` (the layouts of every unit behind the FTQ)
   * - U2
     - The join of the early lookup was not defined, and the cache had no safe-state level.
     - Low
     - The cache takes the back end's part when the back end's redirect is valid (no target
       fault, outside safe state, from the live safe-state level), else the FTQ's part, so a
       target fault that meets a decoder redirect makes no early lookup, as before.
     - ``kh_ifu_checker`` (every unit's joined squash and the cache's early lookup equal the
       ranking of the three redirects in every cycle), ``redirect_decoder_meet``
   * - U3
     - Checkers that read ``ftq_squash`` would stop checking or fail on the back end's part.
     - Medium
     - Every checker reads its unit's joined squash. ``kh_ftq_checker`` checks ``ftq_squash`` for
       the FTQ's own causes and the registered restart PC against the last cycle's joined squash.
     - ``make test``, ``make test-ftq_restart``
   * - U4
     - The key of the early select and the end check of the first block were not defined.
     - Low
     - The cache applies the router's range rule to the P3 block: an end in the first window
       selects its halfword, one in the second window 16 more, and an end at the window's end or
       out of range the whole window, as ``block_end_of`` gave on the checked block.
     - ``kh_uop_cache_checker`` (the selected result equals the cut of the held lookup),
       ``redirect_latency`` (8 cycles for every cached target), ``redirect_cached_1``,
       ``redirect_cached_2``
   * - U5
     - A ready or bypass flag registered with the safe-state level would be a cycle old when the
       mode changes without a squash.
     - Medium
     - Ready selects between its two registers by the live level, the FTQ's bypass flag holds no
       safe-state term, and the router adds its own live level.
     - ``kh_ftq_checker``, ``kh_fetch_checker``, ``meet_entry_halted``
   * - U8
     - The shares of ``deliver_ftq_*`` and ``safety_ftq_restart_valid`` fall to registered-output
       shares although their logic did not change.
     - Low
     - These outputs were registers before the change. The shares hold their units' clock trees,
       tighten the drivers, and were met in the layouts of ``kh_deliver`` and ``kh_safety``.
     - ``make pnr``
   * - U9
     - The cache result into delivery, decode into the cache's fill and the restart into the
       return stack were left open.
     - Medium
     - The skew limit of the clock tree (``tools/README.rst``) took the clock insertion of
       ``kh_bpu`` from 491 ps to 294 ps and that of the cache from 454 ps to 332 ps at the slow
       corner, and delivery's cache path was shortened. The layouts give the remaining figures.
     - ``make pnr``, ``make pnr-top``
   * - U10
     - The back end's redirect becomes a net from the block port to six units that no layout
       times, and the cache holds the result of every block end.
     - Low
     - The net is timed by ``make pnr-top`` without wires, as every top-level net is (known issue
       ``pnr_top_timing``).
     - ``make pnr-top``
