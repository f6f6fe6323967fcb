// Register map walk

module tb_regfile_map;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;

  `include "tb_regfile_harness.svh"

  // Watchdog
  initial begin
    repeat (400_000) @(posedge clk);
    $fatal(1, "tb_regfile_map: watchdog expired at cycle %0d", cycle_count);
  end

  logic [31:0] latched[NUM_MAP_REGS];

  // Expected read value of a register outside the banks
  function automatic logic [31:0] expect_read(int k, logic [31:0] config_value[NUM_MAP_REGS]);
    map_entry_t e;
    e = map_entry(k);
    if (!e.present) return '0;
    case (e.access)
      ACC_RW:  return config_value[k];
      ACC_WO:  return '0;
      ACC_W1C: return '0;
      default: return e.latched ? latched[k] : map_status(k);
    endcase
  endfunction

  task automatic walk_reads(logic [31:0] config_value[NUM_MAP_REGS], string phase_name);
    int bad;
    logic [31:0] data;
    logic [31:0] expect_value;
    bad = 0;
    for (int k = 0; k < NUM_MAP_REGS; k++) begin
      map_entry_t e;
      e = map_entry(k);
      read_ok(e.offset, data);
      expect_value = expect_read(k, config_value);
      if (e.latch) latched[k+1] = map_status(k + 1);
      if (data !== expect_value) begin
        bad++;
        $display("  %s at %h read %h, expected %h", e.name, e.offset, data, expect_value);
      end
    end
    check(bad == 0, $sformatf("%s: %0d registers differ", phase_name, bad));
    $display("%s: %0d registers read", phase_name, NUM_MAP_REGS);
  endtask

  task automatic check_config(logic [31:0] config_value[NUM_MAP_REGS], string phase_name);
    int bad;
    bad = 0;
    for (int k = 0; k < NUM_MAP_REGS; k++) begin
      map_entry_t e;
      e = map_entry(k);
      if (e.drives && e.present && map_config(k) !== config_value[k]) begin
        bad++;
        $display("  %s drives %h, expected %h", e.name, map_config(k), config_value[k]);
      end
    end
    check(bad == 0, $sformatf("%s: %0d configuration outputs differ", phase_name, bad));
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    logic [31:0] config_value[NUM_MAP_REGS];
    logic [31:0] data;
    logic [1:0] resp;
    logic [15:0] holes[$];
    logic [31:0] bank_written[MAX_CHANNELS][16];
    int bad;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("tb_regfile_map: build %s, seed %s (%0d)", BUILD_NAME, seed_name, seed);
    bus_idle();
    status_clear();
    host_cmds.ready = 1'b1;
    foreach (latched[k]) latched[k] = '0;
    for (int k = 0; k < NUM_MAP_REGS; k++) config_value[k] = map_reset(k);

    // Access in the first cycle after reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    axil_read(KG_REG_BLOCK_MAGIC, data, resp);
    check(data == BLOCK_MAGIC && resp == AXI_RESP_OKAY, $sformatf("first read after reset gave %h", data));

    // Reset values
    walk_reads(config_value, "reset values");
    check_config(config_value, "reset outputs");

    // Read-only registers follow the status inputs
    for (int pass = 0; pass < 3; pass++) begin
      @(negedge clk);
      status_random();
      walk_reads(config_value, $sformatf("status pass %0d", pass));
    end

    // Read-write masks and writes ignored elsewhere
    for (int pass = 0; pass < 3; pass++) begin
      for (int k = 0; k < NUM_MAP_REGS; k++) begin
        map_entry_t e;
        logic [31:0] value;
        e = map_entry(k);
        if (e.access == ACC_W1C || e.access == ACC_WO) continue;
        value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom();
        write_ok(e.offset, value);
        if (e.access == ACC_RW && e.present) config_value[k] = value & e.mask;
      end
      walk_reads(config_value, $sformatf("write pass %0d", pass));
      check_config(config_value, $sformatf("write pass %0d", pass));
    end

    // Partial strobes
    for (int k = 0; k < NUM_MAP_REGS; k++) begin
      map_entry_t e;
      logic [31:0] value;
      logic [3:0] strb;
      logic [31:0] byte_mask;
      e = map_entry(k);
      if (e.access != ACC_RW) continue;
      value = $urandom();
      strb = 4'($urandom());
      byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      write_ok(e.offset, value, strb);
      if (e.present) config_value[k] = (config_value[k] & ~byte_mask) | (value & byte_mask & e.mask);
    end
    walk_reads(config_value, "partial strobes");
    check_config(config_value, "partial strobes");

    // Unmapped addresses answer SLVERR and change nothing
    holes = '{
        16'h0030,
        16'h00FC,
        16'h0128,
        16'h0180,
        16'h01C0,
        16'h0218,
        16'h0220,
        16'h0250,
        16'h0294,
        16'h02FC,
        16'h0320,
        16'h0424,
        16'h04C0,
        16'h0518,
        16'h059C,
        16'h0600,
        16'h0C00,
        16'h1C00,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    bad = 0;
    foreach (holes[k]) begin
      axil_write(holes[k], 32'hFFFF_FFFF, 4'hF, resp);
      if (resp != AXI_RESP_SLVERR) bad++;
      axil_read(holes[k], data, resp);
      if (resp != AXI_RESP_SLVERR || data != '0) bad++;
    end
    check(bad == 0, $sformatf("%0d unmapped accesses answered wrongly", bad));
    walk_reads(config_value, "after unmapped writes");

    // Byte offsets within a word address the word
    axil_read(KG_REG_BLOCK_MAGIC + 16'd3, data, resp);
    check(data == BLOCK_MAGIC && resp == AXI_RESP_OKAY, "byte offset ignored");

    // Shadow banks
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      for (int w = 0; w < 16; w++) begin
        bank_written[ch][w] = $urandom();
        write_ok(KG_CHAN_BANK_BASE + 16'(ch * 64 + w * 4), bank_written[ch][w]);
      end
    end
    bad = 0;
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      for (int w = 0; w < 16; w++) begin
        logic [31:0] expect_value;
        read_ok(KG_CHAN_BANK_BASE + 16'(ch * 64 + w * 4), data);
        expect_value = (ch < NUM_CHANNELS) ? bank_written[ch][w] & BANK_MASKS[w] : '0;
        if (data !== expect_value) begin
          bad++;
          if (bad < 5) $display("  bank %0d word %0d read %h, expected %h", ch, w, data, expect_value);
        end
      end
    end
    check(bad == 0, $sformatf("%0d bank words differ", bad));

    // Partial strobes on bank words
    bad = 0;
    for (int k = 0; k < 64; k++) begin
      int ch;
      int w;
      logic [31:0] value;
      logic [3:0] strb;
      logic [31:0] byte_mask;
      ch = $urandom_range(NUM_CHANNELS - 1);
      w = $urandom_range(15);
      value = $urandom();
      strb = 4'($urandom());
      byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      write_ok(KG_CHAN_BANK_BASE + 16'(ch * 64 + w * 4), value, strb);
      bank_written[ch][w] = (bank_written[ch][w] & ~byte_mask) | (value & byte_mask);
      read_ok(KG_CHAN_BANK_BASE + 16'(ch * 64 + w * 4), data);
      if (data !== (bank_written[ch][w] & BANK_MASKS[w])) bad++;
    end
    check(bad == 0, $sformatf("%0d bank words differ after partial strobes", bad));
    $display("banks: %0d channels written and read", MAX_CHANNELS);

    // Reset returns every register to its reset value
    do_reset();
    for (int k = 0; k < NUM_MAP_REGS; k++) config_value[k] = map_reset(k);
    foreach (latched[k]) latched[k] = '0;
    walk_reads(config_value, "after second reset");
    check_config(config_value, "after second reset");

    $display("tb_regfile_map: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
