// Indirect target cache checker binding

bind kh_itc kh_itc_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bpu_itc_lookup_valid_p0(bpu_itc_lookup_valid_p0),
    .bpu_itc_lookup_pc_p0   (bpu_itc_lookup_pc_p0),
    .bpu_itc_lookup_ghist_p0(bpu_itc_lookup_ghist_p0),
    .bpu_itc_hold_p1        (bpu_itc_hold_p1),
    .bpu_itc_advance_p1     (bpu_itc_advance_p1),
    .itc_bpu_result_p2      (itc_bpu_result_p2),
    .bpu_itc_update_valid   (bpu_itc_update_valid),
    .bpu_itc_update         (bpu_itc_update),
    .itc_bpu_update_ready   (itc_bpu_update_ready),
    .safety_itc_maint       (safety_itc_maint),
    .itc_safety_report      (itc_safety_report),
    .bank_enable            (bank_enable),
    .bank_write             (bank_write)
);
