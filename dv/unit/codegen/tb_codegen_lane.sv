// Lane stand-in: loads jobs into one fetch and checks its lookups

module tb_codegen_lane
  import kg_pkg::*;
  import tb_codegen_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output logic                             load_valid,
    output slot_t                            load_slot,
    output logic            [CHIP_IDX_W-1:0] load_chip,
    output logic            [ SEC_IDX_W-1:0] load_sec_idx,
    output primary_code_t                    load_data_code,
    output primary_code_t                    load_pilot_code,
    output secondary_code_t                  load_sec_code,
    input  logic                             load_ready,
    output logic                             look_valid,
    output slot_t                            look_slot,
    output logic            [CHIP_IDX_W-1:0] look_chip,
    output logic            [ SEC_IDX_W-1:0] look_sec_idx,
    input  logic                             chip_valid,
    input  logic            [           2:0] data_chips,
    input  logic            [           2:0] pilot_chips,
    input  logic                             sec_chip,
    input  logic                             chips_ok,
    output logic                             idle
);

  // Testbench processes update their own state in order, with blocking assignments.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVENPROC */

  localparam int NUM_SLOTS = kg_build_pkg::CHANNELS_PER_LANE;
  localparam int CPS = kg_build_pkg::CYCLES_PER_SAMPLE;

  job_t slot_job[NUM_SLOTS];
  bit slot_busy[NUM_SLOTS];
  bit slot_reserved[NUM_SLOTS];
  int slot_loaded[NUM_SLOTS];
  int slot_next[NUM_SLOTS];
  int slot_chip_jump[NUM_SLOTS];
  int slot_sec_jump[NUM_SLOTS];
  int load_target;
  int last_accept;
  job_t load_job;
  bit ready_seen;
  int cycle;
  lookup_expect_t expected[$];

  initial begin
    load_valid = 1'b0;
    look_valid = 1'b0;
    load_slot = '0;
    load_chip = '0;
    load_sec_idx = '0;
    load_data_code = '0;
    load_pilot_code = '0;
    load_sec_code = '0;
    look_slot = '0;
    look_chip = '0;
    look_sec_idx = '0;
    ready_seen = 1'b0;
    idle = 1'b1;
    cycle = 0;
    load_target = -1;
    last_accept = -1_000_000;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_busy[slot] = 1'b0;
      slot_reserved[slot] = 1'b0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    checks_failed++;
    $error("lane %0d: %s", LANE, message);
  endfunction

  // Check results of lookups made two cycles ago
  task automatic check_result();
    lookup_expect_t item;
    if (!chip_valid) begin
      if (expected.size() > 0 && expected[0].issued + 2 < cycle) begin
        fail($sformatf("no result for lookup of slot %0d at cycle %0d", expected[0].slot, expected[0].issued));
        void'(expected.pop_front());
      end
      return;
    end
    if (expected.size() == 0) begin
      fail("result without lookup");
      return;
    end
    item = expected.pop_front();
    if (cycle != item.issued + 2) begin
      fail($sformatf("result latency %0d", cycle - item.issued));
    end
    if (!chips_ok) begin
      if (item.must_ok) begin
        fail($sformatf("chips_ok low: job %0d slot %0d chip %0d sec %0d", item.job_id, item.slot, item.chip, item.sec));
      end else begin
        lookups_skipped++;
      end
      return;
    end
    if (data_chips !== item.data || pilot_chips !== item.pilot) begin
      fail($sformatf(
           "job %0d slot %0d chip %0d: data %b pilot %b, expected %b %b",
           item.job_id,
           item.slot,
           item.chip,
           data_chips,
           pilot_chips,
           item.data,
           item.pilot
           ));
    end else begin
      checks_passed++;
    end
    if (item.check_sec) begin
      if (sec_chip !== item.sec_value) begin
        fail($sformatf(
             "job %0d slot %0d sec %0d: sec chip %b, expected %b",
             item.job_id,
             item.slot,
             item.sec,
             sec_chip,
             item.sec_value
             ));
      end else begin
        checks_passed++;
      end
    end
  endtask

  // Load handshake and next load
  task automatic drive_load();
    if (load_ready && last_accept >= 0 && cycle < last_accept + LOAD_GAP) begin
      fail($sformatf("load_ready %0d cycles after a load", cycle - last_accept));
    end
    if (load_valid && ready_seen) begin
      last_accept = cycle;
      slot_busy[load_target] = 1'b1;
      slot_reserved[load_target] = 1'b0;
      slot_job[load_target] = load_job;
      slot_loaded[load_target] = cycle;
      slot_next[load_target] = 0;
      slot_chip_jump[load_target] = -1;
      slot_sec_jump[load_target] = -1;
      jobs_started++;
      if (verbose) $display("lane %0d slot %0d: job %0d loaded at cycle %0d", LANE, load_target, load_job.id, cycle);
      load_valid  = 1'b0;
      load_target = -1;
    end
    if (!load_valid && job_pool.size() > 0) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (load_target < 0 && !slot_busy[slot] && !slot_reserved[slot]) load_target = slot;
      end
      if (load_target >= 0) begin
        load_job = job_pool.pop_front();
        slot_reserved[load_target] = 1'b1;
        load_valid = 1'b1;
        load_slot = slot_t'(load_target);
        load_chip = CHIP_IDX_W'(load_job.chip0);
        load_sec_idx = SEC_IDX_W'(load_job.sec0);
        load_data_code.w = PRIMARY_W_W'(load_job.data_w);
        load_data_code.p = PRIMARY_P_W'(load_job.data_p);
        load_pilot_code.w = PRIMARY_W_W'(load_job.pilot_w);
        load_pilot_code.p = PRIMARY_P_W'(load_job.pilot_p);
        load_sec_code.w = SECONDARY_W_W'(load_job.sec_w);
        load_sec_code.p = SECONDARY_P_W'(load_job.sec_p);
      end
    end
  endtask

  // One lookup in the slot's cycle
  task automatic drive_lookup();
    int slot;
    int index;
    int chip;
    int sec;
    job_t job;
    lookup_expect_t item;
    look_valid = 1'b0;
    slot = (cycle + 1) % CPS;
    if (slot >= NUM_SLOTS || !slot_busy[slot]) return;
    job = slot_job[slot];
    if (cycle + 1 < slot_loaded[slot] + job.wait_cycles) return;
    index = slot_next[slot];
    if (index >= job.lookups) begin
      slot_busy[slot] = 1'b0;
      jobs_done++;
      return;
    end
    chip = job_chip(job, index);
    sec  = job_sec(job, index);
    if (index == job.chip_jump_at) slot_chip_jump[slot] = cycle;
    if (index == job.sec_jump_at) slot_sec_jump[slot] = cycle;
    if (job.chip_jump_every > 0 && index > 0 && index % job.chip_jump_every == 0) slot_chip_jump[slot] = cycle;
    if (job.sec_jump_every > 0 && index > 0 && index % job.sec_jump_every == 0) slot_sec_jump[slot] = cycle;
    item.issued = cycle;
    item.slot = slot;
    item.job_id = job.id;
    item.chip = chip;
    item.sec = sec;
    item.data = primary_window(chip, job.data_w, job.data_p);
    item.pilot = primary_window(chip, job.pilot_w, job.pilot_p);
    item.sec_value = secondary_chip(sec, job.sec_w, job.sec_p);
    item.must_ok = (cycle + 1 >= slot_loaded[slot] + LOAD_WAIT + ((job.wait_cycles < LOAD_WAIT) ? 64 : 0)) &&
        (slot_chip_jump[slot] < 0 || cycle >= slot_chip_jump[slot] + JUMP_RECOVERY);
    item.check_sec = (slot_sec_jump[slot] < 0 || cycle >= slot_sec_jump[slot] + SEC_RESYNC);
    expected.push_back(item);
    slot_next[slot] = index + 1;
    look_valid = 1'b1;
    look_slot = slot_t'(slot);
    look_chip = CHIP_IDX_W'(chip);
    look_sec_idx = SEC_IDX_W'(sec);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      check_result();
      drive_load();
      drive_lookup();
    end else begin
      load_valid = 1'b0;
      look_valid = 1'b0;
    end
    ready_seen = load_ready;
    idle = (load_target < 0) && (expected.size() == 0);
    for (int slot = 0; slot < NUM_SLOTS; slot++) idle = idle && !slot_busy[slot];
  end

endmodule
