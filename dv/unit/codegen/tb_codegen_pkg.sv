// Code generator testbench model and job pool

package tb_codegen_pkg;

  // Each test uses part of this package.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int REF_PRIMARY_N = 10243;
  localparam int REF_PRIMARY_LEN = 10230;
  localparam int REF_SECONDARY_N = 3607;
  localparam int REF_SECONDARY_LEN = 1800;
  localparam int LOAD_WAIT = 144;
  localparam int LOAD_GAP = 384;
  localparam int SEC_RESYNC = 8192;
  localparam int JUMP_RECOVERY = 256;

  bit primary_legendre[REF_PRIMARY_N];
  bit secondary_legendre[REF_SECONDARY_N];

  function automatic int square_mod(int x, int n);
    longint square;
    square = longint'(x) * longint'(x);
    return int'(square % longint'(n));
  endfunction

  // Legendre sequences from the residue set
  function automatic void build_reference();
    for (int k = 0; k < REF_PRIMARY_N; k++) primary_legendre[k] = 1'b0;
    for (int k = 0; k < REF_SECONDARY_N; k++) secondary_legendre[k] = 1'b0;
    for (int x = 1; x < REF_PRIMARY_N; x++) primary_legendre[square_mod(x, REF_PRIMARY_N)] = 1'b1;
    for (int x = 1; x < REF_SECONDARY_N; x++) secondary_legendre[square_mod(x, REF_SECONDARY_N)] = 1'b1;
  endfunction

  // Weil chip C(n; w, p)
  function automatic bit primary_chip(int n, int w, int p);
    int a;
    a = (n + p - 1) % REF_PRIMARY_N;
    return primary_legendre[a] ^ primary_legendre[(a+w)%REF_PRIMARY_N];
  endfunction

  function automatic bit secondary_chip(int n, int w, int p);
    int a;
    a = (n + p - 1) % REF_SECONDARY_N;
    return secondary_legendre[a] ^ secondary_legendre[(a+w)%REF_SECONDARY_N];
  endfunction

  function automatic logic [2:0] primary_window(int n, int w, int p);
    int prior_chip;
    int next_chip;
    prior_chip = (n == 0) ? REF_PRIMARY_LEN - 1 : n - 1;
    next_chip  = (n == REF_PRIMARY_LEN - 1) ? 0 : n + 1;
    return {primary_chip(next_chip, w, p), primary_chip(n, w, p), primary_chip(prior_chip, w, p)};
  endfunction

  // First chip where pointer (n + p - 1 + shift) wraps to 0, or -1
  function automatic int wrap_chip(int p, int shift, int n_mod, int len);
    int start;
    int chip;
    start = (p - 1 + shift) % n_mod;
    chip  = n_mod - start;
    return (chip < len) ? chip : -1;
  endfunction

  // Named seeds
  function automatic int unsigned seed_from_name(string name);
    int unsigned hash;
    hash = 32'd2166136261;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ int'(name[i])) * 32'd16777619;
    return hash;
  endfunction

  int unsigned rng_state = 32'd1;

  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  // One channel's life in a test
  typedef struct {
    int id;
    int data_w;
    int data_p;
    int pilot_w;
    int pilot_p;
    int sec_w;
    int sec_p;
    int chip0;
    int sec0;
    int lookups;
    int chip_period;
    int chip_phase;
    int sec_period;
    int sec_phase;
    int wait_cycles;
    int sec_jump_at;
    int sec_jump_to;
    int chip_jump_at;
    int chip_jump_to;
    int chip_jump_every;
    int sec_jump_every;
  } job_t;

  // Lookup expected by a lane stand-in
  typedef struct {
    int issued;
    int slot;
    int job_id;
    int chip;
    int sec;
    logic [2:0] data;
    logic [2:0] pilot;
    bit sec_value;
    bit must_ok;
    bit check_sec;
  } lookup_expect_t;

  // Word read by a side client
  typedef struct {
    kg_pkg::code_store_e store;
    int                  addr;
  } side_read_t;

  job_t job_pool[$];
  int jobs_started;
  int jobs_done;
  int checks_passed;
  int checks_failed;
  int lookups_skipped;
  bit verbose;
  bit setup_done;

  // Seed from +seed_name and build the model
  function automatic void setup(string test);
    string name;
    if (!$value$plusargs("seed_name=%s", name)) name = "amber";
    rng_state = seed_from_name(name);
    if (rng_state == 0) rng_state = 1;
    verbose = $test$plusargs("verbose");
    build_reference();
    $display("%s: seed name %s", test, name);
  endfunction

  function automatic job_t default_job(int id);
    job_t job;
    job.id = id;
    job.data_w = 1;
    job.data_p = 1;
    job.pilot_w = 1;
    job.pilot_p = 1;
    job.sec_w = 1;
    job.sec_p = 1;
    job.chip0 = 0;
    job.sec0 = 0;
    job.lookups = 64;
    job.chip_period = 8;
    job.chip_phase = 0;
    job.sec_period = 8;
    job.sec_phase = 4;
    job.wait_cycles = LOAD_WAIT;
    job.sec_jump_at = -1;
    job.sec_jump_to = 0;
    job.chip_jump_at = -1;
    job.chip_jump_to = 0;
    job.chip_jump_every = 0;
    job.sec_jump_every = 0;
    return job;
  endfunction

  // Index next_chip `steps` steps of a lookup schedule
  function automatic int advanced(int base, int lookup, int period, int phase, int len);
    int steps;
    steps = (period == 0) ? 0 : (lookup + phase) / period;
    return (base + steps) % len;
  endfunction

  function automatic int job_chip(job_t job, int lookup);
    if (job.chip_jump_every > 0) begin
      return (advanced(job.chip0, lookup, job.chip_period, job.chip_phase, REF_PRIMARY_LEN) +
              7 * (lookup / job.chip_jump_every)) % REF_PRIMARY_LEN;
    end
    if (job.chip_jump_at >= 0 && lookup >= job.chip_jump_at) begin
      return (job.chip_jump_to + advanced(0, lookup, job.chip_period, job.chip_phase, REF_PRIMARY_LEN) -
              advanced(0, job.chip_jump_at, job.chip_period, job.chip_phase, REF_PRIMARY_LEN) + REF_PRIMARY_LEN) %
          REF_PRIMARY_LEN;
    end
    return advanced(job.chip0, lookup, job.chip_period, job.chip_phase, REF_PRIMARY_LEN);
  endfunction

  function automatic int job_sec(job_t job, int lookup);
    if (job.sec_jump_every > 0) begin
      return (advanced(job.sec0, lookup, job.sec_period, job.sec_phase, REF_SECONDARY_LEN) +
              5 * (lookup / job.sec_jump_every)) % REF_SECONDARY_LEN;
    end
    if (job.sec_jump_at >= 0 && lookup >= job.sec_jump_at) begin
      return (job.sec_jump_to + advanced(0, lookup, job.sec_period, job.sec_phase, REF_SECONDARY_LEN) -
              advanced(0, job.sec_jump_at, job.sec_period, job.sec_phase, REF_SECONDARY_LEN) + REF_SECONDARY_LEN) %
          REF_SECONDARY_LEN;
    end
    return advanced(job.sec0, lookup, job.sec_period, job.sec_phase, REF_SECONDARY_LEN);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
