// Instruction aligner

module kh_align
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Back-end redirect and the FTQ's squash, of which only the valid bits matter here
    // verilator lint_off UNUSEDSIGNAL
    input logic                be_align_redirect_valid,
    input logic [PC_WIDTH-1:0] be_align_redirect_target,
    input squash_t             ftq_squash,
    // verilator lint_on UNUSEDSIGNAL

    input  logic          fetch_align_valid,
    input  fetch_window_t fetch_align_window,
    output logic          align_fetch_ready,

    output logic        [DECODE_WIDTH-1:0] align_decode_valid,
    output align_inst_t [DECODE_WIDTH-1:0] align_decode_inst,
    input  logic                           decode_align_ready
);

  localparam int unsigned HALFWORD_BITS = 16;
  localparam int unsigned HALFWORDS_PER_CHUNK = WINDOW_HALFWORDS / CHUNK_COUNT;
  localparam int unsigned PREFIX_LEVELS = $clog2(WINDOW_HALFWORDS);
  localparam int unsigned LAST_HALFWORD = WINDOW_HALFWORDS - 1;
  // Thermometer counts saturate one above the lane count
  localparam int unsigned RANK_WIDTH = DECODE_WIDTH + 1;

  typedef logic [RANK_WIDTH-1:0] rank_t;

  // First half of a straddling instruction
  typedef struct packed {
    logic [PC_WIDTH-1:0]        pc;
    logic [HALFWORD_BITS-1:0]   bits;
    fetch_fault_e               fault;
    logic                       retried;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic                       block_last;
    logic                       branch_valid;
    logic                       branch_taken;
  } held_half_t;

  // Fields of one start that differ from start to start
  typedef struct packed {
    logic                            incomplete;
    logic [HALFWORD_INDEX_WIDTH-1:0] halfword;
    logic [INST_WIDTH-1:0]           bits;
    logic                            compressed;
    fetch_fault_e                    fault;
    logic [HALFWORD_INDEX_WIDTH-1:0] fault_halfword;
    logic                            retried;
    logic                            block_end;
    logic                            pred_taken;
    cfi_kind_e                       pred_cfi;
    logic                            pred_end;
  } start_t;

  // Instruction starts from a 32-bit length flag per halfword
  //
  // Halfword h+1 starts an instruction unless h starts a 32-bit one. The map
  // from the start flag at h to the flag at h+1 is either constant one or an
  // inversion, so the chain is solved as a log-depth prefix of such maps, each
  // kept as its values for a zero and a one. Halfword 0 is always a start.
  function automatic logic [WINDOW_HALFWORDS-1:0] instruction_starts(
      input logic [WINDOW_HALFWORDS-1:0] long_halfword);
    logic        [WINDOW_HALFWORDS-1:0] map_zero;
    logic        [WINDOW_HALFWORDS-1:0] map_one;
    logic        [WINDOW_HALFWORDS-1:0] next_zero;
    logic        [WINDOW_HALFWORDS-1:0] next_one;
    logic        [WINDOW_HALFWORDS-1:0] starts;
    int unsigned                        span;

    map_zero = '1;
    map_one  = ~long_halfword;
    for (int unsigned level = 0; level < PREFIX_LEVELS; level++) begin
      span      = 1 << level;
      next_zero = map_zero;
      next_one  = map_one;
      for (int unsigned h = span; h < WINDOW_HALFWORDS; h++) begin
        next_zero[h] = map_zero[h-span] ? map_one[h] : map_zero[h];
        next_one[h]  = map_one[h-span] ? map_one[h] : map_zero[h];
      end
      map_zero = next_zero;
      map_one  = next_one;
    end

    starts[0] = 1'b1;
    for (int unsigned h = 1; h < WINDOW_HALFWORDS; h++) begin
      starts[h] = map_one[h-1];
    end
    return starts;
  endfunction

  // Saturating sum of two thermometer counts
  function automatic rank_t rank_sum(input rank_t left, input rank_t right);
    rank_t sum;
    for (int unsigned i = 0; i < RANK_WIDTH; i++) begin
      sum[i] = left[i] | right[i];
      for (int unsigned j = 0; j < i; j++) begin
        sum[i] = sum[i] | (left[j] & right[i-1-j]);
      end
    end
    return sum;
  endfunction

  // Inclusive prefix counts of set flags, log depth
  function automatic rank_t [WINDOW_HALFWORDS-1:0] prefix_counts(
      input logic [WINDOW_HALFWORDS-1:0] flags);
    rank_t       [WINDOW_HALFWORDS-1:0] counts;
    rank_t       [WINDOW_HALFWORDS-1:0] next_counts;
    int unsigned                        span;

    for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
      counts[h] = rank_t'(flags[h]);
    end
    for (int unsigned level = 0; level < PREFIX_LEVELS; level++) begin
      span        = 1 << level;
      next_counts = counts;
      for (int unsigned h = span; h < WINDOW_HALFWORDS; h++) begin
        next_counts[h] = rank_sum(counts[h], counts[h-span]);
      end
      counts = next_counts;
    end
    return counts;
  endfunction

  // Thermometer count equal to a value, for values up to RANK_WIDTH
  function automatic logic rank_is(input rank_t rank, input int unsigned value);
    logic [RANK_WIDTH+1:0] padded;
    padded = {1'b0, rank, 1'b1};
    return padded[value] & ~padded[value+1];
  endfunction

  // Fault of one halfword of the head window
  function automatic fetch_fault_e halfword_fault(input logic page_fault, input logic access_fault,
                                                  input l1i_status_e status);
    if (page_fault) begin
      return FETCH_FAULT_PAGE;
    end else if (access_fault) begin
      return FETCH_FAULT_ACCESS;
    end else if (status == L1I_POISON) begin
      return FETCH_FAULT_POISON;
    end else if (status == L1I_UNCORRECTABLE) begin
      return FETCH_FAULT_UNCORRECTABLE;
    end
    return FETCH_FAULT_NONE;
  endfunction

  // Stage state
  logic                                                                  busy_a0;
  logic         [        HALFWORD_INDEX_WIDTH-1:0]                       position_a0;
  logic                                                                  held_valid_a0;
  held_half_t                                                            held_a0;
  logic         [                DECODE_WIDTH-1:0]                       lane_valid_a1;
  align_inst_t  [                DECODE_WIDTH-1:0]                       lane_inst_a1;

  // Head window views
  logic         [            WINDOW_HALFWORDS-1:0][   HALFWORD_BITS-1:0] halfword_a0;
  logic         [            WINDOW_HALFWORDS-1:0][   HALFWORD_BITS-1:0] following_halfword_a0;
  logic         [            WINDOW_HALFWORDS-1:0]                       long_a0;
  fetch_fault_e [            WINDOW_HALFWORDS-1:0]                       fault_a0;
  fetch_fault_e [            WINDOW_HALFWORDS-1:0]                       following_fault_a0;
  logic         [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0]                       window_tag_a0;
  logic         [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0]                       next_tag_a0;

  // Step control
  logic                                                                  squash_a0;
  logic                                                                  output_ready_a1;
  logic                                                                  advance_a0;
  logic                                                                  first_a0;
  logic                                                                  lead_a0;
  logic                                                                  join_a0;
  logic         [        HALFWORD_COUNT_WIDTH-1:0]                       scan_start_a0;

  // Boundary scan
  logic         [            WINDOW_HALFWORDS-1:0]                       from_scan_a0;
  logic         [            WINDOW_HALFWORDS-1:0]                       before_end_a0;
  logic         [            WINDOW_HALFWORDS-1:0]                       starts_a0;
  logic         [            WINDOW_HALFWORDS-1:0]                       candidate_a0;
  logic         [            WINDOW_HALFWORDS-1:0]                       emit_a0;
  logic         [            WINDOW_HALFWORDS-1:0]                       last_candidate_a0;
  logic                                                                  straddle_a0;
  logic                                                                  next_follows_a0;
  logic                                                                  continued_a0;
  logic                                                                  straddle_held_a0;
  rank_t        [            WINDOW_HALFWORDS-1:0]                       inclusive_rank_a0;
  rank_t        [            WINDOW_HALFWORDS-1:0]                       rank_a0;
  rank_t                                                                 total_a0;
  logic                                                                  done_a0;
  logic                                                                  close_a0;
  logic         [            WINDOW_HALFWORDS-1:0]                       resume_select_a0;
  logic         [        HALFWORD_INDEX_WIDTH-1:0]                       resume_position_a0;

  // Lane build
  start_t       [            WINDOW_HALFWORDS-1:0]                       candidate_start_a0;
  align_inst_t                                                           joined_inst_a0;
  align_inst_t                                                           dropped_inst_a0;
  align_inst_t                                                           close_inst_a0;
  logic         [                DECODE_WIDTH-1:0][WINDOW_HALFWORDS-1:0] lane_select_a0;
  logic         [                DECODE_WIDTH-1:0]                       lane_valid_a0;
  align_inst_t  [                DECODE_WIDTH-1:0]                       lane_inst_a0;
  logic                                                                  held_load_a0;
  logic                                                                  held_write_a0;
  logic                                                                  lane_load_a0;
  held_half_t                                                            held_next_a0;

  // Split the head window
  assign halfword_a0   = fetch_align_window.data;
  assign window_tag_a0 = fetch_align_window.base_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];

  always_comb begin
    for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
      long_a0[h] = halfword_a0[h][1:0] == 2'b11;
      fault_a0[h] = halfword_fault(
        fetch_align_window.page_fault,
        fetch_align_window.access_fault,
        fetch_align_window.chunk_status[h/HALFWORDS_PER_CHUNK]
      );
    end
  end

  // Look one halfword ahead within the window
  always_comb begin
    for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
      if (h < LAST_HALFWORD) begin
        following_halfword_a0[h] = halfword_a0[(h+1)%WINDOW_HALFWORDS];
        following_fault_a0[h]    = fault_a0[(h+1)%WINDOW_HALFWORDS];
      end else begin
        following_halfword_a0[h] = '0;
        following_fault_a0[h]    = FETCH_FAULT_NONE;
      end
    end
  end

  // Join the squash, of which only the strobe is read
  /* verilator lint_off UNUSEDSIGNAL */
  squash_t squash;
  /* verilator lint_on UNUSEDSIGNAL */

  assign squash = squash_join(be_align_redirect_valid, be_align_redirect_target, ftq_squash);

  // Decide whether the stage moves
  assign squash_a0       = squash.valid;
  assign output_ready_a1 = ~(|lane_valid_a1) | decode_align_ready;
  assign advance_a0      = fetch_align_valid & output_ready_a1 & ~squash_a0;
  assign first_a0        = ~busy_a0;
  assign lead_a0         = first_a0 & held_valid_a0;
  assign join_a0         = lead_a0 & fetch_align_window.continues;

  // Pick the scan start
  always_comb begin
    if (!first_a0) begin
      scan_start_a0 = {1'b0, position_a0};
    end else if (join_a0) begin
      scan_start_a0 = {1'b0, fetch_align_window.start_halfword} + 1'b1;
    end else begin
      scan_start_a0 = {1'b0, fetch_align_window.start_halfword};
    end
  end

  // Find instruction starts in the segment
  always_comb begin
    for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
      from_scan_a0[h]  = HALFWORD_COUNT_WIDTH'(h) >= scan_start_a0;
      before_end_a0[h] = HALFWORD_COUNT_WIDTH'(h) < fetch_align_window.end_halfword;
    end
  end

  assign starts_a0 = instruction_starts(long_a0 & from_scan_a0);
  assign candidate_a0 = starts_a0 & from_scan_a0 & before_end_a0;
  assign straddle_a0 = candidate_a0[LAST_HALFWORD] & long_a0[LAST_HALFWORD];

  // Hold a straddler only when a continuing window will follow
  // After a block-last window that happens only when the next block starts at
  // the window end and the router has not marked the window cache_follows.
  // Otherwise the next segment can come from the micro-op cache and no window
  // would ever join or drop the half, so it goes out at once as an incomplete
  // lane, which decode turns into a refetch.
  assign next_tag_a0 = fetch_align_window.next_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign next_follows_a0 = window_follows(window_tag_a0, next_tag_a0);
  assign continued_a0 = ~fetch_align_window.block_last |
      ((fetch_align_window.next_pc[WINDOW_OFFSET_WIDTH-1:0] == '0) & next_follows_a0 &
       ~fetch_align_window.cache_follows);
  assign straddle_held_a0 = straddle_a0 & continued_a0;
  assign emit_a0 = candidate_a0 & ~({straddle_held_a0, {(WINDOW_HALFWORDS - 1) {1'b0}}});

  // Mark the last start of the segment
  always_comb begin
    for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
      last_candidate_a0[h] = candidate_a0[h] & ~(|(candidate_a0 >> (h + 1)));
    end
  end

  // Rank the starts
  assign inclusive_rank_a0 = prefix_counts(emit_a0);
  assign total_a0          = inclusive_rank_a0[LAST_HALFWORD];

  always_comb begin
    rank_a0[0] = '0;
    for (int unsigned h = 1; h < WINDOW_HALFWORDS; h++) begin
      rank_a0[h] = inclusive_rank_a0[h-1];
    end
  end

  // Finish the window when every start fits in the free lanes
  assign done_a0 = lead_a0 ? ~total_a0[DECODE_WIDTH-1] : ~total_a0[DECODE_WIDTH];

  // Close a block whose last window yields nothing of its own
  assign close_a0 = first_a0 & fetch_align_window.block_last & ~(|candidate_a0) &
      ~(join_a0 & ~held_a0.block_last);

  // Find where the next cycle resumes
  always_comb begin
    resume_position_a0 = '0;
    for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
      resume_select_a0[h] = emit_a0[h] &
          rank_is(rank_a0[h], lead_a0 ? DECODE_WIDTH - 1 : DECODE_WIDTH);
      if (resume_select_a0[h]) begin
        resume_position_a0 = resume_position_a0 | HALFWORD_INDEX_WIDTH'(h);
      end
    end
  end

  // Build one start record per halfword
  always_comb begin
    for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
      logic slot_zero;
      logic slot_one;
      logic end_match;

      candidate_start_a0[h] = '0;
      candidate_start_a0[h].halfword = HALFWORD_INDEX_WIDTH'(h);
      candidate_start_a0[h].compressed = ~long_a0[h];
      candidate_start_a0[h].retried = fetch_align_window.retry &
          (fetch_align_window.start_halfword == HALFWORD_INDEX_WIDTH'(h));
      candidate_start_a0[h].block_end = fetch_align_window.block_last & last_candidate_a0[h];

      // Take the second half from the same window
      if (long_a0[h]) begin
        candidate_start_a0[h].bits = {following_halfword_a0[h], halfword_a0[h]};
      end else begin
        candidate_start_a0[h].bits = {{(INST_WIDTH - HALFWORD_BITS) {1'b0}}, halfword_a0[h]};
      end

      // Report the first faulting halfword
      if (fault_a0[h] != FETCH_FAULT_NONE) begin
        candidate_start_a0[h].fault          = fault_a0[h];
        candidate_start_a0[h].fault_halfword = HALFWORD_INDEX_WIDTH'(h);
      end else if (long_a0[h] && following_fault_a0[h] != FETCH_FAULT_NONE) begin
        candidate_start_a0[h].fault          = following_fault_a0[h];
        candidate_start_a0[h].fault_halfword = HALFWORD_INDEX_WIDTH'(h + 1);
      end

      // Attach the prediction
      slot_zero = fetch_align_window.branch_valid[0] &
          (fetch_align_window.branch_halfword[0] == HALFWORD_INDEX_WIDTH'(h));
      slot_one = fetch_align_window.branch_valid[1] &
          (fetch_align_window.branch_halfword[1] == HALFWORD_INDEX_WIDTH'(h));
      end_match = fetch_align_window.block_last & (fetch_align_window.end_kind == END_TAKEN) &
          (fetch_align_window.end_halfword == HALFWORD_COUNT_WIDTH'(long_a0[h] ? h + 2 : h + 1));
      if (end_match) begin
        candidate_start_a0[h].pred_taken = 1'b1;
        candidate_start_a0[h].pred_cfi   = fetch_align_window.end_cfi;
        candidate_start_a0[h].pred_end   = 1'b1;
      end else if (slot_zero || slot_one) begin
        candidate_start_a0[h].pred_taken = (slot_zero & fetch_align_window.branch_taken[0]) |
            (slot_one & fetch_align_window.branch_taken[1]);
        candidate_start_a0[h].pred_cfi = CFI_BRANCH;
      end

      // Give up a straddler that no window will join
      if (h == LAST_HALFWORD && straddle_a0 && !continued_a0) begin
        candidate_start_a0[h]            = '0;
        candidate_start_a0[h].incomplete = 1'b1;
        candidate_start_a0[h].halfword   = HALFWORD_INDEX_WIDTH'(h);
        candidate_start_a0[h].block_end  = fetch_align_window.block_last & last_candidate_a0[h];
      end
    end
  end

  // Join the held half with halfword 0
  always_comb begin
    logic end_match;

    end_match = ~held_a0.block_last & fetch_align_window.block_last &
        (fetch_align_window.end_kind == END_TAKEN) &
        (fetch_align_window.end_halfword == HALFWORD_COUNT_WIDTH'(1));

    joined_inst_a0 = '0;
    joined_inst_a0.pc = held_a0.pc;
    joined_inst_a0.bits = {halfword_a0[0], held_a0.bits};
    joined_inst_a0.ftq_index = held_a0.ftq_index;
    joined_inst_a0.retried = held_a0.retried;
    joined_inst_a0.last_in_block = held_a0.block_last |
        (fetch_align_window.block_last & ~(|candidate_a0));
    joined_inst_a0.segment_last = joined_inst_a0.last_in_block;

    if (held_a0.fault != FETCH_FAULT_NONE) begin
      joined_inst_a0.fault    = held_a0.fault;
      joined_inst_a0.fault_pc = held_a0.pc;
    end else if (fault_a0[0] != FETCH_FAULT_NONE) begin
      joined_inst_a0.fault    = fault_a0[0];
      joined_inst_a0.fault_pc = {window_tag_a0, {WINDOW_OFFSET_WIDTH{1'b0}}};
    end

    if (end_match) begin
      joined_inst_a0.pred_taken  = 1'b1;
      joined_inst_a0.pred_cfi    = fetch_align_window.end_cfi;
      joined_inst_a0.pred_target = fetch_align_window.next_pc;
    end else if (held_a0.branch_valid) begin
      joined_inst_a0.pred_taken = held_a0.branch_taken;
      joined_inst_a0.pred_cfi   = CFI_BRANCH;
    end
  end

  // Give up a held half that the next window does not continue
  always_comb begin
    dropped_inst_a0               = '0;
    dropped_inst_a0.incomplete    = 1'b1;
    dropped_inst_a0.pc            = held_a0.pc;
    dropped_inst_a0.ftq_index     = held_a0.ftq_index;
    dropped_inst_a0.last_in_block = held_a0.block_last;
    dropped_inst_a0.segment_last  = held_a0.block_last;
  end

  // Close a block that yields nothing
  always_comb begin
    close_inst_a0                  = '0;
    close_inst_a0.segment_end_only = 1'b1;
    close_inst_a0.segment_last     = 1'b1;
    close_inst_a0.pc               = {window_tag_a0, fetch_align_window.start_halfword, 1'b0};
    close_inst_a0.ftq_index        = fetch_align_window.ftq_index;
  end

  // Route starts to lanes in order
  always_comb begin
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
        if (!lead_a0) begin
          lane_select_a0[lane][h] = emit_a0[h] & rank_is(rank_a0[h], lane);
        end else if (lane > 0) begin
          lane_select_a0[lane][h] = emit_a0[h] & rank_is(rank_a0[h], lane - 1);
        end else begin
          lane_select_a0[lane][h] = 1'b0;
        end
      end
    end
  end

  // Only the start records go through the one-hot lane select, and the window's own fields join
  // after it. This keeps the late select's fan-out to the fields that differ between starts. A lane
  // without a start carries the window's fields, and nothing reads it.
  always_comb begin
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      start_t start;

      start = '0;
      for (int unsigned h = 0; h < WINDOW_HALFWORDS; h++) begin
        start = start | ({$bits(start_t) {lane_select_a0[lane][h]}} & candidate_start_a0[h]);
      end

      lane_valid_a0[lane]              = |lane_select_a0[lane];
      lane_inst_a0[lane]               = '0;
      lane_inst_a0[lane].incomplete    = start.incomplete;
      lane_inst_a0[lane].segment_last  = start.block_end;
      lane_inst_a0[lane].pc            = {window_tag_a0, start.halfword, 1'b0};
      lane_inst_a0[lane].bits          = start.bits;
      lane_inst_a0[lane].compressed    = start.compressed;
      lane_inst_a0[lane].fault         = start.fault;
      lane_inst_a0[lane].retried       = start.retried;
      lane_inst_a0[lane].ftq_index     = fetch_align_window.ftq_index;
      lane_inst_a0[lane].last_in_block = start.block_end;
      lane_inst_a0[lane].pred_taken    = start.pred_taken;
      lane_inst_a0[lane].pred_cfi      = start.pred_cfi;
      if (start.fault != FETCH_FAULT_NONE) begin
        lane_inst_a0[lane].fault_pc = {window_tag_a0, start.fault_halfword, 1'b0};
      end
      if (start.pred_end) begin
        lane_inst_a0[lane].pred_target = fetch_align_window.next_pc;
      end
    end

    // Lead with the held half
    if (lead_a0) begin
      lane_valid_a0[0] = 1'b1;
      lane_inst_a0[0]  = join_a0 ? joined_inst_a0 : dropped_inst_a0;
    end

    // Close after the lead lane, no start is left in this case
    if (close_a0 && lead_a0) begin
      lane_valid_a0[1] = 1'b1;
      lane_inst_a0[1]  = close_inst_a0;
    end else if (close_a0) begin
      lane_valid_a0[0] = 1'b1;
      lane_inst_a0[0]  = close_inst_a0;
    end
  end

  // Capture a straddling start
  // The half is written on every step that sees it, also before the window is done, and only the
  // final step sets held_valid_a0. The held copy is unused while held_valid_a0 is low, so the wide
  // write enable stays clear of the window count.
  assign held_load_a0  = advance_a0 & done_a0 & straddle_held_a0;
  assign held_write_a0 = advance_a0 & straddle_held_a0;

  always_comb begin
    held_next_a0 = '0;
    held_next_a0.pc = {window_tag_a0, HALFWORD_INDEX_WIDTH'(LAST_HALFWORD), 1'b0};
    held_next_a0.bits = halfword_a0[LAST_HALFWORD];
    held_next_a0.fault = fault_a0[LAST_HALFWORD];
    held_next_a0.retried    = fetch_align_window.retry &
        (fetch_align_window.start_halfword == HALFWORD_INDEX_WIDTH'(LAST_HALFWORD));
    held_next_a0.ftq_index = fetch_align_window.ftq_index;
    held_next_a0.block_last = fetch_align_window.block_last;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (fetch_align_window.branch_valid[slot] &&
          fetch_align_window.branch_halfword[slot] == HALFWORD_INDEX_WIDTH'(LAST_HALFWORD)) begin
        held_next_a0.branch_valid = 1'b1;
        held_next_a0.branch_taken = held_next_a0.branch_taken |
            fetch_align_window.branch_taken[slot];
      end
    end
  end

  // Pop the window with its last instruction
  assign align_fetch_ready = advance_a0 & done_a0;

  // Window position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_a0     <= 1'b0;
      position_a0 <= '0;
    end else if (squash_a0) begin
      busy_a0     <= 1'b0;
      position_a0 <= '0;
    end else if (advance_a0) begin
      busy_a0     <= ~done_a0;
      position_a0 <= resume_position_a0;
    end
  end

  // Held half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_a0 <= 1'b0;
    end else if (squash_a0) begin
      held_valid_a0 <= 1'b0;
    end else if (held_load_a0) begin
      held_valid_a0 <= 1'b1;
    end else if (advance_a0 && lead_a0) begin
      held_valid_a0 <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (held_write_a0) begin
      held_a0 <= held_next_a0;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_a1 <= '0;
    end else if (squash_a0) begin
      lane_valid_a1 <= '0;
    end else if (output_ready_a1) begin
      lane_valid_a1 <= advance_a0 ? lane_valid_a0 : '0;
    end
  end

  // Load the lanes also in a squash cycle, which clears only their valid bits, so that the late
  // squash stays off the wide load enable
  assign lane_load_a0 = fetch_align_valid & output_ready_a1;

  always_ff @(posedge clk) begin
    if (lane_load_a0) begin
      lane_inst_a1 <= lane_inst_a0;
    end
  end

  // Drive the lanes from the output register
  // Decode drops the lanes of a squash cycle at its capture, which keeps the squash off this port.
  assign align_decode_valid = lane_valid_a1;
  assign align_decode_inst  = lane_inst_a1;

endmodule
