// Prediction pipeline checker

module kh_bpu_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic         [PC_WIDTH-1:0] soc_bpu_boot_pc,
    input logic                        ftq_bpu_restart_valid,
    input bpu_restart_t                ftq_bpu_restart,
    input bpu_repair_t                 ftq_bpu_repair,
    input logic                        bpu_ftq_write_valid_p3,
    input ftq_block_t                  bpu_ftq_block_p3,
    input bpu_meta_t                   bpu_ftq_meta_p3,
    input logic                        ftq_bpu_ready,
    input logic                        ftq_bpu_btb_update_valid,
    input btb_update_t                 ftq_bpu_btb_update,
    input logic                        bpu_ftq_btb_update_ready,

    // Stage registers
    input logic                          valid_p0,
    input logic           [PC_WIDTH-1:0] pc_p0,
    input logic                          valid_p1,
    input logic                          valid_p2,
    input logic                          fault_stop_p0,
    input logic                          sequential_p1,
    input logic                          sequential_p2,
    input logic                          results_unused_p3,
    input logic                          pipeline_advance,
    input logic                          hold_p0,
    input logic                          cancel_p2,
    input logic                          marked_p2,
    input logic           [PC_WIDTH-1:0] pc_p2,
    input logic                          marked_p0,
    input logic                          lookup_valid_p0,
    input logic                          safety_bpu_enable,
    input logic                          bpu_ftq_trainable_p3,
    input logic                          ubtb_write_valid_p3,
    input logic                          override_p1,
    input bpu_formed_t                   formed_p1,
    input ubtb_guess_t                   guess_p1,
    input logic           [PC_WIDTH-1:0] pc_p1,
    input logic           [PC_WIDTH-1:0] window_end_p1,
    input bpu_candidate_t                first_branch_p1,
    input bpu_candidate_t                second_branch_p1,
    input bpu_candidate_t                transfer_p1,
    input logic                          results_unused_p2,
    input bpu_formed_t                   formed_p2,
    input logic                          override_p2,
    input logic                          ras_update_p2,
    input logic                          ras_push_p2,
    input logic                          ras_pop_p2,
    input logic     [BTB_READ_SETS-1:0]  btb_read_p1,
    input logic     [BTB_READ_SETS-1:0]  btb_offline_p1
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic                         write_fire;
  logic                         boot_seen;
  logic          [PC_WIDTH-1:0] expected_start_pc;
  logic                         expected_retry;
  target_fault_e                expected_target_fault;
  logic                         expected_ghist_known;
  ghist_t                       expected_ghist;

  assign write_fire = bpu_ftq_write_valid_p3 && ftq_bpu_ready && !ftq_bpu_restart_valid;

  // Mark the cycle after a restart, in which P0 loads the registered restart PC and repair
  logic restart_pending;
  logic restart_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending <= 1'b0;
    end else begin
      restart_pending <= ftq_bpu_restart_valid;
    end
  end

  assign restart_active = ftq_bpu_restart_valid || restart_pending;

  // Check reset and unknowns
  write_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !bpu_ftq_write_valid_p3);

  valids_known :
  assert property (!$isunknown({valid_p0, valid_p1, valid_p2, bpu_ftq_write_valid_p3}));

  inputs_known :
  assert property (!$isunknown({ftq_bpu_ready, ftq_bpu_restart_valid, ftq_bpu_btb_update_valid}));

  write_block_known :
  assert property (bpu_ftq_write_valid_p3 |-> !$isunknown(bpu_ftq_block_p3));

  overrides_known :
  assert property (!$isunknown({override_p1, override_p2, cancel_p2, hold_p0}));

  // Check the inputs
  boot_pc_aligned :
  assert property (!boot_seen |-> soc_bpu_boot_pc[0] == 1'b0);

  restart_pc_aligned :
  assert property (restart_pending |-> ftq_bpu_restart.pc[0] == 1'b0);

  btb_update_held_until_ready :
  assert property (ftq_bpu_btb_update_valid && !bpu_ftq_btb_update_ready |=>
                   ftq_bpu_btb_update_valid &&
                   $stable(
      ftq_bpu_btb_update.set
  ) && $stable(
      ftq_bpu_btb_update.ways
  ));

  // Check the write handshake
  write_held_until_ready :
  assert property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready && !ftq_bpu_restart_valid |=>
                   bpu_ftq_write_valid_p3 && $stable(
      bpu_ftq_block_p3
  ) && $stable(
      bpu_ftq_meta_p3
  ));

  pipeline_held_while_stalled :
  assert property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready && !ftq_bpu_restart_valid |=> $stable(
      pc_p0
  ) && $stable(
      valid_p1
  ) && $stable(
      valid_p2
  ));

  // Expect one block a cycle while nothing makes a bubble
  full_rate :
  assert property ((valid_p0 && !fault_stop_p0 && pipeline_advance && !restart_active &&
                    !override_p1 && !override_p2 && !cancel_p2 && !hold_p0) [* 3] |=>
                   bpu_ftq_write_valid_p3);

  // Expect nothing after a target-fault block until the next restart
  logic fault_block_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_block_written <= 1'b0;
    end else if (ftq_bpu_restart_valid) begin
      fault_block_written <= 1'b0;
    end else if (write_fire && bpu_ftq_block_p3.target_fault != TARGET_FAULT_NONE) begin
      fault_block_written <= 1'b1;
    end
  end

  nothing_after_fault_block :
  assert property (fault_block_written |-> !bpu_ftq_write_valid_p3);

  fault_stop_until_restart :
  assert property (fault_stop_p0 && !restart_pending && !(cancel_p2 && pipeline_advance) |=>
                   fault_stop_p0);

  fault_stop_feeds_nothing :
  assert property (fault_stop_p0 && !ftq_bpu_restart_valid && pipeline_advance |=> !valid_p1);

  // Check the restart: the stages empty at once, and P0 holds the restart PC one cycle later
  restart_clears_pipeline :
  assert property (ftq_bpu_restart_valid |=> !valid_p1 && !valid_p2 && !bpu_ftq_write_valid_p3);

  restart_loads_p0 :
  assert property (ftq_bpu_restart_valid |=> ##1 valid_p0 && pc_p0 == $past(
      ftq_bpu_restart.pc, 1
  ) && !valid_p1 && !valid_p2 && !bpu_ftq_write_valid_p3);

  // Check the overrides and the forced write
  p1_override_squashes_p0 :
  assert property (override_p1 && pipeline_advance && !ftq_bpu_restart_valid |=> !valid_p1);

  p2_override_squashes_p0_p1 :
  assert property (override_p2 && pipeline_advance && !ftq_bpu_restart_valid |=>
                   !valid_p1 && !valid_p2);

  force_holds_p0 :
  assert property (hold_p0 && pipeline_advance && !restart_active && !override_p1 &&
                   !override_p2 && !cancel_p2 |=> $stable(
      pc_p0
  ) && !valid_p1);

  hold_launches_nothing :
  assert property (hold_p0 |-> !lookup_valid_p0);

  // Check the cancel: nothing of it reaches the FTQ, P0 replays it marked, and a replay is never
  // cancelled
  cancel_replays_block :
  assert property (cancel_p2 && pipeline_advance && !ftq_bpu_restart_valid && !restart_active |=>
                   valid_p0 && marked_p0 && pc_p0 == $past(
      pc_p2
  ) && !valid_p1 && !valid_p2 && !bpu_ftq_write_valid_p3);

  replay_never_cancelled :
  assert property (marked_p2 |-> !cancel_p2);

  cancel_no_return_stack :
  assert property (cancel_p2 |-> !ras_update_p2);

  // Check the prediction enable: no lookup while low, and its blocks are plain and untrained
  disabled_no_lookup :
  assert property (!safety_bpu_enable |-> !lookup_valid_p0);

  untrainable_block_plain :
  assert property (bpu_ftq_write_valid_p3 && !bpu_ftq_trainable_p3 |-> results_unused_p3 &&
                   sequential_block_ok(
      bpu_ftq_block_p3
  ));

  untrainable_no_ubtb_write :
  assert property (ubtb_write_valid_p3 |-> bpu_ftq_trainable_p3);

  // Compare a formed block with a guess on what P0 follows
  function automatic logic differs(input bpu_formed_t formed, input ubtb_guess_t guess);
    return formed.end_halfword != guess.end_halfword || formed.block.next_pc != guess.next_pc ||
        formed.history != guess.history;
  endfunction

  // Find whether some pair of directions forms the guess from P1's candidates
  logic guess_formable_p1;

  always_comb begin
    guess_formable_p1 = 1'b0;
    for (int unsigned pair = 0; pair < 4; pair++) begin
      if (!differs(
              form_block(
                  pc_p1,
                  window_end_p1,
                  first_branch_p1,
                  second_branch_p1,
                  transfer_p1,
                  pair[0],
                  pair[1]
              ),
              guess_p1
          )) begin
        guess_formable_p1 = 1'b1;
      end
    end
  end

  // P1 overrides exactly when its block differs from the guess, unless the guess carries a tagged
  // direction and other directions would form it
  p1_override_exact :
  assert property (valid_p1 && !sequential_p1 |-> override_p1 == (differs(
      formed_p1, guess_p1
  ) && !(guess_p1.hit && guess_p1.tagged_direction && guess_formable_p1)));

  tagged_direction_only_on_hit :
  assert property (valid_p1 && guess_p1.tagged_direction |-> guess_p1.hit);

  // Keep the block that P0 followed after P1, and expect P2 to override when its block differs
  ubtb_guess_t followed_p2;
  logic        deferred_p2;

  always_ff @(posedge clk) begin
    if (pipeline_advance) begin
      followed_p2              <= guess_p1;
      followed_p2.end_halfword <= override_p1 ? formed_p1.end_halfword : guess_p1.end_halfword;
      followed_p2.next_pc      <= override_p1 ? formed_p1.block.next_pc : guess_p1.next_pc;
      followed_p2.history      <= override_p1 ? formed_p1.history : guess_p1.history;
      deferred_p2              <= !override_p1 && differs(formed_p1, guess_p1);
    end
  end

  p2_follows_or_overrides :
  assert property (valid_p2 && !results_unused_p2 && !cancel_p2 && !override_p2 |-> !differs(
      formed_p2, followed_p2
  ));

  sequential_never_overridden :
  assert property ((sequential_p1 |-> !override_p1) and(sequential_p2 |-> !override_p2));

  ras_push_or_pop :
  assert property (ras_update_p2 |-> !(ras_push_p2 && ras_pop_p2));

  // Check the shape of every written block
  function automatic logic block_ok(input ftq_block_t block);
    logic [PC_WIDTH-1:0] length;
    logic [PC_WIDTH-1:0] base;
    logic                ok;
    logic [         1:0] last_slot;
    base = window_base(block.start_pc);
    length = block.end_pc - block.start_pc;
    ok = block.start_pc[0] == 1'b0 && block.end_pc[0] == 1'b0 && length != '0 &&
        length <= PC_WIDTH'(WINDOW_BYTES);
    if (block.end_kind == END_WINDOW) begin
      ok &= block.end_pc == base + PC_WIDTH'(WINDOW_BYTES);
    end
    if (block.end_kind != END_TAKEN) ok &= block.next_pc == block.end_pc;
    if (block.end_kind == END_TAKEN) ok &= block.end_cfi != CFI_NONE;
    if (block.branch_valid[1]) begin
      ok &= block.branch_valid[0] && block.branch_offset[0] < block.branch_offset[1];
    end
    last_slot = block.branch_valid[1] ? 2'b10 : (block.branch_valid[0] ? 2'b01 : 2'b00);
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (block.branch_valid[slot]) begin
        ok &= base + PC_WIDTH'({block.branch_offset[slot], 1'b0}) >= block.start_pc &&
            base + PC_WIDTH'({block.branch_offset[slot], 1'b0}) < block.end_pc;
      end
      if (block.branch_taken[slot]) begin
        ok &= last_slot[slot] && block.end_kind == END_TAKEN && block.end_cfi == CFI_BRANCH;
      end
    end
    return ok;
  endfunction

  function automatic logic sequential_block_ok(input ftq_block_t block);
    return block.end_kind == END_WINDOW && block.end_cfi == CFI_NONE &&
        block.end_pc == window_base(block.start_pc) + PC_WIDTH'(WINDOW_BYTES) &&
        block.next_pc == block.end_pc && block.branch_valid == '0;
  endfunction

  write_block_well_formed :
  assert property (bpu_ftq_write_valid_p3 |-> block_ok(bpu_ftq_block_p3));

  write_block_sequential :
  assert property (bpu_ftq_write_valid_p3 && results_unused_p3 |-> sequential_block_ok(
      bpu_ftq_block_p3
  ));

  // History after a block, from its slots
  function automatic ghist_t ghist_after(input ghist_t ghist, input ftq_block_t block);
    ghist_t shifted;
    shifted = ghist;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (block.branch_valid[slot]) shifted = {shifted[GHIST_LENGTH-2:0], block.branch_taken[slot]};
    end
    return shifted;
  endfunction

  // Track the expected start and history of the next written block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_seen             <= 1'b0;
      expected_start_pc     <= '0;
      expected_retry        <= 1'b0;
      expected_target_fault <= TARGET_FAULT_NONE;
      expected_ghist_known  <= 1'b0;
      expected_ghist        <= '0;
    end else begin
      boot_seen <= 1'b1;
      if (restart_pending) begin
        expected_start_pc     <= ftq_bpu_restart.pc;
        expected_retry        <= ftq_bpu_restart.retry;
        expected_target_fault <= ftq_bpu_restart.target_fault;
        expected_ghist_known  <= ftq_bpu_repair.restore;
        expected_ghist        <= ftq_bpu_repair.ghist;
      end else if (!boot_seen) begin
        expected_start_pc     <= soc_bpu_boot_pc;
        expected_retry        <= 1'b0;
        expected_target_fault <= TARGET_FAULT_NONE;
        expected_ghist_known  <= 1'b1;
        expected_ghist        <= '0;
      end else if (write_fire) begin
        expected_start_pc     <= bpu_ftq_block_p3.next_pc;
        expected_retry        <= 1'b0;
        expected_target_fault <= TARGET_FAULT_NONE;
        expected_ghist_known  <= 1'b1;
        expected_ghist        <= ghist_after(bpu_ftq_meta_p3.ghist, bpu_ftq_block_p3);
      end
    end
  end

  write_follows_previous :
  assert property (write_fire && boot_seen |-> bpu_ftq_block_p3.start_pc == expected_start_pc);

  write_carries_restart_flags :
  assert property (write_fire && boot_seen |->
                   bpu_ftq_block_p3.retry == expected_retry &&
                   bpu_ftq_block_p3.target_fault == expected_target_fault);

  write_history_follows_previous :
  assert property (write_fire && boot_seen && expected_ghist_known |->
                   bpu_ftq_meta_p3.ghist == expected_ghist);

  write_only_after_start :
  assert property (bpu_ftq_write_valid_p3 |-> boot_seen);

  // Follow from launch which blocks read which BTB sets, to check the training record
  logic                     launched_p1;
  logic                     launched_p2;
  logic                     launched_p3;
  logic [BTB_READ_SETS-1:0] read_sets_p2;
  logic [BTB_READ_SETS-1:0] read_sets_p3;
  logic [BTB_READ_SETS-1:0] known_sets_p2;
  logic [BTB_READ_SETS-1:0] known_sets_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_p1 <= 1'b0;
      launched_p2 <= 1'b0;
      launched_p3 <= 1'b0;
    end else begin
      if (pipeline_advance && !hold_p0) launched_p1 <= lookup_valid_p0;
      if (pipeline_advance) begin
        launched_p2 <= launched_p1;
        launched_p3 <= launched_p2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipeline_advance) begin
      read_sets_p2  <= launched_p1 ? btb_read_p1 : '0;
      read_sets_p3  <= read_sets_p2;
      known_sets_p2 <= launched_p1 ? btb_read_p1 | btb_offline_p1 : '0;
      known_sets_p3 <= known_sets_p2;
    end
  end

  // Find a way of the record that holds a row the lookup did not read
  logic meta_unread_way;

  always_comb begin
    meta_unread_way = 1'b0;
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      if (!read_sets_p3[way/BTB_WAYS] && bpu_ftq_meta_p3.btb_ways[way] != '0) begin
        meta_unread_way = 1'b1;
      end
    end
  end

  meta_unread_set_zero :
  assert property (bpu_ftq_write_valid_p3 |-> !meta_unread_way);

  meta_no_lookup_unread :
  assert property (bpu_ftq_write_valid_p3 && !launched_p3 |-> bpu_ftq_meta_p3.btb_known == '0);

  meta_known_from_lookup :
  assert property (bpu_ftq_write_valid_p3 |-> bpu_ftq_meta_p3.btb_known == known_sets_p3);

  unread_set_written :
  cover property (write_fire && launched_p3 && read_sets_p3 != '1);

  unknown_set_written :
  cover property (write_fire && launched_p3 && bpu_ftq_meta_p3.btb_known != '1);

  // Cover stalls, restarts, overrides and block kinds
  stall_seen :
  cover property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready);

  restart_while_stalled :
  cover property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready && ftq_bpu_restart_valid);

  restart_with_fault :
  cover property (write_fire && bpu_ftq_block_p3.target_fault != TARGET_FAULT_NONE);

  stopped_after_fault :
  cover property (fault_block_written && ftq_bpu_restart_valid);

  p1_override_seen :
  cover property (override_p1 && pipeline_advance && !ftq_bpu_restart_valid);

  p2_override_seen :
  cover property (override_p2 && pipeline_advance && !ftq_bpu_restart_valid);

  both_overrides_seen :
  cover property (override_p1 && override_p2 && pipeline_advance);

  deferred_kept_seen :
  cover property (valid_p2 && deferred_p2 && !override_p2 && !cancel_p2 && pipeline_advance);

  deferred_overridden_seen :
  cover property (valid_p2 && deferred_p2 && override_p2 && pipeline_advance);

  force_hold_seen :
  cover property (hold_p0 && pipeline_advance);

  cancel_seen :
  cover property (cancel_p2 && pipeline_advance && !ftq_bpu_restart_valid);

  replay_written :
  cover property (write_fire && marked_p2);

  taken_block_seen :
  cover property (write_fire && bpu_ftq_block_p3.end_kind == END_TAKEN);

  second_branch_block_seen :
  cover property (write_fire && bpu_ftq_block_p3.end_kind == END_SECOND_BRANCH &&
                  bpu_ftq_block_p3.branch_valid == 2'b11);

  two_window_block_seen :
  cover property (write_fire && window_base(
      bpu_ftq_block_p3.end_pc - 2
  ) != window_base(
      bpu_ftq_block_p3.start_pc
  ));

endmodule
