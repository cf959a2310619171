// FTQ ownership and repair checker binding

bind kh_ftq kh_ftq_owner_checker u_owner_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .safety_ftq_restart_valid  (safety_ftq_restart_valid),
    .deliver_ftq_resume        (deliver_ftq_resume),
    .be_ftq_redirect_valid     (be_ftq_redirect_valid),
    .be_ftq_redirect           (be_ftq_redirect),
    .deliver_ftq_redirect_valid(deliver_ftq_redirect_valid),
    .deliver_ftq_redirect      (deliver_ftq_redirect),
    .bpu_ftq_meta_p3           (bpu_ftq_meta_p3),
    .repair_next               (repair_next),
    .ftq_squash                (ftq_squash),
    .ftq_bpu_restart_valid     (ftq_bpu_restart_valid),
    .restart_next              (restart_next),
    .ftq_fetch_queue_valid     (ftq_fetch_queue_valid),
    .ftq_fetch_index           (ftq_fetch_index),
    .enqueue_ptr               (enqueue_ptr),
    .route_ptr                 (route_ptr),
    .commit_ptr                (commit_ptr),
    .train_ptr                 (train_ptr),
    .write_fire                (write_fire),
    .entry_ghist               (entry_ghist),
    .entry_ras                 (entry_ras),
    .repair_shift              (u_repair.repair_shift),
    .source_call               (source_call)
);
