// Micro-op cache checker

module kh_uop_cache_checker
  import kh_pkg::*;
  import kh_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input squash_t squash,
    input logic    be_ucache_flush_valid,

    input logic              fetch_ucache_lookup_valid,
    input uop_cache_lookup_t fetch_ucache_lookup,
    input logic              ucache_fetch_lookup_ready,
    input logic              ucache_fetch_result_valid,
    input uop_cache_result_t ucache_fetch_result,
    input logic              fetch_ucache_result_ready,
    input logic              fetch_ucache_result_accept,
    input logic              early_valid,
    input logic              ucache_fetch_early_ready,
    input logic              fetch_ucache_early_take,
    input logic              fetch_ucache_early_drop,

    input logic        [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid,
    input decode_uop_t [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop,
    input logic                                   deliver_ucache_ready,

    input logic ucache_l1i_evict_ready,

    // Maintenance ports, tags first
    input kh_safety_pkg::array_maint_t  [kh_safety_pkg::UOP_CACHE_ARRAYS-1:0] safety_ucache_maint,
    input kh_safety_pkg::array_report_t [kh_safety_pkg::UOP_CACHE_ARRAYS-1:0] ucache_safety_report,

    // Internal state
    input logic      [              LINES-1:0]                     line_valid_a,
    input logic      [              LINES-1:0]                     line_valid_b,
    input logic      [              LINES-1:0]                     hit_lines,
    input logic      [              LINES-1:0]                     line_straddle,
    input logic                                                    notice_valid,
    input logic      [UOP_CACHE_SET_WIDTH-2:0]                     notice_pair,
    input logic                                                    fill_write,
    input logic                                                    fill_skip,
    input logic                                                    fill_compare,
    input tag_word_t [          TAG_BANKS-1:0][UOP_CACHE_WAYS-1:0] tag_read_word,
    input logic      [UOP_CACHE_SET_WIDTH-1:0]                     fill_write_set,
    input logic      [UOP_CACHE_WAY_WIDTH-1:0]                     fill_write_way,
    input logic                                                    fill_write_move,
    input logic      [UOP_CACHE_WAY_WIDTH-1:0]                     fill_old_way,
    input tag_word_t                                               fill_tag_word,
    input logic      [     UOP_CACHE_SETS-1:0]                     blocked_set,
    input logic      [     UOP_CACHE_SETS-1:0]                     blocked_straddle,
    input logic      [UOP_CACHE_SET_WIDTH-1:0]                     check_set,
    input logic      [   2*UOP_CACHE_WAYS-1:0]                     error_lines_u2,
    input logic      [   2*UOP_CACHE_WAYS-1:0]                     tag_error_lines_u2,
    input logic      [   2*UOP_CACHE_WAYS-1:0]                     line_error_lines_u2,
    input logic      [ PERF_COUNTER_WIDTH-1:0]                     detected_error_count,

    // Array use
    input logic                  tag_read_u0,
    input logic [DATA_BANKS-1:0] data_read_u1,
    input logic                  fill_tag_read,
    input logic                  lookup_read_busy,

    // Lookup leaving U1, and the lookup held in U2
    input logic            lookup_advance_u1,
    input logic            lookup_read_u1,
    input lookup_request_t lookup_request_u1,
    input logic            lookup_valid_u2,
    input lookup_request_t lookup_request_u2,
    input logic            lookup_early_u2,
    input logic            lookup_checked_u2,

    // Block routed with the early lookup, and the lanes of U2 before the cut at the block end: the
    // kept enable, the lanes from lines with clean codes and both valid flops, and their uops
    input uop_cache_lookup_t                          fetch_ucache_early_block,
    input logic                                       result_enable,
    input logic              [UOP_CACHE_PATH_WIDTH-1:0] result_lane_open,
    input decode_uop_t       [UOP_CACHE_PATH_WIDTH-1:0] result_lane_uop,

    // Mark carried by the fill queue head, when the mark names a bank to avoid
    input logic fill_head_wanted,
    input logic fill_head_want_bank,

    // Stop mark, and the short-line mark of each FTQ entry, packed as PC bits 5:1, the
    // second-line flag and the bank
    input logic                                                stop_mark_valid,
    input logic [         PC_WIDTH-1:0]                        stop_mark_pc,
    input logic                                                stop_mark_bank,
    input logic [        FTQ_DEPTH-1:0]                        short_mark_valid,
    input logic [        FTQ_DEPTH-1:0][WINDOW_OFFSET_WIDTH+1:0] short_mark,

    // Uops that the fill takes, and the line it pushes
    input logic        [DECODE_WIDTH-1:0] fill_valid,
    input decode_uop_t [DECODE_WIDTH-1:0] fill_uop,
    input logic                           fill_push,
    input logic        [    PC_WIDTH-1:0] fill_push_pc,
    input logic        [   END_WIDTH-1:0] fill_push_end,
    input logic        [ COUNT_WIDTH-1:0] fill_push_count,
    input logic                           fill_push_wanted,
    input logic                           fill_push_avoid,
    input logic                           fill_push_bank
);

  localparam int unsigned LANES = UOP_CACHE_PATH_WIDTH;
  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned IN_FLIGHT = 4;
  localparam int unsigned LINE_INDEX_WIDTH = $clog2(LINES);
  localparam int unsigned WINDOW_WIDTH_BITS = PC_WIDTH - WINDOW_OFFSET_WIDTH;

  function automatic logic contiguous(input logic [LANES-1:0] valid);
    return (valid & (valid + 1'b1)) == '0;
  endfunction

  logic lookup_taken;
  logic result_taken;
  logic hit_taken;
  logic early_taken;
  logic error_reported;
  logic [2*WAYS-1:0] reported_lines;
  logic offline;

  assign error_reported = ucache_safety_report[0].error.valid || ucache_safety_report[1].error.valid;
  assign reported_lines = (2 * WAYS)'(ucache_safety_report[0].error.detected |
                                      ucache_safety_report[1].error.detected);
  assign offline = safety_ucache_maint[0].offline.valid || safety_ucache_maint[1].offline.valid;

  assign lookup_taken = fetch_ucache_lookup_valid && ucache_fetch_lookup_ready && !squash.valid;
  assign result_taken = ucache_fetch_result_valid && fetch_ucache_result_ready && !squash.valid;
  assign early_taken = ucache_fetch_early_ready && fetch_ucache_early_take && !squash.valid;
  assign hit_taken = (result_taken || early_taken) && fetch_ucache_result_accept &&
      ucache_fetch_result.hit;

  // Reset and known values
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
    !ucache_fetch_result_valid && (ucache_deliver_valid == '0) && !ucache_fetch_lookup_ready &&
    !ucache_l1i_evict_ready && !error_reported && !ucache_safety_report[0].response_valid &&
    !ucache_safety_report[1].response_valid);

  a_handshakes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ucache_fetch_result_valid,
        ucache_deliver_valid,
        ucache_fetch_lookup_ready,
        ucache_l1i_evict_ready,
        error_reported,
        ucache_safety_report[0].request_ready,
        ucache_safety_report[1].request_ready,
        ucache_safety_report[0].response_valid,
        ucache_safety_report[1].response_valid,
        ucache_safety_report[0].offline_ready,
        ucache_safety_report[1].offline_ready
      }
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) ucache_fetch_result_valid |-> !$isunknown(
      ucache_fetch_result
  ));

  // Handshakes hold until taken
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_result_valid && !fetch_ucache_result_ready && !squash.valid |=>
      ucache_fetch_result_valid && $stable(
      ucache_fetch_result
  ));

  a_uops_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ucache_deliver_valid != '0) && !deliver_ucache_ready && !squash.valid |=>
      $stable(
      ucache_deliver_valid
  ) && $stable(
      ucache_deliver_uop
  ));

  // Uops only for an accepted hit
  a_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(ucache_deliver_valid));

  a_no_uops_on_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
    (result_taken || early_taken) && !(fetch_ucache_result_accept && ucache_fetch_result.hit) |=>
      ucache_deliver_valid == '0);

  a_uops_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) hit_taken |=> ucache_deliver_valid[0]);

  a_uops_from_accept :
  assert property (@(posedge clk) disable iff (!rst_n) (ucache_deliver_valid != '0) |-> $past(
      hit_taken
  ) || $past(
      (ucache_deliver_valid != '0) && !deliver_ucache_ready && !squash.valid
  ));

  a_squash_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    squash.valid |=> (ucache_deliver_valid == '0) && !ucache_fetch_result_valid);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic last_lane;
    assign last_lane = ucache_deliver_valid[lane] &&
        ((lane == LANES - 1) || !ucache_deliver_valid[(lane+1)%LANES]);

    a_segment_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      ucache_deliver_valid[lane] |-> ucache_deliver_uop[lane].segment_last == last_lane);

    a_plain_uop :
    assert property (@(posedge clk) disable iff (!rst_n)
      ucache_deliver_valid[lane] |->
        !ucache_deliver_uop[lane].uop.trap && !ucache_deliver_uop[lane].refetch &&
        !ucache_deliver_uop[lane].segment_end_only &&
        (ucache_deliver_uop[lane].uop.last_in_block -> last_lane));

    a_prediction_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      ucache_deliver_valid[lane] |->
        (ucache_deliver_uop[lane].uop.pred_taken
           ? ucache_deliver_uop[lane].uop.pred_target == ucache_deliver_uop[lane].next_pc
           : ucache_deliver_uop[lane].uop.pred_target == '0));
  end

  // Results come back in lookup order
  logic [          IN_FLIGHT-1:0][WINDOW_WIDTH_BITS-1:0] order_window_q;
  logic [          IN_FLIGHT-1:0][  FTQ_INDEX_WIDTH-1:0] order_index_q;
  logic [$clog2(IN_FLIGHT+1)-1:0]                        order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else if (squash.valid) begin
      order_count_q <= '0;
    end else begin
      logic [          IN_FLIGHT-1:0][WINDOW_WIDTH_BITS-1:0] window_next;
      logic [          IN_FLIGHT-1:0][  FTQ_INDEX_WIDTH-1:0] index_next;
      logic [$clog2(IN_FLIGHT+1)-1:0]                        count_next;
      window_next = order_window_q;
      index_next  = order_index_q;
      count_next  = order_count_q;
      if (result_taken && count_next != 0) begin
        for (int unsigned entry = 0; entry + 1 < IN_FLIGHT; entry++) begin
          window_next[entry] = window_next[entry+1];
          index_next[entry]  = index_next[entry+1];
        end
        count_next = count_next - 1'b1;
      end
      if (lookup_taken && 32'(count_next) < IN_FLIGHT) begin
        window_next[count_next] = fetch_ucache_lookup.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
        index_next[count_next]  = fetch_ucache_lookup.ftq_index;
        count_next = count_next + 1'b1;
      end
      order_window_q <= window_next;
      order_index_q  <= index_next;
      order_count_q  <= count_next;
    end
  end

  // An early result answers the restart PC of the last squash, once, and never on the result port
  logic                early_asked_q;
  logic [PC_WIDTH-1:0] early_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_asked_q <= 1'b0;
    end else if (squash.valid) begin
      early_asked_q <= early_valid;
    end else if (early_taken || fetch_ucache_early_drop) begin
      early_asked_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (squash.valid) begin
      early_target_q <= squash.target;
    end
  end

  a_early_asked :
  assert property (@(posedge clk) disable iff (!rst_n) ucache_fetch_early_ready |-> early_asked_q);

  a_early_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_early_ready && ucache_fetch_result.hit |->
      ucache_fetch_result.lookup_pc == early_target_q);

  a_early_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_early_ready |-> !ucache_fetch_result_valid);

  c_early_hit_taken :
  cover property (@(posedge clk) disable iff (!rst_n) early_taken && hit_taken);

  a_result_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) result_taken |-> order_count_q != 0);

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_taken |->
      ucache_fetch_result.lookup_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] == order_window_q[0]);

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= 2);

  // Valid flop pairs
  a_hit_both_flops :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hit_lines & ~(line_valid_a & line_valid_b)) == '0);

  // A notice leaves no valid line in its pair and no valid straddling line in the set before it,
  // also when the fill wrote one of them in the notice cycle
  logic [UOP_CACHE_SET_WIDTH-1:0] notice_first_set;
  logic [UOP_CACHE_SET_WIDTH-1:0] notice_previous_set;

  assign notice_first_set    = {notice_pair, 1'b0};
  assign notice_previous_set = notice_first_set - 1'b1;

  a_notice_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    notice_valid |=>
      ((line_valid_a | line_valid_b) >> ($past(
      notice_first_set
  ) * WAYS)) % (1 << (2 * WAYS)) == 0 && (((line_valid_a | line_valid_b) & line_straddle) >> ($past(
      notice_previous_set
  ) * WAYS)) % (1 << WAYS) == 0);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_ucache_flush_valid |=> (line_valid_a == '0) && (line_valid_b == '0));

  // Fills
  tag_entry_t fill_entry;
  assign fill_entry = tag_entry_t'(fill_tag_word[TAG_DATA_WIDTH-1:0]);

  a_fill_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_write |-> !blocked_set[fill_write_set] &&
      !(fill_entry.straddle && blocked_straddle[fill_write_set]));

  // Shadow of the written tags for the one-line-per-tag rule
  logic [LINES-1:0][TAG_HIGH_WIDTH+HALFWORD_INDEX_WIDTH-1:0] shadow_tag_q;

  always_ff @(posedge clk) begin
    if (fill_write) begin
      shadow_tag_q[{fill_write_set, fill_write_way}] <= {fill_entry.high, fill_entry.offset};
    end
  end

  // A line whose tag had a flipped bit when the fill compared its set is not recognised by the fill,
  // which may then write a second copy. The next lookup of the set reports and clears that line, so
  // it is left out of the rule.
  logic [WAYS-1:0] compared_corrupt_q;
  logic [WAYS-1:0] compared_corrupt;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      compared_corrupt[way] = fill_compare ? tag_error(tag_read_word[fill_write_set[0]][way]) :
          compared_corrupt_q[way];
    end
  end

  always_ff @(posedge clk) begin
    if (fill_compare) compared_corrupt_q <= compared_corrupt;
  end

  logic duplicate_tag;

  always_comb begin
    duplicate_tag = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (UOP_CACHE_WAY_WIDTH'(way) != fill_write_way && !compared_corrupt[way] &&
          !(fill_write_move && UOP_CACHE_WAY_WIDTH'(way) == fill_old_way) &&
          line_valid_a[fill_write_set*WAYS+way] && line_valid_b[fill_write_set*WAYS+way] &&
          shadow_tag_q[fill_write_set*WAYS+way] == {fill_entry.high, fill_entry.offset}) begin
        duplicate_tag = 1'b1;
      end
    end
  end

  a_one_line_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> !duplicate_tag);

  // A skipped line is held, with both valid flops set, in the set that was compared, by a line
  // with the same entry PC that ends no earlier. The property reads the flops of the skip cycle,
  // as the fill does. A notice, a U2 error clear or a flush in that cycle clears them only at the
  // next edge, so it may remove the held line without failing the property.
  logic [               WAYS-1:0] skip_ways;
  logic                           skip_found;
  logic [UOP_CACHE_WAY_WIDTH-1:0] skip_way;

  always_comb begin
    skip_ways = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      tag_entry_t held;
      held = tag_entry_t'(tag_read_word[fill_write_set[0]][way][TAG_DATA_WIDTH-1:0]);
      if (line_valid_a[fill_write_set*WAYS+way] && line_valid_b[fill_write_set*WAYS+way] &&
          held.high == fill_entry.high && held.offset == fill_entry.offset &&
          held.end_halfword >= fill_entry.end_halfword) begin
        skip_ways[way] = 1'b1;
      end
    end
  end

  assign skip_found = skip_ways != '0;
  assign skip_way   = way_index(first_way(skip_ways));

  // Ways of the data banks in a mask, way bit 0 being the bank
  function automatic logic [WAYS-1:0] bank_ways(input logic [DATA_BANKS-1:0] banks);
    for (int unsigned way = 0; way < WAYS; way++) begin
      bank_ways[way] = banks[way%2];
    end
  endfunction

  a_fill_skip_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_skip |-> fill_compare && !fill_write && skip_found);

  // Short lines
  // The tag entries of both sets are kept as the lookup leaves U1. A lookup that read no tags, or
  // meets an offline array in U1, sees every way as absent.
  logic       [UOP_CACHE_SET_WIDTH-1:0] entry_set_u1;
  logic       [UOP_CACHE_SET_WIDTH-1:0] next_set_u1;
  tag_entry_t [               WAYS-1:0] entry_tags_q;
  tag_entry_t [               WAYS-1:0] next_tags_q;
  logic       [               WAYS-1:0] entry_present_q;
  logic       [               WAYS-1:0] next_present_q;

  assign entry_set_u1 = lookup_request_u1.pc[WINDOW_OFFSET_WIDTH+:UOP_CACHE_SET_WIDTH];
  assign next_set_u1  = entry_set_u1 + 1'b1;

  always_ff @(posedge clk) begin
    if (lookup_advance_u1) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        entry_tags_q[way] <= tag_entry_t'(tag_read_word[entry_set_u1[0]][way][TAG_DATA_WIDTH-1:0]);
        next_tags_q[way] <= tag_entry_t'(tag_read_word[next_set_u1[0]][way][TAG_DATA_WIDTH-1:0]);
        entry_present_q[way] <= lookup_read_u1 && !offline &&
            (line_valid_a[entry_set_u1*WAYS+way] || line_valid_b[entry_set_u1*WAYS+way]);
        next_present_q[way] <= lookup_read_u1 && !offline &&
            (line_valid_a[next_set_u1*WAYS+way] || line_valid_b[next_set_u1*WAYS+way]);
      end
    end
  end

  // Lines of the lookup in U2, the line at its entry PC and the line that continues it
  localparam int unsigned HALFWORD_SPAN_WIDTH = PC_WIDTH - 1;

  logic       [  WINDOW_WIDTH_BITS-1:0] window_u2;
  logic       [  WINDOW_WIDTH_BITS-1:0] next_window_u2;
  logic       [           PC_WIDTH-1:0] base_u2;
  logic       [HALFWORD_SPAN_WIDTH-1:0] block_end_u2;
  logic       [HALFWORD_SPAN_WIDTH-1:0] result_end_u2;
  logic       [               WAYS-1:0] first_line_ways;
  logic       [               WAYS-1:0] second_line_ways;
  tag_entry_t                           first_line;
  tag_entry_t                           second_line;
  logic       [UOP_CACHE_WAY_WIDTH-1:0] first_line_way;
  logic       [UOP_CACHE_WAY_WIDTH-1:0] second_line_way;
  logic                                 lines_known;
  logic                                 second_next;
  logic                                 second_apart;
  logic                                 second_unread;
  logic                                 second_read;
  logic       [HALFWORD_SPAN_WIDTH-1:0] first_end;
  logic       [HALFWORD_SPAN_WIDTH-1:0] second_end;
  logic       [           PC_WIDTH-1:0] first_end_pc;
  logic                                 short_miss;

  function automatic logic short_line(input tag_entry_t entry);
    return (entry.count < COUNT_WIDTH'(LINE_UOPS)) &&
        (entry.end_halfword < END_WIDTH'(WINDOW_HALFWORDS));
  endfunction

  assign window_u2 = lookup_request_u2.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign next_window_u2 = window_u2 + 1'b1;
  assign base_u2 = {window_u2, {WINDOW_OFFSET_WIDTH{1'b0}}};
  assign block_end_u2 = HALFWORD_SPAN_WIDTH'((lookup_request_u2.block.end_pc - base_u2) >> 1);
  assign result_end_u2 = HALFWORD_SPAN_WIDTH'((ucache_fetch_result.end_pc - base_u2) >> 1);

  always_comb begin
    first_line_ways = '0;
    second_line_ways = '0;
    first_line = '0;
    second_line = '0;
    first_line_way = '0;
    second_line_way = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      first_line_ways[way] = entry_present_q[way] &&
          entry_tags_q[way].high == window_u2[WINDOW_WIDTH_BITS-1:UOP_CACHE_SET_WIDTH] &&
          entry_tags_q[way].offset == ucache_fetch_result.lookup_pc[WINDOW_OFFSET_WIDTH-1:1];
      if (first_line_ways[way]) begin
        first_line = entry_tags_q[way];
        first_line_way = UOP_CACHE_WAY_WIDTH'(way);
      end
    end

    // Continue in the next window's set at offset 0, or 1 behind a straddler, else in this set
    second_next = first_line.end_halfword >= END_WIDTH'(WINDOW_HALFWORDS);
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (second_next) begin
        second_line_ways[way] = next_present_q[way] &&
            next_tags_q[way].high == next_window_u2[WINDOW_WIDTH_BITS-1:UOP_CACHE_SET_WIDTH] &&
            next_tags_q[way].offset ==
            HALFWORD_INDEX_WIDTH'(first_line.end_halfword - END_WIDTH'(WINDOW_HALFWORDS));
      end else begin
        second_line_ways[way] = entry_present_q[way] &&
            entry_tags_q[way].high == window_u2[WINDOW_WIDTH_BITS-1:UOP_CACHE_SET_WIDTH] &&
            entry_tags_q[way].offset == first_line.end_halfword[HALFWORD_INDEX_WIDTH-1:0];
      end
      if (second_line_ways[way]) begin
        second_line = second_next ? next_tags_q[way] : entry_tags_q[way];
        second_line_way = UOP_CACHE_WAY_WIDTH'(way);
      end
    end
  end

  assign lines_known = lookup_valid_u2 && $onehot(first_line_ways) && $onehot0(second_line_ways);
  assign first_end = HALFWORD_SPAN_WIDTH'(first_line.end_halfword);
  assign second_end = HALFWORD_SPAN_WIDTH'(second_line.end_halfword) +
      (second_next ? HALFWORD_SPAN_WIDTH'(WINDOW_HALFWORDS) : '0);
  assign first_end_pc = base_u2 + PC_WIDTH'({first_line.end_halfword, 1'b0});

  // Leave a short second line in the first line's window unread. Two lines in one data bank read
  // only the first.
  assign second_apart = (second_line_ways != '0) && (first_line_way[0] != second_line_way[0]);
  assign second_unread = second_apart && !second_next && short_line(second_line) &&
      (second_end < block_end_u2);
  assign second_read = second_apart && !second_unread;

  // Miss at a short first line whose lines stop before the block end, or at a short second line
  // in the next window that stops before it
  assign short_miss = (short_line(first_line) &&
                       ((second_read ? second_end : first_end) < block_end_u2)) ||
      (second_read && second_next && short_line(second_line) && (second_end < block_end_u2));

  a_short_line_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_result_valid && lines_known && short_miss |-> !ucache_fetch_result.hit);

  a_short_second_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_result_valid && ucache_fetch_result.hit && lines_known && second_unread |->
      ucache_fetch_result.end_pc == first_end_pc);

  c_short_line_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_result_valid && lines_known && short_miss);

  c_short_second_unread :
  cover property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_result_valid && ucache_fetch_result.hit && lines_known && second_unread);

  // Marks for misses at short lines
  // Every result taken on the result port writes the mark of its own FTQ entry, which the order
  // queue gives from the lookup port. A short first line marks the result's entry PC, and a short
  // second line in the next window marks its entry PC, the next window's base or base+2 behind a
  // straddling first line. Both hold the first line's bank, which only the second line avoids. A
  // lookup whose entry set holds two matching lines is not judged.
  typedef struct packed {
    logic [WINDOW_OFFSET_WIDTH:1] pc;
    logic                         second;
    logic                         bank;
  } short_mark_t;

  short_mark_t [FTQ_DEPTH-1:0] short_marks;
  logic                        mark_cleared;
  logic                        mark_written;
  logic [ FTQ_INDEX_WIDTH-1:0] mark_index;
  logic                        short_first_miss;
  logic                        short_second_miss;
  logic                        short_expected;
  logic                        short_ruled_out;
  logic [        PC_WIDTH-1:0] short_first_pc;
  logic [        PC_WIDTH-1:0] short_second_pc;

  assign short_marks = short_mark;
  assign mark_cleared = squash.valid || be_ucache_flush_valid;
  assign mark_written = ucache_fetch_result_valid && fetch_ucache_result_ready && !mark_cleared;
  assign mark_index = order_index_q[0];

  assign short_first_miss = short_line(first_line) &&
      ((second_read ? second_end : first_end) < block_end_u2);
  assign short_second_miss = !short_first_miss && second_read && second_next &&
      short_line(second_line) && (second_end < block_end_u2);
  assign short_expected = lines_known && (short_first_miss || short_second_miss);
  assign short_ruled_out = lookup_valid_u2 && (first_line_ways == '0 ||
      (lines_known && !short_first_miss && !short_second_miss));
  assign short_first_pc = {window_u2, ucache_fetch_result.lookup_pc[WINDOW_OFFSET_WIDTH-1:1], 1'b0};
  assign short_second_pc = {
    next_window_u2,
    HALFWORD_INDEX_WIDTH'(first_line.end_halfword - END_WIDTH'(WINDOW_HALFWORDS)),
    1'b0
  };

  a_short_first_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_written && short_expected && short_first_miss |=>
      short_mark_valid[$past(mark_index)] &&
      short_marks[$past(mark_index)].pc == $past(short_first_pc[WINDOW_OFFSET_WIDTH:1]) &&
      !short_marks[$past(mark_index)].second &&
      short_marks[$past(mark_index)].bank == $past(first_line_way[0]));

  a_short_second_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_written && short_expected && short_second_miss |=>
      short_mark_valid[$past(mark_index)] &&
      short_marks[$past(mark_index)].pc == $past(short_second_pc[WINDOW_OFFSET_WIDTH:1]) &&
      short_marks[$past(mark_index)].second &&
      short_marks[$past(mark_index)].bank == $past(first_line_way[0]));

  a_short_mark_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_written && short_ruled_out |=> !short_mark_valid[$past(mark_index)]);

  a_short_marks_squashed :
  assert property (@(posedge clk) disable iff (!rst_n) mark_cleared |=> short_mark_valid == '0);

  // Marks of the entries that no result wrote hold
  logic                        marks_previous_valid_q;
  logic [       FTQ_DEPTH-1:0] marks_untouched_q;
  logic [       FTQ_DEPTH-1:0] short_mark_valid_q;
  short_mark_t [FTQ_DEPTH-1:0] short_marks_q;
  logic                        marks_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_previous_valid_q <= 1'b0;
    end else begin
      marks_previous_valid_q <= !mark_cleared;
    end
  end

  always_ff @(posedge clk) begin
    marks_untouched_q <= '1;
    if (ucache_fetch_result_valid && fetch_ucache_result_ready) marks_untouched_q[mark_index] <= 1'b0;
    short_mark_valid_q <= short_mark_valid;
    short_marks_q      <= short_marks;
  end

  always_comb begin
    marks_held = 1'b1;
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      if (marks_untouched_q[entry] && (short_mark_valid[entry] != short_mark_valid_q[entry] ||
          (short_mark_valid[entry] && short_marks[entry] != short_marks_q[entry]))) begin
        marks_held = 1'b0;
      end
    end
  end

  a_short_marks_held :
  assert property (@(posedge clk) disable iff (!rst_n) marks_previous_valid_q |-> marks_held);

  c_short_first_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
    mark_written && short_expected && short_first_miss);

  c_short_second_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
    mark_written && short_expected && short_second_miss);

  c_short_mark_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
    mark_written && short_ruled_out && short_mark_valid[mark_index]);

  // Predecessors of a fill line: the stop of the last hit taken on the result port that ended
  // before its block end, with the bank of the last line it used, and the previous line written
  logic                stop_taken;
  logic                stop_second_used;
  logic                stop_valid_q;
  logic [PC_WIDTH-1:0] stop_end_pc_q;
  logic                stop_bank_q;
  logic                stop_bank_known_q;

  assign stop_taken = ucache_fetch_result_valid && fetch_ucache_result_ready &&
      ucache_fetch_result.hit && !ucache_fetch_result.block_done;
  assign stop_second_used = result_end_u2 > first_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_valid_q <= 1'b0;
    end else if (be_ucache_flush_valid) begin
      stop_valid_q <= 1'b0;
    end else if (stop_taken) begin
      stop_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stop_taken) begin
      stop_end_pc_q     <= ucache_fetch_result.end_pc;
      stop_bank_q       <= stop_second_used ? second_line_way[0] : first_line_way[0];
      stop_bank_known_q <= lines_known && (!stop_second_used || second_read);
    end
  end

  // Line at the fill head, with its entry and end PCs
  logic [WINDOW_WIDTH_BITS-1:0] fill_window;
  logic [         PC_WIDTH-1:0] fill_pc;
  logic [         PC_WIDTH-1:0] fill_end_pc;

  assign fill_window = {fill_entry.high, fill_write_set};
  assign fill_pc = {fill_window, fill_entry.offset, 1'b0};
  assign fill_end_pc = {fill_window, {WINDOW_OFFSET_WIDTH{1'b0}}} +
      PC_WIDTH'({fill_entry.end_halfword, 1'b0});

  // Previous line written, or skipped with the bank of the way that holds it
  logic                written_valid_q;
  logic [PC_WIDTH-1:0] written_end_pc_q;
  logic                written_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid_q <= 1'b0;
    end else if (be_ucache_flush_valid) begin
      written_valid_q <= 1'b0;
    end else if (fill_write || fill_skip) begin
      written_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_write || fill_skip) begin
      written_end_pc_q <= fill_end_pc;
      written_bank_q   <= fill_write ? fill_write_way[0] : skip_way[0];
    end
  end

  // Banks that the head must avoid, judged in its compare cycle. A marked line avoids its own
  // stop's bank, which a later stop cannot change. When the predecessors name both banks, or the
  // bank of the stop is not known, no bank is judged.
  logic [DATA_BANKS-1:0] avoid_banks;
  logic                  avoid_judged;
  logic [DATA_BANKS-1:0] avoid_banks_q;
  logic                  avoid_judged_q;
  logic [DATA_BANKS-1:0] compared_avoid_banks;
  logic                  compared_avoid_judged;

  always_comb begin
    avoid_banks  = '0;
    avoid_judged = 1'b1;
    if (written_valid_q && written_end_pc_q == fill_pc) avoid_banks[written_bank_q] = 1'b1;
    if (fill_head_wanted) begin
      avoid_banks[fill_head_want_bank] = 1'b1;
    end else if (stop_valid_q && stop_end_pc_q == fill_pc) begin
      if (stop_bank_known_q) avoid_banks[stop_bank_q] = 1'b1;
      else avoid_judged = 1'b0;
    end
    if (avoid_banks == '1) avoid_judged = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (fill_compare) begin
      avoid_banks_q  <= avoid_banks;
      avoid_judged_q <= avoid_judged;
    end
  end

  assign compared_avoid_banks  = fill_compare ? avoid_banks : avoid_banks_q;
  assign compared_avoid_judged = fill_compare ? avoid_judged : avoid_judged_q;

  // A line that must move out of a bank is never skipped there, and never written there
  a_fill_skip_not_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_skip && skip_found && avoid_judged |-> (skip_ways & ~bank_ways(avoid_banks)) != '0);

  a_fill_bank_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_write && compared_avoid_judged |-> !compared_avoid_banks[fill_write_way[0]]);

  c_fill_skip_beside_predecessor :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_skip && avoid_judged && (avoid_banks != '0));

  c_fill_move :
  cover property (@(posedge clk) disable iff (!rst_n) fill_write && fill_write_move);

  // Lines cut from the uops the fill takes
  // A line ends after 6 uops, after the window's last instruction, after a predicted-taken block
  // end and before a uop that does not follow it sequentially. A trap uop, a refetch lane or a
  // segment_end_only lane ends the line and is never cached. A line is wanted when, in the cycle
  // it opens, its entry PC equals the stop mark or its uop's FTQ entry holds a short-line mark
  // with the same PC bits 5:1. The stop mark's bank wins when both want it. A line cut before a
  // uop that is never cached loses the flag, and a squash or a flush drops the open line.
  localparam int unsigned CLOSED_MAX = DECODE_WIDTH + 1;

  typedef struct packed {
    logic [PC_WIDTH-1:0]    pc;
    logic [END_WIDTH-1:0]   end_halfword;
    logic [COUNT_WIDTH-1:0] count;
    logic                   wanted;
    logic                   avoid;
    logic                   bank;
    logic                   short_only;
  } cut_line_t;

  logic                       open_valid_q;
  cut_line_t                  open_line_q;
  logic      [  PC_WIDTH-1:0] open_next_pc_q;
  logic                       cut_valid;
  cut_line_t                  cut_line;
  logic      [  PC_WIDTH-1:0] cut_next_pc;
  logic      [CLOSED_MAX-1:0] closed_valid;
  cut_line_t [CLOSED_MAX-1:0] closed_lines;
  logic                       cut_lost;
  logic                       cut_both;

  always_comb begin
    uop_t                 uop;
    logic                 cached;
    logic [END_WIDTH-1:0] uop_end;
    logic                 stop_wanted;
    logic                 short_wanted;
    int unsigned          closed_count;

    cut_valid    = open_valid_q;
    cut_line     = open_line_q;
    cut_next_pc  = open_next_pc_q;
    closed_valid = '0;
    closed_lines = '0;
    closed_count = 0;
    cut_lost     = 1'b0;
    cut_both     = 1'b0;
    stop_wanted  = 1'b0;
    short_wanted = 1'b0;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      uop = fill_uop[lane].uop;
      cached = !uop.trap && !fill_uop[lane].refetch && !fill_uop[lane].segment_end_only;
      uop_end = END_WIDTH'(uop.pc[WINDOW_OFFSET_WIDTH-1:1]) +
          (uop.compressed ? END_WIDTH'(1) : END_WIDTH'(2));
      if (fill_valid[lane]) begin
        // Close the open line before a uop that does not continue it
        if (cut_valid && !(cached && uop.pc == cut_next_pc)) begin
          if (!cached && cut_line.wanted) begin
            cut_line.wanted = 1'b0;
            cut_lost = 1'b1;
          end
          closed_valid[closed_count] = 1'b1;
          closed_lines[closed_count] = cut_line;
          closed_count++;
          cut_valid = 1'b0;
        end

        // Open a line or add to it, and close it at its end
        if (cached) begin
          if (!cut_valid) begin
            cut_valid = 1'b1;
            cut_line = '0;
            cut_line.pc = uop.pc;
            stop_wanted = stop_mark_valid && (uop.pc == stop_mark_pc);
            short_wanted = short_mark_valid[uop.ftq_index] &&
                (uop.pc[WINDOW_OFFSET_WIDTH:1] == short_marks[uop.ftq_index].pc);
            cut_line.wanted = stop_wanted || short_wanted;
            cut_line.avoid = stop_wanted || (short_wanted && short_marks[uop.ftq_index].second);
            cut_line.bank = stop_wanted ? stop_mark_bank : short_marks[uop.ftq_index].bank;
            cut_line.short_only = short_wanted && !stop_wanted;
            if (stop_wanted && short_wanted) cut_both = 1'b1;
          end
          cut_line.count = cut_line.count + 1'b1;
          cut_line.end_halfword = uop_end;
          cut_next_pc = uop.pc + (uop.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4));
          if (cut_line.count == COUNT_WIDTH'(LINE_UOPS) ||
              uop_end >= END_WIDTH'(WINDOW_HALFWORDS) || (uop.last_in_block && uop.pred_taken)) begin
            closed_valid[closed_count] = 1'b1;
            closed_lines[closed_count] = cut_line;
            closed_count++;
            cut_valid = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
    end else if (squash.valid || be_ucache_flush_valid) begin
      open_valid_q <= 1'b0;
    end else begin
      open_valid_q <= cut_valid;
    end
  end

  always_ff @(posedge clk) begin
    open_line_q    <= cut_line;
    open_next_pc_q <= cut_next_pc;
  end

  // First line closed, first wanted line closed, and whether a line closed ahead of that one
  logic      closed_found;
  cut_line_t closed_first;
  logic      wanted_found;
  cut_line_t wanted_first;
  logic      closed_before_wanted;

  always_comb begin
    closed_found = 1'b0;
    closed_first = '0;
    wanted_found = 1'b0;
    wanted_first = '0;
    closed_before_wanted = 1'b0;
    for (int unsigned index = 0; index < CLOSED_MAX; index++) begin
      if (closed_valid[index] && !closed_found) begin
        closed_found = 1'b1;
        closed_first = closed_lines[index];
      end
      if (closed_valid[index] && closed_lines[index].wanted && !wanted_found) begin
        wanted_found = 1'b1;
        wanted_first = closed_lines[index];
        closed_before_wanted = index != 0;
      end
    end
  end

  // Push the first wanted line closed in the cycle, with its mark, else the first line closed
  a_fill_push_wanted :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_push && wanted_found |->
      fill_push_pc == wanted_first.pc && fill_push_end == wanted_first.end_halfword &&
      fill_push_count == wanted_first.count && fill_push_wanted &&
      fill_push_avoid == wanted_first.avoid &&
      (!wanted_first.avoid || fill_push_bank == wanted_first.bank));

  a_fill_push_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_push && !wanted_found |->
      closed_found && fill_push_pc == closed_first.pc &&
      fill_push_end == closed_first.end_halfword && fill_push_count == closed_first.count &&
      !fill_push_wanted);

  c_fill_push_wanted_behind_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_push && wanted_found && closed_before_wanted);

  c_fill_push_short_wanted :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_push && wanted_found && wanted_first.short_only);

  c_fill_push_short_avoid :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_push && wanted_found && wanted_first.short_only && wanted_first.avoid);

  c_fill_wanted_cut_lost :
  cover property (@(posedge clk) disable iff (!rst_n) cut_lost);

  c_fill_wanted_by_both :
  cover property (@(posedge clk) disable iff (!rst_n) cut_both);

  // The hint of a line at the next window base is known with every result
  a_next_base_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_result_valid |-> !$isunknown(ucache_fetch_result.next_base_line));

  // A move writes the other bank than its copy's, with no lookup in flight, and clears the copy
  logic [LINE_INDEX_WIDTH-1:0] moved_line;
  assign moved_line = {fill_write_set, fill_old_way};

  a_move_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_write && fill_write_move |-> fill_old_way[0] != fill_write_way[0] && !lookup_read_busy);

  a_move_clears_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_write && fill_write_move |=> !line_valid_a[$past(
      moved_line
  )] && !line_valid_b[$past(
      moved_line
  )]);

  // Detected errors: tag errors on port 0, line errors on port 1, each line once, entry set first
  a_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (error_lines_u2 != '0) |=> error_reported && (reported_lines == $past(
      error_lines_u2
  )) && ucache_safety_report[0].error.index == kh_safety_pkg::ERROR_INDEX_WIDTH'($past(
      check_set
  )) && ucache_safety_report[1].error.index == kh_safety_pkg::ERROR_INDEX_WIDTH'($past(
      check_set
  )));

  a_error_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_safety_report[0].error.detected == kh_safety_pkg::ERROR_UNITS'($past(
      tag_error_lines_u2
  )) && ucache_safety_report[1].error.detected == kh_safety_pkg::ERROR_UNITS'($past(
      line_error_lines_u2
  )) && ucache_safety_report[0].error.valid == ($past(
      tag_error_lines_u2
  ) != '0) && ucache_safety_report[1].error.valid == ($past(
      line_error_lines_u2
  ) != '0) && (tag_error_lines_u2 & line_error_lines_u2) == '0 &&
      (tag_error_lines_u2 | line_error_lines_u2) == error_lines_u2 && ucache_safety_report[
      0].error.corrected == '0 && ucache_safety_report[1].error.corrected == '0);

  a_error_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_reported |=> detected_error_count == $past(
      detected_error_count
  ) + PERF_COUNTER_WIDTH'($countones(
      $past(reported_lines)
  )));

  a_count_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !error_reported |=> $stable(
      detected_error_count
  ));

  // Loop signals sampled through vectors
  // The loops below take $past of these vectors, not of their own signals, because Verilator 5.052
  // samples a loop-local signal in the loop's first iteration (dv/verilator_cases).
  logic [kh_safety_pkg::UOP_CACHE_ARRAYS-1:0] take_reads;
  logic [2*WAYS-1:0][LINE_INDEX_WIDTH-1:0] error_line_index;

  // Maintenance: writes and reads only, taken only while the cache uses no array
  for (genvar array = 0; array < kh_safety_pkg::UOP_CACHE_ARRAYS; array++) begin : g_maint
    logic take_read;
    assign take_reads[array] = take_read;
    assign take_read = safety_ucache_maint[array].request_valid &&
        ucache_safety_report[array].request_ready &&
        safety_ucache_maint[array].request.op == kh_safety_pkg::MAINT_READ;

    a_ready_ops :
    assert property (@(posedge clk) disable iff (!rst_n)
      ucache_safety_report[array].request_ready |->
        safety_ucache_maint[array].request.op inside {kh_safety_pkg::MAINT_READ,
                                                      kh_safety_pkg::MAINT_WRITE} &&
        safety_ucache_maint[array].offline.valid && !lookup_read_busy);

    a_read_response :
    assert property (@(posedge clk) disable iff (!rst_n)
      take_read |-> ##2 ucache_safety_report[array].response_valid &&
        ucache_safety_report[array].response.op == kh_safety_pkg::MAINT_READ &&
        ucache_safety_report[array].response.row == $past(
        safety_ucache_maint[array].request.row, 2
    ) && ucache_safety_report[array].response.bank == $past(
        safety_ucache_maint[array].request.bank, 2
    ));

    a_response_from_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      ucache_safety_report[array].response_valid |-> $past(
        take_reads[array], 2
    ));

    a_offline_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      ucache_safety_report[array].offline_ready |->
        safety_ucache_maint[array].offline.valid && !lookup_read_busy);
  end

  // Offline arrays: no lookup or fill uses an array, and the lines of the rows under test are clear
  a_offline_no_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    offline |-> !tag_read_u0 && data_read_u1 == '0 && !fill_tag_read && !fill_write);

  logic [LINES-1:0] slice_lines;

  always_comb begin
    slice_lines = '0;
    for (int unsigned line = 0; line < LINES; line++) begin
      // Line index is {set, way}: set bit 0 is line bit 3, set bit 4 line bit 7, way bit 0 line bit 0
      if (safety_ucache_maint[0].offline.valid &&
          line[UOP_CACHE_WAY_WIDTH] == safety_ucache_maint[0].offline.bank[0]) begin
        slice_lines[line] = 1'b1;
      end
      if (safety_ucache_maint[1].offline.valid &&
          line[0] == safety_ucache_maint[1].offline.bank[0] &&
          line[LINE_INDEX_WIDTH-1] == safety_ucache_maint[1].offline.slice[0]) begin
        slice_lines[line] = 1'b1;
      end
    end
  end

  a_slice_lines_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_lines != '0 |=> ((line_valid_a | line_valid_b) & $past(
      slice_lines
  )) == '0);

  for (genvar way = 0; way < 2 * WAYS; way++) begin : g_error_line
    logic [UOP_CACHE_SET_WIDTH-1:0] set;
    logic [   LINE_INDEX_WIDTH-1:0] line;
    assign set = check_set + UOP_CACHE_SET_WIDTH'(way / WAYS);
    assign line = {set, UOP_CACHE_WAY_WIDTH'(way % WAYS)};
    assign error_line_index[way] = line;

    a_error_clears_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      error_lines_u2[way] |=> !line_valid_a[$past(
        error_line_index[way]
    )] && !line_valid_b[$past(
        error_line_index[way]
    )]);
  end

  // The result stage takes the window after a lane's window from next_window and adds one to it
  a_next_window_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid_u2 |-> lookup_request_u2.next_window ==
      WINDOW_WIDTH_BITS'(lookup_request_u2.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1));

  // Result as the cut of the U2 lanes at the block end
  // The block end is checked against the block start as the router checks it: an end outside the
  // 32 bytes after the start is replaced by the end of the start window. The uops before that end
  // are delivered, the result hits when the first lane is delivered and the enable is high and
  // the block has no target fault, end_pc follows the last delivered uop, and block_done is set
  // when end_pc reaches the block end. A miss reports its lookup PC and no block end.
  typedef struct packed {
    logic                hit;
    logic [PC_WIDTH-1:0] end_pc;
    logic                block_done;
  } cut_result_t;

  function automatic cut_result_t cut_of(input logic [LANES-1:0] lane_open,
                                         input decode_uop_t [LANES-1:0] lane_uop,
                                         input logic enable, input logic [PC_WIDTH-1:0] start_pc,
                                         input ftq_block_t block);
    cut_result_t       cut;
    logic [PC_WIDTH:0] block_end;
    logic [LANES-1:0]  delivered;

    // Check the end against the start
    if (({1'b0, block.end_pc} > {1'b0, start_pc}) &&
        ({1'b0, block.end_pc} <= {1'b0, start_pc} + (PC_WIDTH + 1)'(WINDOW_BYTES))) begin
      block_end = {1'b0, block.end_pc};
    end else begin
      block_end = {1'b0, window_base(start_pc)} + (PC_WIDTH + 1)'(WINDOW_BYTES);
    end

    // Deliver the uops before the end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      delivered[lane] = lane_open[lane] && ({1'b0, lane_uop[lane].uop.pc} < block_end);
    end
    cut.hit = enable && delivered[0] && (block.target_fault == TARGET_FAULT_NONE);
    cut.end_pc = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (delivered[lane]) begin
        cut.end_pc = lane_uop[lane].uop.pc +
            (lane_uop[lane].uop.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4));
      end
    end
    cut.block_done = {1'b0, cut.end_pc} >= block_end;
    return cut;
  endfunction

  function automatic logic result_is_cut(input uop_cache_result_t result, input cut_result_t cut);
    if (!cut.hit) return !result.hit && (result.end_pc == result.lookup_pc) && !result.block_done;
    return result.hit && (result.end_pc == cut.end_pc) && (result.block_done == cut.block_done);
  endfunction

  cut_result_t early_cut;
  cut_result_t lookup_cut;

  assign early_cut = cut_of(result_lane_open, result_lane_uop, result_enable,
                            fetch_ucache_early_block.pc, fetch_ucache_early_block.block);
  assign lookup_cut = cut_of(result_lane_open, result_lane_uop, result_enable,
                             lookup_request_u2.pc, lookup_request_u2.block);

  // An early result routed with a block that starts in the lookup's window is that block's cut.
  // A block that starts in another window is never taken from the cache, because its start
  // differs from lookup_pc, and its lanes count from another window base.
  a_early_result_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_early_ready && fetch_ucache_early_take &&
      (fetch_ucache_early_block.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] ==
       lookup_request_u2.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH]) |->
      result_is_cut(ucache_fetch_result, early_cut));

  a_result_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    ucache_fetch_result_valid |-> result_is_cut(ucache_fetch_result, lookup_cut));

  // The early result is offered from the second U2 cycle on. No block reaches the router while an
  // early lookup is in its first U2 cycle, so the router never routes without it for that reason.
  a_early_block_after_first_u2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid_u2 && lookup_early_u2 && !lookup_checked_u2 && !squash.valid |->
      !fetch_ucache_early_take && !fetch_ucache_early_drop);

  // The result stage selects among the block ends inside two windows
  a_lookup_end_in_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid_u2 && !lookup_early_u2 |->
      lookup_request_u2.block_end < BLOCK_END_WIDTH'(2 * WINDOW_HALFWORDS));

endmodule
