// Decode segment queue and window requests

module kh_fetch_window
  import kh_pkg::*;
  import kh_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic squash_valid,

    // Routed decode segments
    input  logic     route_window_push,
    input  segment_t route_window_segment,
    output logic     window_route_room,
    output logic     window_route_empty_next,

    // Slot allocation
    output logic                               window_buffer_alloc_valid,
    output logic                               window_buffer_alloc_translate,
    output fetch_window_t                      window_buffer_alloc_window,
    input  logic                               buffer_window_credit,
    input  logic          [FETCH_ID_WIDTH-1:0] buffer_window_alloc_id,

    // iTLB request
    output logic                      ifu_itlb_req_valid,
    input  logic                      itlb_ifu_req_ready,
    output logic [      PC_WIDTH-1:0] ifu_itlb_req_vaddr,
    output logic [FETCH_ID_WIDTH-1:0] ifu_itlb_req_id
);

  localparam int unsigned SEGMENT_DEPTH = 2;
  localparam int unsigned SEGMENT_INDEX_WIDTH = 1;
  localparam int unsigned SEGMENT_COUNT_WIDTH = 2;

  // Segment queue
  segment_t                                segment_queue_q   [SEGMENT_DEPTH];
  logic          [SEGMENT_INDEX_WIDTH-1:0] segment_read_q;
  logic          [SEGMENT_INDEX_WIDTH-1:0] segment_write_q;
  logic          [SEGMENT_COUNT_WIDTH-1:0] segment_count_q;
  logic                                    segment_push;
  logic                                    segment_slot_free;
  logic                                    segment_pop;
  segment_t                                head_segment;
  logic                                    head_valid;
  logic                                    second_window_q;

  // Head window
  fetch_window_t                           head_window;
  logic                                    head_last;
  logic                                    head_in_second;
  logic                                    head_translate;
  logic                                    window_advance;

  // iTLB request
  logic                                    itlb_fresh_valid;
  logic                                    itlb_hold_q;
  logic          [           PC_WIDTH-1:0] itlb_hold_vaddr_q;
  logic          [     FETCH_ID_WIDTH-1:0] itlb_hold_id_q;
  logic                                    itlb_shown_q;

  // Segment queue pointers
  assign segment_push = route_window_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_read_q  <= '0;
      segment_write_q <= '0;
      segment_count_q <= '0;
      second_window_q <= 1'b0;
    end else if (squash_valid) begin
      segment_read_q  <= '0;
      segment_write_q <= '0;
      segment_count_q <= '0;
      second_window_q <= 1'b0;
    end else begin
      if (segment_push) begin
        segment_write_q <= segment_write_q + 1'b1;
      end
      if (segment_pop) begin
        segment_read_q <= segment_read_q + 1'b1;
      end
      segment_count_q <= segment_count_q + SEGMENT_COUNT_WIDTH'(segment_push)
                         - SEGMENT_COUNT_WIDTH'(segment_pop);
      if (window_advance) begin
        second_window_q <= !head_last;
      end
    end
  end

  // Segment queue storage
  // The free slot at the write pointer is written in every cycle with room, and only the push moves
  // the pointer. This keeps the late cache decision off the wide write enable.
  assign segment_slot_free = segment_count_q < SEGMENT_COUNT_WIDTH'(SEGMENT_DEPTH);
  assign window_route_room = segment_slot_free;

  always_ff @(posedge clk) begin
    if (segment_slot_free) begin
      segment_queue_q[segment_write_q] <= route_window_segment;
    end
  end

  assign window_route_empty_next = segment_count_q + SEGMENT_COUNT_WIDTH'(segment_push) ==
      SEGMENT_COUNT_WIDTH'(segment_pop);

  // Build the head window
  assign head_valid = segment_count_q != '0;
  assign head_segment = segment_queue_q[segment_read_q];
  assign head_last = second_window_q || !head_segment.two_windows;
  assign head_in_second = second_window_q || head_segment.starts_in_second;
  assign head_translate = head_segment.target_fault == TARGET_FAULT_NONE;

  always_comb begin
    head_window              = '0;
    head_window.ftq_index    = head_segment.ftq_index;
    head_window.block_last   = head_last;
    head_window.page_fault   = head_segment.target_fault == TARGET_FAULT_PAGE;
    head_window.access_fault = head_segment.target_fault == TARGET_FAULT_ACCESS;

    if (head_in_second) begin
      head_window.base_pc      = {head_segment.second_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
      head_window.end_halfword = head_segment.second_end_halfword;
    end else begin
      head_window.base_pc      = {head_segment.first_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
      head_window.end_halfword = head_segment.first_end_halfword;
    end

    if (second_window_q) begin
      head_window.start_halfword = '0;
      head_window.continues      = 1'b1;
      head_window.retry          = 1'b0;
    end else begin
      head_window.start_halfword = head_segment.start_halfword;
      head_window.continues      = head_segment.continues;
      head_window.retry          = head_segment.retry;
    end

    if (head_last) begin
      head_window.cache_follows = head_segment.cache_follows;
      head_window.end_kind = head_segment.end_kind;
      head_window.end_cfi  = head_segment.end_cfi;
      head_window.next_pc  = head_segment.next_pc;
    end else begin
      head_window.end_kind = END_WINDOW;
      head_window.end_cfi  = CFI_NONE;
      head_window.next_pc  = {head_segment.second_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
    end

    // Keep the branches of this window only
    for (int branch = 0; branch < 2; branch++) begin
      head_window.branch_valid[branch] = head_segment.branch_valid[branch]
          && (head_segment.branch_offset[branch][HALFWORD_INDEX_WIDTH] == head_in_second);
      head_window.branch_halfword[branch] =
          head_segment.branch_offset[branch][HALFWORD_INDEX_WIDTH-1:0];
      head_window.branch_taken[branch] = head_segment.branch_taken[branch]
          && head_window.branch_valid[branch];
    end
  end

  // Allocate a slot per window
  // A request still unaccepted when a squash arrives is kept valid and gets its
  // slot now, so the iTLB sees no withdrawn request. Its response is dropped. A request already
  // shown also keeps its slot credit when the safe-state level changes.
  assign itlb_fresh_valid = !itlb_hold_q && head_valid && head_translate &&
      (buffer_window_credit || itlb_shown_q);
  assign window_buffer_alloc_translate = head_translate;
  assign window_buffer_alloc_window = head_window;
  assign window_buffer_alloc_valid = head_translate
      ? (itlb_fresh_valid && (itlb_ifu_req_ready || squash_valid))
      : (head_valid && buffer_window_credit && !squash_valid);
  assign window_advance = window_buffer_alloc_valid && !squash_valid;
  assign segment_pop = window_advance && head_last;

  // Keep an unaccepted request across a squash
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itlb_hold_q <= 1'b0;
    end else if (squash_valid && itlb_fresh_valid && !itlb_ifu_req_ready) begin
      itlb_hold_q <= 1'b1;
    end else if (itlb_hold_q && itlb_ifu_req_ready) begin
      itlb_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (squash_valid && itlb_fresh_valid && !itlb_ifu_req_ready) begin
      itlb_hold_vaddr_q <= head_window.base_pc;
      itlb_hold_id_q    <= buffer_window_alloc_id;
    end
  end

  assign ifu_itlb_req_valid = itlb_hold_q || itlb_fresh_valid;

  // Note a fresh request left on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itlb_shown_q <= 1'b0;
    end else begin
      itlb_shown_q <= itlb_fresh_valid && !itlb_ifu_req_ready && !squash_valid;
    end
  end

  assign ifu_itlb_req_vaddr = itlb_hold_q ? itlb_hold_vaddr_q : head_window.base_pc;
  assign ifu_itlb_req_id    = itlb_hold_q ? itlb_hold_id_q : buffer_window_alloc_id;

endmodule
