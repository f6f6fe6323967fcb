// Acquisition back-end checker

module kg_acq_backend_chk
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          psum_valid,
    input logic                          psum_buffer,
    input logic       [    ACQ_MS_W-1:0] psum_ms,
    input logic       [PSUM_BUFFERS-1:0] buf_free,
    input logic                          passes_valid,
    input logic                          passes_ready,
    input acq_pass_t                     passes_data,
    input logic                          peaks_valid,
    input logic                          peaks_ready,
    input acq_peaks_t                    peaks_data,
    input logic                          feed_active,
    input logic                          read_buffer,
    input logic                          release_en,
    input logic                          release_buffer,
    input logic                          fft_in_valid,
    input logic       [             3:0] fft_in_pos,
    input logic                          noncoh_read,
    input logic                          noncoh_write
);

  // Handshakes hold until taken
  a_pass_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      passes_valid && !passes_ready |=> passes_valid && $stable(
      passes_data
  ));

  a_peaks_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      peaks_valid && !peaks_ready |=> peaks_valid && $stable(
      peaks_data
  ));

  // No new pass while a result waits
  a_no_pass_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) peaks_valid |-> !passes_ready);

  // Partials name a millisecond of the snapshot
  a_psum_ms :
  assert property (@(posedge clk) disable iff (!rst_n)
      psum_valid |-> int'(psum_ms) < ACQ_MS_PER_SNAPSHOT);

  // The array never writes the buffer being read
  a_write_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      psum_valid && feed_active |-> psum_buffer != read_buffer);

  // A pass arrives with its buffer written
  a_pass_buffer_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      passes_valid && passes_ready |-> !buf_free[passes_data.psum_buffer]);

  // A buffer frees only on release
  for (genvar buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin : g_buffer
    a_free_on_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        !buf_free[buffer] ##1 buf_free[buffer] |->
        $past(
        release_en
    ) && $past(
        release_buffer
    ) == 1'(buffer));
  end

  // Points enter the FFT in whole blocks of 16
  a_fft_block_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fft_in_valid ##1 fft_in_valid |-> fft_in_pos == '0);

  a_fft_block_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_in_valid ##1 fft_in_valid |-> fft_in_pos == $past(
      fft_in_pos
  ) + 1'b1);

  a_fft_block_end :
  assert property (@(posedge clk) disable iff (!rst_n) fft_in_valid ##1 !fft_in_valid |-> $past(
      fft_in_pos
  ) == '1);

  // The sum memory port serves one access a cycle
  a_noncoh_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(noncoh_read && noncoh_write));

endmodule
