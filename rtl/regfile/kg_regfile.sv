// Register file

module kg_regfile
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   s_axil_awvalid,
    output logic                                   s_axil_awready,
    // Protection and byte-offset bits are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic               [              2:0] s_axil_awprot,
    input  logic                                   s_axil_wvalid,
    output logic                                   s_axil_wready,
    input  logic               [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic               [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                                   s_axil_bvalid,
    input  logic                                   s_axil_bready,
    output logic               [              1:0] s_axil_bresp,
    input  logic                                   s_axil_arvalid,
    output logic                                   s_axil_arready,
    input  logic               [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic               [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   s_axil_rvalid,
    input  logic                                   s_axil_rready,
    output logic               [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic               [              1:0] s_axil_rresp,
           kg_csr_if.regfile                       csr,
           kg_stream_if.source                     host_cmds,
           kg_stream_if.source                     host_jobs,
    output logic                                   irq
);

  localparam int BANK_WORDS = 16;
  localparam int BANK_WORD_W = 4;
  localparam int BANK_DEPTH = NUM_CHANNELS * BANK_WORDS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [31:0] word_t;

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_BANK_READ,
    WRITE_BANK_WAIT,
    WRITE_BANK_STORE
  } write_state_e;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_LOOKUP,
    READ_BANK_WAIT
  } read_state_e;

  // Bank word masks, word 15 first
  localparam word_t [BANK_WORDS-1:0] BANK_MASKS = {
    32'hFFFF3FFF,
    32'h0000FFFF,
    32'hFFFFFFFF,
    32'hFFFFFFFF,
    32'hFFFFFFFF,
    32'h0001FFFF,
    32'h0FFF07FF,
    32'h3FFF1FFF,
    32'h3FFF1FFF,
    32'hFFFFFFFF,
    32'hFFFFFFFF,
    32'h7FFF3FFF,
    32'h0000FFFF,
    32'hFFFFFFFF,
    32'h0000FFFF,
    32'hFFFFFFFF
  };

  // Register offsets
  localparam addr_t ADDR_BLOCK_MAGIC = 16'h0000;
  localparam addr_t ADDR_BLOCK_VERSION = 16'h0004;
  localparam addr_t ADDR_BUILD_ID = 16'h0008;
  localparam addr_t ADDR_BUILD_CONFIG = 16'h000C;
  localparam addr_t ADDR_BUILD_SIZES = 16'h0010;
  localparam addr_t ADDR_STATUS = 16'h0014;
  localparam addr_t ADDR_SAMPLE_LO = 16'h0018;
  localparam addr_t ADDR_SAMPLE_HI = 16'h001C;
  localparam addr_t ADDR_IRQ_STATUS = 16'h0020;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h0024;
  localparam addr_t ADDR_CMD_COMMIT = 16'h0028;
  localparam addr_t ADDR_CMD_STATUS = 16'h002C;
  localparam addr_t ADDR_LOOP_APPLY_DELAY = 16'h0240;
  localparam addr_t ADDR_LOOP_ITEM_COUNT = 16'h0244;
  localparam addr_t ADDR_LOOP_LATENCY = 16'h0248;
  localparam addr_t ADDR_LOOP_COUNTS = 16'h024C;
  localparam addr_t ADDR_LOOP_SYNC_CTRL = 16'h0250;
  localparam addr_t ADDR_LOOP_SYNC_COUNTS = 16'h0254;
  localparam addr_t ADDR_LOOP_SYNC_STALE = 16'h0258;
  localparam addr_t ADDR_LOOP_SYNC_LAST = 16'h025C;
  localparam addr_t ADDR_LOOP_SYNC_SCORES = 16'h0260;
  localparam addr_t ADDR_MGR_ACTIVE_LO = 16'h0280;
  localparam addr_t ADDR_MGR_ACTIVE_HI = 16'h0284;
  localparam addr_t ADDR_MGR_REACQ_LO = 16'h0288;
  localparam addr_t ADDR_MGR_REACQ_HI = 16'h028C;
  localparam addr_t ADDR_MGR_STATUS = 16'h0290;
  localparam addr_t ADDR_MGR_JOBS = 16'h0294;
  localparam addr_t ADDR_MGR_EVENTS = 16'h0298;
  localparam addr_t ADDR_HANDOFF_SETUP = 16'h02A0;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG0 = 16'h02A4;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG1 = 16'h02A8;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG2 = 16'h02AC;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG3 = 16'h02B0;
  localparam addr_t ADDR_HANDOFF_LOCK_CFG = 16'h02B4;
  localparam addr_t ADDR_REACQ_SEARCH = 16'h02B8;
  localparam addr_t ADDR_REACQ_THRESHOLDS = 16'h02BC;
  localparam addr_t ADDR_MEAS_CTRL = 16'h0300;
  localparam addr_t ADDR_MEAS_START_LO = 16'h0304;
  localparam addr_t ADDR_MEAS_START_HI = 16'h0308;
  localparam addr_t ADDR_MEAS_PERIOD = 16'h030C;
  localparam addr_t ADDR_MEAS_EPOCH_COUNT = 16'h0310;
  localparam addr_t ADDR_MEAS_LAST_LO = 16'h0314;
  localparam addr_t ADDR_MEAS_LAST_HI = 16'h0318;
  localparam addr_t ADDR_MEAS_MISSED = 16'h031C;
  localparam addr_t ADDR_RAW_CTRL = 16'h0500;
  localparam addr_t ADDR_RAW_START_LO = 16'h0504;
  localparam addr_t ADDR_RAW_START_HI = 16'h0508;
  localparam addr_t ADDR_RAW_LENGTH = 16'h050C;
  localparam addr_t ADDR_RAW_STATUS = 16'h0510;
  localparam addr_t ADDR_RAW_BLOCKS = 16'h0514;
  localparam addr_t ADDR_PPS_CTRL = 16'h0580;
  localparam addr_t ADDR_PPS_FIRST_LO = 16'h0584;
  localparam addr_t ADDR_PPS_FIRST_HI = 16'h0588;
  localparam addr_t ADDR_PPS_PERIOD = 16'h058C;
  localparam addr_t ADDR_TMARK_SAMPLE_LO = 16'h0590;
  localparam addr_t ADDR_TMARK_SAMPLE_HI = 16'h0594;
  localparam addr_t ADDR_TMARK_STATUS = 16'h0598;
  localparam addr_t ADDR_PPS_CORRECTION = 16'h059C;
  localparam addr_t ADDR_PPS_STEER = 16'h05A0;
  localparam addr_t ADDR_TMARK_ACK = 16'h05A4;
  localparam addr_t ADDR_PPS_COUNT = 16'h05A8;
  localparam addr_t ADDR_PPS_LAST_LO = 16'h05AC;
  localparam addr_t ADDR_PPS_LAST_HI = 16'h05B0;
  localparam addr_t ADDR_PPS_LAST_CYCLE = 16'h05B4;
  localparam addr_t ADDR_ACQ_CTRL = 16'h0600;
  localparam addr_t ADDR_ACQ_CLEAR = 16'h0604;
  localparam addr_t ADDR_ACQ_STATUS = 16'h0608;
  localparam addr_t ADDR_ACQ_ACCUM_CYCLES = 16'h060C;
  localparam addr_t ADDR_ACQ_ACTIVE_CYCLES = 16'h0610;
  localparam addr_t ADDR_ACQ_PASSES = 16'h0614;
  localparam addr_t ADDR_ACQ_JOBS_DONE = 16'h0618;
  localparam addr_t ADDR_JOB_CTRL = 16'h0640;
  localparam addr_t ADDR_JOB_PILOT_CODE = 16'h0644;
  localparam addr_t ADDR_JOB_DATA_CODE = 16'h0648;
  localparam addr_t ADDR_JOB_SEC_CODE = 16'h064C;
  localparam addr_t ADDR_JOB_DOPPLER = 16'h0650;
  localparam addr_t ADDR_JOB_BLOCKS = 16'h0654;
  localparam addr_t ADDR_JOB_SEARCH = 16'h0658;
  localparam addr_t ADDR_JOB_THRESHOLDS = 16'h065C;
  localparam addr_t ADDR_JOB_PUSH = 16'h0660;
  localparam addr_t ADDR_EVENT_HEAD = 16'h0680;
  localparam addr_t ADDR_EVENT_JOB = 16'h0684;
  localparam addr_t ADDR_EVENT_N0_LO = 16'h0688;
  localparam addr_t ADDR_EVENT_N0_HI = 16'h068C;
  localparam addr_t ADDR_EVENT_PEAKS = 16'h0690;
  localparam addr_t ADDR_EVENT_NOISE = 16'h06B0;
  localparam addr_t ADDR_EVENT_POP = 16'h06B4;

  // Repeated blocks
  localparam logic [7:0] FE_PAGE = 8'h01;
  localparam logic [3:0] FE_WORDS = 4'd10;
  localparam logic [9:0] LANE_PAGE = 10'h008;
  localparam int LANE_SLOTS = 6;
  localparam logic [7:0] RING_PAGE = 8'h04;
  localparam logic [3:0] RING_WORDS = 4'd9;
  localparam logic [3:0] BANK_PAGE = 4'h1;

  // Index ranges of the repeated blocks, wider than the build's counts
  localparam int FE_SPAN = 2;
  localparam int LANE_SPAN = 8;
  localparam int RING_SPAN = 4;

  // Port enable
  logic port_enable;

  // Write channel
  logic aw_held;
  addr_t aw_addr;
  logic w_held;
  word_t w_data;
  logic [3:0] w_strb;
  write_state_e write_state;
  logic b_valid;
  logic [1:0] b_resp;
  word_t bank_merge;

  // Read channel
  read_state_e read_state;
  addr_t rd_addr;
  logic r_valid;
  word_t r_data;
  logic [1:0] r_resp;

  // Configuration and status flops
  fe_cfg_t [NUM_ANTENNAS-1:0] fe_cfg;
  loop_global_cfg_t loop_cfg;
  meas_cfg_t meas_cfg;
  ring_cfg_t [NUM_RINGS-1:0] ring_cfg;
  raw_cfg_t raw_cfg;
  pps_cfg_t pps_cfg;
  handoff_cfg_t handoff_cfg;
  reacq_cfg_t reacq_cfg;
  logic acq_enable;
  acq_job_t job_window;
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [15:0] sample_hi_latch;
  logic [15:0] meas_last_hi_latch;
  logic [15:0] tmark_hi_latch;
  logic [15:0] pps_last_hi_latch;
  logic cmd_refused;

  // Strobes
  logic acq_clear_pulse;
  logic event_pop_pulse;
  logic steer_pulse;
  logic tmark_ack_pulse;
  logic job_valid;
  acq_job_t job_data;

  // Commit
  logic commit_busy;
  logic commit_refuse;

  // Bank RAM port
  word_t bank_rdata;

  // Repeated blocks padded to their index ranges
  fe_cfg_t [FE_SPAN-1:0] fe_cfg_view;
  fe_status_t [FE_SPAN-1:0] fe_status_view;
  lane_status_t [LANE_SPAN-1:0] lane_status_view;
  ring_cfg_t [RING_SPAN-1:0] ring_cfg_view;
  ring_status_t [RING_SPAN-1:0] ring_status_view;

  assign fe_cfg_view = (FE_SPAN * $bits(fe_cfg_t))'(fe_cfg);
  assign fe_status_view = (FE_SPAN * $bits(fe_status_t))'(csr.fe_status);
  assign lane_status_view = (LANE_SPAN * $bits(lane_status_t))'(csr.lane_status);
  assign ring_cfg_view = (RING_SPAN * $bits(ring_cfg_t))'(ring_cfg);
  assign ring_status_view = (RING_SPAN * $bits(ring_status_t))'(csr.ring_status);

  // Address decode
  typedef struct packed {
    logic mapped;
    logic present;
    logic bank;
    logic [BANK_ADDR_W-1:0] bank_addr;
    logic [BANK_WORD_W-1:0] bank_word;
  } decode_t;

  function automatic logic in_range(addr_t addr, addr_t first, addr_t last);
    return (addr >= first) && (addr <= last);
  endfunction

  // Runs of single registers, first and last address
  localparam int PLAIN_RUNS = 8;
  localparam addr_t [PLAIN_RUNS-1:0][1:0] PLAIN_RANGES = '{
      '{ADDR_LOOP_APPLY_DELAY, ADDR_LOOP_SYNC_SCORES},
      '{ADDR_MGR_ACTIVE_LO, ADDR_MGR_EVENTS},
      '{ADDR_HANDOFF_SETUP, ADDR_REACQ_THRESHOLDS},
      '{ADDR_MEAS_CTRL, ADDR_MEAS_MISSED},
      '{ADDR_RAW_CTRL, ADDR_RAW_BLOCKS},
      '{ADDR_ACQ_CTRL, ADDR_ACQ_JOBS_DONE},
      '{ADDR_JOB_CTRL, ADDR_JOB_PUSH},
      '{ADDR_EVENT_HEAD, ADDR_EVENT_POP}
  };

  function automatic logic in_plain_range(addr_t addr);
    logic found;
    found = 1'b0;
    for (int k = 0; k < PLAIN_RUNS; k++) begin
      if (in_range(addr, PLAIN_RANGES[k][1], PLAIN_RANGES[k][0])) found = 1'b1;
    end
    return found;
  endfunction

  function automatic decode_t decode(addr_t addr);
    decode_t result;
    logic [CHANNEL_W-1:0] channel;
    channel = addr[6+:CHANNEL_W];
    result  = '0;
    if (addr <= ADDR_CMD_STATUS) begin
      result.mapped  = 1'b1;
      result.present = 1'b1;
    end else if (addr[15:8] == FE_PAGE && !addr[7]) begin
      result.mapped  = (addr[5:2] < FE_WORDS);
      result.present = result.mapped && (int'(addr[6]) < NUM_ANTENNAS);
    end else if (addr[15:6] == LANE_PAGE && !addr[5]) begin
      result.mapped  = (int'(addr[4:2]) < LANE_SLOTS);
      result.present = result.mapped && (int'(addr[4:2]) < NUM_LANES);
    end else if (in_plain_range(addr)) begin
      result.mapped  = 1'b1;
      result.present = 1'b1;
    end else if (addr[15:8] == RING_PAGE) begin
      result.mapped  = (int'(addr[7:6]) < NUM_RINGS) && (addr[5:2] < RING_WORDS);
      result.present = result.mapped;
    end else if (in_range(addr, ADDR_PPS_CTRL, ADDR_PPS_LAST_CYCLE)) begin
      result.mapped  = 1'b1;
      result.present = HAS_TIMING_PORTS;
    end else if (addr[15:12] == BANK_PAGE) begin
      result.mapped = (int'(channel) < MAX_CHANNELS);
      result.present = result.mapped && (int'(channel) < NUM_CHANNELS);
      result.bank = result.present;
      result.bank_word = addr[5:2];
      result.bank_addr = BANK_ADDR_W'({channel, addr[5:2]});
    end
    return result;
  endfunction

  function automatic word_t strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Register values at the read address (port 0) and the write address (port 1)
  word_t [1:0] view_value;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      addr_t addr;
      word_t value;
      logic [1:0] ring;
      logic [2:0] lane;
      logic antenna;
      addr = (port == 0) ? rd_addr : aw_addr;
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
          ADDR_STATUS: value[1:0] = {csr.time_status.running, csr.codegen_ready};
          ADDR_SAMPLE_LO: value = csr.time_status.sample_n[31:0];
          ADDR_SAMPLE_HI: value[15:0] = sample_hi_latch;
          ADDR_IRQ_STATUS: value[NUM_IRQ-1:0] = irq_status;
          ADDR_IRQ_ENABLE: value[NUM_IRQ-1:0] = irq_enable;
          ADDR_CMD_STATUS: value[1:0] = {cmd_refused, commit_busy};

          // Loop engine and synchronizer
          ADDR_LOOP_APPLY_DELAY: value[15:0] = loop_cfg.apply_delay;
          ADDR_LOOP_ITEM_COUNT: value = csr.loop_status.item_count;
          ADDR_LOOP_LATENCY: value[15:0] = csr.loop_status.max_latency;
          ADDR_LOOP_COUNTS: value = {csr.loop_status.discard_count, csr.loop_status.loss_count};
          ADDR_LOOP_SYNC_CTRL: begin
            value[0] = loop_cfg.sync_enable;
            value[15:8] = loop_cfg.sync_signs;
            value[23:16] = loop_cfg.sync_threshold;
            value[31:24] = loop_cfg.sync_margin;
          end
          ADDR_LOOP_SYNC_COUNTS: value = {csr.loop_status.sync_failed_count, csr.loop_status.sync_found_count};
          ADDR_LOOP_SYNC_STALE: value[15:0] = csr.loop_status.sync_stale_count;
          ADDR_LOOP_SYNC_LAST: begin
            value[5:0] = csr.loop_status.sync_last.channel;
            value[6] = csr.loop_status.sync_last.found;
            value[7] = csr.loop_status.sync_last.polarity;
            value[15:8] = csr.loop_status.sync_last.gen;
            value[26:16] = csr.loop_status.sync_last.offset;
          end
          ADDR_LOOP_SYNC_SCORES: begin
            value[7:0]  = csr.loop_status.sync_last.best_score;
            value[15:8] = csr.loop_status.sync_last.second_score;
          end

          // Channel manager
          ADDR_MGR_ACTIVE_LO: value = csr.mgr_status.active[31:0];
          ADDR_MGR_ACTIVE_HI: value[15:0] = csr.mgr_status.active[47:32];
          ADDR_MGR_REACQ_LO: value = csr.mgr_status.reacq_pending[31:0];
          ADDR_MGR_REACQ_HI: value[15:0] = csr.mgr_status.reacq_pending[47:32];
          ADDR_MGR_STATUS: value[16:0] = {csr.mgr_status.cmd_busy, csr.mgr_status.cmd_error_count};
          ADDR_MGR_JOBS: begin
            value[3:0]   = csr.mgr_status.job_level;
            value[31:16] = csr.mgr_status.job_refused_count;
          end
          ADDR_MGR_EVENTS: value[16:0] = {csr.mgr_status.event_valid, csr.mgr_status.event_drop_count};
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
            value[3:0]  = reacq_cfg.coarse_bins;
            value[6:4]  = reacq_cfg.noncoh_count;
            value[12:8] = reacq_cfg.power_shift;
          end
          ADDR_REACQ_THRESHOLDS: value = {reacq_cfg.t2, reacq_cfg.t1};

          // Measurement epochs and raw capture
          ADDR_MEAS_CTRL: value[0] = meas_cfg.enable;
          ADDR_MEAS_START_LO: value = meas_cfg.start_sample[31:0];
          ADDR_MEAS_START_HI: value[15:0] = meas_cfg.start_sample[47:32];
          ADDR_MEAS_PERIOD: value = meas_cfg.period;
          ADDR_MEAS_EPOCH_COUNT: value = csr.meas_status.epoch_count;
          ADDR_MEAS_LAST_LO: value = csr.meas_status.last_epoch[31:0];
          ADDR_MEAS_LAST_HI: value[15:0] = meas_last_hi_latch;
          ADDR_MEAS_MISSED: value[15:0] = csr.meas_status.missed_count;
          ADDR_RAW_CTRL: value[3:0] = {raw_cfg.continuous, raw_cfg.source, raw_cfg.antenna, raw_cfg.arm};
          ADDR_RAW_START_LO: value = raw_cfg.start_sample[31:0];
          ADDR_RAW_START_HI: value[15:0] = raw_cfg.start_sample[47:32];
          ADDR_RAW_LENGTH: value = raw_cfg.length_blocks;
          ADDR_RAW_STATUS: value[0] = csr.raw_status.busy;
          ADDR_RAW_BLOCKS: value = csr.raw_status.blocks_done;

          // Acquisition engine and job window
          ADDR_ACQ_CTRL: value[0] = acq_enable;
          ADDR_ACQ_STATUS: begin
            value[0]   = csr.acq_status.busy;
            value[1]   = csr.acq_status.job_active;
            value[3:2] = csr.acq_status.bank_frozen;
            value[4]   = csr.acq_status.capture_antenna;
          end
          ADDR_ACQ_ACCUM_CYCLES: value = csr.acq_status.accum_cycles;
          ADDR_ACQ_ACTIVE_CYCLES: value = csr.acq_status.active_cycles;
          ADDR_ACQ_PASSES: value = csr.acq_status.passes_done;
          ADDR_ACQ_JOBS_DONE: value[15:0] = csr.acq_status.jobs_done;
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
            value[0] = csr.mgr_status.event_valid;
            value[6:4] = csr.mgr_status.event_head.kind;
            value[13:8] = csr.mgr_status.event_head.channel;
            value[23:16] = csr.mgr_status.event_head.gen;
          end
          ADDR_EVENT_JOB: begin
            value[7:0] = csr.mgr_status.event_head.result.job.tag;
            value[8]   = csr.mgr_status.event_head.result.pass;
            value[9]   = csr.mgr_status.event_head.result.antenna;
            value[10]  = csr.mgr_status.event_head.result.job.reacq;
          end
          ADDR_EVENT_N0_LO: value = csr.mgr_status.event_head.result.n0[31:0];
          ADDR_EVENT_N0_HI: begin
            value[15:0]  = csr.mgr_status.event_head.result.n0[47:32];
            value[31:24] = csr.mgr_status.event_head.result.n0_frac;
          end
          ADDR_EVENT_NOISE: value = csr.mgr_status.event_head.result.noise_mean;
          default: ;
        endcase
        for (int k = 0; k < ACQ_NUM_PEAKS; k++) begin
          if (addr == ADDR_EVENT_PEAKS + addr_t'(8 * k)) begin
            value = csr.mgr_status.event_head.result.peaks[k].power;
          end else if (addr == ADDR_EVENT_PEAKS + addr_t'(8 * k + 4)) begin
            value = {
              csr.mgr_status.event_head.result.peaks[k].doppler, csr.mgr_status.event_head.result.peaks[k].code_phase
            };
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
            ADDR_TMARK_SAMPLE_LO: value = csr.time_mark_status.sample_n[31:0];
            ADDR_TMARK_SAMPLE_HI: value[15:0] = tmark_hi_latch;
            ADDR_TMARK_STATUS: begin
              value[4:0]   = csr.time_mark_status.cycle;
              value[8]     = csr.time_mark_status.pending;
              value[9]     = csr.time_mark_status.overrun;
              value[31:16] = csr.time_mark_status.count;
            end
            ADDR_PPS_CORRECTION:  value[15:0] = pps_cfg.correction;
            ADDR_PPS_COUNT:       value = csr.pps_status.pps_count;
            ADDR_PPS_LAST_LO:     value = csr.pps_status.pps_last_sample[31:0];
            ADDR_PPS_LAST_HI:     value[15:0] = pps_last_hi_latch;
            ADDR_PPS_LAST_CYCLE:  value[4:0] = csr.pps_status.pps_last_cycle;
            default:              ;
          endcase
        end
      end
      view_value[port] = value;
    end
  end

  decode_t write_decode;
  decode_t read_decode;
  word_t write_mask;
  word_t write_merged;
  logic write_go;
  logic write_register;
  logic write_commit;
  logic write_bank_grant;
  logic read_bank_grant;
  logic read_register;
  logic write_strobe_bit;

  assign write_decode = decode(aw_addr);
  assign read_decode = decode(rd_addr);
  assign write_mask = strobe_mask(w_strb);
  assign write_merged = (view_value[1] & ~write_mask) | (w_data & write_mask);
  assign write_strobe_bit = w_data[0] && w_strb[0];

  // Accept channels after reset
  always_ff @(posedge clk) begin
    if (!rst_n) port_enable <= 1'b0;
    else port_enable <= 1'b1;
  end

  assign s_axil_awready = port_enable && !aw_held;
  assign s_axil_wready  = port_enable && !w_held;
  assign s_axil_arready = port_enable && (read_state == READ_IDLE) && !r_valid;
  assign s_axil_bvalid  = b_valid;
  assign s_axil_bresp   = b_resp;
  assign s_axil_rvalid  = r_valid;
  assign s_axil_rdata   = r_data;
  assign s_axil_rresp   = r_resp;

  // Hold write address and data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      else if (write_go && write_state == WRITE_IDLE && !write_decode.bank) aw_held <= 1'b0;
      else if (write_state == WRITE_BANK_STORE && write_bank_grant) aw_held <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
      else if (write_go && write_state == WRITE_IDLE && !write_decode.bank) w_held <= 1'b0;
      else if (write_state == WRITE_BANK_STORE && write_bank_grant) w_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  assign write_go = aw_held && w_held && !b_valid;
  assign write_register = write_go && (write_state == WRITE_IDLE) && !write_decode.bank;
  assign write_commit = write_register && (aw_addr == ADDR_CMD_COMMIT) && (w_strb != '0);
  assign commit_refuse = write_commit && commit_busy;

  assign read_register = (read_state == READ_LOOKUP) && !read_decode.bank;

  // Shadow banks and commit readout
  kg_regfile_banks u_banks (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_request  ((read_state == READ_LOOKUP) && read_decode.bank),
      .read_addr     (read_decode.bank_addr),
      .read_grant    (read_bank_grant),
      .write_fetch   (write_state == WRITE_BANK_READ),
      .write_store   (write_state == WRITE_BANK_STORE),
      .write_addr    (write_decode.bank_addr),
      .write_data    (bank_merge),
      .write_grant   (write_bank_grant),
      .rdata         (bank_rdata),
      .commit_start  (write_commit && !commit_busy),
      .commit_channel(w_data[CHANNEL_W-1:0] & {CHANNEL_W{w_strb[0]}}),
      .commit_op     (host_cmd_e'(w_data[10:8] & {3{w_strb[1]}})),
      .commit_rates  (w_data[11] && w_strb[1]),
      .commit_busy   (commit_busy),
      .host_cmds     (host_cmds)
  );

  // Write sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state <= WRITE_IDLE;
      b_valid <= 1'b0;
      b_resp <= AXI_RESP_OKAY;
    end else begin
      if (s_axil_bvalid && s_axil_bready) b_valid <= 1'b0;
      case (write_state)
        WRITE_IDLE: begin
          if (write_go) begin
            if (write_decode.bank) begin
              write_state <= WRITE_BANK_READ;
            end else begin
              b_valid <= 1'b1;
              b_resp  <= write_decode.mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
            end
          end
        end
        WRITE_BANK_READ: if (write_bank_grant) write_state <= WRITE_BANK_WAIT;
        WRITE_BANK_WAIT: write_state <= WRITE_BANK_STORE;
        WRITE_BANK_STORE: begin
          if (write_bank_grant) begin
            write_state <= WRITE_IDLE;
            b_valid <= 1'b1;
            b_resp <= AXI_RESP_OKAY;
          end
        end
        default: write_state <= WRITE_IDLE;
      endcase
    end
  end

  // Merge strobed bytes into the fetched bank word
  always_ff @(posedge clk) begin
    if (write_state == WRITE_BANK_WAIT) begin
      bank_merge <= ((bank_rdata & ~write_mask) | (w_data & write_mask)) & BANK_MASKS[write_decode.bank_word];
    end
  end

  // Configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_cfg <= '0;
      loop_cfg <= '0;
      loop_cfg.apply_delay <= 16'(DEFAULT_APPLY_DELAY);
      meas_cfg <= '0;
      ring_cfg <= '0;
      raw_cfg <= '0;
      pps_cfg <= '0;
      handoff_cfg <= '0;
      reacq_cfg <= '0;
      acq_enable <= 1'b0;
      job_window <= '0;
      irq_enable <= '0;
    end else if (write_register && write_decode.present) begin
      if (aw_addr[15:8] == FE_PAGE) begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          if (int'(aw_addr[6]) == antenna) begin
            case (aw_addr[5:2])
              4'd0: begin
                fe_cfg[antenna].dc_enable <= write_merged[0];
                fe_cfg[antenna].dc_shift <= write_merged[7:4];
                fe_cfg[antenna].blank_enable <= write_merged[8];
                fe_cfg[antenna].agc_enable <= write_merged[9];
                fe_cfg[antenna].gain_override <= write_merged[16];
                fe_cfg[antenna].gain_value <= write_merged[29:24];
              end
              4'd1: fe_cfg[antenna].blank_threshold <= write_merged[5:0];
              4'd2: begin
                fe_cfg[antenna].agc_window_log2 <= write_merged[4:0];
                fe_cfg[antenna].agc_level <= write_merged[13:8];
                fe_cfg[antenna].agc_target <= write_merged[31:16];
              end
              default: ;
            endcase
          end
        end
      end else if (aw_addr[15:8] == RING_PAGE) begin
        for (int ring = 0; ring < NUM_RINGS; ring++) begin
          if (int'(aw_addr[7:6]) == ring) begin
            case (aw_addr[5:2])
              4'd0: begin
                ring_cfg[ring].enable <= write_merged[0];
                ring_cfg[ring].writeback_enable <= write_merged[1];
              end
              4'd1: ring_cfg[ring].base[31:0] <= write_merged;
              4'd2: ring_cfg[ring].base[39:32] <= write_merged[7:0];
              4'd3: ring_cfg[ring].size <= write_merged[15:0];
              4'd4: ring_cfg[ring].read_index <= write_merged[15:0];
              4'd5: ring_cfg[ring].writeback_addr[31:0] <= write_merged;
              4'd6: ring_cfg[ring].writeback_addr[39:32] <= write_merged[7:0];
              default: ;
            endcase
          end
        end
      end else begin
        case (aw_addr)
          ADDR_IRQ_ENABLE: irq_enable <= write_merged[NUM_IRQ-1:0];
          ADDR_LOOP_APPLY_DELAY: loop_cfg.apply_delay <= write_merged[15:0];
          ADDR_LOOP_SYNC_CTRL: begin
            loop_cfg.sync_enable <= write_merged[0];
            loop_cfg.sync_signs <= write_merged[15:8];
            loop_cfg.sync_threshold <= write_merged[23:16];
            loop_cfg.sync_margin <= write_merged[31:24];
          end
          ADDR_HANDOFF_SETUP: begin
            handoff_cfg.code_spacing <= write_merged[7:0];
            handoff_cfg.subc_spacing <= write_merged[15:8];
          end
          ADDR_HANDOFF_LOOP_CFG0: begin
            handoff_cfg.loop_cfg.pll_k1 <= write_merged[15:0];
            handoff_cfg.loop_cfg.pll_k2 <= write_merged[31:16];
          end
          ADDR_HANDOFF_LOOP_CFG1: begin
            handoff_cfg.loop_cfg.pll_k3 <= write_merged[15:0];
            handoff_cfg.loop_cfg.fll_k1 <= write_merged[31:16];
          end
          ADDR_HANDOFF_LOOP_CFG2: begin
            handoff_cfg.loop_cfg.fll_k2 <= write_merged[15:0];
            handoff_cfg.loop_cfg.dll_k1 <= write_merged[31:16];
          end
          ADDR_HANDOFF_LOOP_CFG3: handoff_cfg.loop_cfg.sll_k1 <= write_merged[15:0];
          ADDR_HANDOFF_LOCK_CFG: begin
            handoff_cfg.loop_cfg.coherent_epochs <= write_merged[3:0];
            handoff_cfg.loop_cfg.lock_count <= write_merged[11:4];
            handoff_cfg.loop_cfg.reacquire <= write_merged[12];
            handoff_cfg.loop_cfg.stream_mode <= write_merged[13];
            handoff_cfg.loop_cfg.cn0_lock_min <= write_merged[31:16];
          end
          ADDR_REACQ_SEARCH: begin
            reacq_cfg.coarse_bins  <= write_merged[3:0];
            reacq_cfg.noncoh_count <= write_merged[6:4];
            reacq_cfg.power_shift  <= write_merged[12:8];
          end
          ADDR_REACQ_THRESHOLDS: begin
            reacq_cfg.t1 <= write_merged[15:0];
            reacq_cfg.t2 <= write_merged[31:16];
          end
          ADDR_MEAS_CTRL: meas_cfg.enable <= write_merged[0];
          ADDR_MEAS_START_LO: meas_cfg.start_sample[31:0] <= write_merged;
          ADDR_MEAS_START_HI: meas_cfg.start_sample[47:32] <= write_merged[15:0];
          ADDR_MEAS_PERIOD: meas_cfg.period <= write_merged;
          ADDR_RAW_CTRL: begin
            raw_cfg.arm <= write_merged[0];
            raw_cfg.antenna <= write_merged[1];
            raw_cfg.source <= raw_source_e'(write_merged[2]);
            raw_cfg.continuous <= write_merged[3];
          end
          ADDR_RAW_START_LO: raw_cfg.start_sample[31:0] <= write_merged;
          ADDR_RAW_START_HI: raw_cfg.start_sample[47:32] <= write_merged[15:0];
          ADDR_RAW_LENGTH: raw_cfg.length_blocks <= write_merged;
          ADDR_PPS_CTRL: begin
            pps_cfg.enable <= write_merged[0];
            pps_cfg.polarity <= write_merged[1];
            pps_cfg.cycle <= write_merged[12:8];
            pps_cfg.width <= write_merged[31:16];
          end
          ADDR_PPS_FIRST_LO: pps_cfg.first_sample[31:0] <= write_merged;
          ADDR_PPS_FIRST_HI: pps_cfg.first_sample[47:32] <= write_merged[15:0];
          ADDR_PPS_PERIOD: pps_cfg.period <= write_merged;
          ADDR_PPS_CORRECTION: pps_cfg.correction <= write_merged[15:0];
          ADDR_ACQ_CTRL: acq_enable <= write_merged[0];
          ADDR_JOB_CTRL: begin
            job_window.tag <= write_merged[7:0];
            job_window.antenna <= write_merged[8];
            job_window.new_snapshot <= write_merged[9];
            job_window.handoff <= write_merged[10];
            job_window.auto_assign <= write_merged[11];
            job_window.channel <= write_merged[21:16];
          end
          ADDR_JOB_PILOT_CODE: begin
            job_window.pilot_code.w <= write_merged[12:0];
            job_window.pilot_code.p <= write_merged[29:16];
          end
          ADDR_JOB_DATA_CODE: begin
            job_window.data_code.w <= write_merged[12:0];
            job_window.data_code.p <= write_merged[29:16];
          end
          ADDR_JOB_SEC_CODE: begin
            job_window.sec_code.w <= write_merged[10:0];
            job_window.sec_code.p <= write_merged[27:16];
          end
          ADDR_JOB_DOPPLER: begin
            job_window.centre_doppler <= write_merged[15:0];
            job_window.coarse_bins <= write_merged[19:16];
          end
          ADDR_JOB_BLOCKS: begin
            job_window.first_block <= write_merged[8:0];
            job_window.last_block  <= write_merged[24:16];
          end
          ADDR_JOB_SEARCH: begin
            job_window.noncoh_count <= write_merged[2:0];
            job_window.power_shift  <= write_merged[12:8];
          end
          ADDR_JOB_THRESHOLDS: begin
            job_window.t1 <= write_merged[15:0];
            job_window.t2 <= write_merged[31:16];
          end
          default: ;
        endcase
      end
    end
  end

  // Write-only strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_clear_pulse <= 1'b0;
      event_pop_pulse <= 1'b0;
      steer_pulse <= 1'b0;
      tmark_ack_pulse <= 1'b0;
      job_valid <= 1'b0;
    end else begin
      acq_clear_pulse <= write_register && (aw_addr == ADDR_ACQ_CLEAR) && write_strobe_bit;
      event_pop_pulse <= write_register && (aw_addr == ADDR_EVENT_POP) && write_strobe_bit;
      steer_pulse <= write_register && write_decode.present && (aw_addr == ADDR_PPS_STEER) && write_strobe_bit;
      tmark_ack_pulse <= write_register && write_decode.present && (aw_addr == ADDR_TMARK_ACK) && write_strobe_bit;
      job_valid <= write_register && (aw_addr == ADDR_JOB_PUSH) && write_strobe_bit;
    end
  end

  // Take the job window at the push, so later window writes do not reach the queued job
  always_ff @(posedge clk) begin
    if (write_register && (aw_addr == ADDR_JOB_PUSH)) begin
      job_data <= job_window;
      job_data.reacq <= 1'b0;
      job_data.gen <= '0;
    end
  end

  assign host_jobs.valid = job_valid;
  assign host_jobs.data  = job_data;

  // Interrupt status and commit errors
  logic [NUM_IRQ-1:0] irq_events;
  logic [NUM_IRQ-1:0] irq_clear;
  logic write_irq_status;
  logic write_cmd_status;

  assign write_irq_status = write_register && (aw_addr == ADDR_IRQ_STATUS);
  assign write_cmd_status = write_register && (aw_addr == ADDR_CMD_STATUS);

  always_comb begin
    irq_events = csr.irq_event;
    irq_events[IRQ_CMD_ERROR] = csr.irq_event[IRQ_CMD_ERROR] || commit_refuse;
    irq_clear = write_irq_status ? (w_data[NUM_IRQ-1:0] & write_mask[NUM_IRQ-1:0]) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      cmd_refused <= 1'b0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_events;
      if (commit_refuse) cmd_refused <= 1'b1;
      else if (write_cmd_status && w_data[1] && w_strb[0]) cmd_refused <= 1'b0;
      irq <= |(irq_status & irq_enable);
    end
  end

  // Read sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      r_valid <= 1'b0;
      r_resp <= AXI_RESP_OKAY;
      sample_hi_latch <= '0;
      meas_last_hi_latch <= '0;
      tmark_hi_latch <= '0;
      pps_last_hi_latch <= '0;
    end else begin
      if (s_axil_rvalid && s_axil_rready) r_valid <= 1'b0;
      case (read_state)
        READ_IDLE: if (s_axil_arvalid && s_axil_arready) read_state <= READ_LOOKUP;
        READ_LOOKUP: begin
          if (read_register) begin
            read_state <= READ_IDLE;
            r_valid <= 1'b1;
            r_resp <= read_decode.mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
            case (rd_addr)
              ADDR_SAMPLE_LO: sample_hi_latch <= csr.time_status.sample_n[47:32];
              ADDR_MEAS_LAST_LO: meas_last_hi_latch <= csr.meas_status.last_epoch[47:32];
              ADDR_TMARK_SAMPLE_LO: tmark_hi_latch <= HAS_TIMING_PORTS ? csr.time_mark_status.sample_n[47:32] : '0;
              ADDR_PPS_LAST_LO: pps_last_hi_latch <= HAS_TIMING_PORTS ? csr.pps_status.pps_last_sample[47:32] : '0;
              default: ;
            endcase
          end else if (read_bank_grant) begin
            read_state <= READ_BANK_WAIT;
          end
        end
        READ_BANK_WAIT: begin
          read_state <= READ_IDLE;
          r_valid <= 1'b1;
          r_resp <= AXI_RESP_OKAY;
        end
        default:   read_state <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) rd_addr <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
    if (read_register) begin
      r_data <= read_decode.present ? view_value[0] : '0;
    end else if (read_state == READ_BANK_WAIT) begin
      r_data <= bank_rdata & BANK_MASKS[read_decode.bank_word];
    end
  end

  // Unit configuration
  pps_cfg_t pps_out;

  always_comb begin
    pps_out = pps_cfg;
    pps_out.steer_write = steer_pulse;
    pps_out.time_mark_ack = tmark_ack_pulse;
  end

  assign csr.fe_cfg = fe_cfg;
  assign csr.loop_cfg = loop_cfg;
  assign csr.meas_cfg = meas_cfg;
  assign csr.ring_cfg = ring_cfg;
  assign csr.raw_cfg = raw_cfg;
  assign csr.pps_cfg = HAS_TIMING_PORTS ? pps_out : '0;
  assign csr.handoff_cfg = handoff_cfg;
  assign csr.reacq_cfg = reacq_cfg;
  assign csr.acq_cfg = '{enable: acq_enable, counter_clear: acq_clear_pulse};
  assign csr.event_pop = event_pop_pulse;

endmodule
