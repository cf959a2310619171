Prediction pipeline and fetch target queue
==========================================

The prediction pipeline (``kh_bpu``) produces one fetch block a cycle and writes it into the fetch
target queue (``kh_ftq``). The FTQ hands the blocks to the router in order, keeps each one until the
back end commits it, and turns every redirect into a squash of the units behind it and a restart of the
pipeline.

Prediction pipeline
-------------------

The stages, the predictors, block formation, overrides, the history and return-stack checkpoints and
the training interface are described in ``doc/units/prediction.rst``. The points that the FTQ relies
on are these. In the first cycle after reset P0 loads ``soc_bpu_boot_pc``. When P3 holds a block and
``ftq_bpu_ready`` is low, every stage holds, and the block and its metadata stay on the write port
unchanged. When ``ftq_bpu_restart_valid`` is high, P1 to P3 are cleared and P0 loads
``ftq_bpu_restart`` and ``ftq_bpu_repair``. The first block after the restart carries ``retry`` and
``target_fault``, and a block flagged ``sequential`` is formed as a window-end block. The restart
takes priority over a stall and over every override, and a block in P3 at a restart is discarded.

Fetch target queue
------------------

The FTQ has 16 entries, addressed by three pointers. Each pointer has a wrap bit above the 4-bit index,
so a full queue and an empty one never look alike.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pointer
     - Meaning
   * - ``enqueue_ptr``
     - Next entry that P3 writes
   * - ``route_ptr``
     - Oldest entry not yet taken by the router, presented on ``ftq_fetch_*``
   * - ``commit_ptr``
     - Oldest entry not yet committed

The pointers always satisfy commit <= route <= enqueue, counted from the commit pointer. Entries from
commit to route have been routed and wait for commit, and entries from route to enqueue wait for the
router. ``ftq_bpu_ready`` is high while fewer than 15 entries are occupied. The sixteenth entry is
reserved for the first block of safe-state fetch, which is added with the safety controller.

Each entry holds the full ``ftq_block_t`` as P3 wrote it, and an outcome record that a back-end
mispredict fills in for predictor training.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Content
   * - ``start_pc``, ``end_pc``, ``next_pc``
     - Block range and successor. Truncation changes ``end_pc`` and ``next_pc``
   * - ``end_kind``, ``end_cfi``
     - How the block ends. Truncation changes both
   * - ``branch_valid``, ``branch_offset``, ``branch_taken``
     - Up to two conditional slots. Truncation drops the slots past its point
   * - ``retry``, ``target_fault``
     - Restart flags of the first block after a redirect
   * - Outcome ``valid``, ``offset``, ``cfi``, ``taken``
     - Set by a back-end mispredict: the halfword offset of the mispredicted instruction from the
       block's window base, its kind and its actual direction. Cleared when the entry is written

Handshakes
~~~~~~~~~~

A block is written when ``bpu_ftq_write_valid_p3`` and ``ftq_bpu_ready`` are both high. The router
takes the entry at the route pointer when ``ftq_fetch_valid`` and ``fetch_ftq_ready`` are both high.
``ftq_fetch_valid``, ``ftq_fetch_index`` and ``ftq_fetch_block`` stay unchanged until then, unless a
squash intervenes. In a cycle with ``ftq_squash.valid`` high, neither handshake takes effect.

Commit
~~~~~~

``be_ftq_commit_valid`` with ``be_ftq_commit_index`` frees every entry from the commit pointer up to and
including the named one, so the commit pointer moves to the entry after it. The FTQ accepts only an
index in the routed range (commit pointer up to, not including, the route pointer), and, when a
mispredict or decoder redirect arrives in the same cycle, only an index no younger than the redirect's
entry. Any other index is ignored, and the checker reports it. A commit in the same cycle as a redirect
is applied together with it.

Redirects
---------

