// 1PPS output and time-mark capture

module kg_timing
  import kg_pkg::*;
  import kg_csr_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           kg_slot_if.sink    slot,
    input  logic              time_mark_in,
    output logic              pps_out,
    input  pps_cfg_t          pps_cfg,
    output time_mark_status_t time_mark_status,
    output logic              time_mark_event
);

  typedef struct packed {
    sample_n_t                  sample_n;
    logic [CYCLE_IN_SLOT_W-1:0] cycle;
  } stamp_t;

  // Pulse schedule
  sample_n_t next_sample;
  logic armed;
  logic fire;
  logic [15:0] width_left;

  assign fire = pps_cfg.enable && armed && (slot.sample_n == next_sample) && (slot.cycle == pps_cfg.cycle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_sample <= '0;
      armed <= 1'b0;
      width_left <= '0;
      pps_out <= 1'b0;
    end else begin
      if (!pps_cfg.enable) begin
        next_sample <= pps_cfg.first_sample;
        armed <= 1'b1;
      end else if (fire) begin
        next_sample <= next_sample + SAMPLE_N_W'(pps_cfg.period);
        armed <= (pps_cfg.period != '0);
      end

      // Drive the pulse for its width
      if (!pps_cfg.enable) begin
        width_left <= '0;
        pps_out <= 1'b0;
      end else if (fire) begin
        width_left <= (pps_cfg.width != '0) ? pps_cfg.width - 1'b1 : '0;
        pps_out <= (pps_cfg.width != '0);
      end else if (width_left != '0) begin
        width_left <= width_left - 1'b1;
      end else begin
        pps_out <= 1'b0;
      end
    end
  end

  // Synchronize the time mark
  logic   mark_sync;
  logic   mark_last;
  logic   mark_rise;
  stamp_t stamp_1;
  stamp_t stamp_2;

  kg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_mark_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (time_mark_in),
      .q    (mark_sync)
  );

  assign mark_rise = mark_sync && !mark_last;

  // Keep the stamps of the last two cycles to undo the synchronizer delay
  always_ff @(posedge clk) begin
    stamp_1 <= '{slot.sample_n, slot.cycle};
    stamp_2 <= stamp_1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_last <= 1'b0;
      time_mark_status <= '0;
      time_mark_event <= 1'b0;
    end else begin
      mark_last <= mark_sync;
      time_mark_event <= mark_rise;
      if (mark_rise) begin
        time_mark_status.sample_n <= stamp_2.sample_n;
        time_mark_status.cycle <= stamp_2.cycle;
        time_mark_status.count <= time_mark_status.count + 1'b1;
      end
    end
  end

endmodule
