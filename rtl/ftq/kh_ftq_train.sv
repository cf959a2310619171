// Training rows of one committed block

module kh_ftq_train
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Committed entry
    input logic                                                    train_valid,
    input logic       [    PC_WIDTH-1:0]                           train_start_pc,
    input ghist_t                                                  train_ghist,
    input logic       [BRANCH_SLOTS-1:0]                           train_branch_valid,
    input logic       [BRANCH_SLOTS-1:0][BLOCK_HALFWORD_WIDTH-1:0] train_branch_offset,
    input logic       [BRANCH_SLOTS-1:0]                           train_branch_taken,
    input block_end_e                                              train_end_kind,
    input cfi_kind_e                                               train_end_cfi,
    input logic       [    PC_WIDTH-1:0]                           train_end_pc,
    input logic       [    PC_WIDTH-1:0]                           train_next_pc,

    // Redirect that cut the block
    input logic                            train_cut_valid,
    input logic                            train_cut_backend,
    input logic [BLOCK_HALFWORD_WIDTH-1:0] train_cut_position,
    input logic                            train_cut_branch,
    input logic                            train_cut_taken,

    // Transfer that the BTB learns
    input logic                     train_event_valid,
    input logic      [PC_WIDTH-1:0] train_event_pc,
    input logic                     train_event_compressed,
    input cfi_kind_e                train_event_cfi,
    input logic                     train_event_taken,
    input logic      [PC_WIDTH-1:0] train_event_target,

    // Rows read at prediction
    input btb_entry_t       [BTB_READ_WAYS-1:0]                   train_btb_ways,
    input bimodal_counter_t [ BRANCH_SLOTS-1:0]                   train_bimodal_counters,
    input tage_slot_data_t  [  TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] train_tage_slots,
    input tage_direction_t  [ BRANCH_SLOTS-1:0]                   train_tage_directions,
    input itc_result_t                                            train_itc,

    // Way replaced when the BTB set has no free way, and the retired ways never allocated
    input logic [BTB_WAY_WIDTH-1:0] train_btb_victim,
    input logic [     BTB_WAYS-1:0] train_btb_retired,

    // Rows to write, each only when it changed. The BTB row comes one cycle after the others,
    // with its own stage valid.
    output logic                              train_btb_stage_valid,
    output logic                              train_btb_write,
    output btb_update_t                       train_btb_update,
    output logic                              train_btb_allocate,
    output logic                              train_bimodal_write,
    output bimodal_update_t                   train_bimodal_update,
    output logic            [TAGE_TABLES-1:0] train_tage_write,
    output tage_update_t    [TAGE_TABLES-1:0] train_tage_update,
    output logic                              train_itc_write,
    output itc_update_t                       train_itc_update
);

  localparam logic [TAGE_COUNTER_WIDTH-1:0] TAGE_COUNTER_MAX = '1;
  localparam logic [TAGE_COUNTER_WIDTH-1:0] TAGE_WEAK_TAKEN = TAGE_COUNTER_WIDTH'(4);
  localparam logic [TAGE_COUNTER_WIDTH-1:0] TAGE_WEAK_NOT_TAKEN = TAGE_COUNTER_WIDTH'(3);
  localparam logic [BIMODAL_COUNTER_WIDTH-1:0] BIMODAL_COUNTER_MAX = '1;

  // Form the final slots: the kept slots lie before the cut, and X joins as the next slot
  logic [BRANCH_SLOTS-1:0] final_valid;
  logic [BRANCH_SLOTS-1:0] final_taken;

  always_comb begin
    logic x_placed;
    final_valid = train_branch_valid;
    final_taken = train_branch_taken;
    x_placed    = 1'b0;
    if (train_cut_valid) begin
      for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
        final_valid[slot] = train_branch_valid[slot] &&
            train_branch_offset[slot] < train_cut_position;
        final_taken[slot] = 1'b0;
        if (!final_valid[slot] && !x_placed && train_cut_backend && train_cut_branch) begin
          final_valid[slot] = 1'b1;
          final_taken[slot] = train_cut_taken;
          x_placed          = 1'b1;
        end
      end
    end
  end

  // Train the bimodal counters that decided or were used as the alternate
  always_comb begin
    train_bimodal_update.row      = bimodal_row(train_start_pc);
    train_bimodal_update.counters = train_bimodal_counters;
    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      logic bimodal_used;
      bimodal_used = train_tage_directions[slot].provider == '0 ||
          (train_tage_directions[slot].alternate == '0 &&
           train_tage_directions[slot].alternate_used);
      if (final_valid[slot] && bimodal_used) begin
        if (final_taken[slot] && train_bimodal_counters[slot] != BIMODAL_COUNTER_MAX) begin
          train_bimodal_update.counters[slot] = train_bimodal_counters[slot] + 1'b1;
        end else if (!final_taken[slot] && train_bimodal_counters[slot] != '0) begin
          train_bimodal_update.counters[slot] = train_bimodal_counters[slot] - 1'b1;
        end
      end
    end
    train_bimodal_write = train_valid && train_bimodal_update.counters != train_bimodal_counters;
  end

  // Train the provider, its useful bit and the tables above it
  always_comb begin
    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      train_tage_update[table_index].index = tage_index(train_start_pc, train_ghist, table_index);
      train_tage_update[table_index].slots = train_tage_slots[table_index];
    end

    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      logic                           predicted;
      logic [TAGE_PROVIDER_WIDTH-1:0] provider;
      logic [TAGE_PROVIDER_WIDTH-1:0] alternate;
      logic                           outcome;
      logic                           provider_taken;
      logic                           alternate_taken;
      logic [TAGE_PROVIDER_WIDTH-1:0] table_number;
      logic                           allocated;

      predicted = train_tage_directions[slot].taken;
      provider = train_tage_directions[slot].provider;
      alternate = train_tage_directions[slot].alternate;
      outcome = final_taken[slot];

      // Read the provider and alternate predictions from the stored slots
      provider_taken = train_bimodal_counters[slot][BIMODAL_COUNTER_WIDTH-1];
      alternate_taken = train_bimodal_counters[slot][BIMODAL_COUNTER_WIDTH-1];
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        table_number = TAGE_PROVIDER_WIDTH'(table_index + 1);
        if (provider == table_number) begin
          provider_taken = train_tage_slots[table_index][slot].counter[TAGE_COUNTER_WIDTH-1];
        end
        if (alternate == table_number) begin
          alternate_taken = train_tage_slots[table_index][slot].counter[TAGE_COUNTER_WIDTH-1];
        end
      end

      allocated = 1'b0;
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        tage_slot_data_t stored;
        tage_slot_data_t trained;
        stored       = train_tage_slots[table_index][slot];
        trained      = stored;
        table_number = TAGE_PROVIDER_WIDTH'(table_index + 1);

        // Move the provider's counter and useful bit
        if (provider == table_number) begin
          if (outcome && stored.counter != TAGE_COUNTER_MAX) begin
            trained.counter = stored.counter + 1'b1;
          end else if (!outcome && stored.counter != '0) begin
            trained.counter = stored.counter - 1'b1;
          end
          if (provider_taken != alternate_taken) trained.useful = provider_taken == outcome;
        end

        // Allocate the first table above the provider with useful clear
        if (predicted != outcome && table_number > provider && !stored.useful && !allocated) begin
          trained.valid   = 1'b1;
          trained.tag     = tage_tag(train_start_pc, train_ghist, table_index);
          trained.counter = outcome ? TAGE_WEAK_TAKEN : TAGE_WEAK_NOT_TAKEN;
          trained.useful  = 1'b0;
          allocated       = 1'b1;
        end

        if (final_valid[slot]) train_tage_update[table_index].slots[slot] = trained;
      end

      // Age the tables above the provider when none could take the branch
      if (final_valid[slot] && predicted != outcome && !allocated) begin
        for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
          if (TAGE_PROVIDER_WIDTH'(table_index + 1) > provider) begin
            train_tage_update[table_index].slots[slot].useful = 1'b0;
          end
        end
      end
    end

    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      train_tage_write[table_index] = train_valid &&
          train_tage_update[table_index].slots != train_tage_slots[table_index];
    end
  end

  // Find X's way in the row of its window
  localparam int unsigned TARGET_LOW = 1;

  // For a non-transfer S, clear the way that ended S's block at a taken end: a 2-byte claim two
  // bytes before the end or a 4-byte claim four bytes before it, at or after S. Besides a way at S,
  // this finds a way inside a 32-bit S and a 2-byte claim at a straddling instruction after S, whose
  // dropped first half left S as the last delivered uop.
  logic [PC_WIDTH-1:0] event_end;
  logic [PC_WIDTH-1:0] end_short_pc;
  logic [PC_WIDTH-1:0] end_long_pc;
  logic                end_short_found;
  logic                end_long_found;
  logic                end_applies;
  logic [PC_WIDTH-1:0] event_pc;

  assign event_end    = train_event_pc + (train_event_compressed ? PC_WIDTH'(2) : PC_WIDTH'(4));
  assign end_short_pc = train_end_pc - PC_WIDTH'(2);
  assign end_long_pc  = train_end_pc - PC_WIDTH'(4);

  always_comb begin
    int unsigned short_base;
    int unsigned long_base;
    short_base = (end_short_pc[WINDOW_OFFSET_WIDTH] ^ train_start_pc[WINDOW_OFFSET_WIDTH]) ?
        BTB_WAYS : 0;
    long_base = (end_long_pc[WINDOW_OFFSET_WIDTH] ^ train_start_pc[WINDOW_OFFSET_WIDTH]) ?
        BTB_WAYS : 0;
    end_short_found = 1'b0;
    end_long_found = 1'b0;
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      end_short_found |= train_btb_ways[short_base+way].valid &&
          train_btb_ways[short_base+way].compressed &&
          train_btb_ways[short_base+way].tag == btb_tag(
          end_short_pc
      ) && train_btb_ways[short_base+way].offset == end_short_pc[WINDOW_OFFSET_WIDTH-1:1];
      end_long_found |= train_btb_ways[long_base+way].valid &&
          !train_btb_ways[long_base+way].compressed &&
          train_btb_ways[long_base+way].tag == btb_tag(
          end_long_pc
      ) && train_btb_ways[long_base+way].offset == end_long_pc[WINDOW_OFFSET_WIDTH-1:1];
    end
  end

  assign end_applies = train_event_cfi == CFI_NONE && !(train_cut_valid && train_cut_backend) &&
      train_end_kind == END_TAKEN && train_end_pc > train_event_pc &&
      train_end_pc <= event_end + PC_WIDTH'(2);

  always_comb begin
    event_pc = train_event_pc;
    if (end_applies && end_short_found && end_short_pc >= train_event_pc) begin
      event_pc = end_short_pc;
    end else if (end_applies && end_long_found && end_long_pc >= train_event_pc) begin
      event_pc = end_long_pc;
    end
  end

  // Pick the row of the event's window
  logic                      event_window;
  btb_entry_t [BTB_WAYS-1:0] event_row;

  assign event_window = event_pc[WINDOW_OFFSET_WIDTH] ^ train_start_pc[WINDOW_OFFSET_WIDTH];

  always_comb begin
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      event_row[way] = event_window ? train_btb_ways[BTB_WAYS+way] : train_btb_ways[way];
    end
  end

  // Register the BTB event and its row. The end search and the tag match do not fit in one cycle
  // together, so the BTB row is formed one cycle after the other rows.
  logic                              btb_valid_q;
  logic       [        PC_WIDTH-1:0] btb_event_pc_q;
  logic                              btb_event_compressed_q;
  cfi_kind_e                         btb_event_cfi_q;
  logic                              btb_event_taken_q;
  logic       [BTB_TARGET_WIDTH-1:0] btb_event_target_q;
  btb_entry_t [        BTB_WAYS-1:0] btb_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_valid_q <= 1'b0;
    end else begin
      btb_valid_q <= train_valid && train_event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid && train_event_valid) begin
      btb_event_pc_q         <= event_pc;
      btb_event_compressed_q <= train_event_compressed;
      btb_event_cfi_q        <= train_event_cfi;
      btb_event_taken_q      <= train_event_taken;
      btb_event_target_q     <= train_event_target[TARGET_LOW+:BTB_TARGET_WIDTH];
      btb_row_q              <= event_row;
    end
  end

  assign train_btb_stage_valid = btb_valid_q;

  // Find the event's way in the registered row
  logic       [     BTB_WAYS-1:0] event_match;
  logic       [     BTB_WAYS-1:0] event_free;
  logic       [     BTB_WAYS-1:0] event_changes;
  logic                           found_changes;
  logic                           event_found;
  logic       [BTB_WAY_WIDTH-1:0] event_way;
  logic       [BTB_WAY_WIDTH-1:0] free_way;
  logic                           free_found;
  btb_entry_t                     event_entry;

  always_comb begin
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      event_match[way] = btb_row_q[way].valid && btb_row_q[way].tag == btb_tag(btb_event_pc_q) &&
          btb_row_q[way].offset == btb_event_pc_q[WINDOW_OFFSET_WIDTH-1:1];
      event_free[way] = !btb_row_q[way].valid && !train_btb_retired[way];
      event_changes[way] = btb_row_q[way].cfi != btb_event_cfi_q ||
          btb_row_q[way].compressed != btb_event_compressed_q ||
          (btb_event_taken_q &&
           btb_row_q[way].target != btb_event_target_q);
    end

    event_found   = 1'b0;
    event_way     = '0;
    found_changes = 1'b0;
    free_found    = 1'b0;
    free_way      = '0;
    for (int unsigned way = BTB_WAYS; way > 0; way--) begin
      if (event_match[way-1]) begin
        event_found   = 1'b1;
        event_way     = BTB_WAY_WIDTH'(way - 1);
        found_changes = event_changes[way-1];
      end
      if (event_free[way-1]) begin
        free_found = 1'b1;
        free_way   = BTB_WAY_WIDTH'(way - 1);
      end
    end
  end

  // Correct a found way, clear it for a non-transfer, or allocate a taken transfer
  always_comb begin
    event_entry                  = '0;
    event_entry.valid            = 1'b1;
    event_entry.offset           = btb_event_pc_q[WINDOW_OFFSET_WIDTH-1:1];
    event_entry.cfi              = btb_event_cfi_q;
    event_entry.compressed       = btb_event_compressed_q;
    event_entry.tag              = btb_tag(btb_event_pc_q);
    event_entry.target           = btb_event_target_q;

    train_btb_update.force_write = 1'b0;
    train_btb_update.set         = btb_set(btb_event_pc_q);
    train_btb_update.ways        = btb_row_q;
    train_btb_allocate           = 1'b0;

    if (event_found) begin
      if (btb_event_cfi_q == CFI_NONE) begin
        train_btb_update.ways[event_way] = '0;
      end else begin
        train_btb_update.ways[event_way].cfi = btb_event_cfi_q;
        train_btb_update.ways[event_way].compressed = btb_event_compressed_q;
        if (btb_event_taken_q) begin
          train_btb_update.ways[event_way].target = event_entry.target;
        end
      end
    end else if (btb_event_taken_q && btb_event_cfi_q != CFI_NONE) begin
      train_btb_update.ways[free_found?free_way : train_btb_victim] = event_entry;
      train_btb_allocate = !free_found;
    end

    // Write only a changed row. Clearing a found way and allocating always change it, because a
    // found way is valid and an equal victim would have been found, so only a corrected way is
    // compared, field by field beside the tag match rather than over the whole row.
    train_btb_write = btb_valid_q &&
        (event_found ? (btb_event_cfi_q == CFI_NONE || found_changes) :
                       (btb_event_taken_q && btb_event_cfi_q != CFI_NONE));
    if (!btb_valid_q) train_btb_allocate = 1'b0;
  end

  // Write an indirect target that the ITC did not give
  logic                indirect_end;
  logic [PC_WIDTH-1:0] indirect_target;

  always_comb begin
    if (train_cut_valid) begin
      indirect_end = train_cut_backend && train_event_valid && train_event_taken &&
          train_event_cfi inside {CFI_INDIRECT, CFI_CALL_INDIRECT};
      indirect_target = train_event_target;
    end else begin
      indirect_end = train_end_kind == END_TAKEN &&
          train_end_cfi inside {CFI_INDIRECT, CFI_CALL_INDIRECT};
      indirect_target = train_next_pc;
    end

    train_itc_update.index = itc_index(train_start_pc, train_ghist);
    train_itc_update.data.valid = 1'b1;
    train_itc_update.data.tag = itc_tag(train_start_pc);
    train_itc_update.data.target = indirect_target[PC_WIDTH-1:1];
    train_itc_write = train_valid && indirect_end &&
        !(train_itc.hit && train_itc.target == indirect_target);
  end

endmodule
