// Register block checker binding

bind kh_regs kh_regs_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_ifu_psel       (apb_ifu_psel),
    .apb_ifu_penable    (apb_ifu_penable),
    .apb_ifu_pwrite     (apb_ifu_pwrite),
    .apb_ifu_paddr      (apb_ifu_paddr),
    .apb_ifu_pwdata     (apb_ifu_pwdata),
    .apb_ifu_pstrb      (apb_ifu_pstrb),
    .ifu_apb_prdata     (ifu_apb_prdata),
    .ifu_apb_pready     (ifu_apb_pready),
    .ifu_apb_pslverr    (ifu_apb_pslverr),
    .regs_safety_control(regs_safety_control),
    .safety_regs_status (safety_regs_status),
    .access             (access),
    .refused            (refused),
    .write_taken        (write_taken),
    .error_status_q     (error_status_q),
    .error_clear        (error_clear),
    .retire_q           (retire_q),
    .bist_fault_valid_q (bist_fault_valid_q),
    .uncorrectable_q    (uncorrectable_q)
);
