// Four-lane decode stage

module kh_decode
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Back-end redirect and the FTQ's squash
    input logic                be_decode_redirect_valid,
    input logic [PC_WIDTH-1:0] be_decode_redirect_target,
    input squash_t             ftq_squash,

    // Aligner lanes
    input  logic        [DECODE_WIDTH-1:0] align_decode_valid,
    input  align_inst_t [DECODE_WIDTH-1:0] align_decode_inst,
    output logic                           decode_align_ready,

    // Delivery lanes
    output logic        [DECODE_WIDTH-1:0] decode_deliver_valid,
    output decode_uop_t [DECODE_WIDTH-1:0] decode_deliver_uop,
    input  logic                           deliver_decode_ready
);

  localparam logic [PC_WIDTH-1:0] COMPRESSED_BYTES = PC_WIDTH'(2);
  localparam logic [PC_WIDTH-1:0] FULL_BYTES = PC_WIDTH'(4);
  // The J-immediate is the widest transfer offset
  localparam int unsigned OFFSET_WIDTH = 21;
  localparam int unsigned UPPER_WIDTH = PC_WIDTH - OFFSET_WIDTH;

  decode_uop_t [DECODE_WIDTH-1:0] lane_uop_d0;

  // Join the squash, of which only the strobe matters here
  squash_t squash;
  logic    unused_squash_fields;

  assign squash = squash_join(be_decode_redirect_valid, be_decode_redirect_target, ftq_squash);
  assign unused_squash_fields = ^{squash.from_backend, squash.target};

  // Decode each lane
  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    align_inst_t                    lane_inst_d0;
    logic        [  INST_WIDTH-1:0] expanded_inst_d0;
    logic                           expand_illegal_d0;
    logic        [  INST_WIDTH-1:0] decode_inst_d0;
    logic        [  INST_WIDTH-1:0] raw_inst_d0;

    logic                           decoder_illegal_d0;
    uop_op_e                        decoder_op_d0;
    logic        [             4:0] decoder_fn_d0;
    logic                           decoder_word_d0;
    logic                           decoder_use_imm_d0;
    uop_reg_t                       decoder_rd_d0;
    uop_reg_t                       decoder_rs1_d0;
    uop_reg_t                       decoder_rs2_d0;
    uop_reg_t                       decoder_rs3_d0;
    logic        [   IMM_WIDTH-1:0] decoder_imm_d0;
    cfi_kind_e                      decoder_cfi_d0;

    logic        [OFFSET_WIDTH-1:0] jump_offset_d0;
    logic        [OFFSET_WIDTH-1:0] branch_offset_d0;
    logic        [OFFSET_WIDTH-1:0] compressed_jump_offset_d0;
    logic        [OFFSET_WIDTH-1:0] compressed_branch_offset_d0;
    logic        [OFFSET_WIDTH-1:0] transfer_offset_d0;
    logic        [  OFFSET_WIDTH:0] low_sum_d0;
    logic        [ UPPER_WIDTH-1:0] upper_pc_d0;
    logic        [ UPPER_WIDTH-1:0] upper_up_d0;
    logic        [ UPPER_WIDTH-1:0] upper_down_d0;
    logic        [ UPPER_WIDTH-1:0] upper_target_d0;
    logic        [    PC_WIDTH-1:0] transfer_target_d0;
    logic        [    PC_WIDTH-1:0] fall_through_d0;
    logic                           fetch_trap_d0;
    logic                           refetch_d0;
    logic                           illegal_d0;
    logic                           follow_taken_d0;
    logic        [    PC_WIDTH-1:0] taken_pc_d0;
    trap_cause_e                    fetch_cause_d0;
    decode_uop_t                    lane_result_d0;

    assign lane_inst_d0 = align_decode_inst[lane];

    // The decoded class decides the transfer kind, not the predicted one
    logic unused_pred_cfi;
    assign unused_pred_cfi = ^lane_inst_d0.pred_cfi;

    kh_rvc_expand u_rvc_expand (
        .compressed_inst(lane_inst_d0.bits[15:0]),
        .expanded_inst  (expanded_inst_d0),
        .illegal        (expand_illegal_d0)
    );

    assign decode_inst_d0 = lane_inst_d0.compressed ? expanded_inst_d0 : lane_inst_d0.bits;
    assign raw_inst_d0 = lane_inst_d0.compressed ? {16'h0000, lane_inst_d0.bits[15:0]}
                                                 : lane_inst_d0.bits;

    kh_decoder u_decoder (
        .inst   (decode_inst_d0),
        .illegal(decoder_illegal_d0),
        .op     (decoder_op_d0),
        .fn     (decoder_fn_d0),
        .word   (decoder_word_d0),
        .use_imm(decoder_use_imm_d0),
        .rd     (decoder_rd_d0),
        .rs1    (decoder_rs1_d0),
        .rs2    (decoder_rs2_d0),
        .rs3    (decoder_rs3_d0),
        .imm    (decoder_imm_d0),
        .cfi    (decoder_cfi_d0)
    );

    // Take the offsets from the raw bits, beside the expander
    assign jump_offset_d0 = {
      lane_inst_d0.bits[31],
      lane_inst_d0.bits[19:12],
      lane_inst_d0.bits[20],
      lane_inst_d0.bits[30:21],
      1'b0
    };
    assign branch_offset_d0 = {
      {(OFFSET_WIDTH - 12) {lane_inst_d0.bits[31]}},
      lane_inst_d0.bits[7],
      lane_inst_d0.bits[30:25],
      lane_inst_d0.bits[11:8],
      1'b0
    };
    assign compressed_jump_offset_d0 = {
      {(OFFSET_WIDTH - 11) {lane_inst_d0.bits[12]}},
      lane_inst_d0.bits[8],
      lane_inst_d0.bits[10:9],
      lane_inst_d0.bits[6],
      lane_inst_d0.bits[7],
      lane_inst_d0.bits[2],
      lane_inst_d0.bits[11],
      lane_inst_d0.bits[5:3],
      1'b0
    };
    assign compressed_branch_offset_d0 = {
      {(OFFSET_WIDTH - 8) {lane_inst_d0.bits[12]}},
      lane_inst_d0.bits[6:5],
      lane_inst_d0.bits[2],
      lane_inst_d0.bits[11:10],
      lane_inst_d0.bits[4:3],
      1'b0
    };

    // Pick the offset by format
    // Bit 14 tells C.J from C.BEQZ and C.BNEZ, and bit 3 tells JAL from the branches.
    always_comb begin
      if (lane_inst_d0.compressed) begin
        transfer_offset_d0 = lane_inst_d0.bits[14] ? compressed_branch_offset_d0
                                                   : compressed_jump_offset_d0;
      end else begin
        transfer_offset_d0 = lane_inst_d0.bits[3] ? jump_offset_d0 : branch_offset_d0;
      end
    end

    // Add the low bits and select the upper bits
    // A full 40-bit add behind the aligner register does not fit the cycle, so the
    // upper bits take only the carry and the offset's sign and pick one of three
    // values formed from the PC alone.
    kh_prefix_adder #(
        .WIDTH(OFFSET_WIDTH + 1)
    ) u_low_adder (
        .left ({1'b0, lane_inst_d0.pc[OFFSET_WIDTH-1:0]}),
        .right({1'b0, transfer_offset_d0}),
        .sum  (low_sum_d0)
    );

    assign upper_pc_d0   = lane_inst_d0.pc[PC_WIDTH-1:OFFSET_WIDTH];
    assign upper_up_d0   = upper_pc_d0 + 1'b1;
    assign upper_down_d0 = upper_pc_d0 - 1'b1;

    // Select the upper bits as an AND-OR of one-hot terms
    // Synthesis otherwise folds the three values back into an adder behind the low carry.
    logic upper_keep_d0;
    logic upper_raise_d0;
    logic upper_lower_d0;

    assign upper_keep_d0 = low_sum_d0[OFFSET_WIDTH] == transfer_offset_d0[OFFSET_WIDTH-1];
    assign upper_raise_d0 = low_sum_d0[OFFSET_WIDTH] & ~transfer_offset_d0[OFFSET_WIDTH-1];
    assign upper_lower_d0 = ~low_sum_d0[OFFSET_WIDTH] & transfer_offset_d0[OFFSET_WIDTH-1];
    assign upper_target_d0 = ({UPPER_WIDTH{upper_keep_d0}} & upper_pc_d0) |
        ({UPPER_WIDTH{upper_raise_d0}} & upper_up_d0) |
        ({UPPER_WIDTH{upper_lower_d0}} & upper_down_d0);

    assign transfer_target_d0 = {upper_target_d0, low_sum_d0[OFFSET_WIDTH-1:0]};
    assign fall_through_d0 = lane_inst_d0.pc +
        (lane_inst_d0.compressed ? COMPRESSED_BYTES : FULL_BYTES);

    // Classify fetch status
    always_comb begin
      fetch_trap_d0  = 1'b1;
      refetch_d0     = 1'b0;
      fetch_cause_d0 = CAUSE_NONE;
      unique case (lane_inst_d0.fault)
        FETCH_FAULT_PAGE:   fetch_cause_d0 = CAUSE_FETCH_PAGE;
        FETCH_FAULT_ACCESS: fetch_cause_d0 = CAUSE_FETCH_ACCESS;
        FETCH_FAULT_POISON: fetch_cause_d0 = CAUSE_HARDWARE_ERROR;
        FETCH_FAULT_UNCORRECTABLE: begin
          fetch_trap_d0  = lane_inst_d0.retried;
          refetch_d0     = !lane_inst_d0.retried;
          fetch_cause_d0 = lane_inst_d0.retried ? CAUSE_HARDWARE_ERROR : CAUSE_NONE;
        end
        default:            fetch_trap_d0 = 1'b0;
      endcase
    end

    assign illegal_d0 = (lane_inst_d0.compressed && expand_illegal_d0) || decoder_illegal_d0;

    // Pick the followed path
    always_comb begin
      follow_taken_d0 = 1'b0;
      taken_pc_d0     = transfer_target_d0;
      unique case (decoder_op_d0)
        OP_JAL:    follow_taken_d0 = 1'b1;
        OP_BRANCH: follow_taken_d0 = lane_inst_d0.pred_taken;
        OP_JALR: begin
          follow_taken_d0 = lane_inst_d0.pred_taken;
          taken_pc_d0     = lane_inst_d0.pred_target;
        end
        default:   follow_taken_d0 = 1'b0;
      endcase
    end

    // Build the uop
    always_comb begin
      lane_result_d0                   = '0;
      lane_result_d0.segment_end_only  = lane_inst_d0.segment_end_only;
      lane_result_d0.segment_last      = lane_inst_d0.segment_last;
      lane_result_d0.uop.pc            = lane_inst_d0.pc;
      lane_result_d0.uop.ftq_index     = lane_inst_d0.ftq_index;
      lane_result_d0.uop.last_in_block = lane_inst_d0.last_in_block;

      // Segment closes pass through undecoded
      if (!lane_inst_d0.segment_end_only) begin
        if (lane_inst_d0.incomplete) begin
          lane_result_d0.refetch    = 1'b1;
          lane_result_d0.incomplete = 1'b1;
        end else if (fetch_trap_d0) begin
          lane_result_d0.uop.op         = OP_TRAP;
          lane_result_d0.uop.trap       = 1'b1;
          lane_result_d0.uop.trap_cause = fetch_cause_d0;
          lane_result_d0.uop.tval       = lane_inst_d0.fault_pc;
        end else if (refetch_d0) begin
          lane_result_d0.refetch = 1'b1;
        end else if (illegal_d0) begin
          lane_result_d0.uop.compressed = lane_inst_d0.compressed;
          lane_result_d0.uop.inst       = raw_inst_d0;
          lane_result_d0.uop.op         = OP_TRAP;
          lane_result_d0.uop.trap       = 1'b1;
          lane_result_d0.uop.trap_cause = CAUSE_ILLEGAL;
          lane_result_d0.uop.tval       = PC_WIDTH'(raw_inst_d0);
        end else begin
          lane_result_d0.next_pc         = follow_taken_d0 ? taken_pc_d0 : fall_through_d0;
          lane_result_d0.uop.compressed  = lane_inst_d0.compressed;
          lane_result_d0.uop.inst        = decode_inst_d0;
          lane_result_d0.uop.op          = decoder_op_d0;
          lane_result_d0.uop.fn          = decoder_fn_d0;
          lane_result_d0.uop.word        = decoder_word_d0;
          lane_result_d0.uop.use_imm     = decoder_use_imm_d0;
          lane_result_d0.uop.rd          = decoder_rd_d0;
          lane_result_d0.uop.rs1         = decoder_rs1_d0;
          lane_result_d0.uop.rs2         = decoder_rs2_d0;
          lane_result_d0.uop.rs3         = decoder_rs3_d0;
          lane_result_d0.uop.imm         = decoder_imm_d0;
          lane_result_d0.uop.cfi         = decoder_cfi_d0;
          lane_result_d0.uop.pred_taken  = follow_taken_d0;
          lane_result_d0.uop.pred_target = follow_taken_d0 ? taken_pc_d0 : '0;
        end
      end
    end

    assign lane_uop_d0[lane] = lane_result_d0;
  end

  // Output register
  logic        [DECODE_WIDTH-1:0] group_valid_d1;
  logic                           group_empty_d1;
  decode_uop_t [DECODE_WIDTH-1:0] group_uop_d1;
  logic        [DECODE_WIDTH-1:0] lane_load_d0;

  // Pass the ready from delivery through one gate
  // The empty flag is a register of its own, so that no OR over the valid lanes sits on the path.
  assign decode_align_ready = group_empty_d1 || deliver_decode_ready;
  assign lane_load_d0 = align_decode_valid & {DECODE_WIDTH{decode_align_ready}};

  // Take the group, or drop it in a squash cycle
  // The aligner's lanes are not gated by the squash, so this capture is what keeps the old path out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_d1 <= '0;
      group_empty_d1 <= 1'b1;
    end else if (squash.valid) begin
      group_valid_d1 <= '0;
      group_empty_d1 <= 1'b1;
    end else if (decode_align_ready) begin
      group_valid_d1 <= align_decode_valid;
      group_empty_d1 <= align_decode_valid == '0;
    end
  end

  // Load only the lanes that carry an instruction
  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_payload
    always_ff @(posedge clk) begin
      if (lane_load_d0[lane]) begin
        group_uop_d1[lane] <= lane_uop_d0[lane];
      end
    end
  end

  assign decode_deliver_valid = group_valid_d1;
  assign decode_deliver_uop   = group_uop_d1;

endmodule
