// Delivery proof

module kh_deliver_formal
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
#(
    parameter int unsigned DECODE_QUEUE_DEPTH   = 4,
    parameter int unsigned CACHE_QUEUE_DEPTH    = 12,
    parameter int unsigned ORDER_QUEUE_DEPTH    = 4,
    parameter int unsigned DELIVERY_QUEUE_DEPTH = 12,
    parameter int unsigned MERGE_SEGMENTS       = 2
) (
    input logic clk,
    input logic rst_n,

    input logic           [            PC_WIDTH-1:0] soc_deliver_boot_pc,
    input logic                                      be_deliver_redirect_valid,
    input logic           [            PC_WIDTH-1:0] be_deliver_redirect_target,
    input squash_t                                   ftq_squash,
    input logic                                      fetch_deliver_token_valid,
    input segment_token_t                            fetch_deliver_token,
    input logic           [        DECODE_WIDTH-1:0] decode_deliver_valid,
    input decode_uop_t    [        DECODE_WIDTH-1:0] decode_deliver_uop,
    input logic           [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid,
    input decode_uop_t    [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop,
    input logic                                      rename_ifu_ready,

    // Free choice of the followed uop
    input logic       tracked_pick,
    input logic [2:0] tracked_pick_lane
);

  localparam int unsigned EPOCH_WIDTH = 3;

  resume_point_t                              deliver_ftq_resume;
  logic                                       deliver_fetch_token_ready;
  logic                                       deliver_decode_ready;
  logic                                       deliver_ucache_ready;
  logic                  [PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count;
  logic                  [PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count;
  logic                                       deliver_ftq_redirect_valid;
  decoder_redirect_t                          deliver_ftq_redirect;
  logic                                       deliver_ftq_redirect_source_valid;
  decoder_redirect_source_t                   deliver_ftq_redirect_source;
  logic                  [      RENAME_WIDTH-1:0] ifu_rename_valid;
  uop_t                  [      RENAME_WIDTH-1:0] ifu_rename_uop;

  kh_deliver #(
      .DECODE_QUEUE_DEPTH  (DECODE_QUEUE_DEPTH),
      .CACHE_QUEUE_DEPTH   (CACHE_QUEUE_DEPTH),
      .ORDER_QUEUE_DEPTH   (ORDER_QUEUE_DEPTH),
      .DELIVERY_QUEUE_DEPTH(DELIVERY_QUEUE_DEPTH),
      .MERGE_SEGMENTS      (MERGE_SEGMENTS)
  ) u_deliver (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .deliver_ftq_resume               (deliver_ftq_resume),
      .soc_deliver_boot_pc              (soc_deliver_boot_pc),
      .be_deliver_redirect_valid        (be_deliver_redirect_valid),
      .be_deliver_redirect_target       (be_deliver_redirect_target),
      .ftq_squash                       (ftq_squash),
      .fetch_deliver_token_valid        (fetch_deliver_token_valid),
      .fetch_deliver_token              (fetch_deliver_token),
      .deliver_fetch_token_ready        (deliver_fetch_token_ready),
      .decode_deliver_valid             (decode_deliver_valid),
      .decode_deliver_uop               (decode_deliver_uop),
      .deliver_decode_ready             (deliver_decode_ready),
      .ucache_deliver_valid             (ucache_deliver_valid),
      .ucache_deliver_uop               (ucache_deliver_uop),
      .deliver_ucache_ready             (deliver_ucache_ready),
      .deliver_regs_decode_count        (deliver_regs_decode_count),
      .deliver_regs_cache_count         (deliver_regs_cache_count),
      .deliver_ftq_redirect_valid       (deliver_ftq_redirect_valid),
      .deliver_ftq_redirect             (deliver_ftq_redirect),
      .deliver_ftq_redirect_source_valid(deliver_ftq_redirect_source_valid),
      .deliver_ftq_redirect_source      (deliver_ftq_redirect_source),
      .ifu_rename_valid                 (ifu_rename_valid),
      .ifu_rename_uop                   (ifu_rename_uop),
      .rename_ifu_ready                 (rename_ifu_ready)
  );

  // Start in reset, then stay out of it
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // Join the back end's redirect with the FTQ's squash, back end first
  squash_t squash;

  assign squash.valid = be_deliver_redirect_valid || ftq_squash.valid;
  assign squash.from_backend = be_deliver_redirect_valid;
  assign squash.target = be_deliver_redirect_valid ? be_deliver_redirect_target : ftq_squash.target;

  // Number the paths: every squash starts a new epoch, which the inputs carry in imm
  logic [EPOCH_WIDTH-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_q <= '0;
    else if (squash.valid) epoch_q <= epoch_q + 1'b1;
  end

  // Keep the input lanes contiguous, the cache lanes closed by their last lane, and every valid
  // lane on the current path
  always_comb begin
    for (int lane = 0; lane + 1 < DECODE_WIDTH; lane++) begin
      assume (decode_deliver_valid[lane] || !decode_deliver_valid[lane+1]);
    end
    for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
      if (decode_deliver_valid[lane]) begin
        assume (decode_deliver_uop[lane].uop.imm[EPOCH_WIDTH-1:0] == epoch_q);
      end
    end
    for (int lane = 0; lane + 1 < UOP_CACHE_PATH_WIDTH; lane++) begin
      assume (ucache_deliver_valid[lane] || !ucache_deliver_valid[lane+1]);
    end
    for (int lane = 0; lane < UOP_CACHE_PATH_WIDTH; lane++) begin
      if (ucache_deliver_valid[lane]) begin
        assume (ucache_deliver_uop[lane].uop.imm[EPOCH_WIDTH-1:0] == epoch_q);
        assume (!ucache_deliver_uop[lane].refetch && !ucache_deliver_uop[lane].segment_end_only);
        assume (ucache_deliver_uop[lane].segment_last ==
                (lane == UOP_CACHE_PATH_WIDTH - 1 || !ucache_deliver_valid[lane+1]));
      end
    end
  end

  // Follow one uop, picked freely among the lanes that enter the delivery queue, from its place
  // in the queue to rename. A back-end squash empties the queue after this cycle's transfer.
  localparam int unsigned DISTANCE_WIDTH = $clog2(DELIVERY_QUEUE_DEPTH + 1);
  localparam int unsigned DELIVERY_POINTER_WIDTH = $clog2(DELIVERY_QUEUE_DEPTH);

  logic                              delivery_flush;
  int unsigned                       popped;
  int unsigned                       remaining;
  logic                              tracked_valid_q;
  logic        [DISTANCE_WIDTH-1:0]  tracked_distance_q;
  uop_t                              tracked_uop_q;
  logic                              tracked_enter;
  logic        [DISTANCE_WIDTH-1:0]  tracked_enter_distance;
  uop_t                              tracked_enter_uop;
  logic                              tracked_leave;
  uop_t                              tracked_leave_uop;
  logic [DELIVERY_POINTER_WIDTH-1:0] tracked_slot;

  assign delivery_flush = squash.valid && squash.from_backend;

  always_comb begin
    int unsigned position;
    popped = 0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (rename_ifu_ready && ifu_rename_valid[lane]) popped++;
    end
    remaining = int'(u_deliver.delivery_count_q) - popped;
    tracked_enter = 1'b0;
    tracked_enter_distance = '0;
    tracked_enter_uop = '0;
    position = 0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (u_deliver.check_fire_c && u_deliver.check_accept_c[lane]) begin
        if (tracked_pick && tracked_pick_lane == 3'(lane) && !tracked_valid_q) begin
          tracked_enter = 1'b1;
          tracked_enter_distance = DISTANCE_WIDTH'(remaining + position);
          tracked_enter_uop = u_deliver.check_uop_c[lane].uop;
        end
        position++;
      end
    end
    tracked_leave = tracked_valid_q && int'(tracked_distance_q) < popped;
    tracked_leave_uop = ifu_rename_uop[tracked_distance_q];
    tracked_slot = DELIVERY_POINTER_WIDTH'((int'(u_deliver.delivery_head_q) +
                                            int'(tracked_distance_q)) % DELIVERY_QUEUE_DEPTH);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_valid_q    <= 1'b0;
      tracked_distance_q <= '0;
    end else if (delivery_flush || tracked_leave) begin
      tracked_valid_q <= 1'b0;
    end else if (tracked_valid_q) begin
      tracked_distance_q <= tracked_distance_q - DISTANCE_WIDTH'(popped);
    end else if (tracked_enter) begin
      tracked_valid_q    <= 1'b1;
      tracked_distance_q <= tracked_enter_distance;
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_enter && !tracked_valid_q) tracked_uop_q <= tracked_enter_uop;
  end

  // Match queue pointers with their counts
  function automatic logic pointers_agree(int unsigned head, int unsigned tail, int unsigned count,
                                          int unsigned depth);
    return count <= depth && head < depth && tail < depth && (head + count) % depth == tail;
  endfunction

  // Check the epoch of every lane that leaves the merge or enters the delivery queue
  logic merge_lanes_current;
  logic accepted_lanes_current;

  always_comb begin
    merge_lanes_current = 1'b1;
    accepted_lanes_current = 1'b1;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (u_deliver.merge_fire_m && u_deliver.merge_valid_m[lane] &&
          u_deliver.merge_uop_m[lane].uop.imm[EPOCH_WIDTH-1:0] != epoch_q) begin
        merge_lanes_current = 1'b0;
      end
      if (u_deliver.merge_skip && u_deliver.skip_valid[lane] &&
          u_deliver.skip_uop[lane].uop.imm[EPOCH_WIDTH-1:0] != epoch_q) begin
        merge_lanes_current = 1'b0;
      end
      if (u_deliver.check_fire_c && u_deliver.check_accept_c[lane] &&
          u_deliver.check_uop_c[lane].uop.imm[EPOCH_WIDTH-1:0] != epoch_q) begin
        accepted_lanes_current = 1'b0;
      end
    end
  end

  // Every uop held before the check stage is on the current path
  logic held_lanes_current;

  always_comb begin
    held_lanes_current = 1'b1;
    for (int entry = 0; entry < DECODE_QUEUE_DEPTH; entry++) begin
      if ((entry + DECODE_QUEUE_DEPTH - int'(u_deliver.decode_head_q)) % DECODE_QUEUE_DEPTH <
          int'(u_deliver.decode_count_q) &&
          u_deliver.decode_queue_q[entry].uop.imm[EPOCH_WIDTH-1:0] != epoch_q) begin
        held_lanes_current = 1'b0;
      end
    end
    for (int entry = 0; entry < CACHE_QUEUE_DEPTH; entry++) begin
      if ((entry + CACHE_QUEUE_DEPTH - int'(u_deliver.u_paths.cache_head_q)) % CACHE_QUEUE_DEPTH <
          int'(u_deliver.cache_count_q) &&
          u_deliver.cache_uop_q[entry].imm[EPOCH_WIDTH-1:0] != epoch_q) begin
        held_lanes_current = 1'b0;
      end
    end
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (u_deliver.check_valid_c[lane] &&
          u_deliver.check_uop_c[lane].uop.imm[EPOCH_WIDTH-1:0] != epoch_q) begin
        held_lanes_current = 1'b0;
      end
    end
  end

  // Check order, loss and duplication at the delivery queue, and the path at the merge
  always_comb begin
    if (rst_n && !initial_cycle) begin
      deliver_queue_pointers :
      assert (pointers_agree(int'(u_deliver.delivery_head_q), int'(u_deliver.delivery_tail_q),
                             int'(u_deliver.delivery_count_q), DELIVERY_QUEUE_DEPTH) &&
              pointers_agree(int'(u_deliver.decode_head_q), int'(u_deliver.u_paths.decode_tail_q),
                             int'(u_deliver.decode_count_q), DECODE_QUEUE_DEPTH) &&
              pointers_agree(int'(u_deliver.u_paths.cache_head_q), int'(u_deliver.u_paths.cache_tail_q),
                             int'(u_deliver.cache_count_q), CACHE_QUEUE_DEPTH) &&
              pointers_agree(int'(u_deliver.u_paths.order_head_q), int'(u_deliver.u_paths.order_tail_q),
                             int'(u_deliver.order_count_q), ORDER_QUEUE_DEPTH));
      deliver_check_lanes_contiguous :
      assert ((u_deliver.check_valid_c & (u_deliver.check_valid_c + 1'b1)) == '0 &&
              int'(u_deliver.check_count_c) == $countones(u_deliver.check_valid_c));
      deliver_tracked_held :
      assert (!tracked_valid_q || (int'(tracked_distance_q) < int'(u_deliver.delivery_count_q) &&
                                   u_deliver.delivery_queue_q[tracked_slot] == tracked_uop_q));
      deliver_leave_seen : cover (tracked_leave && popped > 1);
      deliver_new_path_seen : cover (epoch_q != '0 && u_deliver.check_fire_c);
      deliver_in_order : assert (!tracked_leave || tracked_leave_uop == tracked_uop_q);
      deliver_no_old_path_held : assert (held_lanes_current);
      deliver_no_old_path_merge : assert (merge_lanes_current);
      deliver_no_old_path_accept : assert (accepted_lanes_current);
    end
  end

endmodule
