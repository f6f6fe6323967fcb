// Behavioural search array

module tb_acq_array_model
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter int SNAPSHOT_SAMPLES = 600,
    parameter int PREROLL_CYCLES   = 24
) (
    input  logic                      clk,
    input  logic                      rst_n,
           kg_stream_if.sink          passes,
           kg_acq_snap_if.array       snap,
    input  logic                [1:0] buf_free,
           kg_stream_if.source        done,
    output logic                      accumulating
);

  logic          running;
  acq_pass_t     current;
  int            stream_errors;

  // Samples of each finished pass, taken by the testbench
  acq_pass_t     finished_pass  [$];
  decim_sample_t finished_stream[$];

  assign passes.ready = rst_n && !running && (buf_free != 2'b00);
  assign accumulating = running && snap.valid;

  initial begin
    running       = 1'b0;
    stream_errors = 0;
    snap.start    = 1'b0;
    snap.bank     = 1'b0;
    snap.snapshot = '0;
    done.valid    = 1'b0;
    done.data     = '0;
  end

  // Run one pass at a time
  initial begin
    forever begin
      int received;

      @(posedge clk iff (rst_n && passes.valid && passes.ready));
      current = passes.data;
      current.psum_buffer = buf_free[0] ? 1'b0 : 1'b1;
      running <= 1'b1;

      // Pre-roll, then read the snapshot
      repeat (PREROLL_CYCLES) @(posedge clk);
      @(negedge clk);
      snap.start    = 1'b1;
      snap.bank     = current.bank;
      snap.snapshot = current.snapshot;
      @(negedge clk);
      snap.start = 1'b0;

      received   = 0;
      while (received < SNAPSHOT_SAMPLES) begin
        @(posedge clk);
        if (snap.valid) begin
          finished_stream.push_back(snap.sample);
          received++;
        end else if (received != 0) begin
          stream_errors++;
        end
      end

      // Stream must stop after the last sample
      @(posedge clk);
      if (snap.valid) stream_errors++;

      finished_pass.push_back(current);

      @(negedge clk);
      done.valid = 1'b1;
      done.data  = current;
      do @(posedge clk); while (!done.ready);
      @(negedge clk);
      done.valid = 1'b0;
      running    = 1'b0;
    end
  end

endmodule
