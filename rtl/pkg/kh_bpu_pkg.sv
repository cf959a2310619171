// Prediction types

package kh_bpu_pkg;
  import kh_pkg::*;

  // Blocks and targets
  localparam int unsigned BRANCH_SLOTS = 2;
  localparam int unsigned TARGET_WIDTH = PC_WIDTH - 1;

  // Global history, newest bit at position 0
  localparam int unsigned GHIST_LENGTH = 130;

  typedef logic [GHIST_LENGTH-1:0] ghist_t;

  // Bits a block shifts into the history, oldest slot first
  typedef enum logic [2:0] {
    HISTORY_NONE      = 3'd0,
    HISTORY_ZERO      = 3'd1,
    HISTORY_ONE       = 3'd2,
    HISTORY_ZERO_ZERO = 3'd3,
    HISTORY_ZERO_ONE  = 3'd4
  } history_shift_e;

  // Micro BTB
  localparam int unsigned UBTB_ENTRIES = 32;
  localparam int unsigned UBTB_INDEX_WIDTH = 5;
  // The tag stops at start_pc[19:1], so the entry with tagged_direction stays 69 bits. An odd
  // width keeps an all-ones entry at odd parity, so a background of ones never reads as a clean
  // valid entry.
  localparam int unsigned UBTB_TAG_WIDTH = 19;

  // A set tagged_direction bit marks a block whose ending direction came from a tagged table
  // against the bimodal counter, so P1 leaves that direction to P2
  typedef struct packed {
    logic                            tagged_direction;
    logic                            valid;
    logic [UBTB_TAG_WIDTH-1:0]       tag;
    logic [BLOCK_HALFWORD_WIDTH-1:0] end_halfword;
    history_shift_e                  history;
    logic [TARGET_WIDTH-1:0]         next_pc;
  } ubtb_data_t;

  typedef struct packed {
    logic       parity;
    ubtb_data_t data;
  } ubtb_entry_t;

  // Guess made in P0, compared in P1
  typedef struct packed {
    logic                            hit;
    logic [UBTB_INDEX_WIDTH-1:0]     index;
    logic                            tagged_direction;
    logic [BLOCK_HALFWORD_WIDTH-1:0] end_halfword;
    history_shift_e                  history;
    logic [PC_WIDTH-1:0]             next_pc;
  } ubtb_guess_t;

  // Write from P3
  typedef struct packed {
    logic                            hit;
    logic [UBTB_INDEX_WIDTH-1:0]     index;
    logic                            invalidate;
    logic [PC_WIDTH-1:0]             start_pc;
    logic                            tagged_direction;
    logic [BLOCK_HALFWORD_WIDTH-1:0] end_halfword;
    history_shift_e                  history;
    logic [PC_WIDTH-1:0]             next_pc;
  } ubtb_write_t;

  // Main BTB
  localparam int unsigned BTB_SETS = 1024;
  localparam int unsigned BTB_SET_WIDTH = 10;
  localparam int unsigned BTB_WAYS = 4;
  localparam int unsigned BTB_WAY_WIDTH = 2;
  localparam int unsigned BTB_BANKS = 4;
  localparam int unsigned BTB_BANK_WIDTH = 2;
  localparam int unsigned BTB_BANK_ROWS = BTB_SETS / BTB_BANKS;
  localparam int unsigned BTB_BANK_ROW_WIDTH = BTB_SET_WIDTH - BTB_BANK_WIDTH;
  localparam int unsigned BTB_READ_SETS = 2;
  localparam int unsigned BTB_READ_WAYS = BTB_READ_SETS * BTB_WAYS;
  localparam int unsigned BTB_TAG_WIDTH = 12;
  localparam int unsigned BTB_TARGET_WIDTH = 36;
  localparam int unsigned BTB_CODE_WIDTH = 64;
  localparam int unsigned BTB_ROW_WIDTH = BTB_WAYS * BTB_CODE_WIDTH;

  typedef struct packed {
    logic [BTB_TARGET_WIDTH-1:0]     target;
    logic [BTB_TAG_WIDTH-1:0]        tag;
    logic                            compressed;
    cfi_kind_e                       cfi;
    logic [HALFWORD_INDEX_WIDTH-1:0] offset;
    logic                            valid;
  } btb_entry_t;

  // One way as P1 sees it
  typedef struct packed {
    logic       hit;
    logic       error;
    btb_entry_t entry;
  } btb_way_t;

  typedef struct packed {
    logic                      force_write;
    logic [BTB_SET_WIDTH-1:0]  set;
    btb_entry_t [BTB_WAYS-1:0] ways;
  } btb_update_t;

  // Bimodal table
  localparam int unsigned BIMODAL_ROWS = 2048;
  localparam int unsigned BIMODAL_ROW_WIDTH = 11;
  localparam int unsigned BIMODAL_BANK_ROWS = BIMODAL_ROWS / 2;
  localparam int unsigned BIMODAL_COUNTER_WIDTH = 2;

  typedef logic [BIMODAL_COUNTER_WIDTH-1:0] bimodal_counter_t;

  typedef struct packed {
    logic             parity;
    bimodal_counter_t counter;
  } bimodal_slot_t;

  typedef struct packed {
    logic             taken;
    logic             error;
    bimodal_counter_t counter;
  } bimodal_result_t;

  typedef struct packed {
    logic [BIMODAL_ROW_WIDTH-1:0]        row;
    bimodal_counter_t [BRANCH_SLOTS-1:0] counters;
  } bimodal_update_t;

  // Tagged tables
  localparam int unsigned TAGE_TABLES = 4;
  localparam int unsigned TAGE_PROVIDER_WIDTH = 3;
  localparam int unsigned TAGE_ROWS = 512;
  localparam int unsigned TAGE_INDEX_WIDTH = 9;
  localparam int unsigned TAGE_BANK_ROWS = TAGE_ROWS / 2;
  localparam int unsigned TAGE_TAG_WIDTH = 10;
  localparam int unsigned TAGE_COUNTER_WIDTH = 3;

  function automatic int unsigned tage_history_length(int unsigned table_number);
    case (table_number)
      0: return 5;
      1: return 15;
      2: return 44;
      default: return 130;
    endcase
  endfunction

  typedef struct packed {
    logic                          valid;
    logic [TAGE_TAG_WIDTH-1:0]     tag;
    logic [TAGE_COUNTER_WIDTH-1:0] counter;
    logic                          useful;
  } tage_slot_data_t;

  typedef struct packed {
    logic            parity;
    tage_slot_data_t data;
  } tage_slot_t;

  // Provider 0 is the bimodal table, 1 to 4 the tagged tables
  typedef struct packed {
    logic                           taken;
    logic [TAGE_PROVIDER_WIDTH-1:0] provider;
    logic [TAGE_PROVIDER_WIDTH-1:0] alternate;
    logic                           alternate_used;
  } tage_direction_t;

  typedef struct packed {
    logic [TAGE_INDEX_WIDTH-1:0]        index;
    tage_slot_data_t [BRANCH_SLOTS-1:0] slots;
  } tage_update_t;

  // Indirect target cache
  localparam int unsigned ITC_ENTRIES = 256;
  localparam int unsigned ITC_INDEX_WIDTH = 8;
  localparam int unsigned ITC_BANK_ROWS = ITC_ENTRIES / 2;
  localparam int unsigned ITC_TAG_WIDTH = 8;
  localparam int unsigned ITC_HISTORY_LENGTH = 15;

  typedef struct packed {
    logic                     valid;
    logic [ITC_TAG_WIDTH-1:0] tag;
    logic [TARGET_WIDTH-1:0]  target;
  } itc_data_t;

  typedef struct packed {
    logic      parity;
    itc_data_t data;
  } itc_entry_t;

  typedef struct packed {
    logic                hit;
    logic [PC_WIDTH-1:0] target;
  } itc_result_t;

  typedef struct packed {
    logic [ITC_INDEX_WIDTH-1:0] index;
    itc_data_t                  data;
  } itc_update_t;

  // Return stack
  localparam int unsigned RAS_ENTRIES = 32;
  localparam int unsigned RAS_POINTER_WIDTH = 5;

  typedef struct packed {
    logic                    valid;
    logic [TARGET_WIDTH-1:0] address;
  } ras_data_t;

  typedef struct packed {
    logic      parity;
    ras_data_t data;
  } ras_entry_t;

  typedef struct packed {
    logic [RAS_POINTER_WIDTH-1:0] pointer;
    ras_data_t                    top;
  } ras_checkpoint_t;

  typedef struct packed {
    ras_checkpoint_t     checkpoint;
    logic                push;
    logic                pop;
    logic [PC_WIDTH-1:0] push_address;
  } ras_repair_t;

  // Checkpoint restore sent with every restart
  typedef struct packed {
    logic        restore;
    ghist_t      ghist;
    ras_repair_t ras;
  } bpu_repair_t;

  // Training record stored in the FTQ entry at P3
  typedef struct packed {
    ghist_t                                              ghist;
    ras_checkpoint_t                                     ras;
    logic [BTB_READ_WAYS-1:0]                            btb_hit;
    btb_entry_t [BTB_READ_WAYS-1:0]                      btb_ways;
    // Sets that training may merge into: read from the bank or the reuse buffer, or offline, which
    // BIST leaves at zero. The ways of a set that was not read are zero.
    logic [BTB_READ_SETS-1:0]                            btb_known;
    bimodal_counter_t [BRANCH_SLOTS-1:0]                 bimodal_counters;
    tage_slot_data_t [TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] tage_slots;
    tage_direction_t [BRANCH_SLOTS-1:0]                  tage_directions;
    itc_result_t                                         itc;
  } bpu_meta_t;

  // Source of a decoder redirect: the uop whose successor failed the check
  typedef struct packed {
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic [PC_WIDTH-1:0]        pc;
    logic                       compressed;
    cfi_kind_e                  cfi;
  } decoder_redirect_source_t;

  // History shift of a block
  function automatic ghist_t ghist_shift(ghist_t ghist, history_shift_e shift);
    case (shift)
      HISTORY_ZERO:      return {ghist[GHIST_LENGTH-2:0], 1'b0};
      HISTORY_ONE:       return {ghist[GHIST_LENGTH-2:0], 1'b1};
      HISTORY_ZERO_ZERO: return {ghist[GHIST_LENGTH-3:0], 2'b00};
      HISTORY_ZERO_ONE:  return {ghist[GHIST_LENGTH-3:0], 2'b01};
      default:           return ghist;
    endcase
  endfunction

  // Fold the newest length bits of the history into width bits
  function automatic logic [15:0] ghist_fold(ghist_t ghist, int unsigned length,
                                             int unsigned width);
    logic [15:0] folded;
    folded = '0;
    for (int unsigned position = 0; position < GHIST_LENGTH; position++) begin
      if (position < length) folded[position%width] ^= ghist[position];
    end
    return folded;
  endfunction

  // Block positions count halfwords from the start window's base
  localparam logic [BLOCK_HALFWORD_WIDTH-1:0] BLOCK_WINDOW_END =
      BLOCK_HALFWORD_WIDTH'(WINDOW_HALFWORDS);

  // Block end candidate found in P1
  typedef struct packed {
    logic                            valid;
    logic [BLOCK_HALFWORD_WIDTH-1:0] position;
    logic [BLOCK_HALFWORD_WIDTH-1:0] end_halfword;
    logic                            fits;
    cfi_kind_e                       cfi;
    logic [PC_WIDTH-1:0]             target;
  } bpu_candidate_t;

  // Block with its end position and history shift
  typedef struct packed {
    ftq_block_t                      block;
    logic [BLOCK_HALFWORD_WIDTH-1:0] end_halfword;
    history_shift_e                  history;
  } bpu_formed_t;

  // Address of a position in the block
  // The position picks the start window or the next one, so a late position needs no adder
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PC_WIDTH-1:0] block_position_pc(
      logic [PC_WIDTH-1:0] start_pc, logic [PC_WIDTH-1:0] window_end_pc,
      logic [BLOCK_HALFWORD_WIDTH-1:0] position);
    return {
      position[BLOCK_HALFWORD_WIDTH-1] ? window_end_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] :
                                         start_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH],
      position[BLOCK_HALFWORD_WIDTH-2:0],
      1'b0
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Form a block from the candidates and the directions of its two branches
  function automatic bpu_formed_t form_block(
      logic [PC_WIDTH-1:0] start_pc, logic [PC_WIDTH-1:0] window_end_pc,
      bpu_candidate_t first_branch, bpu_candidate_t second_branch, bpu_candidate_t transfer,
      logic first_taken, logic second_taken);
    bpu_formed_t                            formed;
    logic                                   cut;
    logic        [BLOCK_HALFWORD_WIDTH-1:0] cut_position;

    formed                = '0;
    formed.block.start_pc = start_pc;
    formed.block.end_kind = END_WINDOW;
    formed.block.end_cfi  = CFI_NONE;
    formed.end_halfword   = BLOCK_WINDOW_END;
    formed.history        = HISTORY_NONE;
    cut                   = 1'b0;
    cut_position          = BLOCK_WINDOW_END;

    if (first_branch.valid && first_taken) begin
      if (first_branch.fits) begin
        formed.block.end_kind         = END_TAKEN;
        formed.block.end_cfi          = first_branch.cfi;
        formed.block.next_pc          = first_branch.target;
        formed.block.branch_valid[0]  = 1'b1;
        formed.block.branch_offset[0] = first_branch.position;
        formed.block.branch_taken[0]  = 1'b1;
        formed.end_halfword           = first_branch.end_halfword;
        formed.history                = HISTORY_ONE;
      end else begin
        cut          = 1'b1;
        cut_position = first_branch.position;
      end
    end else if (second_branch.valid) begin
      formed.block.branch_valid[0]  = 1'b1;
      formed.block.branch_offset[0] = first_branch.position;
      if (second_branch.fits) begin
        formed.block.branch_valid[1]  = 1'b1;
        formed.block.branch_offset[1] = second_branch.position;
        formed.block.branch_taken[1]  = second_taken;
        formed.block.end_kind         = second_taken ? END_TAKEN : END_SECOND_BRANCH;
        formed.block.end_cfi          = second_branch.cfi;
        formed.block.next_pc          = second_branch.target;
        formed.end_halfword           = second_branch.end_halfword;
        formed.history                = second_taken ? HISTORY_ZERO_ONE : HISTORY_ZERO_ZERO;
      end else begin
        cut            = 1'b1;
        cut_position   = second_branch.position;
        formed.history = HISTORY_ZERO;
      end
    end else if (transfer.valid) begin
      if (first_branch.valid) begin
        formed.block.branch_valid[0]  = 1'b1;
        formed.block.branch_offset[0] = first_branch.position;
        formed.history                = HISTORY_ZERO;
      end
      if (transfer.fits) begin
        formed.block.end_kind = END_TAKEN;
        formed.block.end_cfi  = transfer.cfi;
        formed.block.next_pc  = transfer.target;
        formed.end_halfword   = transfer.end_halfword;
      end else begin
        cut          = 1'b1;
        cut_position = transfer.position;
      end
    end else if (first_branch.valid && first_branch.position < BLOCK_WINDOW_END) begin
      formed.block.branch_valid[0]  = 1'b1;
      formed.block.branch_offset[0] = first_branch.position;
      formed.history                = HISTORY_ZERO;
    end

    // End just before a transfer that would reach past the 32 bytes
    if (cut) begin
      formed.end_halfword   = cut_position;
      formed.block.end_kind = (cut_position == BLOCK_WINDOW_END) ? END_WINDOW : END_SECOND_BRANCH;
      formed.block.end_cfi  = CFI_NONE;
    end

    formed.block.end_pc = block_position_pc(start_pc, window_end_pc, formed.end_halfword);
    if (formed.block.end_kind != END_TAKEN) formed.block.next_pc = formed.block.end_pc;
    return formed;
  endfunction

  // Each hash reads only some bits of the PC and the history it is given
  /* verilator lint_off UNUSEDSIGNAL */

  // BTB set of the window of pc, as the lookup of a block starting at start_pc reads it. pc must
  // lie in the block's start window or in the next one. In the start window the start half is
  // added to the top set bit, so blocks that start in different halves of one window use different
  // sets. The next window is read as a block starting at its base reads it, so a block learns a
  // transfer there from the block that follows it.
  localparam int unsigned BTB_START_WIDTH = 1;
  localparam int unsigned BTB_START_CLASSES = 1 << BTB_START_WIDTH;
  localparam int unsigned BTB_START_BYTES = WINDOW_BYTES / BTB_START_CLASSES;
  localparam int unsigned BTB_SET_LOW_WIDTH = BTB_SET_WIDTH - BTB_START_WIDTH;

  function automatic logic [BTB_SET_WIDTH-1:0] btb_set(logic [PC_WIDTH-1:0] start_pc,
                                                       logic [PC_WIDTH-1:0] pc);
    logic [BTB_SET_WIDTH-1:0] window;
    logic                     start_window;
    window = pc[WINDOW_OFFSET_WIDTH+:BTB_SET_WIDTH];
    start_window = pc[WINDOW_OFFSET_WIDTH] == start_pc[WINDOW_OFFSET_WIDTH];
    return {
      window[BTB_SET_WIDTH-1] ^ (start_pc[WINDOW_OFFSET_WIDTH-1] && start_window),
      window[BTB_SET_LOW_WIDTH-1:0]
    };
  endfunction

  // Set B of a lookup from its set A and the start half of its block
  function automatic logic [BTB_SET_WIDTH-1:0] btb_next_set(logic [BTB_SET_WIDTH-1:0] set_a,
                                                            logic start_half);
    return {set_a[BTB_SET_WIDTH-1] ^ start_half, set_a[BTB_SET_LOW_WIDTH-1:0]} + 1'b1;
  endfunction

  // The tag takes the window bit that the start half moves, in its top bit, so two windows that
  // meet in one set through different halves differ in tag
  function automatic logic [BTB_TAG_WIDTH-1:0] btb_tag(logic [PC_WIDTH-1:0] pc);
    return pc[26:15] ^ pc[38:27] ^
        {pc[WINDOW_OFFSET_WIDTH+BTB_SET_LOW_WIDTH], {(BTB_TAG_WIDTH - 1) {1'b0}}};
  endfunction

  // Bimodal row: bit 0 is the bank, so consecutive windows alternate banks
  function automatic logic [BIMODAL_ROW_WIDTH-1:0] bimodal_row(logic [PC_WIDTH-1:0] pc);
    return {pc[15:6] ^ {pc[4:1], pc[21:16]}, pc[5]};
  endfunction

  // Tagged-table row and tag: bit 0 of the row is the bank
  function automatic logic [TAGE_INDEX_WIDTH-1:0] tage_index(logic [PC_WIDTH-1:0] pc, ghist_t ghist,
                                                             int unsigned table_number);
    return pc[9:1] ^ pc[18:10] ^
        TAGE_INDEX_WIDTH'(ghist_fold(ghist, tage_history_length(table_number), TAGE_INDEX_WIDTH));
  endfunction

  function automatic logic [TAGE_TAG_WIDTH-1:0] tage_tag(logic [PC_WIDTH-1:0] pc, ghist_t ghist,
                                                         int unsigned table_number);
    logic [TAGE_TAG_WIDTH-1:0] wide;
    logic [TAGE_TAG_WIDTH-1:0] narrow;
    wide = TAGE_TAG_WIDTH'(ghist_fold(ghist, tage_history_length(table_number), TAGE_TAG_WIDTH));
    narrow =
        TAGE_TAG_WIDTH'(ghist_fold(ghist, tage_history_length(table_number), TAGE_TAG_WIDTH - 1));
    return pc[10:1] ^ pc[28:19] ^ wide ^ {narrow[TAGE_TAG_WIDTH-2:0], 1'b0};
  endfunction

  // Indirect target cache row and tag: bit 0 of the row is the bank
  function automatic logic [ITC_INDEX_WIDTH-1:0] itc_index(logic [PC_WIDTH-1:0] pc, ghist_t ghist);
    return pc[8:1] ^ ITC_INDEX_WIDTH'(ghist_fold(ghist, ITC_HISTORY_LENGTH, ITC_INDEX_WIDTH));
  endfunction

  function automatic logic [ITC_TAG_WIDTH-1:0] itc_tag(logic [PC_WIDTH-1:0] pc);
    return pc[16:9] ^ pc[24:17];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Parity of the stored arrays
  function automatic logic ubtb_parity(ubtb_data_t data);
    return ^data;
  endfunction

  function automatic logic bimodal_parity(bimodal_counter_t counter);
    return ^counter;
  endfunction

  function automatic logic tage_parity(tage_slot_data_t data);
    return ^data;
  endfunction

  function automatic logic itc_parity(itc_data_t data);
    return ^data;
  endfunction

  function automatic logic ras_parity(ras_data_t data);
    return ^data;
  endfunction

endpackage
