// Bank reads against bank writes, and event pops against new events

localparam int RACE_FIRST = -2;
localparam int RACE_LAST = 6;

function automatic logic [15:0] bank_word_addr(int channel, int word);
  return KG_CHAN_BANK_BASE + 16'(channel * KG_CHAN_BANK_STRIDE + word * 4);
endfunction

// Write and read with the AR handshake a number of cycles after the write's, negative for before
task automatic bank_race(input logic [15:0] write_addr, input logic [31:0] write_data, input logic [3:0] write_strb,
                         input logic [15:0] read_addr, input int offset, output logic [31:0] read_data,
                         output longint write_edge, output longint read_edge, output longint response_edge);
  @(negedge clk);
  fork
    begin
      bit aw_done;
      bit w_done;
      repeat ((offset < 0) ? -offset : 0) @(negedge clk);
      s_axil_awvalid = 1'b1;
      s_axil_awaddr = write_addr;
      s_axil_wvalid = 1'b1;
      s_axil_wdata = write_data;
      s_axil_wstrb = write_strb;
      s_axil_bready = 1'b1;
      aw_done = 0;
      w_done = 0;
      while (!(aw_done && w_done)) begin
        if (s_axil_awvalid && s_axil_awready) aw_done = 1;
        if (s_axil_wvalid && s_axil_wready) w_done = 1;
        write_edge = cycle_count;
        @(negedge clk);
        if (aw_done) s_axil_awvalid = 1'b0;
        if (w_done) s_axil_wvalid = 1'b0;
      end
      while (!s_axil_bvalid) @(negedge clk);
      response_edge = cycle_count;
      check(s_axil_bresp == AXI_RESP_OKAY, $sformatf("bank write answered %0d", s_axil_bresp));
      @(negedge clk);
      s_axil_bready = 1'b0;
    end
    begin
      bit ar_done;
      repeat ((offset > 0) ? offset : 0) @(negedge clk);
      s_axil_arvalid = 1'b1;
      s_axil_araddr = read_addr;
      s_axil_rready = 1'b1;
      ar_done = 0;
      while (!ar_done) begin
        if (s_axil_arvalid && s_axil_arready) ar_done = 1;
        read_edge = cycle_count;
        @(negedge clk);
        if (ar_done) s_axil_arvalid = 1'b0;
      end
      while (!s_axil_rvalid) @(negedge clk);
      read_data = s_axil_rdata;
      check(s_axil_rresp == AXI_RESP_OKAY, $sformatf("bank read answered %0d", s_axil_rresp));
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
  join
endtask

task automatic test_bank_race();
  logic [31:0] bank[2][16];
  logic [31:0] data;
  logic [31:0] merged;
  logic [31:0] byte_mask;
  logic [31:0] value;
  logic [3:0] strb;
  longint write_edge;
  longint read_edge;
  longint response_edge;
  int channel;
  int word;
  int read_channel;
  int read_word;
  int between_old;
  int between_new;

  bus_idle();
  status_clear();
  host_cmds.ready = 1'b1;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);

  // Fill two banks
  for (int c = 0; c < 2; c++) begin
    for (int w = 0; w < 16; w++) begin
      bank[c][w] = $urandom() & BANK_MASKS[w];
      write_ok(bank_word_addr(c, w), bank[c][w]);
    end
  end

  // Sweep the read over the write, to the same word, another word of the bank and another bank
  between_old = 0;
  between_new = 0;
  for (int target = 0; target < 3; target++) begin
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
      channel = $urandom_range(1);
      word = $urandom_range(15);
      read_channel = (target == 2) ? 1 - channel : channel;
      read_word = (target == 1) ? (word + 1 + $urandom_range(14)) % 16 : word;
      value = $urandom();
      strb = 4'($urandom_range(14, 1));
      byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      merged = ((bank[channel][word] & ~byte_mask) | (value & byte_mask)) & BANK_MASKS[word];
      bank_race(bank_word_addr(channel, word), value, strb, bank_word_addr(read_channel, read_word), offset, data,
                write_edge, read_edge, response_edge);

      // Before or with the write the read sees the old word, after its response the new one
      if (target == 0 && read_edge > write_edge && read_edge <= response_edge) begin
        $display("  read %0d cycles after the write handshake, %0d before its response, gave the %s word",
                 read_edge - write_edge, response_edge - read_edge, (data === merged) ? "new" : "old");
      end
      if (target != 0) begin
        check(data === bank[read_channel][read_word], $sformatf(
              "read of bank %0d word %0d racing a write at %0d gave %h, expected %h", read_channel, read_word,
              read_edge - write_edge, data, bank[read_channel][read_word]));
      end else if (read_edge <= write_edge) begin
        check(data === bank[channel][word], $sformatf(
              "read %0d cycles before the write gave %h, expected the old %h", write_edge - read_edge, data,
              bank[channel][word]));
      end else if (read_edge > response_edge) begin
        check(data === merged, $sformatf("read after the write response gave %h, expected the new %h", data, merged
              ));
      end else begin
        check(data === bank[channel][word] || data === merged, $sformatf(
              "read %0d cycles into the write gave %h, neither the old %h nor the new %h", read_edge - write_edge,
              data, bank[channel][word], merged));
        if (data === merged && merged !== bank[channel][word]) between_new++;
        else between_old++;
      end
      bank[channel][word] = merged;

      // The write lands merged and the word read is unchanged
      read_ok(bank_word_addr(channel, word), data);
      check(data === merged, $sformatf("bank %0d word %0d holds %h after a racing read, expected %h", channel, word,
                                       data, merged));
      read_ok(bank_word_addr(read_channel, read_word), data);
      check(data === bank[read_channel][read_word], $sformatf("bank %0d word %0d changed by a racing write",
                                                              read_channel, read_word));
    end
  end
  $display("%s: reads from %0d to %0d cycles after a bank write, %0d old and %0d new values inside the write", name,
           RACE_FIRST, RACE_LAST, between_old, between_new);

  // Commit the bank the races wrote, as a last check of its words
  cmds_seen.delete();
  write_ok(KG_REG_CMD_COMMIT, 32'(0) | (32'(HOST_CMD_START) << 8));
  repeat (60) @(posedge clk);
  check(cmds_seen.size() == 1 && cmds_seen[0] == bank_to_cmd(bank[0], 0, HOST_CMD_START),
        "commit after the races sent another bank");
