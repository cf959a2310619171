// Safety controller checker

module kh_safety_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                       ifu_sm_fault_valid,
    input logic                       sm_ifu_fault_ready,
    input fault_event_t               ifu_sm_fault,
    input logic                       ifu_sm_safe_state,
    input array_maint_t  [ARRAYS-1:0] safety_array_maint,
    input array_report_t [ARRAYS-1:0] array_safety_report,
    input logic                       safety_bpu_enable,
    input logic                       safety_bpu_hold_p0,
    input logic                       safety_ucache_enable,
    input logic                       safety_ucache_flush_valid,
    input logic                       safety_safe_state,
    input logic                       safety_ftq_restart_valid,
    input logic                       pin_request,
    input logic                       bist_init_done,
    input logic                       predict_enable,

    // Internal state
    input array_maint_t  [ARRAYS-1:0] bist_maint,
    input array_report_t [ARRAYS-1:0] bist_report,
    input logic          [ARRAYS-1:0] scrub_offer,
    input logic                       new_pass_q,
    input logic                       cause_any,
    input logic                       clean_pass_q,
    input logic                       reenable_q
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Known values after reset
  outputs_known :
  assert property (!$isunknown(
      {
        ifu_sm_fault_valid,
        ifu_sm_safe_state,
        safety_bpu_enable,
        safety_bpu_hold_p0,
        safety_ucache_enable,
        safety_ucache_flush_valid,
        safety_safe_state,
        safety_ftq_restart_valid
      }
  ));

  fault_known :
  assert property (ifu_sm_fault_valid |-> !$isunknown(ifu_sm_fault));

  // An event stays unchanged until the safety manager takes it
  fault_held :
  assert property (ifu_sm_fault_valid && !sm_ifu_fault_ready |=>
                   ifu_sm_fault_valid && $stable(ifu_sm_fault));

  // The two safe-state levels agree, and the modes follow safe state
  safe_levels_agree :
  assert property (ifu_sm_safe_state == safety_safe_state);

  modes_off_in_safe_state :
  assert property (safety_safe_state |-> !safety_bpu_enable && !safety_ucache_enable);

  // The prediction enable, a flop of its own, shows the AND of its terms in every cycle
  bpu_enable_of_terms :
  assert property (safety_bpu_enable == (!safety_safe_state && bist_init_done && predict_enable));

  // Entry only for a cause, exit only after a clean pass and a re-enable with the pin low
  entry_has_cause :
  assert property ($rose(safety_safe_state) |-> $past(cause_any));

  exit_allowed :
  assert property ($fell(safety_safe_state) |->
                   $past(clean_pass_q && reenable_q && !pin_request));

  // Restart, new pass and flush come only with a change of mode
  restart_at_change :
  assert property (safety_ftq_restart_valid |-> safety_safe_state != $past(safety_safe_state));

  new_pass_at_entry :
  assert property (new_pass_q |-> $rose(safety_safe_state));

  flush_at_exit :
  assert property (safety_ucache_flush_valid |-> $fell(safety_safe_state));

  // Requests to the arrays
  for (genvar a = 0; a < ARRAYS; a++) begin : g_array
    array_maint_t  maint;
    array_report_t report;

    assign maint  = safety_array_maint[a];
    assign report = array_safety_report[a];

    request_known :
    assert property (!$isunknown(maint.request_valid) &&
                     (!maint.request_valid || !$isunknown(maint.request)));

    offline_from_bist :
    assert property (maint.offline == bist_maint[a].offline);

    // A forced request of BIST always wins
    forced_wins :
    assert property (bist_maint[a].request_valid && bist_maint[a].request.forced |->
                     maint.request_valid && maint.request == bist_maint[a].request);

    // Scrubs are never forced, never meet the offline rows and reach only the queued arrays
    if (a >= int'(ARRAY_BTB) && a <= int'(ARRAY_ITC)) begin : g_scrub
      scrub_request :
      assert property (scrub_offer[a] |->
                       maint.request_valid && maint.request.op == MAINT_SCRUB &&
                       !maint.request.forced &&
                       !(maint.offline.valid && maint.offline.bank == maint.request.bank &&
                         maint.offline.slice ==
                         maint.request.row[MAINT_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH]));
    end else begin : g_no_scrub
      no_scrub_request :
      assert property (!scrub_offer[a]);
    end

    // BIST sees ready only for its own request, and no scrub response
    bist_ready_gated :
    assert property (bist_report[a].request_ready |-> !scrub_offer[a]);

    bist_response_routed :
    assert property (bist_report[a].response_valid |-> report.response.op != MAINT_SCRUB);

    // The arrays of the prediction pipeline meet a forced request only while P0 holds or
    // prediction is off
    if (a < int'(BPU_ARRAYS)) begin : g_bpu
      forced_with_hold :
      assert property (maint.request_valid && maint.request.forced |->
                       safety_bpu_hold_p0 || !safety_bpu_enable);
    end

    // Reports: corrected units only from the BTB, and no unit both corrected and detected
    report_units :
    assert property (report.error.valid |->
                     (a == int'(ARRAY_BTB) || report.error.corrected == '0) &&
                     (report.error.corrected & report.error.detected) == '0);

    scrub_taken_seen :
    cover property (scrub_offer[a] && report.request_ready);
  end

  // Cover the safe-state sequence and the event handshake
  entry_seen :
  cover property ($rose(safety_safe_state));

  exit_seen :
  cover property ($fell(safety_safe_state));

  entry_without_restart_seen :
  cover property ($rose(safety_safe_state) && !safety_ftq_restart_valid);

  event_stalled_seen :
  cover property (ifu_sm_fault_valid && !sm_ifu_fault_ready);

endmodule
