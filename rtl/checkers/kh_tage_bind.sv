// Direction table checker binding

bind kh_tage kh_tage_checker u_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .bpu_tage_lookup_valid_p0     (bpu_tage_lookup_valid_p0),
    .bpu_tage_lookup_pc_p0        (bpu_tage_lookup_pc_p0),
    .bpu_tage_lookup_ghist_p0     (bpu_tage_lookup_ghist_p0),
    .bpu_tage_hold_p1             (bpu_tage_hold_p1),
    .bpu_tage_advance_p1          (bpu_tage_advance_p1),
    .tage_bpu_bimodal_p1          (tage_bpu_bimodal_p1),
    .tage_bpu_direction_p2        (tage_bpu_direction_p2),
    .tage_bpu_slots_p2            (tage_bpu_slots_p2),
    .bpu_tage_bimodal_update_valid(bpu_tage_bimodal_update_valid),
    .bpu_tage_bimodal_update      (bpu_tage_bimodal_update),
    .tage_bpu_bimodal_update_ready(tage_bpu_bimodal_update_ready),
    .bpu_tage_tagged_update_valid (bpu_tage_tagged_update_valid),
    .bpu_tage_tagged_update       (bpu_tage_tagged_update),
    .tage_bpu_tagged_update_ready (tage_bpu_tagged_update_ready),
    .safety_tage_maint            (safety_tage_maint),
    .tage_safety_report           (tage_safety_report),
    .lookup_valid_p1              (lookup_valid_p1),
    .bimodal_ram_write_enable     (bimodal_ram_write_enable)
);
