// Every w of the primary and secondary codes, each over a pointer wrap

if (1) begin : codegen_fetch_sweep_w
  bit selected = kg_tb_test_pkg::picked("codegen_fetch_sweep_w");

  localparam string TEST = "codegen_fetch_sweep_w";
  localparam int HALF_W = 2561;
  localparam int WINDOW_CHIPS = 12;

  tb_codegen_harness #(
      .TEST_NAME(TEST),
      .WATCHDOG (400_000)
  ) u_harness ();

  initial if (selected) begin
    job_t job;
    int   wrap;
    setup(TEST);
    for (int index = 0; index < HALF_W; index++) begin
      job = default_job(index);

      // Data takes w = index + 1 and pilot w = index + 2561, both wrapping in the window
      job.data_w = index + 1;
      job.pilot_w = index + HALF_W;
      job.data_p = random_range(15, REF_PRIMARY_N);
      if (index % 2 == 0) begin
        job.pilot_p = job.data_p;
        wrap = wrap_chip(job.data_p, 0, REF_PRIMARY_N, REF_PRIMARY_LEN);
      end else begin
        job.pilot_p = (job.data_p + job.data_w - job.pilot_w + 2 * REF_PRIMARY_N - 1) % REF_PRIMARY_N + 1;
        wrap = wrap_chip(job.data_p, job.data_w, REF_PRIMARY_N, REF_PRIMARY_LEN);
        if (wrap < 0) wrap = wrap_chip(job.data_p, 0, REF_PRIMARY_N, REF_PRIMARY_LEN);
      end
      job.chip0 = (wrap + REF_PRIMARY_LEN - random_range(2, WINDOW_CHIPS - 4)) % REF_PRIMARY_LEN;

      // Secondary w cycles through 1 to 1803
      job.sec_w = index % 1803 + 1;
      job.sec_p = random_range(1, REF_SECONDARY_N);
      wrap = wrap_chip(job.sec_p, (index % 4 < 2) ? 0 : job.sec_w, REF_SECONDARY_N, REF_SECONDARY_LEN);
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
