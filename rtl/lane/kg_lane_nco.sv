// Channel NCOs and update application

module kg_lane_nco
  import kg_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 slot_start,
    input  sample_n_t                            slot_sample_n,
    input  cplx_sample_t      [NUM_ANTENNAS-1:0] slot_sample,
    input  logic                                 cmd_valid,
    input  slot_t                                cmd_slot,
    input  gen_t                                 cmd_gen,
    input  sample_n_t                            cmd_apply_sample,
    // Codes of a START go straight to the code fetch
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_cmd_t                            cmd_payload,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 cmd_ready,
    output logic                                 load_valid,
    input  logic                                 load_ready,
    input  logic                                 loop_valid,
    input  slot_t                                loop_slot,
    input  gen_t                                 loop_gen,
    input  sample_n_t                            loop_apply_sample,
    input  loop_update_t                         loop_payload,
    output logic                                 loop_ready,
    output logic                                 look_valid,
    output slot_t                                look_slot,
    output logic              [  CHIP_IDX_W-1:0] look_chip,
    output logic              [   SEC_IDX_W-1:0] look_sec_idx,
    input  logic                                 capture_arm,
    input  sample_n_t                            capture_epoch_sample,
    output logic                                 capture_we,
    output slot_t                                capture_slot,
    output capture_t                             capture_data,
    output logic                                 capture_done,
    output logic                                 out_valid,
    output slot_t                                out_slot,
    output sample_n_t                            out_sample_n,
    output cplx_sample_t                         out_sample,
    output nco_state_t                           out_nco,
    output gen_t                                 out_gen,
    output logic              [   ANTENNA_W-1:0] out_antenna,
    output logic              [   SPACING_W-1:0] out_code_spacing,
    output logic              [   SPACING_W-1:0] out_subc_spacing,
    output logic                                 out_active,
    output logic                                 out_accumulate,
    output logic                                 out_restart,
    output logic                                 out_last,
    output logic                                 out_epoch,
    output logic              [             1:0] late_increment,
    output logic                                 stale_increment,
           kg_late_fix_if.nco                    late_fix
);

  localparam int LATE_W = 8;
  localparam int HALF_N_W = SAMPLE_N_W / 2;
  localparam logic [CHIP_IDX_W-1:0] LAST_CHIP = CHIP_IDX_W'(PRIMARY_LEN - 1);
  localparam logic [SEC_IDX_W-1:0] LAST_SEC = SEC_IDX_W'(SECONDARY_LEN - 1);

  typedef struct packed {
    lane_cmd_e            op;
    logic [ANTENNA_W-1:0] antenna;
    nco_state_t           nco;
    logic [SPACING_W-1:0] code_spacing;
    logic [SPACING_W-1:0] subc_spacing;
    logic                 sub_dump;
  } pending_cmd_t;

  typedef struct packed {
    logic              due;
    logic              late;
    logic [LATE_W-1:0] lateness;
  } apply_check_t;

  // Compare a sample with an apply sample in two halves
  // The halves are subtracted apart and joined by their flags, as a 48-bit carry chain missed the clock.
  function automatic apply_check_t check_apply(input sample_n_t now, input sample_n_t apply);
    logic [HALF_N_W:0] low;
    logic [HALF_N_W-1:0] high;
    logic borrow;
    logic negative;
    logic high_zero;
    logic saturated;
    low = {1'b0, now[HALF_N_W-1:0]} - {1'b0, apply[HALF_N_W-1:0]};
    high = now[SAMPLE_N_W-1:HALF_N_W] - apply[SAMPLE_N_W-1:HALF_N_W];
    borrow = low[HALF_N_W];
    if (borrow) begin
      negative  = (high == '0) || (high[HALF_N_W-1] && high != {1'b1, {(HALF_N_W - 1) {1'b0}}});
      high_zero = (high == HALF_N_W'(1));
    end else begin
      negative  = high[HALF_N_W-1];
      high_zero = (high == '0);
    end
    saturated = !high_zero || (low[HALF_N_W-1:LATE_W] != '0);
    check_apply.due = !negative;
    check_apply.late = !high_zero || (low[HALF_N_W-1:0] != '0);
    check_apply.lateness = saturated ? '1 : low[LATE_W-1:0];
  endfunction

  // Per-channel state arrays
  nco_state_t                       state_q             [CHANNELS_PER_LANE];
  logic                             active_q            [CHANNELS_PER_LANE];
  gen_t                             gen_q               [CHANNELS_PER_LANE];
  logic         [    ANTENNA_W-1:0] antenna_q           [CHANNELS_PER_LANE];
  logic         [    SPACING_W-1:0] code_spacing_q      [CHANNELS_PER_LANE];
  logic         [    SPACING_W-1:0] subc_spacing_q      [CHANNELS_PER_LANE];
  logic                             sub_dump_q          [CHANNELS_PER_LANE];
  chan_status_t                     status_q            [CHANNELS_PER_LANE];
  logic                             starting_q          [CHANNELS_PER_LANE];

  // Pending registers
  logic                             cmd_full_q          [CHANNELS_PER_LANE];
  gen_t                             cmd_gen_q           [CHANNELS_PER_LANE];
  sample_n_t                        cmd_apply_q         [CHANNELS_PER_LANE];
  pending_cmd_t                     cmd_q               [CHANNELS_PER_LANE];
  logic                             loop_full_q         [CHANNELS_PER_LANE];
  gen_t                             loop_gen_q          [CHANNELS_PER_LANE];
  sample_n_t                        loop_apply_q        [CHANNELS_PER_LANE];
  loop_update_t                     loop_q              [CHANNELS_PER_LANE];

  // Slot sequencer
  logic                             seq_valid;
  slot_t                            seq_slot;
  slot_t                            seq_next_slot;
  sample_n_t                        seq_sample_n;
  cplx_sample_t [ NUM_ANTENNAS-1:0] seq_sample;
  sample_n_t                        seq_cmd_apply;
  sample_n_t                        seq_loop_apply;

  // Stage A
  apply_check_t                     a_cmd_check;
  apply_check_t                     a_loop_check;
  logic                             a_cmd_due;
  logic                             a_loop_due;

  // Stage B
  logic                             b_valid;
  slot_t                            b_slot;
  sample_n_t                        b_sample_n;
  cplx_sample_t [ NUM_ANTENNAS-1:0] b_samples;
  nco_state_t                       b_state;
  logic                             b_active;
  gen_t                             b_gen;
  logic         [    ANTENNA_W-1:0] b_antenna;
  logic         [    SPACING_W-1:0] b_code_spacing;
  logic         [    SPACING_W-1:0] b_subc_spacing;
  logic                             b_sub_dump;
  chan_status_t                     b_status;
  logic                             b_cmd_apply;
  logic                             b_cmd_late;
  logic         [       LATE_W-1:0] b_cmd_lateness;
  gen_t                             b_cmd_gen;
  pending_cmd_t                     b_cmd;
  logic                             b_loop_apply;
  logic                             b_loop_late;
  logic         [       LATE_W-1:0] b_loop_lateness;
  gen_t                             b_loop_gen;
  loop_update_t                     b_loop;

  // Stage B results
  nco_state_t                       b_next_state;
  logic                             b_next_active;
  gen_t                             b_next_gen;
  logic         [    ANTENNA_W-1:0] b_next_antenna;
  logic         [    SPACING_W-1:0] b_next_code_spacing;
  logic         [    SPACING_W-1:0] b_next_subc_spacing;
  logic                             b_next_sub_dump;
  chan_status_t                     b_next_status;
  logic                             b_start;
  logic                             b_loop_stale;
  logic                             b_loop_take;

  // Stage C
  logic                             c_valid;
  slot_t                            c_slot;
  sample_n_t                        c_sample_n;
  cplx_sample_t                     c_sample;
  nco_state_t                       c_state;
  logic                             c_active;
  gen_t                             c_gen;
  logic         [    ANTENNA_W-1:0] c_antenna;
  logic         [    SPACING_W-1:0] c_code_spacing;
  logic         [    SPACING_W-1:0] c_subc_spacing;
  logic                             c_sub_dump;
  chan_status_t                     c_status;
  logic                             c_restart;
  logic                             c_sec_apply;
  logic         [    SEC_IDX_W-1:0] c_sec_adjust;
  logic         [    SEC_IDX_W-1:0] c_sec_sum;
  logic         [    SEC_IDX_W+1:0] c_sec_sum_wide;

  // Stage D
  logic                             d_valid;
  slot_t                            d_slot;
  sample_n_t                        d_sample_n;
  cplx_sample_t                     d_sample;
  nco_state_t                       d_state;
  logic                             d_active;
  gen_t                             d_gen;
  logic         [    ANTENNA_W-1:0] d_antenna;
  logic         [    SPACING_W-1:0] d_code_spacing;
  logic         [    SPACING_W-1:0] d_subc_spacing;
  logic                             d_sub_dump;
  chan_status_t                     d_status;
  logic                             d_restart;

  // Stage E
  logic                             e_valid;
  slot_t                            e_slot;
  sample_n_t                        e_sample_n;
  cplx_sample_t                     e_sample;
  logic                             e_active;
  gen_t                             e_gen;
  logic         [    ANTENNA_W-1:0] e_antenna;
  logic         [    SPACING_W-1:0] e_code_spacing;
  logic         [    SPACING_W-1:0] e_subc_spacing;
  logic                             e_sub_dump;
  chan_status_t                     e_status;
  logic                             e_restart;

  // Stage F
  logic                             f_valid;
  slot_t                            f_slot;
  sample_n_t                        f_sample_n;
  cplx_sample_t                     f_sample;
  nco_state_t                       f_state;
  logic                             f_active;
  gen_t                             f_gen;
  logic         [    ANTENNA_W-1:0] f_antenna;
  logic         [    SPACING_W-1:0] f_code_spacing;
  logic         [    SPACING_W-1:0] f_subc_spacing;
  logic                             f_sub_dump;
  chan_status_t                     f_status;
  logic                             f_restart;
  logic                             f_starting;
  logic         [   CARR_PHASE_W:0] f_phase_next;
  logic         [    CODE_FRAC_W:0] f_code_next;
  logic         [   CHIP_IDX_W-1:0] f_ms_end;
  logic         [CARR_CYCLES_W-1:0] f_cycles_up;
  logic         [CARR_CYCLES_W-1:0] f_cycles_down;

  // Stage G
  logic                             g_valid;
  slot_t                            g_slot;
  nco_state_t                       g_state;
  logic                             g_active;
  gen_t                             g_gen;
  logic         [    ANTENNA_W-1:0] g_antenna;
  logic         [    SPACING_W-1:0] g_code_spacing;
  logic         [    SPACING_W-1:0] g_subc_spacing;
  logic                             g_sub_dump;
  chan_status_t                     g_status;
  logic         [ CARR_PHASE_W-1:0] g_phase_next;
  logic                             g_phase_carry;
  logic                             g_rate_negative;
  logic         [CARR_CYCLES_W-1:0] g_cycles_up;
  logic         [CARR_CYCLES_W-1:0] g_cycles_down;
  logic                             g_code_carry;
  logic         [  CODE_FRAC_W-1:0] g_code_frac;
  logic                             g_epoch_chip;
  logic                             g_ms_chip;
  nco_state_t                       g_next_state;

  // Accept updates
  assign cmd_ready  = rst_n && !cmd_full_q[cmd_slot] && (cmd_payload.op != CMD_START || load_ready);
  assign load_valid = rst_n && cmd_valid && !cmd_full_q[cmd_slot] && (cmd_payload.op == CMD_START);
  assign loop_ready = rst_n && !loop_full_q[loop_slot];

  // Step through the eight slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid <= 1'b0;
      seq_slot  <= '0;
    end else if (slot_start) begin
      seq_valid <= 1'b1;
      seq_slot  <= '0;
    end else if (seq_valid) begin
      seq_valid <= (seq_slot != SLOT_W'(CHANNELS_PER_LANE - 1));
      seq_slot  <= seq_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_start) begin
      seq_sample_n <= slot_sample_n;
      seq_sample   <= slot_sample;
    end
  end

  // Read the apply samples a cycle ahead
  // An update accepted in the same cycle is taken from the port, as the register only holds it a cycle later.
  assign seq_next_slot = slot_start ? '0 : seq_slot + 1'b1;

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready && cmd_slot == seq_next_slot) seq_cmd_apply <= cmd_apply_sample;
    else seq_cmd_apply <= cmd_apply_q[seq_next_slot];
    if (loop_valid && loop_ready && loop_slot == seq_next_slot) seq_loop_apply <= loop_apply_sample;
    else seq_loop_apply <= loop_apply_q[seq_next_slot];
  end

  // Check due updates
  assign a_cmd_check  = check_apply(seq_sample_n, seq_cmd_apply);
  assign a_loop_check = check_apply(seq_sample_n, seq_loop_apply);
  assign a_cmd_due    = seq_valid && cmd_full_q[seq_slot] && a_cmd_check.due;
  assign a_loop_due   = seq_valid && loop_full_q[seq_slot] && a_loop_check.due;

  // Hold pending updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CHANNELS_PER_LANE; k++) begin
        cmd_full_q[k]  <= 1'b0;
        loop_full_q[k] <= 1'b0;
        starting_q[k]  <= 1'b0;
      end
    end else begin
      if (a_cmd_due) cmd_full_q[seq_slot] <= 1'b0;
      if (a_loop_due) loop_full_q[seq_slot] <= 1'b0;
      if (b_start) starting_q[b_slot] <= 1'b0;
      if (cmd_valid && cmd_ready) begin
        cmd_full_q[cmd_slot] <= 1'b1;
        if (cmd_payload.op == CMD_START) starting_q[cmd_slot] <= 1'b1;
      end
      if (loop_valid && loop_ready) loop_full_q[loop_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_gen_q[cmd_slot]          <= cmd_gen;
      cmd_apply_q[cmd_slot]        <= cmd_apply_sample;
      cmd_q[cmd_slot].op           <= cmd_payload.op;
      cmd_q[cmd_slot].antenna      <= cmd_payload.antenna;
      cmd_q[cmd_slot].nco          <= cmd_payload.nco;
      cmd_q[cmd_slot].code_spacing <= cmd_payload.code_spacing;
      cmd_q[cmd_slot].subc_spacing <= cmd_payload.subc_spacing;
      cmd_q[cmd_slot].sub_dump     <= cmd_payload.sub_dump;
    end
    if (loop_valid && loop_ready) begin
      loop_gen_q[loop_slot]   <= loop_gen;
      loop_apply_q[loop_slot] <= loop_apply_sample;
      loop_q[loop_slot]       <= loop_payload;
    end
  end

  // Read the channel
  always_ff @(posedge clk) begin
    if (!rst_n) b_valid <= 1'b0;
    else b_valid <= seq_valid;
  end

  always_ff @(posedge clk) begin
    b_slot          <= seq_slot;
    b_sample_n      <= seq_sample_n;
    b_samples       <= seq_sample;
    b_state         <= state_q[seq_slot];
    b_active        <= active_q[seq_slot];
    b_gen           <= gen_q[seq_slot];
    b_antenna       <= antenna_q[seq_slot];
    b_code_spacing  <= code_spacing_q[seq_slot];
    b_subc_spacing  <= subc_spacing_q[seq_slot];
    b_sub_dump      <= sub_dump_q[seq_slot];
    b_status        <= status_q[seq_slot];
    b_cmd_apply     <= a_cmd_due;
    b_cmd_late      <= a_cmd_check.late;
    b_cmd_lateness  <= a_cmd_check.lateness;
    b_cmd_gen       <= cmd_gen_q[seq_slot];
    b_cmd           <= cmd_q[seq_slot];
    b_loop_apply    <= a_loop_due;
    b_loop_late     <= a_loop_check.late;
    b_loop_lateness <= a_loop_check.lateness;
    b_loop_gen      <= loop_gen_q[seq_slot];
    b_loop          <= loop_q[seq_slot];
  end

  // Apply the command, then the loop update
  always_comb begin
    b_next_state        = b_state;
    b_next_active       = b_active;
    b_next_gen          = b_gen;
    b_next_antenna      = b_antenna;
    b_next_code_spacing = b_code_spacing;
    b_next_subc_spacing = b_subc_spacing;
    b_next_sub_dump     = b_sub_dump;
    b_next_status       = b_status;
    b_start             = b_valid && b_cmd_apply && (b_cmd.op == CMD_START);

    if (b_valid && b_cmd_apply) begin
      b_next_gen = b_cmd_gen;
      unique case (b_cmd.op)
        CMD_START: begin
          b_next_state        = b_cmd.nco;
          b_next_active       = 1'b1;
          b_next_antenna      = b_cmd.antenna;
          b_next_code_spacing = b_cmd.code_spacing;
          b_next_subc_spacing = b_cmd.subc_spacing;
          b_next_sub_dump     = b_cmd.sub_dump;
          b_next_status       = '0;
        end
        CMD_STOP: b_next_active = 1'b0;
        CMD_MOVE: b_next_antenna = b_cmd.antenna;
        default:  ;
      endcase
    end

    b_loop_stale = b_valid && b_loop_apply && (b_loop_gen != b_next_gen);
    b_loop_take = b_valid && b_loop_apply && (b_loop_gen == b_next_gen);

    late_fix.loop_carr_factor = (CARR_RATE_W + 1)'(b_loop.carr_rate) - (CARR_RATE_W + 1)'(b_next_state.carr_rate);
    late_fix.loop_code_factor = $signed({1'b0, b_loop.code_rate}) - $signed({1'b0, b_next_state.code_rate});

    if (b_loop_take) begin
      b_next_state.carr_rate = b_loop.carr_rate;
      b_next_state.code_rate = b_loop.code_rate;
      b_next_state.subc_ofs  = b_loop.subc_ofs;
      b_next_sub_dump        = b_loop.sub_dump;
      b_next_status          = b_loop.status;
    end
  end

  assign late_increment  = 2'(b_valid && b_cmd_apply && b_cmd_late) + 2'(b_loop_take && b_loop_late);
  assign stale_increment = b_loop_stale;

  // Register the applied state
  always_ff @(posedge clk) begin
    if (!rst_n) c_valid <= 1'b0;
    else c_valid <= b_valid;
  end

  always_ff @(posedge clk) begin
    c_slot     <= b_slot;
    c_sample_n <= b_sample_n;
    c_sample   <= b_samples[0];
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      if (int'(b_next_antenna) == a) c_sample <= b_samples[a];
    end
    c_state        <= b_next_state;
    c_active       <= b_next_active;
    c_gen          <= b_next_gen;
    c_antenna      <= b_next_antenna;
    c_code_spacing <= b_next_code_spacing;
    c_subc_spacing <= b_next_subc_spacing;
    c_sub_dump     <= b_next_sub_dump;
    c_status       <= b_next_status;
    c_restart      <= b_start;
    c_sec_apply    <= b_loop_take;
    c_sec_adjust   <= b_loop.sec_adjust;
  end

  // Hand the late factors to the correction
  assign late_fix.cmd_late = b_start && b_cmd_late;
  assign late_fix.cmd_lateness = b_cmd_lateness;
  assign late_fix.cmd_carr_factor = (CARR_RATE_W + 1)'(b_cmd.nco.carr_rate);
  assign late_fix.cmd_code_factor = $signed({1'b0, b_cmd.nco.code_rate});
  assign late_fix.loop_late = b_loop_take && b_loop_late;
  assign late_fix.loop_lateness = b_loop_lateness;

  // Add the secondary adjustment modulo 1800
  assign c_sec_sum_wide = (SEC_IDX_W + 2)'(c_state.sec_idx) + (SEC_IDX_W + 2)'(c_sec_adjust);
  always_comb begin
    if (c_sec_sum_wide >= (SEC_IDX_W + 2)'(2 * SECONDARY_LEN)) begin
      c_sec_sum = SEC_IDX_W'(c_sec_sum_wide - (SEC_IDX_W + 2)'(2 * SECONDARY_LEN));
    end else if (c_sec_sum_wide >= (SEC_IDX_W + 2)'(SECONDARY_LEN)) begin
      c_sec_sum = SEC_IDX_W'(c_sec_sum_wide - (SEC_IDX_W + 2)'(SECONDARY_LEN));
    end else begin
      c_sec_sum = SEC_IDX_W'(c_sec_sum_wide);
    end
  end

  // Apply the secondary adjustment
  always_ff @(posedge clk) begin
    if (!rst_n) d_valid <= 1'b0;
    else d_valid <= c_valid;
  end

  always_ff @(posedge clk) begin
    d_slot     <= c_slot;
    d_sample_n <= c_sample_n;
    d_sample   <= c_sample;
    d_state    <= c_state;
    if (c_sec_apply) d_state.sec_idx <= c_sec_sum;
    d_active <= c_active;
    d_gen <= c_gen;
    d_antenna <= c_antenna;
    d_code_spacing <= c_code_spacing;
    d_subc_spacing <= c_subc_spacing;
    d_sub_dump <= c_sub_dump;
    d_status <= c_status;
    d_restart <= c_restart;
  end

  // Hand the state to the correction
  assign late_fix.ms_idx = c_state.ms_idx;
  assign late_fix.state  = d_state;

  // Carry the channel past the correction
  always_ff @(posedge clk) begin
    if (!rst_n) e_valid <= 1'b0;
    else e_valid <= d_valid;
  end

  always_ff @(posedge clk) begin
    e_slot         <= d_slot;
    e_sample_n     <= d_sample_n;
    e_sample       <= d_sample;
    e_active       <= d_active;
    e_gen          <= d_gen;
    e_antenna      <= d_antenna;
    e_code_spacing <= d_code_spacing;
    e_subc_spacing <= d_subc_spacing;
    e_sub_dump     <= d_sub_dump;
    e_status       <= d_status;
    e_restart      <= d_restart;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) f_valid <= 1'b0;
    else f_valid <= e_valid;
  end

  always_ff @(posedge clk) begin
    f_slot         <= e_slot;
    f_sample_n     <= e_sample_n;
    f_sample       <= e_sample;
    f_state        <= late_fix.fixed_state;
    f_active       <= e_active;
    f_gen          <= e_gen;
    f_antenna      <= e_antenna;
    f_code_spacing <= e_code_spacing;
    f_subc_spacing <= e_subc_spacing;
    f_sub_dump     <= e_sub_dump;
    f_status       <= e_status;
    f_restart      <= e_restart;
  end

  // Look up the code for the state in use
  assign f_starting       = starting_q[f_slot];
  assign look_valid       = f_valid && f_active && !f_starting;
  assign look_slot        = f_slot;
  assign look_chip        = f_state.chip_idx;
  assign look_sec_idx     = f_state.sec_idx;

  assign out_valid        = f_valid;
  assign out_slot         = f_slot;
  assign out_sample_n     = f_sample_n;
  assign out_sample       = f_sample;
  assign out_nco          = f_state;
  assign out_gen          = f_gen;
  assign out_antenna      = f_antenna;
  assign out_code_spacing = f_code_spacing;
  assign out_subc_spacing = f_subc_spacing;
  assign out_active       = f_active;
  assign out_accumulate   = f_active && !f_starting;
  assign out_restart      = f_restart;

  // Copy the state for the measurement latch
  assign capture_we       = f_valid && capture_arm && (f_sample_n == capture_epoch_sample);
  assign capture_slot     = f_slot;
  always_comb begin
    capture_data.active  = f_active;
    capture_data.gen     = f_gen;
    capture_data.antenna = f_antenna;
    capture_data.nco     = f_state;
    capture_data.status  = f_status;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) capture_done <= 1'b0;
    else capture_done <= capture_we && (f_slot == SLOT_W'(CHANNELS_PER_LANE - 1));
  end

  // Advance the phases, with the carrier cycles a stage later
  assign f_phase_next = (CARR_PHASE_W + 1)'(f_state.carr_phase) + (CARR_PHASE_W + 1)'(unsigned'(f_state.carr_rate));
  assign f_code_next = (CODE_FRAC_W + 1)'(f_state.code_frac) + (CODE_FRAC_W + 1)'(f_state.code_rate);
  assign f_ms_end = (CHIP_IDX_W'(f_state.ms_idx + 1'b1) << 10) - CHIP_IDX_W'(f_state.ms_idx + 1'b1);

  // Form both carrier cycle steps a stage ahead, so the next stage only picks one
  assign f_cycles_up = f_state.carr_cycles + CARR_CYCLES_W'(1);
  assign f_cycles_down = f_state.carr_cycles - CARR_CYCLES_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) g_valid <= 1'b0;
    else g_valid <= f_valid;
  end

  always_ff @(posedge clk) begin
    g_slot          <= f_slot;
    g_state         <= f_state;
    g_active        <= f_active;
    g_gen           <= f_gen;
    g_antenna       <= f_antenna;
    g_code_spacing  <= f_code_spacing;
    g_subc_spacing  <= f_subc_spacing;
    g_sub_dump      <= f_sub_dump;
    g_status        <= f_status;
    g_phase_next    <= f_phase_next[CARR_PHASE_W-1:0];
    g_phase_carry   <= f_phase_next[CARR_PHASE_W];
    g_rate_negative <= f_state.carr_rate < 0;
    g_cycles_up     <= f_cycles_up;
    g_cycles_down   <= f_cycles_down;
    g_code_carry    <= f_code_next[CODE_FRAC_W];
    g_code_frac     <= f_code_next[CODE_FRAC_W-1:0];
    g_epoch_chip    <= (f_state.chip_idx == LAST_CHIP);
    g_ms_chip       <= (f_state.chip_idx + 1'b1 == f_ms_end);
  end

  // Step the chip, millisecond and secondary indices
  always_comb begin
    g_next_state = g_state;
    if (g_active) begin
      if (g_phase_carry && !g_rate_negative) g_next_state.carr_cycles = g_cycles_up;
      else if (!g_phase_carry && g_rate_negative) g_next_state.carr_cycles = g_cycles_down;
      g_next_state.carr_phase = g_phase_next;
      g_next_state.code_frac  = g_code_frac;
      if (g_code_carry) begin
        if (g_epoch_chip) begin
          g_next_state.chip_idx = '0;
          g_next_state.ms_idx   = '0;
          g_next_state.sec_idx  = (g_state.sec_idx == LAST_SEC) ? '0 : g_state.sec_idx + 1'b1;
        end else begin
          g_next_state.chip_idx = g_state.chip_idx + 1'b1;
          if (g_ms_chip) g_next_state.ms_idx = g_state.ms_idx + 1'b1;
        end
      end
    end
  end

  assign out_last  = g_valid && g_active && g_code_carry && (g_epoch_chip || (g_ms_chip && g_sub_dump));
  assign out_epoch = g_epoch_chip;

  // Write the channel back
  always_ff @(posedge clk) begin
    if (g_valid) begin
      state_q[g_slot]        <= g_next_state;
      antenna_q[g_slot]      <= g_antenna;
      code_spacing_q[g_slot] <= g_code_spacing;
      subc_spacing_q[g_slot] <= g_subc_spacing;
      sub_dump_q[g_slot]     <= g_sub_dump;
      status_q[g_slot]       <= g_status;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CHANNELS_PER_LANE; k++) begin
        active_q[k] <= 1'b0;
        gen_q[k]    <= '0;
      end
    end else if (g_valid) begin
      active_q[g_slot] <= g_active;
      gen_q[g_slot]    <= g_gen;
    end
  end

endmodule
