// Direction table checker

module kh_tage_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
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
    input array_maint_t    [ TAGE_ARRAYS-1:0]                   safety_tage_maint,
    input array_report_t   [ TAGE_ARRAYS-1:0]                   tage_safety_report,

    // Internal state
    input logic       lookup_valid_p1,
    input logic [1:0] bimodal_ram_write_enable
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Rows of the slice under test; the index carries the bank in bit 0
  function automatic logic row_offline(maint_offline_t offline,
                                       logic [BIMODAL_ROW_WIDTH-1:0] index);
    return offline.valid && offline.bank == MAINT_BANK_WIDTH'(index[0]) &&
        MAINT_SLICE_WIDTH'(index[BIMODAL_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH+1]) == offline.slice;
  endfunction

  // Lookup and update indexes of the five arrays, bimodal first, from the hash functions
  logic [TAGE_ARRAYS-1:0][BIMODAL_ROW_WIDTH-1:0] lookup_index_p0;
  logic [TAGE_ARRAYS-1:0][BIMODAL_ROW_WIDTH-1:0] update_index;
  logic [TAGE_ARRAYS-1:0]                        update_valid;
  logic [TAGE_ARRAYS-1:0]                        update_ready;

  always_comb begin
    lookup_index_p0[0] = bimodal_row(bpu_tage_lookup_pc_p0);
    update_index[0]    = bpu_tage_bimodal_update.row;
    update_valid[0]    = bpu_tage_bimodal_update_valid;
    update_ready[0]    = tage_bpu_bimodal_update_ready;
    for (int unsigned table_number = 0; table_number < TAGE_TABLES; table_number++) begin
      lookup_index_p0[table_number+1] = BIMODAL_ROW_WIDTH
          '(tage_index(bpu_tage_lookup_pc_p0, bpu_tage_lookup_ghist_p0, table_number));
      update_index[table_number+1] = BIMODAL_ROW_WIDTH'(bpu_tage_tagged_update[table_number].index);
      update_valid[table_number+1] = bpu_tage_tagged_update_valid[table_number];
      update_ready[table_number+1] = tage_bpu_tagged_update_ready[table_number];
    end
  end

  // Check the ready rule of every array
  for (genvar array = 0; array < TAGE_ARRAYS; array++) begin : g_array
    array_maint_t       maint;
    logic         [1:0] scrub_taken;
    logic         [1:0] scrub_taken_q1;
    logic         [1:0] scrub_taken_q2;
    logic               update_bank;
    logic               same_bank;
    logic               lookup_offline;
    logic               update_offline;
    logic               maint_idle;

    assign maint = safety_tage_maint[array];
    assign update_bank = update_index[array][0];
    assign same_bank = bpu_tage_lookup_valid_p0 && lookup_index_p0[array][0] == update_bank;
    assign lookup_offline = row_offline(maint.offline, lookup_index_p0[array]);
    assign update_offline = row_offline(maint.offline, update_index[array]);

    // Follow the scrubs that hold a bank for two cycles after they are taken
    always_comb begin
      scrub_taken = '0;
      if (maint.request_valid && tage_safety_report[array].request_ready &&
          maint.request.op == MAINT_SCRUB) begin
        scrub_taken[maint.request.bank[0]] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_taken_q1 <= '0;
        scrub_taken_q2 <= '0;
      end else begin
        scrub_taken_q1 <= scrub_taken;
        scrub_taken_q2 <= scrub_taken_q1;
      end
    end

    assign maint_idle = !maint.request_valid && !maint.offline.valid &&
        !scrub_taken_q1[update_bank] && !scrub_taken_q2[update_bank];

    // Without maintenance, ready is low only for a lookup of the same bank
    ready_rule :
    assert property (maint_idle |-> update_ready[array] == !same_bank);

    lookup_blocks_update :
    assert property (same_bank && !lookup_offline && !update_offline |-> !update_ready[array]);

    offline_update_taken :
    assert property (update_offline |-> update_ready[array]);

    update_held_until_ready :
    assert property (update_valid[array] && !update_ready[array] |=> update_valid[array]);

    update_beside_hold_seen :
    cover property (bpu_tage_hold_p1 && update_valid[array] && update_ready[array]);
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
  assert property (bpu_tage_hold_p1 && bimodal_ram_write_enable == '0 &&
                   !safety_tage_maint[0].offline.valid |=> $stable(
      tage_bpu_bimodal_p1
  ));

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

  for (genvar table_number = 0; table_number < TAGE_TABLES; table_number++) begin : g_table
    tagged_update_held_until_ready :
    assert property (bpu_tage_tagged_update_valid[table_number] &&
                     !tage_bpu_tagged_update_ready[table_number] |=> $stable(
        bpu_tage_tagged_update[table_number]
    ));

    tagged_update_known :
    assert property (bpu_tage_tagged_update_valid[table_number] |-> !$isunknown(
        bpu_tage_tagged_update[table_number]
    ));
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
