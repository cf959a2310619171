// Training rows of one committed block

module kh_ftq_train
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry at the train pointer, read in stage 1
    input logic                  select_valid,
    input logic   [PC_WIDTH-1:0] select_start_pc,
    input ghist_t                select_ghist,

    // FTQ pointers that bound the life of a recent write
    input logic [FTQ_INDEX_WIDTH:0] ftq_train_enqueue_ptr,
    input logic [FTQ_INDEX_WIDTH:0] ftq_train_train_ptr,

    // Committed entry in stage 2
    input logic                                                    train_valid,
    input logic       [    PC_WIDTH-1:0]                           train_start_pc,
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
    input logic             [BTB_READ_SETS-1:0]                   train_btb_known,
    input bimodal_counter_t [ BRANCH_SLOTS-1:0]                   train_bimodal_counters,
    input tage_slot_data_t  [  TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] train_tage_slots,
    input tage_direction_t  [ BRANCH_SLOTS-1:0]                   train_tage_directions,
    input itc_result_t                                            train_itc,

    // Retired BTB ways, never allocated
    input logic [BTB_WAYS-1:0] train_btb_retired,

    // BTB writes
    output logic        train_btb_update_valid,
    output btb_update_t train_btb_update,
    input  logic        btb_train_update_ready,

    // Direction and indirect target writes
    output logic                              train_bimodal_update_valid,
    output bimodal_update_t                   train_bimodal_update_head,
    input  logic                              bimodal_train_update_ready,
    output logic            [TAGE_TABLES-1:0] train_tage_update_valid,
    output tage_update_t    [TAGE_TABLES-1:0] train_tage_update_head,
    input  logic            [TAGE_TABLES-1:0] tage_train_update_ready,
    output logic                              train_itc_update_valid,
    output itc_update_t                       train_itc_update_head,
    input  logic                              itc_train_update_ready
);

  localparam logic [TAGE_COUNTER_WIDTH-1:0] TAGE_COUNTER_MAX = '1;
  localparam logic [TAGE_COUNTER_WIDTH-1:0] TAGE_WEAK_TAKEN = TAGE_COUNTER_WIDTH'(4);
  localparam logic [TAGE_COUNTER_WIDTH-1:0] TAGE_WEAK_NOT_TAKEN = TAGE_COUNTER_WIDTH'(3);
  localparam logic [BIMODAL_COUNTER_WIDTH-1:0] BIMODAL_COUNTER_MAX = '1;
  localparam int unsigned TRAIN_QUEUE_DEPTH = 4;
  localparam int unsigned RECENT_DEPTH = 8;
  localparam int unsigned POINTER_WIDTH = FTQ_INDEX_WIDTH + 1;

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

  // Hash the rows and tags of the entry in stage 1
  logic [BIMODAL_ROW_WIDTH-1:0]                       select_bimodal_row;
  logic [      TAGE_TABLES-1:0][TAGE_INDEX_WIDTH-1:0] select_tage_index;
  logic [      TAGE_TABLES-1:0][  TAGE_TAG_WIDTH-1:0] select_tage_tag;
  logic [  ITC_INDEX_WIDTH-1:0]                       select_itc_index;

  always_comb begin
    select_bimodal_row = bimodal_row(select_start_pc);
    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      select_tage_index[table_index] = tage_index(select_start_pc, select_ghist, table_index);
      select_tage_tag[table_index]   = tage_tag(select_start_pc, select_ghist, table_index);
    end
    select_itc_index = itc_index(select_start_pc, select_ghist);
  end

  // Queue each array's writes and look up the youngest copy of the stage 1 rows
  logic                              bimodal_write;
  bimodal_update_t                   bimodal_update;
  logic            [TAGE_TABLES-1:0] tage_write;
  tage_update_t    [TAGE_TABLES-1:0] tage_update;
  logic                              itc_write;
  itc_update_t                       itc_update;

  logic                              bimodal_lookup_hit;
  bimodal_update_t                   bimodal_lookup_data;
  logic                              bimodal_push_valid;
  logic                              bimodal_push_dropped;
  bimodal_update_t                   bimodal_push_data;
  logic            [TAGE_TABLES-1:0] tage_lookup_hit;
  tage_update_t    [TAGE_TABLES-1:0] tage_lookup_data;
  logic            [TAGE_TABLES-1:0] tage_push_valid;
  logic            [TAGE_TABLES-1:0] tage_push_dropped;
  tage_update_t    [TAGE_TABLES-1:0] tage_push_data;
  logic                              itc_lookup_hit;
  itc_update_t                       itc_lookup_data;
  logic                              itc_push_valid;
  logic                              itc_push_dropped;
  itc_update_t                       itc_push_data;

  kh_ftq_queue #(
      .WIDTH        ($bits(bimodal_update_t)),
      .DEPTH        (TRAIN_QUEUE_DEPTH),
      .MERGE        (1'b1),
      .KEY_WIDTH    (BIMODAL_ROW_WIDTH),
      .RECENT_DEPTH (RECENT_DEPTH),
      .POINTER_WIDTH(POINTER_WIDTH)
  ) u_bimodal_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .train_queue_lookup_key  (select_bimodal_row),
      .queue_train_lookup_hit  (bimodal_lookup_hit),
      .queue_train_lookup_data (bimodal_lookup_data),
      .train_queue_stage_valid (train_valid),
      .train_queue_push_valid  (bimodal_write),
      .train_queue_push_data   (bimodal_update),
      .queue_train_push_valid  (bimodal_push_valid),
      .queue_train_push_dropped(bimodal_push_dropped),
      .queue_train_push_data   (bimodal_push_data),
      .ftq_queue_enqueue_ptr   (ftq_train_enqueue_ptr),
      .ftq_queue_train_ptr     (ftq_train_train_ptr),
      .queue_array_valid       (train_bimodal_update_valid),
      .queue_array_data        (train_bimodal_update_head),
      .array_queue_ready       (bimodal_train_update_ready)
  );

  for (genvar table_index = 0; table_index < TAGE_TABLES; table_index++) begin : g_tage_queue
    kh_ftq_queue #(
        .WIDTH        ($bits(tage_update_t)),
        .DEPTH        (TRAIN_QUEUE_DEPTH),
        .MERGE        (1'b1),
        .KEY_WIDTH    (TAGE_INDEX_WIDTH),
        .RECENT_DEPTH (RECENT_DEPTH),
        .POINTER_WIDTH(POINTER_WIDTH)
    ) u_tage_queue (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .train_queue_lookup_key  (select_tage_index[table_index]),
        .queue_train_lookup_hit  (tage_lookup_hit[table_index]),
        .queue_train_lookup_data (tage_lookup_data[table_index]),
        .train_queue_stage_valid (train_valid),
        .train_queue_push_valid  (tage_write[table_index]),
        .train_queue_push_data   (tage_update[table_index]),
        .queue_train_push_valid  (tage_push_valid[table_index]),
        .queue_train_push_dropped(tage_push_dropped[table_index]),
        .queue_train_push_data   (tage_push_data[table_index]),
        .ftq_queue_enqueue_ptr   (ftq_train_enqueue_ptr),
        .ftq_queue_train_ptr     (ftq_train_train_ptr),
        .queue_array_valid       (train_tage_update_valid[table_index]),
        .queue_array_data        (train_tage_update_head[table_index]),
        .array_queue_ready       (tage_train_update_ready[table_index])
    );
  end

  kh_ftq_queue #(
      .WIDTH        ($bits(itc_update_t)),
      .DEPTH        (TRAIN_QUEUE_DEPTH),
      .MERGE        (1'b1),
      .KEY_WIDTH    (ITC_INDEX_WIDTH),
      .RECENT_DEPTH (RECENT_DEPTH),
      .POINTER_WIDTH(POINTER_WIDTH)
  ) u_itc_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .train_queue_lookup_key  (select_itc_index),
      .queue_train_lookup_hit  (itc_lookup_hit),
      .queue_train_lookup_data (itc_lookup_data),
      .train_queue_stage_valid (train_valid),
      .train_queue_push_valid  (itc_write),
      .train_queue_push_data   (itc_update),
      .queue_train_push_valid  (itc_push_valid),
      .queue_train_push_dropped(itc_push_dropped),
      .queue_train_push_data   (itc_push_data),
      .ftq_queue_enqueue_ptr   (ftq_train_enqueue_ptr),
      .ftq_queue_train_ptr     (ftq_train_train_ptr),
      .queue_array_valid       (train_itc_update_valid),
      .queue_array_data        (train_itc_update_head),
      .array_queue_ready       (itc_train_update_ready)
  );

  // Register the rows, the copies found and whether the entry in stage 2 writes the same row.
  // That entry's write is formed in this cycle, so stage 2 takes it from the queue's register.
  logic             [BIMODAL_ROW_WIDTH-1:0]                       bimodal_row_q;
  logic                                                           bimodal_forward_q;
  bimodal_counter_t [     BRANCH_SLOTS-1:0]                       bimodal_forward_data_q;
  logic                                                           bimodal_follow_q;
  logic             [      TAGE_TABLES-1:0][TAGE_INDEX_WIDTH-1:0] tage_index_q;
  logic             [      TAGE_TABLES-1:0][  TAGE_TAG_WIDTH-1:0] tage_tag_q;
  logic             [      TAGE_TABLES-1:0]                       tage_forward_q;
  tage_update_t     [      TAGE_TABLES-1:0]                       tage_forward_data_q;
  logic             [      TAGE_TABLES-1:0]                       tage_follow_q;
  logic             [  ITC_INDEX_WIDTH-1:0]                       itc_index_q;
  logic                                                           itc_forward_q;
  itc_data_t                                                      itc_forward_data_q;
  logic                                                           itc_follow_q;

  always_ff @(posedge clk) begin
    if (select_valid) begin
      bimodal_row_q          <= select_bimodal_row;
      bimodal_forward_q      <= bimodal_lookup_hit;
      bimodal_forward_data_q <= bimodal_lookup_data.counters;
      bimodal_follow_q       <= train_valid && select_bimodal_row == bimodal_row_q;
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        tage_index_q[table_index] <= select_tage_index[table_index];
        tage_tag_q[table_index] <= select_tage_tag[table_index];
        tage_forward_q[table_index] <= tage_lookup_hit[table_index];
        tage_forward_data_q[table_index] <= tage_lookup_data[table_index];
        tage_follow_q[table_index]       <= train_valid &&
            select_tage_index[table_index] == tage_index_q[table_index];
      end
      itc_index_q        <= select_itc_index;
      itc_forward_q      <= itc_lookup_hit;
      itc_forward_data_q <= itc_lookup_data.data;
      itc_follow_q       <= train_valid && select_itc_index == itc_index_q;
    end
  end

  // Pick the rows to train on: the write of the entry ahead, a queued or recent copy, or the rows
  // read at prediction
  bimodal_counter_t [BRANCH_SLOTS-1:0]                   bimodal_base;
  tage_slot_data_t  [ TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] tage_base;

  always_comb begin
    bimodal_base = train_bimodal_counters;
    if (bimodal_forward_q) bimodal_base = bimodal_forward_data_q;
    if (bimodal_follow_q && bimodal_push_valid) bimodal_base = bimodal_push_data.counters;
    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      tage_base[table_index] = train_tage_slots[table_index];
      if (tage_forward_q[table_index]) begin
        tage_base[table_index] = tage_forward_data_q[table_index].slots;
      end
      if (tage_follow_q[table_index] && tage_push_valid[table_index]) begin
        tage_base[table_index] = tage_push_data[table_index].slots;
      end
    end
  end

  // Find the provider and the alternate again in those rows, as the lookup did
  tage_direction_t [BRANCH_SLOTS-1:0] direction;

  always_comb begin
    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      logic provider_taken;
      logic alternate_taken;
      direction[slot] = '0;
      provider_taken  = bimodal_base[slot][BIMODAL_COUNTER_WIDTH-1];
      alternate_taken = provider_taken;
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        tage_slot_data_t stored;
        stored = tage_base[table_index][slot];
        if (stored.valid && stored.tag == tage_tag_q[table_index]) begin
          direction[slot].alternate = direction[slot].provider;
          alternate_taken = provider_taken;
          direction[slot].provider = TAGE_PROVIDER_WIDTH'(table_index + 1);
          provider_taken = stored.counter[TAGE_COUNTER_WIDTH-1];
          direction[slot].alternate_used = !stored.useful &&
              (stored.counter == TAGE_WEAK_TAKEN || stored.counter == TAGE_WEAK_NOT_TAKEN);
        end
      end
      direction[slot].taken = direction[slot].alternate_used ? alternate_taken : provider_taken;
    end
  end

  // Train the bimodal counters that decided or were used as the alternate
  always_comb begin
    bimodal_update.row      = bimodal_row_q;
    bimodal_update.counters = bimodal_base;
    for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
      logic bimodal_used;
      bimodal_used = direction[slot].provider == '0 ||
          (direction[slot].alternate == '0 && direction[slot].alternate_used);
      if (final_valid[slot] && bimodal_used) begin
        if (final_taken[slot] && bimodal_base[slot] != BIMODAL_COUNTER_MAX) begin
          bimodal_update.counters[slot] = bimodal_base[slot] + 1'b1;
        end else if (!final_taken[slot] && bimodal_base[slot] != '0) begin
          bimodal_update.counters[slot] = bimodal_base[slot] - 1'b1;
        end
      end
    end
    // Write a row formed on the dropped write ahead even unchanged, since no copy of it is left
    bimodal_write = train_valid && (bimodal_update.counters != bimodal_base ||
                                    (bimodal_follow_q && bimodal_push_valid && bimodal_push_dropped));
  end

  // Train the provider, its useful bit and the tables above it
  always_comb begin
    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      tage_update[table_index].index = tage_index_q[table_index];
      tage_update[table_index].slots = tage_base[table_index];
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

      predicted = direction[slot].taken;
      provider = direction[slot].provider;
      alternate = direction[slot].alternate;
      outcome = final_taken[slot];

      // Read the provider and alternate predictions from the rows trained on
      provider_taken = bimodal_base[slot][BIMODAL_COUNTER_WIDTH-1];
      alternate_taken = bimodal_base[slot][BIMODAL_COUNTER_WIDTH-1];
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        table_number = TAGE_PROVIDER_WIDTH'(table_index + 1);
        if (provider == table_number) begin
          provider_taken = tage_base[table_index][slot].counter[TAGE_COUNTER_WIDTH-1];
        end
        if (alternate == table_number) begin
          alternate_taken = tage_base[table_index][slot].counter[TAGE_COUNTER_WIDTH-1];
        end
      end

      allocated = 1'b0;
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        tage_slot_data_t stored;
        tage_slot_data_t trained;
        stored       = tage_base[table_index][slot];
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
          trained.tag     = tage_tag_q[table_index];
          trained.counter = outcome ? TAGE_WEAK_TAKEN : TAGE_WEAK_NOT_TAKEN;
          trained.useful  = 1'b0;
          allocated       = 1'b1;
        end

        if (final_valid[slot]) tage_update[table_index].slots[slot] = trained;
      end

      // Age the tables above the provider when none could take the branch
      if (final_valid[slot] && predicted != outcome && !allocated) begin
        for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
          if (TAGE_PROVIDER_WIDTH'(table_index + 1) > provider) begin
            tage_update[table_index].slots[slot].useful = 1'b0;
          end
        end
      end
    end

    for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      tage_write[table_index] = train_valid &&
          (tage_update[table_index].slots != tage_base[table_index] ||
           (tage_follow_q[table_index] && tage_push_valid[table_index] &&
            tage_push_dropped[table_index]));
    end
  end

  // Train the BTB one stage later
  kh_ftq_train_btb #(
      .QUEUE_DEPTH  (TRAIN_QUEUE_DEPTH),
      .RECENT_DEPTH (RECENT_DEPTH),
      .POINTER_WIDTH(POINTER_WIDTH)
  ) u_btb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ftq_train_enqueue_ptr (ftq_train_enqueue_ptr),
      .ftq_train_train_ptr   (ftq_train_train_ptr),
      .train_valid           (train_valid),
      .train_start_pc        (train_start_pc),
      .train_end_kind        (train_end_kind),
      .train_end_pc          (train_end_pc),
      .train_cut_valid       (train_cut_valid),
      .train_cut_backend     (train_cut_backend),
      .train_event_valid     (train_event_valid),
      .train_event_pc        (train_event_pc),
      .train_event_compressed(train_event_compressed),
      .train_event_cfi       (train_event_cfi),
      .train_event_taken     (train_event_taken),
      .train_event_target    (train_event_target),
      .train_btb_ways        (train_btb_ways),
      .train_btb_known       (train_btb_known),
      .train_btb_retired     (train_btb_retired),
      .train_btb_update_valid(train_btb_update_valid),
      .train_btb_update      (train_btb_update),
      .btb_train_update_ready(btb_train_update_ready)
  );

  // Write an indirect target that the ITC did not give, judged on a newer copy of the entry when
  // one is found
  logic                     indirect_end;
  logic      [PC_WIDTH-1:0] indirect_target;
  itc_data_t                itc_base;
  logic                     itc_newer;
  logic                     itc_given;
  logic                     itc_rewrite;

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

    itc_newer = itc_forward_q || (itc_follow_q && itc_push_valid);
    itc_base  = itc_follow_q && itc_push_valid ? itc_push_data.data : itc_forward_data_q;
    if (itc_newer) begin
      itc_given = itc_base.valid && itc_base.tag == itc_tag(train_start_pc) &&
          itc_base.target == indirect_target[PC_WIDTH-1:1];
    end else begin
      itc_given = train_itc.hit && train_itc.target == indirect_target;
    end

    itc_update.index       = itc_index_q;
    itc_update.data.valid  = 1'b1;
    itc_update.data.tag    = itc_tag(train_start_pc);
    itc_update.data.target = indirect_target[PC_WIDTH-1:1];
    itc_rewrite            = itc_follow_q && itc_push_valid && itc_push_dropped;
    itc_write              = train_valid && indirect_end && (!itc_given || itc_rewrite);
  end

  // Training finds the provider again in the rows it trains on, so the directions stored at
  // prediction go unread
  logic unused_directions;

  assign unused_directions = ^train_tage_directions;

  // The queues return whole writes, whose rows are already known here
  logic unused_rows;

  assign unused_rows = ^{bimodal_lookup_data.row, bimodal_push_data.row, itc_lookup_data.index,
                         itc_push_data.index};

endmodule
