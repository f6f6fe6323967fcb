// Narrowband interferer

// A CW, optionally swept, at a set J/N and offset from the band centre, on between two samples. The J/N is the
// interferer's power over the noise power in the sample band at the quantizer input. The offset is the tone's
// frequency at complex baseband, so a lite interferer is the real IF tone at fs/4 plus the offset.
class kg_interferer;
  string name;
  real jn_db;
  real offset_hz;
  real sweep_hz_per_s;
  longint sweep_from;
  real phase0;
  longint on_sample;
  longint off_sample;
  bit antenna_mask[2];

  function new(string name, real jn_db, real offset_hz);
    this.name = name;
    this.jn_db = jn_db;
    this.offset_hz = offset_hz;
    sweep_hz_per_s = 0.0;
    sweep_from = 0;
    phase0 = 0.0;
    on_sample = 0;
    off_sample = -1;
    antenna_mask[0] = 1'b1;
    antenna_mask[1] = 1'b1;
  endfunction

  // Sweep at a rate in kHz per millisecond from sample k on
  function void set_sweep(real khz_per_ms, longint k);
    sweep_hz_per_s = khz_per_ms * 1.0e6;
    sweep_from = k;
  endfunction

  function bit active(int antenna, longint k);
    if (!antenna_mask[antenna]) return 1'b0;
    if (k < on_sample) return 1'b0;
    return off_sample < 0 || k < off_sample;
  endfunction

  // Frequency at sample k, which the sweep moves from its first sample
  function real frequency_hz(longint k, real sample_rate_hz);
    real t = real'(k - sweep_from) / sample_rate_hz;
    if (t < 0.0) t = 0.0;
    return offset_hz + sweep_hz_per_s * t;
  endfunction

  // Phase in cycles at sample k, reduced to [0, 1)
  function real cycles(longint k, real sample_rate_hz);
    real whole = offset_hz / sample_rate_hz * real'(k);
    real t = real'(k - sweep_from) / sample_rate_hz;
    real swept = (t > 0.0) ? 0.5 * sweep_hz_per_s * t * t : 0.0;
    real total = phase0 + (whole - $floor(whole)) + (swept - $floor(swept));
    return total - $floor(total);
  endfunction

  // Amplitude for a noise power of sample_rate_hz (one-sided density of 1), the same for a complex tone and a
  // real one, because the real tone's power is half its squared amplitude and so is the real noise's
  function real amplitude(real sample_rate_hz);
    return $sqrt(10.0 ** (jn_db / 10.0) * sample_rate_hz);
  endfunction

  // Add the interferer's sample k to a complex sample, or to a real IF sample on i with the IF mix quarter turn
  function void add_to(int antenna, longint k, real sample_rate_hz, bit real_if, int if_sign, inout real i,
                       inout real q);
    real angle;
    real size;
    if (!active(antenna, k)) return;
    size  = amplitude(sample_rate_hz);
    angle = KG_TWO_PI * cycles(k, sample_rate_hz);
    if (real_if) begin
      angle += real'(if_sign) * KG_TWO_PI * real'(k % 4) / 4.0;
      i += size * $cos(angle);
      return;
    end
    i += size * $cos(angle);
    q += size * $sin(angle);
  endfunction
endclass
