// DMA checker binds

bind kg_dma_writer kg_dma_writer_chk #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .LEVEL_W        (TRACK_LEVEL_W)
) u_dma_writer_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .awvalid  (m_axi_awvalid),
    .awready  (m_axi_awready),
    .awaddr   (m_axi_awaddr),
    .awlen    (m_axi_awlen),
    .wvalid   (m_axi_wvalid),
    .wready   (m_axi_wready),
    .wdata    (m_axi_wdata),
    .wstrb    (m_axi_wstrb),
    .wlast    (m_axi_wlast),
    .bvalid   (m_axi_bvalid),
    .bready   (m_axi_bready),
    .tag_valid(track_valid),
    .tag_level(track_level)
);

bind kg_dma_ring kg_dma_ring_chk #(
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W),
    .INDEX_W(RING_INDEX_W)
) u_dma_ring_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .running    (running),
    .push       (push),
    .pop        (pop),
    .head_take  (head_take),
    .head_ready (head_ready),
    .level      (level),
    .alloc_index(alloc_index),
    .alloc_next (alloc_next),
    .size       (cfg.size),
    .drop_count (status.drop_count)
);

bind kg_raw_capture kg_dma_raw_chk u_dma_raw_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .full_pending     (full_pending),
    .take             (take),
    .block_valid      (block_valid),
    .valid_bytes      (valid_bytes),
    .source           (source),
    .idle             (state == RAW_IDLE),
    .arm              (cfg.arm),
    .arm_seen         (arm_seen),
    .cfg_continuous   (cfg.continuous),
    .cfg_length_blocks(cfg.length_blocks),
    .busy             (status.busy),
    .blocks_done      (status.blocks_done)
);

bind kg_dma kg_dma_chk u_dma_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ring_cfg   (ring_cfg),
    .ring_status(ring_status),
    .bvalid     (m_axi_bvalid),
    .bready     (m_axi_bready),
    .bresp      (m_axi_bresp)
);
