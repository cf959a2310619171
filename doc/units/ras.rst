Return stack
============

``kh_ras`` predicts return addresses. Its entry format, update rule and repair are given in the
prediction document (sections Return stack and Restart), which this page does not repeat. Here you
find how the module is built, when its ports act and where a testbench finds each entry.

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
   * - ``bpu_ras_repair_valid``, ``bpu_ras_repair``
     - in
     - Applied at the end of the cycle, instead of any update in that cycle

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
invalid, so a return is predicted from the BTB target instead.

Checker
-------

``kh_ras_checker`` is bound by ``kh_ras_bind``. It asserts that the stack is empty after reset, that
the valids and the pointer are known, that an update and a repair are known when valid, that
neither asks for a push and a pop together, that the checkpoint is the entry at the pointer with
its parity checked, that the pointer follows a shadow pointer kept by the checker from the updates
and repairs, and that an entry written by a push or restored by a repair holds the written value in
the next cycle. The entry checks skip entries with odd parity, so an injected single-bit error does
not fire them.

Known limits
------------

- A wrong path that pops below the checkpoint and then pushes overwrites entries under the top,
  which a repair does not restore. Only the top entry is part of the checkpoint.
- An entry with a parity error stays in the stack until a push or a repair writes it.
- No unit test of the return stack is committed. A scratch testbench was run with the checker bound:
  an independent model of the stack under random updates, repairs and flipped bits, and return
  checks against the program's own call stack for calls followed directly by one-block leaf
  functions, nested calls up to 31 deep, recursion beyond 32 levels, and mispredicted calls repaired
  from their checkpoint. A second scratch testbench ran ``kh_bpu`` with planted BTB entries for calls
  to one-block leaves and calls nested nine deep, with the FTQ stalling at random, and compared every
  written block with the program's walk. Neither is part of ``make test``.
