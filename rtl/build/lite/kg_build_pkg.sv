// Lite build parameters

package kg_build_pkg;

  localparam string BUILD_NAME = "lite";
  localparam int BUILD_ID = 1;

  localparam int NUM_ANTENNAS = 1;
  localparam bit REAL_IF_INPUT = 1'b1;
  localparam int RAW_SAMPLE_W = 2;
  localparam int CYCLES_PER_SAMPLE = 20;
  localparam int SAMPLE_RATE_HZ = 16_368_000;
  localparam int SAMPLES_PER_CHIP = 16;
  localparam int NUM_LANES = 2;
  localparam int CHANNELS_PER_LANE = 8;
  localparam bit FULL_QMBOC = 1'b0;
  localparam int DECIMATION = 4;
  localparam bit HAS_TIMING_PORTS = 1'b1;
  localparam int NUM_HYPOTHESES = 1024;
  localparam int NOTCH_LATENCY = 6;
  localparam int DEFAULT_APPLY_DELAY = 96;

endpackage
