// Acquisition engine types

package kg_acq_pkg;

  import kg_pkg::*;
  import kg_build_pkg::*;

  localparam int HYP_W = $clog2(NUM_HYPOTHESES);
  // Holds 4,092 wiped samples of magnitude up to 33 (levels up to 3, wipe |c| + |s| up to 11)
  localparam int PSUM_W = 19;
  localparam int WIPED_W = 7;
  localparam int ACQ_MS_W = 4;
  localparam int SNAP_IDX_W = 2;
  localparam int COARSE_W = 4;
  localparam int PSUM_BUFFERS = 2;

  typedef struct packed {
    logic signed [PSUM_W-1:0] i;
    logic signed [PSUM_W-1:0] q;
  } psum_t;

  // One search pass: one tile over one snapshot
  typedef struct packed {
    logic                          bank;
    logic [SNAP_IDX_W-1:0]         snapshot;
    logic [ACQ_BLOCK_W-1:0]        block;
    logic [CODE_PHASE_W-1:0]       base_phase;
    logic signed [COARSE_W-1:0]    coarse_bin;
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic [CODE_RATE_W-1:0]        code_rate;
    primary_code_t                 pilot_code;
    logic                          first_snapshot;
    logic                          last_snapshot;
    logic                          first_tile;
    logic                          last_tile;
    logic [4:0]                    power_shift;
    logic [ACQ_THRESHOLD_W-1:0]    t1;
    logic [ACQ_THRESHOLD_W-1:0]    t2;
    logic                          psum_buffer;
  } acq_pass_t;

  // Job outcome of the back end, Doppler relative to the job centre
  typedef struct packed {
    acq_peak_t [ACQ_NUM_PEAKS-1:0] peaks;
    logic [ACQ_POWER_W-1:0]        noise_mean;
    logic                          pass;
  } acq_peaks_t;

endpackage
