// Register file address map

package kg_regfile_pkg;

  import kg_pkg::*;

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [31:0] word_t;

  // Register offsets
  localparam addr_t ADDR_BLOCK_MAGIC = 16'h0000;
  localparam addr_t ADDR_BLOCK_VERSION = 16'h0004;
  localparam addr_t ADDR_BUILD_ID = 16'h0008;
  localparam addr_t ADDR_BUILD_CONFIG = 16'h000C;
  localparam addr_t ADDR_BUILD_SIZES = 16'h0010;
  localparam addr_t ADDR_STATUS = 16'h0014;
  localparam addr_t ADDR_SAMPLE_LO = 16'h0018;
  localparam addr_t ADDR_SAMPLE_HI = 16'h001C;
  localparam addr_t ADDR_IRQ_STATUS = 16'h0020;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h0024;
  localparam addr_t ADDR_CMD_COMMIT = 16'h0028;
  localparam addr_t ADDR_CMD_STATUS = 16'h002C;
  localparam addr_t ADDR_LOOP_APPLY_DELAY = 16'h0240;
  localparam addr_t ADDR_LOOP_ITEM_COUNT = 16'h0244;
  localparam addr_t ADDR_LOOP_LATENCY = 16'h0248;
  localparam addr_t ADDR_LOOP_COUNTS = 16'h024C;
  localparam addr_t ADDR_LOOP_SYNC_CTRL = 16'h0250;
  localparam addr_t ADDR_LOOP_SYNC_COUNTS = 16'h0254;
  localparam addr_t ADDR_LOOP_SYNC_STALE = 16'h0258;
  localparam addr_t ADDR_LOOP_SYNC_LAST = 16'h025C;
  localparam addr_t ADDR_LOOP_SYNC_SCORES = 16'h0260;
  localparam addr_t ADDR_MGR_ACTIVE_LO = 16'h0280;
  localparam addr_t ADDR_MGR_ACTIVE_HI = 16'h0284;
  localparam addr_t ADDR_MGR_REACQ_LO = 16'h0288;
  localparam addr_t ADDR_MGR_REACQ_HI = 16'h028C;
  localparam addr_t ADDR_MGR_STATUS = 16'h0290;
  localparam addr_t ADDR_MGR_JOBS = 16'h0294;
  localparam addr_t ADDR_MGR_EVENTS = 16'h0298;
  localparam addr_t ADDR_HANDOFF_SETUP = 16'h02A0;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG0 = 16'h02A4;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG1 = 16'h02A8;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG2 = 16'h02AC;
  localparam addr_t ADDR_HANDOFF_LOOP_CFG3 = 16'h02B0;
  localparam addr_t ADDR_HANDOFF_LOCK_CFG = 16'h02B4;
  localparam addr_t ADDR_REACQ_SEARCH = 16'h02B8;
  localparam addr_t ADDR_REACQ_THRESHOLDS = 16'h02BC;
  localparam addr_t ADDR_MEAS_CTRL = 16'h0300;
  localparam addr_t ADDR_MEAS_START_LO = 16'h0304;
  localparam addr_t ADDR_MEAS_START_HI = 16'h0308;
  localparam addr_t ADDR_MEAS_PERIOD = 16'h030C;
  localparam addr_t ADDR_MEAS_EPOCH_COUNT = 16'h0310;
  localparam addr_t ADDR_MEAS_LAST_LO = 16'h0314;
  localparam addr_t ADDR_MEAS_LAST_HI = 16'h0318;
  localparam addr_t ADDR_MEAS_MISSED = 16'h031C;
  localparam addr_t ADDR_RAW_CTRL = 16'h0500;
  localparam addr_t ADDR_RAW_START_LO = 16'h0504;
  localparam addr_t ADDR_RAW_START_HI = 16'h0508;
  localparam addr_t ADDR_RAW_LENGTH = 16'h050C;
  localparam addr_t ADDR_RAW_STATUS = 16'h0510;
  localparam addr_t ADDR_RAW_BLOCKS = 16'h0514;
  localparam addr_t ADDR_PPS_CTRL = 16'h0580;
  localparam addr_t ADDR_PPS_FIRST_LO = 16'h0584;
  localparam addr_t ADDR_PPS_FIRST_HI = 16'h0588;
  localparam addr_t ADDR_PPS_PERIOD = 16'h058C;
  localparam addr_t ADDR_TMARK_SAMPLE_LO = 16'h0590;
  localparam addr_t ADDR_TMARK_SAMPLE_HI = 16'h0594;
  localparam addr_t ADDR_TMARK_STATUS = 16'h0598;
  localparam addr_t ADDR_PPS_CORRECTION = 16'h059C;
  localparam addr_t ADDR_PPS_STEER = 16'h05A0;
  localparam addr_t ADDR_TMARK_ACK = 16'h05A4;
  localparam addr_t ADDR_PPS_COUNT = 16'h05A8;
  localparam addr_t ADDR_PPS_LAST_LO = 16'h05AC;
  localparam addr_t ADDR_PPS_LAST_HI = 16'h05B0;
  localparam addr_t ADDR_PPS_LAST_CYCLE = 16'h05B4;
  localparam addr_t ADDR_ACQ_CTRL = 16'h0600;
  localparam addr_t ADDR_ACQ_CLEAR = 16'h0604;
  localparam addr_t ADDR_ACQ_STATUS = 16'h0608;
  localparam addr_t ADDR_ACQ_ACCUM_CYCLES = 16'h060C;
  localparam addr_t ADDR_ACQ_ACTIVE_CYCLES = 16'h0610;
  localparam addr_t ADDR_ACQ_PASSES = 16'h0614;
  localparam addr_t ADDR_ACQ_JOBS_DONE = 16'h0618;
  localparam addr_t ADDR_JOB_CTRL = 16'h0640;
  localparam addr_t ADDR_JOB_PILOT_CODE = 16'h0644;
  localparam addr_t ADDR_JOB_DATA_CODE = 16'h0648;
  localparam addr_t ADDR_JOB_SEC_CODE = 16'h064C;
  localparam addr_t ADDR_JOB_DOPPLER = 16'h0650;
  localparam addr_t ADDR_JOB_BLOCKS = 16'h0654;
  localparam addr_t ADDR_JOB_SEARCH = 16'h0658;
  localparam addr_t ADDR_JOB_THRESHOLDS = 16'h065C;
  localparam addr_t ADDR_JOB_PUSH = 16'h0660;
  localparam addr_t ADDR_EVENT_HEAD = 16'h0680;
  localparam addr_t ADDR_EVENT_JOB = 16'h0684;
  localparam addr_t ADDR_EVENT_N0_LO = 16'h0688;
  localparam addr_t ADDR_EVENT_N0_HI = 16'h068C;
  localparam addr_t ADDR_EVENT_PEAKS = 16'h0690;
  localparam addr_t ADDR_EVENT_NOISE = 16'h06B0;
  localparam addr_t ADDR_EVENT_POP = 16'h06B4;

  // Repeated blocks
  localparam logic [7:0] FE_PAGE = 8'h01;
  localparam logic [3:0] FE_WORDS = 4'd10;
  localparam logic [9:0] LANE_PAGE = 10'h008;
  localparam int LANE_SLOTS = 6;
  localparam logic [7:0] RING_PAGE = 8'h04;
  localparam logic [3:0] RING_WORDS = 4'd9;
  localparam logic [3:0] BANK_PAGE = 4'h1;

endpackage
