// Delivery checker

module kh_deliver_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
#(
    parameter int unsigned DECODE_QUEUE_DEPTH   = 8,
    parameter int unsigned CACHE_QUEUE_DEPTH    = 24,
    parameter int unsigned ORDER_QUEUE_DEPTH    = 16,
    parameter int unsigned DELIVERY_QUEUE_DEPTH = 12,
    parameter int unsigned MERGE_SEGMENTS       = 4,
    parameter int unsigned CACHE_UOP_BITS       = 1,
    parameter int unsigned CHECK_UOP_BITS       = 1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic              [            PC_WIDTH-1:0] soc_deliver_boot_pc,
    input squash_t                                      squash,
    input logic                                         fetch_deliver_token_valid,
    input segment_token_t                               fetch_deliver_token,
    input logic                                         deliver_fetch_token_ready,
    input logic              [        DECODE_WIDTH-1:0] decode_deliver_valid,
    input logic                                         deliver_decode_ready,
    input logic              [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid,
    input decode_uop_t       [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop,
    input logic                                         deliver_ucache_ready,
    input logic              [  PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count,
    input logic              [  PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count,
    input logic                                         deliver_ftq_redirect_valid,
    input logic                                         deliver_ftq_redirect_source_valid,
    input decoder_redirect_t                            deliver_ftq_redirect,
    input resume_point_t                                deliver_ftq_resume,
    input logic              [        RENAME_WIDTH-1:0] ifu_rename_valid,
    input uop_t              [        RENAME_WIDTH-1:0] ifu_rename_uop,

    // Internal state
    input logic                                               active_q,
    input logic        [            31:0]                     decode_count,
    input logic        [            31:0]                     cache_count,
    input logic        [            31:0]                     delivery_count,
    input logic                                               decode_write,
    input logic        [            31:0]                     decode_pop_count,
    input logic                                               cache_write,
    input logic        [            31:0]                     cache_pop_count,
    input logic                                               order_write,
    input logic        [            31:0]                     order_pop_count,
    input logic                                               check_free_c,
    input logic                                               path_blocked,
    input logic                                               merge_fire_m,
    input logic                                               merge_skip,
    input logic        [            31:0]                     skip_order_count,
    input logic        [            31:0]                     skip_cache_write_count,
    input logic        [RENAME_WIDTH-1:0]                     merge_decode_take_m,
    input logic        [RENAME_WIDTH-1:0]                     merge_cache_take_m,
    input decode_uop_t [RENAME_WIDTH-1:0]                     merge_decode_window_m,
    input logic        [RENAME_WIDTH-1:0][CACHE_UOP_BITS-1:0] merge_cache_window_m,
    input logic        [RENAME_WIDTH-1:0][CHECK_UOP_BITS-1:0] merge_uop_m,
    input logic        [RENAME_WIDTH-1:0]                     merge_valid_m,
    input logic        [RENAME_WIDTH-1:0]                     check_valid_c,
    input logic        [RENAME_WIDTH-1:0][CHECK_UOP_BITS-1:0] check_uop_c,
    input logic        [RENAME_WIDTH-1:0]                     check_accept_c,
    input logic                                               check_fire_c,
    input logic                                               check_redirect_c
);

  // Same layouts as the cache-path read of the merge and the check stage register
  typedef struct packed {
    logic                segment_last;
    logic [PC_WIDTH-1:0] next_pc;
    uop_t                uop;
  } cache_uop_t;

  typedef struct packed {
    segment_path_e       path;
    logic                refetch;
    logic                incomplete;
    logic [PC_WIDTH-1:0] next_pc;
    uop_t                uop;
  } check_uop_t;

  check_uop_t [RENAME_WIDTH-1:0] check_lane;
  check_uop_t [RENAME_WIDTH-1:0] merge_lane;
  cache_uop_t [RENAME_WIDTH-1:0] cache_window;

  initial begin
    if ($bits(check_uop_t) != CHECK_UOP_BITS) $error("check stage layout differs");
    if ($bits(cache_uop_t) != CACHE_UOP_BITS) $error("cache-path read layout differs");
  end

  always_comb begin
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      check_lane[lane]   = check_uop_t'(check_uop_c[lane]);
      merge_lane[lane]   = check_uop_t'(merge_uop_m[lane]);
      cache_window[lane] = cache_uop_t'(merge_cache_window_m[lane]);
    end
  end

  // Contiguous from lane 0
  function automatic logic contiguous(input logic [UOP_CACHE_PATH_WIDTH-1:0] valid);
    logic [UOP_CACHE_PATH_WIDTH:0] extended;
    extended = {1'b0, valid};
    return (extended & (extended + 1'b1)) == '0;
  endfunction

  // Cache-path lanes: only the last valid lane closes the segment, no refetch or end-only lane
  logic cache_lanes_ok;

  always_comb begin
    cache_lanes_ok = 1'b1;
    for (int lane = 0; lane < UOP_CACHE_PATH_WIDTH; lane++) begin
      if (ucache_deliver_valid[lane]) begin
        if (ucache_deliver_uop[lane].refetch || ucache_deliver_uop[lane].segment_end_only)
          cache_lanes_ok = 1'b0;
        if (ucache_deliver_uop[lane].segment_last
            != (lane == UOP_CACHE_PATH_WIDTH - 1 || !ucache_deliver_valid[lane+1]))
          cache_lanes_ok = 1'b0;
      end
    end
  end

  // Delivery queue writes and the lanes they take
  logic delivery_write;
  logic [PC_WIDTH-1:0] accepted_last_next_pc;
  logic [FTQ_INDEX_WIDTH-1:0] accepted_last_ftq_index;
  logic accepted_trap;
  logic accepted_pc_chain_ok;
  logic accepted_after_trap;
  logic [PC_WIDTH-1:0] rejected_pc;
  logic [FTQ_INDEX_WIDTH-1:0] rejected_ftq_index;
  logic [PC_WIDTH-1:0] rejected_expected_pc;
  logic rejected_pc_match;
  logic rejected_refetch;
  logic rejected_incomplete;

  assign delivery_write = check_fire_c & (|check_accept_c);

  always_comb begin
    logic found_reject;
    accepted_last_next_pc   = '0;
    accepted_last_ftq_index = '0;
    accepted_trap           = 1'b0;
    accepted_pc_chain_ok    = 1'b1;
    accepted_after_trap     = 1'b0;
    rejected_pc             = '0;
    rejected_ftq_index      = '0;
    rejected_expected_pc    = '0;
    rejected_pc_match       = 1'b0;
    rejected_refetch        = 1'b0;
    rejected_incomplete     = 1'b0;
    found_reject            = 1'b0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (check_accept_c[lane]) begin
        if (check_lane[lane].uop.pc != ((lane == 0) ? deliver_ftq_resume.pc : check_lane[lane-1].next_pc))
          accepted_pc_chain_ok = 1'b0;
        if (accepted_trap) accepted_after_trap = 1'b1;
        accepted_trap           = accepted_trap | check_lane[lane].uop.trap;
        accepted_last_next_pc   = check_lane[lane].next_pc;
        accepted_last_ftq_index = check_lane[lane].uop.ftq_index;
      end else if (check_valid_c[lane] && !found_reject) begin
        found_reject         = 1'b1;
        rejected_pc          = check_lane[lane].uop.pc;
        rejected_ftq_index   = check_lane[lane].uop.ftq_index;
        rejected_expected_pc = (lane == 0) ? deliver_ftq_resume.pc : check_lane[lane-1].next_pc;
        rejected_pc_match    = check_lane[lane].uop.pc == rejected_expected_pc;
        rejected_refetch     = check_lane[lane].refetch;
        rejected_incomplete  = check_lane[lane].incomplete;
      end
    end
  end

  // Shadow of the order queue with paths and FTQ indices
  segment_path_e [ORDER_QUEUE_DEPTH-1:0] token_path_q;
  logic [ORDER_QUEUE_DEPTH-1:0][FTQ_INDEX_WIDTH-1:0] token_index_q;
  int unsigned token_head_q;
  int unsigned token_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_head_q  <= 0;
      token_count_q <= 0;
    end else if (squash.valid) begin
      token_head_q  <= 0;
      token_count_q <= 0;
    end else begin
      if (order_write && token_count_q < ORDER_QUEUE_DEPTH) begin
        token_path_q[(token_head_q+token_count_q)%ORDER_QUEUE_DEPTH] <= fetch_deliver_token.path;
        token_index_q[(token_head_q+token_count_q)%ORDER_QUEUE_DEPTH] <= fetch_deliver_token.ftq_index;
      end
      token_head_q  <= (token_head_q + order_pop_count) % ORDER_QUEUE_DEPTH;
      token_count_q <= token_count_q + 32'(order_write) - order_pop_count;
    end
  end

  // Walk the tokens in order and take from the queue each one names, 6 entries at most
  int unsigned walk_decode_taken;
  int unsigned walk_cache_taken;
  int unsigned walk_closes;
  int unsigned walk_lanes;
  logic walk_index_mismatch;
  logic walk_payload_mismatch;

  always_comb begin
    int unsigned slots;
    logic closed;
    logic entry_close;
    check_uop_t expected;
    logic [FTQ_INDEX_WIDTH-1:0] index;
    expected              = '0;
    entry_close           = 1'b0;
    index                 = '0;
    walk_decode_taken     = 0;
    walk_cache_taken      = 0;
    walk_closes           = 0;
    walk_lanes            = 0;
    walk_index_mismatch   = 1'b0;
    walk_payload_mismatch = 1'b0;
    slots                 = 0;
    closed                = 1'b1;
    for (int token = 0; token < MERGE_SEGMENTS; token++) begin
      if (closed && token < token_count_q) begin
        closed = 1'b0;
        index  = token_index_q[(token_head_q+token)%ORDER_QUEUE_DEPTH];
        for (int step = 0; step < RENAME_WIDTH; step++) begin
          if (!closed && slots < RENAME_WIDTH) begin
            expected    = '0;
            entry_close = 1'b0;
            if (token_path_q[(token_head_q+token)%ORDER_QUEUE_DEPTH] == PATH_DECODE) begin
              if (walk_decode_taken < decode_count) begin
                expected = '{
                    path: PATH_DECODE,
                    refetch: merge_decode_window_m[walk_decode_taken].refetch,
                    incomplete: merge_decode_window_m[walk_decode_taken].incomplete,
                    next_pc: merge_decode_window_m[walk_decode_taken].next_pc,
                    uop: merge_decode_window_m[walk_decode_taken].uop
                };
                entry_close = merge_decode_window_m[walk_decode_taken].segment_last
                    || merge_decode_window_m[walk_decode_taken].segment_end_only;
                if (!merge_decode_window_m[walk_decode_taken].segment_end_only) begin
                  if (expected.uop.ftq_index != index) walk_index_mismatch = 1'b1;
                  if (walk_lanes >= RENAME_WIDTH || merge_lane[walk_lanes] != expected)
                    walk_payload_mismatch = 1'b1;
                  walk_lanes++;
                end
                walk_decode_taken++;
                slots++;
                closed = entry_close;
              end else begin
                slots = RENAME_WIDTH;
              end
            end else begin
              if (walk_cache_taken < cache_count) begin
                expected = '{
                    path: PATH_UOP_CACHE,
                    refetch: 1'b0,
                    incomplete: 1'b0,
                    next_pc: cache_window[walk_cache_taken].next_pc,
                    uop: cache_window[walk_cache_taken].uop
                };
                if (expected.uop.ftq_index != index) walk_index_mismatch = 1'b1;
                if (walk_lanes >= RENAME_WIDTH || merge_lane[walk_lanes] != expected)
                  walk_payload_mismatch = 1'b1;
                walk_lanes++;
                closed = cache_window[walk_cache_taken].segment_last;
                walk_cache_taken++;
                slots++;
              end else begin
                slots = RENAME_WIDTH;
              end
            end
          end
        end
        if (closed) walk_closes++;
      end
    end
  end

  // Counter steps by path
  logic [31:0] decode_written;
  logic [31:0] cache_written;

  always_comb begin
    decode_written = 0;
    cache_written  = 0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (check_fire_c && check_accept_c[lane]) begin
        if (check_lane[lane].path == PATH_UOP_CACHE) cache_written++;
        else decode_written++;
      end
    end
  end

  // Trap seen in the delivery queue, until the squash
  logic trap_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trap_seen_q <= 1'b0;
    end else if (squash.valid) begin
      trap_seen_q <= 1'b0;
    end else if (delivery_write && accepted_trap) begin
      trap_seen_q <= 1'b1;
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !deliver_decode_ready && !deliver_ucache_ready && !deliver_fetch_token_ready
      && !deliver_ftq_redirect_valid && !deliver_ftq_redirect_source_valid && ifu_rename_valid == '0);

  // No X on valids and readies
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        deliver_decode_ready,
        deliver_ucache_ready,
        deliver_fetch_token_ready,
        deliver_ftq_redirect_valid,
        deliver_ftq_redirect_source_valid,
        ifu_rename_valid
      }
  ));

  // Room for whole transfers. The queue pointer checker bounds the counts and pointers.
  a_cache_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_ucache_ready |-> cache_count + UOP_CACHE_PATH_WIDTH <= CACHE_QUEUE_DEPTH);
  a_delivery_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      delivery_write |-> delivery_count + $countones(
      check_accept_c
  ) <= DELIVERY_QUEUE_DEPTH);
  a_decode_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_decode_ready |-> decode_count + DECODE_WIDTH <= DECODE_QUEUE_DEPTH);

  // Readies leave from flops and still follow the occupancy of this cycle
  a_decode_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_decode_ready == (active_q && decode_count + DECODE_WIDTH <= DECODE_QUEUE_DEPTH));
  a_cache_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_ucache_ready == (active_q
      && cache_count + UOP_CACHE_PATH_WIDTH <= CACHE_QUEUE_DEPTH));

  // Merge follows the tokens
  a_merge_takes_in_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_fire_m |-> merge_decode_take_m == RENAME_WIDTH'((1 << walk_decode_taken) - 1)
      && merge_cache_take_m == RENAME_WIDTH'((1 << walk_cache_taken) - 1));
  a_merge_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_fire_m |-> decode_pop_count == walk_decode_taken
      && cache_pop_count == walk_cache_taken && order_pop_count == walk_closes);
  a_merge_idle_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      !merge_fire_m |-> decode_pop_count == 0 && cache_pop_count == 0 && order_pop_count == 0);
  a_merge_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_fire_m |-> !walk_payload_mismatch
      && merge_valid_m == RENAME_WIDTH'((1 << walk_lanes) - 1));
  a_merge_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_free_c && !path_blocked && !squash.valid
      && walk_decode_taken + walk_cache_taken > 0 |-> merge_fire_m);
  a_token_index :
  assert property (@(posedge clk) disable iff (!rst_n) merge_fire_m |-> !walk_index_mismatch);

  // Merge skip: a cache segment with its token, while every queue and the check register are empty,
  // loads its first lanes into the check register, and the queues take only the lanes beyond them
  a_skip_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_skip |-> decode_count == 0 && cache_count == 0 && skip_order_count == 0
      && !check_valid_c[0] && !merge_fire_m && !path_blocked && !squash.valid
      && fetch_deliver_token_valid && deliver_fetch_token_ready
      && fetch_deliver_token.path == PATH_UOP_CACHE && ucache_deliver_valid[0] && deliver_ucache_ready);
  a_skip_token_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_skip |-> fetch_deliver_token.ftq_index == ucache_deliver_uop[0].uop.ftq_index);
  a_skip_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_skip |-> order_write == ucache_deliver_valid[RENAME_WIDTH] && !decode_write
      && cache_write == ucache_deliver_valid[RENAME_WIDTH]
      && (!cache_write
          || skip_cache_write_count == 32'($countones(ucache_deliver_valid)) - RENAME_WIDTH));
  for (genvar lane = 0; lane < RENAME_WIDTH; lane++) begin : g_skip_lane
    a_skip_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_skip |=> check_valid_c[lane] == $past(ucache_deliver_valid[lane])
        && (!check_valid_c[lane]
            || check_uop_c[lane][$bits(uop_t)+PC_WIDTH-1:0] == $past(
        {ucache_deliver_uop[lane].next_pc, ucache_deliver_uop[lane].uop}
    )));
  end

  // Cache path lanes
  a_cache_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(ucache_deliver_valid));
  a_cache_lanes_closed :
  assert property (@(posedge clk) disable iff (!rst_n) cache_lanes_ok);

  // Count cycles since reset, so that two-cycle histories never reach back into reset
  logic [1:0] cycles_after_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_after_reset <= '0;
    end else if (cycles_after_reset != 2'd3) begin
      cycles_after_reset <= cycles_after_reset + 1'b1;
    end
  end

  // Counters step by the uops each path writes into the delivery queue, one cycle late
  a_decode_counter_step :
  assert property (@(posedge clk) disable iff (!rst_n) cycles_after_reset >= 2'd2 |->
      deliver_regs_decode_count == PERF_COUNTER_WIDTH'($past(
      deliver_regs_decode_count
  ) + $past(
      decode_written, 2
  )));
  a_cache_counter_step :
  assert property (@(posedge clk) disable iff (!rst_n) cycles_after_reset >= 2'd2 |->
      deliver_regs_cache_count == PERF_COUNTER_WIDTH'($past(
      deliver_regs_cache_count
  ) + $past(
      cache_written, 2
  )));
  a_counters_reset :
  assert property (@(posedge clk) !rst_n |->
      deliver_regs_decode_count == '0 && deliver_regs_cache_count == '0);

  // Lanes contiguous
  a_decode_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(
      UOP_CACHE_PATH_WIDTH'(decode_deliver_valid)
  ));
  a_check_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(
      UOP_CACHE_PATH_WIDTH'(check_valid_c)
  ));
  a_accept_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(
      UOP_CACHE_PATH_WIDTH'(check_accept_c)
  ));
  a_rename_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(
      UOP_CACHE_PATH_WIDTH'(ifu_rename_valid)
  ));
  a_rename_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      ifu_rename_valid
  ) == ((delivery_count < RENAME_WIDTH) ? delivery_count : RENAME_WIDTH));

  // Decoder redirect from a flop
  a_redirect_raised_by_check :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      deliver_ftq_redirect_valid
  ) |-> $past(
      check_fire_c && check_redirect_c
  ));
  a_redirect_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_ftq_redirect_valid && !squash.valid |=>
      deliver_ftq_redirect_valid && $stable(
      deliver_ftq_redirect
  ));
  a_redirect_gone_after_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      squash.valid |=> !deliver_ftq_redirect_valid);
  a_redirect_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_fire_c && check_redirect_c |=>
      deliver_ftq_redirect.pc == $past(
      rejected_pc
  ) && deliver_ftq_redirect.ftq_index == $past(
      rejected_ftq_index
  ) && deliver_ftq_redirect.retry == $past(
      rejected_pc_match && !rejected_incomplete
  ) && deliver_ftq_redirect.target == $past(
      rejected_pc_match ? rejected_pc : rejected_expected_pc
  ));
  a_redirect_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_fire_c && check_redirect_c |-> !rejected_pc_match || rejected_refetch);
  a_no_check_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_ftq_redirect_valid |-> !check_fire_c && !merge_fire_m
      && !decode_write && !cache_write && !order_write);

  // Nothing after a trap until the squash
  a_no_delivery_after_trap :
  assert property (@(posedge clk) disable iff (!rst_n) trap_seen_q |-> !delivery_write);
  a_trap_ends_write :
  assert property (@(posedge clk) disable iff (!rst_n) delivery_write |-> !accepted_after_trap);


  // Resume PC
  a_resume_boot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q && !squash.valid |=> deliver_ftq_resume.pc == $past(
      soc_deliver_boot_pc
  ));
  a_resume_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      squash.valid |=> deliver_ftq_resume.pc == $past(
      squash.target
  ));
  a_resume_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !squash.valid && delivery_write |=>
      deliver_ftq_resume.pc == $past(
      accepted_last_next_pc
  ));
  a_resume_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !squash.valid && !delivery_write |=> $stable(
      deliver_ftq_resume.pc
  ));
  // Resume point for the safe-state restart
  a_resume_point_halted :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_ftq_resume.halted == trap_seen_q);
  a_resume_point_final_in_squash :
  assert property (@(posedge clk) disable iff (!rst_n) squash.valid |-> !delivery_write);
  a_resume_entry_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !deliver_ftq_resume.entry_valid);
  a_resume_entry_backend_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      squash.valid && squash.from_backend |=> !deliver_ftq_resume.entry_valid);
  a_resume_entry_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      delivery_write |=> deliver_ftq_resume.entry_valid && deliver_ftq_resume.entry == $past(
      accepted_last_ftq_index
  ));
  a_resume_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !delivery_write && !(squash.valid && squash.from_backend) |=>
      $stable(
      deliver_ftq_resume.entry_valid
  ) && (!deliver_ftq_resume.entry_valid || $stable(
      deliver_ftq_resume.entry
  )));

  a_delivered_pc_chain :
  assert property (@(posedge clk) disable iff (!rst_n) delivery_write |-> accepted_pc_chain_ok);

endmodule
