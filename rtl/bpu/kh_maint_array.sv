// Maintained banked array

module kh_maint_array
  import kh_safety_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned BANK_ROWS = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned UNITS = 2,
    localparam int unsigned BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned ROW_WIDTH = (BANK_ROWS > 1) ? $clog2(BANK_ROWS) : 1,
    localparam int unsigned INDEX_WIDTH = ROW_WIDTH + BANK_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Maintenance port
    input  array_maint_t  unit_array_maint,
    output array_report_t array_unit_report,

    // Lookup in P0, its row and the units in error in P1
    input  logic                   unit_array_lookup_valid_p0,
    input  logic [INDEX_WIDTH-1:0] unit_array_lookup_index_p0,
    output logic [      WIDTH-1:0] array_unit_row_p1,
    output logic [      UNITS-1:0] array_unit_errors_p1,

    // Training write of a whole row with its check bits
    input  logic                   unit_array_write_valid,
    input  logic [INDEX_WIDTH-1:0] unit_array_write_index,
    input  logic [      WIDTH-1:0] unit_array_write_data,
    output logic                   array_unit_write_ready,

    // RAM ports, one a bank
    output logic [BANKS-1:0]                array_ram_enable,
    output logic [BANKS-1:0]                array_ram_write_enable,
    output logic [BANKS-1:0][ROW_WIDTH-1:0] array_ram_address,
    output logic [BANKS-1:0][    WIDTH-1:0] array_ram_write_data,
    input  logic [BANKS-1:0][    WIDTH-1:0] ram_array_read_data
);

  logic [BANK_WIDTH-1:0] lookup_bank_p0;
  logic [ ROW_WIDTH-1:0] lookup_row_p0;
  logic [BANK_WIDTH-1:0] write_bank;
  logic [ ROW_WIDTH-1:0] write_row;

  assign lookup_bank_p0 = unit_array_lookup_index_p0[BANK_WIDTH-1:0];
  assign lookup_row_p0  = unit_array_lookup_index_p0[INDEX_WIDTH-1:BANK_WIDTH];
  assign write_bank     = unit_array_write_index[BANK_WIDTH-1:0];
  assign write_row      = unit_array_write_index[INDEX_WIDTH-1:BANK_WIDTH];

  // Take a request when its bank, or every bank for an invalidate of all banks, is ready
  logic                                              request_all_banks;
  logic                                              request_ready;
  logic                                              request_taken;
  logic            [           BANKS-1:0]            bank_request_ready;
  logic            [           BANKS-1:0]            bank_response_valid;
  maint_response_t [           BANKS-1:0]            bank_response;
  logic            [           BANKS-1:0]            bank_offline_ready;
  array_error_t    [           BANKS-1:0]            bank_error;
  logic            [           BANKS-1:0]            bank_write_ready;
  logic            [           BANKS-1:0][WIDTH-1:0] bank_row_p1;
  logic            [           BANKS-1:0][UNITS-1:0] bank_errors_p1;

  logic            [MAINT_BANK_WIDTH-1:0]            request_bank;

  assign request_bank = unit_array_maint.request.bank;
  assign request_all_banks = unit_array_maint.request.all_banks &&
      unit_array_maint.request.op == MAINT_INVALIDATE;

  always_comb begin
    if (request_all_banks) begin
      request_ready = &bank_request_ready;
    end else if (32'(request_bank) < BANKS) begin
      request_ready = bank_request_ready[BANK_WIDTH'(request_bank)];
    end else begin
      request_ready = 1'b0;
    end
  end

  assign request_taken = unit_array_maint.request_valid && request_ready;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    kh_maint_bank #(
        .ROWS      (BANK_ROWS),
        .WIDTH     (WIDTH),
        .UNITS     (UNITS),
        .BANK      (bank),
        .BANK_WIDTH(BANK_WIDTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .unit_bank_maint(unit_array_maint),
        .bank_unit_request_ready(bank_request_ready[bank]),
        .unit_bank_request_taken(request_taken),
        .bank_unit_response_valid(bank_response_valid[bank]),
        .bank_unit_response(bank_response[bank]),
        .bank_unit_offline_ready(bank_offline_ready[bank]),
        .bank_unit_error(bank_error[bank]),
        .unit_bank_lookup_valid_p0(unit_array_lookup_valid_p0 && lookup_bank_p0 == BANK_WIDTH'(bank)),
        .unit_bank_lookup_row_p0(lookup_row_p0),
        .bank_unit_row_p1(bank_row_p1[bank]),
        .bank_unit_errors_p1(bank_errors_p1[bank]),
        .unit_bank_write_valid(unit_array_write_valid && write_bank == BANK_WIDTH'(bank)),
        .unit_bank_write_row(write_row),
        .unit_bank_write_data(unit_array_write_data),
        .bank_unit_write_ready(bank_write_ready[bank]),
        .bank_ram_enable(array_ram_enable[bank]),
        .bank_ram_write_enable(array_ram_write_enable[bank]),
        .bank_ram_address(array_ram_address[bank]),
        .bank_ram_write_data(array_ram_write_data[bank]),
        .ram_bank_read_data(ram_array_read_data[bank])
    );
  end

  assign array_unit_write_ready = bank_write_ready[write_bank];

  // Merge the reports; at most one bank answers or reports in a cycle
  always_comb begin
    array_unit_report                = '0;
    array_unit_report.request_ready  = request_ready;
    array_unit_report.response_valid = |bank_response_valid;
    array_unit_report.offline_ready  = &bank_offline_ready;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      array_unit_report.response |= bank_response[bank];
      array_unit_report.error |= bank_error[bank];
    end
  end

  // Select the bank of the lookup in P1
  logic [BANK_WIDTH-1:0] lookup_bank_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_bank_p1 <= '0;
    end else if (unit_array_lookup_valid_p0) begin
      lookup_bank_p1 <= lookup_bank_p0;
    end
  end

  assign array_unit_row_p1    = bank_row_p1[lookup_bank_p1];
  assign array_unit_errors_p1 = bank_errors_p1[lookup_bank_p1];

endmodule
