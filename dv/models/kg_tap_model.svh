// Lane tap arithmetic

class kg_tap_model;
  static int cos_table[8] = '{13, 12, 11, 10, 8, 6, 4, 1};
  static int sin_table[8] = '{1, 4, 6, 8, 10, 11, 12, 13};

  static function void carrier_lut(int unsigned phase, output int c, output int s);
    int k = int'(phase >> 27);
    int quarter = k / 8;
    int base = k % 8;
    c = cos_table[base];
    s = sin_table[base];
    repeat (quarter) begin
      int turned = -s;
      s = c;
      c = turned;
    end
  endfunction

  static function int chip_sign(bit value);
    return value ? -1 : 1;
  endfunction

  static function int sc11(int unsigned phase);
    return phase[31] ? -1 : 1;
  endfunction

  static function int sc61(int unsigned phase);
    longint unsigned half = (longint'(phase) * 12) >> 32;
    return half[0] ? -1 : 1;
  endfunction

  // Accumulate sample s of a channel into taps (I, Q per tap)
  static function void accumulate(kg_channel_model model, longint s, int x_i, int x_q, ref longint taps[NUM_TAPS][2]);
    kg_code_state_t code = model.code_state(s);
    int unsigned carr_phase = int'(model.carrier(s));
    int c;
    int sn;
    int w_i;
    int w_q;
    int chip_next = (code.chip + 1) % PRIMARY_LEN;
    int chip_prev = (code.chip + PRIMARY_LEN - 1) % PRIMARY_LEN;
    int unsigned code_offset = int'(model.code_spacing) << 24;
    int unsigned subc_offset = int'(model.subc_spacing) << 24;
    int cd = chip_sign(model.data_chips[code.chip]);
    int cp = chip_sign(model.pilot_chips[code.chip]);
    int early;
    int late;
    int b;
    int a;
    int unsigned phi = code.frac + model.subc_ofs_at(s);
    longint unsigned carry_sum = longint'(code.frac) + longint'(code_offset);

    carrier_lut(carr_phase, c, sn);
    w_i = x_i * c + x_q * sn;
    w_q = x_q * c - x_i * sn;
    early = carry_sum[32] ? chip_sign(model.pilot_chips[chip_next]) : cp;
    late = (code.frac < code_offset) ? chip_sign(model.pilot_chips[chip_prev]) : cp;
    b = sc11(phi);
    a = sc61(phi);

    taps[TAP_DATA_P][0] += w_i * cd * b;
    taps[TAP_DATA_P][1] += w_q * cd * b;
    taps[TAP_PILOT_P][0] += w_q * cp * b;
    taps[TAP_PILOT_P][1] += -w_i * cp * b;
    taps[TAP_PILOT_E][0] += w_q * early * b;
    taps[TAP_PILOT_E][1] += -w_i * early * b;
    taps[TAP_PILOT_L][0] += w_q * late * b;
    taps[TAP_PILOT_L][1] += -w_i * late * b;
    taps[TAP_PILOT_SE][0] += w_q * cp * sc11(phi + subc_offset);
    taps[TAP_PILOT_SE][1] += -w_i * cp * sc11(phi + subc_offset);
    taps[TAP_PILOT_SL][0] += w_q * cp * sc11(phi - subc_offset);
    taps[TAP_PILOT_SL][1] += -w_i * cp * sc11(phi - subc_offset);
    if (FULL_QMBOC) begin
      taps[NUM_TAPS-1][0] += cp * (3 * a * w_i + 8 * b * w_q);
      taps[NUM_TAPS-1][1] += cp * (3 * a * w_q - 8 * b * w_i);
    end
  endfunction

  // Decode a raw code to the lane's input for sample n
  static function void decode(logic [7:0] raw, longint n, output int x_i, output int x_q);
    if (REAL_IF_INPUT) begin
      int v = kg_quantizer::level2(raw[1:0]);
      case (int'(n % 4))
        0: begin
          x_i = v;
          x_q = 0;
        end
        1: begin
          x_i = 0;
          x_q = -v;
        end
        2: begin
          x_i = -v;
          x_q = 0;
        end
        default: begin
          x_i = 0;
          x_q = v;
        end
      endcase
    end else begin
      x_i = kg_quantizer::level4(raw[7:4]);
      x_q = kg_quantizer::level4(raw[3:0]);
    end
  endfunction
endclass
