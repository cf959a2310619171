Khulna-IFU interface specification
==================================

Khulna-IFU fetches RV64GC instructions and hands them to a rename stage as micro-ops (uops), one uop
for every instruction, in program order. A prediction pipeline chooses the fetch blocks, and each
block is served either by the micro-op cache or by the decode path, which translates the block's
32-byte windows in the iTLB, reads them from the L1I and decodes them. The back end repairs the
path with redirects and frees the block's resources with commit updates. A safety controller tests
and scrubs the internal arrays, reports faults to the SoC's safety manager and can switch the block
into a slow safe-state fetch. Software reaches the controller through an APB4 register port.

This document and ``doc/registers.rst`` specify what you see at the ports of ``kh_ifu``, and you can
write a testbench from them alone. The types named here are declared in ``rtl/pkg/kh_pkg.sv`` and
``rtl/pkg/kh_safety_pkg.sv``.

Clock, reset and addresses
--------------------------

The block has one clock, ``clk`` (400 MHz), which also clocks the APB port, and one asynchronous
active-low reset, ``rst_n``, which the SoC releases synchronously to ``clk``. The L1I, the iTLB, the
back end, the APB master and the safety manager are in the same clock and reset domain, so a reset
discards every transfer in flight on both sides of every port. No port has a reset of its own.

While ``rst_n`` is low, every valid and ready output is low, ``ifu_sm_fault_pending`` and
``ifu_sm_safe_state`` are low, and every response and request at the inputs is ignored. No port
accepts a transfer while the block is in reset. A reset in the middle of any transfer ends it
without effect, and all state that software sees returns to the reset values of
``doc/registers.rst``. Reset empties the FTQ, every queue and the micro-op cache. The RAM arrays of
the predictors are not reset, and the block clears every predictor array after reset (section
Back-end expectations).

The first cycle after reset is the first cycle in which ``rst_n`` is high, while every flop still
holds its reset value. In that cycle the block samples ``soc_ifu_boot_pc`` and starts fetching
there, and every input may carry a request:

- a back-end redirect or a commit update is taken as in any other cycle,
- ``ifu_l1i_evict_ready`` and ``PREADY`` rise at the end of that cycle, so an eviction notice shown
  in it is taken one cycle later, and an APB transfer whose setup phase falls in it is answered
  normally in its access phase,
- an iTLB or L1I response cannot occur, because the block has made no request yet.

A PC is ``PC_WIDTH`` (40) bits wide. Under Sv39 a PC holds the virtual address with bit 39 equal to
bit 38. With translation off it holds the physical address, whose width is ``PA_WIDTH`` (40). Bit 0
of a PC is always zero. The back end detects targets that a PC cannot hold (a non-canonical Sv39
address, or a physical address above 40 bits) and reports them with the redirect's
``target_fault`` field.

A window is a 32-byte aligned region. An instruction belongs to the window that holds its first
halfword, so the last instruction of a window can straddle into the next window and the next page.

Ports
-----

The protocols of the last column are defined under Handshakes below.

