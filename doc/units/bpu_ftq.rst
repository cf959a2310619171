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
unchanged. When ``ftq_bpu_restart_valid`` is high, P1 to P3 are cleared, and the FTQ loads
``ftq_bpu_restart`` and ``ftq_bpu_repair`` into their registers. In the next cycle P0 loads them, the return stack is
repaired and P1 to P3 are cleared again, so the first block after a restart starts one cycle after
the redirect cycle. A second restart in that cycle is loaded one cycle later and replaces the first.
The first block after the restart carries ``retry`` and
``target_fault``, and a block flagged ``sequential`` is formed as a window-end block. A block with a
target fault is the last block written until the next restart. The restart takes priority over a stall
and over every override, and a block in P3 at a restart is discarded.

Fetch target queue
------------------

The FTQ has 16 entries, addressed by three pointers. Each pointer has a wrap bit above the 4-bit index,
so a full queue and an empty one never look alike. A fourth pointer, the train pointer, follows the
commit pointer and trains the predictors from the committed entries.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pointer
     - Meaning
   * - ``enqueue_ptr``
     - Next entry that P3 writes
   * - ``route_ptr``
     - Oldest entry not yet taken by the router, presented on ``ftq_fetch_queue_block``
   * - ``commit_ptr``
     - Oldest entry not yet committed
   * - ``train_ptr``
     - Oldest committed entry not yet looked at for training

The pointers always satisfy train <= commit <= route <= enqueue, counted from the train pointer.
Entries from commit to route have been routed and wait for commit, and entries from route to enqueue
wait for the router. Outside safe state ``ftq_bpu_ready`` is high while fewer than 15 entries are
occupied. The sixteenth entry is reserved for safe-state fetch (section Safe state), so a queue full
of uncommitted entries cannot delay the first safe-state block.

Every entry is kept in flops, about 1,050 bits of them, because a redirect reads the checkpoint in
the cycle it arrives and the smallest RAM macro of the PDK has 32 rows.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Field
     - Bits
     - Content
   * - Block
     - 142
     - ``ftq_block_t`` as P3 wrote it. A redirect never changes it
   * - History checkpoint
     - 130
     - ``ghist`` of ``bpu_meta_t``, the history at the start of the block
   * - Return-stack checkpoint
     - 45
     - ``ras`` of ``bpu_meta_t``
   * - Training rows
     - 639
     - ``btb_ways``, ``btb_known``, ``bimodal_counters``, ``tage_slots``, ``tage_directions`` and ``itc``
       of ``bpu_meta_t``. ``btb_hit`` is not kept, because training finds X's way by its tag
   * - Cut record
     - 9
     - Set by a mispredict or decoder redirect in the entry: X's position, whether the back end sent
       it, and for the back end whether X is a conditional branch and its direction
   * - Transfer record
     - 86
     - The transfer that the BTB learns: X of a mispredict, or the source of a decoder redirect. PC,
       length, kind, direction and target
   * - Trainable
     - 1
     - The entry was committed and has not been trained. Reset clears it
   * - Training allowed
     - 1
     - ``bpu_ftq_trainable_p3`` as P3 wrote it, cleared when a restart truncates the entry. A commit
       marks the entry trainable only while this bit is set

Positions count halfwords from the window base of ``start_pc`` (0 to 31), as in block formation. X's
position is ``{X.pc[5] ^ start_pc[5], X.pc[4:1]}``.

Handshakes
~~~~~~~~~~

A block and its metadata are written when ``bpu_ftq_write_valid_p3`` and ``ftq_bpu_ready`` are both
high. The write clears the entry's cut and transfer records. While entries wait for the router,
``ftq_fetch_queue_valid`` is high and ``ftq_fetch_queue_block`` and ``ftq_fetch_index`` show the entry
at the route pointer. The router takes it when ``fetch_ftq_ready`` is high, and the three stay
unchanged until then, unless a squash intervenes. The router also takes P3's block in its write
cycle through the write bypass (section Write bypass), and the route pointer then moves in the same
way. In a cycle with a redirect of any kind, neither handshake takes effect.

Commit
~~~~~~

``be_ftq_commit_valid`` with ``be_ftq_commit_index`` frees every entry from the commit pointer up to and
including the named one, so the commit pointer moves to the entry after it, and marks those entries
trainable. The FTQ accepts only an index in the routed range (commit pointer up to, not including, the
route pointer), and, when a mispredict or decoder redirect arrives in the same cycle, only an index no
younger than the redirect's entry. Any other index is ignored, and the checker reports it. A commit in
the same cycle as a redirect is applied together with it.

Redirects
---------

``ftq_bpu_restart_valid`` is combinational from the redirect inputs, so the prediction pipeline
sees a redirect in the cycle it arrives. ``ftq_bpu_restart`` and ``ftq_bpu_repair`` come from
registers that are loaded in that cycle and hold until the next restart, because the prediction
pipeline reads them only in the next cycle. When several arrive in one cycle, the back-end redirect
wins over the safe-state restart, and the restart wins over a decoder redirect. The losers are
dropped. A decoder redirect that loses to a restart would have restarted at the same PC.

