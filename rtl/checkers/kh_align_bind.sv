// Instruction aligner checker binding

bind kh_align kh_align_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .joined_squash     (squash),
    .fetch_align_valid (fetch_align_valid),
    .fetch_align_window(fetch_align_window),
    .align_fetch_ready (align_fetch_ready),
    .align_decode_valid(align_decode_valid),
    .align_decode_inst (align_decode_inst),
    .decode_align_ready(decode_align_ready),
    .busy_a0           (busy_a0),
    .held_valid_a0     (held_valid_a0),
    .held_load_a0      (held_load_a0),
    .held_block_last_a0(held_a0.block_last),
    .held_pc_a0        (held_a0.pc)
);
