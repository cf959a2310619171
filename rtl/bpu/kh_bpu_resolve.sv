// Final block and overrides of P2

module kh_bpu_resolve
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    // Block in P2
    input logic                              bpu_resolve_valid_p2,
    input logic                              bpu_resolve_predict_p2,
    input logic                              bpu_resolve_sequential_p2,
    input logic                              bpu_resolve_marked_p2,
    input logic          [     PC_WIDTH-1:0] bpu_resolve_pc_p2,
    input logic          [     PC_WIDTH-1:0] bpu_resolve_window_end_p2,
    input logic                              bpu_resolve_retry_p2,
    input target_fault_e                     bpu_resolve_target_fault_p2,
    input logic          [BTB_READ_WAYS-1:0] bpu_resolve_error_ways_p2,
    input logic          [BTB_READ_WAYS-1:0] bpu_resolve_ignore_ways_p2,

    // Candidates of P1 and the directions that P0 followed
    input bpu_candidate_t                    bpu_resolve_first_branch_p2,
    input bpu_candidate_t                    bpu_resolve_second_branch_p2,
    input bpu_candidate_t                    bpu_resolve_transfer_p2,
    input logic           [BRANCH_SLOTS-1:0] bpu_resolve_bimodal_taken_p2,
    input logic           [BRANCH_SLOTS-1:0] bpu_resolve_followed_p2,

    // Predictor results in P2
    input logic [BRANCH_SLOTS-1:0] bpu_resolve_taken_p2,
    input logic                    bpu_resolve_return_valid_p2,
    input logic [TARGET_WIDTH-1:0] bpu_resolve_return_address_p2,
    input logic                    bpu_resolve_indirect_hit_p2,
    input logic [    PC_WIDTH-1:0] bpu_resolve_indirect_target_p2,

    // Decisions and the final block
    output logic        resolve_bpu_cancel_p2,
    output logic        resolve_bpu_override_p2,
    output logic        resolve_bpu_fallback_p2,
    output logic        resolve_bpu_tagged_differs_p2,
    output bpu_formed_t resolve_bpu_formed_p2
);

  bpu_candidate_t                     first_branch_p2;
  bpu_candidate_t                     second_branch_p2;
  bpu_candidate_t                     transfer_p2;
  logic                               first_taken_p2;
  logic                               second_taken_p2;
  logic           [BTB_READ_WAYS-1:0] error_ways_p2;
  logic                               cancel_p2;
  logic                               btb_fallback_p2;

  assign first_branch_p2  = bpu_resolve_first_branch_p2;
  assign second_branch_p2 = bpu_resolve_second_branch_p2;
  assign transfer_p2      = bpu_resolve_transfer_p2;
  assign first_taken_p2   = bpu_resolve_taken_p2[0];
  assign second_taken_p2  = bpu_resolve_taken_p2[1];
  assign error_ways_p2    = bpu_resolve_error_ways_p2;

  // Replace the transfer target by the return stack or the ITC
  logic                          use_return_p2;
  logic                          use_indirect_p2;
  logic           [PC_WIDTH-1:0] transfer_target_p2;
  bpu_candidate_t                transfer_final_p2;

  assign use_return_p2 = transfer_p2.cfi == CFI_RETURN && bpu_resolve_return_valid_p2;
  assign use_indirect_p2 = transfer_p2.cfi inside {CFI_INDIRECT, CFI_CALL_INDIRECT} &&
      bpu_resolve_indirect_hit_p2;

  always_comb begin
    transfer_target_p2 = transfer_p2.target;
    if (use_return_p2) begin
      transfer_target_p2 = {bpu_resolve_return_address_p2, 1'b0};
    end else if (use_indirect_p2) begin
      transfer_target_p2 = bpu_resolve_indirect_target_p2;
    end
    transfer_final_p2        = transfer_p2;
    transfer_final_p2.target = transfer_target_p2;
  end

  // Override only on what P2 changes against the directions that P0 followed: the bimodal ones,
  // or the guess's when P1 left the direction to P2
  logic transfer_ends_p2;
  logic direction_changed_p2;
  logic target_changed_p2;

  assign transfer_ends_p2 = transfer_p2.valid && transfer_p2.fits &&
      !(first_branch_p2.valid && first_taken_p2) && !second_branch_p2.valid;
  assign direction_changed_p2 =
      (first_branch_p2.valid && first_taken_p2 != bpu_resolve_followed_p2[0]) ||
      (second_branch_p2.valid && second_branch_p2.fits && !first_taken_p2 &&
       second_taken_p2 != bpu_resolve_followed_p2[1]);
  assign resolve_bpu_tagged_differs_p2 =
      (first_branch_p2.valid && first_taken_p2 != bpu_resolve_bimodal_taken_p2[0]) ||
      (second_branch_p2.valid && second_branch_p2.fits && !first_taken_p2 &&
       second_taken_p2 != bpu_resolve_bimodal_taken_p2[1]);
  assign target_changed_p2 = transfer_ends_p2 && transfer_target_p2 != transfer_p2.target;

  // Cancel a block whose lookup read a way in error, unless it is already a replay. A replay that
  // meets an error in a way it did not mask takes the whole BTB as a miss.
  assign cancel_p2 = bpu_resolve_valid_p2 && bpu_resolve_predict_p2 && !bpu_resolve_marked_p2 &&
      error_ways_p2 != '0;
  assign btb_fallback_p2 = bpu_resolve_marked_p2 &&
      (error_ways_p2 & ~bpu_resolve_ignore_ways_p2) != '0;

  assign resolve_bpu_cancel_p2 = cancel_p2;
  assign resolve_bpu_fallback_p2 = btb_fallback_p2;
  assign resolve_bpu_override_p2 = bpu_resolve_valid_p2 && !bpu_resolve_sequential_p2 &&
      !cancel_p2 && (btb_fallback_p2 || direction_changed_p2 || target_changed_p2);

  // Form the final block, or the window-end block after a BTB error
  bpu_candidate_t no_candidate;

  assign no_candidate = '0;

  always_comb begin
    if (btb_fallback_p2) begin
      resolve_bpu_formed_p2 = form_block(
        bpu_resolve_pc_p2,
        bpu_resolve_window_end_p2,
        no_candidate,
        no_candidate,
        no_candidate,
        1'b0,
        1'b0
      );
    end else begin
      resolve_bpu_formed_p2 = form_block(
        bpu_resolve_pc_p2,
        bpu_resolve_window_end_p2,
        first_branch_p2,
        second_branch_p2,
        transfer_final_p2,
        first_taken_p2,
        second_taken_p2
      );
    end
    resolve_bpu_formed_p2.block.retry        = bpu_resolve_retry_p2;
    resolve_bpu_formed_p2.block.target_fault = bpu_resolve_target_fault_p2;
  end

endmodule
