// Flop array maintenance checker binding

bind kh_flop_maint kh_flop_maint_checker #(
    .ENTRIES(ENTRIES),
    .WIDTH  (WIDTH)
) u_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .maint (maint),
    .report(report),
    .entry (entry),
    .write (write),
    .clear (clear)
);
