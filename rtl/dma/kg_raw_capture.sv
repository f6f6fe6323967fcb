// Raw sample block capture

module kg_raw_capture
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           kg_raw_if.sink   raw,
           kg_decim_if.sink decim,
    input  raw_cfg_t        cfg,
    output raw_status_t     status,
    output logic            block_valid,
    output entry_t          block
);

  localparam int PAYLOAD_W = RAW_PAYLOAD_BYTES * 8;
  localparam int DECIM_W = 2 * DECIM_SAMPLE_W;
  localparam int FIFO_PER_BLOCK = PAYLOAD_W / RAW_SAMPLE_W;
  localparam int DECIM_PER_BLOCK = PAYLOAD_W / DECIM_W;
  localparam int INDEX_W = $clog2(FIFO_PER_BLOCK > DECIM_PER_BLOCK ? FIFO_PER_BLOCK : DECIM_PER_BLOCK);
  localparam int BIT_COUNT_W = $clog2(PAYLOAD_W + 1);

  typedef enum logic [1:0] {
    RAW_IDLE,
    RAW_WAIT,
    RAW_RUN
  } raw_state_e;

  raw_state_e state;
  logic arm_seen;
  logic [ANTENNA_W-1:0] antenna;
  raw_source_e source;
  sample_n_t start_sample;
  logic [31:0] length_blocks;
  logic continuous;

  logic sample_valid;
  sample_n_t sample_n;
  raw_sample_t fifo_sample;
  logic [DECIM_W-1:0] decim_sample;
  sample_n_t start_lead;
  logic start_reached;
  logic take;
  logic last_of_block;
  logic [INDEX_W-1:0] index;
  logic [PAYLOAD_W-1:0] payload;
  sample_n_t first_sample;
  logic full_pending;
  logic stop;
  logic partial_push;
  logic final_block;
  logic [BIT_COUNT_W-1:0] filled_bits;
  logic [7:0] valid_bytes;
  raw_block_t entry;

  // Pick the antenna and source
  always_comb begin
    if (NUM_ANTENNAS > 1) begin
      fifo_sample  = raw.sample[antenna];
      decim_sample = {decim.sample[antenna].i, decim.sample[antenna].q};
    end else begin
      fifo_sample  = raw.sample[0];
      decim_sample = {decim.sample[0].i, decim.sample[0].q};
    end
    if (source == RAW_SOURCE_DECIM) begin
      sample_valid = decim.valid;
      sample_n = decim.sample_n;
    end else begin
      sample_valid = raw.valid;
      sample_n = raw.sample_n;
    end
  end

  // Gate the samples of the capture. Take a sample unless the start lies 1 to 2^47 - 1 samples after
  // it, modulo the counter, so a start exactly 2^47 ahead counts as past, as in the other units
  assign start_lead = sample_n - start_sample;
  assign start_reached = !start_lead[SAMPLE_N_W-1] || (start_lead[SAMPLE_N_W-2:0] == '0);
  assign take = sample_valid && ((state == RAW_RUN) || (state == RAW_WAIT && start_reached)) && cfg.arm;
  assign last_of_block = (source == RAW_SOURCE_DECIM) ? (index == INDEX_W'(DECIM_PER_BLOCK - 1)) :
      (index == INDEX_W'(FIFO_PER_BLOCK - 1));

  // End on a cleared arm or the block count
  assign stop = (state != RAW_IDLE) && !cfg.arm && !full_pending;
  assign partial_push = stop && (index != '0);
  assign final_block = full_pending && !continuous && (status.blocks_done + 1'b1 == length_blocks);

  // Count bytes in a partial block
  assign filled_bits = (source == RAW_SOURCE_DECIM) ? BIT_COUNT_W'(index) * BIT_COUNT_W'(DECIM_W) :
      BIT_COUNT_W'(index) * BIT_COUNT_W'(RAW_SAMPLE_W);
  assign valid_bytes = full_pending ? 8'(RAW_PAYLOAD_BYTES) : 8'((filled_bits + BIT_COUNT_W'(7)) >> 3);

  // Track the capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RAW_IDLE;
      arm_seen <= 1'b0;
      antenna <= '0;
      source <= RAW_SOURCE_FIFO;
      start_sample <= '0;
      length_blocks <= '0;
      continuous <= 1'b0;
      index <= '0;
      full_pending <= 1'b0;
      status <= '0;
    end else begin
      arm_seen <= cfg.arm;

      unique case (state)
        RAW_IDLE: begin
          if (cfg.arm && !arm_seen) begin
            antenna <= (NUM_ANTENNAS > 1) ? cfg.antenna : '0;
            source <= cfg.source;
            start_sample <= cfg.start_sample;
            length_blocks <= cfg.length_blocks;
            continuous <= cfg.continuous;
            index <= '0;
            status.blocks_done <= '0;

            // End a counted capture of zero blocks at once
            if (cfg.continuous || cfg.length_blocks != '0) begin
              status.busy <= 1'b1;
              state <= RAW_WAIT;
            end
          end
        end
        RAW_WAIT, RAW_RUN: begin
          if (take) begin
            state <= RAW_RUN;
            index <= last_of_block ? '0 : index + 1'b1;
            full_pending <= last_of_block;
          end

          if (full_pending) begin
            full_pending <= 1'b0;
            status.blocks_done <= status.blocks_done + 1'b1;
            if (final_block) begin
              status.busy <= 1'b0;
              state <= RAW_IDLE;
            end
          end else if (stop) begin
            if (partial_push) status.blocks_done <= status.blocks_done + 1'b1;
            index <= '0;
            status.busy <= 1'b0;
            state <= RAW_IDLE;
          end
        end
        default: state <= RAW_IDLE;
      endcase
    end
  end

  // Pack samples, first in the low bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      payload <= '0;
      first_sample <= '0;
    end else if (block_valid || state == RAW_IDLE) begin
      payload <= '0;
    end else if (take) begin
      if (index == '0) first_sample <= sample_n;
      if (source == RAW_SOURCE_DECIM) payload[index*DECIM_W+:DECIM_W] <= decim_sample;
      else payload[index*RAW_SAMPLE_W+:RAW_SAMPLE_W] <= fifo_sample;
    end
  end

  // Build the block entry
  always_comb begin
    entry = '0;
    entry.entry_type = ENTRY_TYPE_RAW;
    entry.antenna = 8'(antenna);
    entry.source = 8'(source);
    entry.valid_bytes = valid_bytes;
    entry.sample_lo = first_sample[31:0];
    entry.sample_hi = first_sample[SAMPLE_N_W-1:32];
    entry.payload = payload;
  end

  assign block_valid = full_pending || partial_push;
  assign block = entry_t'(entry);

endmodule
