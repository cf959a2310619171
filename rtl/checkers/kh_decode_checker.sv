// Decode stage checker

module kh_decode_checker
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input squash_t squash,

    input logic        [DECODE_WIDTH-1:0] align_decode_valid,
    input align_inst_t [DECODE_WIDTH-1:0] align_decode_inst,
    input logic                           decode_align_ready,

    input logic        [DECODE_WIDTH-1:0] decode_deliver_valid,
    input decode_uop_t [DECODE_WIDTH-1:0] decode_deliver_uop,
    input logic                           deliver_decode_ready
);

  // Lane masks that are contiguous from lane 0
  function automatic logic contiguous(input logic [DECODE_WIDTH-1:0] valid);
    return (valid & (valid + 1'b1)) == '0;
  endfunction

  logic unused_squash_fields;
  assign unused_squash_fields = ^{squash.from_backend, squash.target};

  logic group_accepted;
  assign group_accepted = decode_align_ready && (align_decode_valid != '0) && !squash.valid;

  // Reset and known values
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> decode_deliver_valid == '0);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      decode_deliver_valid
  ) && !$isunknown(
      decode_align_ready
  ));

  // Handshake
  a_output_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(decode_deliver_valid));

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (decode_deliver_valid != '0) && !deliver_decode_ready && !squash.valid
    |=> $stable(
      decode_deliver_valid
  ) && $stable(
      decode_deliver_uop
  ));

  a_ready_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((decode_deliver_valid == '0) || deliver_decode_ready) |-> decode_align_ready);

  a_group_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_accepted |=> decode_deliver_valid == $past(
      align_decode_valid
  ));

  a_squash_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    squash.valid |=> decode_deliver_valid == '0);

  a_empty_without_input :
  assert property (@(posedge clk) disable iff (!rst_n)
    (decode_deliver_valid == '0) && !group_accepted |=> decode_deliver_valid == '0);

  // Lane contents
  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    decode_uop_t lane_uop;
    logic        lane_valid;

    assign lane_uop   = decode_deliver_uop[lane];
    assign lane_valid = decode_deliver_valid[lane];

    a_trap_class :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.uop.trap |->
        lane_uop.uop.op == OP_TRAP && lane_uop.uop.trap_cause != CAUSE_NONE);

    a_trap_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.uop.op == OP_TRAP |-> lane_uop.uop.trap);

    a_trap_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.uop.trap |->
        !lane_uop.uop.pred_taken && lane_uop.uop.pred_target == '0 &&
        lane_uop.uop.cfi == CFI_NONE && lane_uop.next_pc == '0);

    a_trap_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.uop.trap |->
        (lane_uop.uop.trap_cause == CAUSE_ILLEGAL)
          ? lane_uop.uop.tval == PC_WIDTH'(lane_uop.uop.inst)
          : !lane_uop.uop.compressed && lane_uop.uop.inst == '0);

    a_lane_identity :
    assert property (@(posedge clk) disable iff (!rst_n)
      group_accepted && align_decode_valid[lane] |=>
        lane_uop.uop.pc == $past(
        align_decode_inst[lane].pc
    ) && lane_uop.uop.ftq_index == $past(
        align_decode_inst[lane].ftq_index
    ) && lane_uop.segment_last == $past(
        align_decode_inst[lane].segment_last
    ) && lane_uop.segment_end_only == $past(
        align_decode_inst[lane].segment_end_only
    ) && lane_uop.uop.last_in_block == $past(
        align_decode_inst[lane].last_in_block
    ));

    a_incomplete_refetch :
    assert property (@(posedge clk) disable iff (!rst_n)
      group_accepted && align_decode_valid[lane] && align_decode_inst[lane].incomplete &&
        !align_decode_inst[lane].segment_end_only |=> lane_uop.refetch);

    a_refetch_not_trap :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.refetch |-> !lane_uop.uop.trap && !lane_uop.segment_end_only);

    a_refetch_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.refetch |->
        !lane_uop.uop.pred_taken && lane_uop.uop.cfi == CFI_NONE && lane_uop.next_pc == '0);

    a_segment_close_not_trap :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.segment_end_only |-> !lane_uop.uop.trap);

    a_prediction_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && !lane_uop.uop.pred_taken |-> lane_uop.uop.pred_target == '0);

    a_prediction_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid && lane_uop.uop.pred_taken |->
        lane_uop.uop.cfi != CFI_NONE && lane_uop.next_pc == lane_uop.uop.pred_target);

    a_payload_known :
    assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> !$isunknown(lane_uop));
  end

endmodule