``ftq_squash`` carries only the safe-state restart and the decoder redirect, ranked as above, so it
runs from registers of kh_safety and kh_deliver alone. Its ``from_backend`` is always low. The back
end's redirect reaches fetch, the aligner, the decoders, the micro-op cache and delivery straight
from the block port, and each of them joins it with ``ftq_squash`` through ``squash_join`` of
``kh_pkg``: the joined squash is valid when either is, takes the back end's target when the back
end's redirect is valid, and is a back-end squash exactly then. Every unit therefore sees the same
squash in the cycle its cause arrives, as it would from one broadcast of all three redirects.

.. list-table::
   :header-rows: 1
   :widths: 20 26 26 28

   * - Redirect
     - Pointers
     - Restart
     - Repair
   * - Back-end mispredict at X
     - Enqueue and route move to X's entry + 1
     - ``target``, ``target_fault`` from the back end, ``retry`` = 0, ``sequential`` = 0
     - ``restore`` = 1, history and return stack of X's entry as below
   * - Back-end flush
     - Commit and route move to the enqueue pointer, freeing every entry
     - ``target``, ``target_fault`` from the back end, ``retry`` = 0, ``sequential`` = 0
     - ``restore`` = 0
   * - Decoder redirect at uop X
     - Enqueue and route move to X's entry + 1
     - ``target``, ``retry`` from the redirect, no target fault. ``sequential`` = 1 unless the
       source is a transfer that the decoder took (``target`` differs from its fall-through), the
       redirect is not a retry and ``target`` is not at halfword 15
     - ``restore`` = 1, history and return stack of X's entry as below
   * - Safe-state restart
     - Enqueue and route move to the kept entry + 1, or to the commit pointer when no entry is kept
       (section Safe-state restart)
     - ``target`` = ``deliver_ftq_resume.pc``, ``retry`` = 0, ``sequential`` = 1, target fault as
       below
     - ``restore`` = 0

In the joined squash, ``from_backend`` is high for the two back-end kinds, and ``target`` equals the
restart PC. A mispredict and a decoder redirect must name a routed entry. Entries that a flush frees
without a commit are never trained.

Safe-state restart
~~~~~~~~~~~~~~~~~~

The safety controller raises ``safety_ftq_restart_valid`` for one cycle when the unit enters or
leaves safe state. The FTQ treats it like a decoder redirect with the rank given above. It keeps every
entry up to and including the entry of the youngest kept uop and discards the rest. That entry is
found as follows:

- ``deliver_ftq_resume.entry`` when ``entry_valid`` is set, which is the entry of the last uop that
  entered the delivery queue since the last back-end redirect,
- otherwise the entry that the last mispredict kept. The FTQ records it at every mispredict, and a
  flush clears the record.

When neither exists, or the entry lies outside the routed range because it has been committed, no
uncommitted entry is kept. A committed entry cannot be mistaken for a younger one with the same index,
because no entry after it holds a delivered uop and so none can have been committed. The kept entry is
truncated. Its undelivered tail is fetched again in a new entry from the resume PC, and its training
allowed bit is cleared, so it is never trained. A commit in the restart cycle is accepted only up to
the kept entry. The controller never restarts while ``deliver_ftq_resume.halted`` is set.

The restart carries no target fault, with one exception. The FTQ keeps the ``target_fault`` of the last
back-end redirect, and while ``deliver_ftq_resume.entry_valid`` is low the restart carries that fault.
No uop has then entered the delivery queue since that redirect, so the resume PC is still its target.
Without the fault the unit would fetch from an address that the back end reported as faulting,
because the trap uop of the fault block has not yet been delivered and delivery is not halted.

Safe state
~~~~~~~~~~

While ``safety_ftq_safe_state`` is high, ``ftq_bpu_ready`` is high only when fewer than 15 entries are
occupied, or fewer than 16 for the first block after a restart of the safety controller, no entry
waits for the router and fetch holds no block. The FTQ counts fetch as holding no block in the cycle
after a squash, and in the cycle after one in which ``fetch_ftq_idle`` was high and the router took no
block. A decoder or back-end redirect does not grant
the sixteenth entry, because in safe state every taken jump is a decoder redirect, and a block behind
one would take the entry that a quick re-entry after an exit needs. At most one block is then in
flight between P3 and the aligner. The router raises ``fetch_ftq_idle`` from a register one cycle
after it has taken the last window of a block, and ready rises one cycle after that, so the next
block is written two cycles after the last window at the earliest. Ready in safe state is loaded into
a register a cycle early, and ``safety_ftq_safe_state`` selects it or the occupancy flag, so ready
never waits on ``fetch_ftq_idle`` in the same cycle. This costs one cycle per block in safe state
against a ready that follows ``fetch_ftq_idle`` in its own cycle, and none after a squash. All 16
entries may be used, and the queue can hold 16 entries when it leaves safe state.
Prediction then waits until commits bring the count below 15.

Repair
~~~~~~

The repair is formed in ``kh_ftq_repair``, which reads the history and return-stack checkpoints of
every entry. The repaired history is the checkpoint of X's entry with bits shifted in, newest last:
one zero for each valid slot of the entry whose position is below X's, and then, for a mispredict at
a conditional branch, X's actual direction (``taken``). An entry with two slots before X is corrupt,
and X's bit is then left out. A decoder redirect shifts only the zeros.

