// Micro-op cache lookup pipeline

module kh_uop_cache_lookup
  import kh_pkg::*;
  import kh_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Squash, enable, offline arrays and the fill's port request
    input logic squash_valid,
    input logic enable,
    input logic offline,
    input logic fill_request,

    // Lookup from the router
    input  logic              lookup_valid,
    input  uop_cache_lookup_t lookup,
    output logic              lookup_ready,

    // Early lookup of the restart PC, routed with the first block after the squash
    input  logic                             early_valid,
    input  logic              [PC_WIDTH-1:0] early_pc,
    input  logic                             early_cancel,
    output logic                             early_ready,
    input  logic                             early_take,
    input  uop_cache_lookup_t                early_block,

    // Result to the router
    output logic              result_valid,
    output uop_cache_result_t result,
    input  logic              result_ready,
    input  logic              result_accept,

    // Uops to delivery
    output logic        [UOP_CACHE_PATH_WIDTH-1:0] deliver_valid,
    output decode_uop_t [UOP_CACHE_PATH_WIDTH-1:0] deliver_uop,
    input  logic                                   deliver_ready,

    // Tag arrays
    output logic                                                    tag_read_u0,
    output logic      [UOP_CACHE_SET_WIDTH-1:0]                     tag_read_set_u0,
    input  tag_word_t [          TAG_BANKS-1:0][UOP_CACHE_WAYS-1:0] tag_read_word,

    // Valid flops
    input logic [LINES-1:0] line_valid_a,
    input logic [LINES-1:0] line_valid_b,

    // Data arrays
    output logic       [DATA_BANKS-1:0]                     data_read_u1,
    output logic       [DATA_BANKS-1:0][DATA_ROW_WIDTH-1:0] data_read_row_u1,
    input  line_word_t [DATA_BANKS-1:0]                     data_read_word,

    // Port use for the fill and for maintenance
    output logic                  tag_hold_u1,
    output logic [DATA_BANKS-1:0] data_hold_u2,
    output logic                  read_busy,

    // Checked lines: tag errors, and line errors of lines without a tag error
    output logic [UOP_CACHE_SET_WIDTH-1:0] check_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] tag_error_first_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] tag_error_second_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] line_error_first_set_u2,
    output logic [     UOP_CACHE_WAYS-1:0] line_error_second_set_u2,
    output logic [              LINES-1:0] hit_lines_u2,
    output logic                           second_used_u2,
    output logic                           last_bank_u2,

    // A lookup in U2 that missed at a short line: the entry PC of that line, whether it is the
    // second line, the data bank of the first line, and the lookup's FTQ entry
    output logic                           short_miss_u2,
    output logic [WINDOW_OFFSET_WIDTH:1]   short_pc_u2,
    output logic                           short_second_u2,
    output logic                           short_bank_u2,
    output logic   [FTQ_INDEX_WIDTH-1:0]   short_index_u2
);

  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned LANES = UOP_CACHE_PATH_WIDTH;
  localparam int unsigned SET_WIDTH = UOP_CACHE_SET_WIDTH;
  localparam int unsigned WAY_WIDTH = UOP_CACHE_WAY_WIDTH;
  localparam logic [END_WIDTH-1:0] WINDOW_END = END_WIDTH'(WINDOW_HALFWORDS);
  localparam logic [BLOCK_END_WIDTH-1:0] LAST_HALFWORD = BLOCK_END_WIDTH'(WINDOW_HALFWORDS - 1);

  logic                                  running_q;
  logic                                  u1_valid_q;
  logic                                  u1_read_q;
  lookup_request_t                       u1_request_q;
  logic                                  u1_advance;
  logic                                  u2_valid_q;
  logic                                  u2_read_q;
  lookup_request_t                       u2_request_q;
  lookup_match_t                         u2_match_q;
  logic                                  u2_advance;
  logic                                  u2_result_advance;
  logic                                  lookup_take_u0;
  lookup_request_t                       request_u0;
  logic                                  early_pending_q;
  logic            [       PC_WIDTH-1:0] early_pc_q;
  logic                                  early_u1_q;
  logic                                  early_u2_q;
  logic                                  kill_u1;
  logic                                  kill_u2;
  logic            [BLOCK_END_WIDTH-1:0] block_end_u2;

  // Hold the restart PC for one cycle while U0 takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_pending_q <= 1'b0;
    end else begin
      early_pending_q <= squash_valid && early_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (squash_valid) begin
      early_pc_q <= early_pc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // U0: take the lookup and read both tag banks; stop taking while the fill asks for the ports
  // While an array is offline the lookup is taken without a read and answers as a miss.
  // The early lookup takes U0 ahead of the router, and also while the fill asks for the ports,
  // because the fill only waits one cycle longer. The squash has emptied U1, so U0 is free.
  logic                port_ready;
  logic [PC_WIDTH-1:0] pc_u0;

  assign port_ready = running_q && (!u1_valid_q || u1_advance);
  assign lookup_ready = port_ready && !fill_request && !early_pending_q;
  assign lookup_take_u0 = ((lookup_valid && !fill_request) || early_pending_q) && port_ready &&
      !squash_valid;
  assign pc_u0 = early_pending_q ? early_pc_q : lookup.pc;
  assign tag_read_u0 = lookup_take_u0 && !offline;
  assign tag_read_set_u0 = pc_u0[SET_INDEX_LSB+:SET_WIDTH];

  // Build the request. The early lookup has no block yet, so it reads both lines as far as they
  // go and U2 cuts them to the block that the router routes with it.
  always_comb begin
    request_u0.pc = pc_u0;
    request_u0.ftq_index = lookup.ftq_index;
    request_u0.block = lookup.block;
    request_u0.next_window = pc_u0[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1;
    request_u0.block_end =
        block_end_of(lookup.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH], lookup.block.end_pc[PC_WIDTH-1:1]);
    if (early_pending_q) begin
      request_u0.ftq_index = '0;
      request_u0.block = '0;
      request_u0.block_end = '1;
    end
  end

  // Drop an early lookup that the router will not route, or whose lines may change while it
  // waits
  assign kill_u1 = early_cancel && u1_valid_q && early_u1_q;
  assign kill_u2 = early_cancel && u2_valid_q && early_u2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_u1_q <= 1'b0;
      early_u2_q <= 1'b0;
    end else begin
      if (lookup_take_u0) begin
        early_u1_q <= early_pending_q;
      end
      if (u1_advance) begin
        early_u2_q <= early_u1_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
    end else if (squash_valid) begin
      u1_valid_q <= 1'b0;
    end else if (lookup_take_u0) begin
      u1_valid_q <= 1'b1;
    end else if (u1_advance || kill_u1) begin
      u1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_read_q <= 1'b0;
    end else if (lookup_take_u0) begin
      u1_read_q <= tag_read_u0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_take_u0) begin
      u1_request_q <= request_u0;
    end
  end

  // U1: compare tags of the entry set and the following set
  logic          [           SET_WIDTH-1:0]           first_set_u1;
  logic          [           SET_WIDTH-1:0]           second_set_u1;
  logic          [        WINDOW_WIDTH-1:0]           window_u1;
  tag_entry_t    [                WAYS-1:0]           first_entry_u1;
  tag_entry_t    [                WAYS-1:0]           second_entry_u1;
  logic          [                WAYS-1:0]           first_present_u1;
  logic          [                WAYS-1:0]           second_present_u1;
  logic          [                WAYS-1:0]           first_tag_error_u1;
  logic          [                WAYS-1:0]           second_tag_error_u1;
  logic          [                WAYS-1:0]           high_match_u1;
  logic          [                WAYS-1:0]           entry_raw_u1;
  logic          [                WAYS-1:0]           entry_hit_u1;
  logic          [                WAYS-1:0][WAYS-1:0] same_candidate_u1;
  logic          [                WAYS-1:0]           next_zero_u1;
  logic          [                WAYS-1:0]           next_one_u1;
  logic          [                WAYS-1:0]           second_raw_u1;
  logic          [                WAYS-1:0]           second_hit_u1;
  logic                                               second_next_u1;
  logic                                               use_straddle_entry_u1;
  logic          [HALFWORD_INDEX_WIDTH-1:0]           entry_offset_u1;
  lookup_match_t                                      match_u1;
  logic          [         COUNT_WIDTH-1:0]           second_count_u1;
  logic          [           END_WIDTH-1:0]           second_end_u1;
  logic                                               second_straddle_u1;
  logic                                               straddle_valid_q;
  logic          [        WINDOW_WIDTH-1:0]           straddle_window_q;
  logic                                               straddle_end_u1;
  logic                                               tags_usable_u1;
  logic                                               short_stop_u1;
  logic                                               short_first_u1;

  // A lookup that read no tags, or meets an offline array in U1, sees every way as absent, so it
  // misses, reads no line and reports nothing
  assign tags_usable_u1 = u1_read_q && !offline;

  assign window_u1 = u1_request_q.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign first_set_u1 = window_u1[SET_WIDTH-1:0];
  assign second_set_u1 = first_set_u1 + 1'b1;

  // Enter at base+2 behind a hit whose last uop straddled into this window
  assign use_straddle_entry_u1 = straddle_valid_q && (straddle_window_q == window_u1) &&
      (u1_request_q.pc[WINDOW_OFFSET_WIDTH-1:1] == '0);
  assign entry_offset_u1 = use_straddle_entry_u1 ? HALFWORD_INDEX_WIDTH'(1)
                                                 : u1_request_q.pc[WINDOW_OFFSET_WIDTH-1:1];

  for (genvar way = 0; way < WAYS; way++) begin : g_way_u1
    logic offset_match;
    logic offset_one;

    assign first_entry_u1[way] = tag_entry_t'(tag_read_word[first_set_u1[0]][way][TAG_DATA_WIDTH-1:0]);
    assign second_entry_u1[way] = tag_entry_t'(tag_read_word[second_set_u1[0]][way][TAG_DATA_WIDTH-1:0]);
    assign first_present_u1[way] = tags_usable_u1 &&
        (line_valid_a[first_set_u1*WAYS+way] || line_valid_b[first_set_u1*WAYS+way]);
    assign second_present_u1[way] = tags_usable_u1 &&
        (line_valid_a[second_set_u1*WAYS+way] || line_valid_b[second_set_u1*WAYS+way]);

    // Codes are checked beside the compare and used in U2
    assign first_tag_error_u1[way] = tag_error(tag_read_word[first_set_u1[0]][way]);
    assign second_tag_error_u1[way] = tag_error(tag_read_word[second_set_u1[0]][way]);

    // Compare for the entry PC, at the lookup offset and at base+2
    assign high_match_u1[way] = first_present_u1[way] &&
        (first_entry_u1[way].high == window_u1[WINDOW_WIDTH-1:SET_WIDTH]);
    assign offset_match = first_entry_u1[way].offset == u1_request_q.pc[WINDOW_OFFSET_WIDTH-1:1];
    assign offset_one = first_entry_u1[way].offset == HALFWORD_INDEX_WIDTH'(1);
    assign entry_raw_u1[way] = high_match_u1[way] &&
        (use_straddle_entry_u1 ? offset_one : offset_match);

    // Continuation candidates in the next window's set
    assign next_zero_u1[way] = second_present_u1[way] &&
        (second_entry_u1[way].high == u1_request_q.next_window[WINDOW_WIDTH-1:SET_WIDTH]) &&
        (second_entry_u1[way].offset == '0);
    assign next_one_u1[way] = second_present_u1[way] &&
        (second_entry_u1[way].high == u1_request_q.next_window[WINDOW_WIDTH-1:SET_WIDTH]) &&
        (second_entry_u1[way].offset == HALFWORD_INDEX_WIDTH'(1));
  end

  // Continuation candidates of every way, taken in parallel with the entry compare
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned other = 0; other < WAYS; other++) begin
        same_candidate_u1[way][other] = high_match_u1[other] &&
            (first_entry_u1[way].end_halfword < WINDOW_END) &&
            (first_entry_u1[other].offset ==
             first_entry_u1[way].end_halfword[HALFWORD_INDEX_WIDTH-1:0]);
      end
    end
  end

  // Select the entry line, then its continuation
  always_comb begin
    entry_hit_u1   = first_way(entry_raw_u1);
    second_raw_u1  = '0;
    second_next_u1 = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (entry_hit_u1[way]) begin
        second_next_u1 = first_entry_u1[way].end_halfword >= WINDOW_END;
        if (first_entry_u1[way].end_halfword == WINDOW_END) begin
          second_raw_u1 = next_zero_u1;
        end else if (first_entry_u1[way].end_halfword == STRADDLE_END) begin
          second_raw_u1 = next_one_u1;
        end else begin
          second_raw_u1 = same_candidate_u1[way];
        end
      end
    end
    second_hit_u1 = first_way(second_raw_u1);
  end

  always_comb begin
    match_u1 = '0;
    second_count_u1 = '0;
    second_end_u1 = '0;
    second_straddle_u1 = 1'b0;
    match_u1.entry_offset = entry_offset_u1;
    match_u1.first_hit = |entry_hit_u1;
    match_u1.first_way = way_index(entry_hit_u1);
    match_u1.second_next = second_next_u1;
    match_u1.second_way = way_index(second_hit_u1);
    match_u1.second_read = (|second_hit_u1) && (match_u1.first_way[0] != match_u1.second_way[0]);
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (entry_hit_u1[way]) match_u1.first_entry = first_entry_u1[way];
      if (second_hit_u1[way]) begin
        if (second_next_u1) begin
          second_count_u1    = second_entry_u1[way].count;
          second_end_u1      = second_entry_u1[way].end_halfword;
          second_straddle_u1 = second_entry_u1[way].straddle;
        end else begin
          second_count_u1    = first_entry_u1[way].count;
          second_end_u1      = first_entry_u1[way].end_halfword;
          second_straddle_u1 = first_entry_u1[way].straddle;
        end
      end
    end
    match_u1.first_set_tag_error = first_tag_error_u1;
    match_u1.second_set_tag_error = second_tag_error_u1;
    match_u1.first_set_present = first_present_u1;
    match_u1.second_set_present = second_present_u1;
    match_u1.next_base_line = (|next_zero_u1) && !early_u1_q;
  end

  // Miss a block whose lines stop before its end at a line cut short inside its window, which a
  // predicted-taken end of another path leaves behind. The whole block then goes to decode and the
  // fill writes the longer line in its place, which the miss marks as wanted. An early lookup has no block end and never misses so.
  // The miss clears the lanes in the stage register, which keeps the U2 hit term as it was, while
  // the match itself stays for the line checks.
  // A short first line misses even when a second line is read, if the hit would stop before the
  // block end. A short second line in the first line's window is left unread instead, as for two
  // lines in one bank. The hit then ends at the first line, and the remainder's decode closes only
  // the longer line, which the stop marks. A short second line in the next window still misses,
  // because leaving it unread there moves a straddling first line and its continuation between
  // the banks on every pass.
  logic second_kept_u1;

  always_comb begin
    logic [BLOCK_END_WIDTH-1:0] first_end;
    logic [BLOCK_END_WIDTH-1:0] second_last_end;
    logic                       second_short;
    logic                       first_short;

    first_end = BLOCK_END_WIDTH'(match_u1.first_entry.end_halfword);
    second_last_end = BLOCK_END_WIDTH'(second_end_u1) +
        (match_u1.second_next ? BLOCK_END_WIDTH'(WINDOW_HALFWORDS) : '0);
    second_short = !early_u1_q && (first_end < u1_request_q.block_end) &&
        (second_last_end < u1_request_q.block_end) &&
        (second_count_u1 < COUNT_WIDTH'(LINE_UOPS)) && (second_end_u1 < WINDOW_END);
    second_kept_u1 = match_u1.second_read && !(second_short && !match_u1.second_next);
    first_short = (match_u1.first_entry.count < COUNT_WIDTH'(LINE_UOPS)) &&
        (match_u1.first_entry.end_halfword < WINDOW_END);
    short_first_u1 = match_u1.first_hit && !early_u1_q && first_short &&
        ((second_kept_u1 ? second_last_end : first_end) < u1_request_q.block_end);
    short_stop_u1 = short_first_u1 ||
        (match_u1.first_hit && !early_u1_q && second_kept_u1 && second_short);
  end

  // Place each lane in the first line or a continuation slot.
  // This is decided in U1 from the two counts so that the U2 slot select starts at flops.
  logic [LANES-1:0]                lane_first_u1;
  logic [LANES-1:0]                lane_in_line_u1;
  logic [LANES-1:0][LINE_UOPS-1:0] lane_second_u1;
  logic [LANES-1:0]                lane_first_u2_q;
  logic [LANES-1:0]                lane_in_line_u2_q;
  logic [LANES-1:0][LINE_UOPS-1:0] lane_second_u2_q;
  logic                            short_first_u2_q;
  logic                            short_second_u2_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [COUNT_WIDTH+1:0] second_index;

      second_index = (COUNT_WIDTH + 2)'(lane) - (COUNT_WIDTH + 2)'(match_u1.first_entry.count);
      lane_first_u1[lane] = (COUNT_WIDTH + 2)'(lane) <
          (COUNT_WIDTH + 2)'(match_u1.first_entry.count);
      lane_in_line_u1[lane] = lane_first_u1[lane] ||
          (second_index < (COUNT_WIDTH + 2)'(second_count_u1));
      for (int unsigned index = 0; index < LINE_UOPS; index++) begin
        lane_second_u1[lane][index] = !lane_first_u1[lane] &&
            (second_index == (COUNT_WIDTH + 2)'(index));
      end
    end
  end

  // Read the two lines from their data banks
  always_comb begin
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      data_read_u1[bank] = 1'b0;
      data_read_row_u1[bank] = {first_set_u1, match_u1.first_way[WAY_WIDTH-1:1]};
      if (match_u1.first_hit && match_u1.first_way[0] == bank[0]) begin
        data_read_u1[bank] = u1_advance;
      end else if (match_u1.second_read && match_u1.second_way[0] == bank[0]) begin
        data_read_u1[bank] = u1_advance;
        data_read_row_u1[bank] = {
          second_next_u1 ? second_set_u1 : first_set_u1, match_u1.second_way[WAY_WIDTH-1:1]
        };
      end
    end
  end

  // Remember a straddling end for the next lookup
  function automatic logic straddle_end_of(input logic [END_WIDTH-1:0] first_end_halfword,
                                           input logic first_straddle, input logic second_read,
                                           input logic second_next, input logic second_straddle,
                                           input logic [BLOCK_END_WIDTH-1:0] block_end);
    logic [BLOCK_END_WIDTH-1:0] first_end;
    logic                       second_needed;

    first_end = BLOCK_END_WIDTH'(first_end_halfword);
    second_needed = second_read && (first_end < block_end);
    if (second_needed) begin
      return second_straddle && !second_next && (LAST_HALFWORD < block_end);
    end
    return first_straddle && (LAST_HALFWORD < block_end);
  endfunction

  assign straddle_end_u1 = straddle_end_of(
      match_u1.first_entry.end_halfword,
      match_u1.first_entry.straddle,
      second_kept_u1,
      match_u1.second_next,
      second_straddle_u1,
      u1_request_q.block_end
  );

  // An early lookup knows its block end only when it is routed, so it sets the straddle state
  // then. No other lookup passes U1 while it waits in U2.
  logic second_straddle_u2_q;
  logic early_routed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      straddle_valid_q <= 1'b0;
    end else if (squash_valid) begin
      straddle_valid_q <= 1'b0;
    end else if (u1_advance) begin
      straddle_valid_q <= match_u1.first_hit && straddle_end_u1 && !early_u1_q;
    end else if (early_routed) begin
      straddle_valid_q <= u2_match_q.first_hit && straddle_end_of(
          u2_match_q.first_entry.end_halfword,
          u2_match_q.first_entry.straddle,
          u2_match_q.second_read,
          u2_match_q.second_next,
          second_straddle_u2_q,
          block_end_u2
      );
    end
  end

  always_ff @(posedge clk) begin
    if (u1_advance) begin
      straddle_window_q <= u1_request_q.next_window;
    end
  end

  // U1 and the port holds follow only a result taken on the result port. An early result keeps
  // its banks through the cycle it is routed, so the router's decision stays off the fill's path.
  assign u1_advance  = u1_valid_q && (!u2_valid_q || u2_result_advance);
  assign tag_hold_u1 = u1_valid_q && !u1_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
    end else if (squash_valid) begin
      u2_valid_q <= 1'b0;
    end else if (u1_advance) begin
      u2_valid_q <= !kill_u1;
    end else if (u2_advance || kill_u2) begin
      u2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_read_q <= 1'b0;
    end else if (u1_advance) begin
      u2_read_q <= u1_read_q;
    end
  end

  // Lookups that read an array and are still in U1 or U2
  assign read_busy = (u1_valid_q && u1_read_q) || (u2_valid_q && u2_read_q);

  always_ff @(posedge clk) begin
    if (u1_advance) begin
      u2_request_q <= u1_request_q;
      u2_match_q <= match_u1;
      u2_match_q.second_read <= second_kept_u1;
      second_straddle_u2_q <= second_straddle_u1;
      lane_first_u2_q <= lane_first_u1;
      lane_in_line_u2_q <= short_stop_u1 ? '0 : lane_in_line_u1;
      lane_second_u2_q <= lane_second_u1;
      short_first_u2_q <= short_first_u1;
      short_second_u2_q <= short_stop_u1 && !short_first_u1;
    end
  end

  // Give PC bits 5:1 of the line that ends a short-line miss: the first line at the entry PC, or
  // the second line, which starts at the next window's base or at base+2 behind a straddling first
  // line. Bit 5 tells the two windows of a block apart.
  assign short_miss_u2 = short_first_u2_q || short_second_u2_q;
  assign short_second_u2 = short_second_u2_q;
  assign short_pc_u2 = short_second_u2_q ?
      {u2_request_q.next_window[0], {(HALFWORD_INDEX_WIDTH - 1) {1'b0}},
       u2_match_q.first_entry.end_halfword == STRADDLE_END} :
      {u2_request_q.pc[WINDOW_OFFSET_WIDTH], u2_match_q.entry_offset};
  assign short_bank_u2 = u2_match_q.first_way[0];
  assign short_index_u2 = u2_request_q.ftq_index;

  // U2: check the lines, build the lanes and answer
  kh_uop_cache_result u_result (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .squash_valid            (squash_valid),
      .enable                  (enable),
      .valid_u2                (u2_valid_q),
      .early_u2                (early_u2_q),
      .request_u2              (u2_request_q),
      .match_u2                (u2_match_q),
      .lane_first_u2           (lane_first_u2_q),
      .lane_in_line_u2         (lane_in_line_u2_q),
      .lane_second_u2          (lane_second_u2_q),
      .u1_advance              (u1_advance),
      .u2_advance              (u2_advance),
      .u2_result_advance       (u2_result_advance),
      .early_routed            (early_routed),
      .block_end_u2            (block_end_u2),
      .early_ready             (early_ready),
      .early_take              (early_take),
      .early_block             (early_block),
      .result_valid            (result_valid),
      .result                  (result),
      .result_ready            (result_ready),
      .result_accept           (result_accept),
      .deliver_valid           (deliver_valid),
      .deliver_uop             (deliver_uop),
      .deliver_ready           (deliver_ready),
      .line_valid_a            (line_valid_a),
      .line_valid_b            (line_valid_b),
      .data_read_word          (data_read_word),
      .data_hold_u2            (data_hold_u2),
      .check_set_u2            (check_set_u2),
      .tag_error_first_set_u2  (tag_error_first_set_u2),
      .tag_error_second_set_u2 (tag_error_second_set_u2),
      .line_error_first_set_u2 (line_error_first_set_u2),
      .line_error_second_set_u2(line_error_second_set_u2),
      .hit_lines_u2            (hit_lines_u2),
      .second_used_u2          (second_used_u2),
      .last_bank_u2            (last_bank_u2)
  );

endmodule
