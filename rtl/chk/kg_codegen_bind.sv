// Code generator checker binds

bind kg_codegen kg_codegen_chk #(
    .NUM_CLIENTS(ALL_CLIENTS)
) u_codegen_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ready        (ready),
    .client_req   (client_req),
    .client_store (client_store),
    .client_addr  (client_addr),
    .client_gnt   (client_gnt),
    .client_rvalid(client_rvalid),
    .sync_read    (sync_read),
    .sync_addr    (sync_addr)
);

bind kg_code_fetch kg_codegen_fetch_chk u_fetch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_req       (rd_req),
    .rd_store     (rd_store),
    .rd_addr      (rd_addr),
    .rd_gnt       (rd_gnt),
    .rd_rvalid    (rd_rvalid),
    .store_ready  (store_ready),
    .load_valid   (load_valid),
    .load_ready   (load_ready),
    .load_slot    (load_slot),
    .load_chip    (load_chip),
    .load_sec_idx (load_sec_idx),
    .look_valid   (look_valid),
    .look_slot    (look_slot),
    .look_chip    (look_chip),
    .look_sec_idx (look_sec_idx),
    .chip_valid   (chip_valid),
    .chips_ok     (chips_ok),
    .needy        (needy),
    .fill_needy   (fill_needy),
    .fill_starved (fill_starved),
    .pick_fire    (pick_fire),
    .pick_fill    (pick_fill),
    .starved_found(starved_found),
    .pick_index   (pick_index)
);

bind kg_code_fetch_stream kg_codegen_stream_chk #(
    .BUFFER_BITS(BUFFER_BITS)
) u_stream_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .held       (held),
    .shift_hot  (shift_hot),
    .append_hot (append_hot),
    .append_held(append_held)
);
