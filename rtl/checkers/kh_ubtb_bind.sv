// Micro BTB checker binding

bind kh_ubtb kh_ubtb_checker u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bpu_ubtb_lookup_valid_p0(bpu_ubtb_lookup_valid_p0),
    .bpu_ubtb_lookup_pc_p0   (bpu_ubtb_lookup_pc_p0),
    .ubtb_bpu_guess_p0       (ubtb_bpu_guess_p0),
    .bpu_ubtb_write_valid_p3 (bpu_ubtb_write_valid_p3),
    .bpu_ubtb_write_drop_p3  (bpu_ubtb_write_drop_p3),
    .bpu_ubtb_write_p3       (bpu_ubtb_write_p3),
    .entry_q                 (entry_q),
    .tree_q                  (tree_q),
    .write_target_p3         (write_target_p3),
    .write_clear_p3          (write_clear_p3),
    .error_clear_p0          (error_clear_p0),
    .write_entry_p3          (write_entry_p3),
    .maint_offline           (maint_offline),
    .maint_write             (maint_write),
    .maint_clear             (maint_clear),
    .error_q                 (error_q)
);
