// Prediction pipeline

module kh_bpu
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Safety controller, arrays indexed by array_id_e
    input  array_maint_t  [BPU_ARRAYS-1:0] safety_bpu_maint,
    output array_report_t [BPU_ARRAYS-1:0] bpu_safety_report,
    input  retire_mask_t                   safety_bpu_retired_ways,
    input  logic                           safety_bpu_enable,
    input  logic                           safety_bpu_hold_p0,
    output logic                           bpu_ftq_trainable_p3,

    // Boot strap
    input logic [PC_WIDTH-1:0] soc_bpu_boot_pc,

    // Restart and checkpoint restore from the FTQ. The restart PC and the repair come from
    // registers that the FTQ loads with the restart valid, and P0 reads them in the next cycle.
    input logic         ftq_bpu_restart_valid,
    input bpu_restart_t ftq_bpu_restart,
    input bpu_repair_t  ftq_bpu_repair,

    // Block write into the FTQ
    output logic       bpu_ftq_write_valid_p3,
    output ftq_block_t bpu_ftq_block_p3,
    output bpu_meta_t  bpu_ftq_meta_p3,
    input  logic       ftq_bpu_ready,

    // Training writes from the FTQ
    input  logic                              ftq_bpu_btb_update_valid,
    input  btb_update_t                       ftq_bpu_btb_update,
    output logic                              bpu_ftq_btb_update_ready,
    input  logic                              ftq_bpu_bimodal_update_valid,
    input  bimodal_update_t                   ftq_bpu_bimodal_update,
    output logic                              bpu_ftq_bimodal_update_ready,
    input  logic            [TAGE_TABLES-1:0] ftq_bpu_tage_update_valid,
    input  tage_update_t    [TAGE_TABLES-1:0] ftq_bpu_tage_update,
    output logic            [TAGE_TABLES-1:0] bpu_ftq_tage_update_ready,
    input  logic                              ftq_bpu_itc_update_valid,
    input  itc_update_t                       ftq_bpu_itc_update,
    output logic                              bpu_ftq_itc_update_ready
);

  // Stage control

  logic         pipeline_advance;
  logic         force_hold;
  logic         hold_p0;
  logic         advance_p0;
  logic         override_p1;
  logic         override_p2;
  logic         cancel_p2;

  logic         valid_p0;
  logic         valid_p1;
  logic         valid_p2;
  logic         valid_p3;
  logic         fault_stop_p0;

  // Load the restart in the cycle after the redirect. The redirect cycle only empties P1 to P3.
  // The FTQ registers the restart PC and the repair in the redirect cycle, which keeps its
  // checkpoint select and history shift off the path into P0 and the return stack.
  logic restart_valid_q;
  logic restart_squash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_valid_q <= 1'b0;
    end else begin
      restart_valid_q <= ftq_bpu_restart_valid;
    end
  end

  // Empty the stages in the redirect cycle and again as P0 loads the restart
  assign restart_squash = ftq_bpu_restart_valid || restart_valid_q;

  // Stall everything while P3 waits for the FTQ
  assign pipeline_advance = !valid_p3 || ftq_bpu_ready;

  // Launch nothing while a forced BTB write takes the port or the controller holds P0
  assign force_hold = ftq_bpu_btb_update_valid && ftq_bpu_btb_update.force_write;
  assign hold_p0    = force_hold || safety_bpu_hold_p0;
  assign advance_p0 = pipeline_advance && !hold_p0;

  // P0: next PC and speculative history

  logic          [     PC_WIDTH-1:0] pc_p0;
  logic                              retry_p0;
  logic                              sequential_p0;
  target_fault_e                     target_fault_p0;
  ghist_t                            ghist_p0;
  logic                              marked_p0;
  logic          [BTB_READ_WAYS-1:0] ignore_ways_p0;

  logic          [     PC_WIDTH-1:0] window_end_p0;
  ubtb_guess_t                       ubtb_guess_p0;
  ubtb_guess_t                       guess_p0;

  assign window_end_p0 = {
    pc_p0[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1, {WINDOW_OFFSET_WIDTH{1'b0}}
  };

  // Take the uBTB guess, or the window end on a miss, a sequential block or with prediction off
  always_comb begin
    guess_p0 = ubtb_guess_p0;
    if (!ubtb_guess_p0.hit || sequential_p0 || !safety_bpu_enable) begin
      guess_p0.hit              = 1'b0;
      guess_p0.tagged_direction = 1'b0;
      guess_p0.end_halfword     = BLOCK_WINDOW_END;
      guess_p0.history          = HISTORY_NONE;
      guess_p0.next_pc          = window_end_p0;
    end
  end

  // Blocks that P0 follows on an override. P0 takes only the successor and the history shift of
  // the P1 block.
  /* verilator lint_off UNUSEDSIGNAL */
  bpu_formed_t                       formed_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  bpu_formed_t                       formed_p2;
  ghist_t                            ghist_p1;
  ghist_t                            ghist_p2;
  logic          [     PC_WIDTH-1:0] pc_p2;
  logic                              retry_p2;
  logic                              sequential_p2;
  target_fault_e                     target_fault_p2;
  logic          [BTB_READ_WAYS-1:0] error_ways_p2;

  // Select the next P0 state
  logic                              load_p0;
  logic          [     PC_WIDTH-1:0] pc_next_p0;
  logic                              retry_next_p0;
  logic                              sequential_next_p0;
  target_fault_e                     target_fault_next_p0;
  ghist_t                            ghist_next_p0;
  logic                              marked_next_p0;
  logic          [BTB_READ_WAYS-1:0] ignore_ways_next_p0;
  logic                              take_p1_override;

  assign take_p1_override = override_p1 && valid_p0 && pipeline_advance && !restart_valid_q &&
      !override_p2 && !cancel_p2;

  always_comb begin
    load_p0              = 1'b1;
    pc_next_p0           = guess_p0.next_pc;
    retry_next_p0        = 1'b0;
    sequential_next_p0   = 1'b0;
    target_fault_next_p0 = TARGET_FAULT_NONE;
    ghist_next_p0        = ghist_shift(ghist_p0, guess_p0.history);
    marked_next_p0       = 1'b0;
    ignore_ways_next_p0  = '0;
    if (restart_valid_q) begin
      pc_next_p0           = ftq_bpu_restart.pc;
      retry_next_p0        = ftq_bpu_restart.retry;
      sequential_next_p0   = ftq_bpu_restart.sequential;
      target_fault_next_p0 = ftq_bpu_restart.target_fault;
      ghist_next_p0        = ftq_bpu_repair.restore ? ftq_bpu_repair.ghist : ghist_p0;
    end else if (!valid_p0) begin
      pc_next_p0    = soc_bpu_boot_pc;
      ghist_next_p0 = '0;
    end else if (!pipeline_advance) begin
      load_p0 = 1'b0;
    end else if (cancel_p2) begin
      // Replay the cancelled block with the ways in error marked
      pc_next_p0           = pc_p2;
      retry_next_p0        = retry_p2;
      sequential_next_p0   = sequential_p2;
      target_fault_next_p0 = target_fault_p2;
      ghist_next_p0        = ghist_p2;
      marked_next_p0       = 1'b1;
      ignore_ways_next_p0  = error_ways_p2;
    end else if (fault_stop_p0) begin
      load_p0 = 1'b0;
    end else if (override_p2) begin
      pc_next_p0    = formed_p2.block.next_pc;
      ghist_next_p0 = ghist_shift(ghist_p2, formed_p2.history);
    end else if (hold_p0) begin
      load_p0 = 1'b0;
    end

    // Take the P1 override last, because its decision arrives latest
    if (take_p1_override) begin
      load_p0       = 1'b1;
      pc_next_p0    = formed_p1.block.next_pc;
      ghist_next_p0 = ghist_shift(ghist_p1, formed_p1.history);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p0        <= 1'b0;
      pc_p0           <= '0;
      retry_p0        <= 1'b0;
      sequential_p0   <= 1'b0;
      target_fault_p0 <= TARGET_FAULT_NONE;
      ghist_p0        <= '0;
      marked_p0       <= 1'b0;
      ignore_ways_p0  <= '0;
    end else if (load_p0) begin
      valid_p0        <= 1'b1;
      pc_p0           <= pc_next_p0;
      retry_p0        <= retry_next_p0;
      sequential_p0   <= sequential_next_p0;
      target_fault_p0 <= target_fault_next_p0;
      ghist_p0        <= ghist_next_p0;
      marked_p0       <= marked_next_p0;
      ignore_ways_p0  <= ignore_ways_next_p0;
    end
  end

  // Launch every array read when P0 moves into P1 with prediction enabled
  logic launch_p0;
  logic lookup_valid_p0;

  // Form the lookup valid apart from the stage control, with the FTQ's ready, the forced write and
  // the controller's hold and enable last, because the arrays plan their banks on it
  logic lookup_wanted_p0;

  assign launch_p0        = valid_p0 && advance_p0 && !fault_stop_p0;
  assign lookup_wanted_p0 = valid_p0 && !fault_stop_p0;
  assign lookup_valid_p0  = lookup_wanted_p0 && (ftq_bpu_ready || !valid_p3) && !force_hold &&
      !safety_bpu_hold_p0 && safety_bpu_enable;

  // Stop after a target-fault block until the next restart. Its first instruction traps, so no
  // block behind it is delivered, and fetching them would only send requests into the faulting
  // region.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_stop_p0 <= 1'b0;
    end else if (restart_valid_q || (cancel_p2 && pipeline_advance)) begin
      fault_stop_p0 <= 1'b0;
    end else if (launch_p0 && target_fault_p0 != TARGET_FAULT_NONE) begin
      fault_stop_p0 <= 1'b1;
    end
  end

  // Stage valids

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (restart_squash) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (pipeline_advance) begin
      valid_p1 <= valid_p0 && !fault_stop_p0 && !hold_p0 && !override_p1 && !override_p2 &&
          !cancel_p2;
      valid_p2 <= valid_p1 && !override_p2 && !cancel_p2;
      valid_p3 <= valid_p2 && !cancel_p2;
    end
  end

  // P1: block formation from the BTB and the bimodal table

  logic          [     PC_WIDTH-1:0] pc_p1;
  logic          [     PC_WIDTH-1:0] window_end_p1;
  logic                              retry_p1;
  logic                              sequential_p1;
  target_fault_e                     target_fault_p1;
  ubtb_guess_t                       guess_p1;
  logic                              predict_p1;
  logic                              results_unused_p1;
  logic                              marked_p1;
  logic          [BTB_READ_WAYS-1:0] ignore_ways_p1;

  // Carry the enable sampled at launch; a block without a lookup is formed as a sequential one
  assign results_unused_p1 = sequential_p1 || !predict_p1;

  always_ff @(posedge clk) begin
    if (advance_p0) begin
      predict_p1      <= safety_bpu_enable;
      marked_p1       <= marked_p0;
      ignore_ways_p1  <= ignore_ways_p0;
      pc_p1           <= pc_p0;
      window_end_p1   <= window_end_p0;
      retry_p1        <= retry_p0;
      sequential_p1   <= sequential_p0;
      target_fault_p1 <= target_fault_p0;
      ghist_p1        <= ghist_p0;
      guess_p1        <= guess_p0;
    end
  end

  bimodal_result_t [ BRANCH_SLOTS-1:0] bimodal_p1;
  btb_way_t        [BTB_READ_WAYS-1:0] btb_ways_p1;
  logic            [BTB_READ_SETS-1:0] btb_read_p1;
  logic            [BTB_READ_SETS-1:0] btb_offline_p1;
  bpu_candidate_t                      first_branch_p1;
  bpu_candidate_t                      second_branch_p1;
  bpu_candidate_t                      transfer_p1;
  logic                                guess_match_p1;
  logic                                guess_any_match_p1;
  logic            [ BRANCH_SLOTS-1:0] guess_taken_p1;
  btb_way_t        [BTB_READ_WAYS-1:0] select_ways_p1;
  logic            [BTB_READ_WAYS-1:0] error_ways_p1;

  // A replay takes the ways that were in error on its first pass as misses. The mask comes from
  // flops, so the late code check stays off the hit path.
  always_comb begin
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      select_ways_p1[way]     = btb_ways_p1[way];
      select_ways_p1[way].hit = btb_ways_p1[way].hit && !ignore_ways_p1[way];
      error_ways_p1[way]      = btb_ways_p1[way].error;
    end
  end
  logic first_taken_p1;
  logic second_taken_p1;

  assign first_taken_p1  = bimodal_p1[0].taken;
  assign second_taken_p1 = bimodal_p1[1].taken;

  // Pick the candidates and compare with the guess
  kh_bpu_select u_select (
      .bpu_select_pc_p1             (pc_p1),
      .bpu_select_window_end_p1     (window_end_p1),
      .bpu_select_sequential_p1     (results_unused_p1),
      .bpu_select_guess_end_p1      (guess_p1.end_halfword),
      .bpu_select_guess_history_p1  (guess_p1.history),
      .bpu_select_guess_next_pc_p1  (guess_p1.next_pc),
      .bpu_select_ways_p1           (select_ways_p1),
      .bpu_select_taken_p1          ({second_taken_p1, first_taken_p1}),
      .select_bpu_first_branch_p1   (first_branch_p1),
      .select_bpu_second_branch_p1  (second_branch_p1),
      .select_bpu_transfer_p1       (transfer_p1),
      .select_bpu_guess_match_p1    (guess_match_p1),
      .select_bpu_guess_any_match_p1(guess_any_match_p1),
      .select_bpu_guess_taken_p1    (guess_taken_p1)
  );

  assign formed_p1 = form_block(
      pc_p1,
      window_end_p1,
      first_branch_p1,
      second_branch_p1,
      transfer_p1,
      first_taken_p1,
      second_taken_p1
  );

  // Leave a direction to P2 when the guess came from a block that TAGE decided against the
  // bimodal table, and only the directions keep P1's block from the guess
  logic defer_p1;
  logic followed_first_p1;
  logic followed_second_p1;

  assign override_p1 = valid_p1 && !results_unused_p1 && !guess_match_p1 &&
      !(guess_p1.tagged_direction && guess_any_match_p1);
  assign defer_p1 = guess_p1.tagged_direction && !guess_match_p1 && guess_any_match_p1;
  assign followed_first_p1 = defer_p1 ? guess_taken_p1[0] : first_taken_p1;
  assign followed_second_p1 = defer_p1 ? guess_taken_p1[1] : second_taken_p1;

  // P2: TAGE directions, indirect and return targets, return stack

  logic             [     PC_WIDTH-1:0] window_end_p2;
  ubtb_guess_t                          guess_p2;
  logic                                 predict_p2;
  logic                                 results_unused_p2;
  logic                                 marked_p2;
  logic             [BTB_READ_WAYS-1:0] ignore_ways_p2;
  bpu_candidate_t                       first_branch_p2;
  bpu_candidate_t                       second_branch_p2;
  bpu_candidate_t                       transfer_p2;
  logic                                 first_taken_bimodal_p2;
  logic                                 second_taken_bimodal_p2;
  logic                                 first_followed_p2;
  logic                                 second_followed_p2;
  logic             [BTB_READ_WAYS-1:0] btb_hit_p2;
  btb_entry_t       [BTB_READ_WAYS-1:0] btb_entries_p2;
  logic             [BTB_READ_SETS-1:0] btb_read_p2;
  logic             [BTB_READ_SETS-1:0] btb_known_p2;
  bimodal_counter_t [ BRANCH_SLOTS-1:0] bimodal_counters_p2;

  always_ff @(posedge clk) begin
    if (pipeline_advance) begin
      pc_p2                   <= pc_p1;
      window_end_p2           <= window_end_p1;
      retry_p2                <= retry_p1;
      sequential_p2           <= sequential_p1;
      target_fault_p2         <= target_fault_p1;
      ghist_p2                <= ghist_p1;
      guess_p2                <= guess_p1;
      first_branch_p2         <= first_branch_p1;
      second_branch_p2        <= second_branch_p1;
      transfer_p2             <= transfer_p1;
      first_taken_bimodal_p2  <= first_taken_p1;
      second_taken_bimodal_p2 <= second_taken_p1;
      first_followed_p2       <= followed_first_p1;
      second_followed_p2      <= followed_second_p1;
      predict_p2              <= predict_p1;
      results_unused_p2       <= results_unused_p1;
      marked_p2               <= marked_p1;
      ignore_ways_p2          <= ignore_ways_p1;
      error_ways_p2           <= error_ways_p1;
      // A block that launched no lookup read no set
      btb_read_p2             <= btb_read_p1 & {BTB_READ_SETS{predict_p1}};
      btb_known_p2            <= (btb_read_p1 | btb_offline_p1) & {BTB_READ_SETS{predict_p1}};
      for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
        btb_hit_p2[way]     <= btb_ways_p1[way].hit;
        btb_entries_p2[way] <= btb_ways_p1[way].entry;
      end
      for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
        bimodal_counters_p2[slot] <= bimodal_p1[slot].counter;
      end
    end
  end

  tage_direction_t [BRANCH_SLOTS-1:0]                   tage_direction_p2;
  tage_slot_data_t [ TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] tage_slots_p2;
  itc_result_t                                          itc_result_p2;
  ras_checkpoint_t                                      ras_checkpoint_p2;

  // Final block, overrides and the cancel of a block that read a way in error
  logic                                                 tagged_differs_p2;
  logic                                                 btb_fallback_p2;

  kh_bpu_resolve u_resolve (
      .bpu_resolve_valid_p2          (valid_p2),
      .bpu_resolve_predict_p2        (predict_p2),
      .bpu_resolve_sequential_p2     (results_unused_p2),
      .bpu_resolve_marked_p2         (marked_p2),
      .bpu_resolve_pc_p2             (pc_p2),
      .bpu_resolve_window_end_p2     (window_end_p2),
      .bpu_resolve_retry_p2          (retry_p2),
      .bpu_resolve_target_fault_p2   (target_fault_p2),
      .bpu_resolve_error_ways_p2     (error_ways_p2),
      .bpu_resolve_ignore_ways_p2    (ignore_ways_p2),
      .bpu_resolve_first_branch_p2   (first_branch_p2),
      .bpu_resolve_second_branch_p2  (second_branch_p2),
      .bpu_resolve_transfer_p2       (transfer_p2),
      .bpu_resolve_bimodal_taken_p2  ({second_taken_bimodal_p2, first_taken_bimodal_p2}),
      .bpu_resolve_followed_p2       ({second_followed_p2, first_followed_p2}),
      .bpu_resolve_taken_p2          ({tage_direction_p2[1].taken, tage_direction_p2[0].taken}),
      .bpu_resolve_return_valid_p2   (ras_checkpoint_p2.top.valid),
      .bpu_resolve_return_address_p2 (ras_checkpoint_p2.top.address),
      .bpu_resolve_indirect_hit_p2   (itc_result_p2.hit),
      .bpu_resolve_indirect_target_p2(itc_result_p2.target),
      .resolve_bpu_cancel_p2         (cancel_p2),
      .resolve_bpu_override_p2       (override_p2),
      .resolve_bpu_fallback_p2       (btb_fallback_p2),
      .resolve_bpu_tagged_differs_p2 (tagged_differs_p2),
      .resolve_bpu_formed_p2         (formed_p2)
  );

  // Push or pop as the block moves into P3
  logic ras_update_p2;
  logic ras_push_p2;
  logic ras_pop_p2;

  assign ras_update_p2 = valid_p2 && pipeline_advance && !results_unused_p2 && !cancel_p2;
  assign ras_push_p2 = formed_p2.block.end_kind == END_TAKEN &&
      formed_p2.block.end_cfi inside {CFI_CALL, CFI_CALL_INDIRECT};
  assign ras_pop_p2 = formed_p2.block.end_kind == END_TAKEN &&
      formed_p2.block.end_cfi == CFI_RETURN;

  // P3: FTQ write and uBTB training

  bpu_formed_t formed_p3;
  ubtb_guess_t guess_p3;
  logic        results_unused_p3;
  logic        predict_p3;
  bpu_meta_t   meta_p3;
  logic        tagged_p3;

  // Keep no way in error and no way of a set that the lookup did not read in the training
  // metadata, so training never writes one back
  always_ff @(posedge clk) begin
    if (pipeline_advance) begin
      formed_p3         <= formed_p2;
      guess_p3          <= guess_p2;
      results_unused_p3 <= results_unused_p2;
      predict_p3        <= predict_p2;
      tagged_p3         <= tagged_differs_p2 && !btb_fallback_p2;
      meta_p3.ghist     <= ghist_p2;
      meta_p3.ras       <= ras_checkpoint_p2;
      for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
        meta_p3.btb_hit[way]  <= btb_hit_p2[way] && !error_ways_p2[way];
        meta_p3.btb_ways[way] <= error_ways_p2[way] || !btb_read_p2[way/BTB_WAYS] ? '0 :
            btb_entries_p2[way];
      end
      meta_p3.btb_known        <= btb_known_p2;
      meta_p3.bimodal_counters <= bimodal_counters_p2;
      meta_p3.tage_slots       <= tage_slots_p2;
      meta_p3.tage_directions  <= tage_direction_p2;
      meta_p3.itc              <= itc_result_p2;
    end
  end

  assign bpu_ftq_write_valid_p3 = valid_p3;
  assign bpu_ftq_block_p3       = formed_p3.block;
  assign bpu_ftq_meta_p3        = meta_p3;

  // Train the uBTB with every block that its guess did not match, or whose direction source
  // changed. The bit is set only when the guess was right and TAGE decided against the bimodal
  // table, so a branch whose direction keeps changing never waits for P2. A plain block with the
  // bit is stored rather than cleared, because a miss cannot carry the bit.
  logic        ubtb_write_drop_p3;
  logic        plain_p3;
  logic        guess_wrong_p3;
  logic        tagged_direction_p3;
  logic        guess_differs_p3;
  logic        ubtb_write_valid_p3;
  ubtb_write_t ubtb_write_p3;

  assign ubtb_write_drop_p3 = !ftq_bpu_ready || ftq_bpu_restart_valid;
  assign plain_p3 = formed_p3.end_halfword == BLOCK_WINDOW_END &&
      formed_p3.history == HISTORY_NONE && formed_p3.block.next_pc == formed_p3.block.end_pc;
  assign guess_wrong_p3 = guess_p3.end_halfword != formed_p3.end_halfword ||
      guess_p3.next_pc != formed_p3.block.next_pc || guess_p3.history != formed_p3.history;
  assign tagged_direction_p3 = tagged_p3 && !guess_wrong_p3;
  assign guess_differs_p3 = guess_wrong_p3 || guess_p3.tagged_direction != tagged_direction_p3;
  assign ubtb_write_valid_p3 = valid_p3 && !results_unused_p3 && guess_differs_p3;

  always_comb begin
    ubtb_write_p3                  = '0;
    ubtb_write_p3.hit              = guess_p3.hit;
    ubtb_write_p3.index            = guess_p3.index;
    ubtb_write_p3.invalidate       = plain_p3 && !tagged_direction_p3;
    ubtb_write_p3.start_pc         = formed_p3.block.start_pc;
    ubtb_write_p3.tagged_direction = tagged_direction_p3;
    ubtb_write_p3.end_halfword     = formed_p3.end_halfword;
    ubtb_write_p3.history          = formed_p3.history;
    ubtb_write_p3.next_pc          = formed_p3.block.next_pc;
  end

  // Predictors

  logic hold_p1;

  // Hold only a block that launched a lookup, because a block formed without prediction read nothing
  assign hold_p1 = valid_p1 && predict_p1 && !pipeline_advance;

  kh_ubtb u_ubtb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .safety_ubtb_maint       (safety_bpu_maint[ARRAY_UBTB]),
      .ubtb_safety_report      (bpu_safety_report[ARRAY_UBTB]),
      .bpu_ubtb_lookup_valid_p0(lookup_valid_p0 && !sequential_p0),
      .bpu_ubtb_lookup_pc_p0   (pc_p0),
      .ubtb_bpu_guess_p0       (ubtb_guess_p0),
      .bpu_ubtb_write_valid_p3 (ubtb_write_valid_p3),
      .bpu_ubtb_write_drop_p3  (ubtb_write_drop_p3),
      .bpu_ubtb_write_p3       (ubtb_write_p3)
  );

  kh_btb u_btb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safety_btb_maint       (safety_bpu_maint[ARRAY_BTB]),
      .btb_safety_report      (bpu_safety_report[ARRAY_BTB]),
      .safety_btb_retired_ways(safety_bpu_retired_ways),
      .bpu_btb_lookup_valid_p0(lookup_valid_p0),
      .bpu_btb_lookup_pc_p0   (pc_p0),
      .bpu_btb_hold_p1        (hold_p1),
      .btb_bpu_ways_p1        (btb_ways_p1),
      .btb_bpu_read_p1        (btb_read_p1),
      .btb_bpu_offline_p1     (btb_offline_p1),
      .bpu_btb_update_valid   (ftq_bpu_btb_update_valid),
      .bpu_btb_update         (ftq_bpu_btb_update),
      .btb_bpu_update_ready   (bpu_ftq_btb_update_ready)
  );

  kh_tage u_tage (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .safety_tage_maint            (safety_bpu_maint[ARRAY_TAGGED_4:ARRAY_BIMODAL]),
      .tage_safety_report           (bpu_safety_report[ARRAY_TAGGED_4:ARRAY_BIMODAL]),
      .bpu_tage_lookup_valid_p0     (lookup_valid_p0),
      .bpu_tage_lookup_pc_p0        (pc_p0),
      .bpu_tage_lookup_ghist_p0     (ghist_p0),
      .bpu_tage_hold_p1             (hold_p1),
      .bpu_tage_advance_p1          (pipeline_advance),
      .tage_bpu_bimodal_p1          (bimodal_p1),
      .tage_bpu_direction_p2        (tage_direction_p2),
      .tage_bpu_slots_p2            (tage_slots_p2),
      .bpu_tage_bimodal_update_valid(ftq_bpu_bimodal_update_valid),
      .bpu_tage_bimodal_update      (ftq_bpu_bimodal_update),
      .tage_bpu_bimodal_update_ready(bpu_ftq_bimodal_update_ready),
      .bpu_tage_tagged_update_valid (ftq_bpu_tage_update_valid),
      .bpu_tage_tagged_update       (ftq_bpu_tage_update),
      .tage_bpu_tagged_update_ready (bpu_ftq_tage_update_ready)
  );

  kh_itc u_itc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safety_itc_maint       (safety_bpu_maint[ARRAY_ITC]),
      .itc_safety_report      (bpu_safety_report[ARRAY_ITC]),
      .bpu_itc_lookup_valid_p0(lookup_valid_p0),
      .bpu_itc_lookup_pc_p0   (pc_p0),
      .bpu_itc_lookup_ghist_p0(ghist_p0),
      .bpu_itc_hold_p1        (hold_p1),
      .bpu_itc_advance_p1     (pipeline_advance),
      .itc_bpu_result_p2      (itc_result_p2),
      .bpu_itc_update_valid   (ftq_bpu_itc_update_valid),
      .bpu_itc_update         (ftq_bpu_itc_update),
      .itc_bpu_update_ready   (bpu_ftq_itc_update_ready)
  );

  kh_ras u_ras (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safety_ras_maint       (safety_bpu_maint[ARRAY_RAS]),
      .ras_safety_report      (bpu_safety_report[ARRAY_RAS]),
      .ras_bpu_checkpoint_p2  (ras_checkpoint_p2),
      .bpu_ras_update_valid_p2(ras_update_p2),
      .bpu_ras_update_drop_p2 (ftq_bpu_restart_valid),
      .bpu_ras_push_p2        (ras_push_p2),
      .bpu_ras_pop_p2         (ras_pop_p2),
      .bpu_ras_push_address_p2(formed_p2.block.end_pc),
      .bpu_ras_repair_valid   (restart_valid_q && ftq_bpu_repair.restore),
      .bpu_ras_repair         (ftq_bpu_repair.ras)
  );

  assign bpu_ftq_trainable_p3 = predict_p3;

endmodule
