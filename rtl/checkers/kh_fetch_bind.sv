// Fetch checker binding

bind kh_fetch kh_fetch_checker #(
    .RESERVED_SLOTS(RESERVED_SLOTS)
) u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ftq_squash                (ftq_squash),
    .ftq_fetch_valid           (ftq_fetch_valid),
    .ftq_fetch_index           (ftq_fetch_index),
    .fetch_ftq_ready           (fetch_ftq_ready),
    .fetch_deliver_token_valid (fetch_deliver_token_valid),
    .fetch_deliver_token       (fetch_deliver_token),
    .deliver_fetch_token_ready (deliver_fetch_token_ready),
    .ifu_itlb_req_valid        (ifu_itlb_req_valid),
    .itlb_ifu_req_ready        (itlb_ifu_req_ready),
    .ifu_itlb_req_vaddr        (ifu_itlb_req_vaddr),
    .ifu_itlb_req_id           (ifu_itlb_req_id),
    .itlb_ifu_resp_valid       (itlb_ifu_resp_valid),
    .itlb_ifu_resp_id          (itlb_ifu_resp_id),
    .itlb_ifu_resp_ppn         (itlb_ifu_resp_ppn),
    .itlb_ifu_resp_page_fault  (itlb_ifu_resp_page_fault),
    .itlb_ifu_resp_access_fault(itlb_ifu_resp_access_fault),
    .ifu_l1i_req_valid         (ifu_l1i_req_valid),
    .l1i_ifu_req_ready         (l1i_ifu_req_ready),
    .ifu_l1i_req_paddr         (ifu_l1i_req_paddr),
    .ifu_l1i_req_id            (ifu_l1i_req_id),
    .l1i_ifu_resp_valid        (l1i_ifu_resp_valid),
    .l1i_ifu_resp_id           (l1i_ifu_resp_id),
    .fetch_align_valid         (fetch_align_valid),
    .fetch_align_window        (fetch_align_window),
    .align_fetch_ready         (align_fetch_ready),
    .slot_occupancy            (u_buffer.slot_occupancy)
);
