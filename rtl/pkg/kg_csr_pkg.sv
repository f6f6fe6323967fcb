// Configuration and status records

package kg_csr_pkg;

  import kg_pkg::*;
  import kg_build_pkg::*;

  localparam int COUNT_W = 16;

  // Front end, one per antenna
  typedef struct packed {
    logic                dc_enable;
    logic [3:0]          dc_shift;
    logic                blank_enable;
    logic [SAMPLE_W-1:0] blank_threshold;
    logic                agc_enable;
    logic [4:0]          agc_window_log2;
    logic [SAMPLE_W-1:0] agc_level;
    logic [15:0]         agc_target;
    logic                gain_override;
    logic [GAIN_W-1:0]   gain_value;
  } fe_cfg_t;

  typedef struct packed {
    logic [COUNT_W-1:0]  overflow_count;
    logic [COUNT_W-1:0]  underrun_count;
    logic [COUNT_W-1:0]  realign_count;
    logic [31:0]         blank_count;
    logic [31:0]         agc_high_count;
    logic [GAIN_W-1:0]   gain;
    logic signed [15:0]  dc_i;
    logic signed [15:0]  dc_q;
    logic                paired;
  } fe_status_t;

  // Slot timer and sample time
  typedef struct packed {
    sample_n_t sample_n;
    logic      running;
  } time_status_t;

  // Lanes
  typedef struct packed {
    logic [COUNT_W-1:0] late_count;
    logic [COUNT_W-1:0] stale_count;
  } lane_status_t;

  // Loop engine
  typedef struct packed {
    logic [15:0] apply_delay;
  } loop_global_cfg_t;

  typedef struct packed {
    logic [31:0]        item_count;
    logic [15:0]        max_latency;
    logic [COUNT_W-1:0] loss_count;
    logic [COUNT_W-1:0] discard_count;
  } loop_status_t;

  // Channel manager
  typedef struct packed {
    logic [MAX_CHANNELS-1:0] active;
    logic [MAX_CHANNELS-1:0] reacq_pending;
    logic [COUNT_W-1:0]      cmd_error_count;
    logic                    cmd_busy;
  } mgr_status_t;

  // Measurement epochs
  typedef struct packed {
    logic        enable;
    sample_n_t   start_sample;
    logic [31:0] period;
  } meas_cfg_t;

  typedef struct packed {
    logic [31:0] epoch_count;
    sample_n_t   last_epoch;
    logic [COUNT_W-1:0] missed_count;
  } meas_status_t;

  // DMA rings
  localparam int RING_INDEX_W = 16;

  typedef struct packed {
    logic                    enable;
    logic [AXI_ADDR_W-1:0]   base;
    logic [RING_INDEX_W-1:0] size;
    logic [RING_INDEX_W-1:0] read_index;
    logic                    writeback_enable;
    logic [AXI_ADDR_W-1:0]   writeback_addr;
  } ring_cfg_t;

  typedef struct packed {
    logic [RING_INDEX_W-1:0] write_index;
    logic [COUNT_W-1:0]      drop_count;
    logic                    halted;
    logic [1:0]              error_resp;
    logic                    dropped;
  } ring_status_t;

  typedef enum logic {
    RAW_SOURCE_FIFO  = 1'b0,
    RAW_SOURCE_DECIM = 1'b1
  } raw_source_e;

  typedef struct packed {
    logic                 arm;
    logic [ANTENNA_W-1:0] antenna;
    raw_source_e          source;
    sample_n_t            start_sample;
    logic [31:0]          length_blocks;
    logic                 continuous;
  } raw_cfg_t;

  typedef struct packed {
    logic        busy;
    logic [31:0] blocks_done;
  } raw_status_t;

  // 1PPS and time mark
  typedef struct packed {
    logic                       enable;
    sample_n_t                  first_sample;
    logic [31:0]                period;
    logic [CYCLE_IN_SLOT_W-1:0] cycle;
    logic [15:0]                width;
  } pps_cfg_t;

  typedef struct packed {
    sample_n_t                  sample_n;
    logic [CYCLE_IN_SLOT_W-1:0] cycle;
    logic [COUNT_W-1:0]         count;
  } time_mark_status_t;

endpackage
