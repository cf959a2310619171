// Direction table checker

module kh_tage_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                                 bpu_tage_lookup_valid_p0,
    input logic            [    PC_WIDTH-1:0]                   bpu_tage_lookup_pc_p0,
    input ghist_t                                               bpu_tage_lookup_ghist_p0,
    input logic                                                 bpu_tage_hold_p1,
    input logic                                                 bpu_tage_advance_p1,
    input bimodal_result_t [BRANCH_SLOTS-1:0]                   tage_bpu_bimodal_p1,
    input tage_direction_t [BRANCH_SLOTS-1:0]                   tage_bpu_direction_p2,
    input tage_slot_data_t [ TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] tage_bpu_slots_p2,
    input logic                                                 bpu_tage_bimodal_update_valid,
    input bimodal_update_t                                      bpu_tage_bimodal_update,
    input logic                                                 tage_bpu_bimodal_update_ready,
    input logic            [ TAGE_TABLES-1:0]                   bpu_tage_tagged_update_valid,
    input tage_update_t    [ TAGE_TABLES-1:0]                   bpu_tage_tagged_update,
    input logic            [ TAGE_TABLES-1:0]                   tage_bpu_tagged_update_ready,

    // Internal state
    input logic lookup_valid_p1
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Banks of the lookup in P0 and of the one whose data P1 holds, from the hash functions
  logic [BIMODAL_ROW_WIDTH-1:0]                       bimodal_row_p0;
  logic [      TAGE_TABLES-1:0][TAGE_INDEX_WIDTH-1:0] tagged_index_p0;
  logic                                               bimodal_bank_p0;
  logic                                               bimodal_bank_p1;
  logic [      TAGE_TABLES-1:0]                       tagged_bank_p0;
  logic [      TAGE_TABLES-1:0]                       tagged_bank_p1;

  assign bimodal_row_p0  = bimodal_row(bpu_tage_lookup_pc_p0);
  assign bimodal_bank_p0 = bimodal_row_p0[0];

  always_comb begin
    for (int unsigned table_number = 0; table_number < TAGE_TABLES; table_number++) begin
      tagged_index_p0[table_number] =
          tage_index(bpu_tage_lookup_pc_p0, bpu_tage_lookup_ghist_p0, table_number);
      tagged_bank_p0[table_number] = tagged_index_p0[table_number][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bimodal_bank_p1 <= 1'b0;
      tagged_bank_p1  <= '0;
    end else if (bpu_tage_lookup_valid_p0) begin
      bimodal_bank_p1 <= bimodal_bank_p0;
      tagged_bank_p1  <= tagged_bank_p0;
    end
  end

  // Check unknowns after reset
  controls_known :
  assert property (!$isunknown(
      {bpu_tage_lookup_valid_p0, bpu_tage_hold_p1, bpu_tage_advance_p1, lookup_valid_p1}
  ));

  update_valids_known :
  assert property (!$isunknown({bpu_tage_bimodal_update_valid, bpu_tage_tagged_update_valid}));

  readies_known :
  assert property (!$isunknown({tage_bpu_bimodal_update_ready, tage_bpu_tagged_update_ready}));

  lookup_known :
  assert property (bpu_tage_lookup_valid_p0 |-> !$isunknown(
      {bpu_tage_lookup_pc_p0, bpu_tage_lookup_ghist_p0}
  ));

  directions_known :
  assert property (!$isunknown(tage_bpu_direction_p2));

  // Check the stage handshake of the pipeline
  lookup_only_when_p1_moves :
  assert property (bpu_tage_lookup_valid_p0 |-> bpu_tage_advance_p1);

  hold_only_when_p1_stays :
  assert property (bpu_tage_hold_p1 |-> !bpu_tage_advance_p1 && lookup_valid_p1);

  bimodal_held_through_hold :
  assert property (bpu_tage_hold_p1 |=> $stable(tage_bpu_bimodal_p1));

  directions_held_without_advance :
  assert property (!bpu_tage_advance_p1 |=> $stable(tage_bpu_direction_p2));

  slots_held_without_advance :
  assert property (!bpu_tage_advance_p1 && !$isunknown(
      tage_bpu_slots_p2
  ) |=> $stable(
      tage_bpu_slots_p2
  ));

  // Check the training handshakes
  bimodal_update_held_until_ready :
  assert property (bpu_tage_bimodal_update_valid && !tage_bpu_bimodal_update_ready |=>
                   bpu_tage_bimodal_update_valid && $stable(
      bpu_tage_bimodal_update
  ));

  bimodal_update_known :
  assert property (bpu_tage_bimodal_update_valid |-> !$isunknown(bpu_tage_bimodal_update));

  // Ready is high exactly when the bank has no lookup and holds no data that P1 needs
  bimodal_ready_rule :
  assert property (tage_bpu_bimodal_update_ready ==
                   (!(bpu_tage_lookup_valid_p0 &&
                      bimodal_bank_p0 == bpu_tage_bimodal_update.row[0]) &&
                    !(bpu_tage_hold_p1 && bimodal_bank_p1 == bpu_tage_bimodal_update.row[0])));

  for (genvar table_number = 0; table_number < TAGE_TABLES; table_number++) begin : g_table
    logic update_valid;
    logic update_ready;
    logic update_bank;

    assign update_valid = bpu_tage_tagged_update_valid[table_number];
    assign update_ready = tage_bpu_tagged_update_ready[table_number];
    assign update_bank  = bpu_tage_tagged_update[table_number].index[0];

    tagged_update_held_until_ready :
    assert property (update_valid && !update_ready |=> update_valid && $stable(
        bpu_tage_tagged_update[table_number]
    ));

    tagged_update_known :
    assert property (update_valid |-> !$isunknown(bpu_tage_tagged_update[table_number]));

    tagged_ready_rule :
    assert property (update_ready ==
                     (!(bpu_tage_lookup_valid_p0 && tagged_bank_p0[table_number] == update_bank) &&
                      !(bpu_tage_hold_p1 && tagged_bank_p1[table_number] == update_bank)));
  end

  // Check the provider and alternate of every block slot
  for (genvar slot = 0; slot < BRANCH_SLOTS; slot++) begin : g_slot
    tage_direction_t direction;

    assign direction = tage_bpu_direction_p2[slot];

    provider_in_range :
    assert property (direction.provider <= TAGE_PROVIDER_WIDTH'(TAGE_TABLES));

    alternate_below_provider :
    assert property (direction.provider != '0 |-> direction.alternate < direction.provider);

    bimodal_provider_alone :
    assert property (direction.provider == '0 |->
                     direction.alternate == '0 && !direction.alternate_used);
  end

endmodule
