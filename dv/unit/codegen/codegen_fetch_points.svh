// Weil chips at load, pointer wraps, the epoch and the p = 10243, w = 5121 corner

if (1) begin : codegen_fetch_points
  bit selected = kg_tb_test_pkg::picked("codegen_fetch_points");

  localparam string TEST = "codegen_fetch_points";
  localparam int CORNER_W = 5121;
  localparam int CORNER_P = 10243;
  localparam int PIECES = 48;

  tb_codegen_harness #(
      .TEST_NAME(TEST),
      .WATCHDOG (400_000)
  ) u_harness ();

  function automatic job_t random_job(int id);
    job_t job;
    job = default_job(id);
    job.data_w = random_range(1, 5121);
    job.data_p = random_range(1, 10243);
    job.pilot_w = random_range(1, 5121);
    job.pilot_p = random_range(1, 10243);
    job.sec_w = random_range(1, 1803);
    job.sec_p = random_range(1, 3607);
    job.chip0 = random_range(0, REF_PRIMARY_LEN - 1);
    job.sec0 = random_range(0, REF_SECONDARY_LEN - 1);
    return job;
  endfunction

  function automatic void set_chips(ref job_t job, input int chips, input int period);
    job.chip_period = period;
    job.lookups = chips * period;
  endfunction

  initial if (selected) begin
    job_t job;
    int   id;
    int   piece_chips;
    setup(TEST);
    id = 0;

    // Corner code over the whole period in pieces, each piece crossing into the next
    piece_chips = (REF_PRIMARY_LEN + PIECES - 1) / PIECES;
    for (int piece = 0; piece < PIECES; piece++) begin
      job = random_job(id++);
      job.data_w = CORNER_W;
      job.data_p = CORNER_P;
      job.pilot_w = CORNER_W;
      job.pilot_p = CORNER_P;
      job.chip0 = piece * piece_chips;
      job.sec_w = 1803;
      job.sec_p = 3607;
      job.sec0 = (piece * 40) % REF_SECONDARY_LEN;
      set_chips(job, piece_chips + 2, 8);
      job_pool.push_back(job);
    end

    // Loads at the first and last chip, stepping or holding at the first lookup
    for (int k = 0; k < 8; k++) begin
      job = random_job(id++);
      job.chip0 = (k % 2 == 0) ? 0 : REF_PRIMARY_LEN - 1;
      job.sec0 = (k < 4) ? 0 : REF_SECONDARY_LEN - 1;
      job.chip_phase = (k % 4 < 2) ? 7 : 0;
      job.sec_phase = (k % 4 < 2) ? 0 : 7;
      set_chips(job, 24, 8);
      job_pool.push_back(job);
    end

    // Across the epoch at several step rates
    for (int k = 0; k < 16; k++) begin
      job = random_job(id++);
      job.chip0 = REF_PRIMARY_LEN - 1 - random_range(0, 20);
      job.sec0 = REF_SECONDARY_LEN - 1 - random_range(0, 4);
      set_chips(job, 40, 8 + (k % 4) * 3);
      job.sec_period = 8 + (k % 3);
      job_pool.push_back(job);
    end

    // Across the wrap of each primary pointer
    for (int k = 0; k < 32; k++) begin
      int wrap;
      job = random_job(id++);
      case (k % 4)
        0: wrap = wrap_chip(job.data_p, 0, REF_PRIMARY_N, REF_PRIMARY_LEN);
        1: wrap = wrap_chip(job.data_p, job.data_w, REF_PRIMARY_N, REF_PRIMARY_LEN);
        2: wrap = wrap_chip(job.pilot_p, 0, REF_PRIMARY_N, REF_PRIMARY_LEN);
        default: wrap = wrap_chip(job.pilot_p, job.pilot_w, REF_PRIMARY_N, REF_PRIMARY_LEN);
      endcase
      if (wrap < 0) wrap = 0;
      job.chip0 = (wrap + REF_PRIMARY_LEN - random_range(2, 12)) % REF_PRIMARY_LEN;
      wrap = wrap_chip(job.sec_p, (k % 2 == 1) ? job.sec_w : 0, REF_SECONDARY_N, REF_SECONDARY_LEN);
      if (wrap < 0) wrap = 0;
      job.sec0 = (wrap + REF_SECONDARY_LEN - random_range(1, 3)) % REF_SECONDARY_LEN;
      set_chips(job, 32, 8);
      job_pool.push_back(job);
    end

    // Secondary corner across its epoch
    for (int k = 0; k < 4; k++) begin
      job = random_job(id++);
      job.sec_w = 1803;
      job.sec_p = 3607;
      job.sec0 = REF_SECONDARY_LEN - 1 - k;
      set_chips(job, 40, 8);
      job_pool.push_back(job);
    end

    // Start and reload pointers whose sum before reduction is exactly N
    for (int k = 0; k < 8; k++) begin
      int first;
      job = random_job(id++);
      job.chip0 = random_range(2, 5000);
      first = job.chip0 - 1;
      job.data_p = REF_PRIMARY_N - first + 1;
      job.pilot_w = random_range(1, 5121);
      job.pilot_p = (2 * REF_PRIMARY_N - first - job.pilot_w) % REF_PRIMARY_N + 1;
      job.sec0 = random_range(1, 1700);
      job.sec_p = REF_SECONDARY_N - job.sec0 + 1;
      if (k % 2 == 1) begin
        job.data_w = 5121;
        job.data_p = REF_PRIMARY_N + 1 - job.data_w;
        job.sec_w  = 1803;
        job.sec_p  = REF_SECONDARY_N + 1 - job.sec_w;
        job.chip0  = REF_PRIMARY_LEN - 12;
        job.sec0   = REF_SECONDARY_LEN - 1;
      end
      set_chips(job, 24, 8);
      job_pool.push_back(job);
    end

    // A chip jump to a chip whose start pointer sum is exactly N
    for (int k = 0; k < 4; k++) begin
      job = random_job(id++);
      job.chip_jump_at = 40;
      job.chip_jump_to = random_range(2, 5000);
      job.data_p = REF_PRIMARY_N - (job.chip_jump_to - 1) + 1;
      job.sec_jump_at = 40;
      job.sec_jump_to = random_range(1, 1700);
      job.sec_p = REF_SECONDARY_N - job.sec_jump_to + 1;
      set_chips(job, 60, 8);
      job_pool.push_back(job);
    end

    setup_done = 1'b1;
  end
end
