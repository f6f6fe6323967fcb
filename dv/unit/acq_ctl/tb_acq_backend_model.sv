// Behavioural FFT back end and tracker

module tb_acq_backend_model
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter int BUFFER_CYCLES = 40
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic               [1:0] buf_free,
           kg_stream_if.sink         passes,
           kg_stream_if.source       peaks
);

  int passes_in_job;

  initial begin
    buf_free      = 2'b11;
    peaks.valid   = 1'b0;
    peaks.data    = '0;
    passes_in_job = 0;
  end

  assign passes.ready = rst_n && !peaks.valid;

  // Hold the buffer a while, then report the job on its last pass
  initial begin
    forever begin
      acq_pass_t pass;
      @(posedge clk iff (rst_n && passes.valid && passes.ready));
      pass = passes.data;
      passes_in_job++;
      @(negedge clk);
      buf_free[pass.psum_buffer] = 1'b0;

      repeat (BUFFER_CYCLES) @(negedge clk);
      buf_free[pass.psum_buffer] = 1'b1;

      if (pass.last_tile && pass.last_snapshot) begin
        peaks.data  = expected_peaks(pass, passes_in_job);
        peaks.valid = 1'b1;
        do @(posedge clk); while (!peaks.ready);
        @(negedge clk);
        peaks.valid   = 1'b0;
        passes_in_job = 0;
      end
    end
  end

  // Peaks follow from the job's last pass and its pass count
  function automatic acq_peaks_t expected_peaks(acq_pass_t pass, int count);
    acq_peaks_t result;
    for (int entry = 0; entry < ACQ_NUM_PEAKS; entry++) begin
      result.peaks[entry].power      = ACQ_POWER_W'(1000 * (ACQ_NUM_PEAKS - entry) + count);
      result.peaks[entry].code_phase = pass.base_phase + CODE_PHASE_W'(3 * entry);
      result.peaks[entry].doppler    = doppler_t'(16 * int'(pass.coarse_bin) + entry - 8);
    end
    result.noise_mean = ACQ_POWER_W'(count);
    result.pass       = count[0];
    return result;
  endfunction

endmodule
