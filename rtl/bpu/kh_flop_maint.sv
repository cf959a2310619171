// Flop array maintenance port

module kh_flop_maint
  import kh_safety_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned WIDTH   = 69
) (
    input logic clk,
    input logic rst_n,

    // Controller
    input  array_maint_t  maint,
    input  array_error_t  error,
    output array_report_t report,

    // Entries as stored and the maintenance writes of this cycle
    input  logic [ENTRIES-1:0][WIDTH-1:0] entry,
    output logic                          offline,
    output logic [ENTRIES-1:0]            write,
    output logic [  WIDTH-1:0]            write_entry,
    output logic [ENTRIES-1:0]            clear
);

  localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES);

  typedef logic [INDEX_WIDTH-1:0] entry_index_t;

  // Decode the request; every request is taken in its cycle
  logic         take_write;
  logic         take_invalidate;
  logic         take_read;
  entry_index_t request_index;

  assign offline = maint.offline.valid;
  assign request_index = maint.request.row[INDEX_WIDTH-1:0];
  assign take_write = maint.request_valid && maint.request.op == MAINT_WRITE;
  assign take_invalidate = maint.request_valid && maint.request.op == MAINT_INVALIDATE;
  assign take_read       = maint.request_valid &&
      (maint.request.op == MAINT_READ || maint.request.op == MAINT_SCRUB);

  // Stage 1: the row as read in the cycle the request was taken
  typedef struct packed {
    maint_op_e                   op;
    logic                        background;
    logic [MAINT_BANK_WIDTH-1:0] bank;
    logic [MAINT_ROW_WIDTH-1:0]  row;
  } read_request_t;

  logic read_valid_q;
  read_request_t read_request_q;
  logic [WIDTH-1:0] read_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= take_read;
    end
  end

  always_ff @(posedge clk) begin
    if (take_read) begin
      read_request_q.op         <= maint.request.op;
      read_request_q.background <= maint.request.background;
      read_request_q.bank       <= maint.request.bank;
      read_request_q.row        <= maint.request.row;
      read_entry_q              <= entry[request_index];
    end
  end

  // Compare with the background and find the lowest differing bit
  logic [WIDTH-1:0] difference;
  maint_response_t response_next;

  assign difference = read_entry_q ^ {WIDTH{read_request_q.background}};

  always_comb begin
    logic [MAINT_BIT_WIDTH-1:0] lowest;
    lowest = '0;
    for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (difference[bit_index]) lowest = MAINT_BIT_WIDTH'(bit_index);
    end
    response_next      = '0;
    response_next.op   = read_request_q.op;
    response_next.bank = read_request_q.bank;
    response_next.row  = read_request_q.row;
    if (read_request_q.op == MAINT_READ && |difference) begin
      response_next.mismatch        = 1'b1;
      response_next.mismatch_groups = MAINT_GROUPS'(1);
      response_next.mismatch_bit    = lowest;
    end
  end

  // Stage 2: the response
  logic            response_valid_q;
  maint_response_t response_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q <= '0;
    end else if (read_valid_q) begin
      response_q <= response_next;
    end
  end

  // A scrub repairs its row in its response cycle: an entry with odd parity is written as zero
  logic         scrub_clear;
  entry_index_t scrub_index;

  assign scrub_index = response_q.row[INDEX_WIDTH-1:0];
  assign scrub_clear = response_valid_q && response_q.op == MAINT_SCRUB && !offline &&
      ^entry[scrub_index];

  // Writes of this cycle; a write taken now is newer than a scrub taken two cycles ago
  always_comb begin
    write = '0;
    clear = '0;
    if (take_write) write[request_index] = 1'b1;
    if (take_invalidate && !offline) clear[request_index] = 1'b1;
    if (scrub_clear) clear[scrub_index] = 1'b1;
  end

  assign write_entry = {WIDTH{maint.request.background}};

  // Rows go out of use at once, so the slice can start in the next cycle
  logic offline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_q <= 1'b0;
    end else begin
      offline_q <= maint.offline.valid;
    end
  end

  always_comb begin
    report                = '0;
    report.request_ready  = 1'b1;
    report.response_valid = response_valid_q;
    report.response       = response_q;
    report.offline_ready  = offline_q && maint.offline.valid;
    report.error          = error;
  end

  // One bank, one slice: the bank, slice and forcing fields do not matter here
  logic unused_request;

  assign unused_request = ^{maint.request.forced, maint.request.all_banks,
                            maint.offline.bank, maint.offline.slice};

endmodule
