// Main BTB checker binding

bind kh_btb kh_btb_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bpu_btb_lookup_valid_p0(bpu_btb_lookup_valid_p0),
    .bpu_btb_lookup_pc_p0   (bpu_btb_lookup_pc_p0),
    .bpu_btb_hold_p1        (bpu_btb_hold_p1),
    .btb_bpu_ways_p1        (btb_bpu_ways_p1),
    .bpu_btb_update_valid   (bpu_btb_update_valid),
    .bpu_btb_update         (bpu_btb_update),
    .btb_bpu_update_ready   (btb_bpu_update_ready),
    .reuse_valid_q          (reuse_valid_q),
    .reuse_set_q            (reuse_set_q),
    .lookup_set_p0          (lookup_set_p0),
    .reuse_p0               (reuse_p0),
    .read_bank_p1           (read_bank_p1),
    .bank_read_p0           (bank_read_p0),
    .bank_write             (bank_write)
);
