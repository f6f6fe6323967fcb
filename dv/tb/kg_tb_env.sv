// Top-level testbench environment

module kg_tb_env
  import kg_pkg::*;
  import kg_build_pkg::*;
  import kg_tb_pkg::*;
#(
    parameter int CORE_PERIOD_PS = 3056
);
  timeunit 1ps; timeprecision 1ps;

  // Sample indices and addresses are 64-bit while the parameters are 32-bit
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  // Tests set these fields and read the ports through hierarchical references, which lint does not follow
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  // The host's tasks drive the register bus from whichever process calls them
  /* verilator lint_off MULTIDRIVEN */
  // The ring monitor updates its bookkeeping in place on the clock edge
  /* verilator lint_off BLKSEQ */

  localparam real SAMPLE_RATE = real'(SAMPLE_RATE_HZ);
  localparam longint MEMORY_RING_BASE = 64'h10_0000_0000;
  localparam longint MEMORY_RING_STRIDE = 64'h100_0000;
  localparam longint MEMORY_WRITEBACK = 64'h20_0000_0000;
  localparam int SAMPLES_PER_BLOCK = REAL_IF_INPUT ? 192 : 48;
  // A host START applies PIPE + FETCH samples after it enters the manager, later when the lane is booked
  localparam int START_LEAD = (CYCLES_PER_SAMPLE == 8) ? 5 + 21 : 3 + 12;
  localparam int START_BOOKING = 8 * ((CYCLES_PER_SAMPLE == 8) ? 49 : 21);

  typedef struct {
    entry_t entry;
    longint cycle;
  } arrival_t;

  // Clocks, resets and ports
  logic clk_core;
  logic rst_core_n;
  logic ant_clk[2];
  logic ant_rst_n[2];
  logic [7:0] ant_sample[2];
  logic [GAIN_W-1:0] ant_gain[2];
  logic pps_out;
  logic time_mark_in;
  logic irq;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  kg_tb_dut u_dut (.*);

  kg_antenna_source #(
      .ANTENNA          (0),
      .CORE_PERIOD_PS   (CORE_PERIOD_PS),
      .CYCLES_PER_SAMPLE(CYCLES_PER_SAMPLE),
      .REAL_IF          (REAL_IF_INPUT)
  ) u_source0 (
      .clk   (ant_clk[0]),
      .sample(ant_sample[0]),
      .gain  (ant_gain[0])
  );

  kg_antenna_source #(
      .ANTENNA          (1),
      .CORE_PERIOD_PS   (CORE_PERIOD_PS),
      .CYCLES_PER_SAMPLE(CYCLES_PER_SAMPLE),
      .REAL_IF          (REAL_IF_INPUT)
  ) u_source1 (
      .clk   (ant_clk[1]),
      .sample(ant_sample[1]),
      .gain  (ant_gain[1])
  );

  kg_axi_mem_slave u_memory (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  kg_axil_host u_host (
      .clk    (clk_core),
      .rst_n  (rst_core_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  kg_time_mark_source u_mark (.mark(time_mark_in));

  // Test bookkeeping
  string test_name;
  string seed_name;
  longint unsigned seed;
  int passed;
  int failed;
  longint cycle;
  longint max_cycles;
  bit quiet;
  kg_tb_random random;
  kg_b1c_generator generator;
  kg_channel_model models[MAX_CHANNELS];
  int expected_gen[MAX_CHANNELS];
  longint start_low[MAX_CHANNELS];
  longint start_high[MAX_CHANNELS];
  longint interval_start[MAX_CHANNELS];
  bit locked_once[MAX_CHANNELS];
  longint taps_valid_from;
  longint antenna_offset[2];
  bit antenna_known[2];
  int apply_delay;

  // Rings as the monitor sees them
  longint ring_base[NUM_RINGS];
  int ring_size[NUM_RINGS];
  int ring_next_index[NUM_RINGS];
  int ring_next_seq[NUM_RINGS];
  bit ring_running[NUM_RINGS];
  int ring_consumed[NUM_RINGS];
  int writeback_value[NUM_RINGS];
  arrival_t meas_entries[$];
  arrival_t track_entries[$];
  arrival_t raw_entries[$];
  arrival_t dump_entries[$];
  int track_checked;
  int meas_checked;
  int taps_checked;
  int taps_unchecked;
  int offset_taps;
  int offset_meas;
  int track_count[MAX_CHANNELS];
  int meas_count[MAX_CHANNELS];
  longint last_track_sample;
  int last_track_channel;

  // Notching spans of each antenna and unit from the notch events, and the record flag's hold after them
  longint notch_first[2][NOTCH_UNITS][$];
  longint notch_last[2][NOTCH_UNITS][$];
  longint notch_settle[2];
  int notch_flag_set;

  initial begin
    clk_core = 1'b0;
    rst_core_n = 1'b0;
    ant_rst_n[0] = 1'b0;
    ant_rst_n[1] = 1'b0;

    foreach (ring_running[r]) ring_running[r] = 1'b0;
    forever #(CORE_PERIOD_PS / 2) clk_core = ~clk_core;
  end

  // Cycle watchdog
  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle > max_cycles) $fatal(1, "%s: watchdog after %0d cycles", test_name, cycle);
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
      if (!quiet) $display("[%0d] ok: %s", cycle, what);
    end else begin
      failed++;
      $error("%s: %s", test_name, what);
    end
  endfunction

  task automatic finish();
    $display("%s: %0d tracking records, %0d measurements and %0d tap sets checked, %0d tap sets not checked",
             test_name, track_checked, meas_checked, taps_checked, taps_unchecked);
    $display("%s: %0d tap sets and %0d measurements with a subcarrier offset, %0d loop updates taken late", test_name,
             offset_taps, offset_meas, kg_update_log::late);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  endtask

  task automatic core_cycles(longint count);
    repeat (count) @(posedge clk_core);
  endtask

  task automatic samples(longint count);
    core_cycles(count * CYCLES_PER_SAMPLE);
  endtask

  // Build the generator with one satellite per entry of the test's list
  task automatic setup(string name, longint watchdog_cycles);
    test_name = name;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = longint'(kg_seed_from_name(seed_name));
    random = new(seed);
    max_cycles = watchdog_cycles;
    generator = new(SAMPLE_RATE, REAL_IF_INPUT, seed);
    generator.antenna_delay_s[1] = 1.5e-9 * real'(random.range(1, 100));
    generator.antenna_offset_s[1] = 0.0;
    u_memory.seed(seed);
    notch_clear();
    notch_settle[0] = REAL_IF_INPUT ? 49_104_000 : 122_760_000;
    notch_settle[1] = notch_settle[0];
    foreach (models[c]) begin
      models[c] = new(c);
      expected_gen[c] = 0;
    end
    u_source0.configure(generator, longint'(random.range(0, CORE_PERIOD_PS * CYCLES_PER_SAMPLE - 1)), 150, seed);
    u_source1.configure(generator, longint'(random.range(0, CORE_PERIOD_PS * CYCLES_PER_SAMPLE - 1)), 150, seed + 1);
    $display("%s: build %s, seed %s (%0d), %0d channels", name, BUILD_NAME, seed_name, seed, NUM_CHANNELS);
  endtask

  // Add a satellite with random code phase, Doppler and codes
  function automatic int add_satellite(real cn0_dbhz, int pilot_w = 0, int pilot_p = 0);
    kg_b1c_satellite satellite;
    int index = generator.satellites.size();
    if (pilot_w == 0) pilot_w = random.range(1, 5121);
    if (pilot_p == 0) pilot_p = random.range(1, PRIMARY_N);
    satellite = new(
        $sformatf(
            "sv%0d", index
        ),
        random.range(
            1, 5121
        ),
        random.range(
            1, PRIMARY_N
        ),
        pilot_w,
        pilot_p,
        random.range(
            1, 1803
        ),
        random.range(
            1, SECONDARY_N
        )
    );
    satellite.set_cn0(cn0_dbhz);
    satellite.doppler_hz = real'(random.range(-4000, 4000)) + 0.25;
    satellite.code_phase0 = real'(random.range(0, PRIMARY_LEN * 1800 - 1)) + random.uniform();
    satellite.carrier_phase0 = random.uniform();
    satellite.symbol_seed = random.next();
    generator.add(satellite);
    return index;
  endfunction

  // Power-up resets of every domain
  task automatic power_up();
    rst_core_n   = 1'b0;
    ant_rst_n[0] = 1'b0;
    ant_rst_n[1] = 1'b0;
    core_cycles(40);
    @(posedge ant_clk[0]);
    ant_rst_n[0] <= 1'b1;
    @(posedge ant_clk[1]);
    ant_rst_n[1] <= 1'b1;
    @(posedge clk_core);
    rst_core_n <= 1'b1;
    @(posedge clk_core);
  endtask

  // Release the core reset with a read offered in the same cycle
  task automatic release_with_read(output logic [31:0] value, output logic [1:0] resp);
    @(posedge clk_core);
    rst_core_n <= 1'b1;
    #1;
    u_host.read_addr(kg_reg_offset("BLOCK_MAGIC", 0), value, resp);
  endtask

  task automatic power_up_with_read(output logic [31:0] value, output logic [1:0] resp);
    rst_core_n   = 1'b0;
    ant_rst_n[0] = 1'b0;
    ant_rst_n[1] = 1'b0;
    core_cycles(40);
    @(posedge ant_clk[0]);
    ant_rst_n[0] <= 1'b1;
    @(posedge ant_clk[1]);
    ant_rst_n[1] <= 1'b1;
    release_with_read(value, resp);
  endtask

  // Register access through the C header offsets
  task automatic write(string name, logic [31:0] data, int index = 0);
    u_host.write(name, data, index);
  endtask

  task automatic read(string name, output logic [31:0] data, input int index = 0);
    u_host.read(name, data, index);
  endtask

  function automatic int shift(string field);
    return u_host.shift(field);
  endfunction

  task automatic read_sample(output longint n);
    logic [31:0] low;
    logic [31:0] high;
    read("SAMPLE_LO", low);
    read("SAMPLE_HI", high);
    n = {high[15:0], low};
  endtask

  task automatic wait_codegen_ready(int timeout_cycles);
    logic [31:0] status;
    int waited = 0;
    do begin
      read("STATUS", status);
      core_cycles(50);
      waited += 60;
    end while (!status[shift(
        "STATUS_CODEGEN_READY"
    )] && waited < timeout_cycles);
    check(status[shift("STATUS_CODEGEN_READY")], $sformatf("code generator ready within %0d cycles", waited));
  endtask

  // Ring setup and monitor
  task automatic setup_rings(int size);
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_base[r] = MEMORY_RING_BASE + longint'(r) * MEMORY_RING_STRIDE;
      ring_size[r] = size;
      ring_next_index[r] = 0;
      ring_next_seq[r] = 0;
      ring_consumed[r] = 0;
      writeback_value[r] = -1;
      write("RING_CTRL", 0, r);
      write("RING_BASE_LO", ring_base[r][31:0], r);
      write("RING_BASE_HI", 32'(ring_base[r][39:32]), r);
      write("RING_SIZE", size, r);
      write("RING_READ_INDEX", 0, r);
      write("RING_WB_ADDR_LO", 32'(MEMORY_WRITEBACK + 16 * r), r);
      write("RING_WB_ADDR_HI", 32'((MEMORY_WRITEBACK + 16 * r) >> 32), r);
      ring_running[r] = 1'b1;
      write("RING_CTRL", (1 << shift("RING_CTRL_ENABLE")) | (1 << shift("RING_CTRL_WRITEBACK_ENABLE")), r);
    end
  endtask

  function automatic void rings_reset();
    foreach (ring_running[r]) ring_running[r] = 1'b0;
  endfunction

  function automatic int ring_of(longint address);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_size[r] > 0 && address >= ring_base[r] && address < ring_base[r] + 64 * longint'(ring_size[r])) return r;
    end
    return -1;
  endfunction

  always @(posedge clk_core) begin
    while (u_memory.completed.size() > 0) begin
      automatic kg_axi_burst burst = u_memory.completed.pop_front();
      automatic int r = ring_of(burst.address);
      if (burst.address >= MEMORY_WRITEBACK && burst.address < MEMORY_WRITEBACK + 16 * NUM_RINGS) begin
        automatic int ring = int'((burst.address - MEMORY_WRITEBACK) / 16);
        writeback_value[ring] = int'(burst.data[0][31:0]);
      end else if (r < 0) begin
        check(1'b0, $sformatf("write to %h outside every ring", burst.address));
      end else if (ring_running[r]) begin
        entry_t entry;
        arrival_t arrival;
        automatic int index = int'((burst.address - ring_base[r]) / 64);
        if (burst.length != 4 || burst.data.size() != 4) begin
          check(1'b0, $sformatf("ring %0d entry burst of %0d beats", r, burst.length));
          continue;
        end
        entry = {burst.data[3], burst.data[2], burst.data[1], burst.data[0]};
        if (index != ring_next_index[r] || entry[63:32] != 32'(ring_next_seq[r])) begin
          check(1'b0, $sformatf(
                "ring %0d entry at index %0d seq %0d, expected index %0d seq %0d",
                r,
                index,
                entry[63:32],
                ring_next_index[r],
                ring_next_seq[r]
                ));
        end
        ring_next_index[r] = (index + 1) % ring_size[r];
        ring_next_seq[r] = int'(entry[63:32]) + 1;
        arrival.entry = entry;
        arrival.cycle = cycle;
        case (entry[7:0])
          ENTRY_TYPE_MEAS: meas_entries.push_back(arrival);
          ENTRY_TYPE_TRACK: track_entries.push_back(arrival);
          ENTRY_TYPE_RAW: raw_entries.push_back(arrival);
          ENTRY_TYPE_DUMP: dump_entries.push_back(arrival);
          default: check(1'b0, $sformatf("ring %0d entry type %h", r, entry[7:0]));
        endcase
        if (entry[7:0] != 8'(r + 1) && !(entry[7:0] == ENTRY_TYPE_DUMP && r == RING_TRACK)) begin
          check(1'b0, $sformatf("entry type %h in ring %0d", entry[7:0], r));
        end
        ring_consumed[r]++;
        if (ring_consumed[r] % 256 == 0) begin
          automatic int ring = r;
          automatic int next = ring_next_index[r];
          fork
            write("RING_READ_INDEX", next, ring);
          join_none
        end
      end
    end
  end

  // Raw capture of one antenna and source
  task automatic arm_capture(int antenna, bit decimated, longint start_sample, int blocks, bit continuous = 1'b0);
    write("RAW_CTRL", 0);
    write("RAW_START_LO", start_sample[31:0]);
    write("RAW_START_HI", 32'(start_sample[47:32]));
    write("RAW_LENGTH", blocks);
    write("RAW_CTRL", (1 << shift("RAW_CTRL_ARM")) | (antenna << shift("RAW_CTRL_ANTENNA")) | (32'(decimated) << shift(
          "RAW_CTRL_SOURCE")) | (32'(continuous) << shift("RAW_CTRL_CONTINUOUS")));
  endtask

  task automatic wait_raw(int count, int timeout_cycles);
    int waited = 0;
    while (raw_entries.size() < count && waited < timeout_cycles) begin
      @(posedge clk_core);
      waited++;
    end
    check(raw_entries.size() >= count, $sformatf("%0d raw blocks within %0d cycles", count, waited));
  endtask

  function automatic logic [7:0] block_sample(raw_block_t block, int k);
    if (REAL_IF_INPUT) return {6'd0, block.payload[k*2+:2]};
    return block.payload[k*8+:8];
  endfunction

  function automatic logic [7:0] sent(int antenna, longint k);
    return (antenna == 0) ? u_source0.sent(k) : u_source1.sent(k);
  endfunction

  function automatic longint edges(int antenna);
    return (antenna == 0) ? u_source0.edge_count : u_source1.edge_count;
  endfunction

  // Find the sample index k of the generator for the first sample of a block
  function automatic longint locate(int antenna, raw_block_t block, int count);
    longint newest = edges(antenna);
    for (longint k = newest - count; k >= 0 && k > newest - 400_000; k--) begin
      bit match = 1'b1;
      for (int j = 0; j < count && match; j++) begin
        if (sent(antenna, k + j) !== block_sample(block, j)) match = 1'b0;
      end
      if (match) return k;
    end
    return -1;
  endfunction

  // Learn k = n + offset from two captured blocks
  task automatic calibrate(int antenna);
    longint n;
    raw_block_t block;
    longint k;
    raw_entries.delete();
    read_sample(n);
    arm_capture(antenna, 1'b0, n + 40, 2);
    wait_raw(2, 200_000);
    write("RAW_CTRL", 0);
    if (raw_entries.size() == 0) return;
    block = raw_block_t'(raw_entries[0].entry);
    k = locate(antenna, block, SAMPLES_PER_BLOCK);
    check(k >= 0, $sformatf(
          "antenna %0d block at n = %0d found among the samples sent", antenna, {block.sample_hi, block.sample_lo}));
    if (k < 0) return;
    antenna_offset[antenna] = k - longint'({block.sample_hi, block.sample_lo});
    antenna_known[antenna]  = 1'b1;
    $display("[%0d] antenna %0d sample n is generator sample n + %0d", cycle, antenna, antenna_offset[antenna]);
  endtask

  // Loop settings from the loop specification's normalization
  function automatic logic [31:0] loop_word(int word, real pll_hz, real fll_hz, real dll_hz, int code_spacing);
    real kr = 4294967296.0 / SAMPLE_RATE;
    real w0 = pll_hz / 0.7845;
    real wf = fll_hz / 0.53;
    real kd = 1.0 / (1.0 - real'(code_spacing) / 256.0);
    int  pll_k1 = int'(2.4 * w0 * kr);
    int  pll_k2 = int'(1.1 * w0 * w0 * 0.001 * kr * 256.0);
    int  pll_k3 = int'(w0 * w0 * w0 * 1.0e-6 * kr * 32768.0);
    int  fll_k1 = int'(1.414 * wf * kr);
    int  fll_k2 = int'(wf * wf * 0.001 * kr * 128.0);
    int  dll_k1 = int'(32.0 * dll_hz * kr / kd);
    case (word)
      0: return {16'(pll_k2), 16'(pll_k1)};
      1: return {16'(fll_k1), 16'(pll_k3)};
      2: return {16'(dll_k1), 16'(fll_k2)};
      default: return 32'd0;
    endcase
  endfunction

  // Write a channel bank and commit START; the model remembers the host's reference
  task automatic start_channel(int channel, int antenna, longint ref_sample, int ref_chip, int unsigned ref_frac,
                               int ref_sec, int carr_rate, int data_w, int data_p, int pilot_w, int pilot_p,
                               int secondary_w, int secondary_p, int code_spacing = 32, int subc_spacing = 32,
                               int lock_count = 10, int cn0_lock_min = 30 * 256, bit stream_mode = 1'b0);
    longint sample_before;
    longint sample_after;
    real pll_hz = REAL_IF_INPUT ? 10.0 : 10.0;
    write("CH_REF_SAMPLE_LO", ref_sample[31:0], channel);
    write("CH_REF_SAMPLE_HI", 32'(ref_sample[47:32]), channel);
    write("CH_MOVE_SAMPLE_LO", 0, channel);
    write("CH_MOVE_SAMPLE_HI", 0, channel);
    write("CH_REF_CODE", (ref_chip << shift("CH_REF_CODE_CHIP")) | ((ref_chip / CHIPS_PER_MS) << shift("CH_REF_CODE_MS"
          )) | (ref_sec << shift("CH_REF_CODE_SEC")), channel);
    write("CH_REF_CODE_FRAC", ref_frac, channel);
    write("CH_CARR_RATE", carr_rate, channel);
    write("CH_DATA_CODE", (data_w << shift("CH_DATA_CODE_W")) | (data_p << shift("CH_DATA_CODE_P")), channel);
    write("CH_PILOT_CODE", (pilot_w << shift("CH_DATA_CODE_W")) | (pilot_p << shift("CH_DATA_CODE_P")), channel);
    write("CH_SEC_CODE", (secondary_w << shift("CH_SEC_CODE_W")) | (secondary_p << shift("CH_SEC_CODE_P")), channel);
    write("CH_SETUP", (code_spacing << shift("CH_SETUP_CODE_SPACING")) | (subc_spacing << shift("CH_SETUP_SUBC_SPACING"
          )) | (antenna << shift("CH_SETUP_ANTENNA")), channel);
    write("CH_LOOP_CFG0", loop_word(0, pll_hz, 10.0, 0.5, code_spacing), channel);
    write("CH_LOOP_CFG1", loop_word(1, pll_hz, 10.0, 0.5, code_spacing), channel);
    write("CH_LOOP_CFG2", loop_word(2, pll_hz, 10.0, 0.5, code_spacing), channel);
    write("CH_LOOP_CFG3", 0, channel);
    write("CH_LOCK_CFG", (lock_count << shift("CH_LOCK_CFG_LOCK_COUNT")) | (cn0_lock_min << shift(
          "CH_LOCK_CFG_CN0_LOCK_MIN")) | (32'(stream_mode) << shift("CH_LOCK_CFG_STREAM_MODE")), channel);
    read_sample(sample_before);
    write("CMD_COMMIT", (channel << shift("CMD_COMMIT_CHANNEL")) | (kg_reg_command("START") << shift("CMD_COMMIT_OP")));
    wait_command_taken();
    read_sample(sample_after);
    expected_gen[channel] = (expected_gen[channel] + 1) % 256;
    models[channel].start(expected_gen[channel], antenna, ref_sample, ref_chip, ref_frac, ref_sec, carr_rate, data_w,
                          data_p, pilot_w, pilot_p, secondary_w, secondary_p, code_spacing, subc_spacing);
    start_low[channel] = sample_before + START_LEAD;
    start_high[channel] = sample_after + START_LEAD + START_BOOKING;
    interval_start[channel] = -1;
    locked_once[channel] = 1'b0;
    $display("[%0d] channel %0d started, gen %0d, reference sample %0d chip %0d sec %0d rate %0d, start in [%0d, %0d]",
             cycle, channel, expected_gen[channel], ref_sample, ref_chip, ref_sec, carr_rate, start_low[channel],
             start_high[channel]);
  endtask

  // Wait until the manager has taken the committed command; the decision follows within its pipeline
  task automatic wait_command_taken();
    logic [31:0] status;
    int waited = 0;
    do begin
      read("CMD_STATUS", status);
      waited += 4;
    end while (status[shift(
        "CMD_STATUS_BUSY"
    )] && waited < 20_000);
    check(!status[shift("CMD_STATUS_BUSY")] && !status[shift("CMD_STATUS_REFUSED")], $sformatf(
          "command taken, status %h", status));
    core_cycles(40);
  endtask

  // Start a channel on a satellite at its true phase at the reference sample
  task automatic start_on_satellite(int channel, int satellite, int antenna, longint ref_sample);
    kg_b1c_satellite sv = generator.satellites[satellite];
    kg_truth_t truth = generator.truth(satellite, antenna, ref_sample + antenna_offset[antenna]);
    int carr_rate = int'(truth.doppler_hz * 4294967296.0 / SAMPLE_RATE);
    int unsigned frac = int'(longint'($floor(truth.chip_fraction * 4294967296.0)));
    start_channel(channel, antenna, ref_sample, truth.chip, frac, truth.secondary_index, carr_rate, sv.data_w,
                  sv.data_p, sv.pilot_w, sv.pilot_p, sv.secondary_w, sv.secondary_p);
  endtask

  // Code phase error of a channel against a satellite, in chips
  function automatic real truth_error(int channel, int satellite, longint n);
    kg_code_state_t state = models[channel].code_state(n);
    int antenna = models[channel].antenna_at(n);
    kg_truth_t truth = generator.truth(satellite, antenna, n + antenna_offset[antenna]);
    real model_chips = real'(state.sec) * PRIMARY_LEN + real'(state.chip) + real'(state.frac) / 4294967296.0;
    real true_chips = real'(truth.secondary_index) * PRIMARY_LEN + real'(truth.chip) + truth.chip_fraction;
    real period = real'(PRIMARY_LEN) * SECONDARY_LEN;
    real error = model_chips - true_chips;
    if (error > period / 2) error -= period;
    if (error < -period / 2) error += period;
    return error;
  endfunction

  // Expected taps of one interval, from the samples that were sent
  function automatic bit expected_taps(int channel, longint first, longint last, ref longint taps[NUM_TAPS][2]);
    foreach (taps[t]) begin
      taps[t][0] = 0;
      taps[t][1] = 0;
    end
    if (first < taps_valid_from) return 1'b0;
    for (longint s = first; s <= last; s++) begin
      int antenna = models[channel].antenna_at(s);
      longint k = s + antenna_offset[antenna];
      int x_i;
      int x_q;
      if (!antenna_known[antenna]) return 1'b0;
      if (antenna == 0 ? !u_source0.in_history(k) : !u_source1.in_history(k)) return 1'b0;
      kg_tap_model::decode(sent(antenna, k), s, x_i, x_q);
      kg_tap_model::accumulate(models[channel], s, x_i, x_q, taps);
    end
    return 1'b1;
  endfunction

  // Check one tracking record against the channel model
  function automatic void check_track(arrival_t arrival, bit check_taps);
    track_record_t record = track_record_t'(arrival.entry);
    int channel = int'(record.channel);
    longint sample = longint'({record.sample_hi, record.sample_lo});
    bit discarded = record.flags[FLAG_DISCARDED];
    kg_channel_model model;
    longint predicted;
    kg_code_state_t last;
    bit ok;

    track_checked++;
    if (sample < last_track_sample || (sample == last_track_sample && channel <= last_track_channel)) begin
      check(1'b0, $sformatf(
            "record of channel %0d at %0d after channel %0d at %0d",
            channel,
            sample,
            last_track_channel,
            last_track_sample
            ));
    end
    last_track_sample  = sample;
    last_track_channel = channel;
    if (channel >= NUM_CHANNELS) begin
      check(1'b0, $sformatf("record names channel %0d", channel));
      return;
    end
    model = models[channel];
    if (discarded || int'(record.gen) != expected_gen[channel]) begin
      check(discarded && int'(record.gen) != expected_gen[channel], $sformatf(
            "channel %0d record gen %0d discarded %0d, current gen %0d",
            channel,
            record.gen,
            discarded,
            expected_gen[channel]
            ));
      return;
    end

    // Dump sample and labels
    if (interval_start[channel] < 0) begin
      predicted = model.start_known ? model.next_dump(model.start_sample) : model.next_dump(start_low[channel]);
      if (!model.start_known && predicted != model.next_dump(start_high[channel])) predicted = sample;
    end else begin
      predicted = model.next_dump(interval_start[channel]);
    end
    last = model.code_state(sample - 1);
    ok = sample == predicted && record.flags[FLAG_EPOCH] == (model.code_state(sample).chip == 0) &&
        int'(record.ms_idx) == last.ms && int'(record.sec_idx) == last.sec &&
        record.sec_chip == model.secondary_chips[last.sec] && int'(record.antenna) == model.antenna_at(sample - 1);
    if (!ok || !quiet) begin
      check(ok, $sformatf(
            "channel %0d dump at %0d (expected %0d) epoch %0d ms %0d sec %0d chip %0d (expected %0d %0d %0d)",
            channel,
            sample,
            predicted,
            record.flags[FLAG_EPOCH],
            record.ms_idx,
            record.sec_idx,
            record.sec_chip,
            last.ms,
            last.sec,
            model.secondary_chips[last.sec]
            ));
    end else begin
      passed++;
    end

    // Taps of the interval
    if (check_taps && !model.start_known) taps_unchecked++;
    if (check_taps && model.start_known) begin
      longint taps[NUM_TAPS][2];
      longint first = (interval_start[channel] >= 0) ? interval_start[channel] : model.start_sample;
      if (!expected_taps(channel, first, sample - 1, taps)) taps_unchecked++;
      else begin
        int prompt = FULL_QMBOC ? TAP_QMBOC_P : TAP_PILOT_P;
        taps_checked++;
        if (model.subc_ofs_at(first) != 0 || model.subc_ofs_at(sample - 1) != 0) offset_taps++;
        ok = record.pilot_i == 32'(taps[prompt][0]) && record.pilot_q == 32'(taps[prompt][1]) &&
            record.data_i == 32'(taps[TAP_DATA_P][0]) && record.data_q == 32'(taps[TAP_DATA_P][1]);
        check(ok, $sformatf(
              "channel %0d taps of [%0d, %0d]: pilot %0d %0d data %0d %0d (expected %0d %0d %0d %0d)",
              channel,
              first,
              sample - 1,
              record.pilot_i,
              record.pilot_q,
              record.data_i,
              record.data_q,
              taps[prompt][0],
              taps[prompt][1],
              taps[TAP_DATA_P][0],
              taps[TAP_DATA_P][1]
              ));
      end
    end

    track_count[channel]++;

    // Rates and offset as in the lanes' update for this dump
    begin
      int index = kg_update_log::find_dump(channel, int'(record.gen), sample);
      kg_observed_update_t update;
      if (index >= 0) update = kg_update_log::entries[channel][index];
      ok = index >= 0 && record.carr_rate == update.carr_rate && record.code_rate == update.code_rate &&
          record.subc_ofs == update.subc_ofs;
      if (!ok || !quiet) begin
        check(ok, $sformatf(
              "channel %0d record at %0d: rates %0d %0d subc_ofs %0d (update %0s %0d %0d %0d)",
              channel,
              sample,
              record.carr_rate,
              record.code_rate,
              record.subc_ofs,
              (index >= 0) ? "seen" : "missing",
              update.carr_rate,
              update.code_rate,
              update.subc_ofs
              ));
      end else begin
        passed++;
      end
    end

    // Update applied D samples later
    begin
      chan_status_t status;
      status.cn0 = record.cn0;
      status.state = track_state_e'(record.track_state[2:0]);
      status.pll_lock = record.flags[FLAG_PLL_LOCK];
      status.fll_lock = record.flags[FLAG_FLL_LOCK];
      status.code_lock = record.flags[FLAG_CODE_LOCK];
      status.sec_sync = record.flags[FLAG_SEC_SYNC];
      status.polarity = record.flags[FLAG_POLARITY];
      if (status.state == TRACK_LOCKED) locked_once[channel] = 1'b1;
      model.add_update(sample + apply_delay, record.carr_rate, record.code_rate, !locked_once[channel], status);
    end
    interval_start[channel] = sample;
  endfunction

  function automatic void notch_clear();
    for (int a = 0; a < 2; a++) begin
      for (int u = 0; u < NOTCH_UNITS; u++) begin
        notch_first[a][u].delete();
        notch_last[a][u].delete();
      end
    end
  endfunction

  // Open or close a unit's notching span at the first sample in its new state
  function automatic void notch_event(int antenna, int unit, bit notching, longint sample);
    int spans = notch_first[antenna][unit].size();
    bit is_open = spans > 0 && notch_last[antenna][unit][spans-1] < 0;
    if (notching && !is_open) begin
      notch_first[antenna][unit].push_back(sample);
      notch_last[antenna][unit].push_back(-1);
    end else if (!notching && is_open) begin
      notch_last[antenna][unit][spans-1] = sample - 1;
    end
  endfunction

  // The record flag of sample n: a unit notches n, or n is at most settle samples after a notched sample
  function automatic bit notch_flag_expected(int antenna, longint n);
    for (int u = 0; u < NOTCH_UNITS; u++) begin
      for (int i = 0; i < notch_first[antenna][u].size(); i++) begin
        longint last = notch_last[antenna][u][i];
        if (n >= notch_first[antenna][u][i] && (last < 0 || n - last <= notch_settle[antenna])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check one measurement record against the channel model
  function automatic void check_meas(arrival_t arrival);
    meas_record_t record = meas_record_t'(arrival.entry);
    int channel = int'(record.channel);
    longint sample = longint'({record.sample_hi, record.sample_lo});
    kg_channel_model model;
    kg_code_state_t code;
    chan_status_t status;
    longint carrier;
    bit ok;

    meas_checked++;
    if (channel >= NUM_CHANNELS || int'(record.gen) != expected_gen[channel]) begin
      check(1'b0, $sformatf("measurement of channel %0d gen %0d", channel, record.gen));
      return;
    end
    model   = models[channel];
    carrier = longint'({record.carr_cycles, record.carr_phase});
    if (!model.start_known) begin
      ok = model.solve_start(sample, carrier);
      if (ok) $display("[%0d] channel %0d started at sample %0d", cycle, channel, model.start_sample);
      check(ok && model.start_sample >= start_low[channel] && model.start_sample <= start_high[channel], $sformatf(
            "channel %0d start sample %0d from its first measurement, window [%0d, %0d]",
            channel,
            model.start_sample,
            start_low[channel],
            start_high[channel]
            ));
    end
    meas_count[channel]++;
    code = model.code_state(sample);
    status = model.status_at(sample);
    ok = int'(record.chip_idx) == code.chip && record.code_frac == code.frac && int'(record.ms_idx) == code.ms &&
        int'(record.sec_idx) == code.sec && carrier == model.carrier(sample) && record.carr_rate ==
        model.carr_rate_at(sample) && record.code_rate == model.code_rate_at(sample) && record.subc_ofs ==
        model.subc_ofs_at(sample) && record.cn0 == status.cn0 && int'(record.track_state) == int'(status.state) &&
        record.flags[4:0] == {status.sec_sync, status.code_lock, status.fll_lock, status.pll_lock, status.polarity} &&
        int'(record.antenna) == model.antenna_at(sample) &&
        record.notch == notch_flag_expected(int'(record.antenna), sample);
    if (record.notch) notch_flag_set++;
    if (record.subc_ofs != 0) offset_meas++;
    if (!ok || !quiet) begin
      check(ok, $sformatf(
            "channel %0d measurement at %0d: chip %0d frac %h ms %0d sec %0d carrier %h rate %0d subc_ofs %0d notch %0d (expected %0d %h %0d %0d %h %0d %0d %0d)",
            channel,
            sample,
            record.chip_idx,
            record.code_frac,
            record.ms_idx,
            record.sec_idx,
            carrier,
            record.carr_rate,
            record.subc_ofs,
            record.notch,
            code.chip,
            code.frac,
            code.ms,
            code.sec,
            model.carrier(
                sample
            ),
            model.carr_rate_at(
                sample
            ),
            model.subc_ofs_at(
                sample
            ),
            notch_flag_expected(
                int'(record.antenna), sample
            )
            ));
    end else begin
      passed++;
    end
  endfunction

  // Consume every record that has arrived
  function automatic void drain(bit check_taps);
    while (track_entries.size() > 0) check_track(track_entries.pop_front(), check_taps);
    while (meas_entries.size() > 0) check_meas(meas_entries.pop_front());
  endfunction

  task automatic enable_measurements(longint start_sample, int period);
    write("MEAS_CTRL", 0);
    write("MEAS_START_LO", start_sample[31:0]);
    write("MEAS_START_HI", 32'(start_sample[47:32]));
    write("MEAS_PERIOD", period);
    write("MEAS_CTRL", 1 << shift("MEAS_CTRL_ENABLE"));
  endtask

  // Reset the core for a number of cycles, with the AXI models, and offer a read in the first cycle after it
  task automatic core_reset(int reset_cycles, output logic [31:0] value, output logic [1:0] resp);
    @(posedge clk_core);
    rst_core_n <= 1'b0;
    u_host.abandon();
    rings_reset();
    repeat (reset_cycles) @(posedge clk_core);
    rst_core_n <= 1'b1;
    foreach (expected_gen[c]) expected_gen[c] = 0;
    notch_clear();
    antenna_known[0]   = 1'b0;
    antenna_known[1]   = 1'b0;
    last_track_sample  = -1;
    last_track_channel = -1;
    meas_entries.delete();
    track_entries.delete();
    raw_entries.delete();
    dump_entries.delete();

    // Let an aborted access release the host within this time step
    #1;
    u_host.read_addr(kg_reg_offset("BLOCK_MAGIC", 0), value, resp);
  endtask

  // Reset one antenna for a number of its sample clocks; returns the first sample index taken afterwards
  task automatic antenna_reset(int antenna, int reset_cycles, output longint first_after);
    @(posedge ant_clk[antenna]);
    ant_rst_n[antenna] <= 1'b0;
    repeat (reset_cycles) @(posedge ant_clk[antenna]);
    ant_rst_n[antenna] <= 1'b1;
    first_after = edges(antenna) + 1;
    antenna_known[antenna] = 1'b0;
  endtask
endmodule