.. list-table::
   :header-rows: 1
   :widths: 24 26 26 24

   * - Slots before X
     - Mispredict at a branch
     - Mispredict at another kind
     - Decoder redirect
   * - None
     - ``HISTORY_ONE`` or ``HISTORY_ZERO``
     - ``HISTORY_NONE``
     - ``HISTORY_NONE``
   * - One
     - ``HISTORY_ZERO_ONE`` or ``HISTORY_ZERO_ZERO``
     - ``HISTORY_ZERO``
     - ``HISTORY_ZERO``
   * - Two
     - ``HISTORY_ZERO_ZERO``
     - ``HISTORY_ZERO_ZERO``
     - ``HISTORY_ZERO_ZERO``

``ftq_bpu_repair.ras`` carries the return-stack checkpoint of X's entry. A mispredict at a call or an
indirect call sets ``push`` with ``push_address`` = X's PC + 2 (compressed) or + 4, and a mispredict
at a return sets ``pop``. A decoder redirect whose source S is a call or an indirect call that the
decoder took sets ``push`` with ``push_address`` = S's PC + 2 or + 4, and ``ras.checkpoint`` then
carries the checkpoint of S's entry instead of X's. The source must be valid, not a retry and in a
routed entry that is not yet committed and no younger than X's. Any other decoder redirect neither
pushes nor pops, so a return after a call whose entry the back end had already committed can
mispredict.

The push address is formed by a 6-bit add of the low PC bits, whose carry increments the window
number. For the back-end PC the increment is built from an all-ones prefix of the window number that
doubles its span at each level, because synthesis maps a plain increment of the port to a ripple
chain that missed the clock.

Cut entries
~~~~~~~~~~~

A mispredict or decoder redirect keeps X's entry and records the cut in it. The block itself is not
rewritten, because the router has already taken the entry and only training reads it again. Training
forms the final block from the block and the cut.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Final block
     - Mispredict at X
     - Decoder redirect at X
   * - Range
     - Ends after X, so X stays in the block
     - Ends at X, so X leaves the block
   * - Slots
     - Slots before X, not taken. X joins as the next slot when it is a conditional branch and
       fewer than two slots lie before it, with its actual direction
     - Slots before X, not taken
   * - End
     - Taken at X when X was taken, with X's kind and ``target``
     - Not taken

A mispredict also writes the transfer record of X's entry from ``pc``, ``compressed``, ``cfi``,
``taken`` and ``target``.

Training from decoder redirects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The source of a decoder redirect is the uop S whose successor failed the check. It arrives on
``deliver_ftq_redirect_source`` (``decoder_redirect_source_t``), valid with
``deliver_ftq_redirect_source_valid`` and ``deliver_ftq_redirect_valid``. Both inputs default to
idle. The FTQ writes the transfer record of S's entry when all of these hold:

- the redirect is not a retry and no back-end redirect arrives in the same cycle,
- S's entry lies from the train pointer up to the route pointer and is no younger than X's entry,
  so it may already be committed as long as training has not read it,
- S's entry has no cut from a mispredict, whose record takes precedence,
- S is a jump or a call, a conditional branch whose redirect ``target`` differs from its fall-through
  (the decoder followed it taken), or not a transfer.

For a transfer the record is taken, with the redirect's ``target``. A record made in the cycle
training reads S's entry goes straight into the training registers. A source whose entry training
has already read is not learnt, and the FTQ counts it (``source_late_count``, which the testbench
reads). For a non-transfer, training
clears the way that predicted a taken end at S, because S is not a transfer. When S's block ends
``END_TAKEN`` after S's start and no later than S's end + 2, that way is the stored way that claims a
2-byte transfer at the block's end - 2, or else a 4-byte transfer at the end - 4, at or after S. This
covers a way at S, a way inside a 32-bit S, and a 2-byte claim at a 32-bit instruction after S that
straddled out of its window and was dropped (review case D2), which left S as the last delivered uop.
Otherwise the way at S is cleared. Without this, a stale way inside or after S would cost one decoder
redirect on every pass.

The end search forms no sum of S's PC. Because the block end may lie at most 6 bytes after S's
start, the two PCs are compared in two parts split at bit 3. The upper parts must be equal or differ
by one, and the low three bits give the distance. An end bound that would wrap past the top of the
address space matches no end, as the sum would.

Training
--------

Training runs in two stages, and the BTB row in three. In the first, when the train pointer differs
from the commit pointer, the entry at the train pointer is read into the training registers if it is
trainable, and the train pointer moves on by one in either case. An entry whose block P3 wrote without
``bpu_ftq_trainable_p3`` is never marked trainable. In the second, ``kh_ftq_train``
forms every array's row from the registered entry and hands each row that differs from the row
stored at prediction to that array's queue. The BTB's part is placed in ``kh_ftq_train_btb``,
an instance inside ``kh_ftq_train``. For the BTB, the second stage only finds the transfer's
PC and registers it with the ways of its window, and the third matches the way, corrects the row and
decides the write. Every stage takes a new entry each cycle and never stalls, so the third stage
costs one cycle of BTB training latency and loses no training. The array rules are those of the
prediction specification (Training at commit). Row
indices and tags come from the package's hash functions of ``start_pc`` and the history checkpoint.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Array
     - Row written
   * - BTB
     - For a valid transfer record: the row of the transfer's window (set A or set B), taken from the
       youngest queued or recent write of that set or else from the stored ways, with the active way
       that holds the transfer's tag and offset corrected (kind, length, and the target when taken),
       or cleared when the transfer's kind is ``CFI_NONE``. A retired
       way that holds it is ignored, because lookups never see it. A taken transfer that no active
       way holds takes the first invalid way that ``safety_ftq_retired_ways`` does not retire,
       else the way named by a 2-bit round-robin counter, stepped forward past retired ways. The
       counter then moves to the way after the one taken. While every way is retired, the transfer
       is not allocated, the row is not written for it and the counter holds. When the block's
       lookup neither read the window's set nor found it offline (``btb_known`` clear) and no
       queued or recent write of the set is found, the transfer is not learned, nothing is written
       and the counter holds, because the stored ways of that set are empty and a write of them
       would clear the set
   * - Bimodal
     - The stored counters, moved for each final slot whose provider was the bimodal table or whose
       alternate was the bimodal table and was used
   * - Tagged tables
     - The stored slots of each table, with the provider's counter and ``useful`` bit trained, and
       allocation or ``useful`` clearing above the provider on a wrong final direction
   * - ITC
     - For a final block that ends taken at an indirect jump or indirect call, its target, unless the
       ITC hit with that target

