// FTQ ownership and repair checker

module kh_ftq_owner_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
#(
    localparam int unsigned POINTER_WIDTH = FTQ_INDEX_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                safety_ftq_restart_valid,
    input resume_point_t                       deliver_ftq_resume,
    input logic                                be_ftq_redirect_valid,
    input backend_redirect_t                   be_ftq_redirect,
    input logic                                deliver_ftq_redirect_valid,
    input decoder_redirect_t                   deliver_ftq_redirect,
    input bpu_meta_t                           bpu_ftq_meta_p3,
    input bpu_repair_t                         repair_next,
    input squash_t                             ftq_squash,
    input logic                                ftq_bpu_restart_valid,
    input bpu_restart_t                        restart_next,
    input logic                                ftq_fetch_queue_valid,
    input logic            [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,

    // State
    input logic            [  POINTER_WIDTH-1:0] enqueue_ptr,
    input logic            [  POINTER_WIDTH-1:0] route_ptr,
    input logic            [  POINTER_WIDTH-1:0] commit_ptr,
    input logic            [  POINTER_WIDTH-1:0] train_ptr,
    input logic                                write_fire,
    input ghist_t                              entry_ghist         [FTQ_DEPTH],
    input ras_checkpoint_t                     entry_ras           [FTQ_DEPTH],
    input history_shift_e                      repair_shift,
    input logic                                source_call
);

  typedef logic [POINTER_WIDTH-1:0] pointer_t;

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Distances between the pointers
  pointer_t occupied;
  pointer_t routed;
  pointer_t untrained;
  pointer_t trained_span;
  logic [FTQ_INDEX_WIDTH-1:0] enqueue_index;
  logic [FTQ_INDEX_WIDTH-1:0] train_index;

  assign occupied      = enqueue_ptr - commit_ptr;
  assign routed        = route_ptr - commit_ptr;
  assign untrained     = commit_ptr - train_ptr;
  assign trained_span  = enqueue_ptr - train_ptr;
  assign enqueue_index = enqueue_ptr[FTQ_INDEX_WIDTH-1:0];
  assign train_index   = train_ptr[FTQ_INDEX_WIDTH-1:0];

  // Offset of an index from the commit pointer
  function automatic pointer_t from_commit(logic [FTQ_INDEX_WIDTH-1:0] index);
    return pointer_t'(FTQ_INDEX_WIDTH'(index - commit_ptr[FTQ_INDEX_WIDTH-1:0]));
  endfunction

  // Owners of each entry: the router, the back end, training
  logic [FTQ_DEPTH-1:0] owned_by_router;
  logic [FTQ_DEPTH-1:0] owned_by_backend;
  logic [FTQ_DEPTH-1:0] owned_by_training;
  logic                 owners_exclusive;

  always_comb begin
    owners_exclusive = 1'b1;
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      pointer_t from_train;
      from_train = pointer_t'(FTQ_INDEX_WIDTH'(FTQ_INDEX_WIDTH'(entry) - train_index));
      owned_by_training[entry] = from_train < untrained;
      owned_by_backend[entry] = from_train >= untrained && from_train < untrained + routed;
      owned_by_router[entry] = from_train >= untrained + routed && from_train < trained_span;
      if (int'(owned_by_training[entry]) + int'(owned_by_backend[entry]) +
          int'(owned_by_router[entry]) > 1) begin
        owners_exclusive = 1'b0;
      end
    end
  end

  // Classify the redirect from the ports
  logic     flush;
  logic     truncate;
  logic [FTQ_INDEX_WIDTH-1:0] truncate_index;
  pointer_t truncate_expected;

  assign flush = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_FLUSH;
  assign truncate = (be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_MISPREDICT) ||
      (!be_ftq_redirect_valid && !(safety_ftq_restart_valid && !deliver_ftq_resume.halted) &&
       deliver_ftq_redirect_valid);
  assign truncate_index = be_ftq_redirect_valid ? be_ftq_redirect.ftq_index :
      deliver_ftq_redirect.ftq_index;
  assign truncate_expected = commit_ptr + 1'b1 + from_commit(truncate_index);

  // Keep each entry's checkpoints as written
  ghist_t          [FTQ_DEPTH-1:0] kept_ghist;
  ras_checkpoint_t [FTQ_DEPTH-1:0] kept_ras;
  logic            [FTQ_DEPTH-1:0] kept_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid <= '0;
    end else if (write_fire) begin
      kept_valid[enqueue_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      kept_ghist[enqueue_index] <= bpu_ftq_meta_p3.ghist;
      kept_ras[enqueue_index]   <= bpu_ftq_meta_p3.ras;
    end
  end

  // Keep the pointers in order and every entry with one owner
  ftq_pointers_never_cross :
  assert property (routed <= occupied && occupied <= pointer_t'(FTQ_DEPTH) &&
                   untrained <= trained_span && trained_span <= pointer_t'(FTQ_DEPTH));

  ftq_owned_once :
  assert property (owners_exclusive);

  // Write only a free entry, or the one that training reads in this cycle
  ftq_write_to_free_entry :
  assert property (write_fire |-> !owned_by_backend[enqueue_index] &&
                   !owned_by_router[enqueue_index] &&
                   (!owned_by_training[enqueue_index] || enqueue_index == train_index));

  ftq_route_owned :
  assert property (ftq_fetch_queue_valid |-> owned_by_router[ftq_fetch_index]);

  // Free exactly the entries after the redirecting one, or all of them on a flush
  ftq_redirect_frees_younger :
  assert property (truncate |=> enqueue_ptr == $past(truncate_expected) &&
                   route_ptr == $past(truncate_expected));

  ftq_flush_frees_all :
  assert property (flush |=> commit_ptr == $past(enqueue_ptr) && route_ptr == $past(enqueue_ptr));

  // Squash and restart at the resume PC on a safe-state restart
  squash_t joined_squash;

  assign joined_squash = squash_join(be_ftq_redirect_valid, be_ftq_redirect.target, ftq_squash);

  ftq_restart_squashes :
  assert property (safety_ftq_restart_valid && !deliver_ftq_resume.halted && !be_ftq_redirect_valid
                   |-> joined_squash.valid && !joined_squash.from_backend &&
                   joined_squash.target == deliver_ftq_resume.pc && ftq_bpu_restart_valid &&
                   restart_next.pc == deliver_ftq_resume.pc);

  // Restore the checkpoints of the entry that the redirect names
  for (genvar entry = 0; entry < FTQ_DEPTH; entry++) begin : g_entry
    ftq_checkpoint_kept :
    assert property (kept_valid[entry] |-> entry_ghist[entry] == kept_ghist[entry] &&
                     entry_ras[entry] == kept_ras[entry]);
  end

  ftq_checkpoint_named_entry :
  assert property (truncate && kept_valid[truncate_index] |->
                   repair_next.ghist == ghist_shift(kept_ghist[truncate_index], repair_shift) &&
                   (source_call || repair_next.ras.checkpoint == kept_ras[truncate_index]));

  // Cover a write that meets training's read and a redirect at the oldest routed entry
  write_meets_training_read_seen :
  cover property (write_fire && owned_by_training[enqueue_index]);

  redirect_at_oldest_seen :
  cover property (truncate && from_commit(truncate_index) == '0);

endmodule
