// Register file read mux

module kg_regfile_read_mux
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_regfile_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // The map shows only some fields of each setting and status
    input  addr_t                                read_addr,
    input  addr_t                                write_addr,
    input  fe_cfg_t           [NUM_ANTENNAS-1:0] fe_cfg,
    input  fe_status_t        [NUM_ANTENNAS-1:0] fe_status,
    input  time_status_t                         time_status,
    input  logic                                 codegen_ready,
    input  lane_status_t      [   NUM_LANES-1:0] lane_status,
    input  loop_global_cfg_t                     loop_cfg,
    input  loop_status_t                         loop_status,
    input  mgr_status_t                          mgr_status,
    input  meas_cfg_t                            meas_cfg,
    input  meas_status_t                         meas_status,
    input  ring_cfg_t         [   NUM_RINGS-1:0] ring_cfg,
    input  ring_status_t      [   NUM_RINGS-1:0] ring_status,
    input  raw_cfg_t                             raw_cfg,
    input  raw_status_t                          raw_status,
    input  pps_cfg_t                             pps_cfg,
    input  pps_status_t                          pps_status,
    input  time_mark_status_t                    time_mark_status,
    input  handoff_cfg_t                         handoff_cfg,
    input  reacq_cfg_t                           reacq_cfg,
    input  logic                                 acq_enable,
    input  acq_status_t                          acq_status,
    input  acq_job_t                             job_window,
    input  logic              [     NUM_IRQ-1:0] irq_status,
    input  logic              [     NUM_IRQ-1:0] irq_enable,
    input  logic              [            15:0] sample_hi_latch,
    input  logic              [            15:0] meas_last_hi_latch,
    input  logic              [            15:0] tmark_hi_latch,
    input  logic              [            15:0] pps_last_hi_latch,
    input  logic                                 cmd_refused,
    input  logic                                 commit_busy,
    /* verilator lint_on UNUSEDSIGNAL */
    output word_t                                read_value,
    output word_t                                write_value
);

  // Index ranges of the repeated blocks, wider than the build's counts
  localparam int FE_SPAN = 2;
  localparam int LANE_SPAN = 8;
  localparam int RING_SPAN = 4;

  // Repeated blocks padded to their index ranges
  fe_cfg_t [FE_SPAN-1:0] fe_cfg_view;
  fe_status_t [FE_SPAN-1:0] fe_status_view;
  lane_status_t [LANE_SPAN-1:0] lane_status_view;
  ring_cfg_t [RING_SPAN-1:0] ring_cfg_view;
  ring_status_t [RING_SPAN-1:0] ring_status_view;

  assign fe_cfg_view = (FE_SPAN * $bits(fe_cfg_t))'(fe_cfg);
  assign fe_status_view = (FE_SPAN * $bits(fe_status_t))'(fe_status);
  assign lane_status_view = (LANE_SPAN * $bits(lane_status_t))'(lane_status);
  assign ring_cfg_view = (RING_SPAN * $bits(ring_cfg_t))'(ring_cfg);
  assign ring_status_view = (RING_SPAN * $bits(ring_status_t))'(ring_status);

  // Register values at the read address (port 0) and the write address (port 1)
  word_t [1:0] view_value;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      addr_t addr;
      word_t value;
      logic [1:0] ring;
      logic [2:0] lane;
      logic antenna;
      addr = (port == 0) ? read_addr : write_addr;
      antenna = addr[6];
      lane = addr[4:2];
      ring = addr[7:6];
      value = '0;
      if (addr[15:8] == FE_PAGE) begin
        case (addr[5:2])
          4'd0: begin
            value[0] = fe_cfg_view[antenna].dc_enable;
            value[7:4] = fe_cfg_view[antenna].dc_shift;
            value[8] = fe_cfg_view[antenna].blank_enable;
            value[9] = fe_cfg_view[antenna].agc_enable;
            value[16] = fe_cfg_view[antenna].gain_override;
            value[29:24] = fe_cfg_view[antenna].gain_value;
          end
          4'd1: value[5:0] = fe_cfg_view[antenna].blank_threshold;
          4'd2: begin
            value[4:0]   = fe_cfg_view[antenna].agc_window_log2;
            value[13:8]  = fe_cfg_view[antenna].agc_level;
            value[31:16] = fe_cfg_view[antenna].agc_target;
          end
          4'd3: value[15:0] = fe_status_view[antenna].overflow_count;
          4'd4: value[15:0] = fe_status_view[antenna].underrun_count;
          4'd5: value[15:0] = fe_status_view[antenna].realign_count;
          4'd6: value = fe_status_view[antenna].blank_count;
          4'd7: value = fe_status_view[antenna].agc_high_count;
          4'd8: begin
            value[5:0] = fe_status_view[antenna].gain;
            value[8]   = fe_status_view[antenna].paired;
          end
          4'd9: value = {fe_status_view[antenna].dc_q, fe_status_view[antenna].dc_i};
          default: ;
        endcase
      end else if (addr[15:6] == LANE_PAGE) begin
        value = {lane_status_view[lane].stale_count, lane_status_view[lane].late_count};
      end else if (addr[15:8] == RING_PAGE) begin
        case (addr[5:2])
          4'd0: value[1:0] = {ring_cfg_view[ring].writeback_enable, ring_cfg_view[ring].enable};
          4'd1: value = ring_cfg_view[ring].base[31:0];
          4'd2: value[7:0] = ring_cfg_view[ring].base[39:32];
          4'd3: value[15:0] = ring_cfg_view[ring].size;
          4'd4: value[15:0] = ring_cfg_view[ring].read_index;
          4'd5: value = ring_cfg_view[ring].writeback_addr[31:0];
          4'd6: value[7:0] = ring_cfg_view[ring].writeback_addr[39:32];
          4'd7: value[15:0] = ring_status_view[ring].write_index;
          4'd8: begin
            value[15:0] = ring_status_view[ring].drop_count;
            value[16] = ring_status_view[ring].halted;
            value[18:17] = ring_status_view[ring].error_resp;
            value[19] = ring_status_view[ring].dropped;
          end
          default: ;
        endcase
      end else begin
        case (addr)
          ADDR_BLOCK_MAGIC: value = BLOCK_MAGIC;
          ADDR_BLOCK_VERSION: value[15:0] = BLOCK_VERSION;
          ADDR_BUILD_ID: begin
            value[7:0]   = 8'(BUILD_ID);
            value[11:8]  = 4'(NUM_ANTENNAS);
            value[23:16] = 8'(NUM_CHANNELS);
            value[31:24] = 8'(CYCLES_PER_SAMPLE);
          end
          ADDR_BUILD_CONFIG: begin
            value[7:0] = 8'(SAMPLES_PER_CHIP);
            value[11:8] = 4'(NUM_LANES);
            value[15:12] = 4'(DECIMATION);
            value[16] = FULL_QMBOC;
            value[17] = REAL_IF_INPUT;
            value[18] = HAS_TIMING_PORTS;
          end
          ADDR_BUILD_SIZES: begin
            value[15:0]  = 16'(NUM_HYPOTHESES);
            value[31:16] = 16'(SAMPLE_RATE_HZ / 1000);
          end
          ADDR_STATUS: value[1:0] = {time_status.running, codegen_ready};
          ADDR_SAMPLE_LO: value = time_status.sample_n[31:0];
          ADDR_SAMPLE_HI: value[15:0] = sample_hi_latch;
          ADDR_IRQ_STATUS: value[NUM_IRQ-1:0] = irq_status;
          ADDR_IRQ_ENABLE: value[NUM_IRQ-1:0] = irq_enable;
          ADDR_CMD_STATUS: value[1:0] = {cmd_refused, commit_busy};

          // Loop engine and synchronizer
          ADDR_LOOP_APPLY_DELAY: value[15:0] = loop_cfg.apply_delay;
          ADDR_LOOP_PULLIN: value[$bits(loop_pullin_cfg_t)-1:0] = loop_cfg.pullin;
          ADDR_LOOP_ITEM_COUNT: value = loop_status.item_count;
          ADDR_LOOP_LATENCY: value[15:0] = loop_status.max_latency;
          ADDR_LOOP_COUNTS: value = {loop_status.discard_count, loop_status.loss_count};
          ADDR_LOOP_SYNC_CTRL: begin
            value[0] = loop_cfg.sync_enable;
            value[15:8] = loop_cfg.sync_signs;
            value[23:16] = loop_cfg.sync_threshold;
            value[31:24] = loop_cfg.sync_margin;
          end
          ADDR_LOOP_SYNC_COUNTS: value = {loop_status.sync_failed_count, loop_status.sync_found_count};
          ADDR_LOOP_SYNC_STALE: value[15:0] = loop_status.sync_stale_count;
          ADDR_LOOP_SYNC_LAST: begin
            value[5:0] = loop_status.sync_last.channel;
            value[6] = loop_status.sync_last.found;
            value[7] = loop_status.sync_last.polarity;
            value[15:8] = loop_status.sync_last.gen;
            value[26:16] = loop_status.sync_last.offset;
          end
          ADDR_LOOP_SYNC_SCORES: begin
            value[7:0]  = loop_status.sync_last.best_score;
            value[15:8] = loop_status.sync_last.second_score;
          end

          // Channel manager
          ADDR_MGR_ACTIVE_LO: value = mgr_status.active[31:0];
          ADDR_MGR_ACTIVE_HI: value[15:0] = mgr_status.active[47:32];
          ADDR_MGR_REACQ_LO: value = mgr_status.reacq_pending[31:0];
          ADDR_MGR_REACQ_HI: value[15:0] = mgr_status.reacq_pending[47:32];
          ADDR_MGR_STATUS: value[16:0] = {mgr_status.cmd_busy, mgr_status.cmd_error_count};
          ADDR_MGR_JOBS: begin
            value[3:0]   = mgr_status.job_level;
            value[31:16] = mgr_status.job_refused_count;
          end
          ADDR_MGR_EVENTS: value[16:0] = {mgr_status.event_valid, mgr_status.event_drop_count};
          ADDR_HANDOFF_SETUP: value[15:0] = {handoff_cfg.subc_spacing, handoff_cfg.code_spacing};
          ADDR_HANDOFF_LOOP_CFG0: value = {handoff_cfg.loop_cfg.pll_k2, handoff_cfg.loop_cfg.pll_k1};
          ADDR_HANDOFF_LOOP_CFG1: value = {handoff_cfg.loop_cfg.fll_k1, handoff_cfg.loop_cfg.pll_k3};
          ADDR_HANDOFF_LOOP_CFG2: value = {handoff_cfg.loop_cfg.dll_k1, handoff_cfg.loop_cfg.fll_k2};
          ADDR_HANDOFF_LOOP_CFG3: value[15:0] = handoff_cfg.loop_cfg.sll_k1;
          ADDR_HANDOFF_LOCK_CFG: begin
            value[3:0] = handoff_cfg.loop_cfg.coherent_epochs;
            value[11:4] = handoff_cfg.loop_cfg.lock_count;
            value[12] = handoff_cfg.loop_cfg.reacquire;
            value[13] = handoff_cfg.loop_cfg.stream_mode;
            value[31:16] = handoff_cfg.loop_cfg.cn0_lock_min;
          end
          ADDR_REACQ_SEARCH: begin
            value[3:0]   = reacq_cfg.coarse_bins;
            value[6:4]   = reacq_cfg.noncoh_count;
            value[12:8]  = reacq_cfg.power_shift;
            value[19:16] = reacq_cfg.retries;
          end
          ADDR_REACQ_THRESHOLDS: value = {reacq_cfg.t2, reacq_cfg.t1};

          // Measurement epochs and raw capture
          ADDR_MEAS_CTRL: value[0] = meas_cfg.enable;
          ADDR_MEAS_START_LO: value = meas_cfg.start_sample[31:0];
          ADDR_MEAS_START_HI: value[15:0] = meas_cfg.start_sample[47:32];
          ADDR_MEAS_PERIOD: value = meas_cfg.period;
          ADDR_MEAS_EPOCH_COUNT: value = meas_status.epoch_count;
          ADDR_MEAS_LAST_LO: value = meas_status.last_epoch[31:0];
          ADDR_MEAS_LAST_HI: value[15:0] = meas_last_hi_latch;
          ADDR_MEAS_MISSED: value[15:0] = meas_status.missed_count;
          ADDR_RAW_CTRL: value[3:0] = {raw_cfg.continuous, raw_cfg.source, raw_cfg.antenna, raw_cfg.arm};
          ADDR_RAW_START_LO: value = raw_cfg.start_sample[31:0];
          ADDR_RAW_START_HI: value[15:0] = raw_cfg.start_sample[47:32];
          ADDR_RAW_LENGTH: value = raw_cfg.length_blocks;
          ADDR_RAW_STATUS: value[0] = raw_status.busy;
          ADDR_RAW_BLOCKS: value = raw_status.blocks_done;

          // Acquisition engine and job window
          ADDR_ACQ_CTRL: value[0] = acq_enable;
          ADDR_ACQ_STATUS: begin
            value[0]   = acq_status.busy;
            value[1]   = acq_status.job_active;
            value[3:2] = acq_status.bank_frozen;
            value[4]   = acq_status.capture_antenna;
          end
          ADDR_ACQ_ACCUM_CYCLES: value = acq_status.accum_cycles;
          ADDR_ACQ_ACTIVE_CYCLES: value = acq_status.active_cycles;
          ADDR_ACQ_PASSES: value = acq_status.passes_done;
          ADDR_ACQ_JOBS_DONE: value[15:0] = acq_status.jobs_done;
          ADDR_JOB_CTRL: begin
            value[7:0] = job_window.tag;
            value[8] = job_window.antenna;
            value[9] = job_window.new_snapshot;
            value[10] = job_window.handoff;
            value[11] = job_window.auto_assign;
            value[21:16] = job_window.channel;
          end
          ADDR_JOB_PILOT_CODE: value = {2'b00, job_window.pilot_code.p, 3'b000, job_window.pilot_code.w};
          ADDR_JOB_DATA_CODE: value = {2'b00, job_window.data_code.p, 3'b000, job_window.data_code.w};
          ADDR_JOB_SEC_CODE: value = {4'h0, job_window.sec_code.p, 5'h00, job_window.sec_code.w};
          ADDR_JOB_DOPPLER: value[19:0] = {job_window.coarse_bins, job_window.centre_doppler};
          ADDR_JOB_BLOCKS: value = {7'h00, job_window.last_block, 7'h00, job_window.first_block};
          ADDR_JOB_SEARCH: value[12:0] = {job_window.power_shift, 5'h00, job_window.noncoh_count};
          ADDR_JOB_THRESHOLDS: value = {job_window.t2, job_window.t1};

          // Event window
          ADDR_EVENT_HEAD: begin
            value[0] = mgr_status.event_valid;
            value[6:4] = mgr_status.event_head.kind;
            value[13:8] = mgr_status.event_head.channel;
            value[23:16] = mgr_status.event_head.gen;
          end
          ADDR_EVENT_JOB: begin
            value[7:0] = mgr_status.event_head.result.job.tag;
            value[8]   = mgr_status.event_head.result.pass;
            value[9]   = mgr_status.event_head.result.antenna;
            value[10]  = mgr_status.event_head.result.job.reacq;
          end
          ADDR_EVENT_N0_LO: value = mgr_status.event_head.result.n0[31:0];
          ADDR_EVENT_N0_HI: begin
            value[15:0]  = mgr_status.event_head.result.n0[47:32];
            value[31:24] = mgr_status.event_head.result.n0_frac;
          end
          ADDR_EVENT_NOISE: value = mgr_status.event_head.result.noise_mean;
          default: ;
        endcase
        for (int k = 0; k < ACQ_NUM_PEAKS; k++) begin
          if (addr == ADDR_EVENT_PEAKS + addr_t'(8 * k)) begin
            value = mgr_status.event_head.result.peaks[k].power;
          end else if (addr == ADDR_EVENT_PEAKS + addr_t'(8 * k + 4)) begin
            value = {mgr_status.event_head.result.peaks[k].doppler, mgr_status.event_head.result.peaks[k].code_phase};
          end
        end

        // 1PPS and time mark
        if (HAS_TIMING_PORTS) begin
          case (addr)
            ADDR_PPS_CTRL: begin
              value[0] = pps_cfg.enable;
              value[1] = pps_cfg.polarity;
              value[12:8] = pps_cfg.cycle;
              value[31:16] = pps_cfg.width;
            end
            ADDR_PPS_FIRST_LO:    value = pps_cfg.first_sample[31:0];
            ADDR_PPS_FIRST_HI:    value[15:0] = pps_cfg.first_sample[47:32];
            ADDR_PPS_PERIOD:      value = pps_cfg.period;
            ADDR_TMARK_SAMPLE_LO: value = time_mark_status.sample_n[31:0];
            ADDR_TMARK_SAMPLE_HI: value[15:0] = tmark_hi_latch;
            ADDR_TMARK_STATUS: begin
              value[4:0]   = time_mark_status.cycle;
              value[8]     = time_mark_status.pending;
              value[9]     = time_mark_status.overrun;
              value[31:16] = time_mark_status.count;
            end
            ADDR_PPS_CORRECTION:  value[15:0] = pps_cfg.correction;
            ADDR_PPS_COUNT:       value = pps_status.pps_count;
            ADDR_PPS_LAST_LO:     value = pps_status.pps_last_sample[31:0];
            ADDR_PPS_LAST_HI:     value[15:0] = pps_last_hi_latch;
            ADDR_PPS_LAST_CYCLE:  value[4:0] = pps_status.pps_last_cycle;
            default:              ;
          endcase
        end
      end
      view_value[port] = value;
    end
  end

  assign read_value  = view_value[0];
  assign write_value = view_value[1];

endmodule
