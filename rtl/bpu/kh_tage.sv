// Bimodal and tagged direction tables

module kh_tage
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

  // Predict not taken and refuse writes until the tables are built
  assign tage_bpu_bimodal_p1           = '0;
  assign tage_bpu_direction_p2         = '0;
  assign tage_bpu_slots_p2             = '0;
  assign tage_bpu_bimodal_update_ready = 1'b0;
  assign tage_bpu_tagged_update_ready  = '0;

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, bpu_tage_lookup_valid_p0, bpu_tage_lookup_pc_p0,
                           bpu_tage_lookup_ghist_p0, bpu_tage_hold_p1, bpu_tage_advance_p1,
                           bpu_tage_bimodal_update_valid, bpu_tage_bimodal_update,
                           bpu_tage_tagged_update_valid, bpu_tage_tagged_update};

endmodule
