// Decode stage checker binding

bind kh_decode kh_decode_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .squash              (squash),
    .align_decode_valid  (align_decode_valid),
    .align_decode_inst   (align_decode_inst),
    .decode_align_ready  (decode_align_ready),
    .decode_deliver_valid(decode_deliver_valid),
    .decode_deliver_uop  (decode_deliver_uop),
    .deliver_decode_ready(deliver_decode_ready)
);
