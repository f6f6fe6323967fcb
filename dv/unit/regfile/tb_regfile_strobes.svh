// Strobes, job window, event window and new interrupts, at the C header's offsets

int strobe_pulses[string];
int strobe_long = 0;
acq_job_t jobs_pushed[$];

always @(posedge clk) begin
  if (rst_n) begin
    if (csr.acq_cfg.counter_clear) strobe_pulses["ACQ_CLEAR"]++;
    if (csr.event_pop) strobe_pulses["EVENT_POP"]++;
    if (csr.pps_cfg.steer_write) strobe_pulses["PPS_STEER"]++;
    if (csr.pps_cfg.time_mark_ack) strobe_pulses["TMARK_ACK"]++;
    if (host_jobs.valid && host_jobs.ready) jobs_pushed.push_back(host_jobs.data);
  end
end

function automatic logic [15:0] header_offset(string reg_name);
  int offset;
  offset = kg_header_offset(reg_name);
  if (offset < 0) $fatal(1, "register %s is not in the header", reg_name);
  return 16'(offset);
endfunction

function automatic int header_shift(string field_name);
  int shift;
  shift = kg_header_shift(field_name);
  if (shift < 0) $fatal(1, "field %s is not in the header", field_name);
  return shift;
endfunction

task automatic test_strobes();
  string strobes[4] = '{"ACQ_CLEAR", "EVENT_POP", "PPS_STEER", "TMARK_ACK"};
  string irq_names[6] = '{"ACQ_DONE", "JOB_REFUSED", "SEC_SYNC", "MGR_EVENT", "PPS", "NOTCH"};
  logic [31:0] data;
  acq_job_t job;
  mgr_event_t head;

  bus_idle();
  status_clear();
  host_cmds.ready = 1'b1;
  host_jobs.ready = 1'b1;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);

  // One pulse per strobe write with bit 0 set
  $display("%s: write-only strobes", name);
  foreach (strobes[k]) begin
    bit present;
    int expect_count;
    present = (strobes[k] == "PPS_STEER" || strobes[k] == "TMARK_ACK") ? HAS_TIMING_PORTS : 1'b1;
    strobe_pulses[strobes[k]] = 0;
    write_ok(header_offset(strobes[k]), 32'h0000_0001);
    write_ok(header_offset(strobes[k]), 32'hFFFF_FFFE);
    write_ok(header_offset(strobes[k]), 32'h0000_0001, 4'b1110);
    write_ok(header_offset(strobes[k]), 32'h0000_0001);
    repeat (3) @(posedge clk);
    expect_count = present ? 2 : 0;
    check(strobe_pulses[strobes[k]] == expect_count, $sformatf(
          "%s gave %0d pulses, expected %0d", strobes[k], strobe_pulses[strobes[k]], expect_count));
    read_ok(header_offset(strobes[k]), data);
    check(data == '0, $sformatf("%s reads %h", strobes[k], data));
  end

  // Job window and push
  $display("%s: job window", name);
  for (int pass = 0; pass < 4; pass++) begin
    acq_job_t first_job;
    job = acq_job_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    job.channel = channel_t'($urandom_range(63));
    write_ok(header_offset("JOB_CTRL"), (32'(job.tag) << header_shift("JOB_CTRL_TAG"
             )) | (32'(job.antenna) << header_shift("JOB_CTRL_ANTENNA")) | (32'(job.new_snapshot) << header_shift(
             "JOB_CTRL_NEW_SNAPSHOT")) | (32'(job.handoff) << header_shift("JOB_CTRL_HANDOFF"
             )) | (32'(job.auto_assign) << header_shift("JOB_CTRL_AUTO_ASSIGN")) | (32'(job.channel) << header_shift(
             "JOB_CTRL_CHANNEL")));
    write_ok(header_offset("JOB_PILOT_CODE"), (32'(job.pilot_code.w) << header_shift("JOB_PILOT_CODE_W"
             )) | (32'(job.pilot_code.p) << header_shift("JOB_PILOT_CODE_P")));
    write_ok(header_offset("JOB_DATA_CODE"), (32'(job.data_code.w) << header_shift("JOB_PILOT_CODE_W"
             )) | (32'(job.data_code.p) << header_shift("JOB_PILOT_CODE_P")));
    write_ok(header_offset("JOB_SEC_CODE"), (32'(job.sec_code.w) << header_shift("JOB_SEC_CODE_W"
             )) | (32'(job.sec_code.p) << header_shift("JOB_SEC_CODE_P")));
    write_ok(header_offset("JOB_DOPPLER"), (32'($unsigned(job.centre_doppler)) << header_shift("JOB_DOPPLER_CENTRE"
             )) | (32'(job.coarse_bins) << header_shift("JOB_DOPPLER_COARSE_BINS")));
    write_ok(header_offset("JOB_BLOCKS"), (32'(job.first_block) << header_shift("JOB_BLOCKS_FIRST"
             )) | (32'(job.last_block) << header_shift("JOB_BLOCKS_LAST")));
    write_ok(header_offset("JOB_SEARCH"), (32'(job.noncoh_count) << header_shift("JOB_SEARCH_NONCOH_COUNT"
             )) | (32'(job.power_shift) << header_shift("JOB_SEARCH_POWER_SHIFT")));
    write_ok(header_offset("JOB_THRESHOLDS"), (32'(job.t1) << header_shift("JOB_THRESHOLDS_T1"
             )) | (32'(job.t2) << header_shift("JOB_THRESHOLDS_T2")));
    jobs_pushed.delete();
    write_ok(header_offset("JOB_PUSH"), 32'h1);
    first_job = job;
    first_job.reacq = 1'b0;
    first_job.gen = '0;

    // A window write after the push does not reach the pushed job
    write_ok(header_offset("JOB_THRESHOLDS"), ~((32'(job.t1) << header_shift("JOB_THRESHOLDS_T1"
             )) | (32'(job.t2) << header_shift("JOB_THRESHOLDS_T2"))));
    write_ok(header_offset("JOB_PUSH"), 32'h0);
    repeat (3) @(posedge clk);
    check(jobs_pushed.size() == 1, $sformatf("push %0d gave %0d jobs", pass, jobs_pushed.size()));
    if (jobs_pushed.size() > 0) begin
      check(jobs_pushed[0] == first_job, $sformatf("push %0d: job %p, expected %p", pass, jobs_pushed[0], first_job));
    end
  end

  // Event window follows the queue head
  $display("%s: event window", name);
  for (int pass = 0; pass < 8; pass++) begin
    logic [$bits(mgr_event_t)-1:0] bits;
    for (int k = 0; k < $bits(mgr_event_t); k += 32) bits = (bits << 32) | $bits(mgr_event_t)'($urandom());
    head = mgr_event_t'(bits);
    head.kind = mgr_event_e'($urandom_range(4));
    @(negedge clk);
    csr.mgr_status.event_valid = 1'($urandom());
    csr.mgr_status.event_head  = head;
    read_ok(header_offset("EVENT_HEAD"), data);
    check(data[header_shift("EVENT_HEAD_VALID")] == csr.mgr_status.event_valid && data[header_shift("EVENT_HEAD_KIND"
          )+:3] == head.kind && data[header_shift("EVENT_HEAD_CHANNEL"
          )+:CHANNEL_W] == head.channel && data[header_shift("EVENT_HEAD_GEN")+:GEN_W] == head.gen, $sformatf(
          "event head word %h", data));
    read_ok(header_offset("EVENT_JOB"), data);
    check(data[header_shift("EVENT_JOB_TAG")+:ACQ_TAG_W] == head.result.job.tag && data[header_shift("EVENT_JOB_PASS"
          )] == head.result.pass && data[header_shift("EVENT_JOB_ANTENNA")] == head.result.antenna && data[header_shift(
          "EVENT_JOB_REACQ")] == head.result.job.reacq, $sformatf("event job word %h", data));
    read_ok(header_offset("EVENT_N0_LO"), data);
    check(data == head.result.n0[31:0], "event n0 low word");
    read_ok(header_offset("EVENT_N0_HI"), data);
    check(data[15:0] == head.result.n0[47:32] && data[header_shift("EVENT_N0_HI_FRAC"
          )+:N0_FRAC_W] == head.result.n0_frac, "event n0 high word and fraction");
    read_ok(header_offset("EVENT_PEAK0_POWER"), data);
    check(data == head.result.peaks[0].power, "peak 0 power");
    read_ok(header_offset("EVENT_PEAK0_PLACE"), data);
    check(data[header_shift("EVENT_PEAK0_PLACE_CODE_PHASE"
          )+:CODE_PHASE_W] == head.result.peaks[0].code_phase && data[header_shift("EVENT_PEAK0_PLACE_DOPPLER"
          )+:DOPPLER_W] == head.result.peaks[0].doppler, "peak 0 code phase and Doppler");
    read_ok(header_offset("EVENT_PEAK3_POWER"), data);
    check(data == head.result.peaks[3].power, "peak 3 power");
    read_ok(header_offset("EVENT_PEAK3_PLACE"), data);
    check(data == {head.result.peaks[3].doppler, head.result.peaks[3].code_phase}, "peak 3 code phase and Doppler");
    read_ok(header_offset("EVENT_NOISE"), data);
    check(data == head.result.noise_mean, "noise mean");
  end

  // New interrupt bits set, raise the output and clear on a written one
  $display("%s: interrupt bits", name);
  foreach (irq_names[k]) begin
    int bit_index;
    bit_index = header_shift({"IRQ_STATUS_", irq_names[k]});
    write_ok(header_offset("IRQ_ENABLE"), 32'(1) << bit_index);
    @(negedge clk);
    csr.irq_event[bit_index] = 1'b1;
    @(negedge clk);
    csr.irq_event[bit_index] = 1'b0;
    repeat (3) @(posedge clk);
    read_ok(header_offset("IRQ_STATUS"), data);
    check(data == (32'(1) << bit_index), $sformatf("%s sets status %h", irq_names[k], data));
    check(irq, $sformatf("%s raises the interrupt output", irq_names[k]));
    write_ok(header_offset("IRQ_STATUS"), ~(32'(1) << bit_index));
    read_ok(header_offset("IRQ_STATUS"), data);
    check(data == (32'(1) << bit_index), $sformatf("%s survives a write of zero", irq_names[k]));
    write_ok(header_offset("IRQ_STATUS"), 32'(1) << bit_index);
    read_ok(header_offset("IRQ_STATUS"), data);
    repeat (2) @(posedge clk);
    check(data == '0 && !irq, $sformatf("%s clears on a written one", irq_names[k]));
  end
endtask
