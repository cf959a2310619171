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
  logic                         bimodal_lookup_bank_p1;

  assign bimodal_lookup_row_p0 = bimodal_row(bpu_tage_lookup_pc_p0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bimodal_lookup_bank_p1 <= 1'b0;
    end else if (bpu_tage_lookup_valid_p0) begin
      bimodal_lookup_bank_p1 <= bimodal_lookup_row_p0[0];
    end
  end

  // Accept a write to a bank that has no lookup and holds no data P1 still needs
  logic bimodal_update_bank;
  logic bimodal_write;

  assign bimodal_update_bank = bpu_tage_bimodal_update.row[0];
  assign tage_bpu_bimodal_update_ready =
      !(bpu_tage_lookup_valid_p0 && bimodal_lookup_row_p0[0] == bimodal_update_bank) &&
      !(bpu_tage_hold_p1 && bimodal_lookup_bank_p1 == bimodal_update_bank);
  assign bimodal_write = bpu_tage_bimodal_update_valid && tage_bpu_bimodal_update_ready;

  // Add parity to the written slots
  bimodal_bank_row_t bimodal_write_row;

  always_comb begin
    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      bimodal_write_row[slot].counter = bpu_tage_bimodal_update.counters[slot];
      bimodal_write_row[slot].parity  = bimodal_parity(bpu_tage_bimodal_update.counters[slot]);
    end
  end

  bimodal_bank_row_t [BANKS-1:0] bimodal_read_row;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bimodal_bank
    logic                              bank_lookup;
    logic                              bank_write;
    logic [BIMODAL_BANK_ROW_WIDTH-1:0] bank_address;

    assign bank_lookup = bpu_tage_lookup_valid_p0 && bimodal_lookup_row_p0[0] == 1'(bank);
    assign bank_write = bimodal_write && bimodal_update_bank == 1'(bank);
    assign bank_address = bank_lookup ? bimodal_lookup_row_p0[BIMODAL_ROW_WIDTH-1:1] :
        bpu_tage_bimodal_update.row[BIMODAL_ROW_WIDTH-1:1];

    kh_ram_1rw #(
        .DEPTH(BIMODAL_BANK_ROWS),
        .WIDTH(BIMODAL_BANK_WIDTH)
    ) u_ram (
        .clk         (clk),
        .enable      (bank_lookup || bank_write),
        .write_enable(bank_write),
        .address     (bank_address),
        .write_data  (bimodal_write_row),
        .read_data   (bimodal_read_row[bank])
    );
  end

  // Read the counters in P1; a parity error predicts not taken
  bimodal_bank_row_t bimodal_row_p1;

  assign bimodal_row_p1 = bimodal_read_row[bimodal_lookup_bank_p1];

  always_comb begin
    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      tage_bpu_bimodal_p1[slot].counter = bimodal_row_p1[slot].counter;
      tage_bpu_bimodal_p1[slot].error = ^bimodal_row_p1[slot];
      tage_bpu_bimodal_p1[slot].taken = bimodal_row_p1[slot].counter[BIMODAL_COUNTER_WIDTH-1] &&
          !tage_bpu_bimodal_p1[slot].error;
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
    logic                        lookup_bank_p1;
    logic [  TAGE_TAG_WIDTH-1:0] lookup_tag_p1;

    // Hash the PC and the history of the block
    assign lookup_index_p0 = tage_index(
        bpu_tage_lookup_pc_p0, bpu_tage_lookup_ghist_p0, table_number
    );
    assign lookup_tag_p0 = tage_tag(bpu_tage_lookup_pc_p0, bpu_tage_lookup_ghist_p0, table_number);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lookup_bank_p1 <= 1'b0;
      end else if (bpu_tage_lookup_valid_p0) begin
        lookup_bank_p1 <= lookup_index_p0[0];
      end
    end

    always_ff @(posedge clk) begin
      if (bpu_tage_lookup_valid_p0) lookup_tag_p1 <= lookup_tag_p0;
    end

    // Accept a write to a bank that has no lookup and holds no data P1 still needs
    tage_update_t   update;
    logic           update_bank;
    logic           write;
    tage_bank_row_t write_row;

    assign update = bpu_tage_tagged_update[table_number];
    assign update_bank = update.index[0];
    assign tage_bpu_tagged_update_ready[table_number] =
        !(bpu_tage_lookup_valid_p0 && lookup_index_p0[0] == update_bank) &&
        !(bpu_tage_hold_p1 && lookup_bank_p1 == update_bank);
    assign write = bpu_tage_tagged_update_valid[table_number] &&
        tage_bpu_tagged_update_ready[table_number];

    // Add parity to the written slots
    always_comb begin
      for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
        write_row[slot].data   = update.slots[slot];
        write_row[slot].parity = tage_parity(update.slots[slot]);
      end
    end

    tage_bank_row_t [BANKS-1:0] read_row;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                           bank_lookup;
      logic                           bank_write;
      logic [TAGE_BANK_ROW_WIDTH-1:0] bank_address;

      assign bank_lookup = bpu_tage_lookup_valid_p0 && lookup_index_p0[0] == 1'(bank);
      assign bank_write = write && update_bank == 1'(bank);
      assign bank_address = bank_lookup ? lookup_index_p0[TAGE_INDEX_WIDTH-1:1] :
          update.index[TAGE_INDEX_WIDTH-1:1];

      kh_ram_1rw #(
          .DEPTH(TAGE_BANK_ROWS),
          .WIDTH(TAGE_BANK_WIDTH)
      ) u_ram (
          .clk         (clk),
          .enable      (bank_lookup || bank_write),
          .write_enable(bank_write),
          .address     (bank_address),
          .write_data  (write_row),
          .read_data   (read_row[bank])
      );
    end

    // Compare the tags in P1; a parity error reads as a miss
    tage_bank_row_t                    row_p1;
    logic           [BRANCH_SLOTS-1:0] hit_p1;

    assign row_p1 = read_row[lookup_bank_p1];

    for (genvar slot = 0; slot < BRANCH_SLOTS; slot++) begin : g_compare
      assign hit_p1[slot] = row_p1[slot].data.valid && row_p1[slot].data.tag == lookup_tag_p1 &&
          !(^row_p1[slot]);
    end

    // Register the hits and the slots into P2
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
          slots_p2[slot] <= row_p1[slot].data;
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

  // Maintenance port idle
  logic unused_maint;

  assign unused_maint = ^{safety_tage_maint};

  assign tage_safety_report = '0;

endmodule
