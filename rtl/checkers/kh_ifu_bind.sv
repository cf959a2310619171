// Top-level checker binding

bind kh_ifu kh_ifu_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ifu_itlb_req_valid  (ifu_itlb_req_valid),
    .itlb_ifu_req_ready  (itlb_ifu_req_ready),
    .ifu_itlb_req_vaddr  (ifu_itlb_req_vaddr),
    .ifu_itlb_req_id     (ifu_itlb_req_id),
    .ifu_l1i_req_valid   (ifu_l1i_req_valid),
    .l1i_ifu_req_ready   (l1i_ifu_req_ready),
    .ifu_l1i_req_paddr   (ifu_l1i_req_paddr),
    .ifu_l1i_req_id      (ifu_l1i_req_id),
    .ifu_l1i_evict_ready (ifu_l1i_evict_ready),
    .ifu_rename_valid    (ifu_rename_valid),
    .ifu_apb_pready      (ifu_apb_pready),
    .ifu_apb_pslverr     (ifu_apb_pslverr),
    .ifu_sm_fault_valid  (ifu_sm_fault_valid),
    .ifu_sm_fault_pending(ifu_sm_fault_pending),
    .ifu_sm_safe_state   (ifu_sm_safe_state)
);
