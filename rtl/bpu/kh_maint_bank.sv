// Maintained bank port

module kh_maint_bank
  import kh_safety_pkg::*;
#(
    parameter int unsigned ROWS = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned UNITS = 2,
    parameter int unsigned BANK = 0,
    parameter int unsigned BANK_WIDTH = 1,
    localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Maintenance request and offline rows of the array
    input  array_maint_t    unit_bank_maint,
    output logic            bank_unit_request_ready,
    input  logic            unit_bank_request_taken,
    output logic            bank_unit_response_valid,
    output maint_response_t bank_unit_response,
    output logic            bank_unit_offline_ready,
    output array_error_t    bank_unit_error,

    // Lookup of a row of this bank, its row in P1 and the units in error
    input  logic                 unit_bank_lookup_valid_p0,
    input  logic [ROW_WIDTH-1:0] unit_bank_lookup_row_p0,
    output logic [    WIDTH-1:0] bank_unit_row_p1,
    output logic [    UNITS-1:0] bank_unit_errors_p1,

    // Training write
    input  logic                 unit_bank_write_valid,
    input  logic [ROW_WIDTH-1:0] unit_bank_write_row,
    input  logic [    WIDTH-1:0] unit_bank_write_data,
    output logic                 bank_unit_write_ready,

    // RAM port
    output logic                 bank_ram_enable,
    output logic                 bank_ram_write_enable,
    output logic [ROW_WIDTH-1:0] bank_ram_address,
    output logic [    WIDTH-1:0] bank_ram_write_data,
    input  logic [    WIDTH-1:0] ram_bank_read_data
);

  localparam int unsigned UNIT_WIDTH = WIDTH / UNITS;
  localparam int unsigned SLICE_ROW_WIDTH = MAINT_SLICE_ROW_WIDTH;
  localparam int unsigned BIT_WIDTH = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int unsigned SLICE_SHIFT = (ROWS > MAINT_SLICE_ROWS) ? SLICE_ROW_WIDTH : 0;

  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [WIDTH-1:0] word_t;
  typedef logic [UNITS-1:0] unit_mask_t;

  // Even parity of every unit
  function automatic unit_mask_t unit_errors(word_t word);
    unit_mask_t errors;
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      errors[unit] = ^word[unit*UNIT_WIDTH+:UNIT_WIDTH];
    end
    return errors;
  endfunction

  // Rows of the slice under test; a bank of fewer than 64 rows is one slice
  function automatic logic row_offline(maint_offline_t offline, row_t row);
    logic [MAINT_SLICE_WIDTH-1:0] slice;
    slice = MAINT_SLICE_WIDTH'(row >> SLICE_SHIFT);
    return offline.valid && offline.bank == MAINT_BANK_WIDTH'(BANK) &&
        (ROWS <= MAINT_SLICE_ROWS || slice == offline.slice);
  endfunction

  // Lowest set bit of a word, found from its isolated lowest one
  function automatic logic [BIT_WIDTH-1:0] lowest_bit(word_t word);
    word_t                 lowest;
    logic  [BIT_WIDTH-1:0] position;
    lowest   = word & (~word + WIDTH'(1));
    position = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      position |= BIT_WIDTH'(bit_index) & {BIT_WIDTH{lowest[bit_index]}};
    end
    return position;
  endfunction

  maint_request_t request;
  row_t           request_row;

  assign request     = unit_bank_maint.request;
  assign request_row = request.row[ROW_WIDTH-1:0];

  // Scrub and read in flight
  logic                            pending_valid_q;
  logic                            pending_write_q;
  maint_op_e                       pending_op_q;
  logic                            pending_background_q;
  logic      [MAINT_ROW_WIDTH-1:0] pending_row_q;
  logic                            writeback_valid_q;
  row_t                            writeback_row_q;
  word_t                           writeback_data_q;
  logic                            bank_held;

  assign bank_held = (pending_valid_q && pending_write_q) || writeback_valid_q;

  // Classify the request for this bank
  logic request_targets;
  logic request_high;
  logic request_drop_op;
  logic request_offline;

  assign request_targets = unit_bank_maint.request_valid &&
      (request.bank == MAINT_BANK_WIDTH'(BANK) ||
       (request.all_banks && request.op == MAINT_INVALIDATE));
  assign request_drop_op = request.op == MAINT_SCRUB || request.op == MAINT_INVALIDATE;
  assign request_high = request.forced || request_drop_op;
  assign request_offline = row_offline(unit_bank_maint.offline, request_row);

  // Offline checks of the lookup and the training write
  logic lookup_offline;
  logic write_offline;

  assign lookup_offline = row_offline(unit_bank_maint.offline, unit_bank_lookup_row_p0);
  assign write_offline  = row_offline(unit_bank_maint.offline, unit_bank_write_row);

  // Grant the port: forced, scrub or invalidate, lookup, training write, idle operation
  logic lookup_wants;
  logic write_wants;
  logic request_taken;
  logic request_drop;
  logic request_access;
  logic high_access;
  logic lookup_read;
  logic write_fire;

  assign lookup_wants = unit_bank_lookup_valid_p0 && !lookup_offline;
  assign write_wants = unit_bank_write_valid && !write_offline;

  assign bank_unit_request_ready = !bank_held && (request_high || (!lookup_wants && !write_wants));
  assign request_taken = request_targets && unit_bank_request_taken;
  assign request_drop = request_drop_op && request_offline;
  assign request_access = request_taken && !request_drop;
  assign high_access = request_access && request_high;

  assign lookup_read = lookup_wants && !bank_held && !request_access;

  assign bank_unit_write_ready = write_offline || (!bank_held && !high_access && !lookup_wants);
  assign write_fire = write_wants && bank_unit_write_ready;


  // Drive the RAM
  always_comb begin
    bank_ram_enable       = 1'b0;
    bank_ram_write_enable = 1'b0;
    bank_ram_address      = unit_bank_write_row;
    bank_ram_write_data   = unit_bank_write_data;
    if (writeback_valid_q) begin
      bank_ram_enable       = 1'b1;
      bank_ram_write_enable = 1'b1;
      bank_ram_address      = writeback_row_q;
      bank_ram_write_data   = writeback_data_q;
    end else if (request_access) begin
      bank_ram_enable       = 1'b1;
      bank_ram_write_enable = request.op == MAINT_WRITE || request.op == MAINT_INVALIDATE;
      bank_ram_address      = request_row;
      bank_ram_write_data   = (request.op == MAINT_WRITE) ? {WIDTH{request.background}} : '0;
    end else if (lookup_read) begin
      bank_ram_enable  = 1'b1;
      bank_ram_address = unit_bank_lookup_row_p0;
    end else if (write_fire) begin
      bank_ram_enable       = 1'b1;
      bank_ram_write_enable = 1'b1;
    end
  end

  // Track reads and scrubs to their responses
  logic pending_load;
  logic pending_scrub_write;

  assign pending_load = request_taken && (request.op == MAINT_READ || request.op == MAINT_SCRUB);
  assign pending_scrub_write = request.op == MAINT_SCRUB && !request_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      pending_write_q <= 1'b0;
    end else begin
      pending_valid_q <= pending_load;
      pending_write_q <= pending_load && pending_scrub_write;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_load) begin
      pending_op_q         <= request.op;
      pending_background_q <= request.background;
      pending_row_q        <= request.row;
    end
  end

  // Compare a read and repair a scrubbed row
  word_t           mismatch_bits;
  unit_mask_t      read_unit_errors;
  word_t           repaired_row;
  maint_response_t response_next;

  assign mismatch_bits = ram_bank_read_data ^ {WIDTH{pending_background_q}};
  assign read_unit_errors = unit_errors(ram_bank_read_data);

  always_comb begin
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      repaired_row[unit*UNIT_WIDTH+:UNIT_WIDTH] = read_unit_errors[unit] ? '0 :
          ram_bank_read_data[unit*UNIT_WIDTH+:UNIT_WIDTH];
    end
  end

  always_comb begin
    response_next      = '0;
    response_next.op   = pending_op_q;
    response_next.bank = MAINT_BANK_WIDTH'(BANK);
    response_next.row  = pending_row_q;
    if (pending_op_q == MAINT_READ) begin
      response_next.mismatch        = |mismatch_bits;
      response_next.mismatch_groups = MAINT_GROUPS'(|mismatch_bits);
      response_next.mismatch_bit    = MAINT_BIT_WIDTH'(lowest_bit(mismatch_bits));
    end
  end

  // Register the response and the write-back
  logic            response_valid_q;
  maint_response_t response_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q  <= 1'b0;
      writeback_valid_q <= 1'b0;
    end else begin
      response_valid_q  <= pending_valid_q;
      writeback_valid_q <= pending_valid_q && pending_write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_valid_q) begin
      response_q       <= response_next;
      writeback_row_q  <= pending_row_q[ROW_WIDTH-1:0];
      writeback_data_q <= repaired_row;
    end
  end

  assign bank_unit_response_valid = response_valid_q;
  assign bank_unit_response = response_valid_q ? response_q : '0;

  // Offline rows are out of use one cycle after they are named
  logic offline_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_ready_q <= 1'b0;
    end else begin
      offline_ready_q <= unit_bank_maint.offline.valid;
    end
  end

  assign bank_unit_offline_ready = offline_ready_q;

  // Kept copy of the last lookup's row
  // The row read by a lookup is captured at the end of the cycle after its read, so a held P1 needs
  // no bank. Every write to the row updates the copy, and the copy reads as zero, a clean miss, when
  // the lookup lost its bank or the row is offline.
  logic  lookup_read_q;
  row_t  copy_row_q;
  word_t copy_q;
  word_t view_p1;
  logic  copy_written;
  logic  copy_offline;
  logic  copy_enable;
  word_t copy_next;

  assign view_p1 = lookup_read_q ? ram_bank_read_data : copy_q;
  assign copy_written = bank_ram_write_enable && bank_ram_address == copy_row_q;
  assign copy_offline = row_offline(unit_bank_maint.offline, copy_row_q);
  assign copy_enable = unit_bank_lookup_valid_p0 || lookup_read_q || copy_written || copy_offline;

  always_comb begin
    if (unit_bank_lookup_valid_p0) begin
      copy_next = '0;
    end else if (copy_offline) begin
      copy_next = '0;
    end else if (copy_written) begin
      copy_next = bank_ram_write_data;
    end else begin
      copy_next = view_p1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_read_q <= 1'b0;
      copy_row_q    <= '0;
    end else begin
      lookup_read_q <= lookup_read;
      if (unit_bank_lookup_valid_p0) copy_row_q <= unit_bank_lookup_row_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= '0;
    end else if (copy_enable) begin
      copy_q <= copy_next;
    end
  end

  assign bank_unit_row_p1    = view_p1;
  assign bank_unit_errors_p1 = unit_errors(view_p1);

  // Report the units in error once, one cycle after the check of a bank read
  logic                               error_valid_q;
  logic       [ERROR_INDEX_WIDTH-1:0] error_index_q;
  unit_mask_t                         error_units_q;
  logic                               error_found;

  assign error_found = lookup_read_q && |bank_unit_errors_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= error_found;
    end
  end

  always_ff @(posedge clk) begin
    if (error_found) begin
      error_index_q <= ERROR_INDEX_WIDTH'({copy_row_q, BANK_WIDTH'(BANK)});
      error_units_q <= bank_unit_errors_p1;
    end
  end

  always_comb begin
    bank_unit_error = '0;
    if (error_valid_q) begin
      bank_unit_error.valid    = 1'b1;
      bank_unit_error.index    = error_index_q;
      bank_unit_error.detected = ERROR_UNITS'(error_units_q);
    end
  end

endmodule
