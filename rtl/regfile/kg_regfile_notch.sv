// Notch register block

module kg_regfile_notch
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_regfile_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             write_enable,
    // Byte offsets and the page of the read address are not decoded here
    /* verilator lint_off UNUSEDSIGNAL */
    input  addr_t                            write_addr,
    input  addr_t                            read_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                            write_data,
    input  notch_status_t [NUM_ANTENNAS-1:0] status,
    output notch_cfg_t    [NUM_ANTENNAS-1:0] cfg,
    output word_t                            read_value,
    output word_t                            write_value
);

  localparam int SPAN = 2;
  localparam int SETTLE_RESET = 3 * SAMPLE_RATE_HZ;
  localparam int LEVEL_RESET = REAL_IF_INPUT ? 15 : 49;

  localparam notch_unit_cfg_t UNIT_RESET = '{
      mode: NOTCH_OFF,
      a: NOTCH_A_W'(6),
      step_shift: NOTCH_SHIFT_W'(10),
      on_threshold: NOTCH_THRESHOLD_W'(32_768),
      off_threshold: REAL_IF_INPUT ? NOTCH_THRESHOLD_W'(24_576) : NOTCH_THRESHOLD_W'(16_384),
      hold: NOTCH_HOLD_W'(2_048),
      fixed_z: '0
  };

  localparam notch_cfg_t CFG_RESET = '{
      unit: {NOTCH_UNITS{UNIT_RESET}},
      settle: 32'(SETTLE_RESET),
      level: NOTCH_GAIN_W'(LEVEL_RESET),
      gain_override: 1'b0,
      gain_value: NOTCH_GAIN_W'(64)
  };

  function automatic logic [NOTCH_WORD_W-1:0] unit_word(int unit, int offset);
    return NOTCH_WORD_W'(NOTCH_UNIT_BASE + unit * NOTCH_UNIT_WORDS + offset);
  endfunction

  // Write the settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= {NUM_ANTENNAS{CFG_RESET}};
    end else if (write_enable && write_addr[15:7] == NOTCH_PAGE) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        if (int'(write_addr[6]) == antenna) begin
          case (write_addr[5:2])
            NOTCH_WORD_SETTLE: cfg[antenna].settle <= write_data;
            NOTCH_WORD_GAIN_CTRL: begin
              cfg[antenna].level <= write_data[7:0];
              cfg[antenna].gain_override <= write_data[8];
              cfg[antenna].gain_value <= write_data[23:16];
            end
            default: ;
          endcase
          for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
            if (write_addr[5:2] == unit_word(unit, NOTCH_UNIT_CTRL)) begin
              cfg[antenna].unit[unit].mode <= notch_mode_e'(write_data[1:0]);
              cfg[antenna].unit[unit].a <= write_data[7:4];
              cfg[antenna].unit[unit].step_shift <= write_data[11:8];
              cfg[antenna].unit[unit].hold <= write_data[31:16];
            end
            if (write_addr[5:2] == unit_word(unit, NOTCH_UNIT_THRESHOLDS)) begin
              cfg[antenna].unit[unit].on_threshold  <= write_data[15:0];
              cfg[antenna].unit[unit].off_threshold <= write_data[31:16];
            end
            if (write_addr[5:2] == unit_word(unit, NOTCH_UNIT_FIXED_Z)) begin
              cfg[antenna].unit[unit].fixed_z.i <= write_data[15:0];
              cfg[antenna].unit[unit].fixed_z.q <= write_data[31:16];
            end
          end
        end
      end
    end
  end

  // Pad both antennas for the views
  notch_cfg_t [SPAN-1:0] cfg_view;
  notch_status_t [SPAN-1:0] status_view;

  assign cfg_view = (SPAN * $bits(notch_cfg_t))'(cfg);
  assign status_view = (SPAN * $bits(notch_status_t))'(status);

  // Register values at the read address (port 0) and the write address (port 1)
  word_t [1:0] view_value;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic [NOTCH_WORD_W-1:0] word;
      logic antenna;
      word_t value;
      {antenna, word} = (port == 0) ? read_addr[6:2] : write_addr[6:2];
      value = '0;
      case (word)
        NOTCH_WORD_SETTLE: value = cfg_view[antenna].settle;
        NOTCH_WORD_GAIN_CTRL: begin
          value[7:0]   = cfg_view[antenna].level;
          value[8]     = cfg_view[antenna].gain_override;
          value[23:16] = cfg_view[antenna].gain_value;
        end
        NOTCH_WORD_STATUS: begin
          value[0]     = status_view[antenna].flag;
          value[15:8]  = status_view[antenna].gain;
          value[31:16] = status_view[antenna].clip_count;
        end
        default:           ;
      endcase
      for (int unit = 0; unit < NOTCH_UNITS; unit++) begin
        if (word == unit_word(unit, NOTCH_UNIT_CTRL)) begin
          value[1:0]   = cfg_view[antenna].unit[unit].mode;
          value[7:4]   = cfg_view[antenna].unit[unit].a;
          value[11:8]  = cfg_view[antenna].unit[unit].step_shift;
          value[31:16] = cfg_view[antenna].unit[unit].hold;
        end
        if (word == unit_word(unit, NOTCH_UNIT_THRESHOLDS)) begin
          value = {
            cfg_view[antenna].unit[unit].off_threshold, cfg_view[antenna].unit[unit].on_threshold
          };
        end
        if (word == unit_word(unit, NOTCH_UNIT_FIXED_Z)) begin
          value = {cfg_view[antenna].unit[unit].fixed_z.q, cfg_view[antenna].unit[unit].fixed_z.i};
        end
        if (word == unit_word(unit, NOTCH_UNIT_STATUS)) begin
          value[0]     = status_view[antenna].unit[unit].notching;
          value[1]     = status_view[antenna].unit[unit].xf_limit;
          value[31:16] = status_view[antenna].unit[unit].engage_count;
        end
        if (word == unit_word(unit, NOTCH_UNIT_CLIP)) begin
          value[15:0] = status_view[antenna].unit[unit].clip_count;
        end
        if (word == unit_word(unit, NOTCH_UNIT_Z)) begin
          value = {status_view[antenna].unit[unit].z.q, status_view[antenna].unit[unit].z.i};
        end
      end
      view_value[port] = value;
    end
  end

  assign read_value  = view_value[0];
  assign write_value = view_value[1];

endmodule
