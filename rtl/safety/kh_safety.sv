// Safety controller

module kh_safety
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB, straight to the register block
    input  logic                        apb_ifu_psel,
    input  logic                        apb_ifu_penable,
    input  logic                        apb_ifu_pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] apb_ifu_paddr,
    input  logic [  APB_DATA_WIDTH-1:0] apb_ifu_pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] apb_ifu_pstrb,
    input  logic [                 2:0] apb_ifu_pprot,
    output logic [  APB_DATA_WIDTH-1:0] ifu_apb_prdata,
    output logic                        ifu_apb_pready,
    output logic                        ifu_apb_pslverr,

    // Safety manager, the safe-state pin asynchronous
    input  logic         sm_ifu_safe_request_async,
    output logic         ifu_sm_fault_valid,
    input  logic         sm_ifu_fault_ready,
    output fault_event_t ifu_sm_fault,
    output logic         ifu_sm_fault_pending,
    output logic         ifu_sm_safe_state,

    // Arrays, indexed by array_id_e
    output array_maint_t  [ARRAYS-1:0] safety_array_maint,
    input  array_report_t [ARRAYS-1:0] array_safety_report,
    output retire_mask_t               safety_retired_ways,

    // Modes
    output logic          safety_bpu_enable,
    output logic          safety_bpu_hold_p0,
    output logic          safety_ucache_enable,
    output logic          safety_ucache_flush_valid,
    output logic          safety_safe_state,
    output logic          safety_ftq_restart_valid,
    input  resume_point_t deliver_safety_resume,

    // Delivered-uop counters for the registers
    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count,
    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count
);

  localparam int unsigned RETIRED_COUNT_WIDTH = $clog2(RETIRE_WAYS + 1);

  // Units each array reports, of which only the BTB's can be corrected
  function automatic logic [ERROR_UNITS-1:0] array_units(array_id_e array);
    case (array)
      ARRAY_BTB: return ERROR_UNITS'((1 << (2 * RETIRE_WAYS)) - 1);
      ARRAY_BIMODAL, ARRAY_TAGGED_1, ARRAY_TAGGED_2, ARRAY_TAGGED_3, ARRAY_TAGGED_4:
      return ERROR_UNITS'(2'b11);
      ARRAY_ITC: return ERROR_UNITS'(1'b1);
      ARRAY_UOP_TAG, ARRAY_UOP_LINE: return ERROR_UNITS'(16'hFFFF);
      default: return '1;
    endcase
  endfunction

  // Units set in a report
  function automatic logic [ERROR_INCREMENT_WIDTH-1:0] count_units(
      logic [ERROR_UNITS-1:0] unit_mask);
    logic [ERROR_INCREMENT_WIDTH-1:0] count;
    count = '0;
    for (int unsigned u = 0; u < ERROR_UNITS; u++) begin
      count = count + ERROR_INCREMENT_WIDTH'(unit_mask[u]);
    end
    return count;
  endfunction

  // A stored count plus this cycle's increment reaches a nonzero limit
  function automatic logic limit_reached(logic [ERROR_COUNT_WIDTH-1:0] count,
                                         logic [ERROR_INCREMENT_WIDTH-1:0] increment,
                                         logic [ERROR_COUNT_WIDTH-1:0] limit);
    logic [ERROR_COUNT_WIDTH:0] sum;
    sum = {1'b0, count} + (ERROR_COUNT_WIDTH + 1)'(increment);
    return increment != '0 && limit != '0 &&
        (sum[ERROR_COUNT_WIDTH] || sum[ERROR_COUNT_WIDTH-1:0] >= limit);
  endfunction

  // Sticky bits of every source at the severities of a mask
  function automatic fault_bits_t severity_bits(severity_mask_t severities);
    fault_bits_t bits;
    for (int unsigned b = 0; b < FAULT_BITS; b++) bits[b] = severities[b%SEVERITIES];
    return bits;
  endfunction

  // Synchronize the safe-state pin
  logic pin_request;

  kh_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_safe_request_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(sm_ifu_safe_request_async),
      .sync_out(pin_request)
  );

  // Register block and BIST
  regs_control_t control;
  regs_status_t  status;

  kh_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_ifu_psel             (apb_ifu_psel),
      .apb_ifu_penable          (apb_ifu_penable),
      .apb_ifu_pwrite           (apb_ifu_pwrite),
      .apb_ifu_paddr            (apb_ifu_paddr),
      .apb_ifu_pwdata           (apb_ifu_pwdata),
      .apb_ifu_pstrb            (apb_ifu_pstrb),
      .apb_ifu_pprot            (apb_ifu_pprot),
      .ifu_apb_prdata           (ifu_apb_prdata),
      .ifu_apb_pready           (ifu_apb_pready),
      .ifu_apb_pslverr          (ifu_apb_pslverr),
      .regs_safety_control      (control),
      .safety_regs_status       (status),
      .deliver_regs_decode_count(deliver_regs_decode_count),
      .deliver_regs_cache_count (deliver_regs_cache_count)
  );

  logic                                   safe_q;
  logic                                   new_pass_q;
  logic                                   bist_slice_clear;
  array_maint_t   [           ARRAYS-1:0] bist_maint;
  array_report_t  [           ARRAYS-1:0] bist_report;
  logic                                   bist_slice_valid;
  array_id_e                              bist_slice_array;
  maint_offline_t                         bist_slice;
  logic                                   bist_hold_p0;
  logic                                   bist_init_done;
  logic                                   bist_init_done_next;
  logic                                   bist_running;
  logic                                   bist_transient_valid;
  array_id_e                              bist_transient_array;
  logic                                   bist_fault_valid;
  bist_fault_t                            bist_fault;
  logic                                   bist_fault_retire;
  retire_mask_t                           bist_fault_way;
  logic                                   bist_retire_refused;
  logic                                   bist_late_valid;
  logic                                   bist_pass_start;
  logic                                   bist_pass_end;
  logic           [SLICE_INDEX_WIDTH-1:0] bist_slice_index;
  logic                                   bist_rerun;

  kh_bist u_bist (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .safety_bist_enable         (control.bist_enable),
      .safety_bist_safe_state     (safe_q),
      .safety_bist_new_pass       (new_pass_q),
      .safety_bist_interval       (control.slice_interval),
      .safety_bist_retired_ways   (control.retired_ways),
      .safety_bist_retire_refused (bist_retire_refused),
      .bist_safety_maint          (bist_maint),
      .safety_bist_report         (bist_report),
      .bist_safety_slice_valid    (bist_slice_valid),
      .bist_safety_slice_array    (bist_slice_array),
      .bist_safety_slice          (bist_slice),
      .safety_bist_slice_clear    (bist_slice_clear),
      .bist_safety_hold_p0        (bist_hold_p0),
      .bist_safety_init_done      (bist_init_done),
      .bist_safety_init_done_next (bist_init_done_next),
      .bist_safety_running        (bist_running),
      .bist_safety_transient_valid(bist_transient_valid),
      .bist_safety_transient_array(bist_transient_array),
      .bist_safety_fault_valid    (bist_fault_valid),
      .bist_safety_fault          (bist_fault),
      .bist_safety_fault_retire   (bist_fault_retire),
      .bist_safety_fault_way      (bist_fault_way),
      .bist_safety_late_valid     (bist_late_valid),
      .bist_safety_pass_start     (bist_pass_start),
      .bist_safety_pass_end       (bist_pass_end),
      .bist_safety_slice_index    (bist_slice_index),
      .bist_safety_rerun          (bist_rerun)
  );

  // Scrub queues, and the units counted in each array
  logic           [ARRAYS-1:0]                  scrub_offer;
  logic           [ARRAYS-1:0]                  scrub_hold;
  logic           [ARRAYS-1:0]                  scrub_slice_busy;
  maint_request_t [ARRAYS-1:0]                  scrub_request;
  logic           [ARRAYS-1:0][ERROR_UNITS-1:0] counted_corrected;
  logic           [ARRAYS-1:0][ERROR_UNITS-1:0] counted_detected;

  for (genvar a = 0; a < ARRAYS; a++) begin : g_array
    array_error_t error;
    logic         forced;
    logic         head_valid;
    logic         scrub_response;

    always_comb begin
      error = array_safety_report[a].error;
      error.corrected = a == ARRAY_BTB ?
          error.corrected & array_units(array_id_e'(ARRAY_ID_WIDTH'(a))) : '0;
      error.detected = error.detected & array_units(array_id_e'(ARRAY_ID_WIDTH'(a)));
    end

    // A forced BIST or init request first, else the scrub head, else the BIST idle request
    assign forced = bist_maint[a].request_valid && bist_maint[a].request.forced;
    assign scrub_offer[a] = head_valid && !forced;
    assign scrub_response = array_safety_report[a].response_valid &&
        array_safety_report[a].response.op == MAINT_SCRUB;

    always_comb begin
      safety_array_maint[a] = bist_maint[a];
      if (scrub_offer[a]) begin
        safety_array_maint[a].request_valid = 1'b1;
        safety_array_maint[a].request       = scrub_request[a];
      end
      bist_report[a] = array_safety_report[a];
      bist_report[a].request_ready = array_safety_report[a].request_ready && !scrub_offer[a];
      bist_report[a].response_valid = array_safety_report[a].response_valid && !scrub_response;
    end

    // The RAM arrays of the prediction pipeline have a scrub queue
    if (prediction_ram(array_id_e'(ARRAY_ID_WIDTH'(a)))) begin : g_scrub
      kh_safety_scrub #(
          .TWO_SETS(a == ARRAY_BTB)
      ) u_scrub (
          .clk                 (clk),
          .rst_n               (rst_n),
          .error               (error),
          .offline             (bist_maint[a].offline),
          .slice               (bist_slice),
          .scrub_taken         (scrub_offer[a] && array_safety_report[a].request_ready),
          .scrub_response_valid(scrub_response),
          .scrub_response      (array_safety_report[a].response),
          .head_valid          (head_valid),
          .head_request        (scrub_request[a]),
          .counted_corrected   (counted_corrected[a]),
          .counted_detected    (counted_detected[a]),
          .hold                (scrub_hold[a]),
          .slice_busy          (scrub_slice_busy[a])
      );
    end else begin : g_no_scrub
      // The flop arrays and the micro-op cache repair their own entries
      assign head_valid           = 1'b0;
      assign scrub_request[a]     = '0;
      assign scrub_hold[a]        = 1'b0;
      assign scrub_slice_busy[a]  = 1'b0;
      assign counted_corrected[a] = error.valid ? error.corrected : '0;
      assign counted_detected[a]  = error.valid ? error.detected : '0;

      logic unused_response;
      assign unused_response = ^{array_safety_report[a].response, scrub_response, error.index};
    end
  end

  // Hold P0 for a forced BIST run and, from the queue flops, for a BTB scrub queued or in progress
  // or any queue at the hold level
  assign safety_bpu_hold_p0 = |scrub_hold || bist_hold_p0;

  // A slice starts only with no scrub queued or in progress to its rows
  always_comb begin
    bist_slice_clear = 1'b1;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      if (bist_slice_valid && bist_slice_array == array_id_e'(a) && scrub_slice_busy[a]) begin
        bist_slice_clear = 1'b0;
      end
    end
  end

  // Counted units, registered before they reach the counts, the retirement and the sticky bits
  logic [ERROR_INCREMENT_WIDTH-1:0] corrected_total;
  logic [ERROR_INCREMENT_WIDTH-1:0] detected_total;
  logic [ERROR_INCREMENT_WIDTH-1:0] corrected_total_q;
  logic [ERROR_INCREMENT_WIDTH-1:0] detected_total_q;
  logic [               ARRAYS-1:0] corrected_arrays_q;
  logic [               ARRAYS-1:0] detected_arrays_q;
  logic [        2*RETIRE_WAYS-1:0] btb_corrected_q;
  logic [        2*RETIRE_WAYS-1:0] btb_detected_q;
  logic [  BTB_SET_INDEX_WIDTH-1:0] btb_set_q;
  logic                             btb_half_q;

  always_comb begin
    corrected_total = '0;
    detected_total  = '0;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      corrected_total = corrected_total + count_units(counted_corrected[a]);
      detected_total  = detected_total + count_units(counted_detected[a]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_total_q  <= '0;
      detected_total_q   <= '0;
      corrected_arrays_q <= '0;
      detected_arrays_q  <= '0;
      btb_corrected_q    <= '0;
      btb_detected_q     <= '0;
    end else begin
      corrected_total_q <= corrected_total;
      detected_total_q  <= detected_total;
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        corrected_arrays_q[a] <= |counted_corrected[a];
        detected_arrays_q[a]  <= |counted_detected[a];
      end
      btb_corrected_q <= counted_corrected[ARRAY_BTB][2*RETIRE_WAYS-1:0];
      btb_detected_q  <= counted_detected[ARRAY_BTB][2*RETIRE_WAYS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    btb_set_q  <= array_safety_report[ARRAY_BTB].error.index[BTB_SET_INDEX_WIDTH-1:0];
    btb_half_q <= array_safety_report[ARRAY_BTB].error.index[BTB_SET_INDEX_WIDTH];
  end

  // Error limits
  logic corrected_limit_hit;
  logic detected_limit_hit;

  assign corrected_limit_hit = limit_reached(
      control.corrected_count, corrected_total_q, control.corrected_limit
  );
  assign detected_limit_hit = limit_reached(
      control.detected_count, detected_total_q, control.detected_limit
  );

  // Retirement of BTB ways: the way count reaching its limit, an uncorrectable error at the set of
  // the way's record, or a BIST hard fault confined to the way. Ways retire in way order while
  // fewer than the retire limit are retired, and the rest are refused.
  logic [        RETIRE_WAYS-1:0][                    1:0] way_increment;
  logic [        RETIRE_WAYS-1:0]                          way_count_hit;
  logic [        RETIRE_WAYS-1:0]                          record_hit;
  logic [        RETIRE_WAYS-1:0]                          record_write;
  logic [        RETIRE_WAYS-1:0][BTB_SET_INDEX_WIDTH-1:0] record_set;
  logic [        RETIRE_WAYS-1:0]                          retire_want;
  logic [        RETIRE_WAYS-1:0]                          retire_accept;
  logic [        RETIRE_WAYS-1:0]                          retire_refuse;
  logic [BTB_SET_INDEX_WIDTH-1:0]                          btb_set_b_q;
  logic [RETIRED_COUNT_WIDTH-1:0]                          retired_count;

  assign btb_set_b_q = kh_bpu_pkg::btb_next_set(btb_set_q, btb_half_q);

  always_comb begin
    for (int unsigned w = 0; w < RETIRE_WAYS; w++) begin
      logic                  unc_a;
      logic                  unc_b;
      uncorrectable_record_t record;
      way_increment[w] = 2'(btb_corrected_q[w]) + 2'(btb_corrected_q[RETIRE_WAYS+w]);
      way_count_hit[w] = limit_reached(
        ERROR_COUNT_WIDTH'(control.way_count[w]),
        ERROR_INCREMENT_WIDTH'(way_increment[w]),
        ERROR_COUNT_WIDTH'(control.way_limit)
      );
      unc_a = btb_detected_q[w];
      unc_b = btb_detected_q[RETIRE_WAYS+w];
      record = control.last_uncorrectable[w];
      record_hit[w] = record.valid &&
          ((unc_a && record.set == btb_set_q) || (unc_b && record.set == btb_set_b_q));
      record_write[w] = (unc_a || unc_b) && !record_hit[w];
      record_set[w] = unc_b ? btb_set_b_q : btb_set_q;
      retire_want[w] = (way_count_hit[w] || record_hit[w] ||
                        (bist_fault_retire && bist_fault_way[w])) &&
          !control.retired_ways[w];
    end
    retired_count = '0;
    for (int unsigned w = 0; w < RETIRE_WAYS; w++) begin
      retired_count = retired_count + RETIRED_COUNT_WIDTH'(control.retired_ways[w]);
    end
    retire_accept = '0;
    retire_refuse = '0;
    for (int unsigned w = 0; w < RETIRE_WAYS; w++) begin
      if (retire_want[w]) begin
        if (RETIRE_LIMIT_WIDTH'(retired_count) < control.retire_limit) begin
          retire_accept[w] = 1'b1;
          retired_count    = retired_count + 1'b1;
        end else begin
          retire_refuse[w] = 1'b1;
        end
      end
    end
  end

  // Decay timer of the way counts
  logic [WAY_DECAY_WIDTH-1:0] decay_timer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_timer_q <= '0;
    end else begin
      decay_timer_q <= decay_timer_q + 1'b1;
    end
  end

  // Entry causes, in priority order of the source recorded
  logic          pin_q;
  logic          cause_bist;
  logic          cause_retire;
  logic          cause_limit;
  logic          cause_pin;
  logic          cause_request;
  logic          cause_any;
  fault_source_e cause_source;
  logic          hard_fault;

  assign cause_bist    = bist_fault_valid && !bist_fault_retire;
  assign cause_retire  = |retire_refuse;
  assign cause_limit   = corrected_limit_hit || detected_limit_hit;
  assign cause_pin     = pin_request && !pin_q;
  assign cause_request = control.safe_request;
  assign cause_any     = cause_bist || cause_retire || cause_limit || cause_pin || cause_request;

  always_comb begin
    if (cause_bist) cause_source = fault_source_e'(bist_fault.array);
    else if (cause_retire) cause_source = FAULT_SOURCE_RETIRE_LIMIT;
    else if (cause_limit) cause_source = FAULT_SOURCE_ERROR_LIMIT;
    else if (cause_pin) cause_source = FAULT_SOURCE_PIN;
    else cause_source = FAULT_SOURCE_REQUEST;
  end

  // A BIST hard fault that would enter safe state, found in safe state, clears the exit
  // permission and the clean pass
  assign bist_retire_refused = bist_fault_retire && |(retire_refuse & bist_fault_way);
  assign hard_fault = safe_q && (cause_bist || bist_retire_refused);

  // Safe-state sequence: the cause is registered, and the level, the modes, the restart, the new
  // pass and the flush rise from flops in the next cycle
  logic          entry_start;
  logic          exit_start;
  logic          restart_q;
  logic          flush_q;
  fault_source_e source_q;
  logic          pass_started_q;
  logic          clean_pass_q;
  logic          reenable_q;

  assign entry_start = cause_any && !safe_q;
  assign exit_start = safe_q && clean_pass_q && reenable_q && !pin_request && !cause_any;

  // Load the prediction enable with the value of the next cycle
  // The enable leaves the unit straight from this flop, because the AND of its terms after
  // init_done_q missed the output share.
  logic safe_next;
  logic bpu_enable_q;

  assign safe_next = entry_start || (safe_q && !exit_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bpu_enable_q <= 1'b0;
    end else begin
      bpu_enable_q <= !safe_next && bist_init_done_next && control.predict_enable_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_q          <= 1'b0;
      safe_q         <= 1'b0;
      restart_q      <= 1'b0;
      flush_q        <= 1'b0;
      new_pass_q     <= 1'b0;
      source_q       <= FAULT_SOURCE_UBTB;
      pass_started_q <= 1'b0;
      clean_pass_q   <= 1'b0;
      reenable_q     <= 1'b0;
    end else begin
      pin_q      <= pin_request;
      restart_q  <= (entry_start || exit_start) && !deliver_safety_resume.halted;
      flush_q    <= exit_start;
      new_pass_q <= entry_start;
      if (entry_start) begin
        safe_q   <= 1'b1;
        source_q <= cause_source;
      end else if (exit_start) begin
        safe_q <= 1'b0;
      end
      // A pass counts when it starts after the entry cycle and ends with no hard fault
      if (entry_start) begin
        pass_started_q <= 1'b0;
        clean_pass_q   <= 1'b0;
      end else if (safe_q) begin
        if (hard_fault) begin
          pass_started_q <= 1'b0;
          clean_pass_q   <= 1'b0;
        end
        if (bist_pass_start && !new_pass_q) pass_started_q <= 1'b1;
        if (bist_pass_end && pass_started_q && !hard_fault) clean_pass_q <= 1'b1;
      end
      // The exit permission is latched in safe state and cleared by the entry, the exit and any
      // cause that comes in safe state, so a cause in the last safe cycle is never lost
      if (entry_start || exit_start || (safe_q && cause_any)) begin
        reenable_q <= 1'b0;
      end else if (safe_q && control.reenable) begin
        reenable_q <= 1'b1;
      end
    end
  end

  assign safety_safe_state         = safe_q;
  assign ifu_sm_safe_state         = safe_q;
  assign safety_ftq_restart_valid  = restart_q;
  assign safety_ucache_flush_valid = flush_q;
  assign safety_bpu_enable         = bpu_enable_q;
  assign safety_ucache_enable      = !safe_q && control.ucache_enable;
  assign safety_retired_ways       = control.retired_ways;

  // Sticky bits set in this cycle
  fault_bits_t error_set;

  always_comb begin
    error_set = '0;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      if (corrected_arrays_q[a]) begin
        error_set[fault_bit(fault_source_e'(a), SEVERITY_CORRECTED)] = 1'b1;
      end
      if (detected_arrays_q[a]) begin
        error_set[fault_bit(fault_source_e'(a), SEVERITY_DETECTED)] = 1'b1;
      end
    end
    if (bist_transient_valid) begin
      error_set[fault_bit(fault_source_e'(bist_transient_array), SEVERITY_DETECTED)] = 1'b1;
    end
    if (bist_late_valid) error_set[fault_bit(FAULT_SOURCE_BIST_LATE, SEVERITY_DETECTED)] = 1'b1;
    if (|retire_accept) error_set[fault_bit(FAULT_SOURCE_BTB, SEVERITY_RETIRED)] = 1'b1;
    if (cause_bist) error_set[fault_bit(fault_source_e'(bist_fault.array), SEVERITY_FATAL)] = 1'b1;
    if (cause_retire) error_set[fault_bit(FAULT_SOURCE_RETIRE_LIMIT, SEVERITY_FATAL)] = 1'b1;
    if (cause_limit) error_set[fault_bit(FAULT_SOURCE_ERROR_LIMIT, SEVERITY_FATAL)] = 1'b1;
    if (cause_pin) error_set[fault_bit(FAULT_SOURCE_PIN, SEVERITY_FATAL)] = 1'b1;
    if (cause_request) error_set[fault_bit(FAULT_SOURCE_REQUEST, SEVERITY_FATAL)] = 1'b1;
  end

  // Events: a bit set that was clear, or that software clears in this cycle, queues its pair when
  // the severity is enabled. A queued event whose bit software clears is dropped. The presented
  // event is the queued one of highest severity, then lowest source, and stays until taken.
  // The pick reads the queue flops alone, to keep the APB decode off the priority chain, so an
  // event that software clears in the cycle it is picked is still presented.
  fault_bits_t  event_q;
  fault_bits_t  event_enabled;
  fault_bits_t  event_new;
  fault_bits_t  event_left;
  fault_bits_t  event_pick;
  fault_bits_t  event_taken;
  logic         event_found;
  logic         pick_take;
  logic         fault_valid_q;
  fault_event_t fault_q;
  logic         fault_load;
  logic         pending_q;

  assign event_enabled = severity_bits(control.event_enable);
  assign event_new = error_set & (~control.error_status | control.error_clear) & event_enabled;
  assign event_left = event_q & ~(control.error_clear & ~error_set);
  assign fault_load = !fault_valid_q || sm_ifu_fault_ready;

  always_comb begin
    event_pick  = '0;
    event_found = 1'b0;
    for (int s = SEVERITIES - 1; s >= 0; s--) begin
      for (int unsigned source = 0; source < FAULT_SOURCES; source++) begin
        if (!event_found && event_q[SEVERITIES*source+s]) begin
          event_pick[SEVERITIES*source+s] = 1'b1;
          event_found = 1'b1;
        end
      end
    end
  end

  assign pick_take   = fault_load && event_found;
  assign event_taken = pick_take ? event_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q       <= '0;
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
      pending_q     <= 1'b0;
    end else begin
      event_q <= (event_left & ~event_taken) | event_new;
      if (fault_load) begin
        fault_valid_q <= pick_take;
      end
      if (pick_take) begin
        for (int unsigned b = 0; b < FAULT_BITS; b++) begin
          if (event_pick[b]) begin
            fault_q.source   <= FAULT_SOURCE_WIDTH'(b / SEVERITIES);
            fault_q.severity <= 2'(b % SEVERITIES);
          end
        end
      end
      pending_q <= |(control.error_status & severity_bits(control.pending_enable));
    end
  end

  assign ifu_sm_fault_valid   = fault_valid_q;
  assign ifu_sm_fault         = fault_q;
  assign ifu_sm_fault_pending = pending_q;

  // Hardware updates of the registers
  always_comb begin
    status                      = '0;
    status.init_done            = bist_init_done;
    status.safe_state           = safe_q;
    status.bist_running         = bist_running;
    status.fault_pending        = pending_q;
    status.pin                  = pin_request;
    status.event_queued         = fault_valid_q || |event_q;
    status.clean_pass           = clean_pass_q;
    status.reenable_latched     = reenable_q;
    status.safe_entry_record    = new_pass_q;
    status.safe_source          = source_q;
    status.error_set            = error_set;
    status.corrected_increment  = corrected_total_q;
    status.detected_increment   = detected_total_q;
    status.way_increment        = way_increment;
    status.way_decay            = &decay_timer_q;
    status.retire_set           = retire_accept;
    status.uncorrectable_record = record_write;
    status.uncorrectable_set    = record_set;
    status.pass_record          = bist_pass_end;
    status.transient_record     = bist_transient_valid;
    status.bist_fault_record    = bist_fault_valid;
    status.bist_fault           = bist_fault;
    status.slice                = bist_slice_index;
    status.rerun                = bist_rerun;
    status.late_record          = bist_late_valid;
  end

  // The enable flop reads PREDICT_ENABLE of the next cycle and not its stored value
  logic unused_inputs;
  assign unused_inputs = ^{deliver_safety_resume.entry_valid, deliver_safety_resume.entry,
                           deliver_safety_resume.pc, control.predict_enable};

endmodule
