// Main BTB checker

module kh_btb_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_ecc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         bpu_btb_lookup_valid_p0,
    input logic     [     PC_WIDTH-1:0] bpu_btb_lookup_pc_p0,
    input logic                         bpu_btb_hold_p1,
    input btb_way_t [BTB_READ_WAYS-1:0] btb_bpu_ways_p1,

    input logic        bpu_btb_update_valid,
    input btb_update_t bpu_btb_update,
    input logic        btb_bpu_update_ready,

    // Internal state
    input logic                                    reuse_valid_q,
    input logic [          1:0][BTB_SET_WIDTH-1:0] reuse_set_q,
    input logic [          1:0][BTB_SET_WIDTH-1:0] lookup_set_p0,
    input logic [          1:0]                    reuse_p0,
    input logic [          1:0][    BTB_BANKS-1:0] read_bank_p1,
    input logic [BTB_BANKS-1:0]                    bank_read_p0,
    input logic [BTB_BANKS-1:0]                    bank_write
);

  // The entry must fill the data bits of the code exactly
  if ($bits(btb_entry_t) != SECDED_DATA_WIDTH) begin : g_entry_width
    $error(
        "btb_entry_t is %0d bits, the SECDED code carries %0d",
        $bits(
            btb_entry_t
        ),
        SECDED_DATA_WIDTH
    );
  end

  logic update_taken;
  logic update_to_p1_set;
  logic [BTB_SET_WIDTH-1:0] next_set;

  assign update_taken = bpu_btb_update_valid && btb_bpu_update_ready;
  assign update_to_p1_set = update_taken &&
      (bpu_btb_update.set == reuse_set_q[0] || bpu_btb_update.set == reuse_set_q[1]);
  assign next_set = reuse_set_q[0] + 1'b1;

  // Known values after reset
  a_ways_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        btb_bpu_ways_p1[0].hit,
        btb_bpu_ways_p1[1].hit,
        btb_bpu_ways_p1[2].hit,
        btb_bpu_ways_p1[3].hit,
        btb_bpu_ways_p1[4].hit,
        btb_bpu_ways_p1[5].hit,
        btb_bpu_ways_p1[6].hit,
        btb_bpu_ways_p1[7].hit
      }
  ));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) bpu_btb_update_valid |-> !$isunknown(
      btb_bpu_update_ready
  ));

  a_bank_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bank_read_p0, bank_write}));

  a_no_hit_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reuse_valid_q && read_bank_p1 == '0);

  // Training handshake
  // The wait count may set force_write while the write waits, so only the row must hold
  a_update_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_update_valid && !btb_bpu_update_ready |=>
      bpu_btb_update_valid && $stable(
      bpu_btb_update.set
  ) && $stable(
      bpu_btb_update.ways
  ));

  a_forced_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_update_valid && bpu_btb_update.force_write |-> btb_bpu_update_ready);

  a_ready_without_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bpu_btb_lookup_valid_p0 |-> btb_bpu_update_ready);

  a_write_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_write == (update_taken ? (BTB_BANKS'(1) << bpu_btb_update.set[BTB_BANK_WIDTH-1:0]) : '0));

  // Port use: one read or one write per bank
  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read_p0 & bank_write) == '0);

  a_read_only_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_read_p0 != '0 |-> bpu_btb_lookup_valid_p0);

  a_lookup_bank_count :
  assert property (@(posedge clk) disable iff (!rst_n) bpu_btb_lookup_valid_p0 |-> $countones(
      bank_read_p0
  ) == 2 - $countones(
      reuse_p0
  ));

  a_no_read_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_hold_p1 |-> !bpu_btb_lookup_valid_p0);

  // Set reuse: a buffered set is never read, and the buffer holds the last lookup's two sets
  a_reuse_is_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_lookup_valid_p0 |->
      reuse_p0 == {reuse_valid_q && (lookup_set_p0[1] == reuse_set_q[0] ||
                                     lookup_set_p0[1] == reuse_set_q[1]),
                   reuse_valid_q && (lookup_set_p0[0] == reuse_set_q[0] ||
                                     lookup_set_p0[0] == reuse_set_q[1])});

  a_lookup_sets_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_set_p0[1] == lookup_set_p0[0] + 1'b1);

  a_buffer_is_last_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_lookup_valid_p0 |=> reuse_valid_q && reuse_set_q == $past(
      lookup_set_p0
  ));

  a_buffer_sets_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n)
    reuse_valid_q |-> reuse_set_q[1] == next_set);

  a_read_bank_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bpu_btb_lookup_valid_p0 |=> read_bank_p1 == '0);

  a_read_bank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      read_bank_p1[0]
  ) && $onehot0(
      read_bank_p1[1]
  ) && (read_bank_p1[0] & read_bank_p1[1]) == '0);

  // A held P1 keeps its ways unless a write replaces one of its sets
  a_held_ways_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_hold_p1 && reuse_valid_q && !update_to_p1_set |=> $stable(
      btb_bpu_ways_p1
  ));

endmodule
