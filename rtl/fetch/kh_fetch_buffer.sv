// Fetch buffer and L1I requests

module kh_fetch_buffer
  import kh_pkg::*;
#(
    parameter int unsigned RESERVED_SLOTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic squash_valid,

    // Safe state opens the reserved slots and fetches one window at a time
    input  logic route_buffer_safe_state,
    output logic buffer_route_empty_next,

    // Slot allocation
    input  logic                               route_buffer_alloc_valid,
    input  logic                               route_buffer_alloc_translate,
    input  fetch_window_t                      route_buffer_alloc_window,
    output logic                               buffer_route_credit,
    output logic          [FETCH_ID_WIDTH-1:0] buffer_route_alloc_id,

    // iTLB responses
    input logic                      itlb_ifu_resp_valid,
    input logic [FETCH_ID_WIDTH-1:0] itlb_ifu_resp_id,
    input logic [     PPN_WIDTH-1:0] itlb_ifu_resp_ppn,
    input logic                      itlb_ifu_resp_page_fault,
    input logic                      itlb_ifu_resp_access_fault,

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

  localparam int unsigned SLOT_POINTER_WIDTH = FETCH_SLOT_WIDTH + 1;
  localparam int unsigned SLOT_COUNT_WIDTH = FETCH_SLOT_WIDTH + 1;
  localparam int unsigned NORMAL_SLOTS = FETCH_SLOTS - RESERVED_SLOTS;

  // Slot states
  typedef enum logic [1:0] {
    SLOT_READY       = 2'd0,
    SLOT_TRANSLATING = 2'd1,
    SLOT_QUEUED      = 2'd2,
    SLOT_FETCHING    = 2'd3
  } slot_state_e;

  typedef logic [FETCH_SLOT_WIDTH-1:0] slot_index_t;
  typedef logic [FETCH_EPOCH_WIDTH-1:0] epoch_t;
  typedef logic [SLOT_POINTER_WIDTH-1:0] slot_pointer_t;

  // Ring pointers
  slot_pointer_t                        reclaim_q;
  slot_pointer_t                        head_q;
  slot_pointer_t                        tail_q;
  slot_index_t                          reclaim_slot;
  slot_index_t                          head_slot;
  slot_index_t                          tail_slot;
  logic          [SLOT_COUNT_WIDTH-1:0] slot_occupancy;
  logic                                 reclaim_advance;
  logic                                 align_pop;
  epoch_t                               epoch_q;

  // Slot contents
  slot_state_e                          slot_state_q        [FETCH_SLOTS];
  logic          [     FETCH_SLOTS-1:0] slot_squashed_q;
  epoch_t                               slot_epoch_q        [FETCH_SLOTS];
  fetch_window_t                        slot_window_q       [FETCH_SLOTS];
  logic          [       PPN_WIDTH-1:0] slot_ppn_q          [FETCH_SLOTS];

  // Registered iTLB response
  logic                                 itlb_valid_q;
  logic          [  FETCH_ID_WIDTH-1:0] itlb_id_q;
  logic          [       PPN_WIDTH-1:0] itlb_ppn_q;
  logic                                 itlb_page_fault_q;
  logic                                 itlb_access_fault_q;
  slot_index_t                          itlb_slot;
  logic                                 itlb_hit;
  logic                                 itlb_live;
  logic                                 itlb_translated;

  // Registered L1I response
  logic                                 l1i_valid_q;
  logic          [  FETCH_ID_WIDTH-1:0] l1i_id_q;
  logic          [     WINDOW_BITS-1:0] l1i_data_q;
  l1i_status_e   [     CHUNK_COUNT-1:0] l1i_status_q;
  logic                                 l1i_access_fault_q;
  slot_index_t                          l1i_slot;
  logic                                 l1i_hit;
  logic                                 l1i_live;

  // L1I request queue
  slot_index_t                          l1i_queue_q         [FETCH_SLOTS];
  slot_index_t                          l1i_read_q;
  slot_index_t                          l1i_write_q;
  logic          [SLOT_COUNT_WIDTH-1:0] l1i_count_q;
  logic                                 l1i_queue_empty;
  logic                                 l1i_bypass;
  logic                                 l1i_fire;
  logic                                 l1i_push;
  logic                                 l1i_pop;
  logic                                 l1i_keep;
  slot_index_t                          l1i_head_slot;
  slot_index_t                          l1i_request_slot;
  logic          [       PPN_WIDTH-1:0] l1i_request_ppn;
  slot_index_t                          l1i_read_next;
  logic          [SLOT_COUNT_WIDTH-1:0] l1i_count_next;

  assign reclaim_slot = reclaim_q[FETCH_SLOT_WIDTH-1:0];
  assign head_slot = head_q[FETCH_SLOT_WIDTH-1:0];
  assign tail_slot = tail_q[FETCH_SLOT_WIDTH-1:0];

  // Grant slots up to the normal limit
  // The reserved slot is a credit, not a fixed index: normal fetch stops at
  // NORMAL_SLOTS occupied slots and the ring has room for one more.
  assign slot_occupancy = tail_q - reclaim_q;
  assign buffer_route_credit = route_buffer_safe_state ?
      (slot_occupancy < SLOT_COUNT_WIDTH'(FETCH_SLOTS) && head_q == tail_q) :
      slot_occupancy < SLOT_COUNT_WIDTH'(NORMAL_SLOTS);
  assign buffer_route_alloc_id = {epoch_q, tail_slot};

  // Register the responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itlb_valid_q <= 1'b0;
      l1i_valid_q  <= 1'b0;
    end else begin
      itlb_valid_q <= itlb_ifu_resp_valid;
      l1i_valid_q  <= l1i_ifu_resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (itlb_ifu_resp_valid) begin
      itlb_id_q           <= itlb_ifu_resp_id;
      itlb_ppn_q          <= itlb_ifu_resp_ppn;
      itlb_page_fault_q   <= itlb_ifu_resp_page_fault;
      itlb_access_fault_q <= itlb_ifu_resp_access_fault;
    end
    if (l1i_ifu_resp_valid) begin
      l1i_id_q           <= l1i_ifu_resp_id;
      l1i_data_q         <= l1i_ifu_resp_data;
      l1i_status_q       <= l1i_ifu_resp_status;
      l1i_access_fault_q <= l1i_ifu_resp_access_fault;
    end
  end

  // Match the responses to their slots
  // A response of a squashed slot or of an old epoch is dropped. The squashed
  // flag alone is exact, because the epoch can wrap while a slot waits.
  assign itlb_slot = itlb_id_q[FETCH_SLOT_WIDTH-1:0];
  assign itlb_hit = itlb_valid_q && (slot_state_q[itlb_slot] == SLOT_TRANSLATING);
  assign itlb_live = !slot_squashed_q[itlb_slot]
                     && (itlb_id_q[FETCH_ID_WIDTH-1:FETCH_SLOT_WIDTH] == epoch_q);
  assign itlb_translated = itlb_hit && itlb_live && !itlb_page_fault_q && !itlb_access_fault_q;

  assign l1i_slot = l1i_id_q[FETCH_SLOT_WIDTH-1:0];
  assign l1i_hit = l1i_valid_q && (slot_state_q[l1i_slot] == SLOT_FETCHING);
  assign l1i_live = !slot_squashed_q[l1i_slot]
                    && (l1i_id_q[FETCH_ID_WIDTH-1:FETCH_SLOT_WIDTH] == epoch_q);

  // Choose the L1I request
  // An empty queue passes a fresh translation straight to the port, which keeps
  // a slot's life short enough for one window a cycle.
  assign l1i_queue_empty = l1i_count_q == '0;
  assign l1i_bypass = l1i_queue_empty && itlb_translated;
  assign l1i_head_slot = l1i_queue_q[l1i_read_q];
  assign l1i_request_slot = l1i_queue_empty ? itlb_slot : l1i_head_slot;
  assign l1i_request_ppn = l1i_queue_empty ? itlb_ppn_q : slot_ppn_q[l1i_request_slot];

  assign ifu_l1i_req_valid = !l1i_queue_empty || l1i_bypass;
  assign ifu_l1i_req_paddr = {
    l1i_request_ppn,
    slot_window_q[l1i_request_slot].base_pc[PAGE_OFFSET_WIDTH-1:WINDOW_OFFSET_WIDTH],
    {WINDOW_OFFSET_WIDTH{1'b0}}
  };
  assign ifu_l1i_req_id = {slot_epoch_q[l1i_request_slot], l1i_request_slot};

  // Queue a translation that did not leave at once
  // On a squash only a request already shown on the port stays, because a
  // valid request is never withdrawn.
  assign l1i_fire = ifu_l1i_req_valid && l1i_ifu_req_ready;
  assign l1i_pop = l1i_fire && !l1i_queue_empty;
  assign l1i_push = itlb_translated && !(l1i_bypass && l1i_ifu_req_ready)
                    && (!squash_valid || l1i_bypass);
  assign l1i_keep = ifu_l1i_req_valid && !l1i_ifu_req_ready;

  always_comb begin
    l1i_read_next  = l1i_read_q + FETCH_SLOT_WIDTH'(l1i_pop);
    l1i_count_next = l1i_count_q + SLOT_COUNT_WIDTH'(l1i_push) - SLOT_COUNT_WIDTH'(l1i_pop);
    if (squash_valid) begin
      l1i_count_next = SLOT_COUNT_WIDTH'(l1i_keep);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1i_read_q  <= '0;
      l1i_write_q <= '0;
      l1i_count_q <= '0;
    end else begin
      l1i_read_q  <= l1i_read_next;
      l1i_count_q <= l1i_count_next;
      if (squash_valid) begin
        l1i_write_q <= l1i_read_next + FETCH_SLOT_WIDTH'(l1i_keep);
      end else if (l1i_push) begin
        l1i_write_q <= l1i_write_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l1i_push) begin
      l1i_queue_q[l1i_write_q] <= itlb_slot;
    end
  end

  // Hand the head window to the aligner
  assign fetch_align_valid = (head_q != tail_q) && (slot_state_q[head_slot] == SLOT_READY);
  assign fetch_align_window = slot_window_q[head_slot];
  assign align_pop = fetch_align_valid && align_fetch_ready;

  // Free slots in ring order
  // A squashed slot is freed once nothing is pending on it. It waits for older
  // squashed slots, at most one slot is freed a cycle.
  assign reclaim_advance = (reclaim_q != head_q) ? (slot_state_q[reclaim_slot] == SLOT_READY)
                                                 : align_pop;

  // Tell the router whether a live window will remain; the squash empties the live range
  assign buffer_route_empty_next = squash_valid ||
      (tail_q + SLOT_POINTER_WIDTH'(route_buffer_alloc_valid) ==
       head_q + SLOT_POINTER_WIDTH'(align_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_q <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      epoch_q   <= '0;
    end else begin
      reclaim_q <= reclaim_q + SLOT_POINTER_WIDTH'(reclaim_advance);
      tail_q    <= tail_q + SLOT_POINTER_WIDTH'(route_buffer_alloc_valid);
      if (squash_valid) begin
        head_q  <= tail_q + SLOT_POINTER_WIDTH'(route_buffer_alloc_valid);
        epoch_q <= epoch_q + 1'b1;
      end else begin
        head_q <= head_q + SLOT_POINTER_WIDTH'(align_pop);
      end
    end
  end

  // Slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
        slot_state_q[slot] <= SLOT_READY;
      end
      slot_squashed_q <= '0;
    end else begin
      for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
        // Allocate
        if (route_buffer_alloc_valid && (tail_slot == slot_index_t'(slot))) begin
          slot_state_q[slot]    <= route_buffer_alloc_translate ? SLOT_TRANSLATING : SLOT_READY;
          slot_squashed_q[slot] <= squash_valid;
        end else if (squash_valid) begin
          slot_squashed_q[slot] <= 1'b1;
        end

        // Take the translation
        if (itlb_hit && (itlb_slot == slot_index_t'(slot))) begin
          if (l1i_bypass && l1i_ifu_req_ready) begin
            slot_state_q[slot] <= SLOT_FETCHING;
          end else if (l1i_push) begin
            slot_state_q[slot] <= SLOT_QUEUED;
          end else begin
            slot_state_q[slot] <= SLOT_READY;
          end
        end

        // Send the queued request, or drop it on a squash
        if ((slot_state_q[slot] == SLOT_QUEUED) && !l1i_queue_empty) begin
          if (l1i_pop && (l1i_head_slot == slot_index_t'(slot))) begin
            slot_state_q[slot] <= SLOT_FETCHING;
          end else if (squash_valid && !(l1i_keep && (l1i_head_slot == slot_index_t'(slot)))) begin
            slot_state_q[slot] <= SLOT_READY;
          end
        end

        // Take the line
        if (l1i_hit && (l1i_slot == slot_index_t'(slot))) begin
          slot_state_q[slot] <= SLOT_READY;
        end
      end
    end
  end

  // Slot payload
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
      if (route_buffer_alloc_valid && (tail_slot == slot_index_t'(slot))) begin
        slot_window_q[slot] <= route_buffer_alloc_window;
        slot_epoch_q[slot]  <= epoch_q;
      end

      if (itlb_hit && (itlb_slot == slot_index_t'(slot))) begin
        slot_ppn_q[slot]                 <= itlb_ppn_q;
        slot_window_q[slot].page_fault   <= itlb_page_fault_q;
        slot_window_q[slot].access_fault <= itlb_access_fault_q;
      end

      if (l1i_hit && l1i_live && (l1i_slot == slot_index_t'(slot))) begin
        slot_window_q[slot].data         <= l1i_data_q;
        slot_window_q[slot].chunk_status <= l1i_status_q;
        slot_window_q[slot].access_fault <= l1i_access_fault_q;
      end
    end
  end

endmodule