The train pointer moves one entry a cycle and P3 writes at most one entry a cycle, at the enqueue
pointer, so a committed entry is always read before P3 overwrites it. No training
is lost to a reused entry, and none is counted.

Each array has its own queue of four writes: BTB, bimodal, each tagged table and ITC. Every queue is
a ``kh_ftq_queue`` with its merge port enabled (parameter ``MERGE``), keyed by the row index in the
top bits of the write. Without ``MERGE`` the module is a plain queue with the same shift, count and
drop logic. The head of a queue is presented on the array's channel until ``ready``. A write that
finds its queue full and no waiting slot of its row is dropped and counted, because the contents are
hints.

Forwarding and merging
~~~~~~~~~~~~~~~~~~~~~~

An entry's rows were read at prediction, about 20 cycles before its training at a commit latency
of 6. When a block recurs within that time, both instances read the same old row, and without
correction the younger write would undo the older one. Training therefore forms every row on the
youngest copy of that row it can find, because the youngest write already holds every older outcome.
For the BTB this also covers two different transfers of one set: the second sees the way that the
first allocated and takes another.

- In stage 1 the rows and tags of the entry at the train pointer are hashed from its start PC and
  history checkpoint, and each row is looked up in its queue: the push register first, then the
  slots from the tail, then the row that the array took in the cycle before, then the recent-write
  file. The copy found is registered into stage 2.
- Stage 1 also compares each row with the row of the entry now in stage 2. On a match, and when that
  entry writes, stage 2 trains on its write, which the queue's push register holds by then.
- Stage 2 finds the provider and the alternate of each slot again from the tags and counters of the
  rows it trains on, as the lookup does, so a slot that was allocated or replaced after prediction is
  judged as it now stands. The directions stored at prediction are not read.
- A write is skipped when it equals the row it was formed on, and an ITC write when that row's entry
  already gives the target.

A write that finds its queue full is dropped in the cycle it leaves the push register, so that
register is offered to a look-up only when it merges or finds a slot. A training in the next stage
can still have formed its row on the dropped write. It then writes its row even when the row is
unchanged, because no other copy of the dropped write is left.

The BTB row is formed one stage later, so its forwarding runs one stage later too.

- In stage 2 the sets of the block's two windows (``btb_set`` of the start PC and of the next
  window's first byte) are looked up in the BTB queue through two lookup ports, in the same order as
  above. These two sets are formed once and registered, and the set that a BTB write names is the
  registered set of the picked window, so the look-up, the follow compare and the write always
  agree on the set. The keys come from the registered start PC, so the search runs beside the end
  search. The found copy of each set, or else the stored ways of that window, is registered for
  both windows with a bit that the window has a row (a copy was found or ``btb_known`` is set), and
  stage 3 selects the window that the end search picked. Stage 3 writes nothing for a window
  without a row unless it trains on the write of the entry ahead.
- Stage 2 also compares both sets with the set of the entry now in stage 3. On a match for the
  picked window, and when that entry writes, stage 3 trains on its write from the queue's push
  register.
- The BTB queue bounds the life of its recent writes with the train pointer of the entry in stage 2,
  which is the train pointer delayed by one cycle.

A later training of a set thus finds an earlier one's write whatever their distance: the next
entry through the push register in stage 3, the one after through the push register in stage 2,
and later ones in a slot or the recent-write file.

A write whose row equals a queued slot other than the head replaces that slot's data. The head is
never merged into, because the array may take it in that cycle and a waiting write must stay
unchanged, so a write to the head's row takes a new slot. A loop of one block therefore keeps at most
two slots of a row while lookups hold its bank.

Every row written to the array is held in a register for one cycle and then enters the recent-write
file of eight rows, replacing a live copy of the same row. A copy stays live until the train
pointer equals the enqueue pointer of its write cycle plus 3, because at most the blocks in P1 to
P3 have read the row without being written into the FTQ. When all eight copies are live, a write replaces one in turn and counts an eviction, which can
lose the outcomes of that copy. A row enters its queue one cycle after training forms it, and the
head is always the first slot, so no index select lies in front of the array. The BTB queue does not
store ``force_write``. ``kh_ftq_train_btb`` counts the cycles the BTB head has waited and sets
``force_write`` in the cycle after it has waited 16. ``kh_bpu`` then holds P0, so the write takes its bank in that
cycle.

Maintenance and retirement meet the forwarded BTB rows as follows.

- A write to an offline row is taken and dropped by the BTB, so the queue does not stall. Its copy
  still enters the recent-write file, and a later training of the set in the copy's life writes
  that content again.
