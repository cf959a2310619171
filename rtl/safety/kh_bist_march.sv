// March C- sequencer of a BIST run

module kh_bist_march
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice of the run, loaded before it starts
    input logic                             bist_march_load,
    input logic [MAINT_SLICE_ROW_WIDTH-1:0] bist_march_row_mask,
    input logic [     MAINT_BANK_WIDTH-1:0] bist_march_bank,
    input logic [    MAINT_SLICE_WIDTH-1:0] bist_march_slice,

    // Operations offered and taken
    input  logic                                      bist_march_active,
    input  logic                                      bist_march_taken,
    input  logic                                      bist_march_may_force,
    input  logic           [SLICE_INTERVAL_WIDTH-1:0] bist_march_slot_left,
    output maint_request_t                            march_bist_request,
    output logic                                      march_bist_last,
    output logic                                      march_bist_forced
);

  localparam int unsigned RUN_OPERATIONS = MARCH_OPERATIONS * MAINT_SLICE_ROWS;
  localparam int unsigned OPERATION_COUNT_WIDTH = $clog2(RUN_OPERATIONS + 1);

  typedef logic [OPERATION_COUNT_WIDTH-1:0] operation_count_t;
  typedef logic [MAINT_SLICE_ROW_WIDTH-1:0] slice_row_t;
  typedef logic [SLICE_INTERVAL_WIDTH-1:0] interval_t;

  // Elements: write 0 up, (r0 w1) up, (r1 w0) up, (r0 w1) down, (r1 w0) down, r0
  typedef enum logic [2:0] {
    ELEMENT_WRITE_0,
    ELEMENT_UP_0_1,
    ELEMENT_UP_1_0,
    ELEMENT_DOWN_0_1,
    ELEMENT_DOWN_1_0,
    ELEMENT_READ_0
  } element_e;

  // Step the position of the next operation
  element_e         element_q;
  logic             phase_q;
  slice_row_t       row_index_q;
  operation_count_t operations_left_q;
  logic             element_single;
  logic             element_down;
  logic             row_last;

  assign element_single = element_q inside {ELEMENT_WRITE_0, ELEMENT_READ_0};
  assign element_down   = element_q inside {ELEMENT_DOWN_0_1, ELEMENT_DOWN_1_0};
  assign row_last       = row_index_q == bist_march_row_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_q         <= ELEMENT_WRITE_0;
      phase_q           <= 1'b0;
      row_index_q       <= '0;
      operations_left_q <= '0;
    end else if (bist_march_load) begin
      element_q <= ELEMENT_WRITE_0;
      phase_q <= 1'b0;
      row_index_q <= '0;
      operations_left_q <= operation_count_t'(MARCH_OPERATIONS) *
          (operation_count_t'(bist_march_row_mask) + 1'b1);
    end else if (bist_march_taken) begin
      operations_left_q <= operations_left_q - 1'b1;
      if (!element_single && !phase_q) begin
        phase_q <= 1'b1;
      end else begin
        phase_q     <= 1'b0;
        row_index_q <= row_last ? '0 : row_index_q + 1'b1;
        if (row_last && element_q != ELEMENT_READ_0) element_q <= element_e'(element_q + 1'b1);
      end
    end
  end

  assign march_bist_last = bist_march_taken && operations_left_q == operation_count_t'(1);

  // Force the rest of the run once the slot has no more room than its operations and the margin
  logic forced_q;
  logic force_now;

  assign force_now = bist_march_may_force &&
      bist_march_slot_left < interval_t'(operations_left_q) + interval_t'(FORCE_MARGIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_q <= 1'b0;
    end else if (bist_march_load) begin
      forced_q <= 1'b0;
    end else if (bist_march_active && force_now) begin
      forced_q <= 1'b1;
    end
  end

  assign march_bist_forced = forced_q;

  // Form the operation
  slice_row_t row_offset;

  assign row_offset = element_down ? (~row_index_q & bist_march_row_mask) : row_index_q;

  always_comb begin
    march_bist_request            = '0;
    march_bist_request.forced     = forced_q;
    march_bist_request.bank       = bist_march_bank;
    march_bist_request.row        = {bist_march_slice, row_offset};
    march_bist_request.op         = MAINT_READ;
    march_bist_request.background = 1'b0;
    case (element_q)
      ELEMENT_WRITE_0: march_bist_request.op = MAINT_WRITE;
      ELEMENT_UP_0_1, ELEMENT_DOWN_0_1: begin
        march_bist_request.op         = phase_q ? MAINT_WRITE : MAINT_READ;
        march_bist_request.background = phase_q;
      end
      ELEMENT_UP_1_0, ELEMENT_DOWN_1_0: begin
        march_bist_request.op         = phase_q ? MAINT_WRITE : MAINT_READ;
        march_bist_request.background = !phase_q;
      end
      default:         ;
    endcase
  end

endmodule
