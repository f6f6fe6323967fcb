// Sample front end checker bind

bind kg_slot_timer kg_frontend_chk #(
    .LEVEL_W(LEVEL_W)
) u_frontend_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .take          (take),
    .take_present  (take_present),
    .fifo_busy     (fifo_busy),
    .fifo_flush    (fifo_flush),
    .fifo_level    (fifo_level),
    .paired        (paired),
    .underrun_event(underrun_event)
);

bind kg_frontend kg_frontend_blank_chk u_blank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_started   (slot_started),
    .blank_started  (blank_started),
    .blank_enable   (blank_enable),
    .blank_threshold(blank_threshold),
    .sample_valid   (sample_valid),
    .blank_count    (blank_count)
);

bind kg_sample_front kg_sample_front_chk #(
    .LEVEL_W(LEVEL_W)
) u_sample_front_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ant_clk       (ant_clk),
    .ant_rst_n     (ant_rst_n),
    .fifo_level    (fifo_level),
    .overflow_event(overflow_event)
);
