// Register file testbench

module tb_regfile;
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
  import kg_tb_test_pkg::*;

  `include "tb_regfile_harness.svh"

  string name;

  // Watchdog
  initial begin
    repeat (400_000) @(posedge clk);
    $fatal(1, "tb_regfile: watchdog expired at cycle %0d", cycle_count);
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




  // Read and write of one address presented in the same cycle
  task automatic read_write_together(logic [15:0] addr, logic [31:0] value, output logic [31:0] read_data);
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = value;
    s_axil_wstrb   = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    check(s_axil_awready && s_axil_wready && s_axil_arready, "slave ready for a read and a write together");
    aw_done = 0;
    w_done  = 0;
    ar_done = 0;
    b_done  = 0;
    r_done  = 0;
    while (!(b_done && r_done)) begin
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
      if (s_axil_arvalid && s_axil_arready) ar_done = 1;
      if (s_axil_bvalid && s_axil_bready) b_done = 1;
      if (s_axil_rvalid && s_axil_rready) begin
        r_done = 1;
        read_data = s_axil_rdata;
      end
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      if (ar_done) s_axil_arvalid = 1'b0;
      if (b_done) s_axil_bready = 1'b0;
      if (r_done) s_axil_rready = 1'b0;
    end
  endtask

  // Clearing write to IRQ_STATUS with an event raised at a cycle offset from the write
  task automatic clear_with_event(int bit_index, int offset, output logic [31:0] status_after);
    fork
      begin
        logic [1:0] resp;
        axil_write(KG_REG_IRQ_STATUS, 32'(1) << bit_index, 4'hF, resp);
      end
      begin
        // The write is carried out in the cycle after the handshake, which is two negedges on
        repeat (2 + offset) @(negedge clk);
        csr.irq_event[bit_index] = 1'b1;
        @(negedge clk);
        csr.irq_event[bit_index] = 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    read_ok(KG_REG_IRQ_STATUS, status_after);
  endtask

  task automatic pulse_event(int bit_index);
    @(negedge clk);
    csr.irq_event[bit_index] = 1'b1;
    @(negedge clk);
    csr.irq_event[bit_index] = 1'b0;
  endtask

  task automatic fill_bank(int channel, output logic [31:0] words[16]);
    for (int w = 0; w < 16; w++) begin
      words[w] = $urandom() & BANK_MASKS[w];
      if (channel < NUM_CHANNELS) write_ok(KG_CHAN_BANK_BASE + 16'(channel * KG_CHAN_BANK_STRIDE + w * 4), words[w]);
    end
  endtask

  task automatic commit(int channel, host_cmd_e op, logic [3:0] strb = 4'hF);
    write_ok(KG_REG_CMD_COMMIT, 32'(channel) | (32'(op) << 8), strb);
  endtask

  task automatic wait_commands(int count);
    int waited;
    waited = 0;
    while (cmds_seen.size() < count && waited < 200) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic test_map();
    logic [31:0] config_value[NUM_MAP_REGS];
    logic [31:0] data;
    logic [1:0] resp;
    logic [15:0] holes[$];
    logic [31:0] bank_written[MAX_CHANNELS][16];
    int bad;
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
        16'h018C,
        16'h01CC,
        16'h0218,
        16'h0220,
        16'h0268,
        16'h029C,
        16'h02C0,
        16'h02FC,
        16'h0320,
        16'h0424,
        16'h04C0,
        16'h0518,
        16'h05B8,
        16'h061C,
        16'h0664,
        16'h06B8,
        16'h0700,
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

  endtask

  // Write data offered ahead of its address, while the earlier write still holds its own
  task automatic test_write_ahead(int writes);
    logic [31:0] config_value[NUM_MAP_REGS];
    logic [31:0] bank_value[MAX_CHANNELS][16];
    bit bank_written[MAX_CHANNELS][16];
    int rw_regs[$];
    logic [15:0] addr[$];
    logic [31:0] data[$];
    logic [3:0] strb[$];
    int target[$];
    int bank_channel[$];
    int bank_word[$];
    map_entry_t e;
    logic [31:0] byte_mask;
    logic [31:0] value;
    int channel;
    int word;
    int w_accepted;
    int responses;
    int bad_resp;
    int bad;
    int bank_writes;
    bit w_handshake;
    bit aw_handshake;

    // Start from the reset values
    bus_idle();
    status_clear();
    do_reset();
    foreach (latched[k]) latched[k] = '0;
    for (int k = 0; k < NUM_MAP_REGS; k++) begin
      config_value[k] = map_reset(k);
      e = map_entry(k);
      if (e.access == ACC_RW) rw_regs.push_back(k);
    end
    foreach (bank_written[c, w]) bank_written[c][w] = 1'b0;

    // Draw the writes, a quarter of them to whole bank words, which start unknown
    bank_writes = 0;
    for (int n = 0; n < writes; n++) begin
      data.push_back($urandom());
      if ($urandom_range(3) == 0) begin
        channel = $urandom_range(NUM_CHANNELS - 1);
        word = $urandom_range(15);
        target.push_back(-1);
        addr.push_back(KG_CHAN_BANK_BASE + 16'(channel * KG_CHAN_BANK_STRIDE + word * 4));
        strb.push_back(4'hF);
        bank_writes++;
      end else begin
        target.push_back(rw_regs[$urandom_range(rw_regs.size() - 1)]);
        e = map_entry(target[n]);
        channel = 0;
        word = 0;
        addr.push_back(e.offset);
        strb.push_back(($urandom_range(1) == 0) ? 4'hF : 4'($urandom()));
      end
      bank_channel.push_back(channel);
      bank_word.push_back(word);
    end

    // Drive each channel on its own
    w_accepted = 0;
    responses = 0;
    bad_resp = 0;
    fork

      // Offer data back to back
      begin
        @(negedge clk);
        for (int n = 0; n < writes; n++) begin
          s_axil_wvalid = 1'b1;
          s_axil_wdata  = data[n];
          s_axil_wstrb  = strb[n];
          do begin
            w_handshake = s_axil_wready;
            @(negedge clk);
          end while (!w_handshake);
          w_accepted = n + 1;
        end
        s_axil_wvalid = 1'b0;
      end

      // Offer each address after its data
      begin
        for (int n = 0; n < writes; n++) begin
          while (w_accepted <= n) @(negedge clk);
          repeat ($urandom_range(0, 4)) @(negedge clk);
          s_axil_awvalid = 1'b1;
          s_axil_awaddr  = addr[n];
          do begin
            aw_handshake = s_axil_awready;
            @(negedge clk);
          end while (!aw_handshake);
          s_axil_awvalid = 1'b0;
        end
      end

      // Take responses at random
      begin
        while (responses < writes) begin
          @(negedge clk);
          s_axil_bready = ($urandom_range(2) != 0);
          if (s_axil_bvalid && s_axil_bready) begin
            responses++;
            if (s_axil_bresp != AXI_RESP_OKAY) bad_resp++;
          end
        end
        @(negedge clk);
        s_axil_bready = 1'b0;
      end
    join
    check(bad_resp == 0, $sformatf("data ahead: %0d writes answered with an error", bad_resp));
    $display("data ahead: %0d writes done, %0d of them to bank words", writes, bank_writes);

    // Apply the writes to the model in order
    for (int n = 0; n < writes; n++) begin
      if (target[n] < 0) begin
        bank_value[bank_channel[n]][bank_word[n]] = data[n];
        bank_written[bank_channel[n]][bank_word[n]] = 1'b1;
      end else begin
        e = map_entry(target[n]);
        byte_mask = {{8{strb[n][3]}}, {8{strb[n][2]}}, {8{strb[n][1]}}, {8{strb[n][0]}}};
        if (e.present) begin
          config_value[target[n]] = (config_value[target[n]] & ~byte_mask) | (data[n] & byte_mask & e.mask);
        end
      end
    end

    // Compare registers, outputs and bank words with the model
    walk_reads(config_value, "data ahead");
    check_config(config_value, "data ahead");
    bad = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 0; w < 16; w++) begin
        if (!bank_written[c][w]) continue;
        read_ok(KG_CHAN_BANK_BASE + 16'(c * KG_CHAN_BANK_STRIDE + w * 4), value);
        if (value !== (bank_value[c][w] & BANK_MASKS[w])) begin
          bad++;
          if (bad < 5) begin
            $display("  bank %0d word %0d read %h, expected %h", c, w, value, bank_value[c][w] & BANK_MASKS[w]);
          end
        end
      end
    end
    check(bad == 0, $sformatf("data ahead: %0d bank words differ", bad));
  endtask

  task automatic test_race();
    logic [31:0] data;
    logic [31:0] status_after;
    logic [31:0] words[16];
    logic [31:0] words_next[16];
    logic [1:0] resp;
    host_cmd_t expect_cmd;
    bit irq_seen;
    bus_idle();
    status_clear();
    host_cmds.ready = 1'b1;

    // Write in the first cycle after reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    axil_write(KG_REG_MEAS_PERIOD, 32'h1234_5678, 4'hF, resp);
    read_ok(KG_REG_MEAS_PERIOD, data);
    check(resp == AXI_RESP_OKAY && data == 32'h1234_5678, "first write after reset");

    // A read and a write together: the read returns the old value
    write_ok(KG_REG_IRQ_ENABLE, 32'h0000_0155);
    read_write_together(KG_REG_IRQ_ENABLE, 32'h0000_0AAA, data);
    check(data == 32'h0000_0155, $sformatf("read racing a write returned %h", data));
    read_ok(KG_REG_IRQ_ENABLE, data);
    check(data == 32'h0000_0AAA, "write racing a read landed");
    write_ok(KG_CHAN_BANK_BASE + 16'h14, 32'hCAFE_0001);
    read_write_together(KG_CHAN_BANK_BASE + 16'h14, 32'hBEEF_0002, data);
    check(data == 32'hCAFE_0001, $sformatf("bank read racing a write returned %h", data));
    read_ok(KG_CHAN_BANK_BASE + 16'h14, data);
    check(data == 32'hBEEF_0002, "bank write racing a read landed");
    $display("read and write together: old value returned, new value kept");

    // Clearing write racing a new event on the same bit
    write_ok(KG_REG_IRQ_ENABLE, '0);
    for (int offset = -1; offset <= 2; offset++) begin
      pulse_event(IRQ_DROP);
      repeat (2) @(posedge clk);
      clear_with_event(IRQ_DROP, offset, status_after);
      check(status_after[IRQ_DROP] == (offset >= 0), $sformatf(
            "event %0d cycles after the clear left the bit at %0d", offset, status_after[IRQ_DROP]));
      write_ok(KG_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    end
    read_ok(KG_REG_IRQ_STATUS, data);
    check(data == 0, "status clear");
    $display("clear racing an event: the event is kept");

    // Interrupt output
    for (int b = 0; b < NUM_IRQ; b++) begin
      write_ok(KG_REG_IRQ_ENABLE, 32'(1) << b);
      check(!irq, $sformatf("irq raised with no status, bit %0d", b));
      pulse_event(b);
      repeat (2) @(posedge clk);
      #1;
      check(irq, $sformatf("irq not raised by bit %0d", b));
      write_ok(KG_REG_IRQ_ENABLE, ~(32'(1) << b));
      repeat (2) @(posedge clk);
      #1;
      check(!irq, $sformatf("irq raised by disabled bit %0d", b));
      write_ok(KG_REG_IRQ_STATUS, 32'(1) << b);
    end
    write_ok(KG_REG_IRQ_ENABLE, '0);
    $display("interrupt output: %0d sources checked", NUM_IRQ);

    // Commit sends the bank as one command
    for (int k = 0; k < 20; k++) begin
      int channel;
      host_cmd_e op;
      channel = (k < 16) ? $urandom_range(NUM_CHANNELS - 1) : NUM_CHANNELS + $urandom_range(63 - NUM_CHANNELS);
      op = host_cmd_e'($urandom_range(7));
      fill_bank(channel, words);
      cmds_seen.delete();
      commit(channel, op);
      wait_commands(1);
      expect_cmd = bank_to_cmd(words, channel, op);
      check(cmds_seen.size() == 1 && cmds_seen[0] == expect_cmd, $sformatf("commit %0d on channel %0d", k, channel));
      if (cmds_seen.size() == 1 && cmds_seen[0] != expect_cmd) begin
        $display("  got    %p", cmds_seen[0]);
        $display("  expect %p", expect_cmd);
      end
    end
    $display("commit: 20 commands checked");

    // Commit with partial strobes takes zero for the other bytes
    cmds_seen.delete();
    commit(2, HOST_CMD_START, 4'b0001);
    commit(1, HOST_CMD_START, 4'b0000);
    wait_commands(1);
    repeat (30) @(posedge clk);
    check(cmds_seen.size() == 1 && cmds_seen[0].op == HOST_CMD_NOP && cmds_seen[0].channel == 2,
          "commit with byte 1 unstrobed sends NOP, and no strobe commits nothing");

    // Commit while busy is refused
    host_cmds.ready = 1'b0;
    fill_bank(3, words);
    cmds_seen.delete();
    commit(3, HOST_CMD_START);
    read_ok(KG_REG_CMD_STATUS, data);
    check(data[0] && !data[1], "busy while the manager holds off");
    fill_bank(3, words_next);
    commit(4, HOST_CMD_STOP);
    read_ok(KG_REG_CMD_STATUS, data);
    check(data[0] && data[1], "second commit refused");
    read_ok(KG_REG_IRQ_STATUS, data);
    check(data[IRQ_CMD_ERROR], "refused commit raises CMD_ERROR");
    @(negedge clk);
    host_cmds.ready = 1'b1;
    wait_commands(1);
    repeat (30) @(posedge clk);
    check(cmds_seen.size() == 1 && cmds_seen[0] == bank_to_cmd(words, 3, HOST_CMD_START),
          "held commit delivered unchanged and the refused one dropped");
    read_ok(KG_REG_CMD_STATUS, data);
    check(!data[0] && data[1], "busy clears and the refusal stays");
    write_ok(KG_REG_CMD_STATUS, 32'h2);
    read_ok(KG_REG_CMD_STATUS, data);
    check(data == 0, "refusal cleared by writing one");
    write_ok(KG_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // A commit refused during the bank readout, and bank writes that follow a commit
    fill_bank(5, words);
    cmds_seen.delete();
    commit(5, HOST_CMD_LOOP);
    write_ok(KG_REG_CMD_COMMIT, 32'h0000_0106);
    write_ok(KG_CHAN_BANK_BASE + 16'(5 * KG_CHAN_BANK_STRIDE + 4 * 15), 32'hFFFF_FFFF);
    wait_commands(2);
    repeat (30) @(posedge clk);
    check(cmds_seen.size() == 1 && cmds_seen[0] == bank_to_cmd(words, 5, HOST_CMD_LOOP),
          "commit during readout refused and later bank writes do not change the command");
    read_ok(KG_REG_CMD_STATUS, data);
    check(data[1], "refusal during readout flagged");
    write_ok(KG_REG_CMD_STATUS, 32'h2);

    // High half of the sample counter is latched by the low read
    @(negedge clk);
    csr.time_status.sample_n = 48'h1234_8765_4321;
    read_ok(KG_REG_SAMPLE_LO, data);
    check(data == 32'h8765_4321, "sample low word");
    @(negedge clk);
    csr.time_status.sample_n = 48'h5678_0000_0000;
    read_ok(KG_REG_SAMPLE_HI, data);
    check(data == 32'h1234, $sformatf("sample high word %h, expected the latched 1234", data));

    @(negedge clk);
    csr.meas_status.last_epoch = 48'hABCD_0000_0001;
    read_ok(KG_REG_MEAS_LAST_LO, data);
    @(negedge clk);
    csr.meas_status.last_epoch = 48'h0000_0000_0002;
    read_ok(KG_REG_MEAS_LAST_HI, data);
    check(data == 32'hABCD, $sformatf("epoch high word %h, expected the latched ABCD", data));
    @(negedge clk);
    csr.time_mark_status.sample_n = 48'h7777_0000_0001;
    read_ok(KG_REG_TMARK_SAMPLE_LO, data);
    @(negedge clk);
    csr.time_mark_status.sample_n = 48'h0000_0000_0002;
    read_ok(KG_REG_TMARK_SAMPLE_HI, data);
    check(data == (HAS_TIMING_PORTS ? 32'h7777 : 32'h0), $sformatf("time-mark high word %h", data));
    $display("high words latched by the low reads");

    // Reset in the middle of a read, then an access in the first cycle after it
    fork
      begin
        @(negedge clk);
        s_axil_arvalid = 1'b1;
        s_axil_araddr  = KG_REG_BLOCK_MAGIC;
        s_axil_rready  = 1'b0;
        repeat (3) @(negedge clk);
        s_axil_arvalid = 1'b0;
      end
      begin
        repeat (2) @(posedge clk);
        do_reset(1);
      end
    join
    @(negedge clk);
    s_axil_rready = 1'b0;
    bus_idle();
    check(!s_axil_rvalid && !s_axil_bvalid, "reset drops the pending response");
    read_ok(KG_REG_MEAS_PERIOD, data);
    check(data == 0, "reset clears configuration");
    fork
      begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        @(negedge clk);
        axil_write(KG_REG_MEAS_PERIOD, 32'h0BAD_F00D, 4'hF, resp);
      end
    join
    read_ok(KG_REG_MEAS_PERIOD, data);
    check(resp == AXI_RESP_OKAY && data == 32'h0BAD_F00D, "write presented at the end of a one-cycle reset");

    // Write data ahead of its address
    test_write_ahead(300);

  endtask

  `include "tb_regfile_strobes.svh"
  `include "tb_regfile_races.svh"

  initial begin
    int unsigned seed;
    string seed_name;
    name = test_name();
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = seed_hash(seed_name);
    void'($urandom(seed));
    $display("%s: build %s, seed %s (%0d)", name, BUILD_NAME, seed_name, seed);
    case (name)
      "regfile_map": test_map();
      "regfile_race": test_race();
      "regfile_strobes": test_strobes();
      "regfile_bank_race": test_bank_race();
      "regfile_pop_event": test_pop_event();
      default: check(1'b0, $sformatf("unknown test '%s'", name));
    endcase
    $display("%s: %0d passed, %0d failed", name, passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
