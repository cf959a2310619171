// Fetch target queue checker

module kh_ftq_checker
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

    // Ports
    input logic                                           be_ftq_redirect_valid,
    input backend_redirect_t                              be_ftq_redirect,
    input logic                                           be_ftq_commit_valid,
    input logic                     [FTQ_INDEX_WIDTH-1:0] be_ftq_commit_index,
    input logic                                           deliver_ftq_redirect_valid,
    input decoder_redirect_t                              deliver_ftq_redirect,
    input logic                                           deliver_ftq_redirect_source_valid,
    input decoder_redirect_source_t                       deliver_ftq_redirect_source,
    input logic                                           bpu_ftq_write_valid_p3,
    input ftq_block_t                                     bpu_ftq_block_p3,
    input logic                                           ftq_bpu_ready,
    input logic                                           ftq_bpu_restart_valid,
    input bpu_restart_t                                   ftq_bpu_restart,
    input bpu_restart_t                                   restart_next,
    input logic                                           ftq_fetch_queue_valid,
    input ftq_block_t                                     ftq_fetch_queue_block,
    input logic                     [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,
    input logic                                           fetch_ftq_ready,
    input logic                                           ftq_fetch_bypass_open,
    input logic                                           ftq_ucache_early_valid,
    input squash_t                                        ftq_squash,
    input bpu_meta_t                                      bpu_ftq_meta_p3,
    input bpu_repair_t                                    ftq_bpu_repair,
    input bpu_repair_t                                    repair_next,
    input logic                                           ftq_bpu_btb_update_valid,
    input btb_update_t                                    ftq_bpu_btb_update,
    input logic                                           bpu_ftq_btb_update_ready,
    input logic                                           ftq_bpu_bimodal_update_valid,
    input bimodal_update_t                                ftq_bpu_bimodal_update,
    input logic                                           bpu_ftq_bimodal_update_ready,
    input logic                     [    TAGE_TABLES-1:0] ftq_bpu_tage_update_valid,
    input tage_update_t             [    TAGE_TABLES-1:0] ftq_bpu_tage_update,
    input logic                     [    TAGE_TABLES-1:0] bpu_ftq_tage_update_ready,
    input logic                                           ftq_bpu_itc_update_valid,
    input itc_update_t                                    ftq_bpu_itc_update,
    input logic                                           bpu_ftq_itc_update_ready,

    // Pointers and entries
    input logic            [FTQ_INDEX_WIDTH:0] enqueue_ptr,
    input logic            [FTQ_INDEX_WIDTH:0] route_ptr,
    input logic            [FTQ_INDEX_WIDTH:0] commit_ptr,
    input logic            [FTQ_INDEX_WIDTH:0] train_ptr,
    input logic            [FTQ_INDEX_WIDTH:0] unrouted_count,
    input logic                                route_caught_up,
    input logic                                below_prediction_limit,
    input logic                                below_safe_limit_next,
    input logic            [    FTQ_DEPTH-1:0] entry_trainable,
    input logic            [    FTQ_DEPTH-1:0] entry_train_allowed,
    input ftq_block_t                          entry_block        [FTQ_DEPTH],
    input ghist_t                              entry_ghist        [FTQ_DEPTH],
    input ras_checkpoint_t                     entry_ras          [FTQ_DEPTH],

    // BTB row formed by training, and where the row it was formed on came from
    input logic                           train_btb_write,
    input logic       [BTB_SET_WIDTH-1:0] train_btb_set,
    input btb_entry_t [     BTB_WAYS-1:0] train_btb_ways,
    input btb_entry_t [     BTB_WAYS-1:0] train_btb_row,
    input logic                           train_btb_found,
    input logic       [BTB_WAY_WIDTH-1:0] train_btb_found_way,
    input logic                           train_btb_followed,
    input logic       [              1:0] train_btb_lookup_hit
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned PREDICTION_LIMIT = FTQ_DEPTH - 1;
  localparam logic [FTQ_INDEX_WIDTH:0] NORMAL_LIMIT = (FTQ_INDEX_WIDTH + 1)'(PREDICTION_LIMIT);
  localparam logic [FTQ_INDEX_WIDTH:0] SAFE_LIMIT = (FTQ_INDEX_WIDTH + 1)'(FTQ_DEPTH);

  // Measure distances from the commit pointer
  logic [  FTQ_INDEX_WIDTH:0] occupied_count;
  logic [  FTQ_INDEX_WIDTH:0] routed_count;
  logic [FTQ_INDEX_WIDTH-1:0] commit_distance;
  logic [FTQ_INDEX_WIDTH-1:0] backend_distance;
  logic [FTQ_INDEX_WIDTH-1:0] decoder_distance;

  assign occupied_count   = enqueue_ptr - commit_ptr;
  assign routed_count     = route_ptr - commit_ptr;
  assign commit_distance  = be_ftq_commit_index - commit_ptr[FTQ_INDEX_WIDTH-1:0];
  assign backend_distance = be_ftq_redirect.ftq_index - commit_ptr[FTQ_INDEX_WIDTH-1:0];
  assign decoder_distance = deliver_ftq_redirect.ftq_index - commit_ptr[FTQ_INDEX_WIDTH-1:0];

  logic squash;
  logic flush;
  logic backend_truncate;
  // A restart while delivery is halted is ignored
  logic restart_taken;

  assign restart_taken = safety_ftq_restart_valid && !deliver_ftq_resume.halted;

  logic restart;
  logic decoder_truncate;
  logic write_fire;
  logic pop_fire;

  assign squash = be_ftq_redirect_valid || restart_taken || deliver_ftq_redirect_valid;
  assign flush = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_FLUSH;
  assign backend_truncate = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_MISPREDICT;
  assign restart = !be_ftq_redirect_valid && restart_taken;
  assign decoder_truncate = !be_ftq_redirect_valid && !restart_taken &&
      deliver_ftq_redirect_valid;
  // Form the block that the router sees: the queue's, or P3's through the write bypass
  logic       router_bypass;
  logic       ftq_fetch_valid;
  ftq_block_t ftq_fetch_block;

  assign router_bypass = bpu_ftq_write_valid_p3 && ftq_fetch_bypass_open &&
      !safety_ftq_safe_state;
  assign ftq_fetch_valid = ftq_fetch_queue_valid || router_bypass;
  assign ftq_fetch_block = router_bypass ? bpu_ftq_block_p3 : ftq_fetch_queue_block;

  assign write_fire = bpu_ftq_write_valid_p3 && ftq_bpu_ready && !squash;
  assign pop_fire = ftq_fetch_valid && fetch_ftq_ready && !squash;

  // Check unknowns
  valids_known :
  assert property (!$isunknown(
      {ftq_fetch_queue_valid, ftq_fetch_bypass_open, ftq_bpu_ready, ftq_bpu_restart_valid,
       ftq_squash.valid}
  ));

  pointers_known :
  assert property (!$isunknown({enqueue_ptr, route_ptr, commit_ptr}));

  inputs_known :
  assert property (!$isunknown(
      {
        be_ftq_redirect_valid,
        be_ftq_commit_valid,
        deliver_ftq_redirect_valid,
        bpu_ftq_write_valid_p3,
        fetch_ftq_ready
      }
  ));

  fetch_block_known :
  assert property (ftq_fetch_valid |-> !$isunknown({ftq_fetch_index, ftq_fetch_block}));

  // Check pointer order and capacity
  pointers_ordered :
  assert property (routed_count <= occupied_count);

  occupancy_limit :
  assert property (occupied_count <= SAFE_LIMIT);

  unrouted_count_matches :
  assert property (unrouted_count == enqueue_ptr - route_ptr &&
                   route_caught_up == (route_ptr == enqueue_ptr));

  // Register the flag of the sixteenth entry, which the unit forms for its next cycle only
  logic below_safe_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_safe_limit <= 1'b1;
    end else begin
      below_safe_limit <= below_safe_limit_next;
    end
  end

  occupancy_flags_match :
  assert property (below_prediction_limit == (occupied_count < NORMAL_LIMIT) &&
                   below_safe_limit == (occupied_count < SAFE_LIMIT));

  ready_matches_occupancy :
  assert property (!safety_ftq_safe_state |-> ftq_bpu_ready == (occupied_count < NORMAL_LIMIT));

  no_write_when_full :
  assert property (write_fire |-> occupied_count < NORMAL_LIMIT || safety_ftq_safe_state &&
                   occupied_count < SAFE_LIMIT);

  // In safe state a block is taken only while the router and fetch hold nothing
  safe_ready_one_block :
  assert property (safety_ftq_safe_state && ftq_bpu_ready |->
                   occupied_count < SAFE_LIMIT && route_ptr == enqueue_ptr && fetch_ftq_idle);

  safe_one_block_in_flight :
  assert property (write_fire && safety_ftq_safe_state |-> route_ptr == enqueue_ptr &&
                   fetch_ftq_idle);

  reserved_entry_only_in_safe_state :
  assert property (write_fire && occupied_count == NORMAL_LIMIT |-> safety_ftq_safe_state);

  // Record a restart of the safety controller until the next block is written
  logic controller_restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      controller_restart_q <= 1'b0;
    end else if (restart_taken) begin
      controller_restart_q <= 1'b1;
    end else if (write_fire) begin
      controller_restart_q <= 1'b0;
    end
  end

  reserved_entry_first_block :
  assert property (write_fire && occupied_count == NORMAL_LIMIT |-> controller_restart_q);

  // Record that fetch holds no block in this cycle: it was idle in the last one and took no block,
  // or a squash emptied it
  logic fetch_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_clear_q <= 1'b1;
    end else begin
      fetch_clear_q <= squash || (fetch_ftq_idle && !pop_fire);
    end
  end

  // Ready in safe state is the rule above with fetch idle taken from the last cycle, so it comes
  // from a register and is never high while fetch holds a block
  safe_ready_registered :
  assert property (safety_ftq_safe_state |-> ftq_bpu_ready ==
                   ((occupied_count < NORMAL_LIMIT ||
                     (controller_restart_q && occupied_count < SAFE_LIMIT)) &&
                    route_ptr == enqueue_ptr && fetch_clear_q));

  fetch_idle_kept :
  assert property (safety_ftq_safe_state && fetch_clear_q |-> fetch_ftq_idle);

  reserved_entry_seen :
  cover property (write_fire && occupied_count == NORMAL_LIMIT);

  // Check the router port
  // A block is shown in its write cycle when nothing else waits, outside safe state
  logic write_bypass;

  assign write_bypass = bpu_ftq_write_valid_p3 && ftq_bpu_ready && route_ptr == enqueue_ptr &&
      !safety_ftq_safe_state;

  fetch_valid_matches_pointers :
  assert property (ftq_fetch_valid == (route_ptr != enqueue_ptr || write_bypass));

  queue_valid_matches_pointers :
  assert property (ftq_fetch_queue_valid == (route_ptr != enqueue_ptr));

  // The bypass flag reads registers only: nothing left to route and room below the normal limit
  bypass_open_matches_state :
  assert property (ftq_fetch_bypass_open ==
                   (route_ptr == enqueue_ptr && occupied_count < NORMAL_LIMIT));

  fetch_bypass_block :
  assert property (write_bypass |-> ftq_fetch_block == bpu_ftq_block_p3);

  fetch_bypass_seen :
  cover property (write_bypass && fetch_ftq_ready && !squash);

  // Look up early for a decoder redirect that no restart outranks, outside safe state. The cache
  // adds the back-end redirect itself (kh_ifu_checker).
  early_lookup_rule :
  assert property (ftq_ucache_early_valid == (deliver_ftq_redirect_valid && !restart_taken &&
                   !safety_ftq_safe_state));

  fetch_index_is_route :
  assert property (ftq_fetch_index == route_ptr[FTQ_INDEX_WIDTH-1:0]);

  fetch_held_until_ready :
  assert property (ftq_fetch_valid && !fetch_ftq_ready && !squash |=> ftq_fetch_valid && $stable(
      ftq_fetch_index
  ) && $stable(
      ftq_fetch_block
  ));

  // Check the own squash, which leaves the back-end redirect to the units
  own_squash_valid :
  assert property (ftq_squash.valid == (restart_taken || deliver_ftq_redirect_valid));

  own_squash_source :
  assert property (!ftq_squash.from_backend);

  own_squash_target :
  assert property (ftq_squash.valid |-> ftq_squash.target ==
                   (restart_taken ? deliver_ftq_resume.pc : deliver_ftq_redirect.target));

  // Check the squash that the units join, and the restart
  squash_t joined_squash;

  assign joined_squash = squash_join(be_ftq_redirect_valid, be_ftq_redirect.target, ftq_squash);

  squash_valid :
  assert property (joined_squash.valid == squash);

  squash_source :
  assert property (squash |-> joined_squash.from_backend == be_ftq_redirect_valid);

  squash_target :
  assert property (squash |-> joined_squash.target ==
                   (be_ftq_redirect_valid ? be_ftq_redirect.target :
                    restart_taken ? deliver_ftq_resume.pc :
                    deliver_ftq_redirect.target));

  restart_with_squash :
  assert property (ftq_bpu_restart_valid == joined_squash.valid);

  restart_pc :
  assert property (ftq_bpu_restart_valid |-> restart_next.pc == joined_squash.target);

  // The pipeline reads the restart PC and the repair from registers in the next cycle, which hold
  // the redirect cycle's decision until the next restart
  logic restart_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_seen <= 1'b0;
    end else if (ftq_bpu_restart_valid) begin
      restart_seen <= 1'b1;
    end
  end

  // The repair of an entry never written carries unknown bits, so the compares are exact
  restart_registered :
  assert property (ftq_bpu_restart_valid |=> ftq_bpu_restart === $past(restart_next) &&
                   ftq_bpu_repair === $past(repair_next));

  restart_register_held :
  assert property (restart_seen && !ftq_bpu_restart_valid |=>
                   ftq_bpu_restart === $past(ftq_bpu_restart) &&
                   ftq_bpu_repair === $past(ftq_bpu_repair));

  restart_backend_flags :
  assert property (be_ftq_redirect_valid |->
                   !restart_next.retry && !restart_next.sequential &&
                   restart_next.target_fault == be_ftq_redirect.target_fault);

  // A restart before any delivery since a back-end redirect carries that redirect's target fault
  target_fault_e backend_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backend_fault <= TARGET_FAULT_NONE;
    end else if (be_ftq_redirect_valid) begin
      backend_fault <= be_ftq_redirect.target_fault;
    end
  end

  restart_safe_flags :
  assert property (restart |-> !restart_next.retry && restart_next.sequential &&
                   restart_next.target_fault ==
                   (deliver_ftq_resume.entry_valid ? TARGET_FAULT_NONE : backend_fault) &&
                   !repair_next.restore && !repair_next.ras.push && !repair_next.ras.pop);

  restart_with_target_fault_seen :
  cover property (restart && restart_next.target_fault != TARGET_FAULT_NONE);

  restart_not_halted :
  assert property (restart_taken |-> !deliver_ftq_resume.halted);

  restart_over_decoder_seen :
  cover property (restart && deliver_ftq_redirect_valid);

  backend_over_restart_seen :
  cover property (be_ftq_redirect_valid && restart_taken);

  // A decoder redirect restarts sequentially unless the decoder took a transfer to a target
  // below halfword 15
  logic decoder_followed;

  assign decoder_followed = deliver_ftq_redirect_source_valid && !deliver_ftq_redirect.retry &&
      deliver_ftq_redirect_source.cfi != CFI_NONE &&
      deliver_ftq_redirect.target != deliver_ftq_redirect_source.pc +
      (deliver_ftq_redirect_source.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4)) &&
      deliver_ftq_redirect.target[WINDOW_OFFSET_WIDTH-1:1] != HALFWORD_INDEX_WIDTH'(15);

  restart_decoder_flags :
  assert property (decoder_truncate |->
                   restart_next.retry == deliver_ftq_redirect.retry &&
                   restart_next.sequential == !decoder_followed &&
                   restart_next.target_fault == TARGET_FAULT_NONE);

  decoder_followed_seen :
  cover property (decoder_truncate && decoder_followed);

  decoder_retry_to_own_pc :
  assert property (deliver_ftq_redirect_valid && deliver_ftq_redirect.retry |->
                   deliver_ftq_redirect.target == deliver_ftq_redirect.pc);

  // Commits outside the routed entries are ignored
  logic                       commit_in_range;

  logic                       mispredict_kept_valid;
  logic [FTQ_INDEX_WIDTH-1:0] mispredict_kept;
  logic                       restart_known;
  logic [FTQ_INDEX_WIDTH-1:0] restart_index;
  logic [FTQ_INDEX_WIDTH-1:0] restart_distance;
  logic                       restart_keep;

  assign restart_known = deliver_ftq_resume.entry_valid || mispredict_kept_valid;
  assign restart_index = deliver_ftq_resume.entry_valid ? deliver_ftq_resume.entry
                                                        : mispredict_kept;
  assign restart_distance = restart_index - commit_ptr[FTQ_INDEX_WIDTH-1:0];
  assign restart_keep = restart_known && (FTQ_INDEX_WIDTH + 1)'(restart_distance) < routed_count;

  assign commit_in_range = (FTQ_INDEX_WIDTH + 1)'(commit_distance) < routed_count &&
      (!backend_truncate || commit_distance <= backend_distance) &&
      (!decoder_truncate || commit_distance <= decoder_distance) &&
      (!restart || restart_keep && commit_distance <= restart_distance);

  // Follow the entry that the last mispredict kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mispredict_kept_valid <= 1'b0;
      mispredict_kept       <= '0;
    end else if (flush) begin
      mispredict_kept_valid <= 1'b0;
    end else if (backend_truncate) begin
      mispredict_kept_valid <= 1'b1;
      mispredict_kept       <= be_ftq_redirect.ftq_index;
    end
  end

  // Require routed entries in redirects
  mispredict_in_range :
  assert property (backend_truncate |-> (FTQ_INDEX_WIDTH + 1)'(backend_distance) < routed_count);

  decoder_redirect_in_range :
  assert property (decoder_truncate |-> (FTQ_INDEX_WIDTH + 1)'(decoder_distance) < routed_count);

  // Check pointer updates
  pointers_step :
  assert property (!squash |=> enqueue_ptr == $past(
      enqueue_ptr
  ) + $past(
      write_fire
  ) && route_ptr == $past(
      route_ptr
  ) + $past(
      pop_fire
  ));

  flush_frees_all :
  assert property (flush |=> commit_ptr == $past(
      enqueue_ptr
  ) && route_ptr == $past(
      enqueue_ptr
  ) && enqueue_ptr == $past(
      enqueue_ptr
  ));

  truncate_moves_pointers :
  assert property (backend_truncate || decoder_truncate |=>
                   enqueue_ptr == route_ptr &&
                   enqueue_ptr[FTQ_INDEX_WIDTH-1:0] ==
                   $past(
      backend_truncate ? be_ftq_redirect.ftq_index : deliver_ftq_redirect.ftq_index
  ) + 1'b1);

  // A restart keeps every entry up to the youngest kept uop's, or no uncommitted entry
  restart_moves_pointers :
  assert property (restart |=> enqueue_ptr == route_ptr && enqueue_ptr == $past(
      restart_keep ? commit_ptr + (FTQ_INDEX_WIDTH + 1)'(restart_distance) + 1'b1 : commit_ptr
  ));

  restart_untrains_kept :
  assert property (restart && restart_keep |=> !entry_train_allowed[$past(
      restart_index
  )] && !entry_trainable[$past(
      restart_index
  )]);

  // The training allowed bit changes only on a write, or falls for the entry a restart keeps
  for (genvar entry = 0; entry < FTQ_DEPTH; entry++) begin : g_allowed
    train_allowed_stable :
    assert property (!(write_fire && enqueue_ptr[FTQ_INDEX_WIDTH-1:0] == FTQ_INDEX_WIDTH'(entry)) &&
                     !(restart && restart_keep && restart_index == FTQ_INDEX_WIDTH'(entry)) |=>
                     $stable(
        entry_train_allowed[entry]
    ));
  end

  restart_keeps_entry_seen :
  cover property (restart && restart_keep && deliver_ftq_resume.entry_valid);

  restart_keeps_mispredict_entry_seen :
  cover property (restart && restart_keep && !deliver_ftq_resume.entry_valid);

  restart_keeps_nothing_seen :
  cover property (restart && !restart_keep);

  commit_moves_pointer :
  assert property (be_ftq_commit_valid && commit_in_range && !flush |=>
                   commit_ptr[FTQ_INDEX_WIDTH-1:0] == $past(
      be_ftq_commit_index
  ) + 1'b1);

  commit_held :
  assert property (!(be_ftq_commit_valid && commit_in_range) && !flush |=> $stable(commit_ptr));

  commit_out_of_range_seen :
  cover property (be_ftq_commit_valid && !commit_in_range && !flush);

  // Capture each entry update to compare it one cycle later
  logic                             write_seen;
  logic       [FTQ_INDEX_WIDTH-1:0] write_index;
  ftq_block_t                       write_block;
  bpu_meta_t                        write_meta;
  logic                             truncate_seen;
  logic       [FTQ_INDEX_WIDTH-1:0] truncate_index;
  ftq_block_t                       truncate_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seen    <= 1'b0;
      truncate_seen <= 1'b0;
    end else begin
      write_seen    <= write_fire;
      truncate_seen <= backend_truncate || decoder_truncate;
    end
  end

  always_ff @(posedge clk) begin
    write_index <= enqueue_ptr[FTQ_INDEX_WIDTH-1:0];
    write_block <= bpu_ftq_block_p3;
    write_meta <= bpu_ftq_meta_p3;
    truncate_index <= backend_truncate ? be_ftq_redirect.ftq_index : deliver_ftq_redirect.ftq_index;
    truncate_block <= entry_block[backend_truncate ? be_ftq_redirect.ftq_index
                                                   : deliver_ftq_redirect.ftq_index];
  end

  logic write_trainable;

  always_ff @(posedge clk) begin
    write_trainable <= bpu_ftq_trainable_p3;
  end

  write_stored :
  assert property (write_seen |-> entry_block[write_index] == write_block &&
                   entry_ghist[write_index] == write_meta.ghist &&
                   entry_ras[write_index] == write_meta.ras &&
                   entry_train_allowed[write_index] == write_trainable);

  // An entry formed without the predictors, or truncated by a restart, is never trained
  untrainable_never_trains :
  assert property ((entry_trainable & ~entry_train_allowed) == '0);

  // The cut entry keeps its block; training forms the final block from the redirect record
  truncate_keeps_block :
  assert property (truncate_seen |-> entry_block[truncate_index] == truncate_block);

  // Rebuild the expected repair from the entry: one zero per slot before X, then X's direction
  logic        [FTQ_INDEX_WIDTH-1:0] repair_index;
  logic        [       PC_WIDTH-1:0] repair_pc;
  ftq_block_t                        repair_block;
  int unsigned                       zero_count;
  logic                              x_bit;
  ghist_t                            expected_ghist;

  assign repair_index = backend_truncate ? be_ftq_redirect.ftq_index
                                         : deliver_ftq_redirect.ftq_index;
  assign repair_pc = backend_truncate ? be_ftq_redirect.pc : deliver_ftq_redirect.pc;
  assign repair_block = entry_block[repair_index];

  always_comb begin
    logic [PC_WIDTH-1:0] window;
    window = window_base(repair_block.start_pc);
    zero_count = 0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (repair_block.branch_valid[slot] &&
          window + PC_WIDTH'(2 * repair_block.branch_offset[slot]) < repair_pc) begin
        zero_count++;
      end
    end
    x_bit = backend_truncate && be_ftq_redirect.cfi == CFI_BRANCH && zero_count < 2;
    expected_ghist = entry_ghist[repair_index];
    for (int unsigned shift = 0; shift < zero_count; shift++) begin
      expected_ghist = {expected_ghist[GHIST_LENGTH-2:0], 1'b0};
    end
    if (x_bit) expected_ghist = {expected_ghist[GHIST_LENGTH-2:0], be_ftq_redirect.taken};
  end

  restore_on_truncate :
  assert property (ftq_bpu_restart_valid |-> repair_next.restore ==
                   (backend_truncate || decoder_truncate));

  repair_history :
  assert property (backend_truncate || decoder_truncate |-> repair_next.ghist == expected_ghist);

  // A decoder redirect after a call that the decoder took pushes the call's end on the
  // checkpoint of the call's own entry
  logic [FTQ_INDEX_WIDTH-1:0] source_distance;
  logic [       PC_WIDTH-1:0] source_end;
  logic                       decoder_call;

  assign source_distance = deliver_ftq_redirect_source.ftq_index - commit_ptr[FTQ_INDEX_WIDTH-1:0];
  assign source_end = deliver_ftq_redirect_source.pc +
      (deliver_ftq_redirect_source.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4));
  assign decoder_call = decoder_truncate && deliver_ftq_redirect_source_valid &&
      !deliver_ftq_redirect.retry &&
      deliver_ftq_redirect_source.cfi inside {CFI_CALL, CFI_CALL_INDIRECT} &&
      deliver_ftq_redirect.target != source_end &&
      (FTQ_INDEX_WIDTH + 1)'(source_distance) < routed_count && source_distance <= decoder_distance;

  repair_stack_checkpoint :
  assert property (backend_truncate || decoder_truncate |->
                   repair_next.ras.checkpoint == entry_ras[decoder_call ?
                   deliver_ftq_redirect_source.ftq_index : repair_index]);

  repair_push_pop :
  assert property (backend_truncate || decoder_truncate |->
                   repair_next.ras.push == (decoder_call || backend_truncate &&
                   be_ftq_redirect.cfi inside {CFI_CALL, CFI_CALL_INDIRECT}) &&
                   repair_next.ras.pop == (backend_truncate &&
                   be_ftq_redirect.cfi == CFI_RETURN));

  repair_decoder_push_address :
  assert property (decoder_call |-> repair_next.ras.push_address == source_end);

  decoder_call_push_seen :
  cover property (decoder_call);

  repair_push_address :
  assert property (backend_truncate && repair_next.ras.push |->
                   repair_next.ras.push_address ==
                   be_ftq_redirect.pc + (be_ftq_redirect.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4)));

  // Check the train pointer: it trails the commit pointer, and no write overtakes it
  logic [FTQ_INDEX_WIDTH:0] untrained_count;
  logic                     train_take;

  assign untrained_count = commit_ptr - train_ptr;
  assign train_take = train_ptr != commit_ptr && entry_trainable[train_ptr[FTQ_INDEX_WIDTH-1:0]];

  train_pointer_known :
  assert property (!$isunknown({train_ptr, entry_trainable}));

  train_behind_commit :
  assert property ((FTQ_INDEX_WIDTH + 1)'(enqueue_ptr - train_ptr) <= (FTQ_INDEX_WIDTH + 1)'(FTQ_DEPTH)
                   && untrained_count <= (FTQ_INDEX_WIDTH + 1)'(FTQ_DEPTH));

  train_pointer_steps :
  assert property (train_ptr != commit_ptr |=> train_ptr == $past(train_ptr) + 1'b1);

  train_pointer_waits :
  assert property (train_ptr == commit_ptr |=> $stable(train_ptr));

  no_untrained_overwrite :
  assert property (write_fire && entry_trainable[enqueue_ptr[FTQ_INDEX_WIDTH-1:0]] |->
                   train_take && train_ptr[FTQ_INDEX_WIDTH-1:0] == enqueue_ptr[FTQ_INDEX_WIDTH-1:0]);

  uncommitted_not_trainable :
  assert property (occupied_count != 0 |-> !entry_trainable[commit_ptr[FTQ_INDEX_WIDTH-1:0]]);

  // A retired way is written back as read unless training corrects the way that holds the transfer
  logic btb_retired_way_changed;

  always_comb begin
    btb_retired_way_changed = 1'b0;
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      if (safety_ftq_retired_ways[way] && train_btb_ways[way] != train_btb_row[way] &&
          !(train_btb_found && train_btb_found_way == BTB_WAY_WIDTH'(way))) begin
        btb_retired_way_changed = 1'b1;
      end
    end
  end

  btb_no_retired_allocation :
  assert property (train_btb_write |-> !btb_retired_way_changed);

  btb_allocation_with_retired_seen :
  cover property (train_btb_write && !train_btb_found && safety_ftq_retired_ways != '0);

  // BTB rows formed on the write of the entry ahead, and on a queued or recent copy
  btb_follow_seen :
  cover property (train_btb_write && train_btb_followed);

  btb_forward_seen :
  cover property (train_btb_lookup_hit != '0);

  // Sets whose row BTB training may start from: a set that prediction read for the entry, or one
  // with a write still queued or written recently. The model keeps every set with no limit, so it
  // knows at least the copies that the queue's four slots and eight recent rows hold.
  localparam longint unsigned BTB_QUEUE_SLOTS = 4;
  localparam longint unsigned BTB_READ_LAG = 3;

  typedef logic [BTB_SET_WIDTH-1:0] train_set_t;

  logic            [BTB_READ_SETS-1:0] entry_btb_known        [FTQ_DEPTH];
  logic            [     PC_WIDTH-1:0] entry_start_pc         [FTQ_DEPTH];
  logic            [FTQ_INDEX_WIDTH:0] train_ptr_q;
  longint unsigned                     train_base;
  longint unsigned                     train_position;
  longint unsigned                     enqueue_position;
  longint unsigned                     btb_pops;
  logic                                btb_pushed             [BTB_SETS];
  longint unsigned                     btb_push_pops          [BTB_SETS];
  longint unsigned                     btb_recent_until       [BTB_SETS];
  logic                                btb_pop;

  // Count pointer positions from reset, so that no compare wraps
  assign train_position = train_base + longint'((FTQ_INDEX_WIDTH + 1)'(train_ptr - train_ptr_q));
  assign enqueue_position = train_position + longint'((FTQ_INDEX_WIDTH + 1)'(enqueue_ptr - train_ptr));
  assign btb_pop = ftq_bpu_btb_update_valid && bpu_ftq_btb_update_ready;

  always_ff @(posedge clk) begin
    if (write_fire) begin
      entry_btb_known[enqueue_ptr[FTQ_INDEX_WIDTH-1:0]] <= bpu_ftq_meta_p3.btb_known;
      entry_start_pc[enqueue_ptr[FTQ_INDEX_WIDTH-1:0]] <= bpu_ftq_block_p3.start_pc;
    end
  end

  // Record each set's last write formed by training and its life after the BTB takes it. A write
  // leaves the queue by the fourth pop after it, and its row stays recent for every entry up to the
  // enqueue pointer of that pop plus 3, the blocks in P1 to P3 that read the old row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_ptr_q <= '0;
      train_base  <= 0;
      btb_pops    <= 0;
      for (int unsigned set = 0; set < BTB_SETS; set++) begin
        btb_pushed[set]       <= 1'b0;
        btb_push_pops[set]    <= 0;
        btb_recent_until[set] <= 0;
      end
    end else begin
      train_ptr_q <= train_ptr;
      train_base  <= train_position;
      btb_pops    <= btb_pops + longint'(btb_pop);
      if (btb_pop &&
          btb_recent_until[ftq_bpu_btb_update.set] < enqueue_position + BTB_READ_LAG) begin
        btb_recent_until[ftq_bpu_btb_update.set] <= enqueue_position + BTB_READ_LAG;
      end
      if (train_btb_write) begin
        btb_pushed[train_btb_set]    <= 1'b1;
        btb_push_pops[train_btb_set] <= btb_pops + longint'(btb_pop);
      end
    end
  end

  function automatic logic btb_copy_known(train_set_t set, longint unsigned position);
    return (btb_pushed[set] && btb_pops - btb_push_pops[set] <= BTB_QUEUE_SLOTS) ||
        position < btb_recent_until[set] || (train_btb_write && train_btb_set == set);
  endfunction

  // Follow the trained entry to the BTB stage with the sets it knows
  logic                                  btb_stage2_valid;
  logic            [BTB_READ_SETS-1:0]   btb_stage2_entry_known;
  logic            [     PC_WIDTH-1:0]   btb_stage2_start;
  longint unsigned                       btb_stage2_position;
  train_set_t      [BTB_READ_SETS-1:0]   btb_stage2_set;
  logic            [BTB_READ_SETS-1:0]   btb_stage2_known;
  logic                                  btb_stage3_valid;
  train_set_t      [BTB_READ_SETS-1:0]   btb_stage3_set;
  logic            [BTB_READ_SETS-1:0]   btb_stage3_known;
  logic            [     PC_WIDTH-1:0]   btb_stage2_window_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_stage2_valid <= 1'b0;
      btb_stage3_valid <= 1'b0;
    end else begin
      btb_stage2_valid <= train_take;
      btb_stage3_valid <= btb_stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (train_take) begin
      btb_stage2_entry_known <= entry_btb_known[train_ptr[FTQ_INDEX_WIDTH-1:0]];
      btb_stage2_start       <= entry_start_pc[train_ptr[FTQ_INDEX_WIDTH-1:0]];
      btb_stage2_position    <= train_position;
    end
    btb_stage3_set   <= btb_stage2_set;
    btb_stage3_known <= btb_stage2_known;
  end

  assign btb_stage2_window_end = {
    btb_stage2_start[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1, {WINDOW_OFFSET_WIDTH{1'b0}}
  };
  assign btb_stage2_set[0] = btb_set(btb_stage2_start, btb_stage2_start);
  assign btb_stage2_set[1] = btb_set(btb_stage2_start, btb_stage2_window_end);

  always_comb begin
    for (int unsigned window = 0; window < BTB_READ_SETS; window++) begin
      btb_stage2_known[window] = btb_stage2_entry_known[window] ||
          btb_copy_known(btb_stage2_set[window], btb_stage2_position);
    end
  end

  btb_write_from_known_row :
  assert property (train_btb_write |-> btb_stage3_valid &&
                   ((train_btb_set == btb_stage3_set[0] && btb_stage3_known[0]) ||
                    (train_btb_set == btb_stage3_set[1] && btb_stage3_known[1])));

  btb_head_was_formed :
  assert property (ftq_bpu_btb_update_valid |-> btb_pushed[ftq_bpu_btb_update.set] &&
                   btb_pops - btb_push_pops[ftq_bpu_btb_update.set] <= BTB_QUEUE_SLOTS);

  btb_unknown_window_trained_seen :
  cover property (train_btb_write && btb_stage3_valid &&
                  ((train_btb_set == btb_stage3_set[0] && !$past(btb_stage2_entry_known[0])) ||
                   (train_btb_set == btb_stage3_set[1] && !$past(btb_stage2_entry_known[1]))));

  // Check the training channels: known valids, and a write holds until taken
  training_valids_known :
  assert property (!$isunknown(
      {
        ftq_bpu_btb_update_valid,
        ftq_bpu_bimodal_update_valid,
        ftq_bpu_tage_update_valid,
        ftq_bpu_itc_update_valid
      }
  ));

  btb_update_held :
  assert property (ftq_bpu_btb_update_valid && !bpu_ftq_btb_update_ready |=>
                   ftq_bpu_btb_update_valid && $stable(
      ftq_bpu_btb_update.set
  ) && $stable(
      ftq_bpu_btb_update.ways
  ));

  bimodal_update_held :
  assert property (ftq_bpu_bimodal_update_valid && !bpu_ftq_bimodal_update_ready |=>
                   ftq_bpu_bimodal_update_valid && $stable(
      ftq_bpu_bimodal_update
  ));

  itc_update_held :
  assert property (ftq_bpu_itc_update_valid && !bpu_ftq_itc_update_ready |=>
                   ftq_bpu_itc_update_valid && $stable(
      ftq_bpu_itc_update
  ));

  for (genvar table_index = 0; table_index < TAGE_TABLES; table_index++) begin : g_tage
    tage_update_held :
    assert property (ftq_bpu_tage_update_valid[table_index] &&
                     !bpu_ftq_tage_update_ready[table_index] |=>
                     ftq_bpu_tage_update_valid[table_index] &&
                     $stable(
        ftq_bpu_tage_update[table_index]
    ));
  end

  // Force a BTB write exactly after 16 waiting cycles
  int unsigned btb_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_waited <= 0;
    end else if (!ftq_bpu_btb_update_valid || bpu_ftq_btb_update_ready) begin
      btb_waited <= 0;
    end else begin
      btb_waited <= btb_waited + 1;
    end
  end

  btb_force_after_wait :
  assert property (ftq_bpu_btb_update_valid |->
                   ftq_bpu_btb_update.force_write == (btb_waited >= 16));

  btb_force_seen :
  cover property (ftq_bpu_btb_update.force_write && bpu_ftq_btb_update_ready);

  // Cover full, wrap and same-cycle cases
  full_seen :
  cover property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready);

  wrap_seen :
  cover property (enqueue_ptr[FTQ_INDEX_WIDTH] != commit_ptr[FTQ_INDEX_WIDTH] && routed_count != 0);

  both_redirects :
  cover property (be_ftq_redirect_valid && deliver_ftq_redirect_valid);

  commit_with_mispredict :
  cover property (be_ftq_commit_valid && backend_truncate);

  training_after_flush :
  cover property (flush && commit_ptr != train_ptr);

endmodule
