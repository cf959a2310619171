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
    output logic [              LINES-1:0] hit_lines_u2
);

  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned LANES = UOP_CACHE_PATH_WIDTH;
  localparam int unsigned SET_WIDTH = UOP_CACHE_SET_WIDTH;
  localparam int unsigned WAY_WIDTH = UOP_CACHE_WAY_WIDTH;
  localparam int unsigned LANE_INDEX_WIDTH = $clog2(UOP_CACHE_PATH_WIDTH);
  localparam logic [END_WIDTH-1:0] WINDOW_END = END_WIDTH'(WINDOW_HALFWORDS);
  localparam logic [BLOCK_END_WIDTH-1:0] LAST_HALFWORD = BLOCK_END_WIDTH'(WINDOW_HALFWORDS - 1);

  // Stage registers
  typedef struct packed {
    logic [PC_WIDTH-1:0]        pc;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    ftq_block_t                 block;
    logic [WINDOW_WIDTH-1:0]    next_window;
    logic [BLOCK_END_WIDTH-1:0] block_end;
  } request_t;

  typedef struct packed {
    logic [HALFWORD_INDEX_WIDTH-1:0] entry_offset;
    logic                            first_hit;
    logic [WAY_WIDTH-1:0]            first_way;
    tag_entry_t                      first_entry;
    logic                            second_read;
    logic                            second_next;
    logic [WAY_WIDTH-1:0]            second_way;
    logic [WAYS-1:0]                 first_set_tag_error;
    logic [WAYS-1:0]                 second_set_tag_error;
    logic [WAYS-1:0]                 first_set_present;
    logic [WAYS-1:0]                 second_set_present;
  } match_t;

  logic                             running_q;
  logic                             u1_valid_q;
  logic                             u1_read_q;
  request_t                         u1_request_q;
  logic                             u1_advance;
  logic                             u2_valid_q;
  logic                             u2_read_q;
  request_t                         u2_request_q;
  match_t                           u2_match_q;
  logic                             u2_advance;
  logic                             u2_result_advance;
  logic                             lookup_take_u0;
  request_t                         request_u0;
  logic                             early_pending_q;
  logic       [       PC_WIDTH-1:0] early_pc_q;
  logic                             early_u1_q;
  logic                             early_u2_q;
  logic                             kill_u1;
  logic                             kill_u2;
  ftq_block_t                       block_u2;
  logic       [BLOCK_END_WIDTH-1:0] block_end_u2;
  logic       [FTQ_INDEX_WIDTH-1:0] ftq_index_u2;

  // Block end in halfwords from the start window base
  function automatic logic [BLOCK_END_WIDTH-1:0] block_end_of(
      input logic [WINDOW_WIDTH-1:0] start_window, input logic [PC_WIDTH-1:1] end_pc);
    if (end_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] == start_window) begin
      return {2'b00, end_pc[WINDOW_OFFSET_WIDTH-1:1]};
    end
    return {2'b01, end_pc[WINDOW_OFFSET_WIDTH-1:1]};
  endfunction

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
  logic       [           SET_WIDTH-1:0]           first_set_u1;
  logic       [           SET_WIDTH-1:0]           second_set_u1;
  logic       [        WINDOW_WIDTH-1:0]           window_u1;
  tag_entry_t [                WAYS-1:0]           first_entry_u1;
  tag_entry_t [                WAYS-1:0]           second_entry_u1;
  logic       [                WAYS-1:0]           first_present_u1;
  logic       [                WAYS-1:0]           second_present_u1;
  logic       [                WAYS-1:0]           first_tag_error_u1;
  logic       [                WAYS-1:0]           second_tag_error_u1;
  logic       [                WAYS-1:0]           high_match_u1;
  logic       [                WAYS-1:0]           entry_raw_u1;
  logic       [                WAYS-1:0]           entry_hit_u1;
  logic       [                WAYS-1:0][WAYS-1:0] same_candidate_u1;
  logic       [                WAYS-1:0]           next_zero_u1;
  logic       [                WAYS-1:0]           next_one_u1;
  logic       [                WAYS-1:0]           second_raw_u1;
  logic       [                WAYS-1:0]           second_hit_u1;
  logic                                            second_next_u1;
  logic                                            use_straddle_entry_u1;
  logic       [HALFWORD_INDEX_WIDTH-1:0]           entry_offset_u1;
  match_t                                          match_u1;
  logic       [         COUNT_WIDTH-1:0]           second_count_u1;
  logic                                            second_straddle_u1;
  logic                                            straddle_valid_q;
  logic       [        WINDOW_WIDTH-1:0]           straddle_window_q;
  logic                                            straddle_end_u1;
  logic                                            tags_usable_u1;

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
          second_straddle_u1 = second_entry_u1[way].straddle;
        end else begin
          second_count_u1    = first_entry_u1[way].count;
          second_straddle_u1 = first_entry_u1[way].straddle;
        end
      end
    end
    match_u1.first_set_tag_error = first_tag_error_u1;
    match_u1.second_set_tag_error = second_tag_error_u1;
    match_u1.first_set_present = first_present_u1;
    match_u1.second_set_present = second_present_u1;
  end

  // Place each lane in the first line or a continuation slot.
  // This is decided in U1 from the two counts so that the U2 slot select starts at flops.
  logic [LANES-1:0]                lane_first_u1;
  logic [LANES-1:0]                lane_in_line_u1;
  logic [LANES-1:0][LINE_UOPS-1:0] lane_second_u1;
  logic [LANES-1:0]                lane_first_u2_q;
  logic [LANES-1:0]                lane_in_line_u2_q;
  logic [LANES-1:0][LINE_UOPS-1:0] lane_second_u2_q;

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
      match_u1.second_read,
      match_u1.second_next,
      second_straddle_u1,
      u1_request_q.block_end
  );

  // An early lookup knows its block end only when it is routed, so it sets the straddle state
  // then. No other lookup passes U1 while it waits in U2.
  logic second_straddle_u2_q;
  logic early_routed;

  assign early_routed = early_ready && early_take;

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
      second_straddle_u2_q <= second_straddle_u1;
      lane_first_u2_q <= lane_first_u1;
      lane_in_line_u2_q <= lane_in_line_u1;
      lane_second_u2_q <= lane_second_u1;
    end
  end

  // U2: check codes and valid flops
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

  assign window_u2 = u2_request_q.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign first_set_u2 = window_u2[SET_WIDTH-1:0];
  assign second_set_u2 = first_set_u2 + 1'b1;
  assign first_valid_a_u2 = line_valid_a[first_set_u2*WAYS+:WAYS];
  assign first_valid_b_u2 = line_valid_b[first_set_u2*WAYS+:WAYS];
  assign second_valid_a_u2 = line_valid_a[second_set_u2*WAYS+:WAYS];
  assign second_valid_b_u2 = line_valid_b[second_set_u2*WAYS+:WAYS];

  assign first_word_u2 = data_read_word[u2_match_q.first_way[0]];
  assign second_word_u2 = data_read_word[u2_match_q.second_way[0]];
  assign first_slots_u2 = line_slots_t'(first_word_u2[LINE_BITS-1:0]);
  assign second_slots_u2 = line_slots_t'(second_word_u2[LINE_BITS-1:0]);
  assign first_data_error_u2 = line_error(first_word_u2);
  assign second_data_error_u2 = line_error(second_word_u2);

  // Lines read, by set
  always_comb begin
    first_line_u2 = '0;
    second_line_u2 = '0;
    first_line_u2[u2_match_q.first_way] = u2_match_q.first_hit;
    if (u2_match_q.second_next) begin
      second_line_u2[u2_match_q.second_way] = u2_match_q.second_read;
    end else begin
      first_line_u2[u2_match_q.second_way] = u2_match_q.second_read;
    end
  end

  // A line hits only with both valid flops set and clean codes
  always_comb begin
    logic [WAY_WIDTH-1:0] first_way_u2;
    logic [WAY_WIDTH-1:0] second_way_u2;
    logic                 second_both;
    logic                 second_tag_error;

    first_way_u2 = u2_match_q.first_way;
    second_way_u2 = u2_match_q.second_way;
    first_ok_live_u2 = u2_match_q.first_hit && first_valid_a_u2[first_way_u2] &&
        first_valid_b_u2[first_way_u2] && !u2_match_q.first_set_tag_error[first_way_u2] &&
        !first_data_error_u2;
    if (u2_match_q.second_next) begin
      second_both = second_valid_a_u2[second_way_u2] && second_valid_b_u2[second_way_u2];
      second_tag_error = u2_match_q.second_set_tag_error[second_way_u2];
    end else begin
      second_both = first_valid_a_u2[second_way_u2] && first_valid_b_u2[second_way_u2];
      second_tag_error = u2_match_q.first_set_tag_error[second_way_u2];
    end
    second_ok_live_u2 = u2_match_q.second_read && second_both && !second_tag_error &&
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
    end else if (u2_valid_q) begin
      checked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (u2_valid_q && !checked_q) begin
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

      first_data_error = (u2_match_q.first_hit && u2_match_q.first_way == way[WAY_WIDTH-1:0] &&
                          first_data_error_u2) ||
          (first_line_u2[way] && u2_match_q.second_read && u2_match_q.second_way == way[WAY_WIDTH-1:0] &&
           second_data_error_u2);
      second_data_error = second_line_u2[way] && second_data_error_u2;
      first_checked = u2_valid_q && u2_match_q.first_set_present[way] &&
          (first_valid_a_u2[way] || first_valid_b_u2[way]);
      second_checked = u2_valid_q && u2_match_q.second_set_present[way] &&
          (second_valid_a_u2[way] || second_valid_b_u2[way]);
      first_tag_error = (first_valid_a_u2[way] != first_valid_b_u2[way]) ||
          u2_match_q.first_set_tag_error[way];
      second_tag_error = (second_valid_a_u2[way] != second_valid_b_u2[way]) ||
          u2_match_q.second_set_tag_error[way];
      tag_error_first_set_u2[way] = first_checked && first_tag_error;
      tag_error_second_set_u2[way] = second_checked && second_tag_error;
      line_error_first_set_u2[way] = first_checked && !first_tag_error && first_data_error;
      line_error_second_set_u2[way] = second_checked && !second_tag_error && second_data_error;
    end
  end

  // Build the lanes: the first line's uops, then the continuation's
  logic        [          LANES-1:0]                      lane_valid_u2;
  logic        [          LANES-1:0]                      lane_last_u2;
  decode_uop_t [          LANES-1:0]                      lane_uop_u2;
  logic        [          LANES-1:0][BLOCK_END_WIDTH-1:0] lane_end_u2;
  logic        [       PC_WIDTH-1:0]                      window_base_u2;
  logic                                                   hit_u2;
  logic        [BLOCK_END_WIDTH-1:0]                      delivered_end_u2;

  assign window_base_u2 = {window_u2, {WINDOW_OFFSET_WIDTH{1'b0}}};

  // Take the block from the router for an early lookup
  always_comb begin
    block_u2     = u2_request_q.block;
    block_end_u2 = u2_request_q.block_end;
    ftq_index_u2 = u2_request_q.ftq_index;
    if (early_u2_q) begin
      block_u2 = early_block.block;
      block_end_u2 = block_end_of(early_block.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH],
                                  early_block.block.end_pc[PC_WIDTH-1:1]);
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
    logic  [            PC_WIDTH-1:0] fall_through;
    logic  [            PC_WIDTH-1:0] target;
    logic                             end_match;
    logic                             slot_match;
    logic                             aligned_taken;
    logic  [            PC_WIDTH-1:0] aligned_target;
    logic                             follow_taken;
    logic  [            PC_WIDTH-1:0] next_pc;

    assign from_first = lane_first_u2_q[lane];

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
          if (lane_second_u2_q[lane][index]) slot = second_slots_u2[index];
        end
      end
    end

    assign in_line = lane_in_line_u2_q[lane];
    assign line_ok = from_first ? first_ok_u2 : (first_ok_u2 && second_ok_u2);
    assign window_bit = !from_first && u2_match_q.second_next;
    assign block_halfword = {window_bit, slot.offset};
    assign pc = {window_bit ? u2_request_q.next_window : window_u2, slot.offset, 1'b0};
    assign lane_end_u2[lane] = BLOCK_END_WIDTH'(block_halfword) +
        (slot.compressed ? BLOCK_END_WIDTH'(1) : BLOCK_END_WIDTH'(2));

    // Truncate to the block
    assign lane_valid_u2[lane] = in_line && line_ok &&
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
    assign fall_through = pc + (slot.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4));
    assign target = pc + {{(PC_WIDTH - IMM_WIDTH) {slot.imm[IMM_WIDTH-1]}}, slot.imm};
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

  always_comb begin
    delivered_end_u2 = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_last_u2[lane]) delivered_end_u2 = lane_end_u2[lane];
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

  assign out_busy = (|out_valid_q) && !deliver_ready;
  assign result_valid = u2_valid_q && !early_u2_q && !out_busy;
  assign early_ready = u2_valid_q && early_u2_q && !out_busy;
  assign u2_result_advance = result_valid && result_ready;
  assign u2_advance = u2_result_advance || early_routed;

  always_comb begin
    result.hit = hit_u2;
    result.lookup_pc = {window_u2, u2_match_q.entry_offset, 1'b0};
    result.end_pc = result.lookup_pc;
    result.block_done = 1'b0;
    if (hit_u2) begin
      result.end_pc = window_base_u2 + PC_WIDTH'({delivered_end_u2, 1'b0});
      result.block_done = delivered_end_u2 >= block_end_u2;
    end
  end

  assign data_hold_u2[0] = u2_valid_q && !u2_result_advance &&
      ((u2_match_q.first_hit && !u2_match_q.first_way[0]) ||
       (u2_match_q.second_read && !u2_match_q.second_way[0]));
  assign data_hold_u2[1] = u2_valid_q && !u2_result_advance &&
      ((u2_match_q.first_hit && u2_match_q.first_way[0]) ||
       (u2_match_q.second_read && u2_match_q.second_way[0]));

  // Lines used by a hit, for replacement
  always_comb begin
    logic [SET_WIDTH-1:0] second_line_set;

    second_line_set = u2_match_q.second_next ? second_set_u2 : first_set_u2;
    hit_lines_u2 = '0;
    if (u2_valid_q && (early_u2_q ? early_take : !checked_q) && hit_u2) begin
      hit_lines_u2[{first_set_u2, u2_match_q.first_way}] = 1'b1;
      if (lane_valid_u2[LANE_INDEX_WIDTH'(u2_match_q.first_entry.count)]) begin
        hit_lines_u2[{second_line_set, u2_match_q.second_way}] = 1'b1;
      end
    end
  end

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

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    always_ff @(posedge clk) begin
      if (out_load && lane_valid_u2[lane]) begin
        out_uop_q[lane] <= lane_uop_u2[lane];
      end
    end
  end

  assign deliver_valid = out_valid_q;
  assign deliver_uop   = out_uop_q;

  // Fields of the lookup that the cache does not use
  logic unused_lookup;
  assign unused_lookup = ^{block_u2.start_pc, block_u2.end_pc, block_u2.end_cfi, block_u2.retry,
                           early_block.pc[WINDOW_OFFSET_WIDTH-1:0],
                           u2_request_q.next_window[0]};

endmodule
