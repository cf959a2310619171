// Scrub queue of one RAM array of the prediction pipeline

module kh_safety_scrub
  import kh_pkg::*;
  import kh_safety_pkg::*;
#(
    // The BTB reports two sets a cycle and takes its bank from set bits 1:0
    parameter bit TWO_SETS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Lookup errors of the array, units outside the array masked
    input array_error_t error,

    // Rows under test, and the slice that BIST shows before it starts
    input maint_offline_t offline,
    input maint_offline_t slice,

    // Head taken, and the scrub responses of the array
    input logic            scrub_taken,
    input logic            scrub_response_valid,
    input maint_response_t scrub_response,

    // Head of the queue, offered unless its bank is busy or its row is offline
    output logic           head_valid,
    output maint_request_t head_request,

    // Units counted by the scrub rules
    output logic [ERROR_UNITS-1:0] counted_corrected,
    output logic [ERROR_UNITS-1:0] counted_detected,

    // Levels from the queue flops: the hold of P0 (a BTB scrub queued or in progress, or the queue
    // at the hold level) and a scrub to the rows of the slice
    output logic hold,
    output logic slice_busy
);

  localparam int unsigned BANKS = TWO_SETS ? 4 : 2;
  localparam int unsigned BANK_SELECT_WIDTH = TWO_SETS ? 2 : 1;

  typedef struct packed {
    logic [MAINT_BANK_WIDTH-1:0] bank;
    logic [MAINT_ROW_WIDTH-1:0]  row;
  } scrub_row_t;

  // Rows of a slice: its bank and the row bits above the 64 rows
  function automatic logic row_in_slice(scrub_row_t entry, logic [MAINT_BANK_WIDTH-1:0] bank,
                                        logic [MAINT_SLICE_WIDTH-1:0] slice_number);
    return entry.bank == bank && entry.row[MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH] == slice_number;
  endfunction

  // Queue: entries 0 to the fill level are valid, entry 0 is the head. One scrub a bank is in
  // progress at a time, from the cycle it is taken to its response.
  scrub_row_t [SCRUB_QUEUE_DEPTH-1:0]                      entry_q;
  logic       [SCRUB_QUEUE_DEPTH-1:0]                      valid_q;
  logic       [            BANKS-1:0]                      progress_valid_q;
  logic       [            BANKS-1:0][MAINT_ROW_WIDTH-1:0] progress_row_q;

  // Rows of the report: the BTB's set A in units 3:0 and set B in units 7:4, every other
  // array one row from index bit 0 for the bank and the bits above for the row
  scrub_row_t [                  1:0]                      report_row;
  logic       [                  1:0][    ERROR_UNITS-1:0] row_corrected;
  logic       [                  1:0][    ERROR_UNITS-1:0] row_detected;

  if (TWO_SETS) begin : g_two_sets
    localparam int unsigned SET_UNITS = RETIRE_WAYS;
    localparam logic [ERROR_UNITS-1:0] SET_A_UNITS = ERROR_UNITS'((1 << SET_UNITS) - 1);
    localparam logic [ERROR_UNITS-1:0] SET_B_UNITS = SET_A_UNITS << SET_UNITS;

    logic [BTB_SET_INDEX_WIDTH-1:0] set_a;
    logic [BTB_SET_INDEX_WIDTH-1:0] set_b;

    assign set_a              = error.index[BTB_SET_INDEX_WIDTH-1:0];
    assign set_b              = kh_bpu_pkg::btb_next_set(set_a, error.index[BTB_SET_INDEX_WIDTH]);
    assign report_row[0].bank = set_a[MAINT_BANK_WIDTH-1:0];
    assign report_row[0].row  = MAINT_ROW_WIDTH'(set_a[BTB_SET_INDEX_WIDTH-1:MAINT_BANK_WIDTH]);
    assign report_row[1].bank = set_b[MAINT_BANK_WIDTH-1:0];
    assign report_row[1].row  = MAINT_ROW_WIDTH'(set_b[BTB_SET_INDEX_WIDTH-1:MAINT_BANK_WIDTH]);
    assign row_corrected[0]   = error.corrected & SET_A_UNITS;
    assign row_corrected[1]   = error.corrected & SET_B_UNITS;
    assign row_detected[0]    = error.detected & SET_A_UNITS;
    assign row_detected[1]    = error.detected & SET_B_UNITS;

  end else begin : g_one_row
    assign report_row[0].bank = MAINT_BANK_WIDTH'(error.index[0]);
    assign report_row[0].row  = error.index[ERROR_INDEX_WIDTH-1:1];
    assign report_row[1]      = '0;
    assign row_corrected[0]   = error.corrected;
    assign row_corrected[1]   = '0;
    assign row_detected[0]    = error.detected;
    assign row_detected[1]    = '0;
  end

  // Count and queue each reported row that has no scrub queued or in progress
  logic [1:0] row_reported;
  logic [1:0] row_pending;
  logic [1:0] row_offline;
  logic [1:0] row_push;

  always_comb begin
    counted_corrected = '0;
    counted_detected  = '0;
    for (int unsigned r = 0; r < 2; r++) begin
      row_reported[r] = error.valid && |(row_corrected[r] | row_detected[r]);
      row_pending[r] = progress_valid_q[report_row[r].bank[BANK_SELECT_WIDTH-1:0]] &&
          progress_row_q[report_row[r].bank[BANK_SELECT_WIDTH-1:0]] == report_row[r].row;
      for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
        if (valid_q[i] && entry_q[i] == report_row[r]) row_pending[r] = 1'b1;
      end
      row_offline[r] = offline.valid && row_in_slice(report_row[r], offline.bank, offline.slice);
      row_push[r] = row_reported[r] && !row_pending[r] && !row_offline[r];
      if (row_reported[r] && !row_pending[r]) begin
        counted_corrected = counted_corrected | row_corrected[r];
        counted_detected  = counted_detected | row_detected[r];
      end
    end
  end

  // Offer the head unless its bank has a scrub in progress or its row is offline
  logic                         head_offline;
  logic [BANK_SELECT_WIDTH-1:0] head_bank;

  assign head_bank    = entry_q[0].bank[BANK_SELECT_WIDTH-1:0];
  assign head_offline = offline.valid && row_in_slice(entry_q[0], offline.bank, offline.slice);
  assign head_valid   = valid_q[0] && !progress_valid_q[head_bank] && !head_offline;

  always_comb begin
    head_request      = '0;
    head_request.op   = MAINT_SCRUB;
    head_request.bank = entry_q[0].bank;
    head_request.row  = entry_q[0].row;
  end

  // Next queue: shift out a head that is taken or offline, then append the pushes at the first
  // free entries. Rows behind the head that go offline leave when they reach the head, which keeps
  // the offline compare off the shift.
  logic                               head_drop;
  scrub_row_t [SCRUB_QUEUE_DEPTH-1:0] entry_shift;
  logic       [SCRUB_QUEUE_DEPTH-1:0] valid_shift;
  logic       [SCRUB_QUEUE_DEPTH-1:0] first_free;
  logic       [SCRUB_QUEUE_DEPTH-1:0] second_free;
  scrub_row_t                         push_first;
  scrub_row_t                         push_second;
  logic                               push_first_valid;
  logic                               push_second_valid;
  scrub_row_t [SCRUB_QUEUE_DEPTH-1:0] entry_d;
  logic       [SCRUB_QUEUE_DEPTH-1:0] valid_d;
  logic                               taken_q;

  // The taken head leaves the queue one cycle later, from a flop, which keeps the array's ready off
  // the queue shift. Its bank shows the scrub in progress meanwhile, so the head is not offered
  // again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= scrub_taken;
    end
  end

  assign head_drop = valid_q[0] && (taken_q || head_offline);

  always_comb begin
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      if (head_drop) begin
        entry_shift[i] = (i + 1 < SCRUB_QUEUE_DEPTH) ? entry_q[i+1] : entry_q[i];
        valid_shift[i] = (i + 1 < SCRUB_QUEUE_DEPTH) ? valid_q[i+1] : 1'b0;
      end else begin
        entry_shift[i] = entry_q[i];
        valid_shift[i] = valid_q[i];
      end
    end
  end

  // Place the first push at the first free entry and the second behind it
  always_comb begin
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      first_free[i]  = !valid_shift[i] && (i == 0 || valid_shift[i-1]);
      second_free[i] = i > 0 && first_free[i-1];
    end
    push_first_valid  = row_push[0] || row_push[1];
    push_first        = row_push[0] ? report_row[0] : report_row[1];
    push_second_valid = row_push[0] && row_push[1];
    push_second       = report_row[1];
  end

  // The checker asserts that a push never meets a full queue
  always_comb begin
    entry_d = entry_shift;
    valid_d = valid_shift;
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      if (push_first_valid && first_free[i]) begin
        entry_d[i] = push_first;
        valid_d[i] = 1'b1;
      end
      if (push_second_valid && second_free[i]) begin
        entry_d[i] = push_second;
        valid_d[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= entry_d;
  end

  // Scrubs in progress: taken until the response, or until the row goes offline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_valid_q <= '0;
      progress_row_q   <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (scrub_taken && head_bank == BANK_SELECT_WIDTH'(b)) begin
          progress_valid_q[b] <= 1'b1;
          progress_row_q[b]   <= entry_q[0].row;
        end else if (progress_valid_q[b] &&
                     ((scrub_response_valid &&
                       scrub_response.bank == MAINT_BANK_WIDTH'(b) &&
                       scrub_response.row == progress_row_q[b]) ||
                      (offline.valid && offline.bank == MAINT_BANK_WIDTH'(b) &&
                       progress_row_q[b][MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH] ==
                       offline.slice))) begin
          progress_valid_q[b] <= 1'b0;
        end
      end
    end
  end

  // Levels for the hold and for the slice start
  always_comb begin
    hold       = valid_q[SCRUB_HOLD_LEVEL-1] || (TWO_SETS && (|valid_q || |progress_valid_q));
    slice_busy = 1'b0;
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      if (valid_q[i] && row_in_slice(entry_q[i], slice.bank, slice.slice)) slice_busy = 1'b1;
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (progress_valid_q[b] && slice.bank == MAINT_BANK_WIDTH'(b) &&
          progress_row_q[b][MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH] == slice.slice) begin
        slice_busy = 1'b1;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{slice.valid, scrub_response.op, scrub_response.mismatch,
                           scrub_response.mismatch_groups, scrub_response.mismatch_bit};

endmodule