.. list-table::
   :header-rows: 1
   :widths: 28 6 12 38 16

   * - Port
     - Dir
     - Width
     - Meaning
     - Protocol
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously and released synchronously
     - Reset
   * - ``soc_ifu_boot_pc``
     - in
     - 40
     - Boot PC
     - Static, stable while ``rst_n`` is low and afterwards
   * - ``ifu_itlb_req_valid``
     - out
     - 1
     - iTLB request
     - Request
   * - ``itlb_ifu_req_ready``
     - in
     - 1
     - The iTLB takes the request in this cycle
     - Request
   * - ``ifu_itlb_req_vaddr``
     - out
     - 40
     - Window base address, bits 4:0 zero
     - Request payload
   * - ``ifu_itlb_req_id``
     - out
     - 6
     - Request ID, returned with the response
     - Request payload
   * - ``itlb_ifu_resp_valid``
     - in
     - 1
     - iTLB response
     - Response
   * - ``itlb_ifu_resp_id``
     - in
     - 6
     - ID of the request answered
     - Response payload
   * - ``itlb_ifu_resp_ppn``
     - in
     - 28
     - Physical page number
     - Response payload
   * - ``itlb_ifu_resp_page_fault``
     - in
     - 1
     - Instruction page fault for this page
     - Response payload
   * - ``itlb_ifu_resp_access_fault``
     - in
     - 1
     - Instruction access fault found during translation
     - Response payload
   * - ``ifu_l1i_req_valid``
     - out
     - 1
     - L1I request
     - Request
   * - ``l1i_ifu_req_ready``
     - in
     - 1
     - The L1I takes the request in this cycle
     - Request
   * - ``ifu_l1i_req_paddr``
     - out
     - 40
     - Physical window address, bits 4:0 zero
     - Request payload
   * - ``ifu_l1i_req_id``
     - out
     - 6
     - Request ID, returned with the response
     - Request payload
   * - ``l1i_ifu_resp_valid``
     - in
     - 1
     - L1I response
     - Response
   * - ``l1i_ifu_resp_id``
     - in
     - 6
     - ID of the request answered
     - Response payload
   * - ``l1i_ifu_resp_data``
     - in
     - 256
     - The 32-byte window, byte 0 in bits 7:0
     - Response payload
   * - ``l1i_ifu_resp_status``
     - in
     - 4 x 2
     - Status of each 8-byte chunk (``l1i_status_e``), chunk 0 (bytes 7:0) in bits 1:0
     - Response payload
   * - ``l1i_ifu_resp_access_fault``
     - in
     - 1
     - Access fault for the whole window
     - Response payload
   * - ``l1i_ifu_evict_valid``
     - in
     - 1
     - Eviction notice for a 64-byte L1I line
     - Request
   * - ``ifu_l1i_evict_ready``
     - out
     - 1
     - The block takes the notice in this cycle. High in every cycle after the first cycle after
       reset
     - Request
   * - ``l1i_ifu_evict_paddr``
     - in
     - 40
     - Physical address of the evicted line, bits 5:0 zero
     - Request payload
   * - ``ifu_rename_valid``
     - out
     - 6
     - Valid lanes to rename, contiguous from lane 0
     - Rename
   * - ``ifu_rename_uop``
     - out
     - 6 x 240
     - The uops (``uop_t``), lane 0 oldest and in bits 239:0
     - Rename payload
   * - ``rename_ifu_ready``
     - in
     - 1
     - Rename takes every valid lane in this cycle
     - Rename
   * - ``be_ifu_redirect_valid``
     - in
     - 1
     - Back-end redirect
     - Command
   * - ``be_ifu_redirect``
     - in
     - 93
     - Redirect fields (``backend_redirect_t``), below
     - Command payload
   * - ``be_ifu_commit_valid``
     - in
     - 1
     - Commit update
     - Command
   * - ``be_ifu_commit_ftq_index``
     - in
     - 4
     - Every FTQ entry up to and including this index is committed
     - Command payload
   * - ``apb_ifu_psel``
     - in
     - 1
     - APB select
     - APB4
   * - ``apb_ifu_penable``
     - in
     - 1
     - APB enable, high in the access phase
     - APB4
   * - ``apb_ifu_pwrite``
     - in
     - 1
     - Write when high, read when low
     - APB4
   * - ``apb_ifu_paddr``
     - in
     - 12
     - Byte address of the register
     - APB4
   * - ``apb_ifu_pwdata``
     - in
     - 32
     - Write data
     - APB4
   * - ``apb_ifu_pstrb``
     - in
     - 4
     - Write strobes, one per byte
     - APB4
   * - ``apb_ifu_pprot``
     - in
     - 3
     - Protection type, ignored
     - APB4
   * - ``ifu_apb_prdata``
     - out
     - 32
     - Read data
     - APB4
   * - ``ifu_apb_pready``
     - out
     - 1
     - Ready, high in every cycle after the first cycle after reset
     - APB4
   * - ``ifu_apb_pslverr``
     - out
     - 1
     - Error response
     - APB4
   * - ``sm_ifu_safe_request_async``
     - in
     - 1
     - Safe-state request pin
     - Asynchronous level
   * - ``ifu_sm_fault_valid``
     - out
     - 1
     - Fault event to the safety manager
     - Request
   * - ``sm_ifu_fault_ready``
     - in
     - 1
     - The safety manager takes the event in this cycle
     - Request
   * - ``ifu_sm_fault``
     - out
     - 6
     - Source in bits 5:2 and severity in bits 1:0 (``fault_event_t``)
     - Request payload
   * - ``ifu_sm_fault_pending``
     - out
     - 1
     - A fault of an enabled severity is recorded and not cleared by software
     - Level, from a flop
   * - ``ifu_sm_safe_state``
     - out
     - 1
     - The block is in safe-state fetch
     - Level, from a flop

The structures ``uop_t`` and ``backend_redirect_t`` are packed, with the fields in the order of
their tables below and the first field in the most significant bits. ``uop_t`` is 240 bits wide,
``backend_redirect_t`` 93 and ``fault_event_t`` 6. A payload has no meaning while its valid is low
and can then hold any value, including unknown bits.

Handshakes
----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Protocol
     - Rules
   * - Request
     - A transfer takes place in every cycle in which valid and ready are both high. Once valid is
       high, it stays high with its payload unchanged until the transfer, also across a redirect and
       a safe-state change. The block's valid outputs never depend on the ready input of the same
       cycle. The block's ready outputs do not wait for valid
   * - Response
     - No ready. The response is taken in every cycle in which valid is high. It must come at least
       one cycle after its request was taken, and in request order, so its ID is that of the oldest
       request without a response
   * - Rename
     - The block presents the oldest undelivered uops in lanes 0 upwards. When ``rename_ifu_ready``
       is high, every valid lane transfers. While it is low, every valid lane stays valid with its
       uop unchanged, and more lanes can become valid behind the last one. The lanes come from
       flops and never depend on ``rename_ifu_ready``. A back-end redirect removes the lanes from the
       next cycle on
   * - Command
     - No ready. The command takes effect at the end of every cycle in which valid is high
   * - APB4
     - As the AMBA APB protocol defines it, with the timing, error responses and register map of
       ``doc/registers.rst``. The block adds no wait state
   * - Asynchronous level
     - Passes a two-flop synchronizer in the block. The block acts on the rising edge of the
       synchronized level, and its exit from safe state waits for a low level
   * - Level
     - Changes only at a clock edge, except that reset forces it low at once

