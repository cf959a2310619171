// Khulna-IFU shared types

package kh_pkg;

  // Addresses
  localparam int unsigned PA_WIDTH = 40;
  // A PC holds either an Sv39 address (bit 39 repeats bit 38) or a bare physical address.
  localparam int unsigned PC_WIDTH = 40;
  localparam int unsigned PAGE_OFFSET_WIDTH = 12;
  localparam int unsigned VPN_WIDTH = PC_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int unsigned PPN_WIDTH = PA_WIDTH - PAGE_OFFSET_WIDTH;

  // Fetch windows
  localparam int unsigned WINDOW_BYTES = 32;
  localparam int unsigned WINDOW_OFFSET_WIDTH = 5;
  localparam int unsigned WINDOW_BITS = 256;
  localparam int unsigned WINDOW_HALFWORDS = 16;
  localparam int unsigned HALFWORD_INDEX_WIDTH = 4;
  localparam int unsigned HALFWORD_COUNT_WIDTH = 5;
  localparam int unsigned CHUNK_COUNT = 4;
  localparam int unsigned BLOCK_HALFWORD_WIDTH = 5;
  localparam int unsigned INST_WIDTH = 32;

  // Queues and widths
  localparam int unsigned FTQ_DEPTH = 16;
  localparam int unsigned FTQ_INDEX_WIDTH = 4;
  localparam int unsigned FETCH_SLOTS = 8;
  localparam int unsigned FETCH_SLOT_WIDTH = 3;
  localparam int unsigned FETCH_EPOCH_WIDTH = 3;
  localparam int unsigned FETCH_ID_WIDTH = FETCH_EPOCH_WIDTH + FETCH_SLOT_WIDTH;
  localparam int unsigned DECODE_WIDTH = 4;
  localparam int unsigned RENAME_WIDTH = 6;
  localparam int unsigned REG_INDEX_WIDTH = 5;
  localparam int unsigned IMM_WIDTH = 32;

  // APB
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  // Safety manager events
  localparam int unsigned FAULT_SOURCE_WIDTH = 4;

  // L1I chunk status, one per 8-byte chunk
  typedef enum logic [1:0] {
    L1I_OK            = 2'd0,
    L1I_CORRECTED     = 2'd1,
    L1I_UNCORRECTABLE = 2'd2,
    L1I_POISON        = 2'd3
  } l1i_status_e;

  // Fetch fault of one instruction, after merging chunk and translation status
  typedef enum logic [2:0] {
    FETCH_FAULT_NONE          = 3'd0,
    FETCH_FAULT_UNCORRECTABLE = 3'd1,
    FETCH_FAULT_POISON        = 3'd2,
    FETCH_FAULT_ACCESS        = 3'd3,
    FETCH_FAULT_PAGE          = 3'd4
  } fetch_fault_e;

  // Fault on a redirect target, raised by the back end
  typedef enum logic [1:0] {
    TARGET_FAULT_NONE   = 2'd0,
    TARGET_FAULT_ACCESS = 2'd1,
    TARGET_FAULT_PAGE   = 2'd2
  } target_fault_e;

  // Trap causes
  typedef enum logic [4:0] {
    CAUSE_NONE           = 5'd0,
    CAUSE_FETCH_ACCESS   = 5'd1,
    CAUSE_ILLEGAL        = 5'd2,
    CAUSE_FETCH_PAGE     = 5'd12,
    CAUSE_HARDWARE_ERROR = 5'd19
  } trap_cause_e;

  // Back-end redirect kinds
  typedef enum logic {
    REDIRECT_MISPREDICT = 1'b0,
    REDIRECT_FLUSH      = 1'b1
  } redirect_kind_e;

  // Control-transfer kinds
  typedef enum logic [2:0] {
    CFI_NONE          = 3'd0,
    CFI_BRANCH        = 3'd1,
    CFI_JUMP          = 3'd2,
    CFI_CALL          = 3'd3,
    CFI_INDIRECT      = 3'd4,
    CFI_CALL_INDIRECT = 3'd5,
    CFI_RETURN        = 3'd6
  } cfi_kind_e;

  // Micro-op classes
  typedef enum logic [4:0] {
    OP_ALU      = 5'd0,
    OP_LUI      = 5'd1,
    OP_AUIPC    = 5'd2,
    OP_BRANCH   = 5'd3,
    OP_JAL      = 5'd4,
    OP_JALR     = 5'd5,
    OP_LOAD     = 5'd6,
    OP_STORE    = 5'd7,
    OP_MULDIV   = 5'd8,
    OP_AMO      = 5'd9,
    OP_FENCE    = 5'd10,
    OP_FENCE_I  = 5'd11,
    OP_CSR      = 5'd12,
    OP_SYSTEM   = 5'd13,
    OP_FP_LOAD  = 5'd14,
    OP_FP_STORE = 5'd15,
    OP_FP_FMA   = 5'd16,
    OP_FP_OP    = 5'd17,
    OP_TRAP     = 5'd31
  } uop_op_e;

  // Function codes of OP_ALU, {funct7[5], funct3}
  localparam logic [4:0] FN_ADD = 5'd0;
  localparam logic [4:0] FN_SLL = 5'd1;
  localparam logic [4:0] FN_SLT = 5'd2;
  localparam logic [4:0] FN_SLTU = 5'd3;
  localparam logic [4:0] FN_XOR = 5'd4;
  localparam logic [4:0] FN_SRL = 5'd5;
  localparam logic [4:0] FN_OR = 5'd6;
  localparam logic [4:0] FN_AND = 5'd7;
  localparam logic [4:0] FN_SUB = 5'd8;
  localparam logic [4:0] FN_SRA = 5'd13;

  // Function codes of OP_SYSTEM
  localparam logic [4:0] FN_ECALL = 5'd0;
  localparam logic [4:0] FN_EBREAK = 5'd1;
  localparam logic [4:0] FN_MRET = 5'd2;
  localparam logic [4:0] FN_SRET = 5'd3;
  localparam logic [4:0] FN_WFI = 5'd4;
  localparam logic [4:0] FN_SFENCE_VMA = 5'd5;

  // Function codes of OP_FP_FMA
  localparam logic [4:0] FN_FMADD = 5'd0;
  localparam logic [4:0] FN_FMSUB = 5'd1;
  localparam logic [4:0] FN_FNMSUB = 5'd2;
  localparam logic [4:0] FN_FNMADD = 5'd3;

  // Register operand
  typedef struct packed {
    logic                       valid;
    logic                       fp;
    logic [REG_INDEX_WIDTH-1:0] index;
  } uop_reg_t;

  // Micro-op as seen by rename
  typedef struct packed {
    logic [PC_WIDTH-1:0]        pc;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic                       last_in_block;
    logic                       compressed;
    logic [INST_WIDTH-1:0]      inst;
    uop_op_e                    op;
    logic [4:0]                 fn;
    logic                       word;
    logic                       use_imm;
    uop_reg_t                   rd;
    uop_reg_t                   rs1;
    uop_reg_t                   rs2;
    uop_reg_t                   rs3;
    logic [IMM_WIDTH-1:0]       imm;
    cfi_kind_e                  cfi;
    logic                       pred_taken;
    logic [PC_WIDTH-1:0]        pred_target;
    logic                       trap;
    trap_cause_e                trap_cause;
    logic [PC_WIDTH-1:0]        tval;
  } uop_t;

  // Back-end redirect port
  typedef struct packed {
    redirect_kind_e             kind;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic [PC_WIDTH-1:0]        pc;
    logic                       compressed;
    cfi_kind_e                  cfi;
    logic                       taken;
    logic [PC_WIDTH-1:0]        target;
    target_fault_e              target_fault;
    logic                       cache_flush;
  } backend_redirect_t;

  // Block end kinds
  typedef enum logic [1:0] {
    END_WINDOW        = 2'd0,
    END_TAKEN         = 2'd1,
    END_SECOND_BRANCH = 2'd2
  } block_end_e;

  // Fetch block written by P3 and read by the router
  typedef struct packed {
    logic [PC_WIDTH-1:0]                  start_pc;
    logic [PC_WIDTH-1:0]                  end_pc;
    block_end_e                           end_kind;
    cfi_kind_e                            end_cfi;
    logic [PC_WIDTH-1:0]                  next_pc;
    logic [1:0]                           branch_valid;
    logic [1:0][BLOCK_HALFWORD_WIDTH-1:0] branch_offset;
    logic [1:0]                           branch_taken;
    logic                                 retry;
    target_fault_e                        target_fault;
  } ftq_block_t;

  // Restart of the prediction pipeline
  typedef struct packed {
    logic [PC_WIDTH-1:0] pc;
    logic                retry;
    logic                sequential;
    target_fault_e       target_fault;
  } bpu_restart_t;

  // Redirect seen by every unit behind the FTQ
  typedef struct packed {
    logic                valid;
    logic                from_backend;
    logic [PC_WIDTH-1:0] target;
  } squash_t;

  // Join the back end's redirect with the FTQ's own squash, back end first. The FTQ's squash never
  // comes from the back end, so its from_backend bit is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic squash_t squash_join(input logic backend_valid,
                                          input logic [PC_WIDTH-1:0] backend_target,
                                          input squash_t own);
  /* verilator lint_on UNUSEDSIGNAL */
    squash_t joined;
    joined.valid = backend_valid || own.valid;
    joined.from_backend = backend_valid;
    joined.target = backend_valid ? backend_target : own.target;
    return joined;
  endfunction

  // Decoder redirect raised by the branch and continuity check
  typedef struct packed {
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic [PC_WIDTH-1:0]        pc;
    logic [PC_WIDTH-1:0]        target;
    logic                       retry;
  } decoder_redirect_t;

  // Segment paths
  typedef enum logic {
    PATH_DECODE    = 1'b0,
    PATH_UOP_CACHE = 1'b1
  } segment_path_e;

  // Segment order token
  typedef struct packed {
    segment_path_e              path;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
  } segment_token_t;

  // Window handed from the fetch buffer to the aligner
  typedef struct packed {
    logic [PC_WIDTH-1:0]                  base_pc;
    logic [WINDOW_BITS-1:0]               data;
    l1i_status_e [CHUNK_COUNT-1:0]        chunk_status;
    logic                                 page_fault;
    logic                                 access_fault;
    logic [FTQ_INDEX_WIDTH-1:0]           ftq_index;
    logic [HALFWORD_INDEX_WIDTH-1:0]      start_halfword;
    logic [HALFWORD_COUNT_WIDTH-1:0]      end_halfword;
    logic                                 block_last;
    logic                                 continues;
    logic                                 cache_follows;
    logic                                 retry;
    block_end_e                           end_kind;
    cfi_kind_e                            end_cfi;
    logic [PC_WIDTH-1:0]                  next_pc;
    logic [1:0]                           branch_valid;
    logic [1:0][HALFWORD_INDEX_WIDTH-1:0] branch_halfword;
    logic [1:0]                           branch_taken;
  } fetch_window_t;

  // Instruction handed from the aligner to a decoder lane
  typedef struct packed {
    logic                       incomplete;
    logic                       segment_end_only;
    logic                       segment_last;
    logic [PC_WIDTH-1:0]        pc;
    logic [INST_WIDTH-1:0]      bits;
    logic                       compressed;
    fetch_fault_e               fault;
    logic [PC_WIDTH-1:0]        fault_pc;
    logic                       retried;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic                       last_in_block;
    logic                       pred_taken;
    cfi_kind_e                  pred_cfi;
    logic [PC_WIDTH-1:0]        pred_target;
  } align_inst_t;

  // Decoded micro-op on its way to delivery
  typedef struct packed {
    logic                segment_end_only;
    logic                segment_last;
    logic                refetch;
    logic                incomplete;
    logic [PC_WIDTH-1:0] next_pc;
    uop_t                uop;
  } decode_uop_t;

  // Micro-op cache geometry
  localparam int unsigned UOP_CACHE_SETS = 32;
  localparam int unsigned UOP_CACHE_SET_WIDTH = 5;
  localparam int unsigned UOP_CACHE_WAYS = 8;
  localparam int unsigned UOP_CACHE_WAY_WIDTH = 3;
  localparam int unsigned UOP_CACHE_LINE_UOPS = 6;
  localparam int unsigned UOP_CACHE_PATH_WIDTH = 2 * UOP_CACHE_LINE_UOPS;
  localparam int unsigned PERF_COUNTER_WIDTH = 32;

  // Lookup handed from the router to the micro-op cache
  typedef struct packed {
    logic [PC_WIDTH-1:0]        pc;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    ftq_block_t                 block;
  } uop_cache_lookup_t;

  // Lookup outcome returned to the router
  typedef struct packed {
    logic                hit;
    logic [PC_WIDTH-1:0] lookup_pc;
    logic [PC_WIDTH-1:0] end_pc;
    logic                block_done;
    logic                next_base_line;
  } uop_cache_result_t;

  // Safety-manager fault event
  typedef struct packed {
    logic [FAULT_SOURCE_WIDTH-1:0] source;
    logic [1:0]                    severity;
  } fault_event_t;

  // Step a ring pointer whose depth need not be a power of two
  function automatic int unsigned ring_add(input int unsigned pointer, input int unsigned step,
                                           input int unsigned depth);
    int unsigned sum;
    sum = pointer + step;
    return (sum >= depth) ? sum - depth : sum;
  endfunction

  // Window base of an address
  function automatic logic [PC_WIDTH-1:0] window_base(input logic [PC_WIDTH-1:0] pc);
    return pc & ~PC_WIDTH'(WINDOW_BYTES - 1);
  endfunction

  // Next window after another, without an incrementer
  // A window plus one differs from the window in bit 0 and in every higher bit that the carry
  // reaches, so each bit is checked against its lower neighbour and the checks are ANDed. A plain +1
  // compare became a 35-stage carry chain behind the fetch buffer read.
  function automatic logic window_follows(input logic [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0] current,
                                          input logic [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0] next);
    logic [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0] flips;
    logic [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0] bit_ok;

    flips = current ^ next;
    bit_ok[0] = flips[0];
    for (int unsigned i = 1; i < PC_WIDTH - WINDOW_OFFSET_WIDTH; i++) begin
      bit_ok[i] = flips[i] == (current[i-1] & flips[i-1]);
    end
    return &bit_ok;
  endfunction

endpackage
