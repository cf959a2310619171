// Fetch target queue

module kh_ftq
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Back end
    input logic                                    be_ftq_redirect_valid,
    input backend_redirect_t                       be_ftq_redirect,
    input logic                                    be_ftq_commit_valid,
    input logic              [FTQ_INDEX_WIDTH-1:0] be_ftq_commit_index,

    // Decoder redirect
    input logic              deliver_ftq_redirect_valid,
    input decoder_redirect_t deliver_ftq_redirect,

    // Prediction pipeline
    input  logic         bpu_ftq_write_valid_p3,
    input  ftq_block_t   bpu_ftq_block_p3,
    output logic         ftq_bpu_ready,
    output logic         ftq_bpu_restart_valid,
    output bpu_restart_t ftq_bpu_restart,

    // Router
    output logic                             ftq_fetch_valid,
    output ftq_block_t                       ftq_fetch_block,
    output logic       [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index,
    input  logic                             fetch_ftq_ready,

    // Squash broadcast
    output squash_t ftq_squash
);

  // Pointers carry a wrap bit above the index
  localparam int unsigned POINTER_WIDTH = FTQ_INDEX_WIDTH + 1;

  // One entry stays free for the first safe-state block
  localparam logic [POINTER_WIDTH-1:0] PREDICTION_LIMIT = POINTER_WIDTH'(FTQ_DEPTH - 1);

  // Record a back-end mispredict for training
  typedef struct packed {
    logic                            valid;
    logic [BLOCK_HALFWORD_WIDTH-1:0] offset;
    cfi_kind_e                       cfi;
    logic                            taken;
  } outcome_t;

  logic       [  POINTER_WIDTH-1:0] enqueue_ptr;
  logic       [  POINTER_WIDTH-1:0] route_ptr;
  logic       [  POINTER_WIDTH-1:0] commit_ptr;
  logic       [FTQ_INDEX_WIDTH-1:0] enqueue_index;
  logic       [FTQ_INDEX_WIDTH-1:0] route_index;
  logic       [FTQ_INDEX_WIDTH-1:0] commit_index;
  logic       [  POINTER_WIDTH-1:0] occupied_count;
  logic       [  POINTER_WIDTH-1:0] routed_count;

  ftq_block_t                       entry_block    [FTQ_DEPTH];

  // Kept for predictor training, which has no reader yet
  /* verilator lint_off UNUSEDSIGNAL */
  outcome_t                         entry_outcome  [FTQ_DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  assign enqueue_index  = enqueue_ptr[FTQ_INDEX_WIDTH-1:0];
  assign route_index    = route_ptr[FTQ_INDEX_WIDTH-1:0];
  assign commit_index   = commit_ptr[FTQ_INDEX_WIDTH-1:0];
  assign occupied_count = enqueue_ptr - commit_ptr;
  assign routed_count   = route_ptr - commit_ptr;

  // Broadcast the squash and restart, back end first
  logic squash_valid;

  assign squash_valid = be_ftq_redirect_valid || deliver_ftq_redirect_valid;

  assign ftq_squash.valid = squash_valid;
  assign ftq_squash.from_backend = be_ftq_redirect_valid;
  assign ftq_squash.target       = be_ftq_redirect_valid ? be_ftq_redirect.target
                                                         : deliver_ftq_redirect.target;

  always_comb begin
    ftq_bpu_restart_valid = squash_valid;
    ftq_bpu_restart.pc = ftq_squash.target;
    if (be_ftq_redirect_valid) begin
      ftq_bpu_restart.retry        = 1'b0;
      ftq_bpu_restart.sequential   = 1'b0;
      ftq_bpu_restart.target_fault = be_ftq_redirect.target_fault;
    end else begin
      ftq_bpu_restart.retry        = deliver_ftq_redirect.retry;
      ftq_bpu_restart.sequential   = deliver_ftq_redirect_valid;
      ftq_bpu_restart.target_fault = TARGET_FAULT_NONE;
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
  assign truncate = truncate_backend || (!be_ftq_redirect_valid && deliver_ftq_redirect_valid);
  assign truncate_index = be_ftq_redirect_valid ? be_ftq_redirect.ftq_index
                                                : deliver_ftq_redirect.ftq_index;
  assign truncate_pc = be_ftq_redirect_valid ? be_ftq_redirect.pc : deliver_ftq_redirect.pc;
  assign truncate_offset = truncate_index - commit_index;
  assign truncate_ptr = commit_ptr + POINTER_WIDTH'(truncate_offset) + 1'b1;

  // Drop both handshakes in a squash cycle
  logic write_fire;
  logic pop_fire;

  assign ftq_bpu_ready = occupied_count < PREDICTION_LIMIT;
  assign write_fire    = bpu_ftq_write_valid_p3 && ftq_bpu_ready && !squash_valid;

  assign ftq_fetch_valid = route_ptr != enqueue_ptr;
  assign ftq_fetch_index = route_index;
  assign ftq_fetch_block = entry_block[route_index];
  assign pop_fire = ftq_fetch_valid && fetch_ftq_ready && !squash_valid;

  // Accept a commit only inside the routed range and not past a truncation
  logic [FTQ_INDEX_WIDTH-1:0] commit_offset;
  logic                       commit_accept;

  assign commit_offset = be_ftq_commit_index - commit_index;
  assign commit_accept = be_ftq_commit_valid && POINTER_WIDTH'(commit_offset) < routed_count &&
      (!truncate || commit_offset <= truncate_offset);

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
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_ptr <= '0;
      route_ptr   <= '0;
      commit_ptr  <= '0;
    end else begin
      enqueue_ptr <= enqueue_ptr_next;
      route_ptr   <= route_ptr_next;
      commit_ptr  <= commit_ptr_next;
    end
  end

  // Read the entry to truncate
  ftq_block_t                            kept_block;
  logic       [BLOCK_HALFWORD_WIDTH-1:0] truncate_halfword;

  assign kept_block = entry_block[truncate_index];
  assign truncate_halfword = {
    truncate_pc[WINDOW_OFFSET_WIDTH] ^ kept_block.start_pc[WINDOW_OFFSET_WIDTH],
    truncate_pc[WINDOW_OFFSET_WIDTH-1:1]
  };

  // End the block after X for the back end, before X for the decoder
  logic      [PC_WIDTH-1:0] truncate_end_pc;
  logic                     truncate_taken;
  cfi_kind_e                truncate_cfi;
  logic                     truncate_at_window_end;

  always_comb begin
    if (be_ftq_redirect_valid) begin
      truncate_end_pc = be_ftq_redirect.pc + (be_ftq_redirect.compressed ? PC_WIDTH'(2)
                                                                         : PC_WIDTH'(4));
      truncate_taken = be_ftq_redirect.taken;
      truncate_cfi = be_ftq_redirect.cfi;
    end else begin
      truncate_end_pc = deliver_ftq_redirect.pc;
      truncate_taken  = deliver_ftq_redirect.target != deliver_ftq_redirect.pc;
      truncate_cfi    = CFI_NONE;
    end
  end

  // The end lies at most 32 bytes past the start, so a zero offset in the next window is its end
  assign truncate_at_window_end =
      truncate_end_pc[WINDOW_OFFSET_WIDTH-1:0] == '0 &&
      truncate_end_pc[WINDOW_OFFSET_WIDTH] != kept_block.start_pc[WINDOW_OFFSET_WIDTH];

  // Rebuild the kept entry
  ftq_block_t truncated_block;
  outcome_t   truncate_outcome;

  always_comb begin
    truncated_block         = kept_block;
    truncated_block.end_pc  = truncate_end_pc;
    truncated_block.end_cfi = truncate_cfi;
    truncated_block.next_pc = ftq_squash.target;
    if (truncate_taken) begin
      truncated_block.end_kind = END_TAKEN;
    end else if (truncate_at_window_end) begin
      truncated_block.end_kind = END_WINDOW;
    end else begin
      truncated_block.end_kind = END_SECOND_BRANCH;
    end

    // Drop the slots past the new end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (kept_block.branch_offset[slot] > truncate_halfword ||
          (kept_block.branch_offset[slot] == truncate_halfword && !truncate_backend)) begin
        truncated_block.branch_valid[slot] = 1'b0;
      end
      if (kept_block.branch_offset[slot] == truncate_halfword && truncate_backend) begin
        truncated_block.branch_taken[slot] = be_ftq_redirect.taken;
      end
    end

    truncate_outcome.valid  = 1'b1;
    truncate_outcome.offset = truncate_halfword;
    truncate_outcome.cfi    = be_ftq_redirect.cfi;
    truncate_outcome.taken  = be_ftq_redirect.taken;
  end

  // Write or truncate the entries
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      if (write_fire && enqueue_index == FTQ_INDEX_WIDTH'(entry)) begin
        entry_block[entry]   <= bpu_ftq_block_p3;
        entry_outcome[entry] <= '0;
      end else if (truncate && truncate_index == FTQ_INDEX_WIDTH'(entry)) begin
        entry_block[entry] <= truncated_block;
        if (truncate_backend) begin
          entry_outcome[entry] <= truncate_outcome;
        end
      end
    end
  end

  // Only the micro-op cache uses the flush flag
  logic unused_cache_flush;

  assign unused_cache_flush = be_ftq_redirect.cache_flush;

endmodule