- A scrub that corrects a way or zeroes an uncorrectable one is not seen by the copies. A later
  training of the set writes back the content that training last wrote, with a fresh code, which
  relearns rather than corrupts.
- Retired ways are masked in stage 3 with the current ``safety_ftq_retired_ways``, whatever the
  source of the row, so a way retired after a copy was made is not matched or allocated by a later
  training. Its old content in the copy is written back but never looked up.
- A dropped write survives only through a training of its set in the next stage, as described
  above. A training two or more stages later starts from an older copy or the stored row, and the
  dropped allocation is lost until the next redirect at that transfer, as the BTB queue's
  ``queue_drop_count`` shows.

.. list-table:: Training counters (32 bits, reset to zero, wrapping)
   :header-rows: 1
   :widths: 30 70

   * - Net
     - Counts
   * - ``queue_drop_count`` of each training queue under ``u_ftq.u_train`` (``u_btb.u_btb_queue``,
       ``u_bimodal_queue``, ``g_tage_queue[0].u_tage_queue`` to ``[3]``, ``u_itc_queue``)
     - Writes dropped on a full queue
   * - ``u_ftq.u_train.u_btb.btb_force_count``
     - BTB writes taken with ``force_write`` set
   * - ``queue_evict_count`` of each training queue (zero in a queue without merging)
     - Live recent writes replaced in a full file

Timing
~~~~~~

No adder lies between the redirect inputs and the entries. The cut record takes X's position from PC
bits and one bit of the stored start PC, and the transfer record stores X's PC and length as they
arrive. The repair decodes the redirect's index one-hot. Every entry compares its slots with X's
position, for the back-end and the decoder PC apart, and shifts its own checkpoint by 0, 1 or 2
bits. An AND-OR tree then selects X's entry, so the back-end valid and index reach the repair
through one wide select each and never through a compare behind a select. The FTQ registers the
restart PC and the repair, and P0 and the return stack read the registers in the next cycle. The
path from the redirect inputs through the repair select therefore ends at a register of the FTQ, and
the BPU takes the registered repair early in the cycle (known issue ``repair_path_margin``).

The prediction pipeline still takes ``ftq_bpu_restart_valid`` in the redirect cycle, to empty P1 to
P3 and to drop the P2 block's update of the return stack and the P3 block's write of the uBTB. The
two arrays take the drop in the last select of each entry, and the BTB plans its banks and its
reuse buffer for a cycle with and without a lookup and lets the lookup valid, which
``ftq_bpu_ready`` and the forced training write decide, select the plan last.

Training reads the entry and hashes and looks up its rows in one cycle, and forms the rows in the
next. The look-up compares row indices only, and stage 2 adds a 3-to-1 select in front of the row
update and the tag compares of the provider search. Each queue registers the row before storing
it. The BTB row is formed over two cycles, so the search for the way at the block's end and the tag
match with the row update are not in series. The BTB write is decided by comparing only the fields
of the way that a correction changes, because clearing a found way and allocating always change the
row. The BTB look-up in stage 2 compares set indices from the registered start PC, and the end search
only registers the picked window, so no row select waits for it. Stage 3 selects the window's row
and the follow copy with selects driven by flops.

