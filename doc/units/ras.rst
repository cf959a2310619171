Return stack
============

``kh_ras`` predicts return addresses. Its entry format, update rule and repair are given in the
prediction document (sections Return stack and Restart), which this page does not repeat.

Organisation
------------

The stack is 32 entries of flops (``entry_q``), each a ``ras_entry_t`` of 41 bits, and a 5-bit
pointer to the top (``pointer_q``). It is circular, so a push beyond 32 entries overwrites the
oldest, and a pop below the oldest wraps around to an entry that is stale or invalid. Reset clears
the pointer and every entry to all zeros, which is a clean empty entry.

The checkpoint is read from the entry at the pointer, with its parity checked after the 32-way
multiplexer. ``kh_bpu`` reads it in P2 and updates the stack when the P2 block moves into P3, so the
next block in P2 already sees the push or pop of the block before it. A one-block function that
follows its call directly is therefore predicted from the call's entry.

A push writes the new top at pointer + 1 and a pop moves the pointer only. A repair writes the
checkpoint's top entry back at the checkpoint's pointer, with new parity, and then applies its push
or pop to that pointer. A repair with a push writes two entries in one cycle, at different
pointers.

Maintenance
~~~~~~~~~~~

The safety controller reaches the entries through ``safety_ras_maint`` and ``ras_safety_report``
(array 8 of the safety document). The port logic is the same ``kh_flop_maint`` as in the uBTB, whose
page gives the operations. Row *i* is entry *i* with all 41 bits. A maintenance write or clear of an
entry wins over a push, a repair or an error clear in the same cycle.

While ``offline.valid`` is high the top reads as invalid in the checkpoint, no error is found or
reported, and pushes and repairs write no entry. The pointer still moves with every update and
repair, so the stack stays in step with the program once the slice ends, with every entry cleared
by the March run.

Error report
~~~~~~~~~~~~

When ``bpu_ras_update_valid_p2`` is high, ``bpu_ras_update_drop_p2`` is low and the top entry has
odd parity, the top is reported in ``ras_safety_report.error`` in the next cycle, from flops:
``valid``, ``detected`` with the bit of the entry at the pointer, ``index`` 0 and no ``corrected``
units. In the same cycle that entry is written as zero, unless a repair writes the stack then. A push
by the same block writes the entry above it, so both writes can land together.

``kh_bpu`` raises ``bpu_ras_update_valid_p2`` for a block that moves from P2 into P3 with its
predictions in use. A sequential block, a block with prediction off and a block cancelled for a BTB
error leave the stack alone, and so does a block dropped by a restart in that cycle, through
``bpu_ras_update_drop_p2``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Timing
   * - ``ras_bpu_checkpoint_p2``
     - out
     - Combinational from the flops. Reflects every update up to the end of the previous cycle
   * - ``bpu_ras_update_valid_p2``, ``bpu_ras_push_p2``, ``bpu_ras_pop_p2``,
       ``bpu_ras_push_address_p2``
     - in
     - Applied at the end of the cycle. Push and pop are ignored while valid is low
   * - ``bpu_ras_update_drop_p2``
     - in
     - Drops the update of this cycle, which then neither moves the pointer, writes or clears an
       entry nor reports an error. ``kh_bpu`` drives it from ``ftq_bpu_restart_valid``, which
       arrives late, so it is the last select of every entry
   * - ``bpu_ras_repair_valid``, ``bpu_ras_repair``
     - in
     - Applied at the end of the cycle, instead of any update in that cycle
   * - ``safety_ras_maint``, ``ras_safety_report``
     - in, out
     - Maintenance port (section Maintenance). The offline level acts in its own cycle, and the
       report comes from flops

Testbench backdoor
------------------

The return stack instance is ``u_bpu.u_ras`` in ``kh_ifu``. The names below are relative to it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Location
   * - Entry *i* (0 to 31)
     - ``entry_q[i]``, 41 bits laid out as ``ras_entry_t`` (parity 40, valid 39, address ``[39:1]``
       38:0)
   * - Top pointer
     - ``pointer_q``

To plant an entry, assign ``entry_q[i]`` from the testbench with the parity bit set to the XOR of
bits 39:0, after a clock edge. It holds until a push or a repair writes that entry. To inject an
error, invert one bit of ``entry_q[i]``. While that entry is the top, the checkpoint reads it as
invalid, so a return is predicted from the BTB target instead. The next block that updates the
stack with it on top reports it and clears it.

Checker
-------

``kh_ras_checker`` is bound by ``kh_ras_bind``. It asserts the following.

- The stack is empty after reset, the valids and the pointer are known, and an update and a repair
  are known when valid.
- Neither an update nor a repair asks for a push and a pop together.
- The checkpoint is the entry at the pointer with its parity checked, and it is invalid while
  offline.
- The pointer follows a shadow pointer that the checker keeps from the updates and repairs. An
  update counts only while ``bpu_ras_update_drop_p2`` is low, for this and every check below.
- An entry written by a push or restored by a repair holds the written value in the next cycle.
- The error report names exactly the corrupt top of the last block that updated the stack, and that
  entry is zero in the next cycle unless a repair or maintenance wrote it.

The entry checks skip entries with odd parity, so an injected single-bit error does not fire them.
The port itself is checked by ``kh_flop_maint_checker`` (see the uBTB page).

Unit test
---------

``make test-flop_arrays`` tests the return stack together with the uBTB against a model of both.
The uBTB page describes it.

Known limits
------------

- A wrong path that pops below the checkpoint and then pushes overwrites entries under the top,
  which a repair does not restore. Only the top entry is part of the checkpoint.
- An entry with a parity error below the top stays in the stack until a push, a repair or BIST
  writes it, or until it is the top when a block updates the stack.
- A P2 block that does not update the stack neither reports nor clears a corrupt top.
- ``make test-flop_arrays`` checks the stack against a model, not against a program. At the top
  level, ``ras_leaf_calls`` runs one-block leaf functions and nested calls of depth 2 to 5 and
  allows no mispredicted return after its warm-up. No test in ``make test`` runs recursion past 32
  levels or compares the entries below the top after a repaired mispredicted call with a program's
  call stack.
