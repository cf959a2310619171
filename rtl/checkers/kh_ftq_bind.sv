// Fetch target queue checker binding

bind kh_ftq kh_ftq_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .be_ftq_redirect_valid     (be_ftq_redirect_valid),
    .be_ftq_redirect           (be_ftq_redirect),
    .be_ftq_commit_valid       (be_ftq_commit_valid),
    .be_ftq_commit_index       (be_ftq_commit_index),
    .deliver_ftq_redirect_valid(deliver_ftq_redirect_valid),
    .deliver_ftq_redirect      (deliver_ftq_redirect),
    .bpu_ftq_write_valid_p3    (bpu_ftq_write_valid_p3),
    .bpu_ftq_block_p3          (bpu_ftq_block_p3),
    .ftq_bpu_ready             (ftq_bpu_ready),
    .ftq_bpu_restart_valid     (ftq_bpu_restart_valid),
    .ftq_bpu_restart           (ftq_bpu_restart),
    .ftq_fetch_valid           (ftq_fetch_valid),
    .ftq_fetch_block           (ftq_fetch_block),
    .ftq_fetch_index           (ftq_fetch_index),
    .fetch_ftq_ready           (fetch_ftq_ready),
    .ftq_squash                (ftq_squash),
    .enqueue_ptr               (enqueue_ptr),
    .route_ptr                 (route_ptr),
    .commit_ptr                (commit_ptr),
    .entry_block               (entry_block)
);
