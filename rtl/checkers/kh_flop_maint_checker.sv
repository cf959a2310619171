// Flop array maintenance checker

module kh_flop_maint_checker
  import kh_safety_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned WIDTH   = 69
) (
    input logic clk,
    input logic rst_n,

    input array_maint_t  maint,
    input array_report_t report,

    input logic [ENTRIES-1:0][WIDTH-1:0] entry,
    input logic [ENTRIES-1:0]            write,
    input logic [ENTRIES-1:0]            clear
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES);

  typedef logic [INDEX_WIDTH-1:0] entry_index_t;

  logic         take_read;
  logic         take_write;
  logic         take_invalidate;
  entry_index_t request_index;

  assign request_index = maint.request.row[INDEX_WIDTH-1:0];
  assign take_read = maint.request_valid &&
      (maint.request.op == MAINT_READ || maint.request.op == MAINT_SCRUB);
  assign take_write = maint.request_valid && maint.request.op == MAINT_WRITE;
  assign take_invalidate = maint.request_valid && maint.request.op == MAINT_INVALIDATE;

  // Expected compare of a read, from the row as it stood when the read was taken
  logic                       expect_mismatch;
  logic [MAINT_BIT_WIDTH-1:0] expect_bit;
  logic [          WIDTH-1:0] read_row_q;
  logic                       read_background_q;
  logic [          WIDTH-1:0] difference;

  always_ff @(posedge clk) begin
    read_row_q        <= entry[request_index];
    read_background_q <= maint.request.background;
  end

  assign difference = read_row_q ^ {WIDTH{read_background_q}};

  always_ff @(posedge clk) begin
    expect_mismatch <= |difference;
    expect_bit      <= '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (difference[bit_index] && (difference & ((WIDTH'(1) << bit_index) - 1'b1)) == '0) begin
        expect_bit <= MAINT_BIT_WIDTH'(bit_index);
      end
    end
  end

  // Check the request and response timing
  always_ready :
  assert property (report.request_ready);

  response_after_read :
  assert property (take_read |-> ##MAINT_READ_LATENCY report.response_valid &&
                   report.response.op == $past(
      maint.request.op, MAINT_READ_LATENCY
  ) && report.response.row == $past(
      maint.request.row, MAINT_READ_LATENCY
  ) && report.response.bank == $past(
      maint.request.bank, MAINT_READ_LATENCY
  ));

  response_only_after_read :
  assert property (report.response_valid |-> $past(take_read, MAINT_READ_LATENCY));

  read_compare :
  assert property (report.response_valid && report.response.op == MAINT_READ |->
                   report.response.mismatch == expect_mismatch &&
                   report.response.mismatch_groups == MAINT_GROUPS'(expect_mismatch) &&
                   report.response.mismatch_bit == (expect_mismatch ? expect_bit : '0));

  scrub_no_compare :
  assert property (report.response_valid && report.response.op == MAINT_SCRUB |->
                   !report.response.mismatch && report.response.mismatch_groups == '0 &&
                   report.response.mismatch_bit == '0);

  // Check the writes
  write_decoded :
  assert property (write == (take_write ? ENTRIES'(1) << request_index : '0));

  write_stored :
  assert property (take_write |=> entry[$past(
      request_index
  )] == {WIDTH{$past(
      maint.request.background
  )}});

  invalidate_stored :
  assert property (take_invalidate && !maint.offline.valid |=> entry[$past(request_index)] == '0);

  scrub_repairs :
  assert property (report.response_valid && report.response.op == MAINT_SCRUB &&
                   !maint.offline.valid && !write[report.response.row[INDEX_WIDTH-1:0]] |=>
                   !(^entry[$past(
      report.response.row[INDEX_WIDTH-1:0]
  )]));

  clear_only_for_request :
  assert property (clear != '0 |-> (take_invalidate && !maint.offline.valid) ||
                   (report.response_valid && report.response.op == MAINT_SCRUB));

  // Check the offline handshake
  offline_ready_timing :
  assert property (report.offline_ready == ($past(maint.offline.valid) && maint.offline.valid));

  // An injected single-bit flip leaves odd parity, so only rows with even parity are held to this
  for (genvar row = 0; row < ENTRIES; row++) begin : g_row
    offline_row_held :
    assert property (maint.offline.valid && !write[row] && !clear[row] |=> entry[row] == $past(
        entry[row]
    ) || ^entry[row]);
  end

  // Cover the operations
  write_seen :
  cover property (take_write && maint.offline.valid);

  mismatch_seen :
  cover property (report.response_valid && report.response.mismatch);

  scrub_repair_seen :
  cover property (report.response_valid && report.response.op == MAINT_SCRUB && clear != '0);

endmodule
