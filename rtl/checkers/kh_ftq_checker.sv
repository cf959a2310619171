// Fetch target queue checker

module kh_ftq_checker
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                    be_ftq_redirect_valid,
    input backend_redirect_t                       be_ftq_redirect,
    input logic                                    be_ftq_commit_valid,
    input logic              [FTQ_INDEX_WIDTH-1:0] be_ftq_commit_index,
    input logic                                    deliver_ftq_redirect_valid,
    input decoder_redirect_t                       deliver_ftq_redirect,
    input logic                                    bpu_ftq_write_valid_p3,
    input ftq_block_t                              bpu_ftq_block_p3,
    input logic                                    ftq_bpu_ready,
    input logic                                    ftq_bpu_restart_valid,
    input bpu_restart_t                            ftq_bpu_restart,
    input logic                                    ftq_fetch_valid,
    input ftq_block_t                              ftq_fetch_block,
    input logic              [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,
    input logic                                    fetch_ftq_ready,
    input squash_t                                 ftq_squash,

    // Pointers and entries
    input logic       [FTQ_INDEX_WIDTH:0] enqueue_ptr,
    input logic       [FTQ_INDEX_WIDTH:0] route_ptr,
    input logic       [FTQ_INDEX_WIDTH:0] commit_ptr,
    input ftq_block_t                     entry_block[FTQ_DEPTH]
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned PREDICTION_LIMIT = FTQ_DEPTH - 1;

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
  logic decoder_truncate;
  logic write_fire;
  logic pop_fire;

  assign squash = be_ftq_redirect_valid || deliver_ftq_redirect_valid;
  assign flush = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_FLUSH;
  assign backend_truncate = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_MISPREDICT;
  assign decoder_truncate = !be_ftq_redirect_valid && deliver_ftq_redirect_valid;
  assign write_fire = bpu_ftq_write_valid_p3 && ftq_bpu_ready && !squash;
  assign pop_fire = ftq_fetch_valid && fetch_ftq_ready && !squash;

  // Check unknowns
  valids_known :
  assert property (!$isunknown(
      {ftq_fetch_valid, ftq_bpu_ready, ftq_bpu_restart_valid, ftq_squash.valid}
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
  assert property (occupied_count <= (FTQ_INDEX_WIDTH + 1)'(PREDICTION_LIMIT));

  ready_matches_occupancy :
  assert property (ftq_bpu_ready == (occupied_count < (FTQ_INDEX_WIDTH + 1)'(PREDICTION_LIMIT)));

  no_write_when_full :
  assert property (write_fire |-> occupied_count < (FTQ_INDEX_WIDTH + 1)'(PREDICTION_LIMIT));

  // Check the router port
  fetch_valid_matches_pointers :
  assert property (ftq_fetch_valid == (route_ptr != enqueue_ptr));

  fetch_index_is_route :
  assert property (ftq_fetch_index == route_ptr[FTQ_INDEX_WIDTH-1:0]);

  fetch_held_until_ready :
  assert property (ftq_fetch_valid && !fetch_ftq_ready && !squash |=> ftq_fetch_valid && $stable(
      ftq_fetch_index
  ) && $stable(
      ftq_fetch_block
  ));

  // Check squash and restart
  squash_valid :
  assert property (ftq_squash.valid == squash);

  squash_source :
  assert property (squash |-> ftq_squash.from_backend == be_ftq_redirect_valid);

  squash_target :
  assert property (squash |-> ftq_squash.target ==
                   (be_ftq_redirect_valid ? be_ftq_redirect.target : deliver_ftq_redirect.target));

  restart_with_squash :
  assert property (ftq_bpu_restart_valid == ftq_squash.valid);

  restart_pc :
  assert property (ftq_bpu_restart_valid |-> ftq_bpu_restart.pc == ftq_squash.target);

  restart_backend_flags :
  assert property (be_ftq_redirect_valid |->
                   !ftq_bpu_restart.retry && !ftq_bpu_restart.sequential &&
                   ftq_bpu_restart.target_fault == be_ftq_redirect.target_fault);

  restart_decoder_flags :
  assert property (decoder_truncate |->
                   ftq_bpu_restart.retry == deliver_ftq_redirect.retry &&
                   ftq_bpu_restart.sequential &&
                   ftq_bpu_restart.target_fault == TARGET_FAULT_NONE);

  decoder_retry_to_own_pc :
  assert property (deliver_ftq_redirect_valid && deliver_ftq_redirect.retry |->
                   deliver_ftq_redirect.target == deliver_ftq_redirect.pc);

  // Commits outside the routed entries are ignored
  logic commit_in_range;

  assign commit_in_range = (FTQ_INDEX_WIDTH + 1)'(commit_distance) < routed_count &&
      (!backend_truncate || commit_distance <= backend_distance) &&
      (!decoder_truncate || commit_distance <= decoder_distance);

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
  logic                             truncate_seen;
  logic                             truncate_backend_seen;
  logic       [FTQ_INDEX_WIDTH-1:0] truncate_index;
  logic       [       PC_WIDTH-1:0] expected_start_pc;
  logic       [       PC_WIDTH-1:0] expected_end_pc;
  logic       [       PC_WIDTH-1:0] expected_next_pc;
  logic                             expected_taken;
  cfi_kind_e                        expected_cfi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seen            <= 1'b0;
      truncate_seen         <= 1'b0;
      truncate_backend_seen <= 1'b0;
    end else begin
      write_seen            <= write_fire;
      truncate_seen         <= backend_truncate || decoder_truncate;
      truncate_backend_seen <= backend_truncate;
    end
  end

  always_ff @(posedge clk) begin
    write_index <= enqueue_ptr[FTQ_INDEX_WIDTH-1:0];
    write_block <= bpu_ftq_block_p3;
    if (backend_truncate) begin
      truncate_index <= be_ftq_redirect.ftq_index;
      expected_start_pc <= entry_block[be_ftq_redirect.ftq_index].start_pc;
      expected_end_pc   <= be_ftq_redirect.pc +
          (be_ftq_redirect.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4));
      expected_next_pc <= be_ftq_redirect.target;
      expected_taken <= be_ftq_redirect.taken;
      expected_cfi <= be_ftq_redirect.cfi;
    end else begin
      truncate_index    <= deliver_ftq_redirect.ftq_index;
      expected_start_pc <= entry_block[deliver_ftq_redirect.ftq_index].start_pc;
      expected_end_pc   <= deliver_ftq_redirect.pc;
      expected_next_pc  <= deliver_ftq_redirect.target;
      expected_taken    <= deliver_ftq_redirect.target != deliver_ftq_redirect.pc;
      expected_cfi      <= CFI_NONE;
    end
  end

  ftq_block_t written_entry;
  ftq_block_t truncated_entry;

  assign written_entry   = entry_block[write_index];
  assign truncated_entry = entry_block[truncate_index];

  write_stored :
  assert property (write_seen |-> written_entry == write_block);

  truncate_keeps_start :
  assert property (truncate_seen |-> truncated_entry.start_pc == expected_start_pc);

  truncate_sets_end :
  assert property (truncate_seen |->
                   truncated_entry.end_pc == expected_end_pc &&
                   truncated_entry.next_pc == expected_next_pc);

  truncate_sets_kind :
  assert property (truncate_seen |-> (truncated_entry.end_kind == END_TAKEN) == expected_taken);

  mispredict_sets_cfi :
  assert property (truncate_backend_seen |-> truncated_entry.end_cfi == expected_cfi);

  // Cover full, wrap and same-cycle cases
  full_seen :
  cover property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready);

  wrap_seen :
  cover property (enqueue_ptr[FTQ_INDEX_WIDTH] != commit_ptr[FTQ_INDEX_WIDTH] && routed_count != 0);

  both_redirects :
  cover property (be_ftq_redirect_valid && deliver_ftq_redirect_valid);

  commit_with_mispredict :
  cover property (be_ftq_commit_valid && backend_truncate);

endmodule
