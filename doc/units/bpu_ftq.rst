Prediction pipeline and fetch target queue
==========================================

The prediction pipeline (``kh_bpu``) produces one fetch block a cycle and writes it into the fetch
target queue (``kh_ftq``). The FTQ hands the blocks to the router in order, keeps each one until the
back end commits it, and turns every redirect into a squash of the units behind it and a restart of the
pipeline. Without predictors every block is sequential: it starts at the predicted PC and ends at the end of
its 32-byte window. The stage registers are already split so that the branch target buffer and the
direction predictors can replace the block in P1 and P2.

Prediction pipeline
-------------------

The pipeline has four register stages. Each stage has its own valid bit, and its registers carry the
stage as a suffix (``block_p1``, ``valid_p2``).

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - Stage
     - Registers
     - Work
   * - P0
     - ``valid_p0``, ``pc_p0``, ``retry_p0``, ``sequential_p0``, ``target_fault_p0``
     - Holds the PC and forms the sequential block: ``end_pc`` = ``next_pc`` = window base + 32,
       ``END_WINDOW``, no branch slots. Advances to ``next_pc`` whenever the pipeline moves
   * - P1
     - ``valid_p1``, ``block_p1``, ``sequential_p1``
     - Register stage
   * - P2
     - ``valid_p2``, ``block_p2``, ``sequential_p2``
     - Register stage
   * - P3
     - ``valid_p3``, ``block_p3``
     - Drives ``bpu_ftq_write_valid_p3`` and ``bpu_ftq_block_p3``

In the first cycle after reset P0 loads ``soc_bpu_boot_pc``, so the first block reaches the FTQ four
cycles after reset release. When P3 holds a block and ``ftq_bpu_ready`` is low, every stage holds, and
the block in P3 stays on the write port unchanged. Otherwise every stage moves, so the pipeline writes
one block a cycle while the FTQ has room.

When ``ftq_bpu_restart_valid`` is high, P1 to P3 are cleared and P0 loads ``ftq_bpu_restart``: its PC,
``retry``, ``target_fault`` and ``sequential``. The first block after the restart carries ``retry`` and
``target_fault``, and every later block has them clear. ``sequential`` travels with the block through
P1 and P2, where a predictor must ignore its hits for that block and keep it a window-end block.
The restart takes priority over a stall, and a block in P3 at a restart is discarded.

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
     - No valid is unknown after reset, and no block is written during reset. A stalled block stays
       on the write port unchanged, and the whole pipeline holds with it. Three cycles after P0 runs
       without a restart, a block is written every cycle. A restart empties P1 to P3 and loads P0.
       Every written block, and every block flagged sequential in P1 and P2, is a well-formed
       window-end block (``start_pc`` < ``end_pc`` <= ``start_pc`` + 32 with wrap-around,
       ``next_pc`` = ``end_pc``, no slots). Each written block starts at the previous block's
       ``next_pc``, at the boot PC or at the restart PC, and only the first block after a restart
       carries its ``retry`` and ``target_fault``
   * - ``kh_ftq_checker``
     - No valid or pointer is unknown after reset. The pointers keep commit <= route <= enqueue with
       at most 15 entries occupied, ready is high exactly below 15, and no block is written when full.
       The route port follows the pointers and holds until taken. The squash and restart outputs
       equal the winning redirect with the flags above. Commit and redirect indices lie in the routed
       range. Every write, pop, commit, flush and truncation moves the pointers as described, a written
       block is stored unchanged, and a truncated entry keeps its start and takes the expected end,
       successor and kind
