// Every p of the primary and secondary codes, each over a pointer wrap

if (1) begin : codegen_fetch_sweep_p
  bit selected = kg_tb_test_pkg::picked("codegen_fetch_sweep_p");

  localparam string TEST = "codegen_fetch_sweep_p";
  localparam int NUM_JOBS = (REF_PRIMARY_N + 1) / 2;
  localparam int WINDOW_CHIPS = 12;

  tb_codegen_harness #(
      .TEST_NAME(TEST),
      .WATCHDOG (700_000)
  ) u_harness ();

  initial if (selected) begin
    job_t job;
    int   wrap;
    setup(TEST);
    for (int index = 0; index < NUM_JOBS; index++) begin
      job = default_job(index);

      // Data takes the odd p and pilot the next even one, with one w, so their wraps are a chip apart
      job.data_p = 2 * index + 1;
      job.pilot_p = (2 * index + 2 <= REF_PRIMARY_N) ? 2 * index + 2 : random_range(1, REF_PRIMARY_N);
      job.data_w = random_range(1, 5121);
      job.pilot_w = job.data_w;
      wrap = wrap_chip(job.data_p, 0, REF_PRIMARY_N, REF_PRIMARY_LEN);
      if (wrap < 0) wrap = wrap_chip(job.data_p, job.data_w, REF_PRIMARY_N, REF_PRIMARY_LEN);
      if (wrap < 0) wrap = 0;
      job.chip0 = (wrap + REF_PRIMARY_LEN - random_range(3, WINDOW_CHIPS - 4)) % REF_PRIMARY_LEN;

      // Secondary p cycles through 1 to 3607
      job.sec_p = index % REF_SECONDARY_N + 1;
      job.sec_w = random_range(1, 1803);
      wrap = wrap_chip(job.sec_p, 0, REF_SECONDARY_N, REF_SECONDARY_LEN);
      if (wrap < 0) wrap = wrap_chip(job.sec_p, job.sec_w, REF_SECONDARY_N, REF_SECONDARY_LEN);
      if (wrap < 0) wrap = 0;
      job.sec0 = (wrap + REF_SECONDARY_LEN - random_range(1, WINDOW_CHIPS - 4)) % REF_SECONDARY_LEN;

      job.chip_phase = random_range(0, 7);
      job.sec_phase = random_range(0, 7);
      job.lookups = WINDOW_CHIPS * 8;
      job_pool.push_back(job);
    end
    setup_done = 1'b1;
  end
end
