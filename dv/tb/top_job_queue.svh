// Job queue limits and order at the top level

if (1) begin : top_job_queue
  bit selected = kg_tb_test_pkg::picked("top_job_queue");

  localparam int QUEUE_DEPTH = 8;

  initial if (selected) begin
    automatic logic [31:0] value;
    automatic int satellite;
    automatic search_job_t job;
    automatic search_event_t result;
    automatic int level_shift;

    env.setup("top_job_queue", 6_000_000);
    satellite = env.add_satellite(45.0);
    env.power_up();
    env.wait_codegen_ready(300_000);
    env.write("IRQ_ENABLE", 1 << IRQ_JOB_REFUSED);
    level_shift = env.shift("MGR_JOBS_LEVEL");

    // Fill the queue while the engine is disabled
    job = job_for_satellite(satellite, 0);
    job.coarse_bins = 1;
    job.first_block = env.random.range(0, SEARCH_BLOCKS - 1);
    job.last_block = job.first_block;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      job.tag = 16 + k;
      job.new_snapshot = (k == 0);
      push_job(job);
      env.read("MGR_JOBS", value);
      env.check(int'((value >> level_shift) & 32'hF) == k + 1 && (value >> env.shift("MGR_JOBS_REFUSED_COUNT")) == 0,
                $sformatf("queue level after push %0d: MGR_JOBS %h", k + 1, value));
    end
    env.read("IRQ_STATUS", value);
    env.check(!value[IRQ_JOB_REFUSED] && !env.irq, $sformatf("no refusal while the queue fills, status %h", value));

    // The ninth push is refused
    job.tag = 99;
    push_job(job);
    env.core_cycles(4);
    env.read("MGR_JOBS", value);
    env.check(int'((value >> level_shift) & 32'hF) == QUEUE_DEPTH && (value >> env.shift("MGR_JOBS_REFUSED_COUNT")) == 1,
              $sformatf("full queue refuses a push: MGR_JOBS %h", value));
    env.read("IRQ_STATUS", value);
    env.check(value[IRQ_JOB_REFUSED], $sformatf("JOB_REFUSED interrupt status, %h", value));
    env.check(env.irq, "irq output high for the refusal");
    env.write("IRQ_STATUS", 1 << IRQ_JOB_REFUSED);
    env.core_cycles(4);
    env.read("IRQ_STATUS", value);
    env.check(!value[IRQ_JOB_REFUSED] && !env.irq, $sformatf("refusal cleared, status %h irq %0d", value, env.irq));

    // Enable the engine and see every queued job answered in order
    env.write("ACQ_CTRL", 1);
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      next_event(result, k == 0 ? 4_000_000 : 400_000);
      env.check(result.kind == EVENT_RESULT && result.tag == 16 + k, $sformatf(
                "result %0d has tag %0d, expected %0d", k, result.tag, 16 + k));
    end
    env.read("MGR_JOBS", value);
    env.check(int'((value >> level_shift) & 32'hF) == 0 && (value >> env.shift("MGR_JOBS_REFUSED_COUNT")) == 1,
              $sformatf("queue empty after the run, MGR_JOBS %h", value));
    env.read("ACQ_JOBS_DONE", value);
    env.check(value == QUEUE_DEPTH, $sformatf("jobs done %0d", value));
    env.read("MGR_EVENTS", value);
    env.check(value == 0, $sformatf("no event dropped or left, MGR_EVENTS %h", value));
    env.finish();
  end
end