``ftq_squash`` and ``ftq_bpu_restart`` are combinational from the redirect inputs, so every unit sees a
redirect in the cycle it arrives. A back-end redirect wins over a decoder redirect in the same cycle,
and the decoder redirect is then dropped.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Redirect
     - Pointers
     - Restart
   * - Back-end mispredict at X
     - Enqueue and route move to X's entry + 1
     - ``target``, ``target_fault`` from the back end, ``retry`` = 0, ``sequential`` = 0
   * - Back-end flush
     - Commit and route move to the enqueue pointer, freeing every entry
     - ``target``, ``target_fault`` from the back end, ``retry`` = 0, ``sequential`` = 0
   * - Decoder redirect at uop X
     - Enqueue and route move to X's entry + 1
     - ``target``, ``retry`` from the redirect, ``sequential`` = 1, no target fault

``ftq_squash.from_backend`` is high for the two back-end kinds, and ``ftq_squash.target`` equals the
restart PC. A mispredict and a decoder redirect must name a routed entry.

A mispredict or decoder redirect keeps X's entry and truncates it. The FTQ reads the entry, rewrites
the fields below and writes it back in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Field
     - Mispredict at X
     - Decoder redirect at X
   * - ``end_pc``
     - X's PC + 2 (compressed) or + 4, so X stays in the block
     - X's PC, so X leaves the block
   * - ``next_pc``
     - The back end's ``target``
     - The redirect's ``target``
   * - ``end_cfi``
     - X's ``cfi``
     - ``CFI_NONE``
   * - ``end_kind``
     - ``END_TAKEN`` if X was taken
     - ``END_TAKEN`` if ``target`` differs from X's PC
   * - Branch slots
     - Slots after X are dropped; a slot at X takes X's actual direction
     - Slots at or after X are dropped

A truncated block that is not taken gets ``END_WINDOW`` when its new end is the end of its start
window, and ``END_SECOND_BRANCH`` (a not-taken end with ``next_pc`` = ``end_pc``) otherwise. A decoder
redirect at the first uop of an entry leaves that entry empty (``end_pc`` = ``start_pc``), and the back
end frees it by its commit rule.

Checkers
--------

``kh_bpu_checker`` and ``kh_ftq_checker`` are bound to the two modules by ``kh_bpu_bind`` and
``kh_ftq_bind``. They contain concurrent assertions on the following.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Checker
     - Properties
   * - ``kh_bpu_checker``
     - No valid is unknown after reset, and no block is written during reset. A stalled block and
       its metadata stay on the write port unchanged, and the whole pipeline holds with it. While no
       restart, override or forced BTB write makes a bubble, a block is written every cycle. A restart
       empties P1 to P3 and loads P0, a P1 override empties P1, a P2 override empties P1 and P2, and a
       forced BTB write holds P0 and empties P1. P1 overrides exactly when its block's end, successor
       or history shift differs from the uBTB guess. A sequential block is never overridden and is
       written as a window-end block. Every written block is well formed (``start_pc`` < ``end_pc`` <=
       ``start_pc`` + 32, ``next_pc`` = ``end_pc`` for a not-taken end, slots in order inside the
       block, only the last slot taken and only at a taken end). Each written block starts at the
       previous block's ``next_pc``, at the boot PC or at the restart PC, only the first block after
       a restart carries its ``retry`` and ``target_fault``, and its history is the previous block's
       history shifted by that block's slots, or the restored history after a restart. A BTB training
       write keeps its set and data until it is taken
   * - ``kh_ftq_checker``
     - No valid or pointer is unknown after reset. The pointers keep commit <= route <= enqueue with
       at most 15 entries occupied, ready is high exactly below 15, and no block is written when full.
       The route port follows the pointers and holds until taken. The squash and restart outputs
       equal the winning redirect with the flags above. Commit and redirect indices lie in the routed
       range. Every write, pop, commit, flush and truncation moves the pointers as described, a written
       block is stored unchanged, and a truncated entry keeps its start and takes the expected end,
       successor and kind
