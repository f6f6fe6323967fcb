// Synchronizer skew model bind

bind kg_sync_2ff kg_sync_skew #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_skew (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (d)
);
