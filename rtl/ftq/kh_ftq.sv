// Fetch target queue

module kh_ftq
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Safety controller
    input logic          safety_ftq_restart_valid,
    input logic          safety_ftq_safe_state,
    input logic          fetch_ftq_idle,
    input resume_point_t deliver_ftq_resume,
    input logic          bpu_ftq_trainable_p3,
    input retire_mask_t  safety_ftq_retired_ways,

    // Back end
    input logic                                    be_ftq_redirect_valid,
    input backend_redirect_t                       be_ftq_redirect,
    input logic                                    be_ftq_commit_valid,
    input logic              [FTQ_INDEX_WIDTH-1:0] be_ftq_commit_index,

    // Decoder redirect and the uop whose successor failed the check
    input logic                     deliver_ftq_redirect_valid,
    input decoder_redirect_t        deliver_ftq_redirect,
    input logic                     deliver_ftq_redirect_source_valid,
    input decoder_redirect_source_t deliver_ftq_redirect_source,

    // Prediction pipeline
    input  logic         bpu_ftq_write_valid_p3,
    input  ftq_block_t   bpu_ftq_block_p3,
    input  bpu_meta_t    bpu_ftq_meta_p3,
    output logic         ftq_bpu_ready,
    output logic         ftq_bpu_restart_valid,
    output bpu_restart_t ftq_bpu_restart,
    output bpu_repair_t  ftq_bpu_repair,

    // Training writes
    output logic                              ftq_bpu_btb_update_valid,
    output btb_update_t                       ftq_bpu_btb_update,
    input  logic                              bpu_ftq_btb_update_ready,
    output logic                              ftq_bpu_bimodal_update_valid,
    output bimodal_update_t                   ftq_bpu_bimodal_update,
    input  logic                              bpu_ftq_bimodal_update_ready,
    output logic            [TAGE_TABLES-1:0] ftq_bpu_tage_update_valid,
    output tage_update_t    [TAGE_TABLES-1:0] ftq_bpu_tage_update,
    input  logic            [TAGE_TABLES-1:0] bpu_ftq_tage_update_ready,
    output logic                              ftq_bpu_itc_update_valid,
    output itc_update_t                       ftq_bpu_itc_update,
    input  logic                              bpu_ftq_itc_update_ready,

    // Router
    output logic                             ftq_fetch_queue_valid,
    output ftq_block_t                       ftq_fetch_queue_block,
    output logic       [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,
    input  logic                             fetch_ftq_ready,

    // Write bypass open. The router shows P3's block in its write cycle while this is high, P3's
    // valid is high and safe state is low.
    output logic ftq_fetch_bypass_open,

    // Early micro-op cache lookup of the restart PC
    output logic ftq_ucache_early_valid,

    // Squash broadcast
    output squash_t ftq_squash
);

  // Pointers carry a wrap bit above the index
  localparam int unsigned POINTER_WIDTH = FTQ_INDEX_WIDTH + 1;

  // One entry stays free for the first safe-state block
  localparam logic [POINTER_WIDTH-1:0] PREDICTION_LIMIT = POINTER_WIDTH'(FTQ_DEPTH - 1);
  localparam logic [POINTER_WIDTH-1:0] SAFE_LIMIT = POINTER_WIDTH'(FTQ_DEPTH);

  // A 32-bit instruction that starts here straddles into the next window
  localparam logic [HALFWORD_INDEX_WIDTH-1:0] LAST_HALFWORD = '1;

  // Rows read at prediction that training merges into
  typedef struct packed {
    btb_entry_t [BTB_READ_WAYS-1:0]                      btb_ways;
    logic [BTB_READ_SETS-1:0]                            btb_known;
    bimodal_counter_t [BRANCH_SLOTS-1:0]                 bimodal_counters;
    tage_slot_data_t [TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] tage_slots;
    tage_direction_t [BRANCH_SLOTS-1:0]                  tage_directions;
    itc_result_t                                         itc;
  } train_meta_t;

  // Redirect that cut the block: X's position, and for the back end its branch bit and direction
  typedef struct packed {
    logic                            valid;
    logic                            backend;
    logic [BLOCK_HALFWORD_WIDTH-1:0] position;
    logic                            branch;
    logic                            taken;
  } cut_t;

  // Transfer for the BTB: X of a mispredict, or the source of a decoder redirect
  typedef struct packed {
    logic                valid;
    logic [PC_WIDTH-1:0] pc;
    logic                compressed;
    cfi_kind_e           cfi;
    logic                taken;
    logic [PC_WIDTH-1:0] target;
  } event_t;

  logic            [  POINTER_WIDTH-1:0] enqueue_ptr;
  logic            [  POINTER_WIDTH-1:0] route_ptr;
  logic            [  POINTER_WIDTH-1:0] commit_ptr;
  logic            [  POINTER_WIDTH-1:0] train_ptr;
  logic            [FTQ_INDEX_WIDTH-1:0] enqueue_index;
  logic            [FTQ_INDEX_WIDTH-1:0] route_index;
  logic            [FTQ_INDEX_WIDTH-1:0] commit_index;
  logic            [FTQ_INDEX_WIDTH-1:0] train_index;
  logic            [  POINTER_WIDTH-1:0] routed_count;

  ftq_block_t                            entry_block         [FTQ_DEPTH];
  ghist_t                                entry_ghist         [FTQ_DEPTH];
  ras_checkpoint_t                       entry_ras           [FTQ_DEPTH];
  train_meta_t                           entry_meta          [FTQ_DEPTH];
  cut_t                                  entry_cut           [FTQ_DEPTH];
  event_t                                entry_event         [FTQ_DEPTH];
  logic            [      FTQ_DEPTH-1:0] entry_trainable;
  logic            [      FTQ_DEPTH-1:0] entry_train_allowed;

  assign enqueue_index = enqueue_ptr[FTQ_INDEX_WIDTH-1:0];
  assign route_index   = route_ptr[FTQ_INDEX_WIDTH-1:0];
  assign commit_index  = commit_ptr[FTQ_INDEX_WIDTH-1:0];
  assign train_index   = train_ptr[FTQ_INDEX_WIDTH-1:0];
  assign routed_count  = route_ptr - commit_ptr;

  // Predict the first block after a decoder redirect when the decoder took a transfer to it. Only
  // a restart that continues after a non-transfer, or one at halfword 15, where a straddling first
  // instruction can be dropped before anything is delivered, can meet the entry that caused the
  // redirect again, so only those ignore the predictors.
  decoder_redirect_source_t                source;
  logic                     [PC_WIDTH-1:0] source_end;
  logic                                    source_taken;
  logic                                    restart_predicted;

  assign source = deliver_ftq_redirect_source;
  assign source_end = instruction_end(source.pc, source.compressed);
  assign source_taken = deliver_ftq_redirect.target != source_end;
  assign restart_predicted = deliver_ftq_redirect_source_valid && !deliver_ftq_redirect.retry &&
      source.cfi != CFI_NONE && source_taken &&
      deliver_ftq_redirect.target[WINDOW_OFFSET_WIDTH-1:1] != LAST_HALFWORD;

  // Take a restart only while delivery is not halted behind a trap uop. The controller samples the
  // halt a cycle earlier, so a trap uop that enters the delivery queue in between cancels it here.
  logic restart_valid;

  assign restart_valid = safety_ftq_restart_valid && !deliver_ftq_resume.halted;

  // Rank the redirects: back end, safe-state restart, decoder
  logic squash_valid;
  logic restart_win;
  logic decoder_win;

  assign restart_win  = restart_valid && !be_ftq_redirect_valid;
  assign decoder_win  = deliver_ftq_redirect_valid && !be_ftq_redirect_valid && !restart_valid;
  assign squash_valid = be_ftq_redirect_valid || restart_valid || deliver_ftq_redirect_valid;

  // Keep the target fault of the last back-end redirect. A restart before any uop has entered the
  // delivery queue since then continues at that target, so it must carry the fault, or the unit
  // would fetch from an address that faulted.
  target_fault_e backend_fault_q;
  target_fault_e restart_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backend_fault_q <= TARGET_FAULT_NONE;
    end else if (be_ftq_redirect_valid) begin
      backend_fault_q <= be_ftq_redirect.target_fault;
    end
  end

  assign restart_fault = deliver_ftq_resume.entry_valid ? TARGET_FAULT_NONE : backend_fault_q;

  // Broadcast the squash of the restart and the decoder redirect. Every unit behind the FTQ gets
  // the back-end redirect from the block port and puts it ahead of this squash itself
  // (squash_join), so the squash runs from registers only.
  always_comb begin
    ftq_squash.valid = restart_valid || deliver_ftq_redirect_valid;
    ftq_squash.from_backend = 1'b0;
    ftq_squash.target = restart_valid ? deliver_ftq_resume.pc : deliver_ftq_redirect.target;
  end

  // Look up the restart PC early for a decoder redirect that fetch will route as predicted. The
  // cache adds a back-end redirect without a target fault itself, and safe-state fetch looks
  // nothing up.
  assign ftq_ucache_early_valid = deliver_ftq_redirect_valid && !restart_valid &&
      !safety_ftq_safe_state;

  // Decide the restart of the prediction pipeline. P0 loads it in the next cycle, so the restart
  // and the repair leave this unit from registers loaded in the redirect cycle.
  bpu_restart_t restart_next;
  bpu_repair_t  repair_next;

  assign ftq_bpu_restart_valid = squash_valid;

  always_comb begin
    restart_next.pc = be_ftq_redirect_valid ? be_ftq_redirect.target : ftq_squash.target;
    if (be_ftq_redirect_valid) begin
      restart_next.retry        = 1'b0;
      restart_next.sequential   = 1'b0;
      restart_next.target_fault = be_ftq_redirect.target_fault;
    end else if (restart_valid) begin
      restart_next.retry        = 1'b0;
      restart_next.sequential   = 1'b1;
      restart_next.target_fault = restart_fault;
    end else begin
      restart_next.retry        = deliver_ftq_redirect.retry;
      restart_next.sequential   = deliver_ftq_redirect_valid && !restart_predicted;
      restart_next.target_fault = TARGET_FAULT_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (squash_valid) begin
      ftq_bpu_restart <= restart_next;
      ftq_bpu_repair  <= repair_next;
    end
  end

  // Classify the redirect
  logic                       flush;
  logic                       truncate;
  logic                       truncate_backend;
  logic [       PC_WIDTH-1:0] truncate_pc;
  logic [FTQ_INDEX_WIDTH-1:0] truncate_index;
  logic [FTQ_INDEX_WIDTH-1:0] truncate_offset;
  logic [  POINTER_WIDTH-1:0] truncate_ptr;

  assign flush = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_FLUSH;
  assign truncate_backend = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_MISPREDICT;
  assign truncate = truncate_backend || decoder_win;
  assign truncate_index = be_ftq_redirect_valid ? be_ftq_redirect.ftq_index
                                                : deliver_ftq_redirect.ftq_index;
  assign truncate_pc = be_ftq_redirect_valid ? be_ftq_redirect.pc : deliver_ftq_redirect.pc;
  assign truncate_offset = truncate_index - commit_index;
  assign truncate_ptr = commit_ptr + POINTER_WIDTH'(truncate_offset) + 1'b1;

  // Record the entry that the last mispredict kept; a flush keeps none
  logic                       mispredict_kept_valid_q;
  logic [FTQ_INDEX_WIDTH-1:0] mispredict_kept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mispredict_kept_valid_q <= 1'b0;
      mispredict_kept_q       <= '0;
    end else if (flush) begin
      mispredict_kept_valid_q <= 1'b0;
    end else if (truncate_backend) begin
      mispredict_kept_valid_q <= 1'b1;
      mispredict_kept_q       <= be_ftq_redirect.ftq_index;
    end
  end

  // Keep the entry of the youngest kept uop when it is still uncommitted. A committed entry
  // cannot alias a younger one here, because no entry after it has a delivered uop and so none
  // can be committed.
  logic                       restart_known;
  logic [FTQ_INDEX_WIDTH-1:0] restart_index;
  logic [FTQ_INDEX_WIDTH-1:0] restart_offset;
  logic                       restart_keep;
  logic [  POINTER_WIDTH-1:0] restart_ptr;

  assign restart_known = deliver_ftq_resume.entry_valid || mispredict_kept_valid_q;
  assign restart_index = deliver_ftq_resume.entry_valid ? deliver_ftq_resume.entry
                                                        : mispredict_kept_q;
  assign restart_offset = restart_index - commit_index;
  assign restart_keep = restart_known && POINTER_WIDTH'(restart_offset) < routed_count;
  assign restart_ptr = restart_keep ? commit_ptr + POINTER_WIDTH'(restart_offset) + 1'b1
                                    : commit_ptr;

  // Drop both handshakes in a squash cycle
  logic write_fire;
  logic pop_fire;

  // Take one block at a time in safe state. Only the first block after a restart may take the
  // sixteenth entry, so a later restart finds it free again once that block commits. Decoder and
  // back-end redirects do not grant the entry. In safe state every taken jump is a decoder
  // redirect, and a block behind one would otherwise fill the entry that a quick re-entry needs.
  logic first_after_restart_q;
  logic first_after_restart_next;

  assign first_after_restart_next = restart_valid || (first_after_restart_q && !write_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_after_restart_q <= 1'b0;
    end else begin
      first_after_restart_q <= first_after_restart_next;
    end
  end

  // Count the entries that wait for the router and flag a count of zero a cycle early. Ready
  // reaches every array's lookup and from there the training queues, so it reads the flag rather
  // than a compare of the route and enqueue pointers. Every squash leaves both pointers equal.
  logic [POINTER_WIDTH-1:0] unrouted_count_q;
  logic                     route_caught_up_q;
  logic                     route_caught_up_next;

  assign route_caught_up_next = squash_valid || (route_caught_up_q ? write_fire == pop_fire :
      unrouted_count_q == POINTER_WIDTH'(1) && pop_fire && !write_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrouted_count_q  <= '0;
      route_caught_up_q <= 1'b1;
    end else begin
      route_caught_up_q <= route_caught_up_next;
      if (squash_valid) begin
        unrouted_count_q <= '0;
      end else begin
        unrouted_count_q <= unrouted_count_q + POINTER_WIDTH'(write_fire) -
            POINTER_WIDTH'(pop_fire);
      end
    end
  end

  // Occupancy below each limit, compared a cycle early from the next pointers for the same reason
  logic below_prediction_limit_q;
  logic below_prediction_limit_next;
  logic below_safe_limit_next;

  // Take fetch as idle in the next cycle after a squash, or while it is idle and takes no block.
  // Ready in safe state is registered from this, so it rises one cycle after fetch_ftq_idle when
  // fetch finishes a block, and never waits on fetch_ftq_idle in the same cycle.
  logic fetch_clear_next;
  logic safe_ready_q;

  assign fetch_clear_next = squash_valid || (fetch_ftq_idle && !pop_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe_ready_q <= 1'b1;
    end else begin
      safe_ready_q <= (below_prediction_limit_next ||
                       (first_after_restart_next && below_safe_limit_next)) &&
          route_caught_up_next && fetch_clear_next;
    end
  end

  assign ftq_bpu_ready = safety_ftq_safe_state ? safe_ready_q : below_prediction_limit_q;
  assign write_fire = bpu_ftq_write_valid_p3 && ftq_bpu_ready && !squash_valid;

  // Show a block in its write cycle while nothing else waits for the router. The router forms the
  // bypass from P3's valid and block, its own safe-state input and the flag below, which reads
  // only registers because ready outside safe state is below_prediction_limit_q. Neither the P3
  // block nor the squash passes this unit on the way to the router.
  logic write_bypass;
  logic fetch_valid;

  assign ftq_fetch_bypass_open = below_prediction_limit_q && route_caught_up_q;
  assign write_bypass = bpu_ftq_write_valid_p3 && ftq_bpu_ready && route_caught_up_q &&
      !safety_ftq_safe_state;
  assign ftq_fetch_queue_valid = !route_caught_up_q;
  assign ftq_fetch_queue_block = entry_block[route_index];
  assign ftq_fetch_index = route_index;
  assign fetch_valid = ftq_fetch_queue_valid || write_bypass;
  assign pop_fire = fetch_valid && fetch_ftq_ready && !squash_valid;

  // Accept a commit only inside the routed range and not past a truncation
  logic [FTQ_INDEX_WIDTH-1:0] commit_offset;
  logic                       commit_accept;

  assign commit_offset = be_ftq_commit_index - commit_index;
  assign commit_accept = be_ftq_commit_valid && POINTER_WIDTH'(commit_offset) < routed_count &&
      (!truncate || commit_offset <= truncate_offset) &&
      (!restart_win || (restart_keep && commit_offset <= restart_offset));

  // Walk the train pointer over committed entries, one a cycle
  logic train_active;
  logic train_take;

  assign train_active = train_ptr != commit_ptr;
  assign train_take   = train_active && entry_trainable[train_index];

  // Advance the pointers
  logic [POINTER_WIDTH-1:0] enqueue_ptr_next;
  logic [POINTER_WIDTH-1:0] route_ptr_next;
  logic [POINTER_WIDTH-1:0] commit_ptr_next;

  always_comb begin
    enqueue_ptr_next = enqueue_ptr + POINTER_WIDTH'(write_fire);
    route_ptr_next   = route_ptr + POINTER_WIDTH'(pop_fire);
    commit_ptr_next  = commit_ptr;
    if (commit_accept) begin
      commit_ptr_next = commit_ptr + POINTER_WIDTH'(commit_offset) + 1'b1;
    end
    if (flush) begin
      route_ptr_next  = enqueue_ptr;
      commit_ptr_next = enqueue_ptr;
    end else if (truncate) begin
      enqueue_ptr_next = truncate_ptr;
      route_ptr_next   = truncate_ptr;
    end else if (restart_win) begin
      enqueue_ptr_next = restart_ptr;
      route_ptr_next   = restart_ptr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_ptr <= '0;
      route_ptr   <= '0;
      commit_ptr  <= '0;
      train_ptr   <= '0;
    end else begin
      enqueue_ptr <= enqueue_ptr_next;
      route_ptr   <= route_ptr_next;
      commit_ptr  <= commit_ptr_next;
      train_ptr   <= train_ptr + POINTER_WIDTH'(train_active);
    end
  end

  // Flag the occupancy limits for ready
  logic [POINTER_WIDTH-1:0] occupied_count_next;

  assign occupied_count_next = enqueue_ptr_next - commit_ptr_next;

  assign below_prediction_limit_next = occupied_count_next < PREDICTION_LIMIT;
  assign below_safe_limit_next       = occupied_count_next < SAFE_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_prediction_limit_q <= 1'b1;
    end else begin
      below_prediction_limit_q <= below_prediction_limit_next;
    end
  end

  // Drop training for a block formed without the predictors and for the entry that a restart
  // truncates, whose tail is fetched again in a new entry
  logic [FTQ_DEPTH-1:0] restart_untrain;

  always_comb begin
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      restart_untrain[entry] = restart_win && restart_keep &&
          restart_index == FTQ_INDEX_WIDTH'(entry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_train_allowed <= '0;
    end else begin
      for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
        if (write_fire && enqueue_index == FTQ_INDEX_WIDTH'(entry)) begin
          entry_train_allowed[entry] <= bpu_ftq_trainable_p3;
        end else if (restart_untrain[entry]) begin
          entry_train_allowed[entry] <= 1'b0;
        end
      end
    end
  end

  // Mark committed entries for training; a flush frees the others untrained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_trainable <= '0;
    end else begin
      for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
        logic [FTQ_INDEX_WIDTH-1:0] entry_offset;
        entry_offset = FTQ_INDEX_WIDTH'(entry) - commit_index;
        if (commit_accept && entry_offset <= commit_offset) begin
          entry_trainable[entry] <= entry_train_allowed[entry] && !restart_untrain[entry];
        end else if ((train_take && train_index == FTQ_INDEX_WIDTH'(entry)) ||
                     (write_fire && enqueue_index == FTQ_INDEX_WIDTH'(entry))) begin
          entry_trainable[entry] <= 1'b0;
        end
      end
    end
  end

  // Locate X in its entry's block
  logic                            kept_start_window;
  logic [BLOCK_HALFWORD_WIDTH-1:0] truncate_position;
  logic                            truncate_branch;

  assign kept_start_window = entry_block[truncate_index].start_pc[WINDOW_OFFSET_WIDTH];
  assign truncate_position = {
    truncate_pc[WINDOW_OFFSET_WIDTH] ^ kept_start_window, truncate_pc[WINDOW_OFFSET_WIDTH-1:1]
  };
  assign truncate_branch = truncate_backend && be_ftq_redirect.cfi == CFI_BRANCH;

  // Take a decoder redirect's source when it names a routed entry no younger than X's
  logic   [FTQ_INDEX_WIDTH-1:0] source_offset;
  logic   [FTQ_INDEX_WIDTH-1:0] decoder_offset;
  logic                         source_kind;
  logic                         source_listed;
  logic                         source_valid;
  logic                         source_accept;
  logic                         source_call_taken;
  logic                         source_call;
  event_t                       source_event;

  assign source_offset = source.ftq_index - commit_index;
  assign decoder_offset = deliver_ftq_redirect.ftq_index - commit_index;
  assign source_listed = deliver_ftq_redirect_source_valid && !deliver_ftq_redirect.retry &&
      POINTER_WIDTH'(source_offset) < routed_count && source_offset <= decoder_offset;
  assign source_kind = source.cfi inside {CFI_NONE, CFI_JUMP, CFI_CALL} ||
      (source.cfi == CFI_BRANCH && source_taken);

  // Record the transfer also when the back end has already committed the source's entry, as long
  // as training has not read it. The source is the last delivered uop, so the back end can commit
  // it while X still waits for fetch.
  logic [FTQ_INDEX_WIDTH-1:0] source_train_offset;
  logic [FTQ_INDEX_WIDTH-1:0] decoder_train_offset;
  logic                       source_untrained;

  assign source_train_offset = source.ftq_index - train_index;
  assign decoder_train_offset = deliver_ftq_redirect.ftq_index - train_index;
  assign source_untrained = deliver_ftq_redirect_source_valid && !deliver_ftq_redirect.retry &&
      POINTER_WIDTH'(source_train_offset) < route_ptr - train_ptr &&
      source_train_offset <= decoder_train_offset;
  assign source_valid = decoder_win && source_untrained;
  assign source_accept = source_valid && source_kind &&
      !(entry_cut[source.ftq_index].valid && entry_cut[source.ftq_index].backend);

  // Count the transfers that come after training has passed their entry, read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PERF_COUNTER_WIDTH-1:0] source_late_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_late_count <= '0;
    end else if (decoder_win && deliver_ftq_redirect_source_valid && !deliver_ftq_redirect.retry &&
                 source_kind && !source_untrained) begin
      source_late_count <= source_late_count + 1'b1;
    end
  end

  // The restart follows a call that the decoder took. Its entry's checkpoint is restored, so a
  // push that P2 already made for a predicted call is not made twice.
  assign source_call_taken = deliver_ftq_redirect_valid && !restart_valid && source_listed &&
      source_taken && source.cfi inside {CFI_CALL, CFI_CALL_INDIRECT};
  assign source_call = !be_ftq_redirect_valid && source_call_taken;

  // Repair the history and the return stack
  logic                                              entry_start_window [FTQ_DEPTH];
  logic [BRANCH_SLOTS-1:0]                           entry_branch_valid [FTQ_DEPTH];
  logic [BRANCH_SLOTS-1:0][BLOCK_HALFWORD_WIDTH-1:0] entry_branch_offset[FTQ_DEPTH];

  always_comb begin
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      entry_start_window[entry]  = entry_block[entry].start_pc[WINDOW_OFFSET_WIDTH];
      entry_branch_valid[entry]  = entry_block[entry].branch_valid;
      entry_branch_offset[entry] = entry_block[entry].branch_offset;
    end
  end

  kh_ftq_repair u_repair (
      .backend_valid      (be_ftq_redirect_valid),
      .backend_index      (be_ftq_redirect.ftq_index),
      .backend_pc         (be_ftq_redirect.pc),
      .backend_compressed (be_ftq_redirect.compressed),
      .backend_cfi        (be_ftq_redirect.cfi),
      .backend_taken      (be_ftq_redirect.taken),
      .decoder_index      (deliver_ftq_redirect.ftq_index),
      .decoder_pc         (deliver_ftq_redirect.pc),
      .source_index       (source.ftq_index),
      .source_end         (source_end),
      .truncate           (truncate),
      .truncate_backend   (truncate_backend),
      .truncate_branch    (truncate_branch),
      .source_call_taken  (source_call_taken),
      .source_call        (source_call),
      .entry_start_window (entry_start_window),
      .entry_branch_valid (entry_branch_valid),
      .entry_branch_offset(entry_branch_offset),
      .entry_ghist        (entry_ghist),
      .entry_ras          (entry_ras),
      .ftq_bpu_repair     (repair_next)
  );

  // Record the cut and the transfer that the BTB learns. The end of the cut block is never
  // formed here: the router has passed the entry, and training needs only X's position.
  cut_t   truncate_cut;
  event_t backend_event;

  always_comb begin
    truncate_cut.valid       = 1'b1;
    truncate_cut.backend     = truncate_backend;
    truncate_cut.position    = truncate_position;
    truncate_cut.branch      = truncate_branch;
    truncate_cut.taken       = truncate_backend && be_ftq_redirect.taken;

    backend_event.valid      = 1'b1;
    backend_event.pc         = be_ftq_redirect.pc;
    backend_event.compressed = be_ftq_redirect.compressed;
    backend_event.cfi        = be_ftq_redirect.cfi;
    backend_event.taken      = be_ftq_redirect.taken;
    backend_event.target     = be_ftq_redirect.target;
  end

  always_comb begin
    source_event.valid      = 1'b1;
    source_event.pc         = source.pc;
    source_event.compressed = source.compressed;
    source_event.cfi        = source.cfi;
    source_event.taken      = source.cfi != CFI_NONE;
    source_event.target     = deliver_ftq_redirect.target;
  end

  // Write the entries, and record cuts and transfers
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      if (write_fire && enqueue_index == FTQ_INDEX_WIDTH'(entry)) begin
        entry_block[entry]                 <= bpu_ftq_block_p3;
        entry_ghist[entry]                 <= bpu_ftq_meta_p3.ghist;
        entry_ras[entry]                   <= bpu_ftq_meta_p3.ras;
        entry_meta[entry].btb_ways         <= bpu_ftq_meta_p3.btb_ways;
        entry_meta[entry].btb_known        <= bpu_ftq_meta_p3.btb_known;
        entry_meta[entry].bimodal_counters <= bpu_ftq_meta_p3.bimodal_counters;
        entry_meta[entry].tage_slots       <= bpu_ftq_meta_p3.tage_slots;
        entry_meta[entry].tage_directions  <= bpu_ftq_meta_p3.tage_directions;
        entry_meta[entry].itc              <= bpu_ftq_meta_p3.itc;
        entry_cut[entry].valid             <= 1'b0;
        entry_event[entry].valid           <= 1'b0;
      end
      if (truncate && truncate_index == FTQ_INDEX_WIDTH'(entry)) begin
        entry_cut[entry] <= truncate_cut;
        if (truncate_backend) entry_event[entry] <= backend_event;
      end
      if (source_accept && source.ftq_index == FTQ_INDEX_WIDTH'(entry)) begin
        entry_event[entry] <= source_event;
      end
    end
  end

  // Read the committed entry into the training stage
  logic        train_valid;
  ftq_block_t  train_block;
  train_meta_t train_meta;
  cut_t        train_cut;
  event_t      train_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid <= 1'b0;
    end else begin
      train_valid <= train_take;
    end
  end

  always_ff @(posedge clk) begin
    if (train_take) begin
      train_block <= entry_block[train_index];
      train_meta <= entry_meta[train_index];
      train_cut <= entry_cut[train_index];
      // Take a source transfer recorded in this cycle
      train_event <= source_accept && source.ftq_index == train_index ? source_event :
          entry_event[train_index];
    end
  end

  // Form the training rows and queue them
  kh_ftq_train u_train (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .select_valid              (train_take),
      .select_start_pc           (entry_block[train_index].start_pc),
      .select_ghist              (entry_ghist[train_index]),
      .ftq_train_enqueue_ptr     (enqueue_ptr),
      .ftq_train_train_ptr       (train_ptr),
      .train_valid               (train_valid),
      .train_start_pc            (train_block.start_pc),
      .train_branch_valid        (train_block.branch_valid),
      .train_branch_offset       (train_block.branch_offset),
      .train_branch_taken        (train_block.branch_taken),
      .train_end_kind            (train_block.end_kind),
      .train_end_cfi             (train_block.end_cfi),
      .train_end_pc              (train_block.end_pc),
      .train_next_pc             (train_block.next_pc),
      .train_cut_valid           (train_cut.valid),
      .train_cut_backend         (train_cut.backend),
      .train_cut_position        (train_cut.position),
      .train_cut_branch          (train_cut.branch),
      .train_cut_taken           (train_cut.taken),
      .train_event_valid         (train_event.valid),
      .train_event_pc            (train_event.pc),
      .train_event_compressed    (train_event.compressed),
      .train_event_cfi           (train_event.cfi),
      .train_event_taken         (train_event.taken),
      .train_event_target        (train_event.target),
      .train_btb_ways            (train_meta.btb_ways),
      .train_btb_known           (train_meta.btb_known),
      .train_bimodal_counters    (train_meta.bimodal_counters),
      .train_tage_slots          (train_meta.tage_slots),
      .train_tage_directions     (train_meta.tage_directions),
      .train_itc                 (train_meta.itc),
      .train_btb_retired         (safety_ftq_retired_ways),
      .train_btb_update_valid    (ftq_bpu_btb_update_valid),
      .train_btb_update          (ftq_bpu_btb_update),
      .btb_train_update_ready    (bpu_ftq_btb_update_ready),
      .train_bimodal_update_valid(ftq_bpu_bimodal_update_valid),
      .train_bimodal_update_head (ftq_bpu_bimodal_update),
      .bimodal_train_update_ready(bpu_ftq_bimodal_update_ready),
      .train_tage_update_valid   (ftq_bpu_tage_update_valid),
      .train_tage_update_head    (ftq_bpu_tage_update),
      .tage_train_update_ready   (bpu_ftq_tage_update_ready),
      .train_itc_update_valid    (ftq_bpu_itc_update_valid),
      .train_itc_update_head     (ftq_bpu_itc_update),
      .itc_train_update_ready    (bpu_ftq_itc_update_ready)
  );

  // End of an instruction: a 6-bit add inside the window, the window number picked by its carry
  function automatic logic [PC_WIDTH-1:0] instruction_end(logic [PC_WIDTH-1:0] pc,
                                                          logic compressed);
    logic [WINDOW_OFFSET_WIDTH:0] low;
    logic [PC_WIDTH-WINDOW_OFFSET_WIDTH-1:0] window;
    low = {1'b0, pc[WINDOW_OFFSET_WIDTH-1:0]} +
        (compressed ? (WINDOW_OFFSET_WIDTH + 1)'(2) : (WINDOW_OFFSET_WIDTH + 1)'(4));
    window = pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
    return {low[WINDOW_OFFSET_WIDTH] ? window + 1'b1 : window, low[WINDOW_OFFSET_WIDTH-1:0]};
  endfunction

  // Collect fields that no logic here reads: training finds X's way by its tag, and the router
  // has passed every committed entry
  logic unused_fields;

  assign unused_fields = ^{be_ftq_redirect.cache_flush, bpu_ftq_meta_p3.btb_hit, train_block.retry,
                           train_block.target_fault};

endmodule