endtask

// Manager event queue as the register file sees it
mgr_event_t pushed_events[$];
mgr_event_t event_queue[$];
int pop_pulses = 0;
int pop_mode = 0;
int push_count = 0;
bit push_ran = 0;
bit event_model_on = 0;
bit pop_write_seen = 0;
logic [15:0] pop_addr = '0;

// Note the handshake of an EVENT_POP write
always @(posedge clk) begin
  pop_write_seen <= s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
      s_axil_awaddr[15:2] == pop_addr[15:2];
end

function automatic mgr_event_t next_event();
  mgr_event_t e;
  e = '0;
  e.kind = mgr_event_e'($urandom_range(4));
  e.channel = channel_t'(push_count % 64);
  e.gen = gen_t'(push_count / 64 + 1);
  push_count++;
  return e;
endfunction

// Pop and push at the clock edge after a pulse, and show the head from the next half cycle
initial begin
  bit pop_now;
  bit push_now;
  mgr_event_t pushed;
  pop_now  = 0;
  push_now = 0;
  forever begin
    @(negedge clk);
    if (event_model_on) begin
      if (pop_now && event_queue.size() > 0) void'(event_queue.pop_front());
      if (push_now) event_queue.push_back(pushed);
      csr.irq_event[IRQ_MGR_EVENT] = 1'b0;
      csr.mgr_status.event_valid = event_queue.size() > 0;
      csr.mgr_status.event_head = (event_queue.size() > 0) ? event_queue[0] : '0;

      // Push with the pop pulse, a cycle after it, a cycle before it or not at all
      pop_now = csr.event_pop;
      if (pop_now) pop_pulses++;
      push_now = (pop_now && pop_mode == 0) || (push_ran && pop_mode == 1) || (pop_write_seen && pop_mode == 3);
      push_ran = pop_now;
      if (push_now) begin
        pushed = next_event();
        pushed_events.push_back(pushed);
        csr.irq_event[IRQ_MGR_EVENT] = 1'b1;
      end
    end else begin
      pop_now  = 0;
      push_now = 0;
    end
  end
end

task automatic test_pop_event();
  logic [31:0] data;
  mgr_event_t want;
  int taken;
  int pops;
  int bad;
  int pushes_before;
  int same_cycle;

  bus_idle();
  status_clear();
  host_cmds.ready = 1'b1;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);

  // Four events wait before the host starts
  pop_addr = header_offset("EVENT_POP");
  for (int k = 0; k < 4; k++) begin
    want = next_event();
    pushed_events.push_back(want);
    event_queue.push_back(want);
  end
  event_model_on = 1;

  // Read the head, clear the interrupt bit, pop, and see whether a new event set it again
  taken = 0;
  pops = 0;
  same_cycle = 0;
  bad = 0;
  while (taken < pushed_events.size()) begin
    if (pops >= 60) pop_mode = 2;
    else if (pushed_events.size() - taken > 2) pop_mode = $urandom_range(3);
    else pop_mode = ($urandom_range(1) == 0) ? 0 : $urandom_range(1) * 2 + 1;
    if (pop_mode == 0) same_cycle++;
    read_ok(header_offset("EVENT_HEAD"), data);
    want = pushed_events[taken];
    if (!data[header_shift("EVENT_HEAD_VALID")] || data[header_shift("EVENT_HEAD_KIND")+:3] != want.kind ||
        data[header_shift("EVENT_HEAD_CHANNEL")+:CHANNEL_W] != want.channel ||
        data[header_shift("EVENT_HEAD_GEN")+:GEN_W] != want.gen) begin
      bad++;
      $display("  event %0d: head word %h, expected kind %0d channel %0d gen %0d", taken, data, want.kind,
               want.channel, want.gen);
    end
    write_ok(header_offset("IRQ_STATUS"), 32'(1) << IRQ_MGR_EVENT);
    pushes_before = pushed_events.size();
    write_ok(header_offset("EVENT_POP"), 32'h1);
    repeat (4) @(posedge clk);
    read_ok(header_offset("IRQ_STATUS"), data);
    check(data[IRQ_MGR_EVENT] == (pushed_events.size() > pushes_before), $sformatf(
          "pop %0d in mode %0d: MGR_EVENT status %0d after %0d new events", pops, pop_mode, data[IRQ_MGR_EVENT],
          pushed_events.size() - pushes_before));
    taken++;
    pops++;
  end
  check(bad == 0, $sformatf("%0d of %0d events read wrongly", bad, taken));
  check(pop_pulses == pops, $sformatf("%0d pop pulses for %0d pops", pop_pulses, pops));
  read_ok(header_offset("EVENT_HEAD"), data);
  check(!data[header_shift("EVENT_HEAD_VALID")] && event_queue.size() == 0, "events left after the last pop");
  $display("%s: %0d events pushed and %0d popped in order, %0d pushes with the pop pulse", name,
           pushed_events.size(), pops, same_cycle);
  event_model_on = 0;
endtask
