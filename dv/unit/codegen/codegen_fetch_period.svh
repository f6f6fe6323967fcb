// Continuous lookups over a whole code period, corner code included

if (1) begin : codegen_fetch_period
  bit selected = kg_tb_test_pkg::picked("codegen_fetch_period");

  localparam string TEST = "codegen_fetch_period";
  localparam int SLOTS = 8;
  localparam int CHIPS = REF_PRIMARY_LEN + 80;

  tb_codegen_harness #(
      .TEST_NAME(TEST),
      .NUM_FETCH(1),
      .WATCHDOG (2_000_000)
  ) u_harness ();

  initial if (selected) begin
    job_t job;
    setup(TEST);
    for (int slot = 0; slot < SLOTS; slot++) begin
      job = default_job(slot);
      job.data_w = (slot == 0) ? 5121 : random_range(1, 5121);
      job.data_p = (slot == 0) ? REF_PRIMARY_N : random_range(1, REF_PRIMARY_N);
      job.pilot_w = (slot == 1) ? 5121 : random_range(1, 5121);
      job.pilot_p = (slot == 1) ? REF_PRIMARY_N : random_range(1, REF_PRIMARY_N);
      job.sec_w = (slot < 2) ? 1803 : random_range(1, 1803);
      job.sec_p = (slot < 2) ? REF_SECONDARY_N : random_range(1, REF_SECONDARY_N);
      job.chip0 = REF_PRIMARY_LEN - 40 + slot;
      job.sec0 = random_range(0, REF_SECONDARY_LEN - 1);
      job.chip_phase = slot % 8;
      job.sec_phase = (slot + 3) % 8;
      job.lookups = CHIPS * 8;
      job_pool.push_back(job);
    end
    setup_done = 1'b1;
  end
end
