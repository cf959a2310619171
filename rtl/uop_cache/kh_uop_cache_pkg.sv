// Micro-op cache types

package kh_uop_cache_pkg;

  import kh_pkg::*;

  // Geometry
  localparam int unsigned LINES = UOP_CACHE_SETS * UOP_CACHE_WAYS;
  localparam int unsigned LINE_UOPS = UOP_CACHE_LINE_UOPS;
  localparam int unsigned TAG_BANKS = 2;
  localparam int unsigned TAG_ROWS = UOP_CACHE_SETS / TAG_BANKS;
  localparam int unsigned TAG_ROW_WIDTH = UOP_CACHE_SET_WIDTH - 1;
  localparam int unsigned DATA_BANKS = 2;
  localparam int unsigned DATA_ROWS = LINES / DATA_BANKS;
  localparam int unsigned DATA_ROW_WIDTH = UOP_CACHE_SET_WIDTH + UOP_CACHE_WAY_WIDTH - 1;
  localparam int unsigned SET_INDEX_LSB = WINDOW_OFFSET_WIDTH;
  localparam int unsigned TAG_HIGH_LSB = WINDOW_OFFSET_WIDTH + UOP_CACHE_SET_WIDTH;
  localparam int unsigned TAG_HIGH_WIDTH = PC_WIDTH - TAG_HIGH_LSB;
  localparam int unsigned WINDOW_WIDTH = PC_WIDTH - WINDOW_OFFSET_WIDTH;
  localparam int unsigned COUNT_WIDTH = 3;
  localparam int unsigned END_WIDTH = HALFWORD_COUNT_WIDTH;
  localparam int unsigned BLOCK_END_WIDTH = BLOCK_HALFWORD_WIDTH + 1;
  localparam int unsigned EPOCH_WIDTH = 2;

  // End halfword of a line whose last uop straddles into the next window
  localparam logic [END_WIDTH-1:0] STRADDLE_END = END_WIDTH'(WINDOW_HALFWORDS + 1);

  // Tag entry, one per line
  typedef struct packed {
    logic                            straddle;
    logic [COUNT_WIDTH-1:0]          count;
    logic [END_WIDTH-1:0]            end_halfword;
    logic [TAG_HIGH_WIDTH-1:0]       high;
    logic [HALFWORD_INDEX_WIDTH-1:0] offset;
  } tag_entry_t;

  localparam int unsigned TAG_DATA_WIDTH = $bits(tag_entry_t);
  localparam int unsigned TAG_CHECK_WIDTH = kh_ecc_pkg::interleave_check_width(TAG_DATA_WIDTH);
  localparam int unsigned TAG_WORD_WIDTH = TAG_DATA_WIDTH + TAG_CHECK_WIDTH;

  typedef logic [TAG_WORD_WIDTH-1:0] tag_word_t;

  // Stored fields of one uop
  typedef struct packed {
    cfi_kind_e                       cfi;
    logic [IMM_WIDTH-1:0]            imm;
    uop_reg_t                        rs3;
    uop_reg_t                        rs2;
    uop_reg_t                        rs1;
    uop_reg_t                        rd;
    logic                            use_imm;
    logic                            word;
    logic [4:0]                      fn;
    uop_op_e                         op;
    logic [INST_WIDTH-1:0]           inst;
    logic                            compressed;
    logic [HALFWORD_INDEX_WIDTH-1:0] offset;
  } slot_t;

  localparam int unsigned SLOT_WIDTH = $bits(slot_t);
  localparam int unsigned LINE_BITS = LINE_UOPS * SLOT_WIDTH;
  localparam int unsigned LINE_CHECK_BITS = kh_ecc_pkg::interleave_check_width(LINE_BITS);
  localparam int unsigned LINE_WORD_WIDTH = LINE_BITS + LINE_CHECK_BITS;

  typedef slot_t [LINE_UOPS-1:0] line_slots_t;
  typedef logic [LINE_WORD_WIDTH-1:0] line_word_t;

  // Codes of tag entries and lines
  function automatic tag_word_t tag_encode(tag_entry_t entry);
    return {
      TAG_CHECK_WIDTH'(kh_ecc_pkg::interleave_encode(
          kh_ecc_pkg::interleave_data_t'(entry), TAG_DATA_WIDTH
      )),
      entry
    };
  endfunction

  function automatic logic tag_error(tag_word_t word);
    kh_ecc_pkg::interleave_flags_t flags;
    flags = kh_ecc_pkg::interleave_check(
        kh_ecc_pkg::interleave_data_t'(word[TAG_DATA_WIDTH-1:0]),
        kh_ecc_pkg::interleave_check_t'(word[TAG_WORD_WIDTH-1:TAG_DATA_WIDTH]),
        TAG_DATA_WIDTH
    );
    return |flags;
  endfunction

  function automatic line_word_t line_encode(line_slots_t slots);
    return {
      LINE_CHECK_BITS'(kh_ecc_pkg::interleave_encode(
          kh_ecc_pkg::interleave_data_t'(slots), LINE_BITS
      )),
      slots
    };
  endfunction

  function automatic logic line_error(line_word_t word);
    kh_ecc_pkg::interleave_flags_t flags;
    flags = kh_ecc_pkg::interleave_check(
        kh_ecc_pkg::interleave_data_t'(word[LINE_BITS-1:0]),
        kh_ecc_pkg::interleave_check_t'(word[LINE_WORD_WIDTH-1:LINE_BITS]),
        LINE_BITS
    );
    return |flags;
  endfunction

  // Lookup held between the pipeline stages
  typedef struct packed {
    logic [PC_WIDTH-1:0]        pc;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    ftq_block_t                 block;
    logic [WINDOW_WIDTH-1:0]    next_window;
    logic [BLOCK_END_WIDTH-1:0] block_end;
  } lookup_request_t;

  // Tag compare of a lookup, from U1 to U2
  typedef struct packed {
    logic [HALFWORD_INDEX_WIDTH-1:0] entry_offset;
    logic                            first_hit;
    logic [UOP_CACHE_WAY_WIDTH-1:0]  first_way;
    tag_entry_t                      first_entry;
    logic                            second_read;
    logic                            second_next;
    logic [UOP_CACHE_WAY_WIDTH-1:0]  second_way;
    logic [UOP_CACHE_WAYS-1:0]       first_set_tag_error;
    logic [UOP_CACHE_WAYS-1:0]       second_set_tag_error;
    logic [UOP_CACHE_WAYS-1:0]       first_set_present;
    logic [UOP_CACHE_WAYS-1:0]       second_set_present;
    logic                            next_base_line;
  } lookup_match_t;

  // Block end in halfwords from the start window base
  function automatic logic [BLOCK_END_WIDTH-1:0] block_end_of(
      input logic [WINDOW_WIDTH-1:0] start_window, input logic [PC_WIDTH-1:1] end_pc);
    if (end_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] == start_window) begin
      return {2'b00, end_pc[WINDOW_OFFSET_WIDTH-1:1]};
    end
    return {2'b01, end_pc[WINDOW_OFFSET_WIDTH-1:1]};
  endfunction

  // First set bit of a way mask, as a one-hot mask
  function automatic logic [UOP_CACHE_WAYS-1:0] first_way(logic [UOP_CACHE_WAYS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic logic [UOP_CACHE_WAY_WIDTH-1:0] way_index(logic [UOP_CACHE_WAYS-1:0] onehot);
    logic [UOP_CACHE_WAY_WIDTH-1:0] index;
    index = '0;
    for (int unsigned way = 0; way < UOP_CACHE_WAYS; way++) begin
      index |= onehot[way] ? UOP_CACHE_WAY_WIDTH'(way) : '0;
    end
    return index;
  endfunction

endpackage
