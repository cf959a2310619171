// BIST scheduler checker

module kh_bist_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                   safety_bist_safe_state,
    input logic                                   safety_bist_new_pass,
    input retire_mask_t                           safety_bist_retired_ways,
    input logic                                   safety_bist_retire_refused,
    input array_maint_t   [           ARRAYS-1:0] bist_safety_maint,
    input array_report_t  [           ARRAYS-1:0] safety_bist_report,
    input logic                                   bist_safety_slice_valid,
    input array_id_e                              bist_safety_slice_array,
    input maint_offline_t                         bist_safety_slice,
    input logic                                   safety_bist_slice_clear,
    input logic                                   bist_safety_hold_p0,
    input logic                                   bist_safety_init_done,
    input logic                                   bist_safety_running,
    input logic                                   bist_safety_transient_valid,
    input logic                                   bist_safety_fault_valid,
    input bist_fault_t                            bist_safety_fault,
    input logic                                   bist_safety_fault_retire,
    input retire_mask_t                           bist_safety_fault_way,
    input logic                                   bist_safety_late_valid,
    input logic                                   bist_safety_pass_start,
    input logic                                   bist_safety_pass_end,
    input logic           [SLICE_INDEX_WIDTH-1:0] bist_safety_slice_index,

    // Run
    input logic                                      forced,
    input logic                                      operation_taken,
    input maint_request_t                            run_request,
    input logic           [SLICE_INTERVAL_WIDTH-1:0] slot_left_q,
    input logic                                      rerun_pending_q
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Arrays with a request or offline rows in this cycle
  logic [ARRAYS-1:0] offered;
  logic [ARRAYS-1:0] offline;
  logic [ARRAYS-1:0] forcible;

  always_comb begin
    for (int unsigned array = 0; array < ARRAYS; array++) begin
      offered[array]  = bist_safety_maint[array].request_valid;
      offline[array]  = bist_safety_maint[array].offline.valid;
      forcible[array] = array inside {[ARRAY_BTB : ARRAY_ITC]};
    end
  end

  logic read_taken;

  assign read_taken = operation_taken && run_request.op == MAINT_READ;

  // Check reset and unknowns
  sweep_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !bist_safety_init_done &&
                   !bist_safety_running && !bist_safety_slice_valid);

  outputs_known :
  assert property (!$isunknown(
      {
        offered,
        offline,
        bist_safety_slice_valid,
        bist_safety_hold_p0,
        bist_safety_init_done,
        bist_safety_running,
        bist_safety_transient_valid,
        bist_safety_fault_valid,
        bist_safety_fault_retire,
        bist_safety_late_valid,
        bist_safety_pass_start,
        bist_safety_pass_end
      }
  ));

  inputs_known :
  assert property (!$isunknown(
      {
        safety_bist_safe_state,
        safety_bist_new_pass,
        safety_bist_slice_clear,
        safety_bist_retire_refused
      }
  ));

  // Check the init sweep
  init_done_stays :
  assert property (bist_safety_init_done |=> bist_safety_init_done);

  sweep_requests :
  assert property (!bist_safety_init_done |->
                   !bist_safety_slice_valid && (offered & ~forcible) == '0);

  for (genvar array = 0; array < ARRAYS; array++) begin : g_array
    sweep_invalidates :
    assert property (!bist_safety_init_done && offered[array] |->
                     bist_safety_maint[array].request.op == MAINT_INVALIDATE &&
                     bist_safety_maint[array].request.forced &&
                     bist_safety_maint[array].request.all_banks);

    // Check that a run's requests go to its own offline slice
    run_request_offline :
    assert property (bist_safety_init_done && offered[array] |->
                     offline[array] && bist_safety_slice_array == array_id_e'(array) &&
                     !bist_safety_maint[array].request.all_banks &&
                     bist_safety_maint[array].request.bank == bist_safety_slice.bank &&
                     bist_safety_maint[array].request.row[MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH]
                     == bist_safety_slice.slice);

    offline_is_slice :
    assert property (offline[array] |-> bist_safety_slice_array == array_id_e'(array) &&
                     bist_safety_maint[array].offline.bank == bist_safety_slice.bank &&
                     bist_safety_maint[array].offline.slice == bist_safety_slice.slice);

    forced_only_prediction_rams :
    assert property (bist_safety_init_done && offered[array] &&
                     bist_safety_maint[array].request.forced |->
                     forcible[array] && !safety_bist_safe_state);
  end

  one_array_offline :
  assert property ($onehot0(offline) && (!bist_safety_init_done || $onehot0(offered)));

  running_is_offline :
  assert property (bist_safety_running == (offline != '0));

  // Check the start and the end of a run
  offline_after_clear :
  assert property ($rose(
      bist_safety_running
  ) |-> $past(
      safety_bist_slice_clear
  ) && $past(
      bist_safety_slice_valid
  ));

  slice_stable :
  assert property (bist_safety_slice_valid && $past(
      bist_safety_slice_valid
  ) |-> $stable(
      bist_safety_slice_array
  ) && $stable(
      bist_safety_slice
  ));

  read_response_inside_run :
  assert property (disable iff (!rst_n || safety_bist_new_pass) read_taken |=>
                   bist_safety_running ##1 bist_safety_running);

  no_operation_at_new_pass :
  assert property (safety_bist_new_pass && bist_safety_init_done |-> offered == '0);

  hold_with_forced_request :
  assert property (bist_safety_hold_p0 == (forced && (offered != '0) && bist_safety_init_done));

  forced_to_the_end :
  assert property (forced && bist_safety_running |=> forced || !bist_safety_running);

  // Check the outcomes
  retire_is_fault :
  assert property (bist_safety_fault_retire |-> bist_safety_fault_valid && $onehot(
      bist_safety_fault_way
  ) && (bist_safety_fault_way & safety_bist_retired_ways) == '0 &&
      bist_safety_fault.array == ARRAY_BTB);

  refused_with_retire :
  assert property (safety_bist_retire_refused |-> bist_safety_fault_retire);

  // Check that the refusal is taken before the next run starts
  no_start_while_retire_shown :
  assert property (bist_safety_fault_retire |=> !bist_safety_slice_valid);

  accepted_retire_reruns :
  assert property (bist_safety_fault_retire && !safety_bist_retire_refused |=> rerun_pending_q);

  refused_retire_moves_on :
  assert property (bist_safety_fault_retire && safety_bist_retire_refused |=> !rerun_pending_q);

  outcomes_after_run :
  assert property (bist_safety_transient_valid || bist_safety_fault_valid ||
                   bist_safety_late_valid || bist_safety_pass_end |->
                   !bist_safety_running);

  slice_index_in_order :
  assert property (bist_safety_slice_index < SLICE_INDEX_WIDTH'(SLICES));

  pass_start_at_slice_0 :
  assert property (bist_safety_pass_start |-> bist_safety_slice_index == '0);

  pass_end_at_last_slice :
  assert property (bist_safety_pass_end |-> bist_safety_slice_index ==
                   SLICE_INDEX_WIDTH'(SLICES - 1));

  // Cover the run outcomes
  forced_run_seen :
  cover property (bist_safety_hold_p0);

  late_run_seen :
  cover property (bist_safety_late_valid);

  transient_seen :
  cover property (bist_safety_transient_valid);

  retirement_seen :
  cover property (bist_safety_fault_retire);

  refused_retirement_seen :
  cover property (bist_safety_fault_retire && safety_bist_retire_refused);

  transient_with_retirement_seen :
  cover property (bist_safety_fault_retire && bist_safety_transient_valid);

  fatal_fault_seen :
  cover property (bist_safety_fault_valid && !bist_safety_fault_retire);

  pass_end_seen :
  cover property (bist_safety_pass_end);

  new_pass_in_run_seen :
  cover property (safety_bist_new_pass && bist_safety_running);

  slot_end_in_run_seen :
  cover property (bist_safety_running && slot_left_q == '0 && !safety_bist_safe_state);

endmodule
