// Prediction pipeline checker binding

bind kh_bpu kh_bpu_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .soc_bpu_boot_pc       (soc_bpu_boot_pc),
    .ftq_bpu_restart_valid (ftq_bpu_restart_valid),
    .ftq_bpu_restart       (ftq_bpu_restart),
    .bpu_ftq_write_valid_p3(bpu_ftq_write_valid_p3),
    .bpu_ftq_block_p3      (bpu_ftq_block_p3),
    .ftq_bpu_ready         (ftq_bpu_ready),
    .valid_p0              (valid_p0),
    .pc_p0                 (pc_p0),
    .valid_p1              (valid_p1),
    .valid_p2              (valid_p2),
    .block_p1              (block_p1),
    .block_p2              (block_p2),
    .sequential_p1         (sequential_p1),
    .sequential_p2         (sequential_p2)
);
