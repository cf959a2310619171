// Return stack checker binding

bind kh_ras kh_ras_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ras_bpu_checkpoint_p2  (ras_bpu_checkpoint_p2),
    .bpu_ras_update_valid_p2(bpu_ras_update_valid_p2),
    .bpu_ras_update_drop_p2 (bpu_ras_update_drop_p2),
    .bpu_ras_push_p2        (bpu_ras_push_p2),
    .bpu_ras_pop_p2         (bpu_ras_pop_p2),
    .bpu_ras_push_address_p2(bpu_ras_push_address_p2),
    .bpu_ras_repair_valid   (bpu_ras_repair_valid),
    .bpu_ras_repair         (bpu_ras_repair),
    .entry_q                (entry_q),
    .pointer_q              (pointer_q),
    .maint_offline          (maint_offline),
    .maint_write            (maint_write),
    .maint_clear            (maint_clear),
    .error_q                (error_q)
);
