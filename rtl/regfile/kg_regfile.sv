// Register file

module kg_regfile
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_regfile_pkg::*;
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
      '{ADDR_LOOP_APPLY_DELAY, ADDR_LOOP_PULLIN},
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
    end else if (addr[15:7] == NOTCH_PAGE) begin
      result.mapped  = (addr[5:2] != NOTCH_WORD_GAP);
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

  // Register values at the read address and the write address
  word_t [1:0] view_value;
  word_t [1:0] mux_value;
  word_t [1:0] notch_value;

  kg_regfile_read_mux u_read_mux (
      .read_addr         (rd_addr),
      .write_addr        (aw_addr),
      .fe_cfg            (fe_cfg),
      .fe_status         (csr.fe_status),
      .time_status       (csr.time_status),
      .codegen_ready     (csr.codegen_ready),
      .lane_status       (csr.lane_status),
      .loop_cfg          (loop_cfg),
      .loop_status       (csr.loop_status),
      .mgr_status        (csr.mgr_status),
      .meas_cfg          (meas_cfg),
      .meas_status       (csr.meas_status),
      .ring_cfg          (ring_cfg),
      .ring_status       (csr.ring_status),
      .raw_cfg           (raw_cfg),
      .raw_status        (csr.raw_status),
      .pps_cfg           (pps_cfg),
      .pps_status        (csr.pps_status),
      .time_mark_status  (csr.time_mark_status),
      .handoff_cfg       (handoff_cfg),
      .reacq_cfg         (reacq_cfg),
      .acq_enable        (acq_enable),
      .acq_status        (csr.acq_status),
      .job_window        (job_window),
      .irq_status        (irq_status),
      .irq_enable        (irq_enable),
      .sample_hi_latch   (sample_hi_latch),
      .meas_last_hi_latch(meas_last_hi_latch),
      .tmark_hi_latch    (tmark_hi_latch),
      .pps_last_hi_latch (pps_last_hi_latch),
      .cmd_refused       (cmd_refused),
      .commit_busy       (commit_busy),
      .read_value        (mux_value[0]),
      .write_value       (mux_value[1])
  );

  assign view_value[0] = (rd_addr[15:7] == NOTCH_PAGE) ? notch_value[0] : mux_value[0];
  assign view_value[1] = (aw_addr[15:7] == NOTCH_PAGE) ? notch_value[1] : mux_value[1];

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

  // Notch settings and status
  kg_regfile_notch u_notch (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(write_register && write_decode.present),
      .write_addr  (aw_addr),
      .write_data  (write_merged),
      .read_addr   (rd_addr),
      .status      (csr.notch_status),
      .cfg         (csr.notch_cfg),
      .read_value  (notch_value[0]),
      .write_value (notch_value[1])
  );

  // Configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_cfg <= '0;
      loop_cfg <= '0;
      loop_cfg.apply_delay <= 16'(DEFAULT_APPLY_DELAY);
      loop_cfg.pullin <= PULLIN_DEFAULT;
      meas_cfg <= '0;
      ring_cfg <= '0;
      raw_cfg <= '0;
      pps_cfg <= '0;
      handoff_cfg <= '0;
      handoff_cfg.loop_cfg <= HANDOFF_LOOP_DEFAULT;
      reacq_cfg <= '0;
      acq_enable <= 1'b0;
      job_window <= '0;
      irq_enable <= '0;
    end else if (write_register && write_decode.present) begin
      if (aw_addr[15:8] == FE_PAGE && !aw_addr[7]) begin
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
          ADDR_LOOP_PULLIN: loop_cfg.pullin <= write_merged[$bits(loop_pullin_cfg_t)-1:0];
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
            reacq_cfg.retries      <= write_merged[19:16];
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
