// Antenna sample clock and quantized samples

module kg_antenna_source
  import kg_tb_pkg::*;
#(
    parameter int ANTENNA = 0,
    parameter int CORE_PERIOD_PS = 3056,
    parameter int CYCLES_PER_SAMPLE = 8,
    parameter bit REAL_IF = 1'b0,
    parameter int HISTORY_DEPTH = 1 << 20
) (
    output logic       clk,
    output logic [7:0] sample,
    input  logic [5:0] gain
);
  timeunit 1ps; timeprecision 1ps;

  // Delays are computed at run time and are never zero
  /* verilator lint_off ZERODLY */

  // Sample indices and addresses are 64-bit while the parameters are 32-bit
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam longint PERIOD_PS = longint'(CORE_PERIOD_PS) * CYCLES_PER_SAMPLE;

  kg_b1c_generator generator;
  kg_quantizer quantizer;
  kg_tb_random jitter_random;
  longint phase_ps;
  int jitter_ps;
  longint edge_count;
  int rises_left = -1;
  logic [7:0] history[HISTORY_DEPTH];

  // Configure the clock before time zero ends
  function automatic void configure(kg_b1c_generator source, longint phase, int jitter, longint unsigned seed);
    generator = source;
    phase_ps = phase;
    jitter_ps = jitter;
    jitter_random = new(seed ^ 64'(ANTENNA + 17));
    quantizer = new(REAL_IF, source.noise_rms);
  endfunction

  // Hold the clock low after count more rising edges. The edges keep their place on the locked grid, so a
  // restarted clock stays in phase with the core
  function automatic void stop_after(int count);
    rises_left = count;
  endfunction

  function automatic void restart();
    rises_left = -1;
  endfunction

  function automatic logic [7:0] sent(longint k);
    return history[int'(k%HISTORY_DEPTH)];
  endfunction

  function automatic bit in_history(longint k);
    return k >= 0 && k <= edge_count && (edge_count - k) < HISTORY_DEPTH - 2;
  endfunction

  // Draw and quantize sample k
  task automatic prepare(longint k);
    real value_i;
    real value_q;
    logic [7:0] raw;
    if (generator == null) begin
      raw = '0;
    end else begin
      generator.sample(ANTENNA, k, value_i, value_q);
      quantizer.set_gain_code(int'(gain));
      quantizer.advance();
      raw = quantizer.quantize(value_i, value_q);
    end
    history[int'(k%HISTORY_DEPTH)] = raw;
    sample = raw;
  endtask

  // Rising edges at phase + k * period plus jitter, so the clock stays locked to the core
  initial begin
    longint ideal;
    longint target;
    clk = 1'b0;
    sample = '0;
    edge_count = 0;
    wait (generator != null);
    prepare(0);
    forever begin
      ideal  = phase_ps + edge_count * PERIOD_PS;
      target = ideal + ((jitter_ps > 0) ? longint'(jitter_random.range(-jitter_ps, jitter_ps)) : 0);
      if (target > $time) #(target - $time);
      if (rises_left != 0) clk = 1'b1;
      if (rises_left > 0) rises_left--;
      #(PERIOD_PS / 2);
      clk = 1'b0;
      edge_count++;
      prepare(edge_count);
    end
  end
endmodule
