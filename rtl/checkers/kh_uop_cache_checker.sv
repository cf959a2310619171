// Micro-op cache checker

module kh_uop_cache_checker
  import kh_pkg::*;
  import kh_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input squash_t ftq_squash,
    input logic    be_ucache_flush_valid,

    input logic              fetch_ucache_lookup_valid,
    input uop_cache_lookup_t fetch_ucache_lookup,
    input logic              ucache_fetch_lookup_ready,
    input logic              ucache_fetch_result_valid,
    input uop_cache_result_t ucache_fetch_result,
    input logic              fetch_ucache_result_ready,
    input logic              fetch_ucache_result_accept,
    input logic              ftq_ucache_early_valid,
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

    // Lookup held in U2
    input logic            lookup_valid_u2,
    input lookup_request_t lookup_request_u2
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

  assign lookup_taken = fetch_ucache_lookup_valid && ucache_fetch_lookup_ready && !ftq_squash.valid;
  assign result_taken = ucache_fetch_result_valid && fetch_ucache_result_ready && !ftq_squash.valid;
  assign early_taken = ucache_fetch_early_ready && fetch_ucache_early_take && !ftq_squash.valid;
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
    ucache_fetch_result_valid && !fetch_ucache_result_ready && !ftq_squash.valid |=>
      ucache_fetch_result_valid && $stable(
      ucache_fetch_result
  ));

  a_uops_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ucache_deliver_valid != '0) && !deliver_ucache_ready && !ftq_squash.valid |=>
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
      (ucache_deliver_valid != '0) && !deliver_ucache_ready && !ftq_squash.valid
  ));

  a_squash_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_squash.valid |=> (ucache_deliver_valid == '0) && !ucache_fetch_result_valid);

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
  logic [$clog2(IN_FLIGHT+1)-1:0]                        order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else if (ftq_squash.valid) begin
      order_count_q <= '0;
    end else begin
      logic [          IN_FLIGHT-1:0][WINDOW_WIDTH_BITS-1:0] window_next;
      logic [$clog2(IN_FLIGHT+1)-1:0]                        count_next;
      window_next = order_window_q;
      count_next  = order_count_q;
      if (result_taken && count_next != 0) begin
        for (int unsigned entry = 0; entry + 1 < IN_FLIGHT; entry++) begin
          window_next[entry] = window_next[entry+1];
        end
        count_next = count_next - 1'b1;
      end
      if (lookup_taken && 32'(count_next) < IN_FLIGHT) begin
        window_next[count_next] = fetch_ucache_lookup.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
        count_next = count_next + 1'b1;
      end
      order_window_q <= window_next;
      order_count_q  <= count_next;
    end
  end

  // An early result answers the restart PC of the last squash, once, and never on the result port
  logic                early_asked_q;
  logic [PC_WIDTH-1:0] early_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_asked_q <= 1'b0;
    end else if (ftq_squash.valid) begin
      early_asked_q <= ftq_ucache_early_valid;
    end else if (early_taken || fetch_ucache_early_drop) begin
      early_asked_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ftq_squash.valid) begin
      early_target_q <= ftq_squash.target;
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
  logic skip_found;

  always_comb begin
    skip_found = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      tag_entry_t held;
      held = tag_entry_t'(tag_read_word[fill_write_set[0]][way][TAG_DATA_WIDTH-1:0]);
      if (line_valid_a[fill_write_set*WAYS+way] && line_valid_b[fill_write_set*WAYS+way] &&
          held.high == fill_entry.high && held.offset == fill_entry.offset &&
          held.end_halfword >= fill_entry.end_halfword) begin
        skip_found = 1'b1;
      end
    end
  end

  a_fill_skip_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_skip |-> fill_compare && !fill_write && skip_found);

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

endmodule