``ftq_bpu_ready`` is used by every array's lookup, and the arrays' ``ready`` for training writes
depends on the lookup's banks, so a path runs from the FTQ's pointers through the BPU back into the
training queues. It is cut on both ends by whole levels. The FTQ keeps the count of entries that wait
for the router and a flag for a count of zero, computed a cycle early from the handshakes (every
squash leaves nothing to route), so ready, the bypass flag and ``ftq_fetch_queue_valid`` read that
flag rather than a compare of the route and enqueue pointers. It also compares the occupancy with
the limits of 15 and 16 entries a cycle early, from the next enqueue and commit pointers, and forms
ready in safe state a cycle early as well, so ready is a select by ``safety_ftq_safe_state`` between
two flops, and the bypass flag an AND of two flops. Each queue registers the row
that its array takes and files it in the recent-write file one cycle later, so an array's
``ready`` drives the slot shift, the count and one flop, not the file's write enables.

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
       restart, override, forced BTB write or target-fault stop makes a bubble, a block is written
       every cycle. After a block with a target fault, no block is written and P1 takes no block
       until a restart. A restart
       empties P1 to P3 in its cycle and the next, and P0 holds the restart PC two cycles after it, a P1 override empties P1, a P2 override empties P1 and P2, and a
       forced BTB write holds P0 and empties P1. P1 overrides exactly when its block's end, successor
       or history shift differs from the uBTB guess, unless the guess carries ``tagged_direction``
       and another pair of directions forms it from P1's candidates. A P2 block that is not
       overridden or cancelled equals the block that P0 followed after it (P1's block after a P1
       override, else the guess). A sequential block is never overridden and is
       written as a window-end block. Every written block is well formed (``start_pc`` < ``end_pc`` <=
       ``start_pc`` + 32, ``next_pc`` = ``end_pc`` for a not-taken end, slots in order inside the
       block, only the last slot taken and only at a taken end). Each written block starts at the
       previous block's ``next_pc``, at the boot PC or at the restart PC, only the first block after
       a restart carries its ``retry`` and ``target_fault``, and its history is the previous block's
       history shifted by that block's slots, or the restored history after a restart. A BTB training
       write keeps its set and data until it is taken. The checker follows each block from its
       launch, so that in the training record of a written block a BTB set that the BTB did not
       report read in the block's last P1 cycle has all its ways zero (``meta_unread_set_zero``), a
       block that launched no lookup has ``btb_known`` clear (``meta_no_lookup_unread``), and
       ``btb_known`` equals the BTB's read or offline flags in that cycle
       (``meta_known_from_lookup``). The cover properties ``unread_set_written`` and
       ``unknown_set_written`` record a launched block written with a set it did not read and with
       a set that is not known
   * - ``kh_ftq_checker``
     - No valid or pointer is unknown after reset. The pointers keep commit <= route <= enqueue with
       at most 16 entries occupied, and no block is written when full.
       The route port follows the pointers and holds until taken. The squash output, the restart
       valid and the restart that the FTQ decides (``restart_next``, ``repair_next``) equal the
       winning redirect with the flags above, and ``ftq_bpu_restart`` and ``ftq_bpu_repair`` hold
       exactly that decision from the cycle after the restart until the next restart. Commit and redirect indices lie in the routed
       range. Every write, pop, commit, flush and truncation moves the pointers as described, a written
       block and its checkpoints are stored unchanged, and a cut leaves the block unchanged. The
       restart of a decoder redirect is sequential exactly as above. The repair restores exactly when
       no flush arrives, carries the entry's return-stack checkpoint and the push or pop of X's kind
       with X's end as the push address, or for a decoder redirect after a call that the decoder took
       the source entry's checkpoint and a push of the source's end, and its history is the
       checkpoint shifted by one zero per slot before X and X's bit. The train pointer trails the
       commit pointer by at most 16 and steps one entry a cycle while behind it, an uncommitted entry
       is never trainable, and no write overwrites an entry that waits for training. Every training
       channel holds its write until ``ready``, and ``force_write`` is set exactly after 16 cycles
       of waiting. A BTB training write leaves every retired way as it was in the row it was formed
       on unless it corrects the way that holds the transfer. Two cover properties record a BTB row
       formed on the write of the entry ahead and one formed on a queued or recent copy. The
       checker keeps its own record of each entry's ``btb_known`` and start PC from the prediction
       port, and a model of the BTB copies for every set: a write formed by training counts as
       queued until four writes have left the queue after it, and a write that the BTB takes
       stays recent for every entry up to the enqueue pointer of that cycle plus 3. Every BTB
       write that training forms names one of the trained entry's two sets, and that set was known
       at prediction, has a queued or recent copy, or is written in the stage ahead
       (``btb_write_from_known_row``). Every write at the head of the queue was formed by training
       no more than four writes ago (``btb_head_was_formed``). The cover property
       ``btb_unknown_window_trained_seen`` records a write to a set that was not known at prediction. For safe
       state: the restart outranks a decoder redirect and
       loses to a back-end redirect, carries the resume PC with ``sequential`` = 1, the target fault
       of the last back-end redirect while nothing has been delivered since (else none), and no
       restore, push or pop, never comes while delivery is halted, and leaves enqueue and route at the kept entry + 1 (from an
       independent record of the mispredict's entry) or at the commit pointer, with the kept entry
       no longer trainable. The count of entries that wait for the router and its zero flag always
       equal the difference of the enqueue and route pointers, and the two occupancy flags always
       equal the compare of the occupancy with 15 and 16. Outside safe state ready is high exactly
       below 15 entries. In safe state ready is high only when fewer than 16 are occupied, nothing
       waits for the router and ``fetch_ftq_idle`` is high, and only then is a block written. In safe
       state ready equals the rule of section Safe state, with fetch counted idle from the last
       cycle, and ``fetch_ftq_idle`` is high whenever the FTQ counts fetch idle. The
       sixteenth entry is written only in safe state, and only by the first block after a restart of
       the safety controller, which the checker records on its own. An entry without the training
       allowed bit is never trainable, and the bit
       is stored as P3 gave it and changes otherwise only when a restart keeps its entry

The history repair has its own unit test, ``dv/unit/history_repair`` (``make test-history_repair``).
It writes a block through the FTQ's ports and redirects at X for every combination of no, one or two
slots, their predicted directions, X's place against the slots (before, at a slot, between or after
them), X being a conditional branch or another kind, and X's direction, six times each with random
positions, histories and PCs, for mispredicts, decoder redirects and flushes. A reference history in
the testbench applies the repair rule bit by bit. The test reads the repair from the FTQ's register
in the cycle after the redirect and compares the whole history, its folds for
the four tagged tables (9, 10 and 9 bits) and the ITC (8 bits), and the return-stack repair.

``make run-test TEST=train_short_loop`` runs two conditional branches with outcome patterns of period
4 and 3 and an indirect jump with a target pattern of period 3, about six blocks a round, for 300
rounds. Periodic BIST is switched off and the loop's transfers are planted in the BTB once the init
sweep has cleared the arrays, so every outcome is in a slot from the first round. After a straight
tail lets training drain, the test reads every bimodal, tagged and ITC row that the loop trains by
backdoor and compares it with a model in the testbench that applies every committed outcome in order
by the training rules of the prediction document. It also requires that no write was dropped and no
live recent write evicted.

