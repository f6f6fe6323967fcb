// Acquisition job control

module kg_acq_ctrl
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int SNAPSHOT_SAMPLES = ACQ_SNAPSHOT_SAMPLES,
    localparam int RING_SAMPLES     = ACQ_SNAPSHOTS_PER_BANK * SNAPSHOT_SAMPLES,
    localparam int RING_W           = $clog2(RING_SAMPLES + 1)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
           kg_stream_if.sink                                  jobs,
    input  acq_hint_t                                         hint,
           kg_stream_if.source                                results,
    input  acq_cfg_t                                          cfg,
    output acq_status_t                                       status,
    output logic                                              done_event,
           kg_stream_if.source                                passes,
    input  logic                                              pass_done,
    input  logic                                              pass_done_bank,
    input  logic                                              accumulating,
           kg_stream_if.sink                                  peaks,
    output logic                                              capture_enable,
    output logic               [ANTENNA_W-1:0]                capture_antenna,
    output logic                                              freeze,
    output logic               [          1:0]                read_hold,
    input  logic                                              capture_bank,
    input  logic                                              frozen_valid,
    input  logic               [          1:0][ANTENNA_W-1:0] bank_antenna,
    input  logic               [          1:0][   RING_W-1:0] bank_count,
    input  sample_n_t          [          1:0]                bank_last_n,
    output acq_banks_t                                        banks
);

  localparam int JOBS_IN_FLIGHT = 2;
  localparam int OUTSTANDING_W = 3;

  // Code Doppler per fine bin, 2^-48 chip per decimated sample
  localparam longint CODE_DOPPLER_SCALE = 2_791_666;
  localparam logic [CODE_RATE_W-1:0] CODE_RATE_BASE = CODE_RATE_W'(1 << 30);
  localparam longint CARRIER_BIN_RATE = 65_600;
  localparam int GROUP_DELAY_SAMPLES = 3 * DECIMATION;
  localparam logic [N0_FRAC_W-1:0] GROUP_DELAY_FRAC = N0_FRAC_W'(128);

  typedef enum logic [2:0] {
    CTRL_IDLE    = 3'd0,
    CTRL_RESOLVE = 3'd1,
    CTRL_WINDOW  = 3'd2,
    CTRL_RATES   = 3'd3,
    CTRL_ISSUE   = 3'd4
  } ctrl_state_e;

  ctrl_state_e                     state;

  // Current job, limits applied
  acq_job_t                        job;
  logic        [              2:0] job_noncoh;
  logic        [              3:0] job_coarse;
  logic        [  ACQ_BLOCK_W-1:0] job_first_block;
  logic        [  ACQ_BLOCK_W-1:0] job_last_block;
  logic                            job_bank;
  logic        [   SNAP_IDX_W-1:0] job_first_snapshot;

  // Pass sequence
  logic        [  ACQ_BLOCK_W-1:0] block;
  logic        [              3:0] coarse_index;
  logic        [   SNAP_IDX_W-1:0] snapshot;
  logic signed [     COARSE_W-1:0] coarse_bin;
  doppler_t                        tile_doppler;
  logic signed [  CARR_RATE_W-1:0] carr_rate;
  logic signed [             47:0] code_doppler_product;
  logic signed [             31:0] code_doppler;
  logic        [  CODE_RATE_W-1:0] code_rate;
  logic        [              2:0] rate_step;

  // Jobs in flight, oldest first
  acq_job_t                        context_job          [JOBS_IN_FLIGHT];
  sample_n_t                       context_n0           [JOBS_IN_FLIGHT];
  logic        [    ANTENNA_W-1:0] context_antenna      [JOBS_IN_FLIGHT];
  logic                            context_read;
  logic        [              1:0] in_flight;

  // Passes held by the array, per bank
  logic        [OUTSTANDING_W-1:0] outstanding          [             2];

  logic        [       RING_W-1:0] need;
  logic                            reuse_ok;
  logic                            frozen_ok;
  logic                            fresh_ok;
  logic                            job_take;
  logic                            pass_take;
  logic                            last_snapshot;
  logic                            last_coarse;
  logic                            last_block;
  logic                            result_push;
  acq_result_t                     result;
  logic                            result_valid;

  assign job_take = jobs.valid && jobs.ready;
  assign pass_take = passes.valid && passes.ready;
  assign jobs.ready = rst_n && cfg.enable && (state == CTRL_IDLE) && (in_flight < 2'(JOBS_IN_FLIGHT));

  // Limit the job's counts
  function automatic logic [2:0] noncoh_limit(input logic [2:0] value);
    if (value == '0) return 3'd1;
    if (value > 3'(ACQ_SNAPSHOTS_PER_BANK)) return 3'(ACQ_SNAPSHOTS_PER_BANK);
    return value;
  endfunction

  function automatic logic [3:0] coarse_limit(input logic [3:0] value);
    if (value == '0) return 4'd1;
    if (value > 4'(ACQ_MAX_COARSE_BINS)) return 4'(ACQ_MAX_COARSE_BINS);
    return value;
  endfunction

  function automatic logic [ACQ_BLOCK_W-1:0] block_limit(input logic [ACQ_BLOCK_W-1:0] value);
    if (value >= ACQ_BLOCK_W'(ACQ_BLOCKS)) return ACQ_BLOCK_W'(ACQ_BLOCKS - 1);
    return value;
  endfunction

  // Samples from the window's first sample to the newest write, group delay added
  function automatic sample_n_t window_age(input logic [SNAP_IDX_W-1:0] first);
    return sample_n_t'((longint'(RING_SAMPLES) - 1 - longint'(first) * SNAPSHOT_SAMPLES) * DECIMATION +
                       longint'(GROUP_DELAY_SAMPLES));
  endfunction

  // Samples the job needs in one bank
  always_comb begin
    need = '0;
    for (int count = 1; count <= ACQ_SNAPSHOTS_PER_BANK; count++) begin
      if (int'(job_noncoh) == count) need = RING_W'(count * SNAPSHOT_SAMPLES);
    end
  end

  // Match each bank against the job
  assign frozen_ok = frozen_valid && (bank_antenna[!capture_bank] == job.antenna) &&
      (bank_count[!capture_bank] >= need);
  assign fresh_ok = (bank_antenna[capture_bank] == job.antenna) && (bank_count[capture_bank] >= need) &&
      (capture_antenna == job.antenna);

  // Keep a new-snapshot job off the frozen bank, since its samples may predate the request
  assign reuse_ok = frozen_ok && !job.new_snapshot;

  assign freeze = (state == CTRL_RESOLVE) && !reuse_ok && fresh_ok;

  assign last_snapshot = (snapshot == SNAP_IDX_W'(ACQ_SNAPSHOTS_PER_BANK - 1));
  assign last_coarse = (coarse_index == job_coarse - 1'b1);
  assign last_block = (block == job_last_block);

  // Sequence jobs and passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CTRL_IDLE;
    end else begin
      case (state)
        CTRL_IDLE: begin
          if (job_take) state <= CTRL_RESOLVE;
        end

        CTRL_RESOLVE: begin
          if (reuse_ok || fresh_ok) state <= CTRL_WINDOW;
        end

        CTRL_WINDOW: begin
          state <= CTRL_RATES;
        end

        CTRL_RATES: begin
          if (rate_step == 3'd4) state <= CTRL_ISSUE;
        end

        CTRL_ISSUE: begin
          if (pass_take && last_snapshot) begin
            if (!last_coarse || !last_block) begin
              state <= CTRL_RATES;
            end else begin
              state <= CTRL_IDLE;
            end
          end
        end

        default: state <= CTRL_IDLE;
      endcase
    end
  end

  // Latch the job
  always_ff @(posedge clk) begin
    if (job_take) begin
      job             <= jobs.data;
      job_noncoh      <= noncoh_limit(jobs.data.noncoh_count);
      job_coarse      <= coarse_limit(jobs.data.coarse_bins);
      job_first_block <= block_limit(jobs.data.first_block);
      job_last_block  <= block_limit(jobs.data.last_block);
    end
  end

  // Choose the bank
  always_ff @(posedge clk) begin
    if (state == CTRL_RESOLVE) begin
      job_bank           <= reuse_ok ? !capture_bank : capture_bank;
      job_first_snapshot <= SNAP_IDX_W'(ACQ_SNAPSHOTS_PER_BANK - int'(job_noncoh));
    end
  end

  // Step through snapshots, coarse bins and blocks
  always_ff @(posedge clk) begin
    if (state == CTRL_WINDOW) begin
      block        <= job_first_block;
      coarse_index <= '0;
      snapshot     <= job_first_snapshot;
    end else if (pass_take) begin
      if (!last_snapshot) begin
        snapshot <= snapshot + 1'b1;
      end else begin
        snapshot <= job_first_snapshot;
        if (!last_coarse) begin
          coarse_index <= coarse_index + 1'b1;
        end else begin
          coarse_index <= '0;
          block        <= (block == ACQ_BLOCK_W'(ACQ_BLOCKS - 1)) ? '0 : block + 1'b1;
        end
      end
    end
  end

  // Work out the tile's rates over five cycles
  always_ff @(posedge clk) begin
    if (state != CTRL_RATES) begin
      rate_step <= '0;
    end else begin
      rate_step <= rate_step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == CTRL_RATES) begin
      case (rate_step)
        3'd0: begin
          coarse_bin <= COARSE_W'(signed'({1'b0, coarse_index}) - signed'({1'b0, job_coarse >> 1}));
        end
        3'd1: begin
          tile_doppler <= job.centre_doppler + DOPPLER_W'(16 * int'(coarse_bin));
        end
        3'd2: begin
          carr_rate <= CARR_RATE_W'(longint'(tile_doppler) * CARRIER_BIN_RATE);
          code_doppler_product <= 48'(longint'(tile_doppler) * CODE_DOPPLER_SCALE);
        end
        3'd3: begin
          code_doppler <= 32'((code_doppler_product + 48'sd32768) >>> 16);
        end
        default: begin
          code_rate <= CODE_RATE_BASE + CODE_RATE_W'(code_doppler);
        end
      endcase
    end
  end

  // Present the pass
  always_comb begin
    passes.data                = '0;
    passes.data.bank           = job_bank;
    passes.data.snapshot       = snapshot;
    passes.data.block          = block;
    passes.data.base_phase     = CODE_PHASE_W'(int'(block) * NUM_HYPOTHESES);
    passes.data.coarse_bin     = coarse_bin;
    passes.data.carr_rate      = carr_rate;
    passes.data.code_rate      = code_rate;
    passes.data.pilot_code     = job.pilot_code;
    passes.data.first_snapshot = (snapshot == job_first_snapshot);
    passes.data.last_snapshot  = last_snapshot;
    passes.data.first_tile     = (block == job_first_block) && (coarse_index == '0);
    passes.data.last_tile      = last_block && last_coarse;
    passes.data.power_shift    = job.power_shift;
    passes.data.t1             = job.t1;
    passes.data.t2             = job.t2;
    passes.data.psum_buffer    = 1'b0;
  end

  assign passes.valid = (state == CTRL_ISSUE);

  // Hold capture into a bank while passes on it are offered or running, because a freeze hands the
  // searched bank back to capture while the array may still read it
  for (genvar bank = 0; bank < 2; bank++) begin : g_outstanding
    logic add;
    logic remove;
    assign add    = pass_take && (job_bank == 1'(bank));
    assign remove = pass_done && (pass_done_bank == 1'(bank));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[bank] <= '0;
      end else if (add && !remove) begin
        outstanding[bank] <= outstanding[bank] + 1'b1;
      end else if (remove && !add) begin
        outstanding[bank] <= outstanding[bank] - 1'b1;
      end
    end

    assign read_hold[bank] = (outstanding[bank] != '0) || (passes.valid && job_bank == 1'(bank));
  end

  // Steer the capture antenna
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_antenna <= '0;
    end else if (state == CTRL_RESOLVE) begin
      capture_antenna <= job.antenna;
    end else if (hint.valid) begin
      capture_antenna <= hint.antenna;
    end
  end

  assign capture_enable = cfg.enable;

  // Record the window of each job
  assign context_read = peaks.valid && peaks.ready;
  assign result_push = context_read;

  logic write_index;
  logic read_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= 1'b0;
      read_index  <= 1'b0;
      in_flight   <= '0;
    end else begin
      if (state == CTRL_WINDOW) write_index <= ~write_index;
      if (context_read) read_index <= ~read_index;
      if (job_take && !context_read) in_flight <= in_flight + 1'b1;
      else if (context_read && !job_take) in_flight <= in_flight - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == CTRL_WINDOW) begin
      context_job[write_index]     <= job;
      context_antenna[write_index] <= bank_antenna[job_bank];
      context_n0[write_index]      <= bank_last_n[job_bank] - window_age(job_first_snapshot);
    end
  end

  // Assemble the result
  always_comb begin
    result            = '0;
    result.job        = context_job[read_index];
    result.pass       = peaks.data.pass;
    result.n0         = context_n0[read_index];
    result.n0_frac    = GROUP_DELAY_FRAC;
    result.antenna    = context_antenna[read_index];
    result.noise_mean = peaks.data.noise_mean;
    for (int entry = 0; entry < ACQ_NUM_PEAKS; entry++) begin
      result.peaks[entry].power = peaks.data.peaks[entry].power;
      result.peaks[entry].code_phase = peaks.data.peaks[entry].code_phase;
      result.peaks[entry].doppler    = context_job[read_index].centre_doppler + peaks.data.peaks[entry].doppler;
    end
  end

  assign peaks.ready = rst_n && (in_flight != '0) && (!result_valid || results.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      done_event   <= 1'b0;
    end else begin
      done_event <= result_push;
      if (result_push) result_valid <= 1'b1;
      else if (results.ready) result_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (result_push) results.data <= result;
  end

  assign results.valid = result_valid;

  // Whole snapshots held by a bank
  function automatic logic [2:0] snapshots_held(input logic [RING_W-1:0] count);
    logic [2:0] held;
    held = '0;
    for (int snapshots = 1; snapshots <= ACQ_SNAPSHOTS_PER_BANK; snapshots++) begin
      if (count >= RING_W'(snapshots * SNAPSHOT_SAMPLES)) held = 3'(snapshots);
    end
    return held;
  endfunction

  // Report the frozen window and the capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      banks <= '0;
    end else begin
      banks.frozen_valid <= frozen_valid;
      banks.frozen_antenna <= bank_antenna[!capture_bank];
      banks.frozen_snapshots <= snapshots_held(bank_count[!capture_bank]);
      banks.frozen_last_n0 <= bank_last_n[!capture_bank] - window_age(
          SNAP_IDX_W'(ACQ_SNAPSHOTS_PER_BANK - 1)
      );
      banks.capture_antenna <= bank_antenna[capture_bank];
      banks.capture_snapshots <= snapshots_held(bank_count[capture_bank]);
    end
  end

  // Count cycles, passes and jobs
  logic [       31:0] accum_cycles;
  logic [       31:0] active_cycles;
  logic [       31:0] passes_done;
  logic [COUNT_W-1:0] jobs_done;
  logic               job_active;

  assign job_active = (in_flight != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.counter_clear) begin
      accum_cycles  <= '0;
      active_cycles <= '0;
      passes_done   <= '0;
      jobs_done     <= '0;
    end else begin
      if (accumulating && (accum_cycles != '1)) accum_cycles <= accum_cycles + 1'b1;
      if (job_active && (active_cycles != '1)) active_cycles <= active_cycles + 1'b1;
      if (pass_done && (passes_done != '1)) passes_done <= passes_done + 1'b1;
      if (result_push && (jobs_done != '1)) jobs_done <= jobs_done + 1'b1;
    end
  end

  // Report bank and job state
  always_comb begin
    status                            = '0;
    status.busy                       = (outstanding[0] != '0) || (outstanding[1] != '0);
    status.job_active                 = job_active;
    status.bank_frozen[!capture_bank] = frozen_valid;
    status.capture_antenna            = bank_antenna[capture_bank];
    status.accum_cycles               = accum_cycles;
    status.active_cycles              = active_cycles;
    status.passes_done                = passes_done;
    status.jobs_done                  = jobs_done;
  end

endmodule
