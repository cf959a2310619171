// Delivery checker

module kh_deliver_checker
  import kh_pkg::*;
#(
    parameter int unsigned DECODE_QUEUE_DEPTH   = 8,
    parameter int unsigned ORDER_QUEUE_DEPTH    = 16,
    parameter int unsigned DELIVERY_QUEUE_DEPTH = 12,
    parameter int unsigned CHECK_UOP_BITS       = 1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic              [    PC_WIDTH-1:0] soc_deliver_boot_pc,
    input squash_t                              ftq_squash,
    input logic                                 fetch_deliver_token_valid,
    input segment_token_t                       fetch_deliver_token,
    input logic                                 deliver_fetch_token_ready,
    input logic              [DECODE_WIDTH-1:0] decode_deliver_valid,
    input logic                                 deliver_decode_ready,
    input logic                                 deliver_ftq_redirect_valid,
    input decoder_redirect_t                    deliver_ftq_redirect,
    input logic              [    PC_WIDTH-1:0] deliver_resume_pc,
    input logic              [RENAME_WIDTH-1:0] ifu_rename_valid,
    input uop_t              [RENAME_WIDTH-1:0] ifu_rename_uop,

    // Internal state
    input logic                                               active_q,
    input logic        [            31:0]                     decode_count,
    input logic        [            31:0]                     order_count,
    input logic        [            31:0]                     delivery_count,
    input logic                                               decode_write,
    input logic        [            31:0]                     decode_write_count,
    input logic        [            31:0]                     decode_pop_count,
    input logic                                               order_write,
    input logic        [            31:0]                     order_pop_count,
    input logic                                               merge_fire_m,
    input logic        [RENAME_WIDTH-1:0]                     merge_take_m,
    input decode_uop_t [RENAME_WIDTH-1:0]                     merge_decode_window_m,
    input logic        [RENAME_WIDTH-1:0]                     check_valid_c,
    input logic        [RENAME_WIDTH-1:0][CHECK_UOP_BITS-1:0] check_uop_c,
    input logic        [RENAME_WIDTH-1:0]                     check_accept_c,
    input logic                                               check_fire_c,
    input logic                                               check_redirect_c
);

  // Same layout as the check stage register
  typedef struct packed {
    logic                refetch;
    logic [PC_WIDTH-1:0] next_pc;
    uop_t                uop;
  } check_uop_t;

  check_uop_t [RENAME_WIDTH-1:0] check_lane;

  initial begin
    if ($bits(check_uop_t) != CHECK_UOP_BITS) $error("check stage layout differs");
  end

  always_comb begin
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      check_lane[lane] = check_uop_t'(check_uop_c[lane]);
    end
  end

  // Contiguous from lane 0
  function automatic logic contiguous(input logic [RENAME_WIDTH-1:0] valid);
    logic [RENAME_WIDTH:0] extended;
    extended = {1'b0, valid};
    return (extended & (extended + 1'b1)) == '0;
  endfunction

  // Delivery queue writes and the lanes they take
  logic delivery_write;
  logic [PC_WIDTH-1:0] accepted_last_next_pc;
  logic accepted_trap;
  logic accepted_pc_chain_ok;
  logic accepted_after_trap;
  logic [PC_WIDTH-1:0] rejected_pc;
  logic [FTQ_INDEX_WIDTH-1:0] rejected_ftq_index;
  logic [PC_WIDTH-1:0] rejected_expected_pc;
  logic rejected_pc_match;
  logic rejected_refetch;

  assign delivery_write = check_fire_c & (|check_accept_c);

  always_comb begin
    logic found_reject;
    accepted_last_next_pc = '0;
    accepted_trap         = 1'b0;
    accepted_pc_chain_ok  = 1'b1;
    accepted_after_trap   = 1'b0;
    rejected_pc           = '0;
    rejected_ftq_index    = '0;
    rejected_expected_pc  = '0;
    rejected_pc_match     = 1'b0;
    rejected_refetch      = 1'b0;
    found_reject          = 1'b0;
    for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
      if (check_accept_c[lane]) begin
        if (check_lane[lane].uop.pc != ((lane == 0) ? deliver_resume_pc : check_lane[lane-1].next_pc))
          accepted_pc_chain_ok = 1'b0;
        if (accepted_trap) accepted_after_trap = 1'b1;
        accepted_trap         = accepted_trap | check_lane[lane].uop.trap;
        accepted_last_next_pc = check_lane[lane].next_pc;
      end else if (check_valid_c[lane] && !found_reject) begin
        found_reject         = 1'b1;
        rejected_pc          = check_lane[lane].uop.pc;
        rejected_ftq_index   = check_lane[lane].uop.ftq_index;
        rejected_expected_pc = (lane == 0) ? deliver_resume_pc : check_lane[lane-1].next_pc;
        rejected_pc_match    = check_lane[lane].uop.pc == rejected_expected_pc;
        rejected_refetch     = check_lane[lane].refetch;
      end
    end
  end

  // Shadow of the order queue with FTQ indices
  logic [ORDER_QUEUE_DEPTH-1:0][FTQ_INDEX_WIDTH-1:0] token_index_q;
  int unsigned token_head_q;
  int unsigned token_count_q;
  logic token_index_mismatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_head_q  <= 0;
      token_count_q <= 0;
    end else if (ftq_squash.valid) begin
      token_head_q  <= 0;
      token_count_q <= 0;
    end else begin
      if (order_write && token_count_q < ORDER_QUEUE_DEPTH) begin
        token_index_q[(token_head_q+token_count_q)%ORDER_QUEUE_DEPTH] <= fetch_deliver_token.ftq_index;
      end
      token_head_q  <= (token_head_q + order_pop_count) % ORDER_QUEUE_DEPTH;
      token_count_q <= token_count_q + 32'(order_write) - order_pop_count;
    end
  end

  // Merged uops carry the FTQ index of their token
  always_comb begin
    int unsigned segment;
    segment = 0;
    token_index_mismatch = 1'b0;
    if (merge_fire_m) begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (merge_take_m[slot]) begin
          if (segment >= token_count_q) begin
            token_index_mismatch = 1'b1;
          end else if (!merge_decode_window_m[slot].segment_end_only
              && merge_decode_window_m[slot].uop.ftq_index
                 != token_index_q[(token_head_q+segment)%ORDER_QUEUE_DEPTH]) begin
            token_index_mismatch = 1'b1;
          end
          if (merge_decode_window_m[slot].segment_end_only
              || merge_decode_window_m[slot].segment_last) begin
            segment++;
          end
        end
      end
    end
  end

  // Trap seen in the delivery queue, until the squash
  logic trap_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trap_seen_q <= 1'b0;
    end else if (ftq_squash.valid) begin
      trap_seen_q <= 1'b0;
    end else if (delivery_write && accepted_trap) begin
      trap_seen_q <= 1'b1;
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !deliver_decode_ready && !deliver_fetch_token_ready
      && !deliver_ftq_redirect_valid && ifu_rename_valid == '0);

  // No X on valids and readies
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        deliver_decode_ready,
        deliver_fetch_token_ready,
        deliver_ftq_redirect_valid,
        ifu_rename_valid
      }
  ));

  // Occupancy bounds
  a_decode_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) decode_count <= DECODE_QUEUE_DEPTH);
  a_order_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= ORDER_QUEUE_DEPTH);
  a_delivery_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) delivery_count <= DELIVERY_QUEUE_DEPTH);

  // No overflow or underflow
  a_decode_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_write |-> decode_count + decode_write_count <= DECODE_QUEUE_DEPTH);
  a_decode_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) decode_pop_count <= decode_count);
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_write |-> order_count < ORDER_QUEUE_DEPTH);
  a_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop_count <= order_count);
  a_delivery_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      delivery_write |-> delivery_count + $countones(
      check_accept_c
  ) <= DELIVERY_QUEUE_DEPTH);
  a_decode_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_decode_ready |-> decode_count + DECODE_WIDTH <= DECODE_QUEUE_DEPTH);

  // Token path
  a_token_path_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_deliver_token_valid |-> fetch_deliver_token.path == PATH_DECODE);
  a_token_index :
  assert property (@(posedge clk) disable iff (!rst_n) !token_index_mismatch);

  // Lanes contiguous
  a_decode_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(
      RENAME_WIDTH'(decode_deliver_valid)
  ));
  a_check_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(check_valid_c));
  a_accept_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(check_accept_c));
  a_rename_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(ifu_rename_valid));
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
      deliver_ftq_redirect_valid && !ftq_squash.valid |=>
      deliver_ftq_redirect_valid && $stable(
      deliver_ftq_redirect
  ));
  a_redirect_gone_after_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftq_squash.valid |=> !deliver_ftq_redirect_valid);
  a_redirect_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_fire_c && check_redirect_c |=>
      deliver_ftq_redirect.pc == $past(
      rejected_pc
  ) && deliver_ftq_redirect.ftq_index == $past(
      rejected_ftq_index
  ) && deliver_ftq_redirect.retry == $past(
      rejected_pc_match
  ) && deliver_ftq_redirect.target == $past(
      rejected_pc_match ? rejected_pc : rejected_expected_pc
  ));
  a_redirect_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_fire_c && check_redirect_c |-> !rejected_pc_match || rejected_refetch);
  a_no_check_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver_ftq_redirect_valid |-> !check_fire_c && !merge_fire_m
      && !decode_write && !order_write);

  // Nothing after a trap until the squash
  a_no_delivery_after_trap :
  assert property (@(posedge clk) disable iff (!rst_n) trap_seen_q |-> !delivery_write);
  a_trap_ends_write :
  assert property (@(posedge clk) disable iff (!rst_n) delivery_write |-> !accepted_after_trap);


  // Resume PC
  a_resume_boot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active_q && !ftq_squash.valid |=> deliver_resume_pc == $past(
      soc_deliver_boot_pc
  ));
  a_resume_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftq_squash.valid |=> deliver_resume_pc == $past(
      ftq_squash.target
  ));
  a_resume_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !ftq_squash.valid && delivery_write |=>
      deliver_resume_pc == $past(
      accepted_last_next_pc
  ));
  a_resume_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !ftq_squash.valid && !delivery_write |=> $stable(
      deliver_resume_pc
  ));
  a_delivered_pc_chain :
  assert property (@(posedge clk) disable iff (!rst_n) delivery_write |-> accepted_pc_chain_ok);

endmodule
