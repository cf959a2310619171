// Queue pointer checker binding

bind kh_queue_pointers kh_queue_pointers_checker #(
    .DEPTH           (DEPTH),
    .PUSH_COUNT_WIDTH(PUSH_COUNT_WIDTH),
    .POP_COUNT_WIDTH (POP_COUNT_WIDTH)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push      (push),
    .push_count(push_count),
    .pop_count (pop_count),
    .head      (head_q),
    .tail      (tail_q),
    .count     (count_q)
);
