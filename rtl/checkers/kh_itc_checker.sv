// Indirect target cache checker

module kh_itc_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                       bpu_itc_lookup_valid_p0,
    input logic        [PC_WIDTH-1:0] bpu_itc_lookup_pc_p0,
    input ghist_t                     bpu_itc_lookup_ghist_p0,
    input logic                       bpu_itc_hold_p1,
    input logic                       bpu_itc_advance_p1,
    input itc_result_t                itc_bpu_result_p2,
    input logic                       bpu_itc_update_valid,
    input itc_update_t                bpu_itc_update,
    input logic                       itc_bpu_update_ready,

    // Bank ports
    input logic [1:0] bank_lookup,
    input logic [1:0] bank_write
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [ITC_INDEX_WIDTH-1:0] lookup_index;
  logic lookup_bank;
  logic last_lookup_bank_q;
  logic lookup_in_p1_q;
  logic update_bank;
  logic ready_expected;

  assign lookup_index = itc_index(bpu_itc_lookup_pc_p0, bpu_itc_lookup_ghist_p0);
  assign lookup_bank  = lookup_index[0];
  assign update_bank  = bpu_itc_update.index[0];

  // Track the bank that the data P1 holds came from, and whether P1 has a lookup at all
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_lookup_bank_q <= 1'b0;
    end else if (bpu_itc_lookup_valid_p0) begin
      last_lookup_bank_q <= lookup_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_in_p1_q <= 1'b0;
    end else if (bpu_itc_lookup_valid_p0 || bpu_itc_advance_p1) begin
      lookup_in_p1_q <= bpu_itc_lookup_valid_p0;
    end
  end

  assign ready_expected = !(bpu_itc_lookup_valid_p0 && lookup_bank == update_bank) &&
      !(bpu_itc_hold_p1 && last_lookup_bank_q == update_bank);

  // Check reset and unknowns
  no_hit_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !itc_bpu_result_p2.hit);

  valids_known :
  assert property (!$isunknown(
      {
        bpu_itc_lookup_valid_p0,
        bpu_itc_hold_p1,
        bpu_itc_advance_p1,
        bpu_itc_update_valid,
        itc_bpu_update_ready,
        itc_bpu_result_p2.hit
      }
  ));

  lookup_known :
  assert property (bpu_itc_lookup_valid_p0 |-> !$isunknown(
      {bpu_itc_lookup_pc_p0, bpu_itc_lookup_ghist_p0}
  ));

  update_known :
  assert property (bpu_itc_update_valid |-> !$isunknown(bpu_itc_update));

  result_known :
  assert property (itc_bpu_result_p2.hit |-> !$isunknown(itc_bpu_result_p2.target));

  bubble_reads_as_miss :
  assert property (bpu_itc_advance_p1 && !lookup_in_p1_q |=> !itc_bpu_result_p2.hit);

  result_held :
  assert property (!bpu_itc_advance_p1 |=> $stable(itc_bpu_result_p2));

  // Check the pipeline inputs
  no_lookup_while_held :
  assert property (bpu_itc_hold_p1 |-> !bpu_itc_lookup_valid_p0 && !bpu_itc_advance_p1);

  // Check the update handshake
  update_held_until_ready :
  assert property (bpu_itc_update_valid && !itc_bpu_update_ready |=>
                   bpu_itc_update_valid && $stable(
      bpu_itc_update
  ));

  ready_from_ports :
  assert property (itc_bpu_update_ready == ready_expected);

  // Check the bank ports
  one_access_a_bank :
  assert property ((bank_lookup & bank_write) == '0);

  held_bank_unwritten :
  assert property (bpu_itc_hold_p1 |-> !bank_write[last_lookup_bank_q]);

  write_only_when_taken :
  assert property (|bank_write |-> bpu_itc_update_valid && itc_bpu_update_ready &&
                   bank_write == (2'b01 << update_bank));

  // Cover the write conflicts and the results
  write_beside_lookup_seen :
  cover property (bpu_itc_lookup_valid_p0 && |bank_write);

  write_blocked_by_lookup_seen :
  cover property (bpu_itc_update_valid && bpu_itc_lookup_valid_p0 && lookup_bank == update_bank);

  write_blocked_by_hold_seen :
  cover property (bpu_itc_update_valid && bpu_itc_hold_p1 && last_lookup_bank_q == update_bank);

  write_beside_hold_seen :
  cover property (bpu_itc_hold_p1 && |bank_write);

  hit_seen :
  cover property (itc_bpu_result_p2.hit);

endmodule
