// Loop engine types

package kg_loop_pkg;

  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  localparam int COHERENT_W = TAP_W + 4;
  localparam int COHERENT_MAX_EPOCHS = 10;

  // Widening of one dump
  typedef struct packed {
    logic [PULLIN_SHIFT_W-1:0]     pll;
    logic [PULLIN_DLL_SHIFT_W-1:0] dll;
    logic [PULLIN_SLL_SHIFT_W-1:0] sll;
  } pullin_widen_t;

  // Widen the PLL and FLL for the first pull-in dumps, 3 read as 2, and the DLL and SLL for all of pull-in
  function automatic pullin_widen_t pullin_widen(input loop_pullin_cfg_t cfg, input logic pull_in,
                                                 input logic [9:0] pull_count);
    pullin_widen = '0;
    if (!pull_in) return pullin_widen;
    pullin_widen.dll = cfg.dll_shift;
    pullin_widen.sll = cfg.sll_shift;
    if (pull_count >= 10'(cfg.dumps)) return pullin_widen;
    if (cfg.shift > PULLIN_SHIFT_W'(PULLIN_SHIFT_MAX)) pullin_widen.pll = PULLIN_SHIFT_W'(PULLIN_SHIFT_MAX);
    else pullin_widen.pll = cfg.shift;
  endfunction

  // Secondary-code synchronization of one channel
  typedef enum logic [1:0] {
    SYNC_COLLECT = 2'd0,
    SYNC_WAIT    = 2'd1,
    SYNC_FOUND   = 2'd2,
    SYNC_DONE    = 2'd3
  } sync_state_e;

  typedef struct packed {
    sync_state_e               state;
    logic [SYNC_COUNT_W-1:0]   count;
    logic [SEC_IDX_W-1:0]      start_idx;
    logic [SYNC_MAX_SIGNS-1:0] signs;
    logic [SEC_IDX_W-1:0]      offset;
    logic                      polarity;
  } sync_row_t;

  // Host rates of a channel in streaming mode
  typedef struct packed {
    logic signed [CARR_RATE_W-1:0] carr_rate;
    logic [CODE_RATE_W-1:0]        code_rate;
    logic signed [CARR_RATE_W-1:0] next_carr_rate;
    logic [CODE_RATE_W-1:0]        next_code_rate;
    sample_n_t                     next_sample;
    logic                          next_valid;
  } host_rates_t;

  typedef struct packed {
    logic signed [COHERENT_W-1:0] i;
    logic signed [COHERENT_W-1:0] q;
  } coherent_sum_t;

  // Coherent epochs of a setting, 0 read as 1 and above 10 as 10
  function automatic logic [3:0] coherent_epochs(input logic [3:0] setting);
    if (setting == 4'd0) return 4'd1;
    if (setting > 4'(COHERENT_MAX_EPOCHS)) return 4'(COHERENT_MAX_EPOCHS);
    return setting;
  endfunction

  // Signs per request, 0 and anything above 128 read as 128
  function automatic logic [SYNC_COUNT_W-1:0] sync_sign_count(input logic [SYNC_COUNT_W-1:0] setting);
    if (setting == '0 || setting > SYNC_COUNT_W'(SYNC_MAX_SIGNS)) return SYNC_COUNT_W'(SYNC_MAX_SIGNS);
    return setting;
  endfunction

  // Smallest right shift that fits every tap of a dump into a dump-record field
  function automatic logic [2:0] dump_tap_shift(input dump_taps_t taps);
    logic [TAP_W-DUMP_TAP_W:0] fits;
    logic signed [TAP_W-1:0] value;
    logic signed [TAP_W-1:0] top;
    fits = '1;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      for (int part = 0; part < 2; part++) begin
        value = (part == 0) ? taps[tap].i : taps[tap].q;
        for (int shift = 0; shift <= TAP_W - DUMP_TAP_W; shift++) begin
          top = value >>> (DUMP_TAP_W - 1 + shift);
          if (top != '0 && top != '1) fits[shift] = 1'b0;
        end
      end
    end
    dump_tap_shift = 3'(TAP_W - DUMP_TAP_W);
    for (int shift = TAP_W - DUMP_TAP_W; shift >= 0; shift--) begin
      if (fits[shift]) dump_tap_shift = 3'(shift);
    end
  endfunction

endpackage
