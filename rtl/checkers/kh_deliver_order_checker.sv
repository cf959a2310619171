// Delivery order checker

module kh_deliver_order_checker
  import kh_pkg::*;
#(
    parameter int unsigned DELIVERY_QUEUE_DEPTH = 12,
    parameter int unsigned CHECK_UOP_BITS       = 1,
    parameter int unsigned DECODE_COUNT_WIDTH   = 1,
    parameter int unsigned CACHE_COUNT_WIDTH    = 1,
    parameter int unsigned ORDER_COUNT_WIDTH    = 1,
    parameter int unsigned DELIVERY_COUNT_WIDTH = 1,
    parameter int unsigned DECODE_QUEUE_DEPTH   = 8,
    parameter int unsigned CACHE_QUEUE_DEPTH    = 24,
    parameter int unsigned ORDER_QUEUE_DEPTH    = 16,
    parameter int unsigned MERGE_SEGMENTS       = 4,
    localparam int unsigned DECODE_POINTER_WIDTH = $clog2(DECODE_QUEUE_DEPTH),
    localparam int unsigned CACHE_POINTER_WIDTH = $clog2(CACHE_QUEUE_DEPTH),
    localparam int unsigned ORDER_POINTER_WIDTH = $clog2(ORDER_QUEUE_DEPTH),
    localparam int unsigned DELIVERY_POINTER_WIDTH = $clog2(DELIVERY_QUEUE_DEPTH),
    localparam int unsigned LANE_COUNT_WIDTH = $clog2(RENAME_WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input squash_t                       squash,
    input logic    [RENAME_WIDTH-1:0]    ifu_rename_valid,
    input uop_t    [RENAME_WIDTH-1:0]    ifu_rename_uop,
    input logic                          rename_ifu_ready,

    // State
    input logic [  DECODE_COUNT_WIDTH-1:0]                     decode_count_q,
    input logic [   CACHE_COUNT_WIDTH-1:0]                     cache_count_q,
    input logic [   ORDER_COUNT_WIDTH-1:0]                     order_count_q,
    input logic [DELIVERY_COUNT_WIDTH-1:0]                     delivery_count_q,
    input logic [DECODE_POINTER_WIDTH-1:0]                     decode_head_q,
    input logic [DECODE_POINTER_WIDTH-1:0]                     decode_tail_q,
    input logic [ CACHE_POINTER_WIDTH-1:0]                     cache_head_q,
    input logic [ CACHE_POINTER_WIDTH-1:0]                     cache_tail_q,
    input logic [ ORDER_POINTER_WIDTH-1:0]                     order_head_q,
    input logic [ ORDER_POINTER_WIDTH-1:0]                     order_tail_q,
    input logic [DELIVERY_POINTER_WIDTH-1:0]                   delivery_head_q,
    input logic [DELIVERY_POINTER_WIDTH-1:0]                   delivery_tail_q,
    input uop_t [DELIVERY_QUEUE_DEPTH-1:0]                     delivery_queue_q,
    input logic [    LANE_COUNT_WIDTH-1:0]                     check_count_c,
    input logic                                                merge_fire_m,
    input logic                                                merge_skip,
    input logic [        RENAME_WIDTH-1:0]                     check_valid_c,
    input logic [        RENAME_WIDTH-1:0][CHECK_UOP_BITS-1:0] check_uop_c,
    input logic [        RENAME_WIDTH-1:0]                     check_accept_c,
    input logic                                                check_fire_c,

    // Head flops of the merge
    input logic          [MERGE_SEGMENTS-1:0]                          order_cache_q,
    input segment_path_e [ORDER_QUEUE_DEPTH-1:0]                       order_path_q,
    input logic          [RENAME_WIDTH-1:0][CACHE_POINTER_WIDTH-1:0]   cache_window_q
);

  localparam int unsigned MODEL_DEPTH = DELIVERY_QUEUE_DEPTH + RENAME_WIDTH;

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Model of the delivery queue: the accepted lanes in order, popped at rename
  uop_t        model_uop  [MODEL_DEPTH];
  int unsigned model_head;
  int unsigned model_count;
  int unsigned popped;
  int unsigned presented;

  always_comb begin
    presented = 0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) presented += int'(ifu_rename_valid[lane]);
    popped = rename_ifu_ready ? presented : 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head  <= 0;
      model_count <= 0;
    end else if (squash.valid && squash.from_backend) begin
      model_head  <= 0;
      model_count <= 0;
    end else begin
      int unsigned tail;
      int unsigned pushed;
      tail   = (model_head + model_count) % MODEL_DEPTH;
      pushed = 0;
      for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
        if (check_fire_c && check_accept_c[lane]) begin
          model_uop[(tail+pushed)%MODEL_DEPTH] <= uop_t'(check_uop_c[lane][$bits(uop_t)-1:0]);
          pushed++;
        end
      end
      model_head  <= (model_head + popped) % MODEL_DEPTH;
      model_count <= model_count + pushed - popped;
    end
  end

  // Deliver each lane as the model's entry at its place
  for (genvar lane = 0; lane < RENAME_WIDTH; lane++) begin : g_lane
    deliver_in_order :
    assert property (rename_ifu_ready && ifu_rename_valid[lane] |->
                     lane < model_count &&
                     ifu_rename_uop[lane] == model_uop[(model_head+lane)%MODEL_DEPTH]);
  end

  // Present nothing that did not enter, and hold the count of what entered
  deliver_leaves_once :
  assert property (presented <= model_count);

  deliver_count_matches :
  assert property (int'(delivery_count_q) == model_count);

  // Keep every queue's pointers in step with its count
  function automatic logic pointers_agree(int unsigned head, int unsigned tail, int unsigned count,
                                          int unsigned depth);
    return count <= depth && head < depth && tail < depth && (head + count) % depth == tail;
  endfunction

  deliver_queue_pointers :
  assert property (pointers_agree(int'(delivery_head_q), int'(delivery_tail_q),
                                  int'(delivery_count_q), DELIVERY_QUEUE_DEPTH) &&
                   pointers_agree(int'(decode_head_q), int'(decode_tail_q), int'(decode_count_q),
                                  DECODE_QUEUE_DEPTH) &&
                   pointers_agree(int'(cache_head_q), int'(cache_tail_q), int'(cache_count_q),
                                  CACHE_QUEUE_DEPTH) &&
                   pointers_agree(int'(order_head_q), int'(order_tail_q), int'(order_count_q),
                                  ORDER_QUEUE_DEPTH));

  // Match the merge's head flops with a read of the queues through the head pointers
  for (genvar segment = 0; segment < MERGE_SEGMENTS; segment++) begin : g_order_cache
    deliver_order_cache_matches :
    assert property (ORDER_COUNT_WIDTH'(segment) < order_count_q |->
        order_cache_q[segment] == (order_path_q[ring_add(int'(order_head_q), segment,
                                                          ORDER_QUEUE_DEPTH)] == PATH_UOP_CACHE));
  end

  for (genvar slot = 0; slot < RENAME_WIDTH; slot++) begin : g_cache_window
    deliver_cache_window_matches :
    assert property (int'(cache_window_q[slot]) ==
                     ring_add(int'(cache_head_q), slot, CACHE_QUEUE_DEPTH));
  end

  // Keep the check lanes contiguous and counted
  deliver_check_lanes_contiguous :
  assert property ((check_valid_c & (check_valid_c + 1'b1)) == '0 &&
                   int'(check_count_c) == $countones(check_valid_c));

  // Hold the model's entries in the delivery queue
  for (genvar place = 0; place < DELIVERY_QUEUE_DEPTH; place++) begin : g_place
    deliver_tracked_held :
    assert property (place < model_count |->
                     delivery_queue_q[(int'(delivery_head_q)+place)%DELIVERY_QUEUE_DEPTH] ==
                     model_uop[(model_head+place)%MODEL_DEPTH]);
  end

  // Leave nothing of the old path in the queues or the check register after a squash
  deliver_no_old_path_held :
  assert property (squash.valid |=> decode_count_q == '0 && cache_count_q == '0 &&
                   order_count_q == '0 && check_valid_c == '0);

  deliver_no_old_path_merge :
  assert property (squash.valid |-> !merge_fire_m && !merge_skip);

  deliver_no_old_path_accept :
  assert property (squash.valid |-> !check_fire_c);

  // Cover a full group delivered and a squash with uops waiting
  full_group_seen :
  cover property (rename_ifu_ready && ifu_rename_valid == '1);

  squash_with_waiting_uops_seen :
  cover property (squash.valid && !squash.from_backend && decode_count_q != '0);

endmodule
