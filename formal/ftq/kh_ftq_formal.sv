// Fetch target queue proof

module kh_ftq_formal
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    safety_ftq_restart_valid,
    input logic                                    safety_ftq_safe_state,
    input logic                                    fetch_ftq_idle,
    input resume_point_t                           deliver_ftq_resume,
    input logic                                    bpu_ftq_trainable_p3,
    input retire_mask_t                            safety_ftq_retired_ways,
    input logic                                    be_ftq_redirect_valid,
    input backend_redirect_t                       be_ftq_redirect,
    input logic                                    be_ftq_commit_valid,
    input logic              [FTQ_INDEX_WIDTH-1:0] be_ftq_commit_index,
    input logic                                    deliver_ftq_redirect_valid,
    input decoder_redirect_t                       deliver_ftq_redirect,
    input logic                                    deliver_ftq_redirect_source_valid,
    input decoder_redirect_source_t                deliver_ftq_redirect_source,
    input logic                                    bpu_ftq_write_valid_p3,
    input ftq_block_t                              bpu_ftq_block_p3,
    input bpu_meta_t                               bpu_ftq_meta_p3,
    input logic                                    bpu_ftq_btb_update_ready,
    input logic                                    bpu_ftq_bimodal_update_ready,
    input logic              [    TAGE_TABLES-1:0] bpu_ftq_tage_update_ready,
    input logic                                    bpu_ftq_itc_update_ready,
    input logic                                    fetch_ftq_ready
);

  localparam int unsigned POINTER_WIDTH = FTQ_INDEX_WIDTH + 1;

  typedef logic [POINTER_WIDTH-1:0] pointer_t;

  logic                                ftq_bpu_ready;
  logic                                ftq_bpu_restart_valid;
  bpu_restart_t                        ftq_bpu_restart;
  bpu_repair_t                         ftq_bpu_repair;
  logic                                ftq_bpu_btb_update_valid;
  btb_update_t                         ftq_bpu_btb_update;
  logic                                ftq_bpu_bimodal_update_valid;
  bimodal_update_t                     ftq_bpu_bimodal_update;
  logic            [  TAGE_TABLES-1:0] ftq_bpu_tage_update_valid;
  tage_update_t    [  TAGE_TABLES-1:0] ftq_bpu_tage_update;
  logic                                ftq_bpu_itc_update_valid;
  itc_update_t                         ftq_bpu_itc_update;
  logic                                ftq_fetch_queue_valid;
  ftq_block_t                          ftq_fetch_queue_block;
  logic            [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index;
  logic                                ftq_fetch_bypass_open;
  logic                                ftq_ucache_early_valid;
  squash_t                             ftq_squash;
  squash_t                             joined_squash;

  kh_ftq u_ftq (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .safety_ftq_restart_valid         (safety_ftq_restart_valid),
      .safety_ftq_safe_state            (safety_ftq_safe_state),
      .fetch_ftq_idle                   (fetch_ftq_idle),
      .deliver_ftq_resume               (deliver_ftq_resume),
      .bpu_ftq_trainable_p3             (bpu_ftq_trainable_p3),
      .safety_ftq_retired_ways          (safety_ftq_retired_ways),
      .be_ftq_redirect_valid            (be_ftq_redirect_valid),
      .be_ftq_redirect                  (be_ftq_redirect),
      .be_ftq_commit_valid              (be_ftq_commit_valid),
      .be_ftq_commit_index              (be_ftq_commit_index),
      .deliver_ftq_redirect_valid       (deliver_ftq_redirect_valid),
      .deliver_ftq_redirect             (deliver_ftq_redirect),
      .deliver_ftq_redirect_source_valid(deliver_ftq_redirect_source_valid),
      .deliver_ftq_redirect_source      (deliver_ftq_redirect_source),
      .bpu_ftq_write_valid_p3           (bpu_ftq_write_valid_p3),
      .bpu_ftq_block_p3                 (bpu_ftq_block_p3),
      .bpu_ftq_meta_p3                  (bpu_ftq_meta_p3),
      .ftq_bpu_ready                    (ftq_bpu_ready),
      .ftq_bpu_restart_valid            (ftq_bpu_restart_valid),
      .ftq_bpu_restart                  (ftq_bpu_restart),
      .ftq_bpu_repair                   (ftq_bpu_repair),
      .ftq_bpu_btb_update_valid         (ftq_bpu_btb_update_valid),
      .ftq_bpu_btb_update               (ftq_bpu_btb_update),
      .bpu_ftq_btb_update_ready         (bpu_ftq_btb_update_ready),
      .ftq_bpu_bimodal_update_valid     (ftq_bpu_bimodal_update_valid),
      .ftq_bpu_bimodal_update           (ftq_bpu_bimodal_update),
      .bpu_ftq_bimodal_update_ready     (bpu_ftq_bimodal_update_ready),
      .ftq_bpu_tage_update_valid        (ftq_bpu_tage_update_valid),
      .ftq_bpu_tage_update              (ftq_bpu_tage_update),
      .bpu_ftq_tage_update_ready        (bpu_ftq_tage_update_ready),
      .ftq_bpu_itc_update_valid         (ftq_bpu_itc_update_valid),
      .ftq_bpu_itc_update               (ftq_bpu_itc_update),
      .bpu_ftq_itc_update_ready         (bpu_ftq_itc_update_ready),
      .ftq_fetch_queue_valid            (ftq_fetch_queue_valid),
      .ftq_fetch_queue_block            (ftq_fetch_queue_block),
      .ftq_fetch_index                  (ftq_fetch_index),
      .fetch_ftq_ready                  (fetch_ftq_ready),
      .ftq_fetch_bypass_open            (ftq_fetch_bypass_open),
      .ftq_ucache_early_valid           (ftq_ucache_early_valid),
      .ftq_squash                       (ftq_squash)
  );

  // Start in reset, then stay out of it
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // Join the back end's redirect with the FTQ's squash, as every unit behind the FTQ does
  assign joined_squash = squash_join(be_ftq_redirect_valid, be_ftq_redirect.target, ftq_squash);

  // Register the flag of the sixteenth entry, which the unit forms for its next cycle only
  logic safe_limit_q;
  logic safe_limit_checked_q = 1'b0;

  always_ff @(posedge clk) begin
    safe_limit_q         <= u_ftq.below_safe_limit_next;
    safe_limit_checked_q <= rst_n;
  end

  // Pointers and the distances between them
  pointer_t enqueue_ptr;
  pointer_t route_ptr;
  pointer_t commit_ptr;
  pointer_t train_ptr;
  pointer_t occupied;
  pointer_t routed;
  pointer_t untrained;
  pointer_t trained_span;

  assign enqueue_ptr  = u_ftq.enqueue_ptr;
  assign route_ptr    = u_ftq.route_ptr;
  assign commit_ptr   = u_ftq.commit_ptr;
  assign train_ptr    = u_ftq.train_ptr;
  assign occupied     = enqueue_ptr - commit_ptr;
  assign routed       = route_ptr - commit_ptr;
  assign untrained    = commit_ptr - train_ptr;
  assign trained_span = enqueue_ptr - train_ptr;

  // Offset of an index from the commit pointer
  function automatic pointer_t from_commit(logic [FTQ_INDEX_WIDTH-1:0] index);
    return pointer_t'(FTQ_INDEX_WIDTH'(index - commit_ptr[FTQ_INDEX_WIDTH-1:0]));
  endfunction

  // Name only routed entries in back-end and decoder redirects, as the interface requires
  always_comb begin
    if (be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_MISPREDICT) begin
      assume (from_commit(be_ftq_redirect.ftq_index) < routed);
    end
    if (deliver_ftq_redirect_valid) begin
      assume (from_commit(deliver_ftq_redirect.ftq_index) < routed);
    end
  end

  // Owners of each entry: the prediction pipeline's write, the router, the back end, training
  logic [FTQ_DEPTH-1:0] owned_by_router;
  logic [FTQ_DEPTH-1:0] owned_by_backend;
  logic [FTQ_DEPTH-1:0] owned_by_training;
  logic                 owners_exclusive;

  always_comb begin
    owners_exclusive = 1'b1;
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      pointer_t from_train;
      from_train = pointer_t'(FTQ_INDEX_WIDTH'(FTQ_INDEX_WIDTH'(entry) - train_ptr[FTQ_INDEX_WIDTH-1:0]));
      owned_by_training[entry] = from_train < untrained;
      owned_by_backend[entry] = from_train >= untrained && from_train < untrained + routed;
      owned_by_router[entry] = from_train >= untrained + routed && from_train < trained_span;
      if (int'(owned_by_training[entry]) + int'(owned_by_backend[entry]) +
          int'(owned_by_router[entry]) > 1) begin
        owners_exclusive = 1'b0;
      end
    end
  end

  // Kept checkpoints of one entry, chosen freely
  logic [FTQ_INDEX_WIDTH-1:0] tracked_entry;
  logic                       tracked_written_q;
  ghist_t                     tracked_ghist_q;
  ras_checkpoint_t            tracked_ras_q;

  always_ff @(posedge clk) tracked_entry <= tracked_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_written_q <= 1'b0;
    end else if (u_ftq.write_fire && enqueue_ptr[FTQ_INDEX_WIDTH-1:0] == tracked_entry) begin
      tracked_written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (u_ftq.write_fire && enqueue_ptr[FTQ_INDEX_WIDTH-1:0] == tracked_entry) begin
      tracked_ghist_q <= bpu_ftq_meta_p3.ghist;
      tracked_ras_q   <= bpu_ftq_meta_p3.ras;
    end
  end

  // Expected pointers after a redirect
  logic     truncate;
  logic     flush;
  pointer_t truncate_expected;
  pointer_t enqueue_before;
  pointer_t truncate_expected_q;
  logic     truncate_q;
  logic     flush_q;

  assign flush = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_FLUSH;
  assign truncate = (be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_MISPREDICT) ||
      (!be_ftq_redirect_valid && !(safety_ftq_restart_valid && !deliver_ftq_resume.halted) &&
       deliver_ftq_redirect_valid);
  assign truncate_expected = commit_ptr + 1'b1 + from_commit(
      be_ftq_redirect_valid ? be_ftq_redirect.ftq_index : deliver_ftq_redirect.ftq_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      truncate_q          <= 1'b0;
      flush_q             <= 1'b0;
      truncate_expected_q <= '0;
      enqueue_before      <= '0;
    end else begin
      truncate_q          <= truncate;
      flush_q             <= flush;
      truncate_expected_q <= truncate_expected;
      enqueue_before      <= enqueue_ptr;
    end
  end

  // Retired BTB ways that a training write changes, besides the way that holds the transfer
  logic btb_retired_way_changed;
  logic btb_taken_all_retired;

  always_comb begin
    btb_retired_way_changed = 1'b0;
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      if (safety_ftq_retired_ways[way] &&
          u_ftq.u_train.u_btb.btb_update.ways[way] != u_ftq.u_train.u_btb.btb_base[way] &&
          !(u_ftq.u_train.u_btb.event_found &&
            u_ftq.u_train.u_btb.event_way == BTB_WAY_WIDTH'(way))) begin
        btb_retired_way_changed = 1'b1;
      end
    end
  end

  assign btb_taken_all_retired = u_ftq.u_train.u_btb.btb_valid_q && &safety_ftq_retired_ways &&
      u_ftq.u_train.u_btb.btb_event_taken_q && u_ftq.u_train.u_btb.btb_event_cfi_q != CFI_NONE;

  // Check ownership, pointer order, the freed entries and the restored checkpoint
  always_comb begin
    if (rst_n && !initial_cycle) begin
      ftq_redirect_kept_seen : cover (truncate_q && occupied > 2);
      ftq_write_training_read_seen :
      cover (u_ftq.write_fire && owned_by_training[enqueue_ptr[FTQ_INDEX_WIDTH-1:0]]);
      ftq_named_entry_seen :
      cover (truncate && tracked_written_q && u_ftq.truncate_index == tracked_entry);
      ftq_taken_all_retired_seen : cover (btb_taken_all_retired);
      ftq_pointers_never_cross :
      assert (routed <= occupied && occupied <= pointer_t'(FTQ_DEPTH) &&
              untrained <= trained_span && trained_span <= pointer_t'(FTQ_DEPTH));
      ftq_owned_once : assert (owners_exclusive);
      unrouted_count_matches :
      assert (u_ftq.unrouted_count_q == enqueue_ptr - route_ptr &&
              u_ftq.route_caught_up_q == (route_ptr == enqueue_ptr));
      occupancy_flags_match :
      assert (u_ftq.below_prediction_limit_q == (occupied < pointer_t'(FTQ_DEPTH - 1)) &&
              (!safe_limit_checked_q || safe_limit_q == (occupied < pointer_t'(FTQ_DEPTH))));
      ftq_write_to_free_entry :
      assert (!u_ftq.write_fire || !(owned_by_backend[enqueue_ptr[FTQ_INDEX_WIDTH-1:0]] ||
                                     owned_by_router[enqueue_ptr[FTQ_INDEX_WIDTH-1:0]] ||
                                     (owned_by_training[enqueue_ptr[FTQ_INDEX_WIDTH-1:0]] &&
                                      enqueue_ptr[FTQ_INDEX_WIDTH-1:0] !=
                                      train_ptr[FTQ_INDEX_WIDTH-1:0])));
      ftq_route_owned :
      assert (!ftq_fetch_queue_valid || owned_by_router[ftq_fetch_index]);
      ftq_redirect_frees_younger :
      assert (!truncate_q || (enqueue_ptr == truncate_expected_q && route_ptr == truncate_expected_q));
      ftq_flush_frees_all :
      assert (!flush_q || (commit_ptr == enqueue_before && route_ptr == enqueue_before));
      ftq_restart_squashes :
      assert (!(safety_ftq_restart_valid && !deliver_ftq_resume.halted && !be_ftq_redirect_valid) ||
              (joined_squash.valid && !joined_squash.from_backend &&
               joined_squash.target == deliver_ftq_resume.pc && ftq_bpu_restart_valid &&
               u_ftq.restart_next.pc == deliver_ftq_resume.pc));
      btb_no_retired_allocation :
      assert (!u_ftq.u_train.u_btb.btb_write || !btb_retired_way_changed);
      ftq_checkpoint_kept :
      assert (!tracked_written_q || (u_ftq.entry_ghist[tracked_entry] == tracked_ghist_q &&
                                     u_ftq.entry_ras[tracked_entry] == tracked_ras_q));
      ftq_checkpoint_named_entry :
      assert (!(truncate && tracked_written_q && u_ftq.truncate_index == tracked_entry) ||
              (u_ftq.repair_next.ghist ==
               ghist_shift(tracked_ghist_q, u_ftq.u_repair.repair_shift) &&
               (u_ftq.source_call || u_ftq.repair_next.ras.checkpoint == tracked_ras_q)));
    end
  end

endmodule