``make run-test TEST=train_btb_cold_loop`` runs a cold loop of two rounds whose four taken transfers
lie in the first half of one 32-byte window: three compressed jumps, each over one compressed
instruction, and a backward conditional branch. Every block that reads them starts in that half or
in the window before, so the four transfers share one BTB set of four ways. Periodic BIST is
switched off and the loop starts after the init sweep. Each transfer is learned from a redirect, and
the next transfer is predicted before the last one is committed. The test requires that two
transfers of the loop committed before the first BTB write to the set, so at least two trainings
read the set before it was written. It follows every BTB write to the set on the FTQ's channel and
fails when a write leaves out a transfer that an earlier write held. After a straight tail lets
training drain, it reads the set by backdoor through the RAM registry (bank on set bits 1:0, row on
set bits 9:2) and requires that each transfer is held by exactly one valid way with its tag, offset,
kind, length and target, all taken from the program. ``train_btb_cold_windows`` runs the same test
with ``+cold_windows``, where the loop head lies two instructions before the window of the four
transfers, so the head block reads the set as its set B. Note that this does not train a transfer
through the second window. A block that hits nothing ends at its window end, so in the first round
every transfer is trained from a block that starts in its own window, and in the second round the
head block brings no BTB training.

In both tests every BTB training after the first takes its row from the BTB queue's look-up, because
the row read at prediction does not yet hold the writes ahead (seed 1, traced on a copy of the tree).
The trainings come 8 to 17 cycles apart, so none of them meets the write ahead in stage 3. That
follow is listed as a known issue.

``train_btb_set_b`` runs the same test with ``+cold_set_b`` to train a transfer through set B. The
head and one filler lie in the window before (0x80060018), and the first half of the next window
holds a branch over one instruction, a compressed jump over a compressed slot and a backward branch
to the head. The first branch falls through in the first two rounds and is taken in the third. By
then the jump is in the BTB, so the head block reads it through set B and ends there, and the
branch's redirect trains it through the second window of a block that starts at the head. The test
counts the BTB writes that stage 3 forms for the loop's set through the second window, requires at
least one, and applies the follower and the final check to the three transfers. In seed 1 that
training takes its row from the BTB queue's second look-up port. The requirement on the first
write's trace position applies only to the other two runs.

The safe-state restart has its own unit test, ``dv/unit/ftq_restart`` (``make test-ftq_restart``). It
drives the FTQ's ports for 40,000 cycles in phases of 400 with random knobs: write, pop, commit and
redirect rates, safe state on or off, commits stalled in some phases, and random retired ways. A
reference queue in the testbench follows the pointers, the mispredict record, the last back-end target
fault and the training allowed bits. Fetch stays idle after a squash and while it takes no block, as
its port rules require, and otherwise drops and raises idle at random. Each cycle it compares ready,
the squash and the restart valid, and in the cycle after a restart the registered restart PC and
repair, and after each edge the three pointers. It also checks that exactly the committed entries with the
allowed bit are trained. The test fails unless it has seen each kind of kept entry, a restart with a
target fault, a restart together with a decoder redirect and with a back-end redirect, a write into
the sixteenth entry, and committed entries both trained and skipped.

Redirect refill
---------------

A redirect whose target line is in the micro-op cache reaches rename 8 cycles after
``be_ifu_redirect_valid``, for a mispredict, a flush and a decoder redirect alike and at every target
offset, a 32-bit instruction at halfword 15 included. A target that misses in the cache takes 16
cycles with an iTLB and an L1I of latency 1. When its first instruction straddles two windows, it
takes 20 cycles if the first block after the redirect ends at the window end, because the second
half of the instruction comes with the window of the next block. A block that runs into the next
window requests both windows, and a mispredict to such a straddler took 17 cycles. These figures
were measured with ``make run-test TEST=redirect_latency`` at ``25d3d2a``. Four parts make up the
refill:

1. The micro-op cache starts an early lookup with the squash and looks the restart PC up while the
   prediction pipeline forms the first block. The cache decides it for a back-end redirect itself,
   and the FTQ raises ``ftq_ucache_early_valid`` for a decoder redirect. The result waits in U2 (see
   ``doc/units/uop_cache.rst``, section Early lookup).
2. The router takes the block from P3 in the cycle P3 writes it when no older block waits for it
   (the write bypass below).
3. The router routes the first block after the squash in the cycle it accepts it, against the
   held early result (see ``doc/units/fetch.rst``, section Early routing).
4. Delivery loads a cache segment straight into its check register when its queues and the check
   register are empty (see ``doc/units/deliver.rst``, section Merge skip).

The prediction pipeline is unchanged. The first block after a restart is formed and written by P3 as
any other, so overrides, P2 cancels, forced BTB writes, ``safety_bpu_hold_p0`` and the safe-state
entry budget keep their behaviour.

.. list-table:: Refill of a micro-op cache hit
   :header-rows: 1
   :widths: 10 22 68

   * - Cycle
     - Unit
     - Event
   * - R
     - FTQ, cache
     - ``be_ifu_redirect_valid``. ``ftq_bpu_restart_valid`` follows combinationally, the FTQ
       registers the restart PC and the repair, and every unit behind the FTQ joins the redirect
       with ``ftq_squash``. The cache registers the joined target when it makes an early lookup,
       and every unit behind the FTQ empties at the edge
   * - R+1
     - BPU, cache
     - The P0 multiplexer selects the registered restart PC. The early lookup takes U0
   * - R+2
     - BPU, cache
     - P0 launches the array reads. U1 compares the tags and reads the lines
   * - R+3
     - BPU, cache
     - P1 forms the first block. The early lookup reaches U2 and registers its result for every
       block end
   * - R+4
     - BPU, cache
     - P2 checks the block. The cache raises ``ucache_fetch_early_ready``
   * - R+5
     - BPU, FTQ, fetch, cache
     - P3 writes the block, the router takes it through the write bypass and routes it against
       the early result, the cache selects the result of the block's end and loads the uop register
   * - R+6
     - Delivery
     - The lanes and the token go straight into the check register
   * - R+7
     - Delivery
     - The check stage writes the delivery queue
   * - R+8
     - Delivery
     - ``ifu_rename_valid``

