// Scrub queue rules checker

module kh_scrub_queue_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
#(
    parameter bit TWO_SETS = 1'b0,
    localparam int unsigned ROW_BITS = MAINT_BANK_WIDTH + MAINT_ROW_WIDTH,
    localparam int unsigned BANKS = TWO_SETS ? 4 : 2
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input maint_offline_t  offline,
    input maint_offline_t  slice,
    input logic            scrub_response_valid,
    input maint_response_t scrub_response,
    input logic            head_valid,
    input maint_request_t  head_request,
    input logic            slice_busy,

    // Queue
    input logic [SCRUB_QUEUE_DEPTH-1:0]                      valid_q,
    input logic [SCRUB_QUEUE_DEPTH-1:0][       ROW_BITS-1:0] entry_q,
    input logic [            BANKS-1:0]                      progress_valid_q,
    input logic [            BANKS-1:0][MAINT_ROW_WIDTH-1:0] progress_row_q,
    input logic                                              taken_q,
    input logic [                  1:0]                      row_reported,
    input logic [                  1:0]                      row_push,
    input logic [                  1:0][       ROW_BITS-1:0] report_row
);

  localparam int unsigned BANK_SELECT_WIDTH = TWO_SETS ? 2 : 1;

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Row fields
  function automatic logic [MAINT_BANK_WIDTH-1:0] bank_of(logic [ROW_BITS-1:0] row);
    return row[ROW_BITS-1:MAINT_ROW_WIDTH];
  endfunction

  function automatic logic [MAINT_SLICE_WIDTH-1:0] slice_of(logic [ROW_BITS-1:0] row);
    return row[MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH];
  endfunction

  // Find a row in the queue or in progress
  function automatic logic pending(logic [ROW_BITS-1:0] row,
                                   logic [SCRUB_QUEUE_DEPTH-1:0] valid,
                                   logic [SCRUB_QUEUE_DEPTH-1:0][ROW_BITS-1:0] entry,
                                   logic [BANKS-1:0] progress_valid,
                                   logic [BANKS-1:0][MAINT_ROW_WIDTH-1:0] progress_row);
    logic found;
    logic [BANK_SELECT_WIDTH-1:0] bank;
    found = 1'b0;
    bank = bank_of(row)[BANK_SELECT_WIDTH-1:0];
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      if (valid[i] && entry[i] == row) found = 1'b1;
    end
    if (int'(bank_of(row)) < BANKS && progress_valid[bank] &&
        progress_row[bank] == row[MAINT_ROW_WIDTH-1:0]) begin
      found = 1'b1;
    end
    return found;
  endfunction

  // Tell whether a row is offline or has its scrub answered in this cycle
  function automatic logic released(logic [ROW_BITS-1:0] row, maint_offline_t rows_offline,
                                    logic response_valid, maint_response_t response);
    return (rows_offline.valid && rows_offline.bank == bank_of(row) &&
            rows_offline.slice == slice_of(row)) ||
        (response_valid && response.bank == bank_of(row) &&
         response.row == row[MAINT_ROW_WIDTH-1:0]);
  endfunction

  // Rows that must still be pending in the next cycle: reported, queued or running, and neither
  // offline nor answered in this cycle
  localparam int unsigned KEPT_ROWS = SCRUB_QUEUE_DEPTH + BANKS + 2;

  logic [KEPT_ROWS-1:0]               keep_valid;
  logic [KEPT_ROWS-1:0][ROW_BITS-1:0] keep_row;
  logic [KEPT_ROWS-1:0]               keep_valid_q;
  logic [KEPT_ROWS-1:0][ROW_BITS-1:0] keep_row_q;
  logic                               row_lost;

  always_comb begin
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      keep_row[i]   = entry_q[i];
      keep_valid[i] = valid_q[i];
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      keep_row[SCRUB_QUEUE_DEPTH+b]   = {MAINT_BANK_WIDTH'(b), progress_row_q[b]};
      keep_valid[SCRUB_QUEUE_DEPTH+b] = progress_valid_q[b];
    end
    for (int unsigned r = 0; r < 2; r++) begin
      keep_row[SCRUB_QUEUE_DEPTH+BANKS+r]   = report_row[r];
      keep_valid[SCRUB_QUEUE_DEPTH+BANKS+r] = row_reported[r];
    end
    for (int unsigned k = 0; k < KEPT_ROWS; k++) begin
      if (released(keep_row[k], offline, scrub_response_valid, scrub_response)) begin
        keep_valid[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_valid_q <= '0;
    end else begin
      keep_valid_q <= keep_valid;
    end
  end

  always_ff @(posedge clk) begin
    keep_row_q <= keep_row;
  end

  always_comb begin
    row_lost = 1'b0;
    for (int unsigned k = 0; k < KEPT_ROWS; k++) begin
      if (keep_valid_q[k] &&
          !pending(keep_row_q[k], valid_q, entry_q, progress_valid_q, progress_row_q)) begin
        row_lost = 1'b1;
      end
    end
  end

  // Judge the slice rules only for a slice that started after its rows showed no scrub, as the
  // scheduler starts it
  maint_offline_t offline_q;
  maint_offline_t slice_q;
  logic           slice_busy_q;
  logic           clean_start_q;
  logic           clean_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_q     <= '0;
      slice_q       <= '0;
      slice_busy_q  <= 1'b0;
      clean_start_q <= 1'b0;
    end else begin
      offline_q     <= offline;
      slice_q       <= slice;
      slice_busy_q  <= slice_busy;
      clean_start_q <= clean_start;
    end
  end

  always_comb begin
    clean_start = clean_start_q;
    if (offline.valid && (!offline_q.valid || offline.bank != offline_q.bank ||
                          offline.slice != offline_q.slice)) begin
      clean_start = slice_q.valid && slice_q.bank == offline.bank &&
          slice_q.slice == offline.slice && !slice_busy_q;
    end
  end

  // Count the duplicates and the rows of the slice
  logic duplicate;
  logic slice_pending;
  logic offline_progress;
  int unsigned queued_count;

  always_comb begin
    duplicate = 1'b0;
    slice_pending = 1'b0;
    offline_progress = 1'b0;
    queued_count = 0;
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      queued_count += int'(valid_q[i]);
      for (int unsigned j = i + 1; j < SCRUB_QUEUE_DEPTH; j++) begin
        if (valid_q[i] && valid_q[j] && entry_q[i] == entry_q[j]) duplicate = 1'b1;
      end
      if (valid_q[i] && !(i == 0 && taken_q) && int'(bank_of(entry_q[i])) < BANKS &&
          progress_valid_q[bank_of(entry_q[i])[BANK_SELECT_WIDTH-1:0]] &&
          progress_row_q[bank_of(entry_q[i])[BANK_SELECT_WIDTH-1:0]] ==
          entry_q[i][MAINT_ROW_WIDTH-1:0]) begin
        duplicate = 1'b1;
      end
      if (valid_q[i] && bank_of(entry_q[i]) == slice.bank &&
          slice_of(entry_q[i]) == slice.slice) begin
        slice_pending = 1'b1;
      end
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (progress_valid_q[b] && slice.bank == MAINT_BANK_WIDTH'(b) &&
          progress_row_q[b][MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH] == slice.slice) begin
        slice_pending = 1'b1;
      end
      if (progress_valid_q[b] && offline.valid && offline.bank == MAINT_BANK_WIDTH'(b) &&
          progress_row_q[b][MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH] == offline.slice) begin
        offline_progress = 1'b1;
      end
    end
  end

  // Keep the valid entries a prefix naming banks of the array, and a taken head in progress
  logic queue_rows_valid;

  always_comb begin
    logic [BANK_SELECT_WIDTH-1:0] head_bank;
    head_bank = bank_of(entry_q[0])[BANK_SELECT_WIDTH-1:0];
    queue_rows_valid = (valid_q & (valid_q + 1'b1)) == '0;
    if (taken_q && !(valid_q[0] && progress_valid_q[head_bank] &&
                     progress_row_q[head_bank] == entry_q[0][MAINT_ROW_WIDTH-1:0])) begin
      queue_rows_valid = 1'b0;
    end
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) begin
      if (valid_q[i] && int'(bank_of(entry_q[i])) >= BANKS) queue_rows_valid = 1'b0;
    end
  end

  scrub_queue_rows_valid :
  assert property (queue_rows_valid);

  // Queue each row once
  scrub_queued_once :
  assert property (!duplicate);

  // Keep every reported, queued and running row until its answer or its slice
  scrub_never_dropped :
  assert property (!row_lost);

  scrub_no_overflow :
  assert property (queued_count - int'(taken_q && valid_q[0]) + int'(row_push[0]) +
                   int'(row_push[1]) <= SCRUB_QUEUE_DEPTH);

  // Show the slice busy exactly while a row of it is pending
  scrub_slice_busy_exact :
  assert property (slice_busy == slice_pending);

  // Never run or offer a scrub inside the slice under test
  scrub_none_over_slice :
  assert property (clean_start |-> !offline_progress);

  scrub_no_offer_offline :
  assert property (clean_start |->
                   !(head_valid && offline.valid && head_request.bank == offline.bank &&
                     head_request.row[MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH] == offline.slice));

endmodule
