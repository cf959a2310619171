// Bimodal and tagged direction tables

module kh_tage
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Maintenance, bimodal table first
    input  array_maint_t  [TAGE_ARRAYS-1:0] safety_tage_maint,
    output array_report_t [TAGE_ARRAYS-1:0] tage_safety_report,

    // Lookup launched in P0
    input logic                  bpu_tage_lookup_valid_p0,
    input logic   [PC_WIDTH-1:0] bpu_tage_lookup_pc_p0,
    input ghist_t                bpu_tage_lookup_ghist_p0,
    input logic                  bpu_tage_hold_p1,
    input logic                  bpu_tage_advance_p1,

    // Bimodal directions in P1
    output bimodal_result_t [BRANCH_SLOTS-1:0] tage_bpu_bimodal_p1,

    // Final directions and the slots read, in P2
    output tage_direction_t [BRANCH_SLOTS-1:0]                   tage_bpu_direction_p2,
    output tage_slot_data_t [ TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] tage_bpu_slots_p2,

    // Bimodal training write
    input  logic            bpu_tage_bimodal_update_valid,
    input  bimodal_update_t bpu_tage_bimodal_update,
    output logic            tage_bpu_bimodal_update_ready,

    // Tagged training writes, one channel a table
    input  logic         [TAGE_TABLES-1:0] bpu_tage_tagged_update_valid,
    input  tage_update_t [TAGE_TABLES-1:0] bpu_tage_tagged_update,
    output logic         [TAGE_TABLES-1:0] tage_bpu_tagged_update_ready
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BIMODAL_BANK_ROW_WIDTH = BIMODAL_ROW_WIDTH - 1;
  localparam int unsigned BIMODAL_BANK_WIDTH = BRANCH_SLOTS * $bits(bimodal_slot_t);
  localparam int unsigned TAGE_BANK_ROW_WIDTH = TAGE_INDEX_WIDTH - 1;
  localparam int unsigned TAGE_BANK_WIDTH = BRANCH_SLOTS * $bits(tage_slot_t);

  localparam logic [TAGE_COUNTER_WIDTH-1:0] WEAK_NOT_TAKEN = TAGE_COUNTER_WIDTH'(3);
  localparam logic [TAGE_COUNTER_WIDTH-1:0] WEAK_TAKEN = TAGE_COUNTER_WIDTH'(4);

  typedef bimodal_slot_t [BRANCH_SLOTS-1:0] bimodal_bank_row_t;
  typedef tage_slot_t [BRANCH_SLOTS-1:0] tage_bank_row_t;

  // Track the lookup whose data sits on the bank outputs
  logic lookup_valid_p1;
  logic capture_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_p1 <= 1'b0;
    end else if (bpu_tage_lookup_valid_p0 || bpu_tage_advance_p1) begin
      lookup_valid_p1 <= bpu_tage_lookup_valid_p0;
    end
  end

  assign capture_p1 = lookup_valid_p1 && bpu_tage_advance_p1;

  // Bimodal table

  logic [BIMODAL_ROW_WIDTH-1:0] bimodal_lookup_row_p0;

  assign bimodal_lookup_row_p0 = bimodal_row(bpu_tage_lookup_pc_p0);

  // Add parity to the written slots
  bimodal_bank_row_t bimodal_write_row;

  always_comb begin
    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      bimodal_write_row[slot].counter = bpu_tage_bimodal_update.counters[slot];
      bimodal_write_row[slot].parity  = bimodal_parity(bpu_tage_bimodal_update.counters[slot]);
    end
  end

  // Share the banks between maintenance, lookup and training
  logic              [       BANKS-1:0]                             bimodal_ram_enable;
  logic              [       BANKS-1:0]                             bimodal_ram_write_enable;
  logic              [       BANKS-1:0][BIMODAL_BANK_ROW_WIDTH-1:0] bimodal_ram_address;
  bimodal_bank_row_t [       BANKS-1:0]                             bimodal_ram_write_data;
  bimodal_bank_row_t [       BANKS-1:0]                             bimodal_read_row;
  bimodal_bank_row_t                                                bimodal_row_p1;
  logic              [BRANCH_SLOTS-1:0]                             bimodal_error_p1;

  kh_maint_array #(
      .BANKS    (BANKS),
      .BANK_ROWS(BIMODAL_BANK_ROWS),
      .WIDTH    (BIMODAL_BANK_WIDTH),
      .UNITS    (BRANCH_SLOTS)
  ) u_bimodal_maint (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .unit_array_maint          (safety_tage_maint[0]),
      .array_unit_report         (tage_safety_report[0]),
      .unit_array_lookup_valid_p0(bpu_tage_lookup_valid_p0),
      .unit_array_lookup_index_p0(bimodal_lookup_row_p0),
      .array_unit_row_p1         (bimodal_row_p1),
      .array_unit_errors_p1      (bimodal_error_p1),
      .unit_array_write_valid    (bpu_tage_bimodal_update_valid),
      .unit_array_write_index    (bpu_tage_bimodal_update.row),
      .unit_array_write_data     (bimodal_write_row),
      .array_unit_write_ready    (tage_bpu_bimodal_update_ready),
      .array_ram_enable          (bimodal_ram_enable),
      .array_ram_write_enable    (bimodal_ram_write_enable),
      .array_ram_address         (bimodal_ram_address),
      .array_ram_write_data      (bimodal_ram_write_data),
      .ram_array_read_data       (bimodal_read_row)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bimodal_bank
    kh_ram_1rw #(
        .DEPTH(BIMODAL_BANK_ROWS),
        .WIDTH(BIMODAL_BANK_WIDTH)
    ) u_ram (
        .clk         (clk),
        .enable      (bimodal_ram_enable[bank]),
        .write_enable(bimodal_ram_write_enable[bank]),
        .address     (bimodal_ram_address[bank]),
        .write_data  (bimodal_ram_write_data[bank]),
        .read_data   (bimodal_read_row[bank])
    );
  end

  // Read the counters in P1; a slot with a parity error shows a zero counter, not taken
  always_comb begin
    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      tage_bpu_bimodal_p1[slot].error = bimodal_error_p1[slot];
      tage_bpu_bimodal_p1[slot].counter = bimodal_error_p1[slot] ? '0 :
          bimodal_row_p1[slot].counter;
      tage_bpu_bimodal_p1[slot].taken = bimodal_row_p1[slot].counter[BIMODAL_COUNTER_WIDTH-1] &&
          !bimodal_error_p1[slot];
    end
  end

  // Keep the bimodal directions for the P2 selection
  logic [BRANCH_SLOTS-1:0] bimodal_taken_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bimodal_taken_p2 <= '0;
    end else if (capture_p1) begin
      for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
        bimodal_taken_p2[slot] <= tage_bpu_bimodal_p1[slot].taken;
      end
    end
  end

  // Tagged tables

  logic [TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] tagged_hit_p2;

  for (genvar table_number = 0; table_number < TAGE_TABLES; table_number++) begin : g_table
    logic [TAGE_INDEX_WIDTH-1:0] lookup_index_p0;
    logic [  TAGE_TAG_WIDTH-1:0] lookup_tag_p0;
    logic [  TAGE_TAG_WIDTH-1:0] lookup_tag_p1;

    // Hash the PC and the history of the block
    assign lookup_index_p0 = tage_index(
        bpu_tage_lookup_pc_p0, bpu_tage_lookup_ghist_p0, table_number
    );
    assign lookup_tag_p0 = tage_tag(bpu_tage_lookup_pc_p0, bpu_tage_lookup_ghist_p0, table_number);

    always_ff @(posedge clk) begin
      if (bpu_tage_lookup_valid_p0) lookup_tag_p1 <= lookup_tag_p0;
    end

    // Add parity to the written slots
    tage_update_t   update;
    tage_bank_row_t write_row;

    assign update = bpu_tage_tagged_update[table_number];

    always_comb begin
      for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
        write_row[slot].data   = update.slots[slot];
        write_row[slot].parity = tage_parity(update.slots[slot]);
      end
    end

    // Share the banks between maintenance, lookup and training
    logic           [       BANKS-1:0]                          ram_enable;
    logic           [       BANKS-1:0]                          ram_write_enable;
    logic           [       BANKS-1:0][TAGE_BANK_ROW_WIDTH-1:0] ram_address;
    tage_bank_row_t [       BANKS-1:0]                          ram_write_data;
    tage_bank_row_t [       BANKS-1:0]                          read_row;
    tage_bank_row_t                                             row_p1;
    logic           [BRANCH_SLOTS-1:0]                          error_p1;

    kh_maint_array #(
        .BANKS    (BANKS),
        .BANK_ROWS(TAGE_BANK_ROWS),
        .WIDTH    (TAGE_BANK_WIDTH),
        .UNITS    (BRANCH_SLOTS)
    ) u_maint (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .unit_array_maint          (safety_tage_maint[table_number+1]),
        .array_unit_report         (tage_safety_report[table_number+1]),
        .unit_array_lookup_valid_p0(bpu_tage_lookup_valid_p0),
        .unit_array_lookup_index_p0(lookup_index_p0),
        .array_unit_row_p1         (row_p1),
        .array_unit_errors_p1      (error_p1),
        .unit_array_write_valid    (bpu_tage_tagged_update_valid[table_number]),
        .unit_array_write_index    (update.index),
        .unit_array_write_data     (write_row),
        .array_unit_write_ready    (tage_bpu_tagged_update_ready[table_number]),
        .array_ram_enable          (ram_enable),
        .array_ram_write_enable    (ram_write_enable),
        .array_ram_address         (ram_address),
        .array_ram_write_data      (ram_write_data),
        .ram_array_read_data       (read_row)
    );

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      kh_ram_1rw #(
          .DEPTH(TAGE_BANK_ROWS),
          .WIDTH(TAGE_BANK_WIDTH)
      ) u_ram (
          .clk         (clk),
          .enable      (ram_enable[bank]),
          .write_enable(ram_write_enable[bank]),
          .address     (ram_address[bank]),
          .write_data  (ram_write_data[bank]),
          .read_data   (read_row[bank])
      );
    end

    // Compare the tags in P1; a parity error reads as a miss
    logic [BRANCH_SLOTS-1:0] hit_p1;

    for (genvar slot = 0; slot < BRANCH_SLOTS; slot++) begin : g_compare
      assign hit_p1[slot] = row_p1[slot].data.valid && row_p1[slot].data.tag == lookup_tag_p1 &&
          !error_p1[slot];
    end

    // Register the hits and the slots into P2; a slot in error goes as zero
    logic            [BRANCH_SLOTS-1:0] hit_p2;
    tage_slot_data_t [BRANCH_SLOTS-1:0] slots_p2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_p2 <= '0;
      end else if (capture_p1) begin
        hit_p2 <= hit_p1;
      end
    end

    always_ff @(posedge clk) begin
      if (capture_p1) begin
        for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
          slots_p2[slot] <= error_p1[slot] ? '0 : row_p1[slot].data;
        end
      end
    end

    assign tagged_hit_p2[table_number]     = hit_p2;
    assign tage_bpu_slots_p2[table_number] = slots_p2;
  end

  // Provider and alternate per block slot

  for (genvar slot = 0; slot < BRANCH_SLOTS; slot++) begin : g_select
    logic [TAGE_PROVIDER_WIDTH-1:0] provider;
    logic [TAGE_PROVIDER_WIDTH-1:0] alternate;
    logic                           provider_taken;
    logic                           alternate_taken;
    logic                           provider_unsure;

    // Walk up the tables so the longest hit ends as the provider and the one before it as alternate
    always_comb begin
      provider        = '0;
      alternate       = '0;
      provider_taken  = bimodal_taken_p2[slot];
      alternate_taken = bimodal_taken_p2[slot];
      provider_unsure = 1'b0;
      for (int unsigned table_number = 0; table_number < TAGE_TABLES; table_number++) begin
        if (tagged_hit_p2[table_number][slot]) begin
          alternate = provider;
          alternate_taken = provider_taken;
          provider = TAGE_PROVIDER_WIDTH'(table_number + 1);
          provider_taken = tage_bpu_slots_p2[table_number][slot].counter[TAGE_COUNTER_WIDTH-1];
          provider_unsure = (tage_bpu_slots_p2[table_number][slot].counter == WEAK_NOT_TAKEN ||
                             tage_bpu_slots_p2[table_number][slot].counter == WEAK_TAKEN) &&
              !tage_bpu_slots_p2[table_number][slot].useful;
        end
      end
    end

    assign tage_bpu_direction_p2[slot].provider = provider;
    assign tage_bpu_direction_p2[slot].alternate = alternate;
    assign tage_bpu_direction_p2[slot].alternate_used = provider_unsure;
    assign tage_bpu_direction_p2[slot].taken = provider_unsure ? alternate_taken : provider_taken;
  end

  // A held P1 reads its kept copies, so the hold blocks no bank
  logic unused_hold;

  assign unused_hold = bpu_tage_hold_p1;

endmodule
