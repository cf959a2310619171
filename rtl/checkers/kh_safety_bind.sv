// Safety controller checker bindings

bind kh_safety kh_safety_checker u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ifu_sm_fault_valid       (ifu_sm_fault_valid),
    .sm_ifu_fault_ready       (sm_ifu_fault_ready),
    .ifu_sm_fault             (ifu_sm_fault),
    .ifu_sm_safe_state        (ifu_sm_safe_state),
    .safety_array_maint       (safety_array_maint),
    .array_safety_report      (array_safety_report),
    .safety_bpu_enable        (safety_bpu_enable),
    .safety_bpu_hold_p0       (safety_bpu_hold_p0),
    .safety_ucache_enable     (safety_ucache_enable),
    .safety_ucache_flush_valid(safety_ucache_flush_valid),
    .safety_safe_state        (safety_safe_state),
    .safety_ftq_restart_valid (safety_ftq_restart_valid),
    .pin_request              (pin_request),
    .bist_init_done           (bist_init_done),
    .predict_enable           (control.predict_enable),
    .bist_maint               (bist_maint),
    .bist_report              (bist_report),
    .scrub_offer              (scrub_offer),
    .new_pass_q               (new_pass_q),
    .cause_any                (cause_any),
    .clean_pass_q             (clean_pass_q),
    .reenable_q               (reenable_q)
);

bind kh_safety_scrub kh_safety_scrub_checker #(
    .TWO_SETS(TWO_SETS)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .scrub_taken         (scrub_taken),
    .scrub_bank          (head_request.bank),
    .scrub_response_valid(scrub_response_valid),
    .scrub_response      (scrub_response),
    .head_valid          (head_valid),
    .valid_q             (valid_q),
    .row_push            (row_push),
    .row_reported        (row_reported),
    .row_pending         (row_pending),
    .row_offline         (row_offline)
);
