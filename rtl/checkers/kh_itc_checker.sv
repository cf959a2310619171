// Indirect target cache checker

module kh_itc_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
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

    input array_maint_t  safety_itc_maint,
    input array_report_t itc_safety_report,

    // Bank ports
    input logic [1:0] bank_enable,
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
  logic lookup_offline;
  logic update_offline;
  logic maint_idle;
  logic [1:0] scrub_taken;
  logic [1:0] scrub_taken_q1;
  logic [1:0] scrub_taken_q2;

  // Rows of the slice under test
  function automatic logic row_offline(maint_offline_t offline, logic [ITC_INDEX_WIDTH-1:0] index);
    return offline.valid && offline.bank == MAINT_BANK_WIDTH'(index[0]) &&
        MAINT_SLICE_WIDTH'(index[ITC_INDEX_WIDTH-1:MAINT_SLICE_ROW_WIDTH+1]) == offline.slice;
  endfunction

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

  // Follow the scrubs that hold a bank for two cycles after they are taken
  always_comb begin
    scrub_taken = '0;
    if (safety_itc_maint.request_valid && itc_safety_report.request_ready &&
        safety_itc_maint.request.op == MAINT_SCRUB) begin
      scrub_taken[safety_itc_maint.request.bank[0]] = 1'b1;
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

  assign lookup_offline = row_offline(safety_itc_maint.offline, lookup_index);
  assign update_offline = row_offline(safety_itc_maint.offline, bpu_itc_update.index);
  assign maint_idle = !safety_itc_maint.request_valid && !safety_itc_maint.offline.valid &&
      !scrub_taken_q1[update_bank] && !scrub_taken_q2[update_bank];

  // Without maintenance, ready is low only for a lookup of the same bank
  assign ready_expected = !(bpu_itc_lookup_valid_p0 && lookup_bank == update_bank);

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
  assert property (maint_idle |-> itc_bpu_update_ready == ready_expected);

  lookup_blocks_write :
  assert property (bpu_itc_lookup_valid_p0 && lookup_bank == update_bank && !lookup_offline &&
                   !update_offline |-> !itc_bpu_update_ready);

  offline_write_taken :
  assert property (update_offline |-> itc_bpu_update_ready);

  // Check the bank ports
  taken_write_written :
  assert property (bpu_itc_update_valid && itc_bpu_update_ready && !update_offline |->
                   bank_write[update_bank] && bank_enable[update_bank]);

  // Cover the write conflicts and the results
  write_beside_lookup_seen :
  cover property (bpu_itc_lookup_valid_p0 && |bank_write);

  write_blocked_by_lookup_seen :
  cover property (bpu_itc_update_valid && bpu_itc_lookup_valid_p0 && lookup_bank == update_bank);

  write_to_held_bank_seen :
  cover property (bpu_itc_hold_p1 && bank_write[last_lookup_bank_q]);

  hit_seen :
  cover property (itc_bpu_result_p2.hit);

endmodule