The iTLB and the L1I each see at most 8 requests without a response, because each request holds one
of the 8 slots of the block's fetch buffer until its response is taken.

iTLB
----

The block sends one iTLB request for every window it fetches through the decode path, with the
window's base address. The iTLB answers every request with the request's ID, after any number of
cycles. A response with ``page_fault`` or ``access_fault`` set makes every halfword of the window
fault, and the block makes no L1I request for such a window. With translation off, the iTLB returns
the PC's own page number.

L1I
---

For each window that translated without a fault, the block sends the physical window address
``{ppn, vaddr[11:5], 5'b0}`` with the iTLB request's ID. The L1I answers every request with the
request's ID, after any number of cycles. IDs are ``{epoch, slot}`` (3 bits each). A testbench only
returns them and needs no meaning from them. The block drops responses to requests that a redirect
has squashed. The second window of a page straddle is translated on its own, so the second page's
fault applies only to the halfwords in that page.

.. list-table:: Chunk status (``l1i_status_e``)
   :header-rows: 1

   * - Code
     - Name
     - Effect on the instructions that touch the chunk
   * - 0
     - ``L1I_OK``
     - None
   * - 1
     - ``L1I_CORRECTED``
     - None, the data is used as returned
   * - 2
     - ``L1I_UNCORRECTABLE``
     - One refetch, then a hardware-error trap uop
   * - 3
     - ``L1I_POISON``
     - Hardware-error trap uop at once

Eviction notices
~~~~~~~~~~~~~~~~

The L1I sends an eviction notice for every 64-byte line it evicts or invalidates, and the block keeps
the micro-op cache inclusive of the L1I with them. Once the block has taken a notice, no later
micro-op cache lookup is served from uops decoded from that line before the notice. Uops that a
lookup read before the notice can still be delivered, as can uops already in the block's queues.
The block takes at most one notice a cycle and takes every notice in the cycle it is shown, in every
mode, once ``ifu_l1i_evict_ready`` is high. A notice has no other visible effect. Uops from the
decode path are never held back by it.

Micro-op format
---------------

Every instruction becomes exactly one uop (``uop_t``). The decode is that of the RV64GC instruction sets
I, M, A, F, D, C, Zicsr and Zifencei, plus the privileged instructions MRET, SRET, WFI and SFENCE.VMA,
as the RISC-V Unprivileged and Privileged ISA specifications define them. A compressed instruction is
decoded as the 32-bit instruction it expands to, with ``compressed`` set.

.. list-table:: uop fields
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Width
     - Meaning
   * - ``pc``
     - 40
     - Address of the instruction's first halfword
   * - ``ftq_index``
     - 4
     - FTQ entry of the block that holds the instruction
   * - ``last_in_block``
     - 1
     - The instruction is the last of its fetch block as predicted
   * - ``compressed``
     - 1
     - The instruction is 16 bits long
   * - ``inst``
     - 32
     - The 32-bit encoding, after expansion for a compressed instruction. For an illegal instruction the
       raw bits (16 bits zero-extended for a compressed encoding). Zero for a fetch-fault trap
   * - ``op``
     - 5
     - Class (``uop_op_e``), below
   * - ``fn``
     - 5
     - Function within the class, below
   * - ``word``
     - 1
     - 32-bit operation: OP-32 and OP-IMM-32 instructions, the W forms of M, and AMO and LR/SC with
       funct3 = 2
   * - ``use_imm``
     - 1
     - The second ALU operand is ``imm`` (OP-IMM and OP-IMM-32)
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - 7 each
     - Register operands: ``valid``, ``fp`` (floating-point file) and ``index``
   * - ``imm``
     - 32
     - Immediate, sign-extended to 32 bits, by the instruction's format
   * - ``cfi``
     - 3
     - Control-transfer kind (``cfi_kind_e``)
   * - ``pred_taken``
     - 1
     - The unit follows this uop with a taken transfer
   * - ``pred_target``
     - 40
     - The PC the unit follows with when ``pred_taken``, else zero
   * - ``trap``
     - 1
     - Trap uop
   * - ``trap_cause``
     - 5
     - RISC-V exception code of the trap
   * - ``tval``
     - 40
     - Trap value

Classes and function codes
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - ``op``
     - Instructions
     - ``fn``
   * - ``OP_ALU`` (0)
     - OP, OP-IMM, OP-32, OP-IMM-32
     - ``{funct7[5], funct3}`` of the register form: ADD 0, SLL 1, SLT 2, SLTU 3, XOR 4, SRL 5, OR 6,
       AND 7, SUB 8, SRA 13. The immediate forms use the same codes (ADDI is ADD, SRAI is SRA)
   * - ``OP_LUI`` (1), ``OP_AUIPC`` (2)
     - LUI, AUIPC
     - 0
   * - ``OP_BRANCH`` (3)
     - BEQ .. BGEU
     - funct3
   * - ``OP_JAL`` (4), ``OP_JALR`` (5)
     - JAL, JALR
     - 0
   * - ``OP_LOAD`` (6), ``OP_STORE`` (7)
     - LB .. LD, LBU .. LWU, SB .. SD
     - funct3
   * - ``OP_MULDIV`` (8)
     - MUL .. REMU, MULW .. REMUW
     - funct3
   * - ``OP_AMO`` (9)
     - LR, SC and AMOs, W and D
     - funct5 (bits 31:27)
   * - ``OP_FENCE`` (10), ``OP_FENCE_I`` (11)
     - FENCE, FENCE.TSO, PAUSE, FENCE.I
     - 0
   * - ``OP_CSR`` (12)
     - CSRRW .. CSRRCI
     - funct3
   * - ``OP_SYSTEM`` (13)
     - ECALL 0, EBREAK 1, MRET 2, SRET 3, WFI 4, SFENCE.VMA 5
     - As listed
   * - ``OP_FP_LOAD`` (14), ``OP_FP_STORE`` (15)
     - FLW, FLD, FSW, FSD
     - funct3
   * - ``OP_FP_FMA`` (16)
     - FMADD 0, FMSUB 1, FNMSUB 2, FNMADD 3 (S and D)
     - As listed
   * - ``OP_FP_OP`` (17)
     - Every OP-FP instruction
     - funct5 (bits 31:27)
   * - ``OP_TRAP`` (31)
     - Illegal instruction or fetch fault
     - 0

Fields that carry no meaning for an instruction are zero: ``fn``, ``word``, ``use_imm`` and ``imm``
where the table and the rules below give none, the register operands that the instruction does not
use (all seven bits zero), and ``pred_taken``, ``pred_target`` and ``cfi`` for non-transfers.
The rounding mode, the format of a floating-point instruction, the AMO ordering bits and the FENCE
fields are read from ``inst``.

Operands and immediates
~~~~~~~~~~~~~~~~~~~~~~~

An operand is valid when the instruction's format reads or writes that register field, including x0, so
an instruction that writes x0 has ``rd.valid`` set with index 0.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Instructions
     - Operands
     - ``imm``
   * - OP, OP-32, M
     - rd, rs1, rs2
     - 0
   * - OP-IMM, OP-IMM-32
     - rd, rs1
     - I-immediate; for shifts the shift amount (bits 25:20, or 24:20 for the W forms)
   * - LUI, AUIPC
     - rd
     - U-immediate (bits 31:12, low 12 bits zero)
   * - JAL
     - rd
     - J-immediate
   * - JALR, loads
     - rd, rs1
     - I-immediate
   * - Branches
     - rs1, rs2
     - B-immediate
   * - Stores
     - rs1, rs2
     - S-immediate
   * - FLW, FLD
     - rd (fp), rs1
     - I-immediate
   * - FSW, FSD
     - rs1, rs2 (fp)
     - S-immediate
   * - LR
     - rd, rs1
     - 0
   * - SC, AMOs
     - rd, rs1, rs2
     - 0
   * - FENCE, FENCE.I, ECALL, EBREAK, MRET, SRET, WFI
     - None
     - 0
   * - SFENCE.VMA
     - rs1, rs2
     - 0
   * - CSRRW, CSRRS, CSRRC
     - rd, rs1
     - CSR address, zero-extended
   * - CSRRWI, CSRRSI, CSRRCI
     - rd; ``rs1.index`` holds the 5-bit immediate with ``rs1.valid`` and ``rs1.fp`` clear
     - CSR address, zero-extended
   * - FMADD, FMSUB, FNMSUB, FNMADD
     - rd, rs1, rs2, rs3 (all fp)
     - 0
   * - FADD, FSUB, FMUL, FDIV, FSGNJ*, FMIN, FMAX
     - rd, rs1, rs2 (all fp)
     - 0
   * - FSQRT, FCVT.S.D, FCVT.D.S
     - rd (fp), rs1 (fp)
     - 0
   * - FEQ, FLT, FLE
     - rd, rs1 (fp), rs2 (fp)
     - 0
   * - FCVT.W[U]/L[U].S/D, FCLASS, FMV.X.W, FMV.X.D
     - rd, rs1 (fp)
     - 0
   * - FCVT.S/D.W[U]/L[U], FMV.W.X, FMV.D.X
     - rd (fp), rs1
     - 0

Control transfers
~~~~~~~~~~~~~~~~~

.. list-table:: ``cfi``
   :header-rows: 1

   * - Value
     - Instruction
   * - ``CFI_BRANCH`` (1)
     - Conditional branch
   * - ``CFI_JUMP`` (2)
     - JAL with rd not x1 or x5
   * - ``CFI_CALL`` (3)
     - JAL with rd x1 or x5
   * - ``CFI_INDIRECT`` (4)
     - JALR with rd not x1 or x5 and rs1 not x1 or x5
   * - ``CFI_CALL_INDIRECT`` (5)
     - JALR with rd x1 or x5
   * - ``CFI_RETURN`` (6)
     - JALR with rd not x1 or x5 and rs1 x1 or x5

``pred_taken`` and ``pred_target`` give the path that the unit follows after the uop. A JAL is always
followed at its target. A conditional branch is followed at its target when it is predicted taken, and
a JALR when it is predicted taken with a predicted target. Everything else is followed at its
fall-through. Without predictors every conditional branch and JALR is followed at its fall-through, so
``pred_taken`` is set for JAL only.

Legal encodings
~~~~~~~~~~~~~~~

An encoding that the listed instruction sets do not define is illegal and becomes a trap uop. In
particular:

- Bits 1:0 equal to 11 with bits 4:2 equal to 111 (instructions longer than 32 bits) are illegal. The
  unit takes such an encoding as 32 bits long, so tval holds 32 bits.
- Every field that an instruction's encoding fixes must hold its fixed value, for example funct7 of OP
  and OP-32, bits 31:26 of SLLI, SRLI and SRAI, bits 31:25 of SLLIW, SRLIW and SRAIW, funct3 of JALR,
  rs2 of LR, the whole encodings of ECALL, EBREAK, MRET, SRET and WFI, and rd and funct3 of
  SFENCE.VMA.
- FENCE is legal for every value of its fm, pred, succ, rs1 and rd fields, as the Unprivileged ISA
  specification requires implementations to ignore them. FENCE.I likewise ignores imm, rs1 and rd.
- CSR instructions are legal for every CSR address. The back end checks the address and the privilege.
- Floating-point instructions are legal only with fmt S (00) or D (01). A rounding mode of 5 or 6 is
  illegal. A rounding mode of 7 (dynamic) is legal in decode, the back end checks ``frm``. Instructions
  whose funct3 selects the operation (FSGNJ, FMIN, FMAX, FEQ, FLT, FLE, FMV and FCLASS) are legal only
  with the defined values, and the rs2 field of FSQRT, the FCVT forms, FMV and FCLASS must hold its
  defined value.
- Compressed encodings that the C extension reserves are illegal: the all-zero halfword, C.ADDI4SPN
  with a zero immediate, C.ADDIW with rd x0, C.ADDI16SP and C.LUI with a zero immediate, C.LWSP and
  C.LDSP with rd x0, C.JR with rs1 x0, quadrant 0 funct3 100, and quadrant 1 funct3 100 with bits 11:10
  equal to 11, bit 12 set and bits 6:5 equal to 10 or 11. The encodings that the C extension calls
  HINTs are legal and decode to their expansion (for example C.ADDI with rd x0 is ``addi x0, x0, imm``,
  and C.SRLI with a zero shift amount is ``srli rd, rd, 0``).

Expansion of compressed instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``inst`` holds the expansion that the C extension's tables give for RV64, with every field that the
expansion leaves free at zero. C.NOP is ``addi x0, x0, 0``, C.MV is ``add rd, x0, rs2``, C.ADD is
``add rd, rd, rs2``, C.J is ``jal x0, offset``, C.JR is ``jalr x0, 0(rs1)``, C.JALR is
``jalr x1, 0(rs1)``, C.BEQZ is ``beq rs1', x0, offset``, C.LI is ``addi rd, x0, imm`` and C.EBREAK is
``ebreak``.

Trap uops
~~~~~~~~~

A trap uop has ``op`` = ``OP_TRAP``, ``trap`` set, the cause and tval below, and every other field zero
except ``pc``, ``ftq_index``, ``last_in_block``, ``compressed`` and ``inst``, which follow the rules
above.

.. list-table:: Trap causes
   :header-rows: 1
   :widths: 10 30 60

   * - Cause
     - Name
     - Raised for
   * - 1
     - Instruction access fault
     - An access fault from the iTLB or the L1I on a halfword of the instruction, or a redirect target
       with ``TARGET_FAULT_ACCESS``
   * - 2
     - Illegal instruction
     - An illegal encoding. tval holds the instruction bits, 16 bits zero-extended for a compressed one
   * - 12
     - Instruction page fault
     - A page fault from the iTLB on a halfword of the instruction, or a redirect target with
       ``TARGET_FAULT_PAGE``
   * - 19
     - Hardware error
     - Poison on a halfword, or an uncorrectable status on the retry of the instruction

For a fetch fault, tval is the address of the faulting halfword. The halfwords of an instruction are
examined in address order, and the first one with a fault decides the cause. Within one halfword a page
fault comes first, then an access fault, then poison, then an uncorrectable status. For a fetch-fault
trap ``compressed`` and ``inst`` are zero, because the bits cannot be trusted. A redirect target with a
target fault becomes a trap uop at the target PC with tval equal to that PC, and the back end, which
holds the full 64-bit target, writes the architectural trap value.

The first uncorrectable status of an instruction makes the unit refetch from that instruction once. No
uop is delivered for the failed fetch. If the retried fetch of the same instruction reports an
uncorrectable status again, the instruction becomes a hardware-error trap uop. A retried fetch that
reads clean delivers the normal uop.

After a trap uop the unit delivers nothing more until the next redirect.

Fetch blocks and FTQ indices
----------------------------

The prediction pipeline writes fetch blocks into a 16-entry fetch target queue (FTQ). Every uop names
the FTQ entry of its block in ``ftq_index``. A block covers at most 32 bytes and two windows. Without
predictors every block runs from its start PC to the end of its start window, and the next block
starts there. ``last_in_block`` marks the last instruction of a block. A straddling instruction
belongs to the block of its first halfword. A taken transfer whose target is its own fall-through
may end its block or not.

The back end frees FTQ entries with the commit port. ``be_ifu_commit_ftq_index`` names the youngest
entry with no uncommitted uop, and every entry up to and including it is freed. The back end sends
an update when it commits a uop with ``last_in_block`` set (naming that uop's entry), and when it
commits a uop whose entry differs from that of the previously committed uop (naming the entry before
the new one). The second rule covers blocks that a redirect truncated after their last delivered
uop, and entries that a redirect left without uops. An update that names an entry the block has not
yet handed to fetch, or an entry that is already free, is ignored.

The FTQ holds 15 blocks in normal fetch, because one entry is reserved for safe-state entry. An entry
lives until its commit, so at one block a cycle the back end's commit latency decides whether
prediction stalls.

Redirects
---------

.. list-table:: ``backend_redirect_t``
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Width
     - Meaning
   * - ``kind``
     - 1
     - ``REDIRECT_MISPREDICT`` (0) or ``REDIRECT_FLUSH`` (1)
   * - ``ftq_index``
     - 4
     - FTQ entry of instruction X (mispredict only)
   * - ``pc``
     - 40
     - PC of X (mispredict only)
   * - ``compressed``
     - 1
     - X is 16 bits long (mispredict only)
   * - ``cfi``
     - 3
     - Control-transfer kind of X (mispredict only)
   * - ``taken``
     - 1
     - X's actual direction (mispredict only)
   * - ``target``
     - 40
     - The PC to restart at: X's actual successor, or the flush target
   * - ``target_fault``
     - 2
     - ``TARGET_FAULT_NONE`` (0), ``TARGET_FAULT_ACCESS`` (1) or ``TARGET_FAULT_PAGE`` (2)
   * - ``cache_flush``
     - 1
     - Also flush the micro-op cache

A mispredict redirect names a delivered instruction X, which commits. X can be any delivered
instruction, also one whose successor was right. The block keeps every FTQ entry up to X's, cuts X's
entry after X, discards everything younger in every queue, and restarts at ``target``. The back end
must send the mispredict no later than the commit update that frees X's entry. In the cycle of a
mispredict, a commit update is taken only up to X's entry.

A flush redirect discards everything, frees every FTQ entry and restarts at ``target``. The back end
sends a flush for exceptions, interrupts, xRET, FENCE.I, SFENCE.VMA and satp writes. It must set
``cache_flush`` on every redirect after which the same address can hold other code: FENCE.I,
SFENCE.VMA, satp writes, and every redirect that changes the privilege mode or the translation mode
that fetch uses (trap entry, xRET). This keeps a line cached under one mode from hitting under
another. ``cache_flush`` is allowed on either kind of redirect.

``cache_flush`` empties the micro-op cache in the cycle of the redirect, so every uop delivered
after the redirect is decoded from bytes that the L1I returned after it.

When ``target_fault`` is not ``TARGET_FAULT_NONE``, the block makes no iTLB or L1I request for the
target and delivers one trap uop at the target (cause 1 or 12, tval equal to the target PC). It
also stops predicting and fetching beyond the target until the next redirect, so no request is made
for the addresses after it.

A redirect takes effect at the end of its cycle. A group of uops that rename takes in the same cycle
as a redirect (``rename_ifu_ready`` and ``be_ifu_redirect_valid`` both high) is transferred and
belongs to the old path, so the back end must drop it. From the next cycle on, no uop of the old
path is presented. After a redirect the first uop delivered is the one at ``target``, or the trap
uop of a target fault.

Inside the block, the branch and continuity check compares every uop with the PC that the previous
uop leads to. A uop that does not match is not delivered, and the block refetches from the expected
PC. This decoder redirect is seen at the ports only as a delay. It never drops a uop that would have
been correct and never delivers one that was not on the followed path.

Back-end expectations
---------------------

The back end sees each correct-path instruction as exactly one uop, in program order, with none lost
or duplicated. A uop that is not a control transfer is followed by the uop of the next sequential
instruction. A control transfer is followed by the uop at ``pred_target`` when ``pred_taken`` is set,
and by the uop at its fall-through otherwise. When that successor is wrong, the back end redirects
with a mispredict naming the transfer. A trap uop is followed by nothing until the back end
redirects.

Errors in the predictor arrays and the micro-op cache never change the uop stream, only its timing.
For the first 1,024 cycles after reset the block clears its predictor arrays and fetches without
prediction (``STATUS.INIT_DONE`` is low). You can write ``CONTROL.PREDICT_ENABLE`` and
``CONTROL.UCACHE_ENABLE`` at any time. They change the timing and the ``pred_taken`` and
``pred_target`` fields, never the instruction stream.

Safety manager and safe state
-----------------------------

The block scrubs its arrays, counts their errors, retires worn BTB ways and tests every array with
BIST as ``doc/units/safety.rst`` describes. Software sees the counts, the retired ways and the BIST
results in the registers, and the safety manager sees fault events and two levels.

Fault events
~~~~~~~~~~~~

Every fault has a source (``fault_source_e``) and a severity (``fault_severity_e``). Sources 0 to 10
are the arrays in the order of ``array_id_e``: uBTB, BTB, bimodal table, tagged tables 1 to 4,
indirect target cache, return stack, micro-op cache tags and lines. Source 11 is an error-count
limit, 12 the retirement limit, 13 the register request, 14 the pin and 15 a late BIST run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Severity
     - Recorded for
   * - Corrected (0)
     - A BTB way with one flipped bit, corrected in place
   * - Detected (1)
     - A unit discarded after a parity, detection-code or double-bit error, a transient BIST
       miscompare, or a late BIST run
   * - Retired (2)
     - A BTB way retired by hardware
   * - Fatal (3)
     - A safe-state cause, with its source

Each pair of source and severity has a sticky bit in ``ERROR_STATUS_0`` and ``ERROR_STATUS_1``.
Setting a bit that was clear queues one event for that pair when the severity is enabled in
``CONTROL.EVENT_ENABLE``. A pair already queued is not queued again, and an unsent event whose bit
software clears is dropped. The block presents the queued event of highest severity, and among
those the lowest source, on ``ifu_sm_fault`` with ``ifu_sm_fault_valid``, and holds it unchanged
until ``sm_ifu_fault_ready`` is high. An event is presented at the earliest in the cycle in which
``ifu_sm_fault_pending`` can first show its bit (for a ``SAFE_CONTROL.REQUEST``, the second cycle
after its access phase). A presented event stays until it is taken, even when software clears its
bit.

``ifu_sm_fault_pending`` is high while any sticky bit of a severity enabled in
``CONTROL.PENDING_ENABLE`` is set. It follows the sticky bits one cycle later. ``ifu_sm_safe_state``
is high in safe state.

Entry
~~~~~

The block enters safe state for any of the causes below. When several come in one cycle, the block
enters once, every cause present sets its own sticky bit with severity fatal, and
``SAFE_STATUS.SOURCE`` records the first in this list:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Cause
     - Source recorded
   * - BIST hard fault other than one confined to a single active BTB way
     - The array
   * - A hardware retirement beyond ``RETIRE_LIMIT``
     - Retirement limit (12)
   * - A counted error that brings ``ERROR_COUNT.CORRECTED`` or ``DETECTED`` to its nonzero limit
       or above
     - Error limit (11)
   * - Rising edge of ``sm_ifu_safe_request_async`` after the synchronizer
     - Pin (14)
   * - ``SAFE_CONTROL.REQUEST`` written with 1
     - Register request (13)

The error limit is checked against the count held before the cycle plus that cycle's increment, in
every cycle that counts an error, so every further counted error at or above the limit is a cause
again. A limit written below the count held causes nothing until the next counted error.

At entry the block keeps the uops already in its delivery queue, discards everything behind it and
restarts fetch at the PC that follows the last uop that entered the delivery queue, or at the last
redirect's target when no uop has entered since. A restart at a target that carried a target fault
delivers that target's trap uop and fetches nothing there. The back end therefore sees the same
instruction stream, with no uop lost or duplicated.

In safe state no predictor and no micro-op cache line is used, fetch runs on one window at a time,
and at most one window of the current path is requested from the iTLB and the L1I at a time. The
first iTLB request of safe-state fetch is made at most 64 cycles after the request (the end of the
register write's access phase, or the pin's rising edge), whatever the FTQ and the fetch buffer
hold. While delivery is halted behind a trap uop, the mode changes without a restart, because the
back end's redirect after the trap restarts fetch, and that wait is not part of the 64 cycles.

A cause that comes in safe state sets its sticky bit, with an event as for any fault, clears the exit
permission (``SAFE_STATUS.REENABLE``) and is not a new entry, so ``SAFE_STATUS.SOURCE`` and
``ENTRIES`` keep their values. A BIST hard fault in safe state also voids the clean pass.

Exit
~~~~

The block leaves safe state in the cycle after all of these hold:

- a full BIST pass that started after the entry has ended with no hard fault that would enter safe
  state (``SAFE_STATUS.CLEAN_PASS``),
- software has written ``SAFE_CONTROL.REENABLE`` with 1 in safe state since the entry and since the
  last cause,
- the synchronized pin is low,
- no cause comes in that cycle.

A write of ``REENABLE`` outside safe state is ignored. Because every counted error at or above an
error limit is a cause, you must lower ``ERROR_COUNT`` or raise ``ERROR_LIMIT`` before you write
``REENABLE`` after an entry by the error limit. The exit restarts fetch at the resume PC in the
same way as the entry and empties the micro-op cache. Prediction and the micro-op cache then follow
``CONTROL``.

Registers
---------

The APB port reaches the register block. Its access timing, its error responses, the register map
and the outcome of a software write that meets a hardware update of the same register in one cycle
are given in ``doc/registers.rst``, which is part of this specification. The C header
``include/kh_ifu_regs.h`` gives every field's offset, mask, shift and reset value for software.

Performance counters
~~~~~~~~~~~~~~~~~~~~

Two 32-bit counters, reset to zero and wrapping, count the uops that enter the delivery queue from
each path: the top-level nets ``deliver_regs_decode_count`` (decode path) and
``deliver_regs_cache_count`` (micro-op cache). Software reads them as ``DECODE_UOPS`` and
``CACHE_UOPS``. A uop counted there is delivered unless a back-end redirect discards it from the
delivery queue. The share of uops from the micro-op cache is ``deliver_regs_cache_count`` over the
sum of both. The micro-op cache's count of detected errors is the net
``u_uop_cache.detected_error_count``.

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one address or resource in one
cycle, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - Reset and any transfer
     - Reset wins, and every transfer in flight is discarded on both sides
   * - A request on any port in the first cycle after reset
     - Taken as described under Clock, reset and addresses
   * - Back-end redirect and a decoder redirect
     - The back-end redirect wins and the decoder redirect is dropped, because the back end names
       an older instruction
   * - Two back-end redirects in consecutive cycles
     - Each takes effect, and the second decides the restart PC
   * - Back-end redirect and an iTLB or L1I response
     - The response belongs to the old path and is dropped. Requests outstanding at a redirect are
       answered as usual and their responses dropped
   * - Back-end redirect and an iTLB or L1I request not yet taken
     - The request stays valid and unchanged until it is taken, and its response is dropped
   * - Back-end redirect and ``rename_ifu_ready`` with valid lanes
     - The lanes transfer and belong to the old path, and the back end drops them
   * - Mispredict and a commit update
     - Both take effect. A commit update that names an entry younger than X's is ignored
   * - Flush and a commit update
     - The flush frees every entry, so the order is free
   * - Redirect with ``cache_flush`` and a micro-op cache fill
     - The flush wins. No line is written in that cycle, and lines built from uops of before the
       flush are dropped
   * - Eviction notice and a lookup of that line in the micro-op cache
     - A lookup checked in the notice cycle or earlier keeps its hit and its uops are delivered. A
       lookup checked later misses
   * - Eviction notice and a fill of a line decoded from that line
     - The notice wins. A fill written in the notice cycle is cleared with the other lines, and
       fills into the line's sets are dropped until the next back-end or decoder redirect
   * - Eviction notice and a back-end redirect, with or without ``cache_flush``
     - Both take effect, and the order is free
   * - Back-end redirect and a safe-state entry or exit
     - The back-end redirect wins, and fetch restarts at its target in the new mode
   * - Safe-state entry or exit and a decoder redirect
     - The safe-state restart wins. The decoder redirect would have restarted at the same PC
   * - Safe-state entry while delivery is halted behind a trap uop
     - The mode changes at once, and the back end's redirect after the trap restarts fetch
   * - Two or more safe-state causes
     - One entry, every cause's sticky bit set, and the source recorded by the order of the Entry
       table
   * - A safe-state cause and the exit conditions
     - The cause wins. The block stays in safe state and the permission is cleared
   * - ``SAFE_CONTROL`` written with ``REQUEST`` and ``REENABLE`` both 1
     - The request is a cause, so no permission remains, in safe state or out of it
   * - A BIST slice and a scrub of one of its rows
     - A slice starts only when no scrub of its rows is queued or in progress. An error reported in
       a row that is offline is counted and not scrubbed, because the slice rewrites the row
   * - A BIST slice and a lookup or training of one of its rows
     - The lookup reads a miss and reports no error, and the training write is dropped. Only timing
       changes
   * - An array upset in a row under test
     - The slice is rerun, and only a repeat at the same row and bit is a hard fault. Otherwise
       ``BIST_STATUS.TRANSIENTS`` grows and the array's detected bit is set
   * - Back-end redirect and the start or a forced operation of a BIST slice
     - Both proceed. A forced operation holds prediction for its cycle, so only timing changes
   * - A software write and a hardware update of one register field
     - As ``doc/registers.rst`` states for that register
   * - A W1C of a sticky bit and hardware setting that bit
     - The bit stays set and its event is queued again
   * - A W1C of a sticky bit in the cycle its event is chosen
     - The event is still presented
   * - ``sm_ifu_fault_ready`` and a new fault
     - The presented event is taken, and the new one is queued and presented at the earliest in the
       cycle in which ``ifu_sm_fault_pending`` can first show its bit
