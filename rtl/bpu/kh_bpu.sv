// Prediction pipeline

module kh_bpu
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Boot strap
    input logic [PC_WIDTH-1:0] soc_bpu_boot_pc,

    // Restart and checkpoint restore from the FTQ. The repair and training inputs default to idle,
    // so an instance that does not connect them yet predicts without restoring or training.
    input logic         ftq_bpu_restart_valid,
    input bpu_restart_t ftq_bpu_restart,
    input bpu_repair_t  ftq_bpu_repair = '0,

    // Block write into the FTQ
    output logic       bpu_ftq_write_valid_p3,
    output ftq_block_t bpu_ftq_block_p3,
    output bpu_meta_t  bpu_ftq_meta_p3,
    input  logic       ftq_bpu_ready,

    // Training writes from the FTQ
    input  logic                              ftq_bpu_btb_update_valid = 1'b0,
    input  btb_update_t                       ftq_bpu_btb_update = '0,
    output logic                              bpu_ftq_btb_update_ready,
    input  logic                              ftq_bpu_bimodal_update_valid = 1'b0,
    input  bimodal_update_t                   ftq_bpu_bimodal_update = '0,
    output logic                              bpu_ftq_bimodal_update_ready,
    input  logic            [TAGE_TABLES-1:0] ftq_bpu_tage_update_valid = '0,
    input  tage_update_t    [TAGE_TABLES-1:0] ftq_bpu_tage_update = '0,
    output logic            [TAGE_TABLES-1:0] bpu_ftq_tage_update_ready,
    input  logic                              ftq_bpu_itc_update_valid = 1'b0,
    input  itc_update_t                       ftq_bpu_itc_update = '0,
    output logic                              bpu_ftq_itc_update_ready
);

  localparam int unsigned POSITION_WIDTH = BLOCK_HALFWORD_WIDTH;
  localparam int unsigned LIMIT_WIDTH = BLOCK_HALFWORD_WIDTH + 1;
  localparam logic [POSITION_WIDTH-1:0] WINDOW_END_POSITION = POSITION_WIDTH'(WINDOW_HALFWORDS);
  localparam int unsigned TARGET_HIGH_WIDTH = TARGET_WIDTH - BTB_TARGET_WIDTH;

  // Block end candidate found in P1
  typedef struct packed {
    logic                      valid;
    logic [POSITION_WIDTH-1:0] position;
    logic [POSITION_WIDTH-1:0] end_halfword;
    logic                      fits;
    cfi_kind_e                 cfi;
    logic [PC_WIDTH-1:0]       target;
  } candidate_t;

  // Block with its end position and history shift
  typedef struct packed {
    ftq_block_t                block;
    logic [POSITION_WIDTH-1:0] end_halfword;
    history_shift_e            history;
  } formed_t;

  // Address of a position in the block
  function automatic logic [PC_WIDTH-1:0] position_pc(logic [PC_WIDTH-1:0] start_pc,
                                                      logic [POSITION_WIDTH-1:0] position);
    return window_base(start_pc) + PC_WIDTH'({position, 1'b0});
  endfunction

  // Form a block from the candidates and the directions of its two branches
  function automatic formed_t form_block(logic [PC_WIDTH-1:0] start_pc, candidate_t first_branch,
                                         candidate_t second_branch, candidate_t transfer,
                                         logic first_taken, logic second_taken);
    formed_t                      formed;
    logic                         cut;
    logic    [POSITION_WIDTH-1:0] cut_position;

    formed                = '0;
    formed.block.start_pc = start_pc;
    formed.block.end_kind = END_WINDOW;
    formed.block.end_cfi  = CFI_NONE;
    formed.end_halfword   = WINDOW_END_POSITION;
    formed.history        = HISTORY_NONE;
    cut                   = 1'b0;
    cut_position          = WINDOW_END_POSITION;

    if (first_branch.valid && first_taken) begin
      if (first_branch.fits) begin
        formed.block.end_kind         = END_TAKEN;
        formed.block.end_cfi          = first_branch.cfi;
        formed.block.next_pc          = first_branch.target;
        formed.block.branch_valid[0]  = 1'b1;
        formed.block.branch_offset[0] = first_branch.position;
        formed.block.branch_taken[0]  = 1'b1;
        formed.end_halfword           = first_branch.end_halfword;
        formed.history                = HISTORY_ONE;
      end else begin
        cut          = 1'b1;
        cut_position = first_branch.position;
      end
    end else if (second_branch.valid) begin
      formed.block.branch_valid[0]  = 1'b1;
      formed.block.branch_offset[0] = first_branch.position;
      if (second_branch.fits) begin
        formed.block.branch_valid[1]  = 1'b1;
        formed.block.branch_offset[1] = second_branch.position;
        formed.block.branch_taken[1]  = second_taken;
        formed.block.end_kind         = second_taken ? END_TAKEN : END_SECOND_BRANCH;
        formed.block.end_cfi          = second_branch.cfi;
        formed.block.next_pc          = second_branch.target;
        formed.end_halfword           = second_branch.end_halfword;
        formed.history                = second_taken ? HISTORY_ZERO_ONE : HISTORY_ZERO_ZERO;
      end else begin
        cut            = 1'b1;
        cut_position   = second_branch.position;
        formed.history = HISTORY_ZERO;
      end
    end else if (transfer.valid) begin
      if (first_branch.valid) begin
        formed.block.branch_valid[0]  = 1'b1;
        formed.block.branch_offset[0] = first_branch.position;
        formed.history                = HISTORY_ZERO;
      end
      if (transfer.fits) begin
        formed.block.end_kind = END_TAKEN;
        formed.block.end_cfi  = transfer.cfi;
        formed.block.next_pc  = transfer.target;
        formed.end_halfword   = transfer.end_halfword;
      end else begin
        cut          = 1'b1;
        cut_position = transfer.position;
      end
    end else if (first_branch.valid && first_branch.position < WINDOW_END_POSITION) begin
      formed.block.branch_valid[0]  = 1'b1;
      formed.block.branch_offset[0] = first_branch.position;
      formed.history                = HISTORY_ZERO;
    end

    // End just before a transfer that would reach past the 32 bytes
    if (cut) begin
      formed.end_halfword = cut_position;
      formed.block.end_kind = (cut_position == WINDOW_END_POSITION) ? END_WINDOW :
                                                                       END_SECOND_BRANCH;
      formed.block.end_cfi = CFI_NONE;
    end

    formed.block.end_pc = position_pc(start_pc, formed.end_halfword);
    if (formed.block.end_kind != END_TAKEN) formed.block.next_pc = formed.block.end_pc;
    return formed;
  endfunction

  // Stage control

  logic pipeline_advance;
  logic force_hold;
  logic advance_p0;
  logic override_p1;
  logic override_p2;

  logic valid_p0;
  logic valid_p1;
  logic valid_p2;
  logic valid_p3;

  // Stall everything while P3 waits for the FTQ
  assign pipeline_advance = !valid_p3 || ftq_bpu_ready;

  // A forced BTB write takes the port, so P0 launches nothing this cycle
  assign force_hold = ftq_bpu_btb_update_valid && ftq_bpu_btb_update.force_write;
  assign advance_p0 = pipeline_advance && !force_hold;

  // P0: next PC and speculative history

  logic          [PC_WIDTH-1:0] pc_p0;
  logic                         retry_p0;
  logic                         sequential_p0;
  target_fault_e                target_fault_p0;
  ghist_t                       ghist_p0;

  logic          [PC_WIDTH-1:0] window_end_p0;
  ubtb_guess_t                  ubtb_guess_p0;
  ubtb_guess_t                  guess_p0;

  assign window_end_p0 = {
    pc_p0[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1, {WINDOW_OFFSET_WIDTH{1'b0}}
  };

  // Take the uBTB guess, or the window end on a miss or a sequential block
  always_comb begin
    guess_p0 = ubtb_guess_p0;
    if (!ubtb_guess_p0.hit || sequential_p0) begin
      guess_p0.hit          = 1'b0;
      guess_p0.end_halfword = WINDOW_END_POSITION;
      guess_p0.history      = HISTORY_NONE;
      guess_p0.next_pc      = window_end_p0;
    end
  end

  // Select the next P0 state
  // P0 takes only the successor and the history shift of the P1 block
  /* verilator lint_off UNUSEDSIGNAL */
  formed_t                      formed_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  formed_t                      formed_p2;
  ghist_t                       ghist_p1;
  ghist_t                       ghist_p2;

  logic                         load_p0;
  logic          [PC_WIDTH-1:0] pc_next_p0;
  logic                         retry_next_p0;
  logic                         sequential_next_p0;
  target_fault_e                target_fault_next_p0;
  ghist_t                       ghist_next_p0;

  always_comb begin
    load_p0              = 1'b1;
    pc_next_p0           = guess_p0.next_pc;
    retry_next_p0        = 1'b0;
    sequential_next_p0   = 1'b0;
    target_fault_next_p0 = TARGET_FAULT_NONE;
    ghist_next_p0        = ghist_shift(ghist_p0, guess_p0.history);
    if (ftq_bpu_restart_valid) begin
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
    end else if (override_p2) begin
      pc_next_p0    = formed_p2.block.next_pc;
      ghist_next_p0 = ghist_shift(ghist_p2, formed_p2.history);
    end else if (override_p1) begin
      pc_next_p0    = formed_p1.block.next_pc;
      ghist_next_p0 = ghist_shift(ghist_p1, formed_p1.history);
    end else if (force_hold) begin
      load_p0 = 1'b0;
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
    end else if (load_p0) begin
      valid_p0        <= 1'b1;
      pc_p0           <= pc_next_p0;
      retry_p0        <= retry_next_p0;
      sequential_p0   <= sequential_next_p0;
      target_fault_p0 <= target_fault_next_p0;
      ghist_p0        <= ghist_next_p0;
    end
  end

  // Launch every array read when P0 moves into P1
  logic lookup_valid_p0;

  assign lookup_valid_p0 = valid_p0 && advance_p0;

  // Stage valids

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (ftq_bpu_restart_valid) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (pipeline_advance) begin
      valid_p1 <= valid_p0 && !force_hold && !override_p1 && !override_p2;
      valid_p2 <= valid_p1 && !override_p2;
      valid_p3 <= valid_p2;
    end
  end

  // P1: block formation from the BTB and the bimodal table

  logic          [PC_WIDTH-1:0] pc_p1;
  logic                         retry_p1;
  logic                         sequential_p1;
  target_fault_e                target_fault_p1;
  ubtb_guess_t                  guess_p1;

  always_ff @(posedge clk) begin
    if (advance_p0) begin
      pc_p1           <= pc_p0;
      retry_p1        <= retry_p0;
      sequential_p1   <= sequential_p0;
      target_fault_p1 <= target_fault_p0;
      ghist_p1        <= ghist_p0;
      guess_p1        <= guess_p0;
    end
  end

  btb_way_t        [       BTB_READ_WAYS-1:0]                    btb_ways_p1;
  bimodal_result_t [        BRANCH_SLOTS-1:0]                    bimodal_p1;

  logic            [HALFWORD_INDEX_WIDTH-1:0]                    start_halfword_p1;
  logic            [         LIMIT_WIDTH-1:0]                    limit_p1;
  logic            [      POSITION_WIDTH-1:0]                    way_position_p1   [BTB_READ_WAYS];
  logic            [         LIMIT_WIDTH-1:0]                    way_end_p1        [BTB_READ_WAYS];
  logic            [            PC_WIDTH-1:0]                    way_target_p1     [BTB_READ_WAYS];
  logic            [       BTB_READ_WAYS-1:0]                    way_hit_p1;
  logic            [       BTB_READ_WAYS-1:0]                    way_fits_p1;
  logic            [       BTB_READ_WAYS-1:0]                    way_branch_p1;
  logic            [       BTB_READ_WAYS-1:0]                    way_candidate_p1;
  logic            [       BTB_READ_WAYS-1:0][BTB_READ_WAYS-1:0] way_before_p1;

  assign start_halfword_p1 = pc_p1[WINDOW_OFFSET_WIDTH-1:1];
  assign limit_p1 = LIMIT_WIDTH'(start_halfword_p1) + LIMIT_WIDTH'(WINDOW_HALFWORDS);

  // Decode each way in parallel with its tag compare
  always_comb begin
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      logic kind_known;
      kind_known = btb_ways_p1[way].entry.cfi inside {CFI_BRANCH, CFI_JUMP, CFI_CALL,
                                                      CFI_INDIRECT, CFI_CALL_INDIRECT, CFI_RETURN};
      way_position_p1[way] = {way >= BTB_WAYS, btb_ways_p1[way].entry.offset};
      way_end_p1[way] = LIMIT_WIDTH'(way_position_p1[way]) +
          (btb_ways_p1[way].entry.compressed ? LIMIT_WIDTH'(1) : LIMIT_WIDTH'(2));
      way_target_p1[way] = {
        pc_p1[PC_WIDTH-1-:TARGET_HIGH_WIDTH], btb_ways_p1[way].entry.target, 1'b0
      };
      way_hit_p1[way] = btb_ways_p1[way].hit && kind_known && !sequential_p1 &&
          way_position_p1[way] >= POSITION_WIDTH'(start_halfword_p1) &&
          LIMIT_WIDTH'(way_position_p1[way]) < limit_p1;
      way_fits_p1[way] = way_end_p1[way] <= limit_p1;
      way_branch_p1[way] = btb_ways_p1[way].entry.cfi == CFI_BRANCH;
    end
  end

  // Order the ways by position, the lower way first at equal positions
  always_comb begin
    for (int unsigned earlier = 0; earlier < BTB_READ_WAYS; earlier++) begin
      for (int unsigned later = 0; later < BTB_READ_WAYS; later++) begin
        way_before_p1[earlier][later] = (way_position_p1[earlier] < way_position_p1[later]) ||
            (way_position_p1[earlier] == way_position_p1[later] && earlier < later);
      end
    end
  end

  // Keep only the lowest way at each position
  always_comb begin
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      way_candidate_p1[way] = way_hit_p1[way];
      for (int unsigned other = 0; other < way; other++) begin
        if (way_hit_p1[other] && way_position_p1[other] == way_position_p1[way]) begin
          way_candidate_p1[way] = 1'b0;
        end
      end
    end
  end

  // Pick the first two branches and the first other transfer
  logic [BTB_READ_WAYS-1:0] branch_candidate_p1;
  logic [BTB_READ_WAYS-1:0] transfer_candidate_p1;
  logic [BTB_READ_WAYS-1:0] first_select_p1;
  logic [BTB_READ_WAYS-1:0] second_select_p1;
  logic [BTB_READ_WAYS-1:0] transfer_select_p1;

  assign branch_candidate_p1   = way_candidate_p1 & way_branch_p1;
  assign transfer_candidate_p1 = way_candidate_p1 & ~way_branch_p1;

  always_comb begin
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      logic [BTB_READ_WAYS-1:0] earlier_branches;
      logic [BTB_READ_WAYS-1:0] earlier_transfers;
      for (int unsigned other = 0; other < BTB_READ_WAYS; other++) begin
        earlier_branches[other]  = branch_candidate_p1[other] && way_before_p1[other][way];
        earlier_transfers[other] = transfer_candidate_p1[other] && way_before_p1[other][way];
      end
      first_select_p1[way] = branch_candidate_p1[way] && earlier_branches == '0;
      second_select_p1[way] = branch_candidate_p1[way] && earlier_branches != '0 &&
          (earlier_branches & (earlier_branches - 1'b1)) == '0;
      transfer_select_p1[way] = transfer_candidate_p1[way] && earlier_transfers == '0;
    end

    // Drop branches behind the transfer
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      for (int unsigned other = 0; other < BTB_READ_WAYS; other++) begin
        if (transfer_select_p1[other] && way_before_p1[other][way]) begin
          first_select_p1[way]  = 1'b0;
          second_select_p1[way] = 1'b0;
        end
      end
    end
  end

  // Gather the selected ways
  function automatic candidate_t select_candidate(
      logic [BTB_READ_WAYS-1:0] select, logic [POSITION_WIDTH-1:0] position[BTB_READ_WAYS],
      logic [LIMIT_WIDTH-1:0] end_halfword[BTB_READ_WAYS], logic [BTB_READ_WAYS-1:0] fits,
      btb_way_t [BTB_READ_WAYS-1:0] ways, logic [PC_WIDTH-1:0] target[BTB_READ_WAYS]);
    candidate_t candidate;
    candidate = '0;
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      if (select[way]) begin
        candidate.valid |= 1'b1;
        candidate.position |= position[way];
        candidate.end_halfword |= end_halfword[way][POSITION_WIDTH-1:0];
        candidate.fits |= fits[way];
        candidate.cfi = cfi_kind_e'(candidate.cfi | ways[way].entry.cfi);
        candidate.target |= target[way];
      end
    end
    return candidate;
  endfunction

  candidate_t first_branch_p1;
  candidate_t second_branch_p1;
  candidate_t transfer_p1;

  assign first_branch_p1 = select_candidate(
      first_select_p1, way_position_p1, way_end_p1, way_fits_p1, btb_ways_p1, way_target_p1
  );
  assign second_branch_p1 = select_candidate(
      second_select_p1, way_position_p1, way_end_p1, way_fits_p1, btb_ways_p1, way_target_p1
  );
  assign transfer_p1 = select_candidate(
      transfer_select_p1, way_position_p1, way_end_p1, way_fits_p1, btb_ways_p1, way_target_p1
  );

  assign formed_p1 = form_block(
      pc_p1,
      first_branch_p1,
      second_branch_p1,
      transfer_p1,
      bimodal_p1[0].taken,
      bimodal_p1[1].taken
  );

  // Compare each way with the guess alongside the tag compare
  logic [     PC_WIDTH-1:0] guess_end_pc_p1;
  logic                     guess_next_is_end_p1;
  logic [BTB_READ_WAYS-1:0] way_taken_match_p1;
  logic [BTB_READ_WAYS-1:0] way_end_match_p1;
  logic [BTB_READ_WAYS-1:0] way_cut_match_p1;

  assign guess_end_pc_p1 = position_pc(pc_p1, guess_p1.end_halfword);
  assign guess_next_is_end_p1 = guess_p1.next_pc == guess_end_pc_p1;

  always_comb begin
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      logic end_equal;
      end_equal = way_end_p1[way] == LIMIT_WIDTH'(guess_p1.end_halfword);
      way_taken_match_p1[way] = end_equal && way_target_p1[way] == guess_p1.next_pc;
      way_end_match_p1[way] = end_equal && guess_next_is_end_p1;
      way_cut_match_p1[way] = way_position_p1[way] == guess_p1.end_halfword && guess_next_is_end_p1;
    end
  end

  // Decide the P1 override from the match bits of the chosen case
  logic first_taken_p1;
  logic second_taken_p1;
  logic guess_match_p1;

  assign first_taken_p1  = bimodal_p1[0].taken;
  assign second_taken_p1 = bimodal_p1[1].taken;

  always_comb begin
    if (first_branch_p1.valid && first_taken_p1) begin
      guess_match_p1 = first_branch_p1.fits ?
          (|(first_select_p1 & way_taken_match_p1)) && guess_p1.history == HISTORY_ONE :
          (|(first_select_p1 & way_cut_match_p1)) && guess_p1.history == HISTORY_NONE;
    end else if (second_branch_p1.valid) begin
      if (!second_branch_p1.fits) begin
        guess_match_p1 = (|(second_select_p1 & way_cut_match_p1)) &&
            guess_p1.history == HISTORY_ZERO;
      end else if (second_taken_p1) begin
        guess_match_p1 = (|(second_select_p1 & way_taken_match_p1)) &&
            guess_p1.history == HISTORY_ZERO_ONE;
      end else begin
        guess_match_p1 = (|(second_select_p1 & way_end_match_p1)) &&
            guess_p1.history == HISTORY_ZERO_ZERO;
      end
    end else if (transfer_p1.valid) begin
      guess_match_p1 = (transfer_p1.fits ? |(transfer_select_p1 & way_taken_match_p1) :
                                           |(transfer_select_p1 & way_cut_match_p1)) &&
          guess_p1.history == (first_branch_p1.valid ? HISTORY_ZERO : HISTORY_NONE);
    end else begin
      guess_match_p1 = guess_p1.end_halfword == WINDOW_END_POSITION && guess_next_is_end_p1 &&
          guess_p1.history == ((first_branch_p1.valid &&
                                first_branch_p1.position < WINDOW_END_POSITION) ?
                               HISTORY_ZERO : HISTORY_NONE);
    end
  end

  assign override_p1 = valid_p1 && !sequential_p1 && !guess_match_p1;

  // A way that hit with a check error cancels the BTB prediction in P2
  logic btb_error_p1;

  always_comb begin
    btb_error_p1 = 1'b0;
    for (int unsigned way = 0; way < BTB_READ_WAYS; way++) begin
      btb_error_p1 |= way_hit_p1[way] && btb_ways_p1[way].error;
    end
  end

  // P2: TAGE directions, indirect and return targets, return stack

  logic             [     PC_WIDTH-1:0] pc_p2;
  logic                                 retry_p2;
  logic                                 sequential_p2;
  target_fault_e                        target_fault_p2;
  ubtb_guess_t                          guess_p2;
  candidate_t                           first_branch_p2;
  candidate_t                           second_branch_p2;
  candidate_t                           transfer_p2;
  logic                                 first_taken_bimodal_p2;
  logic                                 second_taken_bimodal_p2;
  logic                                 btb_error_p2;
  logic             [BTB_READ_WAYS-1:0] btb_hit_p2;
  btb_entry_t       [BTB_READ_WAYS-1:0] btb_entries_p2;
  bimodal_counter_t [ BRANCH_SLOTS-1:0] bimodal_counters_p2;

  always_ff @(posedge clk) begin
    if (pipeline_advance) begin
      pc_p2                   <= pc_p1;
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
      btb_error_p2            <= btb_error_p1 && !sequential_p1;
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

  // Replace the transfer target by the return stack or the ITC
  logic                                                 first_taken_p2;
  logic                                                 second_taken_p2;
  logic                                                 use_return_p2;
  logic                                                 use_indirect_p2;
  logic            [    PC_WIDTH-1:0]                   transfer_target_p2;
  candidate_t                                           transfer_final_p2;

  assign first_taken_p2 = tage_direction_p2[0].taken;
  assign second_taken_p2 = tage_direction_p2[1].taken;

  assign use_return_p2 = transfer_p2.cfi == CFI_RETURN && ras_checkpoint_p2.top.valid;
  assign use_indirect_p2 = transfer_p2.cfi inside {CFI_INDIRECT, CFI_CALL_INDIRECT} &&
      itc_result_p2.hit;

  always_comb begin
    transfer_target_p2 = transfer_p2.target;
    if (use_return_p2) begin
      transfer_target_p2 = {ras_checkpoint_p2.top.address, 1'b0};
    end else if (use_indirect_p2) begin
      transfer_target_p2 = itc_result_p2.target;
    end
    transfer_final_p2        = transfer_p2;
    transfer_final_p2.target = transfer_target_p2;
  end

  // Override only on what P2 changes
  logic transfer_ends_p2;
  logic direction_changed_p2;
  logic target_changed_p2;

  assign transfer_ends_p2 = transfer_p2.valid && transfer_p2.fits &&
      !(first_branch_p2.valid && first_taken_p2) && !second_branch_p2.valid;
  assign direction_changed_p2 =
      (first_branch_p2.valid && first_taken_p2 != first_taken_bimodal_p2) ||
      (second_branch_p2.valid && second_branch_p2.fits && !first_taken_p2 &&
       second_taken_p2 != second_taken_bimodal_p2);
  assign target_changed_p2 = transfer_ends_p2 && transfer_target_p2 != transfer_p2.target;

  assign override_p2 = valid_p2 && !sequential_p2 &&
      (btb_error_p2 || direction_changed_p2 || target_changed_p2);

  // Form the final block, or the window-end block after a BTB error
  candidate_t no_candidate;

  assign no_candidate = '0;

  always_comb begin
    if (btb_error_p2) begin
      formed_p2 = form_block(pc_p2, no_candidate, no_candidate, no_candidate, 1'b0, 1'b0);
    end else begin
      formed_p2 = form_block(pc_p2, first_branch_p2, second_branch_p2, transfer_final_p2,
                             first_taken_p2, second_taken_p2);
    end
    formed_p2.block.retry        = retry_p2;
    formed_p2.block.target_fault = target_fault_p2;
  end

  // Push or pop as the block moves into P3
  logic ras_update_p2;
  logic ras_push_p2;
  logic ras_pop_p2;

  assign ras_update_p2 = valid_p2 && pipeline_advance && !ftq_bpu_restart_valid && !sequential_p2;
  assign ras_push_p2 = formed_p2.block.end_kind == END_TAKEN &&
      formed_p2.block.end_cfi inside {CFI_CALL, CFI_CALL_INDIRECT};
  assign ras_pop_p2 = formed_p2.block.end_kind == END_TAKEN &&
      formed_p2.block.end_cfi == CFI_RETURN;

  // P3: FTQ write and uBTB training

  formed_t     formed_p3;
  ubtb_guess_t guess_p3;
  logic        sequential_p3;
  bpu_meta_t   meta_p3;

  always_ff @(posedge clk) begin
    if (pipeline_advance) begin
      formed_p3                <= formed_p2;
      guess_p3                 <= guess_p2;
      sequential_p3            <= sequential_p2;
      meta_p3.ghist            <= ghist_p2;
      meta_p3.ras              <= ras_checkpoint_p2;
      meta_p3.btb_hit          <= btb_hit_p2;
      meta_p3.btb_ways         <= btb_entries_p2;
      meta_p3.bimodal_counters <= bimodal_counters_p2;
      meta_p3.tage_slots       <= tage_slots_p2;
      meta_p3.tage_directions  <= tage_direction_p2;
      meta_p3.itc              <= itc_result_p2;
    end
  end

  assign bpu_ftq_write_valid_p3 = valid_p3;
  assign bpu_ftq_block_p3       = formed_p3.block;
  assign bpu_ftq_meta_p3        = meta_p3;

  // Train the uBTB with every block that its guess did not match
  logic        write_fire_p3;
  logic        plain_p3;
  logic        guess_differs_p3;
  logic        ubtb_write_valid_p3;
  ubtb_write_t ubtb_write_p3;

  assign write_fire_p3 = valid_p3 && ftq_bpu_ready && !ftq_bpu_restart_valid;
  assign plain_p3 = formed_p3.end_halfword == WINDOW_END_POSITION &&
      formed_p3.history == HISTORY_NONE && formed_p3.block.next_pc == formed_p3.block.end_pc;
  assign guess_differs_p3 = guess_p3.hit ?
      (guess_p3.end_halfword != formed_p3.end_halfword ||
       guess_p3.next_pc != formed_p3.block.next_pc || guess_p3.history != formed_p3.history) :
      !plain_p3;
  assign ubtb_write_valid_p3 = write_fire_p3 && !sequential_p3 && guess_differs_p3;

  always_comb begin
    ubtb_write_p3              = '0;
    ubtb_write_p3.hit          = guess_p3.hit;
    ubtb_write_p3.index        = guess_p3.index;
    ubtb_write_p3.invalidate   = plain_p3;
    ubtb_write_p3.start_pc     = formed_p3.block.start_pc;
    ubtb_write_p3.end_halfword = formed_p3.end_halfword;
    ubtb_write_p3.history      = formed_p3.history;
    ubtb_write_p3.next_pc      = formed_p3.block.next_pc;
  end

  // Predictors

  logic hold_p1;

  assign hold_p1 = valid_p1 && !pipeline_advance;

  kh_ubtb u_ubtb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bpu_ubtb_lookup_valid_p0(lookup_valid_p0 && !sequential_p0),
      .bpu_ubtb_lookup_pc_p0   (pc_p0),
      .ubtb_bpu_guess_p0       (ubtb_guess_p0),
      .bpu_ubtb_write_valid_p3 (ubtb_write_valid_p3),
      .bpu_ubtb_write_p3       (ubtb_write_p3)
  );

  kh_btb u_btb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bpu_btb_lookup_valid_p0(lookup_valid_p0),
      .bpu_btb_lookup_pc_p0   (pc_p0),
      .bpu_btb_hold_p1        (hold_p1),
      .btb_bpu_ways_p1        (btb_ways_p1),
      .bpu_btb_update_valid   (ftq_bpu_btb_update_valid),
      .bpu_btb_update         (ftq_bpu_btb_update),
      .btb_bpu_update_ready   (bpu_ftq_btb_update_ready)
  );

  kh_tage u_tage (
      .clk                          (clk),
      .rst_n                        (rst_n),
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
      .ras_bpu_checkpoint_p2  (ras_checkpoint_p2),
      .bpu_ras_update_valid_p2(ras_update_p2),
      .bpu_ras_push_p2        (ras_push_p2),
      .bpu_ras_pop_p2         (ras_pop_p2),
      .bpu_ras_push_address_p2(formed_p2.block.end_pc),
      .bpu_ras_repair_valid   (ftq_bpu_restart_valid && ftq_bpu_repair.restore),
      .bpu_ras_repair         (ftq_bpu_repair.ras)
  );

endmodule
