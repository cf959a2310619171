// Fetch router

module kh_fetch
  import kh_pkg::*;
  import kh_fetch_pkg::*;
#(
    parameter int unsigned RESERVED_SLOTS = 1
) (
    input logic clk,
    input logic rst_n,

    // Safe state
    input  logic safety_fetch_safe_state,
    output logic fetch_ftq_idle,

    // Back-end redirect and the FTQ's squash
    input logic                be_fetch_redirect_valid,
    input logic [PC_WIDTH-1:0] be_fetch_redirect_target,
    input squash_t             ftq_squash,

    // FTQ, and P3's block for the write bypass
    input  logic                             ftq_fetch_queue_valid,
    input  ftq_block_t                       ftq_fetch_queue_block,
    input  logic       [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,
    output logic                             fetch_ftq_ready,
    input  logic                             ftq_fetch_bypass_open,
    input  logic                             bpu_fetch_write_valid_p3,
    input  ftq_block_t                       bpu_fetch_block_p3,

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
    input  logic          align_fetch_ready,

    // Micro-op cache
    output logic              fetch_ucache_lookup_valid,
    output uop_cache_lookup_t fetch_ucache_lookup,
    input  logic              ucache_fetch_lookup_ready,
    input  logic              ucache_fetch_result_valid,
    input  uop_cache_result_t ucache_fetch_result,
    output logic              fetch_ucache_result_ready,
    output logic              fetch_ucache_result_accept,

    // Early lookup of the restart PC
    input  logic              ucache_fetch_early_ready,
    output logic              fetch_ucache_early_take,
    output logic              fetch_ucache_early_drop,
    output uop_cache_lookup_t fetch_ucache_early_block
);

  localparam int unsigned FLIGHT_DEPTH = 8;
  localparam int unsigned FLIGHT_INDEX_WIDTH = 3;
  localparam int unsigned FLIGHT_POINTER_WIDTH = FLIGHT_INDEX_WIDTH + 1;
  localparam int unsigned TOKEN_DEPTH = 4;
  localparam int unsigned TOKEN_INDEX_WIDTH = 2;
  localparam int unsigned TOKEN_COUNT_WIDTH = 3;

  // Block waiting for its lookup result, end already checked
  typedef struct packed {
    ftq_block_t                      block;
    logic [FTQ_INDEX_WIDTH-1:0]      ftq_index;
    logic                            two_windows;
    logic [HALFWORD_COUNT_WIDTH-1:0] first_end_halfword;
    logic [HALFWORD_COUNT_WIDTH-1:0] second_end_halfword;
    logic                            ends_aligned;
    logic                            sequential;
    logic [PC_WIDTH-1:0]             follow_pc;
  } flight_block_t;

  typedef logic [FLIGHT_POINTER_WIDTH-1:0] flight_pointer_t;

  logic                                    squash_valid;
  logic                                    out_of_reset_q;

  // Block shown by the FTQ, and the same block checked
  logic                                    bypass_valid;
  logic                                    block_valid;
  ftq_block_t                              block_shown;
  flight_block_t                           incoming_block;
  flight_block_t                           bypass_block;

  // End of the last accepted block
  logic                                    previous_end_valid_q;
  logic            [         PC_WIDTH-1:0] previous_end_q;

  // Blocks in flight: accepted, looked up, routed
  flight_block_t                           flight_q                      [FLIGHT_DEPTH];
  flight_pointer_t                         flight_write_q;
  flight_pointer_t                         flight_issue_q;
  flight_pointer_t                         flight_route_q;
  logic                                    flight_push;
  logic                                    lookup_fire;
  logic                                    lookup_held_q;
  logic                                    issue_pending;
  logic                                    route_direct;
  logic                                    route_early;
  logic                                    flight_empty;
  logic                                    result_present;
  logic                                    head_unlooked;
  ftq_block_t                              issue_block;
  logic            [  FTQ_INDEX_WIDTH-1:0] issue_index;
  flight_block_t                           route_block;

  // Routing state of the previous segment
  logic                                    previous_decode_aligned_q;
  logic                                    previous_cache_q;
  logic            [         PC_WIDTH-1:0] previous_cache_end_q;
  logic                                    first_route_q;
  logic                                    no_follow_valid_q;
  logic            [WINDOW_INDEX_WIDTH-1:0] no_follow_window_q;

  // Routing decision
  logic                                    route_fire;
  logic                                    route_room;
  logic                                    route_continues;
  logic                                    previous_end_inside;
  logic            [         PC_WIDTH-1:0] required_start;
  logic                                    start_match_previous;
  logic                                    start_match_block;
  logic                                    take_cache;
  logic                                    take_decode;
  logic                                    cache_follows;
  logic            [         PC_WIDTH-1:0] segment_start;
  segment_t                                routed_segment;

  // Decode segment queue
  logic                                    segment_push;
  logic                                    segment_room;
  logic                                    segment_empty_next;

  // Token queue
  segment_token_t                          token_queue_q                 [ TOKEN_DEPTH];
  logic            [TOKEN_INDEX_WIDTH-1:0] token_read_q;
  logic            [TOKEN_INDEX_WIDTH-1:0] token_write_q;
  logic            [TOKEN_COUNT_WIDTH-1:0] token_count_q;
  logic            [TOKEN_COUNT_WIDTH-1:0] token_push_count;
  segment_token_t                          first_token;
  logic                                    token_pop;

  // Slot allocation
  logic                                    window_buffer_alloc_valid;
  logic                                    window_buffer_alloc_translate;
  fetch_window_t                           window_buffer_alloc_window;
  logic                                    buffer_window_credit;
  logic            [   FETCH_ID_WIDTH-1:0] buffer_window_alloc_id;
  logic                                    buffer_route_empty_next;

  // Safe state
  logic                                    safe_state_q;
  logic                                    idle_q;

  // Join the squash, of which only the strobe is read
  /* verilator lint_off UNUSEDSIGNAL */
  squash_t squash;
  /* verilator lint_on UNUSEDSIGNAL */

  assign squash = squash_join(be_fetch_redirect_valid, be_fetch_redirect_target, ftq_squash);
  assign squash_valid = squash.valid;

  // Hold every ready low in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Check a block from the FTQ
  // A block end outside the 32 bytes after its start is a bad prediction. It is
  // fetched and looked up as a plain window-end block, and the continuity check
  // repairs the path.
  function automatic flight_block_t check_block(
      input ftq_block_t block, input logic [FTQ_INDEX_WIDTH-1:0] index, input logic end_valid,
      input logic [PC_WIDTH-1:0] end_pc);
    logic          [  WINDOW_INDEX_WIDTH-1:0] start_window;
    logic          [  WINDOW_INDEX_WIDTH-1:0] following_window;
    logic          [  WINDOW_INDEX_WIDTH-1:0] end_window;
    logic          [HALFWORD_INDEX_WIDTH-1:0] start_halfword;
    logic          [HALFWORD_INDEX_WIDTH-1:0] end_halfword;
    logic                                     ends_in_first;
    logic                                     ends_at_window_end;
    logic                                     ends_in_second;
    logic                                     end_in_range;
    logic                                     end_in_following;
    flight_block_t                            checked;

    // Locate the block end
    start_window = block.start_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
    following_window = start_window + 1'b1;
    end_window = block.end_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
    start_halfword = block.start_pc[WINDOW_OFFSET_WIDTH-1:1];
    end_halfword = block.end_pc[WINDOW_OFFSET_WIDTH-1:1];

    end_in_following = window_follows(start_window, end_window);
    ends_in_first = (end_window == start_window) && (end_halfword > start_halfword);
    ends_at_window_end = end_in_following && (end_halfword == '0);
    ends_in_second = end_in_following && (end_halfword != '0) && (end_halfword <= start_halfword);
    end_in_range = ends_in_first || ends_at_window_end || ends_in_second;

    // Fill the flight entry
    checked = '0;
    checked.block = block;
    checked.ftq_index = index;
    checked.two_windows = ends_in_second;
    checked.second_end_halfword = HALFWORD_COUNT_WIDTH'(end_halfword);
    checked.ends_aligned = ends_at_window_end || !end_in_range;
    checked.follow_pc = block.next_pc;

    if (ends_in_first) begin
      checked.first_end_halfword = HALFWORD_COUNT_WIDTH'(end_halfword);
    end else begin
      checked.first_end_halfword = HALFWORD_COUNT_WIDTH'(WINDOW_HALFWORDS);
    end

    if (!end_in_range) begin
      checked.block.end_pc   = {following_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
      checked.block.end_kind = END_WINDOW;
      checked.block.end_cfi  = CFI_NONE;
      checked.block.next_pc  = {following_window, {WINDOW_OFFSET_WIDTH{1'b0}}};
    end

    checked.sequential = end_valid && (block.start_pc == end_pc);
    return checked;
  endfunction

  // Show P3's block in its write cycle while the FTQ has nothing else to route
  // The FTQ gives only the flag from its registers. The P3 valid and block come straight from
  // the prediction pipeline, and the safe-state level is this unit's own copy of the FTQ's.
  assign bypass_valid = bpu_fetch_write_valid_p3 && ftq_fetch_bypass_open &&
      !safety_fetch_safe_state;
  assign block_valid = ftq_fetch_queue_valid || bypass_valid;
  assign block_shown = bypass_valid ? bpu_fetch_block_p3 : ftq_fetch_queue_block;

  // Check the block shown, and again P3's block, which skips the bypass select and feeds the
  // early routing
  assign incoming_block = check_block(
      block_shown, ftq_fetch_index, previous_end_valid_q, previous_end_q
  );
  assign bypass_block = check_block(
      bpu_fetch_block_p3, ftq_fetch_index, previous_end_valid_q, previous_end_q
  );

  // Accept a block while the flight queue has room
  assign fetch_ftq_ready = out_of_reset_q
                           && (flight_write_q - flight_route_q < FLIGHT_POINTER_WIDTH'(FLIGHT_DEPTH));
  assign flight_push = block_valid && fetch_ftq_ready && !squash_valid;

  // Remember where the previous block ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_end_valid_q <= 1'b0;
    end else if (squash_valid) begin
      previous_end_valid_q <= 1'b0;
    end else if (flight_push) begin
      previous_end_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flight_push) begin
      previous_end_q <= incoming_block.block.end_pc;
    end
  end

  // Flight queue pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_write_q <= '0;
      flight_issue_q <= '0;
      flight_route_q <= '0;
    end else if (squash_valid) begin
      flight_write_q <= '0;
      flight_issue_q <= '0;
      flight_route_q <= '0;
    end else begin
      flight_write_q <= flight_write_q + FLIGHT_POINTER_WIDTH'(flight_push);
      flight_issue_q <= flight_issue_q + FLIGHT_POINTER_WIDTH'(lookup_fire || route_direct ||
                                                              route_early);
      flight_route_q <= flight_route_q + FLIGHT_POINTER_WIDTH'(route_fire);
    end
  end

  // Flight queue storage
  always_ff @(posedge clk) begin
    if (flight_push) begin
      flight_q[flight_write_q[FLIGHT_INDEX_WIDTH-1:0]] <= incoming_block;
    end
  end

  // Offer every block as a lookup in order
  // A lookup is withdrawn in the squash cycle, so no lookup of the old path
  // can enter the cache after the squash. In safe state no lookup starts, but one already shown
  // stays until taken.
  assign issue_block = flight_q[flight_issue_q[FLIGHT_INDEX_WIDTH-1:0]].block;
  assign issue_index = flight_q[flight_issue_q[FLIGHT_INDEX_WIDTH-1:0]].ftq_index;
  assign issue_pending = flight_issue_q != flight_write_q;
  assign fetch_ucache_lookup_valid = issue_pending && !squash_valid &&
      (!safety_fetch_safe_state || lookup_held_q);
  assign fetch_ucache_lookup.pc = issue_block.start_pc;
  assign fetch_ucache_lookup.ftq_index = issue_index;
  assign fetch_ucache_lookup.block = issue_block;
  assign lookup_fire = fetch_ucache_lookup_valid && ucache_fetch_lookup_ready;

  // Remember a lookup left on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_held_q <= 1'b0;
    end else begin
      lookup_held_q <= fetch_ucache_lookup_valid && !ucache_fetch_lookup_ready;
    end
  end

  // Take a result when both segments of the block fit
  // Ready looks only at registers: an outstanding lookup, two free token
  // entries and one free segment entry.
  assign route_room = out_of_reset_q && (token_count_q <= TOKEN_COUNT_WIDTH'(TOKEN_DEPTH - 2))
      && segment_room;
  assign fetch_ucache_result_ready = route_room && (flight_route_q != flight_issue_q);

  // Route a block that was never looked up in safe state at once, without a result. The routing
  // decision reads only the pointer compare, which keeps the squash off its path.
  assign head_unlooked = flight_route_q == flight_issue_q;
  assign route_direct = safety_fetch_safe_state && route_room && !squash_valid && head_unlooked &&
      issue_pending && !lookup_held_q;

  // Route the first block after a squash in the cycle it arrives, against the early lookup that
  // the cache holds for it. The block still enters the flight queue, already routed. A block
  // accepted without it drops the early lookup, which would otherwise hold U2.
  // The cache gets P3's block unchecked, as a plain wire, and applies the end check itself.
  assign flight_empty = flight_write_q == flight_route_q;
  assign route_early = flight_push && flight_empty && bypass_valid && ucache_fetch_early_ready &&
      route_room && !safety_fetch_safe_state;
  assign fetch_ucache_early_take = route_early;
  assign fetch_ucache_early_drop = flight_push && !route_early;
  assign fetch_ucache_early_block.pc = bpu_fetch_block_p3.start_pc;
  assign fetch_ucache_early_block.ftq_index = ftq_fetch_index;
  assign fetch_ucache_early_block.block = bpu_fetch_block_p3;

  assign route_fire = (ucache_fetch_result_valid && fetch_ucache_result_ready && !squash_valid) ||
      route_direct || route_early;
  assign route_block = flight_empty ? bypass_block : flight_q[flight_route_q[FLIGHT_INDEX_WIDTH-1:0]];
  assign result_present = !head_unlooked || flight_empty;

  // Route the head block
  always_comb begin
    route_continues = previous_decode_aligned_q && route_block.sequential;

    // Start after the previous cache segment when it ends inside this block
    previous_end_inside = previous_cache_q && route_block.sequential && result_present
                          && (previous_cache_end_q < route_block.block.end_pc);
    required_start = previous_end_inside ? previous_cache_end_q : route_block.block.start_pc;

    // Compare the lookup PC with both starts at once and pick the outcome, so that the compare
    // does not wait for the end compare of a block that arrives through the write bypass
    start_match_previous = ucache_fetch_result.lookup_pc == previous_cache_end_q;
    start_match_block = ucache_fetch_result.lookup_pc == route_block.block.start_pc;
    take_cache = ucache_fetch_result.hit
                 && (previous_end_inside ? start_match_previous : start_match_block)
                 && !route_continues && (route_block.block.target_fault == TARGET_FAULT_NONE)
                 && result_present;
    take_decode = !take_cache || !ucache_fetch_result.block_done;
    segment_start = take_cache ? ucache_fetch_result.end_pc : required_start;
  end

  // Let the next block skip the continuation when the cache holds a line at the window end.
  // The aligner then gives up a straddler at the window end instead of holding it, and the
  // refetch of that straddler restarts with a first block, which is never marked, so the halves
  // are joined on the second try.
  // A squash to the last halfword of a window is usually the refetch of a straddler that was given
  // up, which means the line at the next window base was not the straddler's successor. Mark no
  // later segment that ends at that window base, so that the straddler is joined by a continuation
  // on every later pass instead of refetched again. Back-end squashes never refetch a straddler and
  // leave the register as it is. Only the FTQ's squash loads the register, so the window is formed
  // from its target and the back end's redirect, which arrives later, only holds off the load.
  logic no_follow_load;

  assign no_follow_load = ftq_squash.valid && (ftq_squash.target[WINDOW_OFFSET_WIDTH-1:1] == '1) &&
      !be_fetch_redirect_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_follow_valid_q <= 1'b0;
    end else if (no_follow_load) begin
      no_follow_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (no_follow_load) begin
      no_follow_window_q <= ftq_squash.target[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1;
    end
  end

  assign cache_follows = route_block.ends_aligned && result_present && !first_route_q &&
      ucache_fetch_result.next_base_line &&
      !(no_follow_valid_q &&
        (route_block.block.end_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] == no_follow_window_q));

  assign fetch_ucache_result_accept = route_fire && take_cache;

  // Build the decode segment
  // A segment start lies in the block's first or second window, so bit 5 tells
  // which one.
  // The last window carries the predicted next PC even when the end was
  // replaced, because the aligner holds a straddler only when the next block
  // starts at the window end.
  always_comb begin
    routed_segment = '0;
    routed_segment.first_window = route_block.block.start_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
    routed_segment.second_window = routed_segment.first_window + 1'b1;
    routed_segment.starts_in_second    = segment_start[WINDOW_OFFSET_WIDTH]
                                         != route_block.block.start_pc[WINDOW_OFFSET_WIDTH];
    routed_segment.two_windows = route_block.two_windows && !routed_segment.starts_in_second;
    routed_segment.start_halfword = segment_start[WINDOW_OFFSET_WIDTH-1:1];
    routed_segment.first_end_halfword = route_block.first_end_halfword;
    routed_segment.second_end_halfword = route_block.second_end_halfword;
    routed_segment.continues = route_continues;
    routed_segment.cache_follows = cache_follows;
    routed_segment.retry = route_block.block.retry && !take_cache;
    routed_segment.target_fault = route_block.block.target_fault;
    routed_segment.end_kind = route_block.block.end_kind;
    routed_segment.end_cfi = route_block.block.end_cfi;
    routed_segment.next_pc = route_block.follow_pc;
    routed_segment.branch_valid = route_block.block.branch_valid;
    routed_segment.branch_offset = route_block.block.branch_offset;
    routed_segment.branch_taken = route_block.block.branch_taken;
    routed_segment.ftq_index = route_block.ftq_index;
  end

  // Remember how the previous segment ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_decode_aligned_q <= 1'b0;
      previous_cache_q          <= 1'b0;
      first_route_q             <= 1'b1;
    end else if (squash_valid) begin
      previous_decode_aligned_q <= 1'b0;
      previous_cache_q          <= 1'b0;
      first_route_q             <= 1'b1;
    end else if (route_fire) begin
      previous_decode_aligned_q <= take_decode && route_block.ends_aligned && !cache_follows;
      previous_cache_q          <= !take_decode;
      first_route_q             <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (route_fire && !take_decode) begin
      previous_cache_end_q <= ucache_fetch_result.end_pc;
    end
  end

  // Decode segment queue and window requests
  assign segment_push = route_fire && take_decode;

  kh_fetch_window u_window (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .squash_valid                 (squash_valid),
      .route_window_push            (segment_push),
      .route_window_segment         (routed_segment),
      .window_route_room            (segment_room),
      .window_route_empty_next      (segment_empty_next),
      .window_buffer_alloc_valid    (window_buffer_alloc_valid),
      .window_buffer_alloc_translate(window_buffer_alloc_translate),
      .window_buffer_alloc_window   (window_buffer_alloc_window),
      .buffer_window_credit         (buffer_window_credit),
      .buffer_window_alloc_id       (buffer_window_alloc_id),
      .ifu_itlb_req_valid           (ifu_itlb_req_valid),
      .itlb_ifu_req_ready           (itlb_ifu_req_ready),
      .ifu_itlb_req_vaddr           (ifu_itlb_req_vaddr),
      .ifu_itlb_req_id              (ifu_itlb_req_id)
  );

  // Token queue pointers
  // A cache hit that leaves a remainder writes two tokens in one cycle, the
  // cache token first.
  assign token_push_count = route_fire ? (TOKEN_COUNT_WIDTH'(take_cache)
                                          + TOKEN_COUNT_WIDTH'(take_decode)) : '0;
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
      token_write_q <= token_write_q + TOKEN_INDEX_WIDTH'(token_push_count);
      token_read_q  <= token_read_q + TOKEN_INDEX_WIDTH'(token_pop);
      token_count_q <= token_count_q + token_push_count - TOKEN_COUNT_WIDTH'(token_pop);
    end
  end

  // Token queue storage
  assign first_token.path = take_cache ? PATH_UOP_CACHE : PATH_DECODE;
  assign first_token.ftq_index = route_block.ftq_index;

  always_ff @(posedge clk) begin
    if (route_fire) begin
      token_queue_q[token_write_q] <= first_token;
    end
    if (route_fire && take_cache && take_decode) begin
      token_queue_q[token_write_q+1'b1].path      <= PATH_DECODE;
      token_queue_q[token_write_q+1'b1].ftq_index <= route_block.ftq_index;
    end
  end

  assign fetch_deliver_token_valid = token_count_q != '0;
  assign fetch_deliver_token       = token_queue_q[token_read_q];

  // Fetch buffer
  kh_fetch_buffer #(
      .RESERVED_SLOTS(RESERVED_SLOTS)
  ) u_buffer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .squash_valid                (squash_valid),
      .route_buffer_safe_state     (safe_state_q),
      .buffer_route_empty_next     (buffer_route_empty_next),
      .route_buffer_alloc_valid    (window_buffer_alloc_valid),
      .route_buffer_alloc_translate(window_buffer_alloc_translate),
      .route_buffer_alloc_window   (window_buffer_alloc_window),
      .buffer_route_credit         (buffer_window_credit),
      .buffer_route_alloc_id       (buffer_window_alloc_id),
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

  // Open the reserved slot one cycle after safe state begins. The restart squashes the old path
  // in the cycle the level rises, so a window of that path never takes the reserved slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe_state_q <= 1'b0;
    end else begin
      safe_state_q <= safety_fetch_safe_state;
    end
  end

  // Report idle when no block, segment or live window will be left after this cycle
  logic flight_empty_next;

  assign flight_empty_next = flight_write_q + FLIGHT_POINTER_WIDTH'(flight_push) ==
      flight_route_q + FLIGHT_POINTER_WIDTH'(route_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= squash_valid ||
          (flight_empty_next && segment_empty_next && buffer_route_empty_next);
    end
  end

  assign fetch_ftq_idle = idle_q;

endmodule
