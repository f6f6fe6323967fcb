// Multi-satellite B1C sample generator

class kg_b1c_generator;
  kg_b1c_satellite satellites[$];
  real sample_rate_hz;
  bit real_if;
  int if_sign;
  real antenna_delay_s[2];
  real antenna_offset_s[2];
  bit noise_enable;
  real noise_rms;
  kg_tb_random noise[2];
  longint pulse_period;
  longint pulse_width;
  real pulse_levels[$];
  kg_interferer interferers[$];

  function new(real sample_rate_hz, bit real_if, longint unsigned seed);
    this.sample_rate_hz = sample_rate_hz;
    this.real_if = real_if;
    if_sign = 1;
    noise_enable = 1'b1;
    noise_rms = $sqrt(sample_rate_hz / 2.0);
    foreach (noise[a]) begin
      noise[a] = new(seed + 64'(a) * 64'h1234_5678_9ABC);
      antenna_delay_s[a] = 0.0;
      antenna_offset_s[a] = 0.0;
    end
    pulse_period = 0;
    pulse_width = 0;
  endfunction

  // Pulsed interference in sample k, in units of the noise RMS, the same on both rails
  function real pulse(longint k);
    longint count;
    longint index;
    if (pulse_period <= 0 || pulse_levels.size() == 0 || k < 0) return 0.0;
    if (k % pulse_period >= pulse_width) return 0.0;
    count = pulse_levels.size();
    index = (k / pulse_period) % count;
    return pulse_levels[index] * noise_rms;
  endfunction

  function void add(kg_b1c_satellite satellite);
    satellites.push_back(satellite);
  endfunction

  function void add_interferer(kg_interferer interferer);
    interferers.push_back(interferer);
  endfunction

  // Sum of the interferers in one antenna's sample k
  function void interference(int antenna, longint k, inout real i, inout real q);
    foreach (interferers[j]) interferers[j].add_to(antenna, k, sample_rate_hz, real_if, if_sign, i, q);
  endfunction

  // Instant of an antenna's sample k on the antenna 0 time axis
  function real sample_time(int antenna, longint k);
    return real'(k) / sample_rate_hz + antenna_offset_s[antenna];
  endfunction

  // Truth of a satellite as seen in one antenna's sample k
  function kg_truth_t truth(int satellite, int antenna, longint k);
    return satellites[satellite].truth(sample_time(antenna, k) - antenna_delay_s[antenna]);
  endfunction

  // Return one sample, complex baseband or real IF on i (q is zero)
  function void sample (int antenna, longint k, output real i, output real q);
    real t = sample_time(antenna, k);
    real sum_i = 0.0;
    real sum_q = 0.0;
    foreach (satellites[s]) begin
      real part_i;
      real part_q;
      satellites[s].baseband(t - antenna_delay_s[antenna], part_i, part_q);
      sum_i += part_i;
      sum_q += part_q;
    end

    // Mix real IF at fs/4, where exp(j pi k / 2) steps through 1, j, -1, -j
    if (real_if) begin
      real mixed;
      int  quarter = int'(k % 4);
      if (if_sign < 0) quarter = (4 - quarter) % 4;
      case (quarter)
        0: mixed = sum_i;
        1: mixed = -sum_q;
        2: mixed = -sum_i;
        default: mixed = sum_q;
      endcase
      i = $sqrt(2.0) * mixed + pulse(k);
      q = 0.0;
      if (noise_enable) i += noise_rms * noise[antenna].gaussian();
      interference(antenna, k, i, q);
      return;
    end
    i = sum_i + pulse(k);
    q = sum_q + pulse(k);
    if (noise_enable) begin
      i += noise_rms * noise[antenna].gaussian();
      q += noise_rms * noise[antenna].gaussian();
    end
    interference(antenna, k, i, q);
  endfunction
endclass
