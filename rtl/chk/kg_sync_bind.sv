// Secondary-code synchronizer checker bind

bind kg_sec_sync kg_sync_chk u_sync_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (requests.valid),
    .req_ready   (requests.ready),
    .res_valid   (results.valid),
    .res_ready   (results.ready),
    .res_data    (results.data),
    .sec_en      (sec_rd.en),
    .sec_addr    (sec_rd.addr),
    .sec_ready   (sec_rd.ready),
    .state       (state),
    .feed        (feed),
    .fed         (fed),
    .feed_total  (feed_total),
    .score_valid (score_busy),
    .count       (count),
    .best_score  (best_score),
    .second_score(second_score),
    .stream_held (stream_held),
    .queue_valid (queue_valid),
    .queue_pop   (queue_pop)
);
