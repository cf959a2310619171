// Khulna-IFU delivery

module kh_deliver
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
#(
    parameter int unsigned DECODE_QUEUE_DEPTH   = 8,
    parameter int unsigned CACHE_QUEUE_DEPTH    = 24,
    parameter int unsigned ORDER_QUEUE_DEPTH    = 16,
    parameter int unsigned DELIVERY_QUEUE_DEPTH = 12,
    parameter int unsigned MERGE_SEGMENTS       = 4
) (
    input logic clk,
    input logic rst_n,

    // Resume point for a safe-state restart
    output resume_point_t deliver_ftq_resume,

    input logic [PC_WIDTH-1:0] soc_deliver_boot_pc,

    // Back-end redirect and the FTQ's squash
    input logic                be_deliver_redirect_valid,
    input logic [PC_WIDTH-1:0] be_deliver_redirect_target,
    input squash_t             ftq_squash,

    input  logic           fetch_deliver_token_valid,
    input  segment_token_t fetch_deliver_token,
    output logic           deliver_fetch_token_ready,

    input  logic        [DECODE_WIDTH-1:0] decode_deliver_valid,
    input  decode_uop_t [DECODE_WIDTH-1:0] decode_deliver_uop,
    output logic                           deliver_decode_ready,

    input  logic        [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid,
    input  decode_uop_t [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop,
    output logic                                   deliver_ucache_ready,

    output logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count,
    output logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count,

    output logic                     deliver_ftq_redirect_valid,
    output decoder_redirect_t        deliver_ftq_redirect,
    output logic                     deliver_ftq_redirect_source_valid,
    output decoder_redirect_source_t deliver_ftq_redirect_source,

    output logic [RENAME_WIDTH-1:0] ifu_rename_valid,
    output uop_t [RENAME_WIDTH-1:0] ifu_rename_uop,
    input  logic                    rename_ifu_ready
);

  localparam int unsigned DECODE_POINTER_WIDTH = $clog2(DECODE_QUEUE_DEPTH);
  localparam int unsigned DECODE_COUNT_WIDTH = $clog2(DECODE_QUEUE_DEPTH + 1);
  localparam int unsigned CACHE_POINTER_WIDTH = $clog2(CACHE_QUEUE_DEPTH);
  localparam int unsigned CACHE_COUNT_WIDTH = $clog2(CACHE_QUEUE_DEPTH + 1);
  localparam int unsigned ORDER_COUNT_WIDTH = $clog2(ORDER_QUEUE_DEPTH + 1);
  localparam int unsigned DELIVERY_POINTER_WIDTH = $clog2(DELIVERY_QUEUE_DEPTH);
  localparam int unsigned DELIVERY_COUNT_WIDTH = $clog2(DELIVERY_QUEUE_DEPTH + 1);
  localparam int unsigned LANE_INDEX_WIDTH = $clog2(RENAME_WIDTH);
  localparam int unsigned LANE_COUNT_WIDTH = $clog2(RENAME_WIDTH + 1);
  localparam int unsigned MERGE_SEGMENT_COUNT_WIDTH = $clog2(MERGE_SEGMENTS + 1);

  // Uop as held from the merge onwards
  typedef struct packed {
    segment_path_e       path;
    logic                refetch;
    logic                incomplete;
    logic [PC_WIDTH-1:0] next_pc;
    uop_t                uop;
  } check_uop_t;

  // Delivery queue pointer step, the depth need not be a power of two
  function automatic logic [DELIVERY_POINTER_WIDTH-1:0] delivery_pointer_add(
      input logic [DELIVERY_POINTER_WIDTH-1:0] pointer, input int unsigned step);
    return DELIVERY_POINTER_WIDTH'(ring_add(int'(pointer), step, DELIVERY_QUEUE_DEPTH));
  endfunction

  // Out of reset
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Join the squash
  squash_t squash;

  assign squash = squash_join(be_deliver_redirect_valid, be_deliver_redirect_target, ftq_squash);

  // Drop state, held from a failed check or an accepted trap until the squash
  logic redirect_valid_q;
  logic halted_q;
  logic path_blocked;
  logic input_accept;

  assign path_blocked = redirect_valid_q | halted_q;
  assign input_accept = ~squash.valid & ~path_blocked;

  // Skip the queues and the merge for a cache segment that arrives with its token while delivery
  // holds nothing else. Its first lanes go straight into the check register, and lanes past the
  // register's width go into the cache queue behind the token, which the merge then closes. The
  // shape decision reads registers only, so the squash stays off the lane shift.
  logic skip_shape;
  logic skip_shift;
  logic merge_skip;
  logic queues_empty;
  logic check_empty;

  assign skip_shape = queues_empty & check_empty & fetch_deliver_token_valid &
      (fetch_deliver_token.path == PATH_UOP_CACHE) & ucache_deliver_valid[0] &
      deliver_fetch_token_ready & deliver_ucache_ready;
  assign skip_shift = skip_shape & ucache_deliver_valid[RENAME_WIDTH];
  assign merge_skip = skip_shape & input_accept;

  // Decode path, micro-op cache path and segment order queues
  decode_uop_t [DECODE_QUEUE_DEPTH-1:0] decode_queue_q;
  logic [DECODE_POINTER_WIDTH-1:0] decode_head_q;
  logic [DECODE_COUNT_WIDTH-1:0] decode_count_q;
  logic [LANE_COUNT_WIDTH-1:0] decode_pop_count;
  logic [CACHE_QUEUE_DEPTH-1:0] cache_segment_last_q;
  logic [CACHE_QUEUE_DEPTH-1:0][PC_WIDTH-1:0] cache_next_pc_q;
  uop_t [CACHE_QUEUE_DEPTH-1:0] cache_uop_q;
  logic [RENAME_WIDTH-1:0][CACHE_POINTER_WIDTH-1:0] cache_window_q;
  logic [CACHE_COUNT_WIDTH-1:0] cache_count_q;
  logic [LANE_COUNT_WIDTH-1:0] cache_pop_count;
  logic [MERGE_SEGMENTS-1:0] order_cache_q;
  logic [ORDER_COUNT_WIDTH-1:0] order_count_q;
  logic [MERGE_SEGMENT_COUNT_WIDTH-1:0] order_pop_count;

  kh_deliver_paths #(
      .DECODE_QUEUE_DEPTH(DECODE_QUEUE_DEPTH),
      .CACHE_QUEUE_DEPTH (CACHE_QUEUE_DEPTH),
      .ORDER_QUEUE_DEPTH (ORDER_QUEUE_DEPTH),
      .MERGE_SEGMENTS    (MERGE_SEGMENTS)
  ) u_paths (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .squash_valid             (squash.valid),
      .active                   (active_q),
      .input_accept             (input_accept),
      .skip_shape               (skip_shape),
      .skip_shift               (skip_shift),
      .fetch_deliver_token_valid(fetch_deliver_token_valid),
      .fetch_deliver_token      (fetch_deliver_token),
      .deliver_fetch_token_ready(deliver_fetch_token_ready),
      .decode_deliver_valid     (decode_deliver_valid),
      .decode_deliver_uop       (decode_deliver_uop),
      .deliver_decode_ready     (deliver_decode_ready),
      .ucache_deliver_valid     (ucache_deliver_valid),
      .ucache_deliver_uop       (ucache_deliver_uop),
      .deliver_ucache_ready     (deliver_ucache_ready),
      .decode_queue_q           (decode_queue_q),
      .decode_head_q            (decode_head_q),
      .decode_count_q           (decode_count_q),
      .decode_pop_count         (decode_pop_count),
      .cache_segment_last_q     (cache_segment_last_q),
      .cache_next_pc_q          (cache_next_pc_q),
      .cache_uop_q              (cache_uop_q),
      .cache_window_q           (cache_window_q),
      .cache_count_q            (cache_count_q),
      .cache_pop_count          (cache_pop_count),
      .order_cache_q            (order_cache_q),
      .order_count_q            (order_count_q),
      .order_pop_count          (order_pop_count)
  );

  // Merge stage
  logic merge_ready_m;
  logic merge_fire_m;
  logic [RENAME_WIDTH-1:0] merge_valid_m;
  logic [LANE_COUNT_WIDTH-1:0] merge_count_m;
  segment_path_e [RENAME_WIDTH-1:0] merge_path_m;
  logic [RENAME_WIDTH-1:0] merge_refetch_m;
  logic [RENAME_WIDTH-1:0] merge_incomplete_m;
  logic [RENAME_WIDTH-1:0][PC_WIDTH-1:0] merge_next_pc_m;
  uop_t [RENAME_WIDTH-1:0] merge_lane_uop_m;
  check_uop_t [RENAME_WIDTH-1:0] merge_uop_m;
  logic check_free_c;

  assign merge_ready_m = check_free_c & ~path_blocked & ~squash.valid;

  kh_deliver_merge #(
      .DECODE_QUEUE_DEPTH(DECODE_QUEUE_DEPTH),
      .CACHE_QUEUE_DEPTH (CACHE_QUEUE_DEPTH),
      .ORDER_QUEUE_DEPTH (ORDER_QUEUE_DEPTH),
      .MERGE_SEGMENTS    (MERGE_SEGMENTS)
  ) u_merge (
      .decode_queue      (decode_queue_q),
      .decode_head       (decode_head_q),
      .decode_count      (decode_count_q),
      .decode_pop_count  (decode_pop_count),
      .cache_segment_last(cache_segment_last_q),
      .cache_next_pc     (cache_next_pc_q),
      .cache_uop         (cache_uop_q),
      .cache_window      (cache_window_q),
      .cache_count       (cache_count_q),
      .cache_pop_count   (cache_pop_count),
      .order_cache       (order_cache_q),
      .order_count       (order_count_q),
      .order_pop_count   (order_pop_count),
      .merge_ready       (merge_ready_m),
      .merge_fire        (merge_fire_m),
      .merge_valid       (merge_valid_m),
      .merge_count       (merge_count_m),
      .merge_path        (merge_path_m),
      .merge_refetch     (merge_refetch_m),
      .merge_incomplete  (merge_incomplete_m),
      .merge_next_pc     (merge_next_pc_m),
      .merge_uop         (merge_lane_uop_m)
  );

  // Join the lane fields for the check register
  always_comb begin
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      merge_uop_m[lane] = '{
          path: merge_path_m[lane],
          refetch: merge_refetch_m[lane],
          incomplete: merge_incomplete_m[lane],
          next_pc: merge_next_pc_m[lane],
          uop: merge_lane_uop_m[lane]
      };
    end
  end

  // Check stage
  check_uop_t [RENAME_WIDTH-1:0] check_uop_c;
  logic [RENAME_WIDTH-1:0] check_valid_c;
  logic [LANE_COUNT_WIDTH-1:0] check_count_c;
  logic [DELIVERY_COUNT_WIDTH-1:0] delivery_count_q;
  logic check_advance_c;
  logic check_ready_c;
  logic check_fire_c;

  assign check_advance_c = (check_valid_c[0]) &
      (DELIVERY_COUNT_WIDTH'(DELIVERY_QUEUE_DEPTH) - delivery_count_q
       >= DELIVERY_COUNT_WIDTH'(check_count_c));
  assign check_free_c = ~check_valid_c[0] | check_advance_c;
  assign check_ready_c = check_advance_c & ~path_blocked;
  assign check_fire_c = check_ready_c & ~squash.valid;

  assign check_empty = ~check_valid_c[0];
  assign queues_empty = (decode_count_q == '0) & (cache_count_q == '0) & (order_count_q == '0);

  // Load the skipped lanes as the merge would present cache lanes
  check_uop_t [RENAME_WIDTH-1:0] skip_uop;
  logic [RENAME_WIDTH-1:0] skip_valid;
  logic [LANE_COUNT_WIDTH-1:0] skip_count;

  always_comb begin
    skip_count = '0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      skip_valid[lane] = ucache_deliver_valid[lane];
      skip_count += LANE_COUNT_WIDTH'(ucache_deliver_valid[lane]);
      skip_uop[lane] = '{
          path: PATH_UOP_CACHE,
          refetch: 1'b0,
          incomplete: 1'b0,
          next_pc: ucache_deliver_uop[lane].next_pc,
          uop: ucache_deliver_uop[lane].uop
      };
    end
  end

  always_ff @(posedge clk) begin
    if (merge_fire_m) begin
      check_uop_c <= merge_uop_m;
    end else if (merge_skip) begin
      check_uop_c <= skip_uop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_c <= '0;
      check_count_c <= '0;
    end else if (squash.valid || path_blocked || merge_fire_m || merge_skip ||
                 check_advance_c) begin
      check_valid_c <= merge_fire_m ? merge_valid_m : merge_skip ? skip_valid : '0;
      check_count_c <= merge_fire_m ? merge_count_m : merge_skip ? skip_count : '0;
    end
  end

  // Compare every lane in parallel
  logic [PC_WIDTH-1:0] resume_pc_q;
  logic [RENAME_WIDTH-1:0][PC_WIDTH-1:0] check_expected_pc_c;
  logic [RENAME_WIDTH-1:0] check_pc_match_c;

  always_comb begin
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      check_expected_pc_c[lane] = (lane == 0) ? resume_pc_q : check_uop_c[lane-1].next_pc;
      check_pc_match_c[lane] = check_uop_c[lane].uop.pc == check_expected_pc_c[lane];
    end
  end

  // Find the first lane that stops the group
  logic [RENAME_WIDTH-1:0] check_accept_c;
  logic [LANE_COUNT_WIDTH-1:0] check_accept_count_c;
  logic [PC_WIDTH-1:0] check_last_next_pc_c;
  logic check_trap_c;
  logic check_redirect_c;
  decoder_redirect_t check_redirect_payload_c;
  logic check_source_valid_c;
  decoder_redirect_source_t check_source_c;
  logic last_source_valid_q;
  decoder_redirect_source_t last_source_q;
  logic check_last_source_valid_c;
  decoder_redirect_source_t check_last_source_c;

  always_comb begin
    logic stop;
    logic previous_valid;
    decoder_redirect_source_t previous;
    previous_valid           = last_source_valid_q;
    previous                 = last_source_q;
    check_source_valid_c     = 1'b0;
    check_source_c           = last_source_q;
    stop                     = 1'b0;
    check_accept_c           = '0;
    check_accept_count_c     = '0;
    check_last_next_pc_c     = resume_pc_q;
    check_trap_c             = 1'b0;
    check_redirect_c         = 1'b0;
    check_redirect_payload_c = '0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (!stop && check_valid_c[lane]) begin
        stop = 1'b1;
        check_redirect_payload_c.ftq_index = check_uop_c[lane].uop.ftq_index;
        check_redirect_payload_c.pc = check_uop_c[lane].uop.pc;
        if (!check_pc_match_c[lane]) begin
          check_redirect_c = 1'b1;
          check_redirect_payload_c.target = check_expected_pc_c[lane];
          check_source_valid_c = previous_valid;
          check_source_c = previous;
        end else if (check_uop_c[lane].refetch) begin
          check_redirect_c = 1'b1;
          check_redirect_payload_c.target = check_uop_c[lane].uop.pc;
          // A half that no window joined is fetched again without the retry mark, so its first
          // uncorrectable status still gets its one refetch
          check_redirect_payload_c.retry = !check_uop_c[lane].incomplete;
        end else begin
          check_accept_c[lane] = 1'b1;
          check_accept_count_c = check_accept_count_c + 1'b1;
          check_last_next_pc_c = check_uop_c[lane].next_pc;
          check_trap_c = check_uop_c[lane].uop.trap;
          previous_valid = 1'b1;
          previous.ftq_index = check_uop_c[lane].uop.ftq_index;
          previous.pc = check_uop_c[lane].uop.pc;
          previous.compressed = check_uop_c[lane].uop.compressed;
          previous.cfi = check_uop_c[lane].uop.cfi;
          stop = check_uop_c[lane].uop.trap;
        end
      end
    end
    check_last_source_valid_c = previous_valid;
    check_last_source_c = previous;
  end

  // Remember the youngest uop that entered the delivery queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_source_valid_q <= 1'b0;
    end else if (squash.valid) begin
      last_source_valid_q <= 1'b0;
    end else if (check_fire_c && check_accept_c[0]) begin
      last_source_valid_q <= check_last_source_valid_c;
    end
  end

  always_ff @(posedge clk) begin
    if (check_fire_c && check_accept_c[0]) begin
      last_source_q <= check_last_source_c;
    end
  end

  // Decoder redirect, held until its squash
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_valid_q <= 1'b0;
    end else if (squash.valid) begin
      redirect_valid_q <= 1'b0;
    end else if (check_fire_c && check_redirect_c) begin
      redirect_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_ftq_redirect_source_valid <= 1'b0;
    end else if (check_fire_c && check_redirect_c) begin
      deliver_ftq_redirect_source_valid <= check_source_valid_c;
    end
  end

  always_ff @(posedge clk) begin
    if (check_fire_c && check_redirect_c) begin
      deliver_ftq_redirect <= check_redirect_payload_c;
      deliver_ftq_redirect_source <= check_source_c;
    end
  end

  assign deliver_ftq_redirect_valid = redirect_valid_q;

  // Halt behind an accepted trap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (squash.valid) begin
      halted_q <= 1'b0;
    end else if (check_fire_c && check_trap_c) begin
      halted_q <= 1'b1;
    end
  end

  // Resume PC. The squash selects last, because the back end's redirect arrives late from the
  // block port.
  logic [PC_WIDTH-1:0] resume_pc_kept;

  always_comb begin
    resume_pc_kept = resume_pc_q;
    if (!active_q) begin
      resume_pc_kept = soc_deliver_boot_pc;
    end else if (check_ready_c && check_accept_c[0]) begin
      resume_pc_kept = check_last_next_pc_c;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_pc_q <= '0;
    end else begin
      resume_pc_q <= squash.valid ? squash.target : resume_pc_kept;
    end
  end

  // Delivery queue
  uop_t [DELIVERY_QUEUE_DEPTH-1:0] delivery_queue_q;
  logic [DELIVERY_POINTER_WIDTH-1:0] delivery_head_q;
  logic [DELIVERY_POINTER_WIDTH-1:0] delivery_tail_q;
  logic [DELIVERY_QUEUE_DEPTH-1:0] delivery_entry_offered;
  logic [DELIVERY_QUEUE_DEPTH-1:0] delivery_entry_write;
  logic [DELIVERY_QUEUE_DEPTH-1:0][LANE_INDEX_WIDTH-1:0] delivery_entry_lane;
  logic [LANE_COUNT_WIDTH-1:0] delivery_write_count;
  logic [LANE_COUNT_WIDTH-1:0] delivery_pop_count;

  assign delivery_write_count = check_fire_c ? check_accept_count_c : '0;

  // Pick the lane for each entry. The squash cancels the writes only at the end, so the back end's
  // late redirect stays off the lane decode.
  always_comb begin
    delivery_entry_offered = '0;
    delivery_entry_lane    = '0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (check_ready_c && check_accept_c[lane]) begin
        delivery_entry_offered[delivery_pointer_add(delivery_tail_q, lane)] = 1'b1;
        delivery_entry_lane[delivery_pointer_add(delivery_tail_q, lane)]    = LANE_INDEX_WIDTH'(lane);
      end
    end
  end

  assign delivery_entry_write = delivery_entry_offered & {DELIVERY_QUEUE_DEPTH{~squash.valid}};

  // Write each entry from its lane. The lane test always passes, and shows synthesis that the
  // read stays within the 6 lanes.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DELIVERY_QUEUE_DEPTH; entry++) begin
      if (delivery_entry_write[entry]) begin
        if (delivery_entry_lane[entry] < LANE_INDEX_WIDTH'(RENAME_WIDTH)) begin
          delivery_queue_q[entry] <= check_uop_c[delivery_entry_lane[entry]].uop;
        end
      end
    end
  end

  // Present the head to rename. The pointer sum stays below the depth, and the guard lets
  // synthesis see that for a depth that is not a power of two.
  always_comb begin
    logic [DELIVERY_POINTER_WIDTH-1:0] delivery_index;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      delivery_index = delivery_pointer_add(delivery_head_q, lane);
      ifu_rename_valid[lane] = delivery_count_q > DELIVERY_COUNT_WIDTH'(lane);
      ifu_rename_uop[lane] = '0;
      if (int'(delivery_index) < DELIVERY_QUEUE_DEPTH) begin
        ifu_rename_uop[lane] = delivery_queue_q[delivery_index];
      end
    end
  end

  always_comb begin
    delivery_pop_count = '0;
    if (rename_ifu_ready) begin
      delivery_pop_count = (delivery_count_q >= DELIVERY_COUNT_WIDTH'(RENAME_WIDTH)) ?
          LANE_COUNT_WIDTH'(RENAME_WIDTH) : LANE_COUNT_WIDTH'(delivery_count_q);
    end
  end

  // A back-end squash clears the queue after this cycle's transfer
  kh_queue_pointers #(
      .DEPTH           (DELIVERY_QUEUE_DEPTH),
      .PUSH_COUNT_WIDTH(LANE_COUNT_WIDTH),
      .POP_COUNT_WIDTH (LANE_COUNT_WIDTH)
  ) u_delivery_pointers (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (squash.valid & squash.from_backend),
      .push      (1'b1),
      .push_count(delivery_write_count),
      .pop_count (delivery_pop_count),
      .head      (delivery_head_q),
      .tail      (delivery_tail_q),
      .count     (delivery_count_q)
  );

  // Count the uops entering the delivery queue by path
  logic [  LANE_COUNT_WIDTH-1:0] delivery_decode_uops;
  logic [  LANE_COUNT_WIDTH-1:0] delivery_cache_uops;
  logic [  LANE_COUNT_WIDTH-1:0] delivery_decode_uops_q;
  logic [  LANE_COUNT_WIDTH-1:0] delivery_cache_uops_q;
  logic [PERF_COUNTER_WIDTH-1:0] decode_uop_count_q;
  logic [PERF_COUNTER_WIDTH-1:0] cache_uop_count_q;

  always_comb begin
    delivery_decode_uops = '0;
    delivery_cache_uops  = '0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (check_fire_c && check_accept_c[lane]) begin
        if (check_uop_c[lane].path == PATH_UOP_CACHE) begin
          delivery_cache_uops += 1'b1;
        end else begin
          delivery_decode_uops += 1'b1;
        end
      end
    end
  end

  // Add one cycle later to keep the adders off the check path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivery_decode_uops_q <= '0;
      delivery_cache_uops_q  <= '0;
      decode_uop_count_q     <= '0;
      cache_uop_count_q      <= '0;
    end else begin
      delivery_decode_uops_q <= delivery_decode_uops;
      delivery_cache_uops_q  <= delivery_cache_uops;
      decode_uop_count_q     <= decode_uop_count_q + PERF_COUNTER_WIDTH'(delivery_decode_uops_q);
      cache_uop_count_q      <= cache_uop_count_q + PERF_COUNTER_WIDTH'(delivery_cache_uops_q);
    end
  end

  assign deliver_regs_decode_count = decode_uop_count_q;
  assign deliver_regs_cache_count  = cache_uop_count_q;

  // Track the entry of the youngest uop in the delivery queue. Only a back-end squash clears it,
  // because a squash from inside the unit keeps the delivery queue.
  logic                       resume_entry_valid_q;
  logic [FTQ_INDEX_WIDTH-1:0] resume_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_entry_valid_q <= 1'b0;
      resume_entry_q       <= '0;
    end else if (squash.valid && squash.from_backend) begin
      resume_entry_valid_q <= 1'b0;
    end else if (check_fire_c && check_accept_c[0]) begin
      resume_entry_valid_q <= 1'b1;
      resume_entry_q       <= check_last_source_c.ftq_index;
    end
  end

  // Show the resume point
  assign deliver_ftq_resume = '{
          halted: halted_q,
          entry_valid: resume_entry_valid_q,
          entry: resume_entry_q,
          pc: resume_pc_q
      };

endmodule
