// Fetch checker

module kh_fetch_checker
  import kh_pkg::*;
#(
    parameter int unsigned RESERVED_SLOTS = 1
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input squash_t squash,
    // verilator lint_on UNUSEDSIGNAL

    input logic                             ftq_fetch_queue_valid,
    input ftq_block_t                       ftq_fetch_queue_block,
    input logic       [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,
    input logic                             fetch_ftq_ready,
    input logic                             ftq_fetch_bypass_open,
    input logic                             bpu_fetch_write_valid_p3,
    input ftq_block_t                       bpu_fetch_block_p3,

    input logic           fetch_deliver_token_valid,
    input segment_token_t fetch_deliver_token,
    input logic           deliver_fetch_token_ready,

    input logic                      ifu_itlb_req_valid,
    input logic                      itlb_ifu_req_ready,
    input logic [      PC_WIDTH-1:0] ifu_itlb_req_vaddr,
    input logic [FETCH_ID_WIDTH-1:0] ifu_itlb_req_id,
    input logic                      itlb_ifu_resp_valid,
    input logic [FETCH_ID_WIDTH-1:0] itlb_ifu_resp_id,
    input logic [     PPN_WIDTH-1:0] itlb_ifu_resp_ppn,
    input logic                      itlb_ifu_resp_page_fault,
    input logic                      itlb_ifu_resp_access_fault,

    input logic                      ifu_l1i_req_valid,
    input logic                      l1i_ifu_req_ready,
    input logic [      PA_WIDTH-1:0] ifu_l1i_req_paddr,
    input logic [FETCH_ID_WIDTH-1:0] ifu_l1i_req_id,
    input logic                      l1i_ifu_resp_valid,
    input logic [FETCH_ID_WIDTH-1:0] l1i_ifu_resp_id,

    input logic          fetch_align_valid,
    input fetch_window_t fetch_align_window,
    input logic          align_fetch_ready,

    input logic              fetch_ucache_lookup_valid,
    input uop_cache_lookup_t fetch_ucache_lookup,
    input logic              ucache_fetch_lookup_ready,
    input logic              ucache_fetch_result_valid,
    input uop_cache_result_t ucache_fetch_result,
    input logic              fetch_ucache_result_ready,
    input logic              fetch_ucache_result_accept,
    input logic              ucache_fetch_early_ready,
    input logic              fetch_ucache_early_take,
    input logic              fetch_ucache_early_drop,
    input uop_cache_lookup_t fetch_ucache_early_block,
    input logic [PC_WIDTH-1:0] early_end_pc,

    input logic [FETCH_SLOT_WIDTH:0] slot_occupancy,

    // Safe state
    input logic                        safety_fetch_safe_state,
    input logic                        fetch_ftq_idle,
    input logic                        route_direct,
    input logic                        buffer_safe_state,
    input logic                        buffer_alloc_valid,
    input logic                        itlb_shown,
    input logic [  FETCH_SLOT_WIDTH:0] buffer_head,
    input logic [  FETCH_SLOT_WIDTH:0] buffer_tail,
    input logic [FETCH_SLOT_WIDTH+1:0] flight_count,
    input logic [                 1:0] segment_count,

    // Routed segment
    input logic segment_push,
    input logic                                segment_cache_follows,
    input logic [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0] segment_end_window
);

  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned TRACK_INDEX_WIDTH = 4;
  localparam int unsigned TRACK_COUNT_WIDTH = 5;
  localparam int unsigned NORMAL_SLOTS = FETCH_SLOTS - RESERVED_SLOTS;
  localparam int unsigned WINDOW_INDEX_WIDTH = PC_WIDTH - WINDOW_OFFSET_WIDTH;
  localparam logic [HALFWORD_COUNT_WIDTH-1:0] FULL_WINDOW = HALFWORD_COUNT_WIDTH'(WINDOW_HALFWORDS);

  typedef logic [FETCH_SLOT_WIDTH-1:0] slot_index_t;
  typedef logic [FETCH_EPOCH_WIDTH-1:0] epoch_t;

  logic                                    squash_valid;
  logic                                    bypass_shown;
  logic                                    ftq_fetch_valid;
  ftq_block_t                              ftq_fetch_block;
  logic                                    itlb_fire;
  logic                                    l1i_fire;
  logic                                    align_fire;
  slot_index_t                             itlb_request_slot;
  slot_index_t                             itlb_response_slot;
  slot_index_t                             l1i_request_slot;

  // Outstanding requests in order
  logic           [    FETCH_ID_WIDTH-1:0] itlb_order_q            [TRACK_DEPTH];
  logic           [ TRACK_INDEX_WIDTH-1:0] itlb_read_q;
  logic           [ TRACK_INDEX_WIDTH-1:0] itlb_write_q;
  logic           [ TRACK_COUNT_WIDTH-1:0] itlb_count_q;
  logic           [    FETCH_ID_WIDTH-1:0] l1i_order_q             [TRACK_DEPTH];
  logic           [ TRACK_INDEX_WIDTH-1:0] l1i_read_q;
  logic           [ TRACK_INDEX_WIDTH-1:0] l1i_write_q;
  logic           [ TRACK_COUNT_WIDTH-1:0] l1i_count_q;

  // Translation of each slot
  logic           [       FETCH_SLOTS-1:0] translated_q;
  logic           [          PC_WIDTH-1:0] slot_vaddr_q            [FETCH_SLOTS];
  epoch_t                                  slot_epoch_q            [FETCH_SLOTS];
  logic           [         PPN_WIDTH-1:0] slot_ppn_q              [FETCH_SLOTS];

  // Accepted blocks, their lookups and their results in order
  logic           [   FTQ_INDEX_WIDTH-1:0] block_index_q           [TRACK_DEPTH];
  logic           [          PC_WIDTH-1:0] block_start_q           [TRACK_DEPTH];
  logic           [          PC_WIDTH-1:0] block_end_q             [TRACK_DEPTH];
  target_fault_e                           block_fault_q           [TRACK_DEPTH];
  logic           [ TRACK_COUNT_WIDTH-1:0] block_write_q;
  logic           [ TRACK_COUNT_WIDTH-1:0] lookup_read_q;
  logic           [ TRACK_COUNT_WIDTH-1:0] result_read_q;
  logic           [ TRACK_INDEX_WIDTH-1:0] lookup_slot;
  logic           [ TRACK_INDEX_WIDTH-1:0] result_slot;
  logic                                    block_fire;
  logic                                    lookup_fire;
  logic                                    result_fire;
  logic                                    routed_fire;
  logic                                    early_fire;
  logic           [   FTQ_INDEX_WIDTH-1:0] routed_index;
  target_fault_e                           routed_fault;
  logic                                    lookup_pending;
  logic                                    result_pending;
  logic           [          PC_WIDTH-1:0] result_start;
  logic           [          PC_WIDTH-1:0] result_end;
  logic                                    result_remainder;
  logic                                    result_decode;

  // Tokens expected from routed results
  segment_token_t                          token_expected_q        [TRACK_DEPTH];
  logic           [ TRACK_INDEX_WIDTH-1:0] token_read_q;
  logic           [ TRACK_INDEX_WIDTH-1:0] token_write_q;
  logic           [ TRACK_COUNT_WIDTH-1:0] token_count_q;
  logic           [ TRACK_COUNT_WIDTH-1:0] token_push_count;
  segment_token_t                          token_first;
  logic                                    token_fire;

  // Decode segments expected from routed results
  logic           [   FTQ_INDEX_WIDTH-1:0] segment_index_q         [TRACK_DEPTH];
  logic                                    segment_remainder_q     [TRACK_DEPTH];
  logic           [          PC_WIDTH-1:0] segment_start_q         [TRACK_DEPTH];
  logic           [          PC_WIDTH-1:0] segment_end_q           [TRACK_DEPTH];
  logic           [ TRACK_INDEX_WIDTH-1:0] segment_read_q;
  logic           [ TRACK_INDEX_WIDTH-1:0] segment_write_q;
  logic           [ TRACK_COUNT_WIDTH-1:0] segment_count_q;
  logic                                    segment_first_q;
  logic                                    segment_begins;
  logic           [   FTQ_INDEX_WIDTH-1:0] window_index_q;
  logic           [          PC_WIDTH-1:0] window_start_pc;

  // Epoch of the current path
  epoch_t                                  epoch_q;
  logic                                    itlb_waiting_q;
  logic                                    l1i_waiting_q;

  // Last window handed to the aligner
  logic                                    previous_window_valid_q;
  logic           [WINDOW_INDEX_WIDTH-1:0] previous_window_q;

  assign squash_valid = squash.valid;

  // Block shown by the FTQ: its queue, or P3's block through the write bypass outside safe state
  assign bypass_shown = bpu_fetch_write_valid_p3 && ftq_fetch_bypass_open &&
      !safety_fetch_safe_state;
  assign ftq_fetch_valid = ftq_fetch_queue_valid || bypass_shown;
  assign ftq_fetch_block = bypass_shown ? bpu_fetch_block_p3 : ftq_fetch_queue_block;

  assign itlb_fire = ifu_itlb_req_valid && itlb_ifu_req_ready;
  assign l1i_fire = ifu_l1i_req_valid && l1i_ifu_req_ready;
  assign align_fire = fetch_align_valid && align_fetch_ready;
  assign itlb_request_slot = ifu_itlb_req_id[FETCH_SLOT_WIDTH-1:0];
  assign itlb_response_slot = itlb_ifu_resp_id[FETCH_SLOT_WIDTH-1:0];
  assign l1i_request_slot = ifu_l1i_req_id[FETCH_SLOT_WIDTH-1:0];

  // Track accepted blocks, lookups and results
  assign block_fire = ftq_fetch_valid && fetch_ftq_ready && !squash_valid;
  assign lookup_fire = fetch_ucache_lookup_valid && ucache_fetch_lookup_ready && !squash_valid;
  assign result_fire = ucache_fetch_result_valid && fetch_ucache_result_ready && !squash_valid;
  assign early_fire = fetch_ucache_early_take && !squash_valid;
  assign routed_fire = result_fire || route_direct || early_fire;
  assign lookup_slot = lookup_read_q[TRACK_INDEX_WIDTH-1:0];
  assign result_slot = result_read_q[TRACK_INDEX_WIDTH-1:0];
  assign lookup_pending = block_write_q != lookup_read_q;
  assign result_pending = lookup_read_q != result_read_q;
  assign result_start = block_start_q[result_slot];
  assign result_end = block_end_q[result_slot];

  // A block routed early is tracked from the router's port, since it is recorded at the same edge
  assign routed_index = early_fire ? ftq_fetch_index : block_index_q[result_slot];
  assign routed_fault = early_fire ? fetch_ucache_early_block.block.target_fault
                                   : block_fault_q[result_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_write_q <= '0;
      lookup_read_q <= '0;
      result_read_q <= '0;
    end else if (squash_valid) begin
      block_write_q <= '0;
      lookup_read_q <= '0;
      result_read_q <= '0;
    end else begin
      block_write_q <= block_write_q + TRACK_COUNT_WIDTH'(block_fire);
      lookup_read_q <= lookup_read_q + TRACK_COUNT_WIDTH'(lookup_fire || route_direct ||
                                                         early_fire);
      result_read_q <= result_read_q + TRACK_COUNT_WIDTH'(routed_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (block_fire) begin
      block_index_q[block_write_q[TRACK_INDEX_WIDTH-1:0]] <= ftq_fetch_index;
      block_start_q[block_write_q[TRACK_INDEX_WIDTH-1:0]] <= ftq_fetch_block.start_pc;
    end
    if (lookup_fire) begin
      block_end_q[lookup_slot]   <= fetch_ucache_lookup.block.end_pc;
      block_fault_q[lookup_slot] <= fetch_ucache_lookup.block.target_fault;
    end
  end

  // Expect one token per segment, the cache segment first
  assign result_remainder = fetch_ucache_result_accept && !ucache_fetch_result.block_done;
  assign result_decode = !fetch_ucache_result_accept || !ucache_fetch_result.block_done;
  assign token_fire = fetch_deliver_token_valid && deliver_fetch_token_ready;
  assign token_push_count = routed_fire ? (TRACK_COUNT_WIDTH'(fetch_ucache_result_accept)
                                           + TRACK_COUNT_WIDTH'(result_decode)) : '0;
  assign token_first.path = fetch_ucache_result_accept ? PATH_UOP_CACHE : PATH_DECODE;
  assign token_first.ftq_index = routed_index;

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
      token_write_q <= token_write_q + TRACK_INDEX_WIDTH'(token_push_count);
      token_read_q  <= token_read_q + TRACK_INDEX_WIDTH'(token_fire);
      token_count_q <= token_count_q + token_push_count - TRACK_COUNT_WIDTH'(token_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (routed_fire) begin
      token_expected_q[token_write_q] <= token_first;
    end
    if (routed_fire && result_remainder) begin
      token_expected_q[token_write_q+1'b1].path      <= PATH_DECODE;
      token_expected_q[token_write_q+1'b1].ftq_index <= routed_index;
    end
  end

  // Expect the decode segments in order
  assign segment_begins = align_fire && !squash_valid && segment_first_q;
  assign window_start_pc = fetch_align_window.base_pc
                           | PC_WIDTH'({fetch_align_window.start_halfword, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_read_q  <= '0;
      segment_write_q <= '0;
      segment_count_q <= '0;
      segment_first_q <= 1'b1;
    end else if (squash_valid) begin
      segment_read_q  <= '0;
      segment_write_q <= '0;
      segment_count_q <= '0;
      segment_first_q <= 1'b1;
    end else begin
      if (routed_fire && result_decode) begin
        segment_write_q <= segment_write_q + 1'b1;
      end
      if (segment_begins) begin
        segment_read_q <= segment_read_q + 1'b1;
      end
      segment_count_q <= segment_count_q + TRACK_COUNT_WIDTH'(routed_fire && result_decode)
                         - TRACK_COUNT_WIDTH'(segment_begins);
      if (align_fire) begin
        segment_first_q <= fetch_align_window.block_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (routed_fire && result_decode) begin
      segment_index_q[segment_write_q]     <= routed_index;
      segment_remainder_q[segment_write_q] <= result_remainder;
      segment_start_q[segment_write_q]     <= early_fire ? ftq_fetch_block.start_pc : result_start;
      segment_end_q[segment_write_q]       <= ucache_fetch_result.end_pc;
    end
    if (align_fire) begin
      window_index_q <= fetch_align_window.ftq_index;
    end
  end

  // Track the epoch and requests left waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q        <= '0;
      itlb_waiting_q <= 1'b0;
      l1i_waiting_q  <= 1'b0;
    end else begin
      epoch_q        <= epoch_q + epoch_t'(squash_valid);
      itlb_waiting_q <= ifu_itlb_req_valid && !itlb_ifu_req_ready;
      l1i_waiting_q  <= ifu_l1i_req_valid && !l1i_ifu_req_ready;
    end
  end

  // Track outstanding iTLB requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itlb_read_q  <= '0;
      itlb_write_q <= '0;
      itlb_count_q <= '0;
    end else begin
      if (itlb_fire) begin
        itlb_order_q[itlb_write_q] <= ifu_itlb_req_id;
        itlb_write_q <= itlb_write_q + 1'b1;
      end
      if (itlb_ifu_resp_valid) begin
        itlb_read_q <= itlb_read_q + 1'b1;
      end
      itlb_count_q <= itlb_count_q + TRACK_COUNT_WIDTH'(itlb_fire)
                      - TRACK_COUNT_WIDTH'(itlb_ifu_resp_valid);
    end
  end

  // Track outstanding L1I requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1i_read_q  <= '0;
      l1i_write_q <= '0;
      l1i_count_q <= '0;
    end else begin
      if (l1i_fire) begin
        l1i_order_q[l1i_write_q] <= ifu_l1i_req_id;
        l1i_write_q <= l1i_write_q + 1'b1;
      end
      if (l1i_ifu_resp_valid) begin
        l1i_read_q <= l1i_read_q + 1'b1;
      end
      l1i_count_q <= l1i_count_q + TRACK_COUNT_WIDTH'(l1i_fire)
                     - TRACK_COUNT_WIDTH'(l1i_ifu_resp_valid);
    end
  end

  // Track translations per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      translated_q <= '0;
    end else begin
      if (itlb_ifu_resp_valid && !itlb_ifu_resp_page_fault && !itlb_ifu_resp_access_fault) begin
        translated_q[itlb_response_slot] <= 1'b1;
        slot_ppn_q[itlb_response_slot]   <= itlb_ifu_resp_ppn;
      end
      if (l1i_fire) begin
        translated_q[l1i_request_slot] <= 1'b0;
      end
      if (itlb_fire) begin
        translated_q[itlb_request_slot] <= 1'b0;
        slot_vaddr_q[itlb_request_slot] <= ifu_itlb_req_vaddr;
        slot_epoch_q[itlb_request_slot] <= ifu_itlb_req_id[FETCH_ID_WIDTH-1:FETCH_SLOT_WIDTH];
      end
    end
  end

  // Track window order
  logic previous_cache_follows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_window_valid_q  <= 1'b0;
      previous_cache_follows_q <= 1'b0;
    end else if (squash_valid) begin
      previous_window_valid_q  <= 1'b0;
      previous_cache_follows_q <= 1'b0;
    end else if (align_fire) begin
      previous_window_valid_q  <= 1'b1;
      previous_cache_follows_q <= fetch_align_window.cache_follows;
      previous_window_q <= fetch_align_window.base_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
    end
  end

  // Track whether a block was routed since the last squash
  logic routed_since_squash_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      routed_since_squash_q <= 1'b0;
    end else if (squash_valid) begin
      routed_since_squash_q <= 1'b0;
    end else if (routed_fire) begin
      routed_since_squash_q <= 1'b1;
    end
  end

  // Quiet in reset
  // verilator lint_off SYNCASYNCNET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(fetch_ftq_ready || fetch_deliver_token_valid
                   || ifu_itlb_req_valid || ifu_l1i_req_valid || fetch_align_valid
                   || fetch_ucache_lookup_valid || fetch_ucache_result_ready
                   || fetch_ucache_result_accept));
  // verilator lint_on SYNCASYNCNET

  // No unknown handshake bits
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fetch_ftq_ready,
        fetch_deliver_token_valid,
        ifu_itlb_req_valid,
        ifu_l1i_req_valid,
        fetch_align_valid,
        fetch_ucache_lookup_valid,
        fetch_ucache_result_ready,
        fetch_ucache_result_accept
      }
  ));

  a_known_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        squash.valid,
        ftq_fetch_queue_valid,
        ftq_fetch_bypass_open,
        bpu_fetch_write_valid_p3,
        deliver_fetch_token_ready,
        itlb_ifu_req_ready,
        itlb_ifu_resp_valid,
        l1i_ifu_req_ready,
        l1i_ifu_resp_valid,
        align_fetch_ready,
        ucache_fetch_lookup_ready,
        ucache_fetch_result_valid
      }
  ));

  // Requests stay valid and stable until taken, squash or not
  a_itlb_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ifu_itlb_req_valid && !itlb_ifu_req_ready |=> ifu_itlb_req_valid
                   && $stable(
      ifu_itlb_req_vaddr
  ) && $stable(
      ifu_itlb_req_id
  ));

  a_l1i_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ifu_l1i_req_valid && !l1i_ifu_req_ready |=> ifu_l1i_req_valid
                   && $stable(
      ifu_l1i_req_paddr
  ) && $stable(
      ifu_l1i_req_id
  ));

  // A request shown for the first time belongs to the current path
  a_itlb_request_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ifu_itlb_req_valid && !itlb_waiting_q
                   |-> ifu_itlb_req_id[FETCH_ID_WIDTH-1:FETCH_SLOT_WIDTH] == epoch_q);

  a_l1i_request_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ifu_l1i_req_valid && !l1i_waiting_q
                   |-> ifu_l1i_req_id[FETCH_ID_WIDTH-1:FETCH_SLOT_WIDTH] == epoch_q);

  a_itlb_vaddr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ifu_itlb_req_valid |-> ifu_itlb_req_vaddr[WINDOW_OFFSET_WIDTH-1:0] == '0);

  // Responses return in request order
  a_itlb_response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   itlb_ifu_resp_valid |-> (itlb_count_q != '0)
                   && (itlb_ifu_resp_id == itlb_order_q[itlb_read_q]));

  a_l1i_response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   l1i_ifu_resp_valid |-> (l1i_count_q != '0)
                   && (l1i_ifu_resp_id == l1i_order_q[l1i_read_q]));

  // L1I requests follow their own translation
  a_l1i_after_translation :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ifu_l1i_req_valid |-> translated_q[l1i_request_slot]
                   && (ifu_l1i_req_id[FETCH_ID_WIDTH-1:FETCH_SLOT_WIDTH]
                       == slot_epoch_q[l1i_request_slot])
                   && (ifu_l1i_req_paddr == {slot_ppn_q[l1i_request_slot],
                       slot_vaddr_q[l1i_request_slot][PAGE_OFFSET_WIDTH-1:0]}));

  // Every outstanding request has a slot, and the reserved slot stays free
  a_outstanding_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
                   TRACK_COUNT_WIDTH'(itlb_count_q + l1i_count_q)
                   <= TRACK_COUNT_WIDTH'(slot_occupancy));

  a_slots_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_occupancy <= (FETCH_SLOT_WIDTH + 1)'(FETCH_SLOTS));

  // The reserved slot is taken only in safe state, or by a request shown before the level fell
  a_reserved_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   buffer_alloc_valid && slot_occupancy >= (FETCH_SLOT_WIDTH + 1)'(NORMAL_SLOTS)
                   |-> buffer_safe_state || itlb_shown);

  c_reserved_slot_used :
  cover property (@(posedge clk) disable iff (!rst_n)
                  buffer_alloc_valid && slot_occupancy == (FETCH_SLOT_WIDTH + 1)'(NORMAL_SLOTS));

  // Safe state: no new lookup, blocks routed without a result, one window at a time
  a_safe_no_new_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   safety_fetch_safe_state && fetch_ucache_lookup_valid |->
                   $past(
      fetch_ucache_lookup_valid && !ucache_fetch_lookup_ready
  ));

  a_direct_route_unlooked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   route_direct |-> safety_fetch_safe_state && !squash_valid && lookup_pending
                   && !result_pending && !fetch_ucache_result_accept);

  a_safe_one_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   buffer_alloc_valid && buffer_safe_state && !itlb_shown && !squash_valid
                   |-> buffer_head == buffer_tail && !fetch_align_valid);

  // Idle from flops: nothing of the current path left before the aligner
  a_idle_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_ftq_idle == (flight_count == '0 && segment_count == '0
                   && buffer_head == buffer_tail));

  a_idle_after_squash :
  assert property (@(posedge clk) disable iff (!rst_n) squash_valid |=> fetch_ftq_idle);

  c_safe_direct_route :
  cover property (@(posedge clk) disable iff (!rst_n) route_direct);

  // Aligner handshake
  a_align_window_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_align_valid && !align_fetch_ready && !squash_valid |=> fetch_align_valid
                   && $stable(
      fetch_align_window
  ));

  a_align_window_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_align_valid |-> (fetch_align_window.base_pc[WINDOW_OFFSET_WIDTH-1:0] == '0)
                   && (fetch_align_window.end_halfword <= FULL_WINDOW)
                   && (HALFWORD_COUNT_WIDTH'(fetch_align_window.start_halfword)
                       < fetch_align_window.end_halfword)
                   && (!fetch_align_window.continues || (fetch_align_window.start_halfword == '0))
                   && (fetch_align_window.block_last
                       || (fetch_align_window.end_halfword == FULL_WINDOW)));

  // Track the window after the last delivery squash to a window's last halfword
  logic                                    last_straddle_valid_q;
  logic [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0] last_straddle_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_straddle_valid_q <= 1'b0;
    end else if (squash_valid && !squash.from_backend &&
                 (&squash.target[WINDOW_OFFSET_WIDTH-1:1])) begin
      last_straddle_valid_q <= 1'b1;
      last_straddle_next_q  <= squash.target[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1;
    end
  end

  a_cache_follows_not_refetched :
  assert property (@(posedge clk) disable iff (!rst_n)
                   segment_push && segment_cache_follows
                   |-> !(last_straddle_valid_q && (segment_end_window == last_straddle_next_q)));

  a_cache_follows_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_align_valid && fetch_align_window.cache_follows
                   |-> fetch_align_window.block_last
                   && (fetch_align_window.end_halfword == FULL_WINDOW));

  a_cache_follows_no_join :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_align_valid && fetch_align_window.continues && segment_first_q
                   |-> !previous_cache_follows_q);

  a_cache_follows_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   segment_push && segment_cache_follows
                   |-> routed_since_squash_q && (result_fire || early_fire)
                   && ucache_fetch_result.next_base_line);

  a_align_continues_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_align_valid && fetch_align_window.continues |-> previous_window_valid_q
                   && (fetch_align_window.base_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH]
                       == previous_window_q + 1'b1));

  // Lookups: every accepted block in order, held until taken unless squashed
  a_lookup_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_ucache_lookup_valid |-> lookup_pending
                   && (fetch_ucache_lookup.ftq_index == block_index_q[lookup_slot])
                   && (fetch_ucache_lookup.pc == block_start_q[lookup_slot])
                   && (fetch_ucache_lookup.block.start_pc == fetch_ucache_lookup.pc));

  a_lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_ucache_lookup_valid && !ucache_fetch_lookup_ready && !squash_valid
                   |=> squash_valid || (fetch_ucache_lookup_valid && $stable(
      fetch_ucache_lookup
  )));

  a_lookup_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_ucache_lookup_valid |-> (fetch_ucache_lookup.block.end_pc
                                                  > fetch_ucache_lookup.pc)
                   && (fetch_ucache_lookup.block.end_pc
                       <= fetch_ucache_lookup.pc + PC_WIDTH'(WINDOW_BYTES)));

  a_lookup_quiet_in_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
                   squash_valid |-> !fetch_ucache_lookup_valid && !fetch_ucache_result_accept);

  // Results: only for outstanding lookups, held until taken unless squashed
  a_result_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ucache_fetch_result_valid && !squash_valid |-> result_pending);

  a_result_ready_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_ucache_result_ready |-> result_pending);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ucache_fetch_result_valid && !fetch_ucache_result_ready && !squash_valid
                   |=> squash_valid || (ucache_fetch_result_valid && $stable(
      ucache_fetch_result
  )));

  a_result_hit_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ucache_fetch_result_valid && ucache_fetch_result.hit && !squash_valid
                   |-> ((ucache_fetch_result.lookup_pc == result_start)
                        || (ucache_fetch_result.lookup_pc == window_base(
      result_start
  ) + PC_WIDTH'(2))) && (ucache_fetch_result.end_pc > ucache_fetch_result.lookup_pc) &&
      (ucache_fetch_result.end_pc <= result_end + PC_WIDTH'(2)) &&
      (ucache_fetch_result.block_done == (ucache_fetch_result.end_pc >= result_end)));

  // Accept only a hit that the router takes, never for a target-fault block
  a_accept_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_ucache_result_accept |-> (early_fire || (ucache_fetch_result_valid
                   && fetch_ucache_result_ready)) && ucache_fetch_result.hit
                   && (routed_fault == TARGET_FAULT_NONE));

  // Route early only the block that arrives through the write bypass while nothing is in flight,
  // with its own fields as P3 wrote them
  a_early_first_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   early_fire |-> ucache_fetch_early_ready && block_fire && !lookup_pending
                   && !result_pending && !fetch_ucache_early_drop && !safety_fetch_safe_state
                   && bypass_shown
                   && (fetch_ucache_early_block.pc == ftq_fetch_block.start_pc)
                   && (fetch_ucache_early_block.block == bpu_fetch_block_p3)
                   && (fetch_ucache_early_block.ftq_index == ftq_fetch_index));

  // The router's checked end of that block lies within 32 bytes after its start
  a_early_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   early_fire |-> (early_end_pc > fetch_ucache_early_block.pc)
                   && (early_end_pc <= fetch_ucache_early_block.pc + PC_WIDTH'(WINDOW_BYTES)));

  a_early_drop_on_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_ucache_early_drop |-> block_fire && !fetch_ucache_early_take);

  a_early_result_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   early_fire && ucache_fetch_result.hit
                   |-> ((ucache_fetch_result.lookup_pc == ftq_fetch_block.start_pc)
                        || (ucache_fetch_result.lookup_pc == window_base(
      ftq_fetch_block.start_pc
  ) + PC_WIDTH'(2))) && (ucache_fetch_result.end_pc > ucache_fetch_result.lookup_pc) &&
      (ucache_fetch_result.end_pc <= early_end_pc + PC_WIDTH'(2)) &&
      (ucache_fetch_result.block_done == (ucache_fetch_result.end_pc >= early_end_pc)));

  c_early_route :
  cover property (@(posedge clk) disable iff (!rst_n) early_fire && fetch_ucache_result_accept);

  // Token handshake
  a_token_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_deliver_token_valid && !deliver_fetch_token_ready && !squash_valid
                   |=> fetch_deliver_token_valid && $stable(
      fetch_deliver_token
  ));

  // One token per segment, in the order the results were routed
  a_token_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_deliver_token_valid |-> (token_count_q != '0)
                   && (fetch_deliver_token == token_expected_q[token_read_q]));

  // Decode segments reach the aligner in order, a remainder from the cache's end
  a_segment_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   segment_begins |-> (segment_count_q != '0)
                   && (fetch_align_window.ftq_index == segment_index_q[segment_read_q]));

  a_segment_windows_one_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   align_fire && !squash_valid && !segment_first_q
                   |-> fetch_align_window.continues && (fetch_align_window.ftq_index == window_index_q));

  a_remainder_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   segment_begins && segment_remainder_q[segment_read_q]
                   |-> (window_start_pc == segment_end_q[segment_read_q])
                   && !fetch_align_window.continues && !fetch_align_window.retry);

  a_decode_segment_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   segment_begins && !segment_remainder_q[segment_read_q]
                   |-> (window_start_pc == segment_start_q[segment_read_q])
                   || ((window_start_pc == segment_start_q[segment_read_q] + PC_WIDTH'(2))
                       && !fetch_align_window.continues));

endmodule
