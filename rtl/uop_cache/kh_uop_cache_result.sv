// Micro-op cache result stage

module kh_uop_cache_result
  import kh_pkg::*;
  import kh_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Squash and enable
    input logic squash_valid,
    input logic enable,

    // Lookup held in U2, and the U1 step that replaces it
    input logic                                                      valid_u2,
    input logic                                                      early_u2,
    input lookup_request_t                                           request_u2,
    input lookup_match_t                                             match_u2,
    input logic            [UOP_CACHE_PATH_WIDTH-1:0]                lane_first_u2,
    input logic            [UOP_CACHE_PATH_WIDTH-1:0]                lane_in_line_u2,
    input logic            [UOP_CACHE_PATH_WIDTH-1:0][LINE_UOPS-1:0] lane_second_u2,
    input logic                                                      u1_advance,

    // Stage steps
    output logic                       u2_advance,
    output logic                       u2_result_advance,
    output logic                       early_routed,
    output logic [BLOCK_END_WIDTH-1:0] block_end_u2,

    // Early lookup routed with its block
    output logic              early_ready,
    input  logic              early_take,
    input  uop_cache_lookup_t early_block,

    // Result to the router
    output logic              result_valid,
    output uop_cache_result_t result,
    input  logic              result_ready,
    input  logic              result_accept,

    // Uops to delivery
    output logic        [UOP_CACHE_PATH_WIDTH-1:0] deliver_valid,
    output decode_uop_t [UOP_CACHE_PATH_WIDTH-1:0] deliver_uop,
    input  logic                                   deliver_ready,

    // Valid flops and data arrays
    input logic       [     LINES-1:0] line_valid_a,
    input logic       [     LINES-1:0] line_valid_b,
    input line_word_t [DATA_BANKS-1:0] data_read_word,

    // Data bank use while the stage holds
    output logic [DATA_BANKS-1:0] data_hold_u2,

    // Checked lines: tag errors, and line errors of lines without a tag error
    output logic [UOP_CACHE_SET_WIDTH-1:0] check_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] tag_error_first_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] tag_error_second_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] line_error_first_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] line_error_second_set_u2,
    output logic [              LINES-1:0] hit_lines_u2,
    output logic                           second_used_u2,
    output logic                           last_bank_u2
);

  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned LANES = UOP_CACHE_PATH_WIDTH;
  localparam int unsigned SET_WIDTH = UOP_CACHE_SET_WIDTH;
  localparam int unsigned WAY_WIDTH = UOP_CACHE_WAY_WIDTH;
  localparam int unsigned LANE_INDEX_WIDTH = $clog2(UOP_CACHE_PATH_WIDTH);

  ftq_block_t                       block_u2;
  logic       [FTQ_INDEX_WIDTH-1:0] ftq_index_u2;

  assign early_routed = early_ready && early_take;

  // Check codes and valid flops
  logic        [   SET_WIDTH-1:0] first_set_u2;
  logic        [   SET_WIDTH-1:0] second_set_u2;
  logic        [WINDOW_WIDTH-1:0] window_u2;
  logic        [        WAYS-1:0] first_valid_a_u2;
  logic        [        WAYS-1:0] first_valid_b_u2;
  logic        [        WAYS-1:0] second_valid_a_u2;
  logic        [        WAYS-1:0] second_valid_b_u2;
  line_word_t                     first_word_u2;
  line_word_t                     second_word_u2;
  line_slots_t                    first_slots_u2;
  line_slots_t                    second_slots_u2;
  logic                           first_data_error_u2;
  logic                           second_data_error_u2;
  logic                           first_ok_live_u2;
  logic                           second_ok_live_u2;
  logic                           first_ok_u2;
  logic                           second_ok_u2;
  logic                           checked_q;
  logic                           first_ok_q;
  logic                           enable_q;
  logic                           enable_u2;
  logic                           second_ok_q;
  logic        [        WAYS-1:0] first_line_u2;
  logic        [        WAYS-1:0] second_line_u2;

  assign window_u2 = request_u2.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign first_set_u2 = window_u2[SET_WIDTH-1:0];
  assign second_set_u2 = first_set_u2 + 1'b1;
  assign first_valid_a_u2 = line_valid_a[first_set_u2*WAYS+:WAYS];
  assign first_valid_b_u2 = line_valid_b[first_set_u2*WAYS+:WAYS];
  assign second_valid_a_u2 = line_valid_a[second_set_u2*WAYS+:WAYS];
  assign second_valid_b_u2 = line_valid_b[second_set_u2*WAYS+:WAYS];

  assign first_word_u2 = data_read_word[match_u2.first_way[0]];
  assign second_word_u2 = data_read_word[match_u2.second_way[0]];
  assign first_slots_u2 = line_slots_t'(first_word_u2[LINE_BITS-1:0]);
  assign second_slots_u2 = line_slots_t'(second_word_u2[LINE_BITS-1:0]);
  assign first_data_error_u2 = line_error(first_word_u2);
  assign second_data_error_u2 = line_error(second_word_u2);

  // Lines read, by set
  always_comb begin
    first_line_u2 = '0;
    second_line_u2 = '0;
    first_line_u2[match_u2.first_way] = match_u2.first_hit;
    if (match_u2.second_next) begin
      second_line_u2[match_u2.second_way] = match_u2.second_read;
    end else begin
      first_line_u2[match_u2.second_way] = match_u2.second_read;
    end
  end

  // A line hits only with both valid flops set and clean codes
  always_comb begin
    logic [WAY_WIDTH-1:0] first_way_u2;
    logic [WAY_WIDTH-1:0] second_way_u2;
    logic                 second_both;
    logic                 second_tag_error;

    first_way_u2 = match_u2.first_way;
    second_way_u2 = match_u2.second_way;
    first_ok_live_u2 = match_u2.first_hit && first_valid_a_u2[first_way_u2] &&
        first_valid_b_u2[first_way_u2] && !match_u2.first_set_tag_error[first_way_u2] &&
        !first_data_error_u2;
    if (match_u2.second_next) begin
      second_both = second_valid_a_u2[second_way_u2] && second_valid_b_u2[second_way_u2];
      second_tag_error = match_u2.second_set_tag_error[second_way_u2];
    end else begin
      second_both = first_valid_a_u2[second_way_u2] && first_valid_b_u2[second_way_u2];
      second_tag_error = match_u2.first_set_tag_error[second_way_u2];
    end
    second_ok_live_u2 = match_u2.second_read && second_both && !second_tag_error &&
        !second_data_error_u2;
  end

  // Keep the verdict of the first U2 cycle while the stage holds
  assign first_ok_u2  = checked_q ? first_ok_q : first_ok_live_u2;
  assign second_ok_u2 = checked_q ? second_ok_q : second_ok_live_u2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
    end else if (u1_advance || u2_advance || squash_valid) begin
      checked_q <= 1'b0;
    end else if (valid_u2) begin
      checked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_u2 && !checked_q) begin
      first_ok_q  <= first_ok_live_u2;
      second_ok_q <= second_ok_live_u2;
      enable_q    <= enable;
    end
  end

  // Every line present at U1 that shows an error now is reported, as a tag error when its tag code
  // or its valid flops disagree and otherwise as a line error
  always_comb begin
    check_set_u2 = first_set_u2;
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic first_data_error;
      logic second_data_error;
      logic first_checked;
      logic second_checked;
      logic first_tag_error;
      logic second_tag_error;

      first_data_error = (match_u2.first_hit && match_u2.first_way == way[WAY_WIDTH-1:0] &&
                          first_data_error_u2) ||
          (first_line_u2[way] && match_u2.second_read && match_u2.second_way == way[WAY_WIDTH-1:0] &&
           second_data_error_u2);
      second_data_error = second_line_u2[way] && second_data_error_u2;
      first_checked = valid_u2 && match_u2.first_set_present[way] &&
          (first_valid_a_u2[way] || first_valid_b_u2[way]);
      second_checked = valid_u2 && match_u2.second_set_present[way] &&
          (second_valid_a_u2[way] || second_valid_b_u2[way]);
      first_tag_error = (first_valid_a_u2[way] != first_valid_b_u2[way]) ||
          match_u2.first_set_tag_error[way];
      second_tag_error = (second_valid_a_u2[way] != second_valid_b_u2[way]) ||
          match_u2.second_set_tag_error[way];
      tag_error_first_set_u2[way] = first_checked && first_tag_error;
      tag_error_second_set_u2[way] = second_checked && second_tag_error;
      line_error_first_set_u2[way] = first_checked && !first_tag_error && first_data_error;
      line_error_second_set_u2[way] = second_checked && !second_tag_error && second_data_error;
    end
  end

  // Build the lanes: the first line's uops, then the continuation's
  logic        [LANES-1:0]                           lane_open_u2;
  logic        [LANES-1:0][BLOCK_HALFWORD_WIDTH-1:0] lane_halfword_u2;
  logic        [LANES-1:0]                           lane_valid_u2;
  logic        [LANES-1:0]                           lane_last_u2;
  decode_uop_t [LANES-1:0]                           lane_uop_u2;
  logic        [LANES-1:0][     BLOCK_END_WIDTH-1:0] lane_end_u2;
  logic                                              hit_u2;

  logic        [   WINDOW_WIDTH-1:0]                      window_after_next_u2;

  assign window_after_next_u2 = request_u2.next_window + 1'b1;

  // Check the end of the early lookup's block
  // The router passes the block straight from the P3 flops, so the cache applies the router's
  // range rule itself: an end outside the 32 bytes after the start counts as the start window's
  // end, with END_WINDOW. The next PC is read only behind a taken end, which the rule keeps only
  // in range.
  logic [        WINDOW_WIDTH-1:0] early_start_window;
  logic [        WINDOW_WIDTH-1:0] early_end_window;
  logic [HALFWORD_INDEX_WIDTH-1:0] early_start_halfword;
  logic [HALFWORD_INDEX_WIDTH-1:0] early_end_halfword;
  logic                            early_end_follows;
  logic                            early_ends_in_first;
  logic                            early_ends_in_second;
  logic                            early_in_range;
  logic [     BLOCK_END_WIDTH-1:0] early_block_end;

  assign early_start_window = early_block.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign early_end_window = early_block.block.end_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign early_start_halfword = early_block.pc[WINDOW_OFFSET_WIDTH-1:1];
  assign early_end_halfword = early_block.block.end_pc[WINDOW_OFFSET_WIDTH-1:1];
  assign early_end_follows = window_follows(early_start_window, early_end_window);
  assign early_ends_in_first = (early_end_window == early_start_window) &&
      (early_end_halfword > early_start_halfword);
  assign early_ends_in_second = early_end_follows && (early_end_halfword != '0) &&
      (early_end_halfword <= early_start_halfword);
  assign early_in_range = early_ends_in_first ||
      (early_end_follows && (early_end_halfword <= early_start_halfword));

  always_comb begin
    if (early_ends_in_first) begin
      early_block_end = {2'b00, early_end_halfword};
    end else if (early_ends_in_second) begin
      early_block_end = {2'b01, early_end_halfword};
    end else begin
      early_block_end = BLOCK_END_WIDTH'(WINDOW_HALFWORDS);
    end
  end

  // Take the block from the router for an early lookup
  always_comb begin
    block_u2     = request_u2.block;
    block_end_u2 = request_u2.block_end;
    ftq_index_u2 = request_u2.ftq_index;
    if (early_u2) begin
      block_u2 = early_block.block;
      if (!early_in_range) block_u2.end_kind = END_WINDOW;
      block_end_u2 = early_block_end;
      ftq_index_u2 = early_block.ftq_index;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                             from_first;
    slot_t                            slot;
    logic                             in_line;
    logic                             line_ok;
    logic                             window_bit;
    logic  [BLOCK_HALFWORD_WIDTH-1:0] block_halfword;
    logic  [            PC_WIDTH-1:0] pc;
    logic  [        WINDOW_WIDTH-1:0] window;
    logic  [        WINDOW_WIDTH-1:0] window_after;
    logic  [   WINDOW_OFFSET_WIDTH:0] offset_step;
    logic  [            PC_WIDTH-1:0] fall_through;
    logic  [            PC_WIDTH-1:0] target;
    logic                             end_match;
    logic                             slot_match;
    logic                             aligned_taken;
    logic  [            PC_WIDTH-1:0] aligned_target;
    logic                             follow_taken;
    logic  [            PC_WIDTH-1:0] next_pc;

    assign from_first = lane_first_u2[lane];

    // The continuation's slots shift down by the first line's count
    slot_t first_slot;

    if (lane < LINE_UOPS) begin : g_first_slot
      assign first_slot = first_slots_u2[lane];
    end else begin : g_no_first_slot
      assign first_slot = '0;
    end

    always_comb begin
      slot = '0;
      if (from_first) begin
        slot = first_slot;
      end else begin
        for (int unsigned index = 0; index < LINE_UOPS; index++) begin
          if (lane_second_u2[lane][index]) slot = second_slots_u2[index];
        end
      end
    end

    assign in_line = lane_in_line_u2[lane];
    assign line_ok = from_first ? first_ok_u2 : (first_ok_u2 && second_ok_u2);
    assign window_bit = !from_first && match_u2.second_next;
    assign block_halfword = {window_bit, slot.offset};
    assign window = window_bit ? request_u2.next_window : window_u2;
    assign window_after = window_bit ? window_after_next_u2 : request_u2.next_window;
    assign pc = {window, slot.offset, 1'b0};
    assign lane_end_u2[lane] = BLOCK_END_WIDTH'(block_halfword) +
        (slot.compressed ? BLOCK_END_WIDTH'(1) : BLOCK_END_WIDTH'(2));

    // Truncate to the block
    assign lane_open_u2[lane] = in_line && line_ok;
    assign lane_halfword_u2[lane] = block_halfword;
    assign lane_valid_u2[lane] = lane_open_u2[lane] &&
        (BLOCK_END_WIDTH'(block_halfword) < block_end_u2);

    // Prediction as the aligner attaches it
    assign end_match = (block_u2.end_kind == END_TAKEN) && (lane_end_u2[lane] == block_end_u2);
    assign slot_match = (block_u2.branch_valid[0] &&
                         block_u2.branch_offset[0] == block_halfword) ||
        (block_u2.branch_valid[1] && block_u2.branch_offset[1] == block_halfword);
    always_comb begin
      aligned_taken  = 1'b0;
      aligned_target = '0;
      if (end_match) begin
        aligned_taken  = 1'b1;
        aligned_target = block_u2.next_pc;
      end else if (slot_match) begin
        aligned_taken = (block_u2.branch_valid[0] && block_u2.branch_taken[0] &&
                         block_u2.branch_offset[0] == block_halfword) ||
            (block_u2.branch_valid[1] && block_u2.branch_taken[1] &&
             block_u2.branch_offset[1] == block_halfword);
      end
    end

    // Followed path as decode computes it
    // The fall-through adds within the window and takes the window after it from the registers.
    assign offset_step = {1'b0, slot.offset, 1'b0} +
        (slot.compressed ? (WINDOW_OFFSET_WIDTH + 1)'(2) : (WINDOW_OFFSET_WIDTH + 1)'(4));
    assign fall_through = {
      offset_step[WINDOW_OFFSET_WIDTH] ? window_after : window, offset_step[WINDOW_OFFSET_WIDTH-1:0]
    };
    kh_prefix_adder #(
        .WIDTH(PC_WIDTH)
    ) u_target_adder (
        .left (pc),
        .right({{(PC_WIDTH - IMM_WIDTH) {slot.imm[IMM_WIDTH-1]}}, slot.imm}),
        .sum  (target)
    );

    always_comb begin
      follow_taken = 1'b0;
      next_pc = target;
      unique case (slot.op)
        OP_JAL:    follow_taken = 1'b1;
        OP_BRANCH: follow_taken = aligned_taken;
        OP_JALR: begin
          follow_taken = aligned_taken;
          next_pc = aligned_target;
        end
        default:   follow_taken = 1'b0;
      endcase
      if (!follow_taken) next_pc = fall_through;
    end

    assign lane_last_u2[lane] = lane_valid_u2[lane] &&
        ((lane == LANES - 1) || !lane_valid_u2[(lane+1)%LANES]);

    always_comb begin
      lane_uop_u2[lane] = '0;
      lane_uop_u2[lane].segment_last = lane_last_u2[lane];
      lane_uop_u2[lane].next_pc = next_pc;
      lane_uop_u2[lane].uop.pc = pc;
      lane_uop_u2[lane].uop.ftq_index = ftq_index_u2;
      lane_uop_u2[lane].uop.last_in_block = lane_last_u2[lane] &&
          (lane_end_u2[lane] >= block_end_u2);
      lane_uop_u2[lane].uop.compressed = slot.compressed;
      lane_uop_u2[lane].uop.inst = slot.inst;
      lane_uop_u2[lane].uop.op = slot.op;
      lane_uop_u2[lane].uop.fn = slot.fn;
      lane_uop_u2[lane].uop.word = slot.word;
      lane_uop_u2[lane].uop.use_imm = slot.use_imm;
      lane_uop_u2[lane].uop.rd = slot.rd;
      lane_uop_u2[lane].uop.rs1 = slot.rs1;
      lane_uop_u2[lane].uop.rs2 = slot.rs2;
      lane_uop_u2[lane].uop.rs3 = slot.rs3;
      lane_uop_u2[lane].uop.imm = slot.imm;
      lane_uop_u2[lane].uop.cfi = slot.cfi;
      lane_uop_u2[lane].uop.pred_taken = follow_taken;
      lane_uop_u2[lane].uop.pred_target = follow_taken ? next_pc : '0;
    end
  end

  // Cut the lanes at a block end: whether the first lane is kept, and the end of the last kept lane
  typedef struct packed {
    logic                       first;
    logic [BLOCK_END_WIDTH-1:0] delivered;
  } cut_t;

  function automatic cut_t cut_at(input logic [LANES-1:0] open,
                                  input logic [LANES-1:0][BLOCK_HALFWORD_WIDTH-1:0] halfword,
                                  input logic [LANES-1:0][BLOCK_END_WIDTH-1:0] lane_end,
                                  input logic [BLOCK_END_WIDTH-1:0] block_end);
    logic [LANES-1:0] kept;
    cut_t             cut;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      kept[lane] = open[lane] && (BLOCK_END_WIDTH'(halfword[lane]) < block_end);
    end
    cut.first = kept[0];
    cut.delivered = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (kept[lane] && ((lane == LANES - 1) || !kept[(lane+1)%LANES])) begin
        cut.delivered = lane_end[lane];
      end
    end
    return cut;
  endfunction

  // Pick the window of an end PC
  // The end lies at most three windows past the lookup's window, so the window is selected from
  // values formed from the stage registers instead of added behind the lane select.
  logic [WINDOW_WIDTH-1:0] window_third_u2;

  assign window_third_u2 = window_after_next_u2 + 1'b1;

  function automatic logic [PC_WIDTH-1:0] end_pc_of(
      input logic [BLOCK_END_WIDTH-1:0] delivered, input logic [WINDOW_WIDTH-1:0] window,
      input logic [WINDOW_WIDTH-1:0] next_window, input logic [WINDOW_WIDTH-1:0] window_after_next,
      input logic [WINDOW_WIDTH-1:0] window_third);
    logic [WINDOW_WIDTH-1:0] end_window;

    unique case (delivered[BLOCK_END_WIDTH-1:HALFWORD_INDEX_WIDTH])
      2'd0:    end_window = window;
      2'd1:    end_window = next_window;
      2'd2:    end_window = window_after_next;
      default: end_window = window_third;
    endcase
    return {end_window, delivered[HALFWORD_INDEX_WIDTH-1:0], 1'b0};
  endfunction

  // Cut a lookup from the port at its registered block end
  logic                cut_hit_u2;
  logic [PC_WIDTH-1:0] lookup_pc_u2;
  uop_cache_result_t   port_result_u2;
  cut_t                port_cut_u2;

  assign lookup_pc_u2 = {window_u2, match_u2.entry_offset, 1'b0};
  assign port_cut_u2 = cut_at(lane_open_u2, lane_halfword_u2, lane_end_u2, request_u2.block_end);
  assign cut_hit_u2 = enable_u2 && port_cut_u2.first &&
      (request_u2.block.target_fault == TARGET_FAULT_NONE);

  always_comb begin
    port_result_u2.hit = cut_hit_u2;
    port_result_u2.lookup_pc = lookup_pc_u2;
    port_result_u2.end_pc = lookup_pc_u2;
    port_result_u2.block_done = 1'b0;
    port_result_u2.next_base_line = match_u2.next_base_line && enable_u2;
    if (cut_hit_u2) begin
      port_result_u2.end_pc = end_pc_of(port_cut_u2.delivered, window_u2, request_u2.next_window,
                                        window_after_next_u2, window_third_u2);
      port_result_u2.block_done = port_cut_u2.delivered >= request_u2.block_end;
    end
  end

  // Register the result of every block end in the first U2 cycle
  // An early lookup waits in U2 for its block, which P3 writes two cycles after the lookup reaches
  // U2 at the earliest, so the result of each end inside the two windows is registered while it
  // waits and the block end only selects one. The inputs are held from then on: the data banks, the
  // stage registers, and the kept verdict and enable. A miss holds the lookup PC as its end PC.
  localparam int unsigned ENDS = 2 * WINDOW_HALFWORDS;

  typedef struct packed {
    logic                hit;
    logic                block_done;
    logic [PC_WIDTH-1:0] end_pc;
  } end_result_t;

  end_result_t [ENDS-1:0] end_result_q;

  always_ff @(posedge clk) begin
    if (valid_u2 && !checked_q) begin
      for (int unsigned block_end = 0; block_end < ENDS; block_end++) begin
        cut_t cut;
        logic hit;

        cut = cut_at(lane_open_u2, lane_halfword_u2, lane_end_u2, BLOCK_END_WIDTH'(block_end));
        hit = enable_u2 && cut.first;
        end_result_q[block_end].hit <= hit;
        end_result_q[block_end].block_done <= hit && (cut.delivered >= BLOCK_END_WIDTH'(block_end));
        end_result_q[block_end].end_pc <= hit ? end_pc_of(cut.delivered, window_u2,
                                                          request_u2.next_window,
                                                          window_after_next_u2, window_third_u2)
                                              : lookup_pc_u2;
      end
    end
  end

  // Select the early result by the end of the routed block, and miss on a target fault
  end_result_t       early_pick_u2;
  uop_cache_result_t early_result_u2;

  always_comb begin
    if (early_ends_in_first) begin
      early_pick_u2 = end_result_q[{1'b0, early_end_halfword}];
    end else if (early_ends_in_second) begin
      early_pick_u2 = end_result_q[{1'b1, early_end_halfword}];
    end else begin
      early_pick_u2 = end_result_q[WINDOW_HALFWORDS];
    end
    early_result_u2.hit = early_pick_u2.hit;
    early_result_u2.lookup_pc = lookup_pc_u2;
    early_result_u2.end_pc = early_pick_u2.end_pc;
    early_result_u2.block_done = early_pick_u2.block_done;
    early_result_u2.next_base_line = match_u2.next_base_line && enable_u2;
    if (early_block.block.target_fault != TARGET_FAULT_NONE) begin
      early_result_u2.hit = 1'b0;
      early_result_u2.end_pc = lookup_pc_u2;
      early_result_u2.block_done = 1'b0;
    end
  end

  // Keep the enable of the first U2 cycle too, so that a register write leaves a held result as it
  // was shown
  assign enable_u2 = checked_q ? enable_q : enable;
  assign hit_u2 = enable_u2 && lane_valid_u2[0] && (block_u2.target_fault == TARGET_FAULT_NONE);

  // Result to the router
  logic                    out_busy;
  logic        [LANES-1:0] out_valid_q;
  decode_uop_t [LANES-1:0] out_uop_q;
  logic                    out_load;
  logic                    out_payload_load;

  assign out_busy = (|out_valid_q) && !deliver_ready;
  assign result_valid = valid_u2 && !early_u2 && !out_busy;

  // Offer an early lookup from its second U2 cycle, once the results of every end are registered
  assign early_ready = valid_u2 && early_u2 && checked_q && !out_busy;
  assign u2_result_advance = result_valid && result_ready;
  assign u2_advance = u2_result_advance || early_routed;

  assign result = early_u2 ? early_result_u2 : port_result_u2;

  assign data_hold_u2[0] = valid_u2 && !u2_result_advance &&
      ((match_u2.first_hit && !match_u2.first_way[0]) ||
       (match_u2.second_read && !match_u2.second_way[0]));
  assign data_hold_u2[1] = valid_u2 && !u2_result_advance &&
      ((match_u2.first_hit && match_u2.first_way[0]) ||
       (match_u2.second_read && match_u2.second_way[0]));

  // Lines used by a hit, for replacement
  always_comb begin
    logic [SET_WIDTH-1:0] second_line_set;

    second_line_set = match_u2.second_next ? second_set_u2 : first_set_u2;
    hit_lines_u2 = '0;
    if (valid_u2 && (early_u2 ? early_take : !checked_q) && hit_u2) begin
      hit_lines_u2[{first_set_u2, match_u2.first_way}] = 1'b1;
      if (lane_valid_u2[LANE_INDEX_WIDTH'(match_u2.first_entry.count)]) begin
        hit_lines_u2[{second_line_set, match_u2.second_way}] = 1'b1;
      end
    end
  end

  // Data bank of the last line that the hit uses
  assign second_used_u2 = lane_valid_u2[LANE_INDEX_WIDTH'(match_u2.first_entry.count)];
  assign last_bank_u2 = second_used_u2 ? match_u2.second_way[0] : match_u2.first_way[0];

  // Uop register to delivery
  assign out_load = u2_advance && result_accept && hit_u2 && !squash_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else if (squash_valid) begin
      out_valid_q <= '0;
    end else if (out_load) begin
      out_valid_q <= lane_valid_u2;
    end else if (deliver_ready) begin
      out_valid_q <= '0;
    end
  end

  // Load the lanes whenever a lookup is in U2 and the register is free. Only out_valid_q says which
  // lanes delivery sees, so the wide load enable waits for neither the hit, the block end of an
  // early lookup nor the squash.
  assign out_payload_load = valid_u2 && !out_busy;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    always_ff @(posedge clk) begin
      if (out_payload_load) begin
        out_uop_q[lane] <= lane_uop_u2[lane];
      end
    end
  end

  assign deliver_valid = out_valid_q;
  assign deliver_uop   = out_uop_q;

  // Fields of the lookup that the cache does not use
  logic unused_lookup;
  assign unused_lookup = ^{block_u2.start_pc, block_u2.end_pc, block_u2.end_cfi, block_u2.retry,
                           early_block.pc[0],
                           request_u2.next_window[0]};

endmodule
