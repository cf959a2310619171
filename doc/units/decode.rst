Decode
======

The decode unit (``kh_decode``) turns up to four aligned instructions a cycle into micro-ops. Each
lane has its own compressed-instruction expander (``kh_rvc_expand``) and RV64G decoder
(``kh_decoder``), both purely combinational, and the four results are captured in one output
register. The group of lanes moves as a whole. A group is taken from the aligner only when the
output register is empty or is being emptied in the same cycle, and it is handed to delivery in the
next cycle.

The uop fields, the legal encodings, the RVC expansion and the trap causes are those of the
interface specification (sections *Micro-op format* and *Trap uops*).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``be_decode_redirect_valid``
     - in
     - 1
     - Back-end redirect from the block port (``be_ifu_redirect_valid``)
   * - ``be_decode_redirect_target``
     - in
     - 40
     - Its target (``be_ifu_redirect.target``)
   * - ``ftq_squash``
     - in
     - ``squash_t``
     - The FTQ's squash of a safe-state restart or a decoder redirect. The unit joins it with the
       back-end redirect (``squash_join`` in ``kh_pkg``), and only the joined ``valid`` is used. It
       empties the output register at the clock edge and drops the aligner's lanes of the same
       cycle
   * - ``align_decode_valid``
     - in
     - 4
     - Valid lanes from the aligner, contiguous from lane 0
   * - ``align_decode_inst``
     - in
     - 4 x ``align_inst_t``
     - Instruction bits, PC, fetch status and prediction of each lane
   * - ``decode_align_ready``
     - out
     - 1
     - The unit takes every valid lane in this cycle
   * - ``decode_deliver_valid``
     - out
     - 4
     - Valid lanes to delivery, the same lanes that were taken
   * - ``decode_deliver_uop``
     - out
     - 4 x ``decode_uop_t``
     - Decoded uop, ``next_pc``, ``refetch`` and the segment flags of each lane
   * - ``deliver_decode_ready``
     - in
     - 1
     - Delivery takes every valid lane in this cycle

Pipeline
--------

The decode and the address adders share one stage. The output register holds the group until
delivery takes it, so ``decode_align_ready`` is high whenever the register is empty or
``deliver_decode_ready`` is high. With delivery always ready, the unit takes a group every cycle.
The empty state is kept in a flop of its own (``group_empty_d1``), so ``deliver_decode_ready``
reaches ``decode_align_ready`` through a single OR gate.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Register
     - Reset
     - Contents
   * - ``group_valid_d1``
     - 0
     - Valid lanes of the held group, cleared by a squash
   * - ``group_empty_d1``
     - 1
     - No lane of the held group is valid, set by a squash
   * - ``group_uop_d1``
     - none
     - The held ``decode_uop_t`` of each lane, loaded only for valid lanes

A squash clears the valid lanes at the clock edge and the group presented by the aligner in that
cycle is dropped. The aligner does not gate its lanes with the squash, so this capture is what keeps
the old path out of decode. The payload register may still load those lanes, but their valid bits
stay clear. The held group stays on ``decode_deliver_valid`` during the squash cycle, and delivery
drops it there. While ``rst_n`` is low no lane is valid.

Lane processing
---------------

Each lane is handled by the first rule that applies.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Lane
     - Result
   * - ``segment_end_only``
     - Passed through undecoded. ``pc``, ``ftq_index``, ``last_in_block`` and the segment flags are
       copied, and every other field is zero
   * - ``incomplete``
     - ``refetch`` and ``incomplete`` set and no trap, whatever the fault fields say. ``pc``,
       ``ftq_index``, ``last_in_block`` and the segment flags are copied, and every other field is
       zero
   * - ``fault`` page, access or poison
     - Trap uop with cause 12, 1 or 19 and ``tval`` = ``fault_pc``
   * - ``fault`` uncorrectable, ``retried`` set
     - Trap uop with cause 19 and ``tval`` = ``fault_pc``
   * - ``fault`` uncorrectable, ``retried`` clear
     - ``refetch`` set and no trap. ``pc``, ``ftq_index``, ``last_in_block`` and the segment flags
       are copied, every other field is zero, and delivery turns the lane into a refetch of its own
       PC with ``retry`` set
   * - Reserved compressed encoding, or an encoding the decoder rejects
     - Trap uop with cause 2. ``inst`` and ``tval`` hold the raw bits, the upper halfword zero for a
       compressed instruction
   * - Any other instruction
     - The decoded uop, with ``inst`` holding the expansion of a compressed instruction

An incomplete lane stands for a straddling instruction whose second half the aligner gave up, so
its bits cannot be decoded. Delivery refetches the instruction when the lane is on the followed
path, without the ``retry`` mark, so an uncorrectable status met on that refetch still gets its one
further fetch. Off the followed path it redirects to the expected PC. The micro-op cache never
fills refetch lanes.

