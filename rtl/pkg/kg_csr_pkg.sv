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
    logic [COUNT_W-1:0] overflow_count;
    logic [COUNT_W-1:0] underrun_count;
    logic [COUNT_W-1:0] realign_count;
    logic [31:0]        blank_count;
    logic [31:0]        agc_high_count;
    logic [GAIN_W-1:0]  gain;
    logic signed [15:0] dc_i;
    logic signed [15:0] dc_q;
    logic               paired;
  } fe_status_t;

  // Notch units: survey sections, lite pairs of sections
  typedef enum logic [1:0] {
    NOTCH_OFF    = 2'd0,
    NOTCH_AUTO   = 2'd1,
    NOTCH_FORCED = 2'd2,
    NOTCH_FIXED  = 2'd3
  } notch_mode_e;

  typedef struct packed {
    notch_mode_e                  mode;
    logic [NOTCH_A_W-1:0]         a;
    logic [NOTCH_SHIFT_W-1:0]     step_shift;
    logic [NOTCH_THRESHOLD_W-1:0] on_threshold;
    logic [NOTCH_THRESHOLD_W-1:0] off_threshold;
    logic [NOTCH_HOLD_W-1:0]      hold;
    notch_z_t                     fixed_z;
  } notch_unit_cfg_t;

  typedef struct packed {
    notch_unit_cfg_t [NOTCH_UNITS-1:0] unit;
    logic [31:0]                       settle;
    logic [NOTCH_GAIN_W-1:0]           level;
    logic                              gain_override;
    logic [NOTCH_GAIN_W-1:0]           gain_value;
  } notch_cfg_t;

  typedef struct packed {
    logic               notching;
    logic               xf_limit;
    logic [COUNT_W-1:0] engage_count;
    logic [COUNT_W-1:0] clip_count;
    notch_z_t           z;
  } notch_unit_status_t;

  typedef struct packed {
    notch_unit_status_t [NOTCH_UNITS-1:0] unit;
    logic [NOTCH_GAIN_W-1:0]              gain;
    logic [COUNT_W-1:0]                   clip_count;
    logic                                 flag;
  } notch_status_t;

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

  // Pull-in schedule of the loop engine
  localparam int PULLIN_DUMPS_W = 8;
  localparam int PULLIN_SHIFT_W = 2;
  localparam int PULLIN_SHIFT_MAX = 2;
  localparam int PULLIN_DLL_SHIFT_W = 3;
  localparam int PULLIN_SLL_SHIFT_W = 2;

  // Fields in the bit order of LOOP_PULLIN
  typedef struct packed {
    logic [PULLIN_SLL_SHIFT_W-1:0] sll_shift;
    logic [PULLIN_DLL_SHIFT_W-1:0] dll_shift;
    logic [PULLIN_SHIFT_W-1:0]     shift;
    logic [PULLIN_DUMPS_W-1:0]     dumps;
  } loop_pullin_cfg_t;

  localparam loop_pullin_cfg_t PULLIN_DEFAULT = '{
      sll_shift: 2'd3,
      dll_shift: 3'd3,
      shift: 2'd1,
      dumps: 8'd45
  };

  // Handoff loop settings after reset: PLL 10 Hz, first-order FLL 20 Hz, DLL 0.5 Hz and SLL 10 Hz at spacings
  // of 32, lock count 10 and 30 dB-Hz
  localparam loop_cfg_t HANDOFF_LOOP_DEFAULT = '{
      pll_k1: REAL_IF_INPUT ? 16'd8027 : 16'd3211,
      pll_k2: REAL_IF_INPUT ? 16'd12006 : 16'd4802,
      pll_k3: REAL_IF_INPUT ? 16'd17808 : 16'd7123,
      fll_k1: REAL_IF_INPUT ? 16'd14001 : 16'd5600,
      fll_k2: 16'd0,
      dll_k1: REAL_IF_INPUT ? 16'd3673 : 16'd1469,
      sll_k1: 16'd10485,
      coherent_epochs: 4'd1,
      lock_count: 8'd10,
      cn0_lock_min: CN0_W'(30 * 256),
      reacquire: 1'b0,
      stream_mode: 1'b0
  };

  // Loop engine
  typedef struct packed {
    logic [15:0]             apply_delay;
    logic                    sync_enable;
    logic [SYNC_COUNT_W-1:0] sync_signs;
    logic [SYNC_COUNT_W-1:0] sync_threshold;
    logic [SYNC_COUNT_W-1:0] sync_margin;
    loop_pullin_cfg_t        pullin;
  } loop_global_cfg_t;

  typedef struct packed {
    logic [31:0]        item_count;
    logic [15:0]        max_latency;
    logic [COUNT_W-1:0] loss_count;
    logic [COUNT_W-1:0] discard_count;
    logic [COUNT_W-1:0] sync_found_count;
    logic [COUNT_W-1:0] sync_failed_count;
    logic [COUNT_W-1:0] sync_stale_count;
    sync_result_t       sync_last;
  } loop_status_t;

  // Channel manager
  typedef struct packed {
    logic [MAX_CHANNELS-1:0] active;
    logic [MAX_CHANNELS-1:0] reacq_pending;
    logic [COUNT_W-1:0]      cmd_error_count;
    logic                    cmd_busy;
    logic [3:0]              job_level;
    logic [COUNT_W-1:0]      job_refused_count;
    logic [COUNT_W-1:0]      event_drop_count;
    logic                    event_valid;
    mgr_event_t              event_head;
  } mgr_status_t;

  // Settings that a handoff gives the channel it starts
  typedef struct packed {
    logic [SPACING_W-1:0] code_spacing;
    logic [SPACING_W-1:0] subc_spacing;
    loop_cfg_t            loop_cfg;
  } handoff_cfg_t;

  // Reacquisition search around a lost channel
  typedef struct packed {
    logic [3:0]                 coarse_bins;
    logic [2:0]                 noncoh_count;
    logic [4:0]                 power_shift;
    logic [3:0]                 retries;
    logic [ACQ_THRESHOLD_W-1:0] t1;
    logic [ACQ_THRESHOLD_W-1:0] t2;
  } reacq_cfg_t;

  // Acquisition engine
  typedef struct packed {
    logic enable;
    logic counter_clear;
  } acq_cfg_t;

  typedef struct packed {
    logic                 busy;
    logic                 job_active;
    logic [1:0]           bank_frozen;
    logic [ANTENNA_W-1:0] capture_antenna;
    logic [31:0]          accum_cycles;
    logic [31:0]          active_cycles;
    logic [31:0]          passes_done;
    logic [COUNT_W-1:0]   jobs_done;
  } acq_status_t;

  // Measurement epochs
  typedef struct packed {
    logic        enable;
    sample_n_t   start_sample;
    logic [31:0] period;
  } meas_cfg_t;

  typedef struct packed {
    logic [31:0] epoch_count;
    sample_n_t last_epoch;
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
    logic continuous;
  } raw_cfg_t;

  typedef struct packed {
    logic        busy;
    logic [31:0] blocks_done;
  } raw_status_t;

  // 1PPS and time mark
  typedef struct packed {
    logic                       enable;
    logic                       polarity;
    sample_n_t                  first_sample;
    logic [31:0]                period;
    logic [CYCLE_IN_SLOT_W-1:0] cycle;
    logic [15:0]                width;
    logic signed [15:0]         correction;
    logic                       steer_write;
    logic                       time_mark_ack;
  } pps_cfg_t;

  typedef struct packed {
    sample_n_t                  pps_last_sample;
    logic [CYCLE_IN_SLOT_W-1:0] pps_last_cycle;
    logic [31:0]                pps_count;
  } pps_status_t;

  typedef struct packed {
    sample_n_t                  sample_n;
    logic [CYCLE_IN_SLOT_W-1:0] cycle;
    logic [COUNT_W-1:0]         count;
    logic                       pending;
    logic                       overrun;
  } time_mark_status_t;

endpackage
