// Search array reference model

package tb_acq_array_pkg;
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;

  // Figures typed in from the B1C signal document and the array rules
  localparam int MODEL_N = 10243;
  localparam int MODEL_CHIPS = 10230;
  localparam int MODEL_MS_SAMPLES = 4092;
  localparam int MODEL_MS = 10;
  localparam int MODEL_SAMPLES = MODEL_MS_SAMPLES * MODEL_MS;
  localparam int MODEL_HYPS = NUM_HYPOTHESES;

  // Coarse wipe table from its rule, amplitude 8 at the centres of 32 phase steps
  localparam int WIPE_STEPS = 32;
  localparam real WIPE_AMPLITUDE = 8.0;
  localparam real MODEL_PI = 3.14159265358979323846;

  typedef struct {
    int I;
    int Q;
  } cplx_t;

  bit legendre[MODEL_N];

  // Mark the nonzero squares modulo N
  function automatic void build_legendre();
    longint square;
    for (int k = 0; k < MODEL_N; k++) legendre[k] = 1'b0;
    for (longint x = 1; x < MODEL_N; x++) begin
      square = (x * x) % MODEL_N;
      legendre[square] = 1'b1;
    end
  endfunction

  // Pilot chip n of code (w, p) as +1 or -1
  function automatic int chip_sign(int n, int w, int p);
    int a;
    int b;
    a = (n + p - 1) % MODEL_N;
    b = (a + w) % MODEL_N;
    return (legendre[a] ^ legendre[b]) ? -1 : 1;
  endfunction

  // Deterministic snapshot content from a hash of bank, snapshot and sample
  function automatic decim_sample_t snapshot_sample(int salt, int bank, int snapshot, int k);
    int unsigned   h;
    decim_sample_t s;
    h   = (k + 1) * 32'h9E37_79B1 ^ (bank * 32'h85EB_CA6B) ^ (snapshot * 32'hC2B2_AE35) ^ salt;
    h   = h ^ (h >> 15);
    h   = h * 32'h2C1B_3C6D;
    h   = h ^ (h >> 12);
    s.i = h[5:4];
    s.q = h[9:8];
    return s;
  endfunction

  class acq_array_model;
    int salt;
    int replica[];
    cplx_t wiped[MODEL_SAMPLES];

    function new(int salt);
      this.salt = salt;
    endfunction

    // Replica of generator sample j, from phase B and the code rate
    function void make_replica(acq_pass_t pass);
      int chip;
      longint unsigned frac;
      int base;
      int w;
      int p;
      base = int'(pass.block) * MODEL_HYPS;
      w = int'(pass.pilot_code.w);
      p = int'(pass.pilot_code.p);
      chip = (base / 4) % MODEL_CHIPS;
      frac = (longint'(base % 4) << 30) + (longint'(1) << 29);
      replica = new[MODEL_HYPS - 1 + MODEL_SAMPLES];
      for (int j = 0; j < replica.size(); j++) begin
        replica[j] = chip_sign(chip, w, p) * ((frac >= 64'h8000_0000) ? -1 : 1);
        frac = frac + longint'(pass.code_rate);
        if (frac >= 64'h1_0000_0000) begin
          frac = frac - 64'h1_0000_0000;
          chip = (chip + 1) % MODEL_CHIPS;
        end
      end
    endfunction

    // Wiped snapshot samples with phase from zero at sample 0
    function void make_wiped(acq_pass_t pass);
      longint unsigned theta;
      decim_sample_t x;
      int xi;
      int xq;
      int index;
      real centre;
      int wipe_cos[WIPE_STEPS];
      int wipe_sin[WIPE_STEPS];

      // Round the scaled cosine and sine of each step centre
      for (int step = 0; step < WIPE_STEPS; step++) begin
        centre = 2.0 * MODEL_PI * (real'(step) + 0.5) / real'(WIPE_STEPS);
        wipe_cos[step] = int'(WIPE_AMPLITUDE * $cos(centre));
        wipe_sin[step] = int'(WIPE_AMPLITUDE * $sin(centre));
      end

      theta = 0;
      for (int k = 0; k < MODEL_SAMPLES; k++) begin
        x = snapshot_sample(salt, int'(pass.bank), int'(pass.snapshot), k);
        xi = 2 * int'(x.i) + 1;
        xq = 2 * int'(x.q) + 1;
        index = int'(theta >> 27);
        wiped[k].I = xi * wipe_cos[index] + xq * wipe_sin[index];
        wiped[k].Q = xq * wipe_cos[index] - xi * wipe_sin[index];
        theta = (theta + longint'(unsigned'(pass.carr_rate))) & 64'hFFFF_FFFF;
      end
    endfunction

    function void prepare(acq_pass_t pass);
      make_replica(pass);
      make_wiped(pass);
    endfunction

    // Partial m of hypothesis h
    function cplx_t partial(int m, int h);
      cplx_t sum;
      int r;
      sum.I = 0;
      sum.Q = 0;
      for (int k = m * MODEL_MS_SAMPLES; k < (m + 1) * MODEL_MS_SAMPLES; k++) begin
        r = replica[h+k];
        sum.I += r * wiped[k].I;
        sum.Q += r * wiped[k].Q;
      end
      return sum;
    endfunction
  endclass

endpackage
