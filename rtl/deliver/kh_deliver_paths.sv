// Delivery path queues

module kh_deliver_paths
  import kh_pkg::*;
#(
    parameter  int unsigned DECODE_QUEUE_DEPTH        = 8,
    parameter  int unsigned CACHE_QUEUE_DEPTH         = 24,
    parameter  int unsigned ORDER_QUEUE_DEPTH         = 16,
    parameter  int unsigned MERGE_SEGMENTS            = 4,
    localparam int unsigned DECODE_POINTER_WIDTH      = $clog2(DECODE_QUEUE_DEPTH),
    localparam int unsigned DECODE_COUNT_WIDTH        = $clog2(DECODE_QUEUE_DEPTH + 1),
    localparam int unsigned CACHE_POINTER_WIDTH       = $clog2(CACHE_QUEUE_DEPTH),
    localparam int unsigned CACHE_COUNT_WIDTH         = $clog2(CACHE_QUEUE_DEPTH + 1),
    localparam int unsigned ORDER_COUNT_WIDTH         = $clog2(ORDER_QUEUE_DEPTH + 1),
    localparam int unsigned LANE_COUNT_WIDTH          = $clog2(RENAME_WIDTH + 1),
    localparam int unsigned MERGE_SEGMENT_COUNT_WIDTH = $clog2(MERGE_SEGMENTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Delivery state
    input logic squash_valid,
    input logic active,
    input logic input_accept,
    input logic skip_shape,
    input logic skip_shift,

    // Inputs of both paths
    input  logic           fetch_deliver_token_valid,
    input  segment_token_t fetch_deliver_token,
    output logic           deliver_fetch_token_ready,

    input  logic        [DECODE_WIDTH-1:0] decode_deliver_valid,
    input  decode_uop_t [DECODE_WIDTH-1:0] decode_deliver_uop,
    output logic                           deliver_decode_ready,

    input  logic        [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid,
    input  decode_uop_t [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop,
    output logic                                   deliver_ucache_ready,

    // Decode path queue
    output decode_uop_t [  DECODE_QUEUE_DEPTH-1:0] decode_queue_q,
    output logic        [DECODE_POINTER_WIDTH-1:0] decode_head_q,
    output logic        [  DECODE_COUNT_WIDTH-1:0] decode_count_q,
    input  logic        [    LANE_COUNT_WIDTH-1:0] decode_pop_count,

    // Micro-op cache path queue
    output logic [CACHE_QUEUE_DEPTH-1:0]                          cache_segment_last_q,
    output logic [CACHE_QUEUE_DEPTH-1:0][           PC_WIDTH-1:0] cache_next_pc_q,
    output uop_t [CACHE_QUEUE_DEPTH-1:0]                          cache_uop_q,
    output logic [     RENAME_WIDTH-1:0][CACHE_POINTER_WIDTH-1:0] cache_window_q,
    output logic [CACHE_COUNT_WIDTH-1:0]                          cache_count_q,
    input  logic [ LANE_COUNT_WIDTH-1:0]                          cache_pop_count,

    // Segment order queue
    output logic [           MERGE_SEGMENTS-1:0] order_cache_q,
    output logic [        ORDER_COUNT_WIDTH-1:0] order_count_q,
    input  logic [MERGE_SEGMENT_COUNT_WIDTH-1:0] order_pop_count
);

  localparam int unsigned ORDER_POINTER_WIDTH = $clog2(ORDER_QUEUE_DEPTH);
  localparam int unsigned DECODE_LANE_INDEX_WIDTH = $clog2(DECODE_WIDTH);
  localparam int unsigned DECODE_LANE_COUNT_WIDTH = $clog2(DECODE_WIDTH + 1);
  localparam int unsigned CACHE_LANE_INDEX_WIDTH = $clog2(UOP_CACHE_PATH_WIDTH);
  localparam int unsigned CACHE_LANE_COUNT_WIDTH = $clog2(UOP_CACHE_PATH_WIDTH + 1);
  localparam int unsigned DECODE_SUM_WIDTH =
      $clog2(DECODE_QUEUE_DEPTH + DECODE_WIDTH + RENAME_WIDTH + 1);

  // Queue pointer steps, depths need not be powers of two
  function automatic logic [DECODE_POINTER_WIDTH-1:0] decode_pointer_add(
      input logic [DECODE_POINTER_WIDTH-1:0] pointer, input int unsigned step);
    return DECODE_POINTER_WIDTH'(ring_add(int'(pointer), step, DECODE_QUEUE_DEPTH));
  endfunction

  function automatic logic [CACHE_POINTER_WIDTH-1:0] cache_pointer_add(
      input logic [CACHE_POINTER_WIDTH-1:0] pointer, input int unsigned step);
    return CACHE_POINTER_WIDTH'(ring_add(int'(pointer), step, CACHE_QUEUE_DEPTH));
  endfunction

  function automatic logic [ORDER_POINTER_WIDTH-1:0] order_pointer_add(
      input logic [ORDER_POINTER_WIDTH-1:0] pointer, input int unsigned step);
    return ORDER_POINTER_WIDTH'(ring_add(int'(pointer), step, ORDER_QUEUE_DEPTH));
  endfunction

  // Decode path queue
  logic [DECODE_POINTER_WIDTH-1:0] decode_tail_q;
  logic decode_write;
  logic [DECODE_LANE_COUNT_WIDTH-1:0] decode_write_count;
  logic [DECODE_QUEUE_DEPTH-1:0] decode_entry_write;
  logic [DECODE_QUEUE_DEPTH-1:0][DECODE_LANE_INDEX_WIDTH-1:0] decode_entry_lane;

  assign decode_write = deliver_decode_ready & decode_deliver_valid[0] & input_accept;

  // Count the lanes, contiguous from lane 0
  always_comb begin
    decode_write_count = '0;
    for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
      decode_write_count += DECODE_LANE_COUNT_WIDTH'(decode_deliver_valid[lane]);
    end
  end

  // Pick the lane for each entry
  always_comb begin
    decode_entry_write = '0;
    decode_entry_lane  = '0;
    for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
      if (decode_write && decode_deliver_valid[lane]) begin
        decode_entry_write[decode_pointer_add(decode_tail_q, lane)] = 1'b1;
        decode_entry_lane[decode_pointer_add(decode_tail_q, lane)] = DECODE_LANE_INDEX_WIDTH'(lane);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DECODE_QUEUE_DEPTH; entry++) begin
      if (decode_entry_write[entry]) begin
        decode_queue_q[entry] <= decode_deliver_uop[decode_entry_lane[entry]];
      end
    end
  end

  kh_queue_pointers #(
      .DEPTH           (DECODE_QUEUE_DEPTH),
      .PUSH_COUNT_WIDTH(DECODE_LANE_COUNT_WIDTH),
      .POP_COUNT_WIDTH (LANE_COUNT_WIDTH)
  ) u_decode_pointers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (squash_valid),
      .push      (decode_write),
      .push_count(decode_write_count),
      .pop_count (decode_pop_count),
      .head      (decode_head_q),
      .tail      (decode_tail_q),
      .count     (decode_count_q)
  );

  // Ready from a flop, loaded with the room for a group that this cycle's push, pop and squash
  // leave. The flop is cleared by reset as active is, and active is high after every later edge,
  // so ready equals active with room for a group in every cycle.
  logic [DECODE_SUM_WIDTH-1:0] decode_filled;
  logic [RENAME_WIDTH:0] decode_ready_after_pop;
  logic decode_ready_next;
  logic decode_ready_q;

  assign decode_filled = DECODE_SUM_WIDTH'(decode_count_q) +
      (decode_write ? DECODE_SUM_WIDTH'(decode_write_count) : '0);

  // Find the room for every pop count
  always_comb begin
    for (int pop = 0; pop <= RENAME_WIDTH; pop++) begin
      decode_ready_after_pop[pop] =
          decode_filled <= DECODE_SUM_WIDTH'(DECODE_QUEUE_DEPTH - DECODE_WIDTH + pop);
    end
  end

  // Pick the pop count, a squash empties the queue
  always_comb begin
    decode_ready_next = decode_ready_after_pop[0];
    for (int pop = 1; pop <= RENAME_WIDTH; pop++) begin
      if (decode_pop_count == LANE_COUNT_WIDTH'(pop)) begin
        decode_ready_next = decode_ready_after_pop[pop];
      end
    end
    if (squash_valid) begin
      decode_ready_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_ready_q <= 1'b0;
    end else begin
      decode_ready_q <= decode_ready_next;
    end
  end

  assign deliver_decode_ready = decode_ready_q;

  // Micro-op cache path queue, by field
  logic [CACHE_POINTER_WIDTH-1:0] cache_head_q;
  logic [CACHE_POINTER_WIDTH-1:0] cache_tail_q;
  logic cache_write;
  logic [CACHE_LANE_COUNT_WIDTH-1:0] cache_write_count;
  logic [CACHE_QUEUE_DEPTH-1:0] cache_entry_write;
  logic [CACHE_QUEUE_DEPTH-1:0][CACHE_LANE_INDEX_WIDTH-1:0] cache_entry_lane;

  assign cache_write = deliver_ucache_ready & ucache_deliver_valid[0] & input_accept &
      (~skip_shape | skip_shift);

  // The cache path never carries a refetch or a segment_end_only lane
  logic unused_cache_flags;

  always_comb begin
    unused_cache_flags = 1'b0;
    for (int lane = 0; lane < UOP_CACHE_PATH_WIDTH; lane++) begin
      unused_cache_flags ^= ucache_deliver_uop[lane].refetch
          ^ ucache_deliver_uop[lane].segment_end_only;
    end
  end

  // Count the lanes, contiguous from lane 0, less those that a skip takes
  always_comb begin
    cache_write_count = '0;
    for (int lane = 0; lane < UOP_CACHE_PATH_WIDTH; lane++) begin
      if (!skip_shift || lane >= RENAME_WIDTH) begin
        cache_write_count += CACHE_LANE_COUNT_WIDTH'(ucache_deliver_valid[lane]);
      end
    end
  end

  // Load the 12 entries at the tail in every cycle with room for a transfer, whatever the lanes,
  // skip and squash, so that no input reaches the wide entry enables. Only cache_write moves the
  // tail, and ready leaves these entries free, so an entry that is not taken stays free. A skip
  // that keeps lanes from lane 6 puts them at the tail.
  always_comb begin
    cache_entry_write = '0;
    cache_entry_lane  = '0;
    for (int slot = 0; slot < UOP_CACHE_PATH_WIDTH; slot++) begin
      if (deliver_ucache_ready) begin
        cache_entry_write[cache_pointer_add(cache_tail_q, slot)] = 1'b1;
        cache_entry_lane[cache_pointer_add(cache_tail_q, slot)] =
            (skip_shift && slot < RENAME_WIDTH) ? CACHE_LANE_INDEX_WIDTH'(slot + RENAME_WIDTH) :
                                                  CACHE_LANE_INDEX_WIDTH'(slot);
      end
    end
  end

  // Write each entry from its lane. The lane test always passes, and shows synthesis that the
  // read stays within the 12 lanes.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < CACHE_QUEUE_DEPTH; entry++) begin
      if (cache_entry_write[entry]) begin
        if (cache_entry_lane[entry] < CACHE_LANE_INDEX_WIDTH'(UOP_CACHE_PATH_WIDTH)) begin
          cache_segment_last_q[entry] <= ucache_deliver_uop[cache_entry_lane[entry]].segment_last;
          cache_next_pc_q[entry] <= ucache_deliver_uop[cache_entry_lane[entry]].next_pc;
          cache_uop_q[entry] <= ucache_deliver_uop[cache_entry_lane[entry]].uop;
        end
      end
    end
  end

  kh_queue_pointers #(
      .DEPTH           (CACHE_QUEUE_DEPTH),
      .PUSH_COUNT_WIDTH(CACHE_LANE_COUNT_WIDTH),
      .POP_COUNT_WIDTH (LANE_COUNT_WIDTH)
  ) u_cache_pointers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (squash_valid),
      .push      (cache_write),
      .push_count(cache_write_count),
      .pop_count (cache_pop_count),
      .head      (cache_head_q),
      .tail      (cache_tail_q),
      .count     (cache_count_q)
  );

  // Ready from a flop, loaded as the decode-path ready is, with room for a whole transfer
  logic [RENAME_WIDTH:0] cache_ready_after_pop;
  logic cache_ready_next;
  logic cache_ready_q;

  // Find the room for every pop count. The lanes are contiguous from lane 0, so a transfer fits
  // when the lane just past the room is invalid, and the late lane valids pass a single select.
  // A skip that writes the queue leaves out lanes 0 to 5.
  always_comb begin
    int room;
    int past;
    logic [CACHE_LANE_INDEX_WIDTH-1:0] lane;
    for (int pop = 0; pop <= RENAME_WIDTH; pop++) begin
      room = CACHE_QUEUE_DEPTH - UOP_CACHE_PATH_WIDTH + pop - int'(cache_count_q);
      past = skip_shift ? room + RENAME_WIDTH : room;
      lane = CACHE_LANE_INDEX_WIDTH'(past);
      cache_ready_after_pop[pop] = room >= 0;
      if (room >= 0 && past < UOP_CACHE_PATH_WIDTH) begin
        if (lane < CACHE_LANE_INDEX_WIDTH'(UOP_CACHE_PATH_WIDTH)) begin
          if (cache_write && ucache_deliver_valid[lane]) begin
            cache_ready_after_pop[pop] = 1'b0;
          end
        end
      end
    end
  end

  // Pick the pop count, a squash empties the queue
  always_comb begin
    cache_ready_next = cache_ready_after_pop[0];
    for (int pop = 1; pop <= RENAME_WIDTH; pop++) begin
      if (cache_pop_count == LANE_COUNT_WIDTH'(pop)) begin
        cache_ready_next = cache_ready_after_pop[pop];
      end
    end
    if (squash_valid) begin
      cache_ready_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_ready_q <= 1'b0;
    end else begin
      cache_ready_q <= cache_ready_next;
    end
  end

  assign deliver_ucache_ready = cache_ready_q;

  // Entry numbers of the six cache-path slots at the head, held in flops so that the merge reads
  // the queue without the modulo sum on the head pointer. They are formed for each pop count and
  // picked by it, as the head itself is.
  logic [RENAME_WIDTH:0][RENAME_WIDTH-1:0][CACHE_POINTER_WIDTH-1:0] cache_window_after_pop;
  logic [RENAME_WIDTH-1:0][CACHE_POINTER_WIDTH-1:0] cache_window_next;

  // Step the window for every pop count
  always_comb begin
    for (int pop = 0; pop <= RENAME_WIDTH; pop++) begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        cache_window_after_pop[pop][slot] =
            cache_pointer_add(cache_pointer_add(cache_head_q, pop), slot);
      end
    end
  end

  // Pick the window of the pop count
  always_comb begin
    cache_window_next = cache_window_after_pop[0];
    for (int pop = 1; pop <= RENAME_WIDTH; pop++) begin
      if (cache_pop_count == LANE_COUNT_WIDTH'(pop)) begin
        cache_window_next = cache_window_after_pop[pop];
      end
    end
    if (squash_valid) begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        cache_window_next[slot] = CACHE_POINTER_WIDTH'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        cache_window_q[slot] <= CACHE_POINTER_WIDTH'(slot);
      end
    end else begin
      cache_window_q <= cache_window_next;
    end
  end

  // Segment order queue
  segment_path_e [ORDER_QUEUE_DEPTH-1:0] order_path_q;
  logic [ORDER_POINTER_WIDTH-1:0] order_head_q;
  logic [ORDER_POINTER_WIDTH-1:0] order_tail_q;
  logic order_write;

  assign deliver_fetch_token_ready = active &
      (order_count_q != ORDER_COUNT_WIDTH'(ORDER_QUEUE_DEPTH));
  assign order_write = fetch_deliver_token_valid & deliver_fetch_token_ready & input_accept &
      (~skip_shape | skip_shift);

  // The merge follows the path alone, the FTQ index is for the checker
  logic unused_token_index;

  assign unused_token_index = ^fetch_deliver_token.ftq_index;

  always_ff @(posedge clk) begin
    if (order_write) begin
      order_path_q[order_tail_q] <= fetch_deliver_token.path;
    end
  end

  kh_queue_pointers #(
      .DEPTH           (ORDER_QUEUE_DEPTH),
      .PUSH_COUNT_WIDTH(1),
      .POP_COUNT_WIDTH (MERGE_SEGMENT_COUNT_WIDTH)
  ) u_order_pointers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (squash_valid),
      .push      (order_write),
      .push_count(1'b1),
      .pop_count (order_pop_count),
      .head      (order_head_q),
      .tail      (order_tail_q),
      .count     (order_count_q)
  );

  // Path flags of the tokens at the head, held in flops so that the merge does not read the
  // queue through the head pointer. Every cycle they are formed for each pop count the merge can
  // give, from the queue as this cycle's write leaves it, and the pop count picks one set.
  logic [MERGE_SEGMENTS:0][MERGE_SEGMENTS-1:0] order_cache_after_pop;
  logic [MERGE_SEGMENTS-1:0] order_cache_after_flush;
  logic [MERGE_SEGMENTS-1:0] order_cache_next;

  function automatic logic order_entry_cache(
      input logic [ORDER_POINTER_WIDTH-1:0] pointer, input logic write,
      input logic [ORDER_POINTER_WIDTH-1:0] write_pointer, input segment_path_e write_path,
      input segment_path_e [ORDER_QUEUE_DEPTH-1:0] paths);
    if (write && pointer == write_pointer) begin
      return write_path == PATH_UOP_CACHE;
    end
    return paths[pointer] == PATH_UOP_CACHE;
  endfunction

  // Read the flags at every head the pop can leave
  always_comb begin
    logic [ORDER_POINTER_WIDTH-1:0] pointer;
    for (int pop = 0; pop <= MERGE_SEGMENTS; pop++) begin
      for (int segment = 0; segment < MERGE_SEGMENTS; segment++) begin
        pointer = order_pointer_add(order_pointer_add(order_head_q, pop), segment);
        order_cache_after_pop[pop][segment] = order_entry_cache(
            pointer, order_write, order_tail_q, fetch_deliver_token.path, order_path_q);
      end
    end
    for (int segment = 0; segment < MERGE_SEGMENTS; segment++) begin
      pointer = ORDER_POINTER_WIDTH'(segment);
      order_cache_after_flush[segment] = order_entry_cache(pointer, order_write, order_tail_q,
                                                           fetch_deliver_token.path, order_path_q);
    end
  end

  // Pick the set of the pop count
  always_comb begin
    order_cache_next = order_cache_after_pop[0];
    for (int pop = 1; pop <= MERGE_SEGMENTS; pop++) begin
      if (order_pop_count == MERGE_SEGMENT_COUNT_WIDTH'(pop)) begin
        order_cache_next = order_cache_after_pop[pop];
      end
    end
    if (squash_valid) begin
      order_cache_next = order_cache_after_flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_cache_q <= '0;
    end else begin
      order_cache_q <= order_cache_next;
    end
  end

endmodule
