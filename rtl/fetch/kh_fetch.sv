// Fetch router and translation requests

module kh_fetch
  import kh_pkg::*;
#(
    parameter int unsigned RESERVED_SLOTS = 1
) (
    input logic clk,
    input logic rst_n,

    // Squash, only its valid bit is used here
    // verilator lint_off UNUSEDSIGNAL
    input squash_t ftq_squash,
    // verilator lint_on UNUSEDSIGNAL

    // FTQ
    input  logic                             ftq_fetch_valid,
    input  ftq_block_t                       ftq_fetch_block,
    input  logic       [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,
    output logic                             fetch_ftq_ready,

    // Segment tokens
    output logic           fetch_deliver_token_valid,
    output segment_token_t fetch_deliver_token,
    input  logic           deliver_fetch_token_ready,

    // iTLB
    output logic                      ifu_itlb_req_valid,
    input  logic                      itlb_ifu_req_ready,
    output logic [      PC_WIDTH-1:0] ifu_itlb_req_vaddr,
    output logic [FETCH_ID_WIDTH-1:0] ifu_itlb_req_id,
    input  logic                      itlb_ifu_resp_valid,
    input  logic [FETCH_ID_WIDTH-1:0] itlb_ifu_resp_id,
    input  logic [     PPN_WIDTH-1:0] itlb_ifu_resp_ppn,
    input  logic                      itlb_ifu_resp_page_fault,
    input  logic                      itlb_ifu_resp_access_fault,

    // L1I
    output logic                             ifu_l1i_req_valid,
    input  logic                             l1i_ifu_req_ready,
    output logic        [      PA_WIDTH-1:0] ifu_l1i_req_paddr,
    output logic        [FETCH_ID_WIDTH-1:0] ifu_l1i_req_id,
    input  logic                             l1i_ifu_resp_valid,
    input  logic        [FETCH_ID_WIDTH-1:0] l1i_ifu_resp_id,
    input  logic        [   WINDOW_BITS-1:0] l1i_ifu_resp_data,
    input  l1i_status_e [   CHUNK_COUNT-1:0] l1i_ifu_resp_status,
    input  logic                             l1i_ifu_resp_access_fault,

    // Aligner
    output logic          fetch_align_valid,
    output fetch_window_t fetch_align_window,
    input  logic          align_fetch_ready
);

  localparam int unsigned WINDOW_INDEX_WIDTH = PC_WIDTH - WINDOW_OFFSET_WIDTH;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_INDEX_WIDTH = 1;
  localparam int unsigned QUEUE_COUNT_WIDTH = 2;

  // Block as the router keeps it, already split into windows
  typedef struct packed {
    logic [WINDOW_INDEX_WIDTH-1:0]        first_window;
    logic [WINDOW_INDEX_WIDTH-1:0]        second_window;
    logic                                 two_windows;
    logic [HALFWORD_INDEX_WIDTH-1:0]      start_halfword;
    logic [HALFWORD_COUNT_WIDTH-1:0]      first_end_halfword;
    logic [HALFWORD_COUNT_WIDTH-1:0]      second_end_halfword;
    logic                                 continues;
    logic                                 retry;
    target_fault_e                        target_fault;
    block_end_e                           end_kind;
    cfi_kind_e                            end_cfi;
    logic [PC_WIDTH-1:0]                  next_pc;
    logic [1:0]                           branch_valid;
    logic [1:0][BLOCK_HALFWORD_WIDTH-1:0] branch_offset;
    logic [1:0]                           branch_taken;
    logic [FTQ_INDEX_WIDTH-1:0]           ftq_index;
  } route_block_t;

  logic                                      squash_valid;
  logic                                      out_of_reset_q;

  // Split of the incoming block
  logic           [  WINDOW_INDEX_WIDTH-1:0] start_window;
  logic           [  WINDOW_INDEX_WIDTH-1:0] following_window;
  logic           [  WINDOW_INDEX_WIDTH-1:0] end_window;
  logic           [HALFWORD_INDEX_WIDTH-1:0] start_halfword;
  logic           [HALFWORD_INDEX_WIDTH-1:0] end_halfword;
  logic                                      ends_in_first;
  logic                                      ends_at_window_end;
  logic                                      ends_in_second;
  logic                                      end_in_range;
  logic                                      block_ends_aligned;
  route_block_t                              incoming_block;

  // Continuation tracking
  logic                                      previous_end_valid_q;
  logic                                      previous_end_aligned_q;
  logic           [  WINDOW_INDEX_WIDTH-1:0] previous_end_window_q;

  // Block queue
  route_block_t                              block_queue_q                [QUEUE_DEPTH];
  logic           [   QUEUE_INDEX_WIDTH-1:0] block_read_q;
  logic           [   QUEUE_INDEX_WIDTH-1:0] block_write_q;
  logic           [   QUEUE_COUNT_WIDTH-1:0] block_count_q;
  logic                                      block_push;
  logic                                      block_pop;
  route_block_t                              head_block;
  logic                                      head_valid;
  logic                                      second_window_q;

  // Token queue
  segment_token_t                            token_queue_q                [QUEUE_DEPTH];
  logic           [   QUEUE_INDEX_WIDTH-1:0] token_read_q;
  logic           [   QUEUE_INDEX_WIDTH-1:0] token_write_q;
  logic           [   QUEUE_COUNT_WIDTH-1:0] token_count_q;
  logic                                      token_pop;

  // Head window
  fetch_window_t                             head_window;
  logic                                      head_last;
  logic                                      head_translate;

  // Slot allocation
  logic                                      route_buffer_alloc_valid;
  logic                                      route_buffer_alloc_translate;
  fetch_window_t                             route_buffer_alloc_window;
  logic                                      buffer_route_credit;
  logic           [      FETCH_ID_WIDTH-1:0] buffer_route_alloc_id;
  logic                                      window_advance;

  // iTLB request
  logic                                      itlb_fresh_valid;
  logic                                      itlb_hold_q;
  logic           [            PC_WIDTH-1:0] itlb_hold_vaddr_q;
  logic           [      FETCH_ID_WIDTH-1:0] itlb_hold_id_q;

  assign squash_valid = ftq_squash.valid;

  // Hold every ready low in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Locate the block end
  always_comb begin
    start_window = ftq_fetch_block.start_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
    following_window = start_window + 1'b1;
    end_window = ftq_fetch_block.end_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
    start_halfword = ftq_fetch_block.start_pc[WINDOW_OFFSET_WIDTH-1:1];
    end_halfword = ftq_fetch_block.end_pc[WINDOW_OFFSET_WIDTH-1:1];

    ends_in_first = (end_window == start_window) && (end_halfword > start_halfword);
    ends_at_window_end = (end_window == following_window) && (end_halfword == '0);
    ends_in_second     = (end_window == following_window) && (end_halfword != '0)
                         && (end_halfword <= start_halfword);
    end_in_range = ends_in_first || ends_at_window_end || ends_in_second;
    block_ends_aligned = ends_at_window_end || !end_in_range;
  end

  // Split the block into windows
  // A block end outside the 32 bytes after its start is a bad prediction. It is
  // fetched as a plain window-end block and the continuity check repairs the path.
  always_comb begin
    incoming_block                     = '0;
    incoming_block.first_window        = start_window;
    incoming_block.second_window       = following_window;
    incoming_block.two_windows         = ends_in_second;
    incoming_block.start_halfword      = start_halfword;
    incoming_block.second_end_halfword = HALFWORD_COUNT_WIDTH'(end_halfword);
    incoming_block.retry               = ftq_fetch_block.retry;
    incoming_block.target_fault        = ftq_fetch_block.target_fault;
    incoming_block.branch_valid        = ftq_fetch_block.branch_valid;
    incoming_block.branch_offset       = ftq_fetch_block.branch_offset;
    incoming_block.branch_taken        = ftq_fetch_block.branch_taken;
    incoming_block.ftq_index           = ftq_fetch_index;

    if (ends_in_first) begin
      incoming_block.first_end_halfword = HALFWORD_COUNT_WIDTH'(end_halfword);
    end else begin
      incoming_block.first_end_halfword = HALFWORD_COUNT_WIDTH'(WINDOW_HALFWORDS);
    end

    if (end_in_range) begin
      incoming_block.end_kind = ftq_fetch_block.end_kind;
      incoming_block.end_cfi  = ftq_fetch_block.end_cfi;
      incoming_block.next_pc  = ftq_fetch_block.next_pc;
    end else begin
      incoming_block.end_kind = END_WINDOW;
      incoming_block.end_cfi  = CFI_NONE;
      incoming_block.next_pc  = {following_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
    end

    incoming_block.continues = previous_end_valid_q && previous_end_aligned_q
                               && (ftq_fetch_block.start_pc[WINDOW_OFFSET_WIDTH-1:0] == '0)
                               && (start_window == previous_end_window_q);
  end

  // Accept a block when both queues have room
  assign fetch_ftq_ready = out_of_reset_q && (block_count_q < QUEUE_COUNT_WIDTH'(QUEUE_DEPTH))
                           && (token_count_q < QUEUE_COUNT_WIDTH'(QUEUE_DEPTH));
  assign block_push = ftq_fetch_valid && fetch_ftq_ready && !squash_valid;

  // Remember where the previous block ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_end_valid_q   <= 1'b0;
      previous_end_aligned_q <= 1'b0;
    end else if (squash_valid) begin
      previous_end_valid_q   <= 1'b0;
      previous_end_aligned_q <= 1'b0;
    end else if (block_push) begin
      previous_end_valid_q   <= 1'b1;
      previous_end_aligned_q <= block_ends_aligned;
    end
  end

  always_ff @(posedge clk) begin
    if (block_push) begin
      previous_end_window_q <= following_window;
    end
  end

  // Block queue pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_read_q    <= '0;
      block_write_q   <= '0;
      block_count_q   <= '0;
      second_window_q <= 1'b0;
    end else if (squash_valid) begin
      block_read_q    <= '0;
      block_write_q   <= '0;
      block_count_q   <= '0;
      second_window_q <= 1'b0;
    end else begin
      if (block_push) begin
        block_write_q <= block_write_q + 1'b1;
      end
      if (block_pop) begin
        block_read_q <= block_read_q + 1'b1;
      end
      block_count_q <= block_count_q + QUEUE_COUNT_WIDTH'(block_push)
                       - QUEUE_COUNT_WIDTH'(block_pop);
      if (window_advance) begin
        second_window_q <= !head_last;
      end
    end
  end

  // Block queue storage
  always_ff @(posedge clk) begin
    if (block_push) begin
      block_queue_q[block_write_q] <= incoming_block;
    end
  end

  // Token queue pointers
  assign token_pop = fetch_deliver_token_valid && deliver_fetch_token_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_read_q  <= '0;
      token_write_q <= '0;
      token_count_q <= '0;
    end else if (squash_valid) begin
      token_read_q  <= '0;
      token_write_q <= '0;
      token_count_q <= '0;
    end else begin
      if (block_push) begin
        token_write_q <= token_write_q + 1'b1;
      end
      if (token_pop) begin
        token_read_q <= token_read_q + 1'b1;
      end
      token_count_q <= token_count_q + QUEUE_COUNT_WIDTH'(block_push)
                       - QUEUE_COUNT_WIDTH'(token_pop);
    end
  end

  // Token queue storage
  always_ff @(posedge clk) begin
    if (block_push) begin
      token_queue_q[token_write_q].path      <= PATH_DECODE;
      token_queue_q[token_write_q].ftq_index <= ftq_fetch_index;
    end
  end

  assign fetch_deliver_token_valid = token_count_q != '0;
  assign fetch_deliver_token       = token_queue_q[token_read_q];

  // Build the head window
  assign head_valid                = block_count_q != '0;
  assign head_block                = block_queue_q[block_read_q];
  assign head_last                 = second_window_q || !head_block.two_windows;
  assign head_translate            = head_block.target_fault == TARGET_FAULT_NONE;

  always_comb begin
    head_window              = '0;
    head_window.ftq_index    = head_block.ftq_index;
    head_window.block_last   = head_last;
    head_window.page_fault   = head_block.target_fault == TARGET_FAULT_PAGE;
    head_window.access_fault = head_block.target_fault == TARGET_FAULT_ACCESS;

    if (second_window_q) begin
      head_window.base_pc        = {head_block.second_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
      head_window.start_halfword = '0;
      head_window.end_halfword   = head_block.second_end_halfword;
      head_window.continues      = 1'b1;
      head_window.retry          = 1'b0;
    end else begin
      head_window.base_pc        = {head_block.first_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
      head_window.start_halfword = head_block.start_halfword;
      head_window.end_halfword   = head_block.first_end_halfword;
      head_window.continues      = head_block.continues;
      head_window.retry          = head_block.retry;
    end

    if (head_last) begin
      head_window.end_kind = head_block.end_kind;
      head_window.end_cfi  = head_block.end_cfi;
      head_window.next_pc  = head_block.next_pc;
    end else begin
      head_window.end_kind = END_WINDOW;
      head_window.end_cfi  = CFI_NONE;
      head_window.next_pc  = {head_block.second_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
    end

    // Keep the branches of this window only
    for (int branch = 0; branch < 2; branch++) begin
      head_window.branch_valid[branch] = head_block.branch_valid[branch]
          && (head_block.branch_offset[branch][HALFWORD_INDEX_WIDTH] == second_window_q);
      head_window.branch_halfword[branch] =
          head_block.branch_offset[branch][HALFWORD_INDEX_WIDTH-1:0];
      head_window.branch_taken[branch] = head_block.branch_taken[branch]
          && head_window.branch_valid[branch];
    end
  end

  // Allocate a slot per window
  // A request still unaccepted when a squash arrives is kept valid and gets its
  // slot now, so the iTLB sees no withdrawn request. Its response is dropped.
  assign itlb_fresh_valid = !itlb_hold_q && head_valid && head_translate && buffer_route_credit;
  assign route_buffer_alloc_translate = head_translate;
  assign route_buffer_alloc_window = head_window;
  assign route_buffer_alloc_valid = head_translate
      ? (itlb_fresh_valid && (itlb_ifu_req_ready || squash_valid))
      : (head_valid && buffer_route_credit && !squash_valid);
  assign window_advance = route_buffer_alloc_valid && !squash_valid;
  assign block_pop = window_advance && head_last;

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
      itlb_hold_id_q    <= buffer_route_alloc_id;
    end
  end

  assign ifu_itlb_req_valid = itlb_hold_q || itlb_fresh_valid;
  assign ifu_itlb_req_vaddr = itlb_hold_q ? itlb_hold_vaddr_q : head_window.base_pc;
  assign ifu_itlb_req_id    = itlb_hold_q ? itlb_hold_id_q : buffer_route_alloc_id;

  // Fetch buffer
  kh_fetch_buffer #(
      .RESERVED_SLOTS(RESERVED_SLOTS)
  ) u_buffer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .squash_valid                (squash_valid),
      .route_buffer_alloc_valid    (route_buffer_alloc_valid),
      .route_buffer_alloc_translate(route_buffer_alloc_translate),
      .route_buffer_alloc_window   (route_buffer_alloc_window),
      .buffer_route_credit         (buffer_route_credit),
      .buffer_route_alloc_id       (buffer_route_alloc_id),
      .itlb_ifu_resp_valid         (itlb_ifu_resp_valid),
      .itlb_ifu_resp_id            (itlb_ifu_resp_id),
      .itlb_ifu_resp_ppn           (itlb_ifu_resp_ppn),
      .itlb_ifu_resp_page_fault    (itlb_ifu_resp_page_fault),
      .itlb_ifu_resp_access_fault  (itlb_ifu_resp_access_fault),
      .ifu_l1i_req_valid           (ifu_l1i_req_valid),
      .l1i_ifu_req_ready           (l1i_ifu_req_ready),
      .ifu_l1i_req_paddr           (ifu_l1i_req_paddr),
      .ifu_l1i_req_id              (ifu_l1i_req_id),
      .l1i_ifu_resp_valid          (l1i_ifu_resp_valid),
      .l1i_ifu_resp_id             (l1i_ifu_resp_id),
      .l1i_ifu_resp_data           (l1i_ifu_resp_data),
      .l1i_ifu_resp_status         (l1i_ifu_resp_status),
      .l1i_ifu_resp_access_fault   (l1i_ifu_resp_access_fault),
      .fetch_align_valid           (fetch_align_valid),
      .fetch_align_window          (fetch_align_window),
      .align_fetch_ready           (align_fetch_ready)
  );

endmodule
