// Instruction aligner checker

module kh_align_checker
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports, only the valid bit of the joined squash is checked
    // verilator lint_off UNUSEDSIGNAL
    input squash_t                          joined_squash,
    // verilator lint_on UNUSEDSIGNAL
    input logic                             fetch_align_valid,
    input fetch_window_t                    fetch_align_window,
    input logic                             align_fetch_ready,
    input logic          [DECODE_WIDTH-1:0] align_decode_valid,
    input align_inst_t   [DECODE_WIDTH-1:0] align_decode_inst,
    input logic                             decode_align_ready,

    // Window position and held half
    input logic                busy_a0,
    input logic                held_valid_a0,
    input logic                held_load_a0,
    input logic                held_block_last_a0,
    input logic [PC_WIDTH-1:0] held_pc_a0
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned HALFWORD_BITS = 16;
  localparam int unsigned LAST_HALFWORD = WINDOW_HALFWORDS - 1;
  // A block owes at most one close held back and one in the output register
  localparam int unsigned PENDING_LIMIT = 2;
  localparam int unsigned PENDING_WIDTH = 3;

  logic squash;
  logic transfer;
  logic pop;

  // Lanes shown in a squash cycle are dropped by decode and never count as taken
  assign squash   = joined_squash.valid;
  assign transfer = (|align_decode_valid) && decode_align_ready && !squash;
  assign pop      = fetch_align_valid && align_fetch_ready;

  // Reset and unknowns
  // The reset is sampled here on purpose, to see the lanes low during reset
  // verilator lint_off SYNCASYNCNET
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> align_decode_valid == '0);
  // verilator lint_on SYNCASYNCNET

  valids_known :
  assert property (!$isunknown({align_decode_valid, align_fetch_ready}));

  inputs_known :
  assert property (!$isunknown({joined_squash.valid, fetch_align_valid, decode_align_ready}));

  window_known :
  assert property (fetch_align_valid |-> !$isunknown(fetch_align_window));

  // Fetch side
  pop_only_with_valid :
  assert property (align_fetch_ready |-> fetch_align_valid);

  no_pop_in_squash :
  assert property (squash |-> !align_fetch_ready);

  window_held_until_pop :
  assert property (fetch_align_valid && !align_fetch_ready && !squash |=>
                   squash || (fetch_align_valid && $stable(
      fetch_align_window
  )));

  window_range :
  assert property (fetch_align_valid |->
                   fetch_align_window.end_halfword >= HALFWORD_COUNT_WIDTH'(1) &&
                   fetch_align_window.end_halfword <= HALFWORD_COUNT_WIDTH'(WINDOW_HALFWORDS));

  continuing_window_at_base :
  assert property (fetch_align_valid && fetch_align_window.continues |->
                   fetch_align_window.start_halfword == '0);

  // Decode side
  lanes_contiguous :
  assert property (((align_decode_valid + 1'b1) & align_decode_valid) == '0);

  nothing_after_squash :
  assert property (squash |=> align_decode_valid == '0);

  lanes_held_until_ready :
  assert property ((|align_decode_valid) && !decode_align_ready && !squash |=> squash || ($stable(
      align_decode_valid
  ) && $stable(
      align_decode_inst
  )));

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    align_inst_t inst;
    assign inst = align_decode_inst[lane];

    lane_known :
    assert property (align_decode_valid[lane] |-> !$isunknown(inst));

    end_only_closes :
    assert property (align_decode_valid[lane] && inst.segment_end_only |->
                     inst.segment_last && !inst.last_in_block);

    close_is_block_end :
    assert property (align_decode_valid[lane] && !inst.segment_end_only |->
                     inst.segment_last == inst.last_in_block);

    incomplete_ends_block :
    assert property (align_decode_valid[lane] && inst.incomplete |->
                     !inst.segment_end_only && inst.segment_last && inst.last_in_block &&
                     inst.fault == FETCH_FAULT_NONE &&
                     inst.pc[WINDOW_OFFSET_WIDTH-1:1] == HALFWORD_INDEX_WIDTH'(LAST_HALFWORD));

    fault_pc_in_instruction :
    assert property (align_decode_valid[lane] && !inst.segment_end_only &&
                     inst.fault != FETCH_FAULT_NONE |->
                     inst.fault_pc == inst.pc ||
                     (!inst.compressed && inst.fault_pc == inst.pc + PC_WIDTH'(2)));

    length_matches_bits :
    assert property (align_decode_valid[lane] && !inst.segment_end_only && !inst.incomplete |->
                     inst.compressed == (inst.bits[1:0] != 2'b11));
  end

  // Program order inside a group
  for (genvar lane = 0; lane + 1 < DECODE_WIDTH; lane++) begin : g_step
    pc_steps_by_length :
    assert property (align_decode_valid[lane+1] &&
                     !align_decode_inst[lane].segment_end_only &&
                     !align_decode_inst[lane+1].segment_end_only &&
                     align_decode_inst[lane].ftq_index == align_decode_inst[lane+1].ftq_index |->
                     align_decode_inst[lane+1].pc ==
                     align_decode_inst[lane].pc +
                     PC_WIDTH'(align_decode_inst[lane].compressed ? 2 : 4));
  end

  // Held half
  held_only_for_straddle :
  assert property (held_load_a0 |->
                   pop && fetch_align_window.end_halfword == HALFWORD_COUNT_WIDTH'(WINDOW_HALFWORDS) &&
                   fetch_align_window.data[LAST_HALFWORD*HALFWORD_BITS+:2] == 2'b11);

  held_only_when_continued :
  assert property (held_load_a0 |-> !fetch_align_window.block_last ||
                   (fetch_align_window.next_pc ==
                    {fetch_align_window.base_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1,
                     {WINDOW_OFFSET_WIDTH{1'b0}}} && !fetch_align_window.cache_follows));

  held_after_load :
  assert property (held_load_a0 |=> held_valid_a0);

  held_cleared_by_pop :
  assert property (pop && !held_load_a0 |=> !held_valid_a0);

  held_cleared_by_squash :
  assert property (squash |=> !held_valid_a0 && !busy_a0);

  held_stable_while_idle :
  assert property (!fetch_align_valid && !squash |=> $stable(held_valid_a0) && $stable(busy_a0));

  dropped_half_ends_block :
  assert property (held_valid_a0 && !busy_a0 && fetch_align_valid && !fetch_align_window.continues
                   |-> held_block_last_a0);

  // Count closes owed for popped block-last windows
  logic [PENDING_WIDTH-1:0] pending_closes;
  logic [PENDING_WIDTH-1:0] lane_closes;
  logic [PENDING_WIDTH-1:0] owed_closes;

  always_comb begin
    lane_closes = '0;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      if (align_decode_valid[lane] && align_decode_inst[lane].segment_last) begin
        lane_closes = lane_closes + 1'b1;
      end
    end
    owed_closes = pending_closes + PENDING_WIDTH'(pop && fetch_align_window.block_last);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_closes <= '0;
    end else if (squash) begin
      pending_closes <= '0;
    end else begin
      pending_closes <= owed_closes - (transfer ? lane_closes : '0);
    end
  end

  closes_not_ahead :
  assert property (transfer |-> lane_closes <= pending_closes);

  closes_bounded :
  assert property (pending_closes <= PENDING_WIDTH'(PENDING_LIMIT));

  closes_all_out :
  assert property (!squash && !held_valid_a0 && align_decode_valid == '0 |-> pending_closes == '0);

  // Count closes owed per FTQ index
  // An index comes back once the FTQ wraps. When every block in between went to the
  // micro-op cache, two decode segments of one index reach the aligner back to back, so
  // each close is matched against the popped block-last windows of its own index.
  localparam int unsigned INDEX_COUNT = 1 << FTQ_INDEX_WIDTH;

  logic [INDEX_COUNT-1:0][PENDING_WIDTH-1:0] index_pending;
  logic [INDEX_COUNT-1:0][PENDING_WIDTH-1:0] index_lane_closes;
  logic [INDEX_COUNT-1:0]                    index_pop;

  always_comb begin
    for (int unsigned index = 0; index < INDEX_COUNT; index++) begin
      index_lane_closes[index] = '0;
      for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
        if (align_decode_valid[lane] && align_decode_inst[lane].segment_last &&
            align_decode_inst[lane].ftq_index == FTQ_INDEX_WIDTH'(index)) begin
          index_lane_closes[index] = index_lane_closes[index] + 1'b1;
        end
      end
      index_pop[index] = pop && fetch_align_window.block_last &&
          fetch_align_window.ftq_index == FTQ_INDEX_WIDTH'(index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_pending <= '0;
    end else if (squash) begin
      index_pending <= '0;
    end else begin
      for (int unsigned index = 0; index < INDEX_COUNT; index++) begin
        index_pending[index] <= index_pending[index] + PENDING_WIDTH'(index_pop[index]) -
            (transfer ? index_lane_closes[index] : '0);
      end
    end
  end

  for (genvar index = 0; index < INDEX_COUNT; index++) begin : g_index
    close_owed_by_index :
    assert property (transfer |-> index_lane_closes[index] <= index_pending[index]);
  end

  // Count open segments per FTQ index
  // A segment opens when its first window is taken, that is a window that does not continue
  // or that belongs to another index than the window before it. Every lane must belong to an
  // open segment of its index, so a lane after its segment's close is caught even when the
  // next segment of that index follows at once.
  logic                                          window_taken;
  logic                                          window_opens;
  logic                                          taken_valid;
  logic [FTQ_INDEX_WIDTH-1:0]                    taken_index;
  logic [    INDEX_COUNT-1:0][PENDING_WIDTH-1:0] open_segments;
  logic                                          lane_outside_segment;

  assign window_taken = fetch_align_valid && !busy_a0 && !squash &&
      (align_decode_valid == '0 || decode_align_ready);
  assign window_opens = window_taken && (!fetch_align_window.continues || !taken_valid ||
      fetch_align_window.ftq_index != taken_index);

  always_comb begin
    logic [INDEX_COUNT-1:0][PENDING_WIDTH-1:0] remaining;
    remaining = open_segments;
    lane_outside_segment = 1'b0;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      if (align_decode_valid[lane]) begin
        if (remaining[align_decode_inst[lane].ftq_index] == '0) begin
          lane_outside_segment = 1'b1;
        end else if (align_decode_inst[lane].segment_last) begin
          remaining[align_decode_inst[lane].ftq_index] =
              remaining[align_decode_inst[lane].ftq_index] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid   <= 1'b0;
      taken_index   <= '0;
      open_segments <= '0;
    end else if (squash) begin
      taken_valid   <= 1'b0;
      open_segments <= '0;
    end else begin
      if (window_taken) begin
        taken_valid <= 1'b1;
        taken_index <= fetch_align_window.ftq_index;
      end
      for (int unsigned index = 0; index < INDEX_COUNT; index++) begin
        open_segments[index] <= open_segments[index] +
            PENDING_WIDTH'(window_opens && fetch_align_window.ftq_index == FTQ_INDEX_WIDTH'(index)) -
            (transfer ? index_lane_closes[index] : '0);
      end
    end
  end

  one_close_per_segment :
  assert property (transfer |-> !lane_outside_segment);

  // Track the open block across lanes
  logic                       open_valid;
  logic [FTQ_INDEX_WIDTH-1:0] open_index;
  logic                       open_valid_next;
  logic [FTQ_INDEX_WIDTH-1:0] open_index_next;
  logic                       block_switched;

  always_comb begin
    open_valid_next = open_valid;
    open_index_next = open_index;
    block_switched  = 1'b0;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      if (align_decode_valid[lane]) begin
        if (open_valid_next && align_decode_inst[lane].ftq_index != open_index_next) begin
          block_switched = 1'b1;
        end
        if (align_decode_inst[lane].segment_last) begin
          open_valid_next = 1'b0;
        end else begin
          open_valid_next = 1'b1;
          open_index_next = align_decode_inst[lane].ftq_index;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_index <= '0;
    end else if (squash) begin
      open_valid <= 1'b0;
    end else if (transfer) begin
      open_valid <= open_valid_next;
      open_index <= open_index_next;
    end
  end

  block_closed_before_next :
  assert property (transfer |-> !block_switched);

  for (genvar index = 0; index < INDEX_COUNT; index++) begin : g_open
    open_segments_bounded :
    assert property (open_segments[index] <= PENDING_WIDTH'(PENDING_LIMIT));
  end

  // Given-up first halves
  // A dropped held half and a straddler past a taken block end each leave as an
  // incomplete lane at their own PC, never as an end-only lane.
  logic                       give_up_window;
  logic                       give_up_held;
  logic [       PC_WIDTH-1:0] straddler_pc;
  logic [       PC_WIDTH-1:0] held_pc_q;
  logic [       PC_WIDTH-1:0] straddler_pc_q;
  logic [FTQ_INDEX_WIDTH-1:0] straddler_index_q;

  assign give_up_window = pop && fetch_align_window.block_last &&
      fetch_align_window.end_halfword == HALFWORD_COUNT_WIDTH'(WINDOW_HALFWORDS) &&
      fetch_align_window.data[LAST_HALFWORD*HALFWORD_BITS+:2] == 2'b11 &&
      (fetch_align_window.next_pc !=
       {fetch_align_window.base_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1,
        {WINDOW_OFFSET_WIDTH{1'b0}}} || fetch_align_window.cache_follows);
  assign give_up_held = window_taken && held_valid_a0 && !fetch_align_window.continues;
  assign straddler_pc = {
    fetch_align_window.base_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH],
    HALFWORD_INDEX_WIDTH'(LAST_HALFWORD),
    1'b0
  };

  always_ff @(posedge clk) begin
    held_pc_q         <= held_pc_a0;
    straddler_pc_q    <= straddler_pc;
    straddler_index_q <= fetch_align_window.ftq_index;
  end

  dropped_half_incomplete :
  assert property (give_up_held |=> squash || (align_decode_valid[0] &&
                   align_decode_inst[0].incomplete && align_decode_inst[0].pc == held_pc_q));

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_give_up
    straddler_past_taken_end_incomplete :
    assert property (give_up_window |=> !align_decode_valid[lane] ||
                     align_decode_inst[lane].pc != straddler_pc_q ||
                     align_decode_inst[lane].ftq_index != straddler_index_q ||
                     align_decode_inst[lane].incomplete);
  end

endmodule
