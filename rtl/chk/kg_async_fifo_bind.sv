// Asynchronous FIFO checker bind

bind kg_async_fifo kg_async_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .RD_EDGES_MIN(RD_EDGES_MIN),
    .RD_EDGES_MAX(RD_EDGES_MAX)
) u_async_fifo_chk (
    .wr_clk             (wr_clk),
    .wr_rst_n           (wr_rst_n),
    .wr_busy            (wr_busy),
    .wr_full            (wr_full),
    .wr_request         (wr_request),
    .wr_settled         (wr_settled),
    .wr_peer_acknowledge(wr_peer_acknowledge),
    .wr_pointer         (wr_pointer),
    .wr_gray            (wr_gray),
    .wr_valid           (wr_valid),
    .wr_data            (wr_data),
    .rd_clk             (rd_clk),
    .rd_rst_n           (rd_rst_n),
    .rd_busy            (rd_busy),
    .rd_flush           (rd_flush),
    .rd_request         (rd_request),
    .rd_flushing        (rd_flushing),
    .rd_settled         (rd_settled),
    .rd_peer_request    (rd_peer_request),
    .rd_peer_acknowledge(rd_peer_acknowledge),
    .rd_pop             (rd_pop),
    .rd_level           (rd_level),
    .rd_pointer         (rd_pointer),
    .rd_gray            (rd_gray),
    .rd_data            (rd_data)
);
