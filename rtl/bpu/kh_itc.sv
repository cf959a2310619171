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
  logic      [ITC_INDEX_WIDTH-1:0] lookup_index_p0;
  logic      [  ITC_TAG_WIDTH-1:0] lookup_tag_p0;
  logic                            lookup_bank_p0;
  bank_row_t                       lookup_row_p0;

  assign lookup_index_p0 = itc_index(bpu_itc_lookup_pc_p0, bpu_itc_lookup_ghist_p0);
  assign lookup_tag_p0   = itc_tag(bpu_itc_lookup_pc_p0);
  assign lookup_bank_p0  = lookup_index_p0[0];
  assign lookup_row_p0   = lookup_index_p0[ITC_INDEX_WIDTH-1:1];

  // P1: bank and tag of the last launched lookup
  logic                     read_valid_p1;
  logic                     lookup_bank_p1;
  logic [ITC_TAG_WIDTH-1:0] lookup_tag_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_p1  <= 1'b0;
      lookup_bank_p1 <= 1'b0;
    end else if (bpu_itc_lookup_valid_p0 || bpu_itc_advance_p1) begin
      read_valid_p1  <= bpu_itc_lookup_valid_p0;
      lookup_bank_p1 <= lookup_bank_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (bpu_itc_lookup_valid_p0) lookup_tag_p1 <= lookup_tag_p0;
  end

  // Give the update a bank that no lookup reads and whose data P1 does not hold
  logic                   update_bank;
  bank_row_t              update_row;
  logic                   update_fire;
  logic       [BANKS-1:0] bank_lookup;
  logic       [BANKS-1:0] bank_held;
  logic       [BANKS-1:0] bank_write;
  itc_entry_t             update_entry;

  assign update_bank = bpu_itc_update.index[0];
  assign update_row  = bpu_itc_update.index[ITC_INDEX_WIDTH-1:1];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_port
    assign bank_lookup[bank] = bpu_itc_lookup_valid_p0 && lookup_bank_p0 == 1'(bank);
    assign bank_held[bank]   = bpu_itc_hold_p1 && lookup_bank_p1 == 1'(bank);
    assign bank_write[bank]  = update_fire && update_bank == 1'(bank);
  end

  assign itc_bpu_update_ready = !bank_lookup[update_bank] && !bank_held[update_bank];
  assign update_fire          = bpu_itc_update_valid && itc_bpu_update_ready;

  assign update_entry.data    = bpu_itc_update.data;
  assign update_entry.parity  = itc_parity(bpu_itc_update.data);

  // Banks
  itc_entry_t [BANKS-1:0] bank_read_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [ENTRY_WIDTH-1:0] read_data;

    kh_ram_1rw #(
        .DEPTH(ITC_BANK_ROWS),
        .WIDTH(ENTRY_WIDTH)
    ) u_ram (
        .clk         (clk),
        .enable      (bank_lookup[bank] || bank_write[bank]),
        .write_enable(bank_write[bank]),
        .address     (bank_lookup[bank] ? lookup_row_p0 : update_row),
        .write_data  (update_entry),
        .read_data   (read_data)
    );

    assign bank_read_data[bank] = read_data;
  end

  // P1: tag compare and parity check
  itc_entry_t read_entry_p1;
  logic       hit_p1;

  assign read_entry_p1 = bank_read_data[lookup_bank_p1];
  assign hit_p1 = read_valid_p1 && read_entry_p1.data.valid &&
      read_entry_p1.data.tag == lookup_tag_p1 && !(^read_entry_p1);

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

  // Maintenance port idle
  logic unused_maint;

  assign unused_maint = ^{safety_itc_maint};

  assign itc_safety_report = '0;

endmodule
