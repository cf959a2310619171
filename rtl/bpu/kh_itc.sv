// Indirect target cache

module kh_itc
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Maintenance
    input  array_maint_t  safety_itc_maint,
    output array_report_t itc_safety_report,

    // Lookup launched in P0, result in P2
    input  logic                       bpu_itc_lookup_valid_p0,
    input  logic        [PC_WIDTH-1:0] bpu_itc_lookup_pc_p0,
    input  ghist_t                     bpu_itc_lookup_ghist_p0,
    input  logic                       bpu_itc_hold_p1,
    input  logic                       bpu_itc_advance_p1,
    output itc_result_t                itc_bpu_result_p2,

    // Training write
    input  logic        bpu_itc_update_valid,
    input  itc_update_t bpu_itc_update,
    output logic        itc_bpu_update_ready
);

  // Two banks on index bit 0
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_ROW_WIDTH = ITC_INDEX_WIDTH - 1;
  localparam int unsigned ENTRY_WIDTH = $bits(itc_entry_t);

  typedef logic [BANK_ROW_WIDTH-1:0] bank_row_t;

  // P0: index and tag of the lookup
  logic [ITC_INDEX_WIDTH-1:0] lookup_index_p0;
  logic [  ITC_TAG_WIDTH-1:0] lookup_tag_p0;

  assign lookup_index_p0 = itc_index(bpu_itc_lookup_pc_p0, bpu_itc_lookup_ghist_p0);
  assign lookup_tag_p0   = itc_tag(bpu_itc_lookup_pc_p0);

  // P1: tag of the last launched lookup
  logic                     read_valid_p1;
  logic [ITC_TAG_WIDTH-1:0] lookup_tag_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_p1 <= 1'b0;
    end else if (bpu_itc_lookup_valid_p0 || bpu_itc_advance_p1) begin
      read_valid_p1 <= bpu_itc_lookup_valid_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (bpu_itc_lookup_valid_p0) lookup_tag_p1 <= lookup_tag_p0;
  end

  // Add parity to the written entry
  itc_entry_t update_entry;

  assign update_entry.data   = bpu_itc_update.data;
  assign update_entry.parity = itc_parity(bpu_itc_update.data);

  // Share the banks between maintenance, lookup and training
  logic       [BANKS-1:0] bank_enable;
  logic       [BANKS-1:0] bank_write;
  bank_row_t  [BANKS-1:0] bank_address;
  itc_entry_t [BANKS-1:0] bank_write_data;
  itc_entry_t [BANKS-1:0] bank_read_data;
  itc_entry_t             read_entry_p1;
  logic                   read_error_p1;

  kh_maint_array #(
      .BANKS    (BANKS),
      .BANK_ROWS(ITC_BANK_ROWS),
      .WIDTH    (ENTRY_WIDTH),
      .UNITS    (1)
  ) u_maint (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .unit_array_maint          (safety_itc_maint),
      .array_unit_report         (itc_safety_report),
      .unit_array_lookup_valid_p0(bpu_itc_lookup_valid_p0),
      .unit_array_lookup_index_p0(lookup_index_p0),
      .array_unit_row_p1         (read_entry_p1),
      .array_unit_errors_p1      (read_error_p1),
      .unit_array_write_valid    (bpu_itc_update_valid),
      .unit_array_write_index    (bpu_itc_update.index),
      .unit_array_write_data     (update_entry),
      .array_unit_write_ready    (itc_bpu_update_ready),
      .array_ram_enable          (bank_enable),
      .array_ram_write_enable    (bank_write),
      .array_ram_address         (bank_address),
      .array_ram_write_data      (bank_write_data),
      .ram_array_read_data       (bank_read_data)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    kh_ram_1rw #(
        .DEPTH(ITC_BANK_ROWS),
        .WIDTH(ENTRY_WIDTH)
    ) u_ram (
        .clk         (clk),
        .enable      (bank_enable[bank]),
        .write_enable(bank_write[bank]),
        .address     (bank_address[bank]),
        .write_data  (bank_write_data[bank]),
        .read_data   (bank_read_data[bank])
    );
  end

  // P1: tag compare; a parity error reads as a miss
  logic hit_p1;

  assign hit_p1 = read_valid_p1 && read_entry_p1.data.valid &&
      read_entry_p1.data.tag == lookup_tag_p1 && !read_error_p1;

  // P2: registered result
  logic                hit_p2;
  logic [PC_WIDTH-1:0] target_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_p2 <= 1'b0;
    end else if (bpu_itc_advance_p1) begin
      hit_p2 <= hit_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (bpu_itc_advance_p1) target_p2 <= {read_entry_p1.data.target, 1'b0};
  end

  assign itc_bpu_result_p2.hit    = hit_p2;
  assign itc_bpu_result_p2.target = target_p2;

  // Leave the hold and the checked parity bit unused
  // A held P1 reads its kept copy, so the hold blocks no bank.
  logic unused_hold;

  assign unused_hold = ^{bpu_itc_hold_p1, read_entry_p1.parity};

endmodule
