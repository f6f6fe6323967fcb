// Six fetch units at full lookup rate with every buffer at a short-refill seam together

if (1) begin : codegen_fetch_stress
  bit selected = kg_tb_test_pkg::picked("codegen_fetch_stress");

  localparam string TEST = "codegen_fetch_stress";
  localparam int NUM_FETCH = 6;
  localparam int SLOTS = 8;
  localparam int LOAD_SPACING = 384;
  localparam int CHIP_CYCLES = 64;
  localparam int RANDOM_JOBS = 288;

  tb_codegen_harness #(
      .TEST_NAME(TEST),
      .NUM_FETCH(NUM_FETCH),
      .WATCHDOG (200_000)
  ) u_harness ();

  initial if (selected) begin
    job_t job;
    int   id;
    int   chips_before;
    setup(TEST);
    id = 0;

    // Every fetch loads at once where each primary stream needs three reads before its first lookup
    for (int fetch = 0; fetch < NUM_FETCH; fetch++) begin
      job = default_job(id++);
      job.data_w = 4096;
      job.data_p = 10240;
      job.pilot_w = 5121;
      job.pilot_p = 10240;
      job.sec_w = 1024;
      job.sec_p = 3584;
      job.chip0 = 0;
      job.sec0 = 0;
      job.chip_phase = 7;
      job.sec_phase = 7;
      job.lookups = 400;
      job_pool.push_back(job);
    end

    // Aligned codes that start one bit before the end of word 319, reaching their epochs together
    for (int slot = 1; slot < SLOTS; slot++) begin
      for (int fetch = 0; fetch < NUM_FETCH; fetch++) begin
        job = default_job(id++);
        job.data_w = 4096;
        job.data_p = 10240;
        job.pilot_w = 5121;
        job.pilot_p = 10240;
        job.sec_w = 1024;
        job.sec_p = 3584;
        chips_before = ((SLOTS - slot) * LOAD_SPACING + 800) / CHIP_CYCLES;
        job.chip0 = REF_PRIMARY_LEN - chips_before;
        job.sec0 = REF_SECONDARY_LEN - chips_before;
        job.chip_phase = 0;
        job.sec_phase = 0;
        job.lookups = (chips_before + 80) * 8;
        job_pool.push_back(job);
      end
    end

    // Random codes loaded under traffic, some with a secondary jump
    for (int k = 0; k < RANDOM_JOBS; k++) begin
      job = default_job(id++);
      job.data_w = random_range(1, 5121);
      job.data_p = random_range(1, REF_PRIMARY_N);
      job.pilot_w = random_range(1, 5121);
      job.pilot_p = random_range(1, REF_PRIMARY_N);
      job.sec_w = random_range(1, 1803);
      job.sec_p = random_range(1, REF_SECONDARY_N);
      job.chip0 = random_range(0, REF_PRIMARY_LEN - 1);
      job.sec0 = random_range(0, REF_SECONDARY_LEN - 1);
      job.chip_period = random_range(8, 12);
      job.sec_period = random_range(8, 16);
      job.chip_phase = random_range(0, job.chip_period - 1);
      job.sec_phase = random_range(0, job.sec_period - 1);
      job.lookups = random_range(200, 600);
      if (k % 4 == 0) begin
        job.sec_jump_at = random_range(20, job.lookups - 20);
        job.sec_jump_to = random_range(0, REF_SECONDARY_LEN - 1);
      end
      job_pool.push_back(job);
    end
    setup_done = 1'b1;
  end
end
