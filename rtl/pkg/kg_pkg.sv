// Shared types and widths

package kg_pkg;

  import kg_build_pkg::*;

  // Block identity
  localparam logic [31:0] BLOCK_MAGIC = 32'h4B47_B1C0;
  localparam logic [15:0] BLOCK_VERSION = 16'h0100;

  // Sample time
  localparam int SAMPLE_N_W = 48;
  localparam int SAMPLE_W = 6;
  localparam int DECIM_SAMPLE_W = 2;
  localparam int GAIN_W = 6;
  localparam int CYCLE_IN_SLOT_W = 5;

  typedef logic [SAMPLE_N_W-1:0] sample_n_t;
  typedef logic [RAW_SAMPLE_W-1:0] raw_sample_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } cplx_sample_t;

  typedef struct packed {
    logic signed [DECIM_SAMPLE_W-1:0] i;
    logic signed [DECIM_SAMPLE_W-1:0] q;
  } decim_sample_t;

  // Channel addressing
  localparam int NUM_CHANNELS = NUM_LANES * CHANNELS_PER_LANE;
  localparam int MAX_CHANNELS = 48;
  localparam int CHANNEL_W = 6;
  localparam int LANE_W = 3;
  localparam int SLOT_W = 3;
  localparam int GEN_W = 8;
  localparam int ANTENNA_W = 1;

  typedef logic [CHANNEL_W-1:0] channel_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [GEN_W-1:0] gen_t;

  // Ranging codes
  localparam int PRIMARY_N = 10243;
  localparam int PRIMARY_LEN = 10230;
  localparam int SECONDARY_N = 3607;
  localparam int SECONDARY_LEN = 1800;
  localparam int CHIPS_PER_MS = 1023;
  localparam int MS_PER_CODE = 10;

  localparam int PRIMARY_W_W = 13;
  localparam int PRIMARY_P_W = 14;
  localparam int SECONDARY_W_W = 11;
  localparam int SECONDARY_P_W = 12;
  localparam int CHIP_IDX_W = 14;
  localparam int MS_IDX_W = 4;
  localparam int SEC_IDX_W = 11;

  localparam int CODE_WORD_W = 32;
  localparam int PRIMARY_WORDS = (PRIMARY_N + CODE_WORD_W - 1) / CODE_WORD_W;
  localparam int SECONDARY_WORDS = (SECONDARY_N + CODE_WORD_W - 1) / CODE_WORD_W;
  localparam int CODE_ADDR_W = 9;

  typedef enum logic {
    STORE_PRIMARY   = 1'b0,
    STORE_SECONDARY = 1'b1
  } code_store_e;

  typedef struct packed {
    logic [PRIMARY_W_W-1:0] w;
    logic [PRIMARY_P_W-1:0] p;
  } primary_code_t;

  typedef struct packed {
    logic [SECONDARY_W_W-1:0] w;
    logic [SECONDARY_P_W-1:0] p;
  } secondary_code_t;

  // NCO formats
  localparam int CARR_PHASE_W = 32;
  localparam int CARR_RATE_W = 32;
  localparam int CARR_CYCLES_W = 32;
  localparam int CODE_FRAC_W = 32;
  localparam int CODE_RATE_W = 32;
  localparam int SUBC_OFS_W = 32;
  localparam int SPACING_W = 8;

  // Nominal code rate in chips per sample, scaled by 2^32
  localparam logic [CODE_RATE_W-1:0] CODE_RATE_NOMINAL = CODE_RATE_W'((64'd1 << 32) / SAMPLES_PER_CHIP);

  typedef struct packed {
    logic [CARR_PHASE_W-1:0]         carr_phase;
    logic signed [CARR_CYCLES_W-1:0] carr_cycles;
    logic signed [CARR_RATE_W-1:0]   carr_rate;
    logic [CODE_FRAC_W-1:0]          code_frac;
    logic [CHIP_IDX_W-1:0]           chip_idx;
    logic [MS_IDX_W-1:0]             ms_idx;
    logic [SEC_IDX_W-1:0]            sec_idx;
    logic [CODE_RATE_W-1:0]          code_rate;
    logic signed [SUBC_OFS_W-1:0]    subc_ofs;
  } nco_state_t;

  // Channel status
  localparam int CN0_W = 16;

  typedef enum logic [2:0] {
    TRACK_IDLE    = 3'd0,
    TRACK_PULL_IN = 3'd1,
    TRACK_LOCKED  = 3'd2,
    TRACK_LOST    = 3'd3
  } track_state_e;

  typedef struct packed {
    logic [CN0_W-1:0] cn0;
    track_state_e     state;
    logic             pll_lock;
    logic             fll_lock;
    logic             code_lock;
    logic             sec_sync;
    logic             polarity;
  } chan_status_t;

  // Correlator taps
  localparam int TAP_W = 32;
  localparam int TAP_DATA_P = 0;
  localparam int TAP_PILOT_P = 1;
  localparam int TAP_PILOT_E = 2;
  localparam int TAP_PILOT_L = 3;
  localparam int TAP_PILOT_SE = 4;
  localparam int TAP_PILOT_SL = 5;
  localparam int TAP_QMBOC_P = 6;
  localparam int NUM_TAPS = FULL_QMBOC ? 7 : 6;

  // Integer QMBOC prompt weights, near sqrt(29/44) : sqrt(1/11)
  localparam int QMBOC_WEIGHT_BOC11 = 8;
  localparam int QMBOC_WEIGHT_BOC61 = 3;

  typedef struct packed {
    logic signed [TAP_W-1:0] i;
    logic signed [TAP_W-1:0] q;
  } tap_acc_t;

  typedef tap_acc_t [NUM_TAPS-1:0] dump_taps_t;

  // Adaptive notch sections
  localparam int NOTCH_UNITS = 2;
  localparam int NOTCH_A_W = 4;
  localparam int NOTCH_A_MIN = 3;
  localparam int NOTCH_A_MAX = 8;
  localparam int NOTCH_SHIFT_W = 4;
  localparam int NOTCH_THRESHOLD_W = 16;
  localparam int NOTCH_HOLD_W = 16;
  localparam int NOTCH_GAIN_W = 8;
  localparam int NOTCH_SAMPLE_W = 10;
  localparam int NOTCH_SAMPLE_FRAC = 2;
  localparam int NOTCH_XF_W = 16;
  localparam int NOTCH_Z_W = 16;
  localparam int NOTCH_Z_FRAC = 14;
  localparam int NOTCH_Z_ACC_W = 24;
  localparam int NOTCH_Z_ACC_FRAC = 22;

  typedef struct packed {
    logic signed [NOTCH_Z_W-1:0] i;
    logic signed [NOTCH_Z_W-1:0] q;
  } notch_z_t;

  // Notch state change of one unit, with the first sample in the new state
  typedef struct packed {
    logic [ANTENNA_W-1:0] antenna;
    logic                 unit;
    logic                 notching;
    sample_n_t            sample_n;
  } notch_event_t;

  // Dump events
  typedef struct packed {
    lane_t                lane;
    slot_t                slot;
    gen_t                 gen;
    sample_n_t sample;
    logic                 epoch;
    logic [MS_IDX_W-1:0]  ms_idx;
    logic [SEC_IDX_W-1:0] sec_idx;
    logic                 sec_chip;
    logic [ANTENNA_W-1:0] antenna;
  } dump_event_t;

  // Lane updates
  typedef enum logic [1:0] {
    CMD_NONE  = 2'd0,
    CMD_START = 2'd1,
    CMD_STOP  = 2'd2,
    CMD_MOVE  = 2'd3
  } lane_cmd_e;

  typedef struct packed {
    lane_cmd_e            op;
    logic [ANTENNA_W-1:0] antenna;
    nco_state_t           nco;
    primary_code_t        data_code;
    primary_code_t        pilot_code;
    secondary_code_t      sec_code;
    logic [SPACING_W-1:0] code_spacing;
    logic [SPACING_W-1:0] subc_spacing;
    logic                 sub_dump;
  } lane_cmd_t;

  typedef struct packed {
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic [CODE_RATE_W-1:0]        code_rate;
    logic signed [SUBC_OFS_W-1:0]  subc_ofs;
    logic [SEC_IDX_W-1:0]          sec_adjust;
    logic                          sub_dump;
    chan_status_t                  status;
  } loop_update_t;

  // Acquisition-side command to a channel manager
  typedef enum logic [2:0] {
    HOST_CMD_NOP     = 3'd0,
    HOST_CMD_START   = 3'd1,
    HOST_CMD_STOP    = 3'd2,
    HOST_CMD_RELEASE = 3'd3,
    HOST_CMD_MOVE    = 3'd4,
    HOST_CMD_LOOP    = 3'd5
  } host_cmd_e;

  // Per-channel loop settings
  localparam int COEF_W = 16;

  typedef struct packed {
    logic [COEF_W-1:0] pll_k1;
    logic [COEF_W-1:0] pll_k2;
    logic [COEF_W-1:0] pll_k3;
    logic [COEF_W-1:0] fll_k1;
    logic [COEF_W-1:0] fll_k2;
    logic [COEF_W-1:0] dll_k1;
    logic [COEF_W-1:0] sll_k1;
    logic [3:0]        coherent_epochs;
    logic [7:0]        lock_count;
    logic [CN0_W-1:0]  cn0_lock_min;
    logic              reacquire;
    logic              stream_mode;
  } loop_cfg_t;

  // Committed host channel command
  typedef struct packed {
    host_cmd_e                     op;
    channel_t                      channel;
    logic [ANTENNA_W-1:0]          antenna;
    sample_n_t                     ref_sample;
    sample_n_t                     move_sample;
    logic [CHIP_IDX_W-1:0]         ref_chip;
    logic [CODE_FRAC_W-1:0]        ref_code_frac;
    logic [SEC_IDX_W-1:0]          ref_sec_idx;
    logic [MS_IDX_W-1:0]           ref_ms_idx;
    logic signed [CARR_RATE_W-1:0] carr_rate;
    primary_code_t                 data_code;
    primary_code_t                 pilot_code;
    secondary_code_t               sec_code;
    logic [SPACING_W-1:0]          code_spacing;
    logic [SPACING_W-1:0]          subc_spacing;
    loop_cfg_t                     loop_cfg;
    logic                          rates;
  } host_cmd_t;

  // Loop engine input items other than dumps
  typedef enum logic [2:0] {
    LOOP_ITEM_INIT     = 3'd0,
    LOOP_ITEM_SETTINGS = 3'd1,
    LOOP_ITEM_STOP     = 3'd2,
    LOOP_ITEM_RATES    = 3'd3
  } loop_item_e;

  typedef struct packed {
    loop_item_e                    kind;
    channel_t                      channel;
    gen_t                          gen;
    sample_n_t                     start_sample;
    logic [ANTENNA_W-1:0]          antenna;
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic [CODE_RATE_W-1:0]        code_rate;
    secondary_code_t               sec_code;
    loop_cfg_t                     cfg;
  } loop_cmd_t;

  // Loss-of-lock event to the channel manager, with the last code epoch for reacquisition
  typedef struct packed {
    channel_t                      channel;
    gen_t                          gen;
    logic [ANTENNA_W-1:0]          antenna;
    sample_n_t                     epoch_sample;
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic [CODE_RATE_W-1:0]        code_rate;
  } loss_event_t;

  // Secondary-code synchronizer
  localparam int SYNC_MAX_SIGNS = 128;
  localparam int SYNC_COUNT_W = 8;
  localparam int SEC_STORE_ADDR_W = 7;

  typedef struct packed {
    channel_t                  channel;
    gen_t                      gen;
    secondary_code_t           sec_code;
    logic [SYNC_COUNT_W-1:0]   count;
    logic [SEC_IDX_W-1:0]      start_idx;
    logic [SYNC_MAX_SIGNS-1:0] signs;
  } sync_req_t;

  typedef struct packed {
    channel_t                channel;
    gen_t                    gen;
    logic                    found;
    logic [SEC_IDX_W-1:0]    offset;
    logic                    polarity;
    logic [SYNC_COUNT_W-1:0] best_score;
    logic [SYNC_COUNT_W-1:0] second_score;
  } sync_result_t;

  // Acquisition jobs and results
  localparam int CODE_PHASES = 4 * PRIMARY_LEN;
  localparam int CODE_PHASE_W = 16;
  localparam int ACQ_SAMPLES_PER_MS = 4092;
  localparam int ACQ_MS_PER_SNAPSHOT = 10;
  localparam int ACQ_SNAPSHOT_SAMPLES = ACQ_SAMPLES_PER_MS * ACQ_MS_PER_SNAPSHOT;
  localparam int ACQ_SNAPSHOTS_PER_BANK = 4;
  localparam int ACQ_FINE_BINS = 16;
  localparam int ACQ_MAX_COARSE_BINS = 11;
  localparam int ACQ_BLOCKS = (CODE_PHASES + NUM_HYPOTHESES - 1) / NUM_HYPOTHESES;
  localparam int ACQ_BLOCK_W = 9;
  localparam int DOPPLER_W = 16;
  localparam int ACQ_POWER_W = 32;
  localparam int N0_FRAC_W = 8;
  localparam int ACQ_TAG_W = 8;
  localparam int ACQ_THRESHOLD_W = 16;
  localparam int ACQ_NUM_PEAKS = 4;

  // Doppler values count fine bins of 62.5 Hz, signed
  typedef logic signed [DOPPLER_W-1:0] doppler_t;

  typedef struct packed {
    logic [ACQ_TAG_W-1:0]       tag;
    logic [ANTENNA_W-1:0]       antenna;
    primary_code_t              pilot_code;
    primary_code_t              data_code;
    secondary_code_t            sec_code;
    doppler_t                   centre_doppler;
    logic [3:0]                 coarse_bins;
    logic [ACQ_BLOCK_W-1:0]     first_block;
    logic [ACQ_BLOCK_W-1:0]     last_block;
    logic [2:0]                 noncoh_count;
    logic [4:0]                 power_shift;
    logic [ACQ_THRESHOLD_W-1:0] t1;
    logic [ACQ_THRESHOLD_W-1:0] t2;
    logic                       new_snapshot;
    logic                       handoff;
    logic                       auto_assign;
    channel_t                   channel;
    logic                       reacq;
    gen_t                       gen;
  } acq_job_t;

  typedef struct packed {
    logic [ACQ_POWER_W-1:0]  power;
    logic [CODE_PHASE_W-1:0] code_phase;
    doppler_t                doppler;
  } acq_peak_t;

  typedef struct packed {
    acq_job_t                      job;
    logic                          pass;
    sample_n_t                     n0;
    logic [N0_FRAC_W-1:0]          n0_frac;
    logic [ANTENNA_W-1:0]          antenna;
    acq_peak_t [ACQ_NUM_PEAKS-1:0] peaks;
    logic [ACQ_POWER_W-1:0]        noise_mean;
  } acq_result_t;

  // Next job's antenna, told to the acquisition engine ahead of the job
  typedef struct packed {
    logic                 valid;
    logic [ANTENNA_W-1:0] antenna;
  } acq_hint_t;

  // Frozen window and capture of the acquisition engine
  typedef struct packed {
    logic                 frozen_valid;
    logic [ANTENNA_W-1:0] frozen_antenna;
    logic [2:0]           frozen_snapshots;
    sample_n_t            frozen_last_n0;
    logic [ANTENNA_W-1:0] capture_antenna;
    logic [2:0]           capture_snapshots;
  } acq_banks_t;

  // Channel-manager events to the host result queue
  typedef enum logic [2:0] {
    MGR_EVENT_RESULT     = 3'd0,
    MGR_EVENT_STARTED    = 3'd1,
    MGR_EVENT_LOST       = 3'd2,
    MGR_EVENT_RELEASED   = 3'd3,
    MGR_EVENT_NO_CHANNEL = 3'd4,
    MGR_EVENT_NOTCH      = 3'd5
  } mgr_event_e;

  // Channel manager decisions
  typedef enum logic [2:0] {
    ACTION_NONE,
    ACTION_START,
    ACTION_STOP,
    ACTION_MOVE,
    ACTION_SETTINGS,
    ACTION_RATES,
    ACTION_PREDICT
  } mgr_action_e;

  // Samples from the command pipeline's take of a prediction to the sample it predicts for
  localparam int MGR_PREDICT_AHEAD = 8;

  typedef struct packed {
    mgr_event_e  kind;
    channel_t    channel;
    gen_t        gen;
    acq_result_t result;
  } mgr_event_t;

  // Measurement capture from a lane
  typedef struct packed {
    logic                 active;
    gen_t                 gen;
    logic [ANTENNA_W-1:0] antenna;
    nco_state_t           nco;
    chan_status_t         status;
  } capture_t;

  // DMA entries
  localparam int ENTRY_W = 512;
  localparam int ENTRY_BYTES = ENTRY_W / 8;
  localparam int ENTRY_WORDS = ENTRY_W / 32;
  localparam int NUM_RINGS = 3;
  localparam int RING_MEAS = 0;
  localparam int RING_TRACK = 1;
  localparam int RING_RAW = 2;

  localparam logic [7:0] ENTRY_TYPE_MEAS = 8'h01;
  localparam logic [7:0] ENTRY_TYPE_TRACK = 8'h02;
  localparam logic [7:0] ENTRY_TYPE_RAW = 8'h03;
  localparam logic [7:0] ENTRY_TYPE_DUMP = 8'h04;

  typedef logic [ENTRY_W-1:0] entry_t;

  // Flag byte bits of record word 0
  localparam int FLAG_POLARITY = 0;
  localparam int FLAG_PLL_LOCK = 1;
  localparam int FLAG_FLL_LOCK = 2;
  localparam int FLAG_CODE_LOCK = 3;
  localparam int FLAG_SEC_SYNC = 4;
  localparam int FLAG_DISCARDED = 5;
  localparam int FLAG_EPOCH = 6;
  localparam int FLAG_SYMBOL = 7;

  // Measurement record, word 15 first
  typedef struct packed {
    logic [3:0][31:0]              reserved;
    logic [15:0]                   reserved_w11;
    logic [CN0_W-1:0]              cn0;
    logic signed [SUBC_OFS_W-1:0]  subc_ofs;
    logic [CODE_RATE_W-1:0]        code_rate;
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic signed [31:0]            carr_cycles;
    logic [31:0]                   carr_phase;
    logic [31:0]                   code_frac;
    logic [4:0]                    reserved_w4b;
    logic [SEC_IDX_W-1:0]          sec_idx;
    logic [1:0]                    reserved_w4a;
    logic [CHIP_IDX_W-1:0]         chip_idx;
    logic [5:0]                    reserved_w3;
    logic                          notch;
    logic                          antenna;
    logic [3:0]                    track_state;
    logic [3:0]                    ms_idx;
    logic [15:0]                   sample_hi;
    logic [31:0]                   sample_lo;
    logic [31:0]                   seq_num;
    logic [7:0]                    flags;
    logic [7:0]                    gen;
    logic [7:0]                    channel;
    logic [7:0]                    entry_type;
  } meas_record_t;

  // Tracking record, word 15 first
  typedef struct packed {
    logic signed [SUBC_OFS_W-1:0]  subc_ofs;
    logic [CODE_RATE_W-1:0]        code_rate;
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic signed [15:0]            coherent_disc;
    logic [CN0_W-1:0]              cn0;
    logic signed [15:0]            sll_disc;
    logic signed [15:0]            dll_disc;
    logic signed [15:0]            fll_disc;
    logic signed [15:0]            pll_disc;
    logic signed [31:0]            soft_symbol;
    logic signed [31:0]            data_q;
    logic signed [31:0]            data_i;
    logic signed [31:0]            pilot_q;
    logic signed [31:0]            pilot_i;
    logic [20:0]                   reserved_w4;
    logic [SEC_IDX_W-1:0]          sec_idx;
    logic [5:0]                    reserved_w3;
    logic                          sec_chip;
    logic                          antenna;
    logic [3:0]                    track_state;
    logic [3:0]                    ms_idx;
    logic [15:0]                   sample_hi;
    logic [31:0]                   sample_lo;
    logic [31:0]                   seq_num;
    logic [7:0]                    flags;
    logic [7:0]                    gen;
    logic [7:0]                    channel;
    logic [7:0]                    entry_type;
  } track_record_t;

  // Streamed dump record, word 15 first; taps are shifted right by tap_shift
  localparam int DUMP_TAP_W = 27;
  localparam int DUMP_RECORD_TAPS = 7;

  typedef struct packed {
    logic signed [DUMP_TAP_W-1:0] i;
    logic signed [DUMP_TAP_W-1:0] q;
  } dump_tap_t;

  typedef struct packed {
    logic [1:0]                       reserved_w15;
    logic                             antenna;
    logic [2:0]                       tap_shift;
    dump_tap_t [DUMP_RECORD_TAPS-1:0] taps;
    logic [SEC_IDX_W-1:0]             sec_idx;
    logic                             sec_chip;
    logic [3:0]                       ms_idx;
    logic [15:0]                      sample_hi;
    logic [31:0]                      sample_lo;
    logic [31:0]                      seq_num;
    logic [7:0]                       flags;
    logic [7:0]                       gen;
    logic [7:0]                       channel;
    logic [7:0]                       entry_type;
  } dump_record_t;

  // Raw-sample block, word 15 first
  localparam int RAW_PAYLOAD_BYTES = 48;

  typedef struct packed {
    logic [RAW_PAYLOAD_BYTES*8-1:0] payload;
    logic [15:0]                    reserved_w3;
    logic [15:0]                    sample_hi;
    logic [31:0]                    sample_lo;
    logic [31:0]                    seq_num;
    logic [7:0]                     valid_bytes;
    logic [7:0]                     source;
    logic [7:0]                     antenna;
    logic [7:0]                     entry_type;
  } raw_block_t;

  // AXI
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int AXI_MAX_BURST = 16;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Interrupt sources
  localparam int IRQ_SAMPLE_ERROR = 0;
  localparam int IRQ_REALIGN = 1;
  localparam int IRQ_CODEGEN_READY = 2;
  localparam int IRQ_LATE_UPDATE = 3;
  localparam int IRQ_MEAS_EPOCH = 4;
  localparam int IRQ_RING_MEAS = 5;
  localparam int IRQ_RING_TRACK = 6;
  localparam int IRQ_RING_RAW = 7;
  localparam int IRQ_DMA_ERROR = 8;
  localparam int IRQ_DROP = 9;
  localparam int IRQ_LOSS_OF_LOCK = 10;
  localparam int IRQ_CMD_ERROR = 11;
  localparam int IRQ_TIME_MARK = 12;
  localparam int IRQ_ACQ_DONE = 13;
  localparam int IRQ_JOB_REFUSED = 14;
  localparam int IRQ_SEC_SYNC = 15;
  localparam int IRQ_MGR_EVENT = 16;
  localparam int IRQ_PPS = 17;
  localparam int IRQ_NOTCH = 18;
  localparam int NUM_IRQ = 19;

endpackage
