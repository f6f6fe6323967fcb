// Secondary jumps, chip jumps and early lookups, and the recovery after each

if (1) begin : codegen_fetch_jump
  bit selected = kg_tb_test_pkg::picked("codegen_fetch_jump");

  localparam string TEST = "codegen_fetch_jump";
  localparam int NUM_JOBS = 240;

  tb_codegen_harness #(
      .TEST_NAME(TEST),
      .WATCHDOG (200_000)
  ) u_harness ();

  initial if (selected) begin
    job_t job;
    setup(TEST);
    for (int k = 0; k < NUM_JOBS; k++) begin
      job = default_job(k);
      job.data_w = random_range(1, 5121);
      job.data_p = random_range(1, REF_PRIMARY_N);
      job.pilot_w = random_range(1, 5121);
      job.pilot_p = random_range(1, REF_PRIMARY_N);
      job.sec_w = random_range(1, 1803);
      job.sec_p = random_range(1, REF_SECONDARY_N);
      job.chip0 = random_range(0, REF_PRIMARY_LEN - 1);
      job.sec0 = random_range(0, REF_SECONDARY_LEN - 1);
      job.lookups = 400;
      case (k % 5)
        // Secondary offset applied by a jump
        0: begin
          job.sec_jump_at = random_range(10, 200);
          job.sec_jump_to = random_range(0, REF_SECONDARY_LEN - 1);
          job.lookups = 1600;
        end
        // Chip index jumps forward or back, as a late update would cause
        1: begin
          job.chip_jump_at = random_range(10, 200);
          case (k % 3)
            0: job.chip_jump_to = (job_chip(job, job.chip_jump_at) + REF_PRIMARY_LEN - 1) % REF_PRIMARY_LEN;
            1: job.chip_jump_to = (job_chip(job, job.chip_jump_at) + random_range(2, 9)) % REF_PRIMARY_LEN;
            default: job.chip_jump_to = random_range(0, REF_PRIMARY_LEN - 1);
          endcase
        end
        // Lookups before the load has filled
        2: begin
          job.wait_cycles = random_range(1, 100);
          job.chip_phase  = 7;
        end
        // Restarts so frequent that reads are often in flight
        4: begin
          job.chip_jump_every = random_range(40, 80);
          job.sec_jump_every = random_range(2, 24);
          job.lookups = 400;
        end
        // Both jumps in one lookup
        default: begin
          job.sec_jump_at  = random_range(10, 200);
          job.sec_jump_to  = random_range(0, REF_SECONDARY_LEN - 1);
          job.chip_jump_at = job.sec_jump_at;
          job.chip_jump_to = random_range(0, REF_PRIMARY_LEN - 1);
        end
      endcase
      job_pool.push_back(job);
    end
    setup_done = 1'b1;
  end
end