.. list-table:: Signals of the refill
   :header-rows: 1
   :widths: 32 16 52

   * - Signal
     - From, to
     - Meaning
   * - ``ftq_ucache_early_valid``
     - FTQ, cache
     - Look up ``ftq_squash.target`` early. High with a decoder redirect that no restart
       outranks, outside safe state. The cache adds a back-end redirect without a target fault,
       outside safe state, itself, so no early lookup is made for a target fault, a safe-state
       restart or in safe state
   * - ``ftq_fetch_bypass_open``
     - FTQ, fetch
     - The write bypass is open: nothing waits for the router and fewer than 15 entries are
       occupied
   * - ``bpu_ftq_write_valid_p3``, ``bpu_ftq_block_p3``
     - BPU, FTQ and fetch
     - P3's block in its write cycle. The router takes it while the bypass is open, outside safe
       state
   * - ``ucache_fetch_early_ready``
     - Cache, fetch
     - An early lookup waits in U2 from its second cycle there and the uop register is free
   * - ``fetch_ucache_early_take``, ``fetch_ucache_early_block``
     - Fetch, cache
     - The router routes the early result with this block. ``fetch_ucache_result_accept`` takes the
       hit as for any result
   * - ``fetch_ucache_early_drop``
     - Fetch, cache
     - The router accepted a block without the early result, which the cache then discards

Write bypass
~~~~~~~~~~~~

When no entry waits for the router, the FTQ is not in safe state and P3 writes a block that
``ftq_bpu_ready`` accepts, the router takes ``bpu_ftq_block_p3`` in the write cycle. The FTQ raises
``ftq_fetch_bypass_open`` from its registers while nothing waits for the router and fewer than 15
entries are occupied, which outside safe state is exactly when ``ftq_bpu_ready`` is high and the
route pointer equals the enqueue pointer. The router joins the flag with ``bpu_ftq_write_valid_p3``
and its own safe-state input, which carries the same level as ``safety_ftq_safe_state``, and takes
P3's block instead of ``ftq_fetch_queue_block``. The FTQ forms the same bypass term for its own
pop handshake. The entry is written at the same edge as always, so a block that the router does not
take is shown from its entry in the next cycle. The index is the route pointer's, which equals the
entry being written. The bypass applies to every block written into a queue with nothing left to
route, not only after a restart. Neither the P3 block nor the squash passes through the FTQ on the
way to the router. Safe state keeps its one-block handshake through the entry.

Hazards of the refill
~~~~~~~~~~~~~~~~~~~~~

The router never waits for the early result. It uses the result only when the cache holds it in the
cycle the first block arrives through the bypass, and otherwise looks the block up as usual, so
every case below falls back to the refill through the normal lookup.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Handling
   * - Second redirect during the refill
     - The squash empties U0 to U2 and the uop register, clears the early lookup and starts its own
       if it qualifies. No handshake takes effect in a squash cycle
   * - P1 or P2 override, or a P2 cancel, of the first block
     - The early lookup carries no block. The router routes it with the block that P3 writes, which
       is the block after the override, or the replay after a cancel. A replay starts at the same PC,
       so the early result still applies
   * - First block that starts elsewhere than the restart PC
     - The hit's ``lookup_pc`` differs from the block's start, so the router sends the block to
       decode
   * - Full FTQ
     - The first block waits in P3 and the early result waits in U2 until the block is written.
       Nothing else uses the lookup pipeline in between, because the router has no block
   * - Target fault, safe state, safe-state restart
     - No early lookup is made. The block is routed as usual, and safe state keeps its entry budget
   * - Fill, eviction notice, flush, arrays offline
     - The early lookup takes U0 in R+1 also while the fill asks for the ports, which delays the
       fill by a cycle. A notice, a flush or an offline array drops the held result
   * - Rename stalled
     - The squash empties the uop register, so the early routing finds it free. The merge skip waits
       for an empty check register like any other input

``kh_ftq_checker`` requires ``ftq_ucache_early_valid`` exactly under the rule above, and
``kh_ifu_checker`` requires every unit's joined squash, field by field, and the cache's early lookup
to equal the ranking of the three redirects in every cycle. ``kh_ftq_checker`` forms the
block that the router sees from the queue, the flag and P3's valid, and requires it to be P3's block
when the bypass applies and valid exactly when the pointers differ or the bypass applies, the queue
valid exactly when the pointers differ, and the flag exactly when they are equal and fewer than 15
entries are occupied. The directed tests ``restart_ftq_full``, ``restart_target_fault``, ``restart_cached_loop``
and ``restart_rename_stall`` drive the refill under a nearly full FTQ with commits stalled, target
faults, a one-block loop entered by flushes, and long rename stalls. They count the events they need
and fail without them. Correctness rests on the reference model and the bound checkers.