The upper halfword of a compressed lane's ``bits`` is ignored. A fetch-fault trap uop has
``compressed`` and ``inst`` at zero, because the bits cannot be trusted, and ``next_pc`` is zero on
every trap and refetch lane.

Followed path
-------------

``next_pc`` is the address the unit follows after the uop. Delivery compares it with the next uop's
PC.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Instruction
     - ``next_pc``
     - ``pred_taken``
   * - JAL (also C.J)
     - ``pc + imm``
     - 1
   * - Branch with the lane's ``pred_taken`` set
     - ``pc + imm``
     - 1
   * - JALR with the lane's ``pred_taken`` set
     - the lane's ``pred_target``
     - 1
   * - Anything else
     - ``pc + 2`` or ``pc + 4``
     - 0

``pred_target`` equals ``next_pc`` when ``pred_taken`` is set and is zero otherwise. A JAL is marked
taken even when its target equals its fall-through. The lane's ``pred_cfi`` is not used, because
the decoded instruction decides the transfer kind.

The target adder runs beside the expander and the decoder. Each lane forms the offsets of JAL,
the branches, C.J, and C.BEQZ and C.BNEZ straight from its raw bits, and picks one by
``compressed``, bit 3 (JAL against the branches) and bit 14 (C.J against the compressed branches).
Only the low 21 bits of the PC, the width of the J-immediate, go through an adder
(``kh_prefix_adder``). Its carries are written out as a parallel prefix of five levels, because synthesis builds a plain ``+`` at this
place as a ripple chain that does not fit the cycle behind the aligner register. Bits 39:21 are
chosen from the PC's own upper bits, those bits plus one and those bits minus one, which are formed
from the aligner's register in parallel, by the carry out of the low add and the offset's sign. The
choice is an AND-OR of three one-hot terms, so that synthesis keeps it apart from the low add. The
picked value is used only for a lane that decodes to JAL or a branch.

Expander and decoder
--------------------

You can test the two combinational modules on their own.

.. list-table:: ``kh_rvc_expand``
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``compressed_inst``
     - in
     - 16
     - Compressed instruction
   * - ``expanded_inst``
     - out
     - 32
     - Its RV64 expansion, zero when the encoding is reserved
   * - ``illegal``
     - out
     - 1
     - Reserved encoding, or bits 1:0 equal to 11

.. list-table:: ``kh_decoder``
   :header-rows: 1
   :widths: 25 8 17 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``inst``
     - in
     - 32
     - 32-bit instruction (an expansion for compressed lanes)
   * - ``illegal``
     - out
     - 1
     - The encoding is not defined by the supported instruction sets
   * - ``op``, ``fn``, ``word``, ``use_imm``
     - out
     - ``uop_op_e``, 5, 1, 1
     - Class and function fields of the uop
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - out
     - ``uop_reg_t``
     - Register operands
   * - ``imm``
     - out
     - 32
     - Immediate
   * - ``cfi``
     - out
     - ``cfi_kind_e``
     - Control-transfer kind

When ``illegal`` is set, ``op`` is ``OP_TRAP`` and every other output is zero.

Checker
-------

``kh_decode_checker`` is bound to every ``kh_decode`` instance by ``kh_decode_bind``. It asserts that:

- no lane is valid while ``rst_n`` is low, and valid and ready are never unknown after reset
- the output lanes are contiguous from lane 0
- a held group keeps its lanes and contents until delivery takes it, unless a squash drops it
- ``decode_align_ready`` is high whenever the output register is empty or being emptied
- a group taken from the aligner (valid lanes and ``decode_align_ready`` outside a squash cycle)
  appears in the next cycle with the same lanes, PCs, FTQ indices, ``last_in_block`` flags and
  segment flags, and nothing appears otherwise
- a squash leaves no lane valid in the next cycle
- a trap uop has ``op`` = ``OP_TRAP``, a nonzero cause, no prediction and a zero ``next_pc``, and an
  ``OP_TRAP`` uop has ``trap`` set
- an illegal-instruction trap carries its bits in ``tval``, and a fetch-fault trap has ``inst`` and
  ``compressed`` at zero
- refetch lanes and segment-close lanes are never traps, and a refetch lane has no prediction and
  a zero ``next_pc``
- an incomplete lane taken from the aligner becomes a refetch lane
- ``pred_target`` is zero unless ``pred_taken`` is set, and equals ``next_pc`` when it is
- a valid lane carries no unknown bit

Note that the reset assertion needs reset to be applied with an edge (or from an unknown value), as
with any asynchronous reset in simulation.

Unit test
---------

``make test-decoder`` runs the expander and the decoder of one lane against the reference model's
``decode()`` (see ``doc/verification.rst``, section Decoder unit testbench). No unit testbench
drives ``kh_decode`` itself, so its lane rules, its target adder and its output register are tested
only by the top-level tests, with the checker bound.
