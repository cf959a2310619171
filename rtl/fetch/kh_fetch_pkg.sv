// Fetch router types

package kh_fetch_pkg;
  import kh_pkg::*;

  localparam int unsigned WINDOW_INDEX_WIDTH = PC_WIDTH - WINDOW_OFFSET_WIDTH;

  // Decode segment, split into windows
  typedef struct packed {
    logic [WINDOW_INDEX_WIDTH-1:0]        first_window;
    logic [WINDOW_INDEX_WIDTH-1:0]        second_window;
    logic                                 starts_in_second;
    logic                                 two_windows;
    logic [HALFWORD_INDEX_WIDTH-1:0]      start_halfword;
    logic [HALFWORD_COUNT_WIDTH-1:0]      first_end_halfword;
    logic [HALFWORD_COUNT_WIDTH-1:0]      second_end_halfword;
    logic                                 continues;
    logic                                 cache_follows;
    logic                                 retry;
    target_fault_e                        target_fault;
    block_end_e                           end_kind;
    cfi_kind_e                            end_cfi;
    logic [PC_WIDTH-1:0]                  next_pc;
    logic [1:0]                           branch_valid;
    logic [1:0][BLOCK_HALFWORD_WIDTH-1:0] branch_offset;
    logic [1:0]                           branch_taken;
    logic [FTQ_INDEX_WIDTH-1:0]           ftq_index;
  } segment_t;

endpackage
