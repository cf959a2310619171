// Test-plan cover points

// A cover property with its own hit count, printed at the end of the run in both simulators
`define KH_COVER_POINT(NAME, EXPRESSION) \
  longint unsigned NAME``_hits = 0; \
  NAME : cover property (@(posedge clk) disable iff (!rst_n) EXPRESSION) NAME``_hits++; \
  final $display("cover point: %m.%s %0d", `"NAME`", NAME``_hits);

module kh_cover_points
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rename and back end
    input logic [RENAME_WIDTH-1:0] ifu_rename_valid,
    input logic                    rename_ifu_ready,
    input logic                    be_ifu_redirect_valid,
    input logic                    be_ifu_redirect_cache_flush,

    // Delivered uops by path
    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count,
    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count,

    // Queue occupancy
    input logic [FTQ_INDEX_WIDTH:0] ftq_occupied_count,
    input logic                     ftq_bpu_ready,
    input logic                     delivery_queue_full,

    // Aligner input, joined to a held straddler
    input logic          fetch_align_valid,
    input fetch_window_t fetch_align_window,
    input logic          align_join,
    input logic          align_held_retried,

    // Micro-op cache fill in progress
    input logic ucache_fill_busy,

    // Fill queue push and wanted-line replacement
    input logic       ucache_fill_push,
    input logic       ucache_fill_tail_replace,
    input logic [1:0] ucache_fill_queue_keep,

    // Decode segment routed
    input logic fetch_segment_push,
    input logic fetch_segment_cache_follows,

    // BTB ways read in P1
    input btb_way_t [BTB_READ_WAYS-1:0] btb_bpu_ways_p1,
    input logic     [BTB_READ_WAYS-1:0] btb_parity_error_p1,
    input logic     [BTB_READ_WAYS-1:0] btb_syndrome_error_p1,

    // BTB lookup sets in offline rows
    input logic                     btb_lookup_valid_p0,
    input logic [BTB_READ_SETS-1:0] btb_lookup_offline_p0,

    // Block recorded with a BTB set known only because its row was offline
    input logic btb_offline_recorded,

    // Return-stack repair
    input logic bpu_ras_repair_valid,

    // Safety controller
    input logic              safety_entry_start,
    input logic              safety_cause_request,
    input logic              safety_cause_pin,
    input logic              safety_cause_bist,
    input logic              safety_cause_limit,
    input logic              safety_cause_retire,
    input logic [ARRAYS-1:0] safety_corrected_arrays,
    input logic [ARRAYS-1:0] safety_detected_arrays,

    // BIST outcomes
    input logic bist_slice_valid,
    input logic bist_transient_valid,
    input logic bist_fault_valid,
    input logic bist_fault_retire,
    input logic bist_retire_refused,
    input logic bist_pass_start,
    input logic bist_pass_end
);

  localparam logic [FTQ_INDEX_WIDTH:0] FTQ_ALL_ENTRIES = (FTQ_INDEX_WIDTH + 1)'(FTQ_DEPTH);

  // Track the last path and the edges the covers need
  logic [PERF_COUNTER_WIDTH-1:0] decode_count_q;
  logic [PERF_COUNTER_WIDTH-1:0] cache_count_q;
  logic                          last_path_cache_q;
  logic                          bist_slice_valid_q;
  logic                          ras_repair_q;
  logic                          pass_dirty_q;
  logic                          decode_delivered;
  logic                          cache_delivered;
  logic                          slice_start;
  logic                          btb_double_hit_p1;

  assign decode_delivered = deliver_regs_decode_count != decode_count_q;
  assign cache_delivered  = deliver_regs_cache_count != cache_count_q;
  assign slice_start      = bist_slice_valid && !bist_slice_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_count_q     <= '0;
      cache_count_q      <= '0;
      last_path_cache_q  <= 1'b0;
      bist_slice_valid_q <= 1'b0;
      ras_repair_q       <= 1'b0;
      pass_dirty_q       <= 1'b0;
    end else begin
      decode_count_q     <= deliver_regs_decode_count;
      cache_count_q      <= deliver_regs_cache_count;
      bist_slice_valid_q <= bist_slice_valid;
      ras_repair_q       <= bpu_ras_repair_valid;
      if (decode_delivered && !cache_delivered) last_path_cache_q <= 1'b0;
      else if (cache_delivered && !decode_delivered) last_path_cache_q <= 1'b1;
      if (bist_pass_start) pass_dirty_q <= 1'b0;
      else if (bist_transient_valid || bist_fault_valid) pass_dirty_q <= 1'b1;
    end
  end

  // Hit on a way whose SECDED check finds two flipped bits
  always_comb begin
    btb_double_hit_p1 = 1'b0;
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      if (btb_bpu_ways_p1[way].hit && btb_syndrome_error_p1[way] && !btb_parity_error_p1[way]) begin
        btb_double_hit_p1 = 1'b1;
      end
    end
  end

  // Mission corner cases
  `KH_COVER_POINT(c_straddle_second_half_uncorrectable,
      fetch_align_valid && align_join && fetch_align_window.chunk_status[0] == L1I_UNCORRECTABLE)

  `KH_COVER_POINT(c_straddle_refetched,
      fetch_align_valid && align_join && align_held_retried)

  `KH_COVER_POINT(c_redirect_at_slice_start,
      be_ifu_redirect_valid && slice_start)

  `KH_COVER_POINT(c_fence_during_fill,
      be_ifu_redirect_valid && be_ifu_redirect_cache_flush && ucache_fill_busy)

  `KH_COVER_POINT(c_fill_tail_replace,
      ucache_fill_push && ucache_fill_tail_replace && &ucache_fill_queue_keep)

  `KH_COVER_POINT(c_cache_follows_marked,
      fetch_segment_push && fetch_segment_cache_follows)

  `KH_COVER_POINT(c_btb_hit_double_error,
      btb_double_hit_p1)

  // BTB lookup sets lost to an offline row, and a block that records such a set as empty
  `KH_COVER_POINT(c_btb_set_a_lost_offline,
      btb_lookup_valid_p0 && btb_lookup_offline_p0[0])

  `KH_COVER_POINT(c_btb_set_b_lost_offline,
      btb_lookup_valid_p0 && btb_lookup_offline_p0[1])

  `KH_COVER_POINT(c_btb_offline_set_recorded,
      btb_offline_recorded)

  `KH_COVER_POINT(c_safe_entry_ras_repair,
      safety_entry_start && (bpu_ras_repair_valid || ras_repair_q))

  // Safe-state causes
  `KH_COVER_POINT(c_safe_cause_request,
      safety_entry_start && safety_cause_request)

  `KH_COVER_POINT(c_safe_cause_pin,
      safety_entry_start && safety_cause_pin)

  `KH_COVER_POINT(c_safe_cause_bist,
      safety_entry_start && safety_cause_bist)

  `KH_COVER_POINT(c_safe_cause_error_limit,
      safety_entry_start && safety_cause_limit)

  `KH_COVER_POINT(c_safe_cause_retire_limit,
      safety_entry_start && safety_cause_retire)

  // Upsets by array and severity; only the BTB corrects
  `KH_COVER_POINT(c_upset_btb_corrected,
      safety_corrected_arrays[ARRAY_BTB])

  for (genvar array = 0; array < ARRAYS; array++) begin : g_array
    `KH_COVER_POINT(c_upset_detected,
        safety_detected_arrays[array])
  end

  // BIST outcomes
  `KH_COVER_POINT(c_bist_clean_pass,
      bist_pass_end && !pass_dirty_q && !bist_transient_valid && !bist_fault_valid)

  `KH_COVER_POINT(c_bist_transient,
      bist_transient_valid)

  `KH_COVER_POINT(c_bist_hard_fault_retired,
      bist_fault_valid && bist_fault_retire && !bist_retire_refused)

  `KH_COVER_POINT(c_bist_hard_fault_not_retired,
      bist_fault_valid && !bist_fault_retire)

  `KH_COVER_POINT(c_bist_retirement_refused,
      bist_fault_valid && bist_retire_refused)

  // Full queues
  `KH_COVER_POINT(c_ftq_full,
      !ftq_bpu_ready && ftq_occupied_count >= FTQ_ALL_ENTRIES - 1'b1)

  `KH_COVER_POINT(c_ftq_all_entries,
      ftq_occupied_count == FTQ_ALL_ENTRIES)

  `KH_COVER_POINT(c_delivery_queue_full,
      delivery_queue_full)

  // Path switches
  `KH_COVER_POINT(c_switch_to_cache,
      cache_delivered && !decode_delivered && !last_path_cache_q)

  `KH_COVER_POINT(c_switch_to_decode,
      decode_delivered && !cache_delivered && last_path_cache_q)

  // Rename backpressure on each lane count
  for (genvar lanes = 1; lanes <= RENAME_WIDTH; lanes++) begin : g_lanes
    `KH_COVER_POINT(c_rename_backpressure,
        !rename_ifu_ready && ifu_rename_valid == RENAME_WIDTH'((1 << lanes) - 1))
  end

endmodule

`undef KH_COVER_POINT
