// Reduced survey build for layout

package kg_build_pkg;

  localparam string BUILD_NAME = "survey-reduced";
  localparam int BUILD_ID = 2;

  localparam int NUM_ANTENNAS = 2;
  localparam bit REAL_IF_INPUT = 1'b0;
  localparam int RAW_SAMPLE_W = 8;
  localparam int CYCLES_PER_SAMPLE = 8;
  localparam int SAMPLE_RATE_HZ = 40_920_000;
  localparam int SAMPLES_PER_CHIP = 40;
  localparam int NUM_LANES = 1;
  localparam int CHANNELS_PER_LANE = 8;
  localparam bit FULL_QMBOC = 1'b1;
  localparam int DECIMATION = 10;
  localparam bit HAS_TIMING_PORTS = 1'b0;
  localparam int NUM_HYPOTHESES = 128;
  localparam int NOTCH_LATENCY = 4;
  localparam int DEFAULT_APPLY_DELAY = 240;

endpackage
