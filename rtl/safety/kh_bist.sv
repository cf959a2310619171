// Init sweep and BIST scheduler

module kh_bist
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Mode
    input logic                                    safety_bist_enable,
    input logic                                    safety_bist_safe_state,
    input logic                                    safety_bist_new_pass,
    input logic         [SLICE_INTERVAL_WIDTH-1:0] safety_bist_interval,
    input retire_mask_t                            safety_bist_retired_ways,
    input logic                                    safety_bist_retire_refused,

    // Maintenance ports, indexed by array_id_e
    output array_maint_t  [ARRAYS-1:0] bist_safety_maint,
    input  array_report_t [ARRAYS-1:0] safety_bist_report,

    // Slice about to start
    output logic           bist_safety_slice_valid,
    output array_id_e      bist_safety_slice_array,
    output maint_offline_t bist_safety_slice,
    input  logic           safety_bist_slice_clear,

    // State
    output logic bist_safety_hold_p0,
    output logic bist_safety_init_done,
    output logic bist_safety_init_done_next,
    output logic bist_safety_running,

    // Outcomes of runs
    output logic                                 bist_safety_transient_valid,
    output array_id_e                            bist_safety_transient_array,
    output logic                                 bist_safety_fault_valid,
    output bist_fault_t                          bist_safety_fault,
    output logic                                 bist_safety_fault_retire,
    output retire_mask_t                         bist_safety_fault_way,
    output logic                                 bist_safety_late_valid,
    output logic                                 bist_safety_pass_start,
    output logic                                 bist_safety_pass_end,
    output logic         [SLICE_INDEX_WIDTH-1:0] bist_safety_slice_index,
    output logic                                 bist_safety_rerun
);

  typedef logic [MAINT_BANK_WIDTH-1:0] bank_t;
  typedef logic [MAINT_ROW_WIDTH-1:0] row_t;
  typedef logic [MAINT_SLICE_WIDTH-1:0] slice_t;
  typedef logic [MAINT_SLICE_ROW_WIDTH-1:0] slice_row_t;
  typedef logic [MAINT_BIT_WIDTH-1:0] bit_index_t;
  typedef logic [SLICE_INDEX_WIDTH-1:0] slice_index_t;
  typedef logic [SLICE_INTERVAL_WIDTH-1:0] interval_t;

  localparam int unsigned RERUN_COUNT_WIDTH = $clog2(RERUN_LIMIT + 1);
  localparam int unsigned DRAIN_WIDTH = $clog2(MAINT_READ_LATENCY + 1);
  localparam int unsigned ORDER_ARRAYS = ARRAYS;

  // Geometry of the arrays as built
  function automatic int unsigned array_banks(array_id_e array);
    case (array)
      ARRAY_UBTB, ARRAY_RAS: return 1;
      ARRAY_BTB: return kh_bpu_pkg::BTB_BANKS;
      ARRAY_BIMODAL: return kh_bpu_pkg::BIMODAL_ROWS / kh_bpu_pkg::BIMODAL_BANK_ROWS;
      ARRAY_ITC: return kh_bpu_pkg::ITC_ENTRIES / kh_bpu_pkg::ITC_BANK_ROWS;
      ARRAY_UOP_TAG: return kh_uop_cache_pkg::TAG_BANKS;
      ARRAY_UOP_LINE: return kh_uop_cache_pkg::DATA_BANKS;
      default: return kh_bpu_pkg::TAGE_ROWS / kh_bpu_pkg::TAGE_BANK_ROWS;
    endcase
  endfunction

  function automatic int unsigned array_bank_rows(array_id_e array);
    case (array)
      ARRAY_UBTB: return kh_bpu_pkg::UBTB_ENTRIES;
      ARRAY_RAS: return kh_bpu_pkg::RAS_ENTRIES;
      ARRAY_BTB: return kh_bpu_pkg::BTB_BANK_ROWS;
      ARRAY_BIMODAL: return kh_bpu_pkg::BIMODAL_BANK_ROWS;
      ARRAY_ITC: return kh_bpu_pkg::ITC_BANK_ROWS;
      ARRAY_UOP_TAG: return kh_uop_cache_pkg::TAG_ROWS;
      ARRAY_UOP_LINE: return kh_uop_cache_pkg::DATA_ROWS;
      default: return kh_bpu_pkg::TAGE_BANK_ROWS;
    endcase
  endfunction

  function automatic int unsigned slice_rows(array_id_e array);
    return array_bank_rows(array) < MAINT_SLICE_ROWS ? array_bank_rows(array) : MAINT_SLICE_ROWS;
  endfunction

  // Slice order: arrays in this order, then bank by bank, then by row
  function automatic array_id_e order_array(int unsigned position);
    case (position)
      0: return ARRAY_BTB;
      1: return ARRAY_BIMODAL;
      2: return ARRAY_TAGGED_1;
      3: return ARRAY_TAGGED_2;
      4: return ARRAY_TAGGED_3;
      5: return ARRAY_TAGGED_4;
      6: return ARRAY_ITC;
      7: return ARRAY_UBTB;
      8: return ARRAY_RAS;
      9: return ARRAY_UOP_TAG;
      default: return ARRAY_UOP_LINE;
    endcase
  endfunction

  typedef struct packed {
    array_id_e array;
    bank_t     bank;
    slice_t    slice;
  } slice_entry_t;

  typedef slice_entry_t [2**SLICE_INDEX_WIDTH-1:0] slice_table_t;

  function automatic int unsigned count_slices();
    int unsigned count = 0;
    for (int unsigned position = 0; position < ORDER_ARRAYS; position++) begin
      array_id_e array = order_array(position);
      count += array_banks(
          array
      ) * ((array_bank_rows(
          array
      ) + MAINT_SLICE_ROWS - 1) / MAINT_SLICE_ROWS);
    end
    return count;
  endfunction

  function automatic slice_table_t build_slice_table();
    slice_table_t table_entries = '0;
    int unsigned  index = 0;
    for (int unsigned position = 0; position < ORDER_ARRAYS; position++) begin
      array_id_e array = order_array(position);
      for (int unsigned bank = 0; bank < array_banks(array); bank++) begin
        for (
            int unsigned first = 0; first < array_bank_rows(array); first += MAINT_SLICE_ROWS
        ) begin
          if (index < SLICES) begin
            table_entries[index].array = order_array(position);
            table_entries[index].bank  = bank_t'(bank);
            table_entries[index].slice = slice_t'(first / MAINT_SLICE_ROWS);
          end
          index++;
        end
      end
    end
    return table_entries;
  endfunction

  localparam slice_table_t SLICE_TABLE = build_slice_table();

  if (count_slices() != SLICES) begin : g_slice_count
    $error("the arrays give %0d slices, SLICES is %0d", count_slices(), SLICES);
  end

  // Run states
  typedef enum logic [2:0] {
    STATE_SWEEP,
    STATE_IDLE,
    STATE_CLEAR,
    STATE_OFFLINE,
    STATE_RUN,
    STATE_DRAIN,
    STATE_FINISH
  } state_e;

  state_e state_q;
  state_e state_next;

  logic   run_active;
  logic   run_offline;

  assign run_active  = state_q inside {STATE_CLEAR, STATE_OFFLINE, STATE_RUN, STATE_DRAIN};
  assign run_offline = state_q inside {STATE_OFFLINE, STATE_RUN, STATE_DRAIN};

  // Init sweep, one row counter per swept array
  typedef row_t [ARRAYS-1:0] array_rows_t;

  function automatic logic [ARRAYS-1:0] swept_arrays();
    logic [ARRAYS-1:0] swept = '0;
    for (int unsigned array = 0; array < ARRAYS; array++) begin
      swept[array] = prediction_ram(array_id_e'(ARRAY_ID_WIDTH'(array)));
    end
    return swept;
  endfunction

  function automatic array_rows_t sweep_last_rows();
    array_rows_t last = '0;
    for (int unsigned array = 0; array < ARRAYS; array++) begin
      last[array] = row_t'(array_bank_rows(array_id_e'(ARRAY_ID_WIDTH'(array))) - 1);
    end
    return last;
  endfunction

  localparam logic [ARRAYS-1:0] SWEPT = swept_arrays();
  localparam array_rows_t SWEEP_LAST = sweep_last_rows();

  array_rows_t              sweep_row_q;
  logic        [ARRAYS-1:0] sweep_done_q;
  logic        [ARRAYS-1:0] sweep_offer;
  logic        [ARRAYS-1:0] sweep_taken;
  logic        [ARRAYS-1:0] sweep_last;
  logic                     sweep_end;

  always_comb begin
    for (int unsigned array = 0; array < ARRAYS; array++) begin
      sweep_offer[array] = state_q == STATE_SWEEP && !sweep_done_q[array];
      sweep_taken[array] = sweep_offer[array] && safety_bist_report[array].request_ready;
      sweep_last[array]  = sweep_row_q[array] == SWEEP_LAST[array];
    end
  end

  assign sweep_end = state_q == STATE_SWEEP && (&(sweep_done_q | (sweep_taken & sweep_last)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row_q  <= '0;
      sweep_done_q <= ~SWEPT;
    end else begin
      for (int unsigned array = 0; array < ARRAYS; array++) begin
        if (sweep_taken[array]) begin
          sweep_row_q[array]  <= sweep_row_q[array] + 1'b1;
          sweep_done_q[array] <= sweep_last[array];
        end
      end
    end
  end

  // Slot timer
  interval_t slot_interval;
  interval_t slot_left_q;
  logic      slot_open;
  logic      run_start;
  logic      slot_over_q;
  logic      fault_retire_q;
  logic      retire_refused;

  // No run starts while a retirement is shown, because its refusal arrives only in that cycle and
  // decides whether the slice runs again. A slot that opens then opens one cycle later.
  assign slot_interval = safety_bist_interval < SLICE_INTERVAL_MIN ? SLICE_INTERVAL_MIN :
      safety_bist_interval;
  assign slot_open = state_q == STATE_IDLE && !fault_retire_q &&
      (safety_bist_safe_state || slot_left_q == '0);
  assign retire_refused = fault_retire_q && safety_bist_retire_refused;
  assign run_start = slot_open && (safety_bist_safe_state || safety_bist_enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_left_q <= '0;
    end else if (slot_open) begin
      slot_left_q <= slot_interval - 1'b1;
    end else if (slot_left_q != '0) begin
      slot_left_q <= slot_left_q - 1'b1;
    end
  end

  // A run still going in the last cycle of its slot is late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_over_q <= 1'b0;
    end else if (run_start) begin
      slot_over_q <= 1'b0;
    end else if (run_active && slot_left_q <= interval_t'(1) && !safety_bist_safe_state) begin
      slot_over_q <= 1'b1;
    end
  end

  // Slice order
  slice_index_t order_index_q;
  logic         pass_restart_q;
  logic         pass_restart;
  logic         rerun_pending_q;
  slice_index_t run_index;
  logic         run_rerun;

  assign pass_restart = pass_restart_q || safety_bist_new_pass;
  assign run_index    = pass_restart ? '0 : order_index_q;
  assign run_rerun    = rerun_pending_q && !pass_restart;

  // Take the slice of a starting run from the table
  slice_entry_t run_slice_q;
  slice_row_t   run_row_mask_q;
  logic         run_forcible_q;
  slice_index_t run_index_q;
  logic         run_rerun_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_slice_q    <= SLICE_TABLE[0];
      run_row_mask_q <= '0;
      run_forcible_q <= 1'b0;
      run_index_q    <= '0;
      run_rerun_q    <= 1'b0;
    end else if (run_start) begin
      run_slice_q    <= SLICE_TABLE[run_index];
      run_row_mask_q <= slice_row_t'(slice_rows(SLICE_TABLE[run_index].array) - 1);
      run_forcible_q <= prediction_ram(SLICE_TABLE[run_index].array);
      run_index_q    <= run_index;
      run_rerun_q    <= run_rerun;
    end
  end

  // Report of the array under test
  array_report_t run_report;

  always_comb begin
    run_report = '0;
    for (int unsigned array = 0; array < ARRAYS; array++) begin
      if (run_slice_q.array == array_id_e'(array)) run_report = safety_bist_report[array];
    end
  end

  // March C- operations of the run
  maint_request_t run_request;
  logic           operation_taken;
  logic           last_operation;
  logic           forced;
  logic           may_force;
  logic           run_offer;

  // Offer nothing in the cycle of a new pass, because offline falls in the next cycle and a read
  // taken now would answer after it
  assign run_offer = state_q == STATE_RUN && !safety_bist_new_pass;
  assign operation_taken = run_offer && run_report.request_ready;
  assign may_force = run_forcible_q && !safety_bist_safe_state;

  kh_bist_march u_march (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bist_march_load     (state_q == STATE_CLEAR),
      .bist_march_row_mask (run_row_mask_q),
      .bist_march_bank     (run_slice_q.bank),
      .bist_march_slice    (run_slice_q.slice),
      .bist_march_active   (state_q == STATE_RUN),
      .bist_march_taken    (operation_taken),
      .bist_march_may_force(may_force),
      .bist_march_slot_left(slot_left_q),
      .march_bist_request  (run_request),
      .march_bist_last     (last_operation),
      .march_bist_forced   (forced)
  );

  // Wait out the read latency after the last operation
  logic [DRAIN_WIDTH-1:0] drain_count_q;
  logic                   drain_end;

  assign drain_end = drain_count_q == DRAIN_WIDTH'(MAINT_READ_LATENCY - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
    end else if (state_q == STATE_RUN) begin
      drain_count_q <= '0;
    end else if (state_q == STATE_DRAIN) begin
      drain_count_q <= drain_count_q + 1'b1;
    end
  end

  // Record the first miscompare, a repeat of the last run's miscompare, and the groups of the
  // repeating reads apart from those of the others
  logic                          response_read;
  logic                          miss_valid_q;
  bank_t                         miss_bank_q;
  row_t                          miss_row_q;
  bit_index_t                    miss_bit_q;
  logic       [MAINT_GROUPS-1:0] repeat_groups_q;
  logic       [MAINT_GROUPS-1:0] other_groups_q;
  logic                          repeat_q;
  logic                          last_valid_q;
  bank_t                         last_bank_q;
  row_t                          last_row_q;
  bit_index_t                    last_bit_q;
  logic                          repeat_seen;

  assign response_read = state_q inside {STATE_RUN, STATE_DRAIN} && run_report.response_valid &&
      run_report.response.op == MAINT_READ && run_report.response.mismatch;
  assign repeat_seen = response_read && last_valid_q && run_report.response.bank == last_bank_q &&
      run_report.response.row == last_row_q && run_report.response.mismatch_bit == last_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_valid_q    <= 1'b0;
      repeat_groups_q <= '0;
      other_groups_q  <= '0;
      repeat_q        <= 1'b0;
    end else if (state_q == STATE_CLEAR) begin
      miss_valid_q    <= 1'b0;
      repeat_groups_q <= '0;
      other_groups_q  <= '0;
      repeat_q        <= 1'b0;
    end else if (response_read) begin
      miss_valid_q <= 1'b1;
      repeat_q     <= repeat_q || repeat_seen;
      if (repeat_seen) begin
        repeat_groups_q <= repeat_groups_q | run_report.response.mismatch_groups;
      end else begin
        other_groups_q <= other_groups_q | run_report.response.mismatch_groups;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_bank_q <= '0;
      miss_row_q  <= '0;
      miss_bit_q  <= '0;
    end else if (response_read && !miss_valid_q) begin
      miss_bank_q <= run_report.response.bank;
      miss_row_q  <= run_report.response.row;
      miss_bit_q  <= run_report.response.mismatch_bit;
    end
  end

  // Decide the outcome of a finished run
  logic                                 repeated;
  retire_mask_t                         group_ways;
  logic                                 other_transient;
  logic         [RERUN_COUNT_WIDTH-1:0] misses_in_row_q;
  logic         [RERUN_COUNT_WIDTH-1:0] misses_next;
  logic                                 hard_fault;
  logic                                 transient;
  retire_mask_t                         fault_ways;
  logic                                 retire;
  logic                                 rerun_next;
  logic                                 pass_last;

  assign repeated = last_valid_q && repeat_q;
  assign misses_next = misses_in_row_q + 1'b1;
  assign hard_fault = repeated || (miss_valid_q && misses_next >= RERUN_COUNT_WIDTH'(RERUN_LIMIT));

  // A repeat takes its groups from the repeating reads alone. A miscompare of that run in a group
  // that no repeating read names counts as a transient, since the slice is tested again anyway.
  assign group_ways = repeated ? repeat_groups_q[RETIRE_WAYS-1:0] : other_groups_q[RETIRE_WAYS-1:0];
  assign other_transient = repeated && (other_groups_q & ~repeat_groups_q) != '0;
  assign transient = (last_valid_q && !repeated) || other_transient;
  assign fault_ways = group_ways & ~safety_bist_retired_ways;
  assign retire = hard_fault && run_slice_q.array == ARRAY_BTB && fault_ways != '0 &&
      (fault_ways & (fault_ways - 1'b1)) == '0;
  assign rerun_next = retire || (miss_valid_q && !hard_fault);
  assign pass_last = run_index_q == slice_index_t'(SLICES - 1);

  // Keep the order, the rerun state and the last miscompare between runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_index_q   <= '0;
      rerun_pending_q <= 1'b0;
      misses_in_row_q <= '0;
      last_valid_q    <= 1'b0;
    end else if (run_start && pass_restart) begin
      order_index_q   <= '0;
      rerun_pending_q <= 1'b0;
      misses_in_row_q <= '0;
      last_valid_q    <= 1'b0;
    end else if (state_q == STATE_FINISH) begin
      rerun_pending_q <= rerun_next;
      last_valid_q    <= rerun_next && !retire;
      misses_in_row_q <= (rerun_next && !retire) ? misses_next : '0;
      if (!rerun_next) order_index_q <= pass_last ? '0 : run_index_q + 1'b1;
    end else if (retire_refused) begin
      // Move on as for a hard fault that retires no way
      rerun_pending_q <= 1'b0;
      order_index_q   <= pass_last ? '0 : run_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_bank_q <= '0;
      last_row_q  <= '0;
      last_bit_q  <= '0;
    end else if (state_q == STATE_FINISH && miss_valid_q) begin
      last_bank_q <= miss_bank_q;
      last_row_q  <= miss_row_q;
      last_bit_q  <= miss_bit_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_restart_q <= 1'b0;
    end else if (run_start) begin
      pass_restart_q <= 1'b0;
    end else if (safety_bist_new_pass) begin
      pass_restart_q <= 1'b1;
    end
  end

  // Step the run
  always_comb begin
    state_next = state_q;
    case (state_q)
      STATE_SWEEP: if (sweep_end) state_next = STATE_IDLE;
      STATE_IDLE: if (run_start) state_next = STATE_CLEAR;
      STATE_CLEAR: if (safety_bist_slice_clear) state_next = STATE_OFFLINE;
      STATE_OFFLINE: if (run_report.offline_ready) state_next = STATE_RUN;
      STATE_RUN: if (operation_taken && last_operation) state_next = STATE_DRAIN;
      STATE_DRAIN: if (drain_end) state_next = STATE_FINISH;
      default: state_next = STATE_IDLE;
    endcase
    // A new pass ends the running slice at once, and its late responses are ignored
    if (safety_bist_new_pass && run_active) state_next = STATE_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_SWEEP;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // Register the one-cycle outcomes
  logic         transient_valid_q;
  array_id_e    transient_array_q;
  logic         fault_valid_q;
  bist_fault_t  fault_q;
  retire_mask_t fault_way_q;
  logic         late_valid_q;
  logic         pass_start_q;
  logic         pass_end_q;
  logic         init_done_q;
  logic         finish;

  assign finish = state_q == STATE_FINISH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transient_valid_q <= 1'b0;
      fault_valid_q     <= 1'b0;
      fault_retire_q    <= 1'b0;
      late_valid_q      <= 1'b0;
      pass_start_q      <= 1'b0;
      pass_end_q        <= 1'b0;
    end else begin
      transient_valid_q <= finish && transient;
      fault_valid_q     <= finish && hard_fault;
      fault_retire_q    <= finish && retire;
      late_valid_q      <= finish && slot_over_q;
      pass_start_q      <= run_start && run_index == '0 && !run_rerun;
      pass_end_q        <= (finish && !rerun_next && pass_last) || (retire_refused && pass_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transient_array_q <= ARRAY_UBTB;
      fault_q           <= '0;
      fault_way_q       <= '0;
    end else if (finish) begin
      transient_array_q <= run_slice_q.array;
      fault_q.array     <= run_slice_q.array;
      fault_q.bank      <= repeated ? last_bank_q : miss_bank_q;
      fault_q.row       <= repeated ? last_row_q : miss_row_q;
      fault_q.bit_index <= repeated ? last_bit_q : miss_bit_q;
      fault_way_q       <= retire ? fault_ways : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (sweep_end) begin
      init_done_q <= 1'b1;
    end
  end

  // Drive the ports
  always_comb begin
    for (int unsigned array = 0; array < ARRAYS; array++) begin
      bist_safety_maint[array] = '0;
      if (sweep_offer[array]) begin
        bist_safety_maint[array].request_valid     = 1'b1;
        bist_safety_maint[array].request.op        = MAINT_INVALIDATE;
        bist_safety_maint[array].request.forced    = 1'b1;
        bist_safety_maint[array].request.all_banks = 1'b1;
        bist_safety_maint[array].request.row       = sweep_row_q[array];
      end
      if (run_slice_q.array == array_id_e'(array)) begin
        bist_safety_maint[array].offline.valid = run_offline;
        bist_safety_maint[array].offline.bank  = run_slice_q.bank;
        bist_safety_maint[array].offline.slice = run_slice_q.slice;
        if (run_offer) begin
          bist_safety_maint[array].request_valid = 1'b1;
          bist_safety_maint[array].request       = run_request;
        end
      end
    end
  end

  assign bist_safety_slice_valid     = run_active;
  assign bist_safety_slice_array     = run_slice_q.array;
  assign bist_safety_slice.valid     = run_active;
  assign bist_safety_slice.bank      = run_slice_q.bank;
  assign bist_safety_slice.slice     = run_slice_q.slice;
  assign bist_safety_hold_p0         = run_offer && forced;
  assign bist_safety_init_done       = init_done_q;
  assign bist_safety_init_done_next  = init_done_q || sweep_end;
  assign bist_safety_running         = run_offline;
  assign bist_safety_transient_valid = transient_valid_q;
  assign bist_safety_transient_array = transient_array_q;
  assign bist_safety_fault_valid     = fault_valid_q;
  assign bist_safety_fault           = fault_q;
  assign bist_safety_fault_retire    = fault_retire_q;
  assign bist_safety_fault_way       = fault_way_q;
  assign bist_safety_late_valid      = late_valid_q;
  assign bist_safety_pass_start      = pass_start_q;
  assign bist_safety_pass_end        = pass_end_q;
  assign bist_safety_slice_index     = run_index_q;
  assign bist_safety_rerun           = run_rerun_q;

  // Lookup errors go to the scrub queues, not here
  logic unused_report_error;

  assign unused_report_error = ^run_report.error;

endmodule
