Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no part in it and worked from
the requirements and the plan alone. They worked concrete cases through the plan, recomputed its
budgets and reported only faults they could show with a failing case. A second reading of the plan
and the requirements later added the cases D1 to D5. Every case below changed the plan or the
specification. The last column names the project test, make target or unit that covers the case, or
says that the covering test comes with a unit that is not built yet.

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
     - ``unit_ecc``; ``ucache_r7_line_errors``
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
     - ``loop7_offsets`` (every start offset, uops a cycle reported) and ``make throughput``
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
     - Two banks per table, training writes carry the stored row and are skipped when unchanged, the
       BTB reuses a set read in the previous cycle, and a BTB write that waited 16 cycles takes the port.
     - Dropped training writes and forced BTB writes reported by ``make throughput``; the BIST part
       is not yet covered, the test comes with BIST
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
     - Not yet covered, the test comes with BIST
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
