// Register file harness shared by the register file testbenches

logic clk = 1'b0;
logic rst_n = 1'b0;
int passed = 0;
int failed = 0;
longint cycle_count = 0;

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
logic irq;

kg_csr_if csr ();
kg_stream_if #(.T(host_cmd_t)) host_cmds ();
kg_stream_if #(.T(acq_job_t)) host_jobs ();

kg_regfile dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .csr           (csr),
    .host_cmds     (host_cmds),
    .host_jobs     (host_jobs),
    .irq           (irq)
);

always #5 clk = ~clk;

always @(posedge clk) cycle_count <= cycle_count + 1;

`include "kg_regmap_tb.svh"

task automatic check(bit condition, string what);
  if (condition) begin
    passed++;
  end else begin
    failed++;
    $display("%s: error: %s", name, what);
  end
endtask

// Hash a seed name to an integer
function automatic int unsigned seed_hash(string name);
  int unsigned hash;
  hash = 32'd2166136261;
  for (int k = 0; k < name.len(); k++) hash = (hash ^ int'(name[k])) * 32'd16777619;
  return hash;
endfunction

task automatic bus_idle();
  s_axil_awvalid = 1'b0;
  s_axil_awaddr = '0;
  s_axil_awprot = '0;
  s_axil_wvalid = 1'b0;
  s_axil_wdata = '0;
  s_axil_wstrb = '0;
  s_axil_bready = 1'b0;
  s_axil_arvalid = 1'b0;
  s_axil_araddr = '0;
  s_axil_arprot = '0;
  s_axil_rready = 1'b0;
endtask

// AXI-Lite write: address and data together, response taken when it comes
task automatic axil_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
  bit aw_done;
  bit w_done;
  @(negedge clk);
  s_axil_awvalid = 1'b1;
  s_axil_awaddr = addr;
  s_axil_wvalid = 1'b1;
  s_axil_wdata = data;
  s_axil_wstrb = strb;
  s_axil_bready = 1'b1;
  aw_done = 0;
  w_done = 0;
  while (!(aw_done && w_done)) begin
    if (s_axil_awvalid && s_axil_awready) aw_done = 1;
    if (s_axil_wvalid && s_axil_wready) w_done = 1;
    @(negedge clk);
    if (aw_done) s_axil_awvalid = 1'b0;
    if (w_done) s_axil_wvalid = 1'b0;
  end
  while (!s_axil_bvalid) @(negedge clk);
  resp = s_axil_bresp;
  @(negedge clk);
  s_axil_bready = 1'b0;
endtask

task automatic axil_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
  @(negedge clk);
  s_axil_arvalid = 1'b1;
  s_axil_araddr = addr;
  s_axil_rready = 1'b1;
  while (!s_axil_arready) @(negedge clk);
  @(negedge clk);
  s_axil_arvalid = 1'b0;
  while (!s_axil_rvalid) @(negedge clk);
  data = s_axil_rdata;
  resp = s_axil_rresp;
  @(negedge clk);
  s_axil_rready = 1'b0;
endtask

task automatic write_ok(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  logic [1:0] resp;
  axil_write(addr, data, strb, resp);
  check(resp == AXI_RESP_OKAY, $sformatf("write to %h answered %0d", addr, resp));
endtask

task automatic read_ok(logic [15:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  axil_read(addr, data, resp);
  check(resp == AXI_RESP_OKAY, $sformatf("read of %h answered %0d", addr, resp));
endtask

// Status inputs
task automatic status_clear();
  csr.fe_status = '0;
  csr.notch_status = '0;
  csr.time_status = '0;
  csr.codegen_ready = 1'b0;
  csr.lane_status = '0;
  csr.loop_status = '0;
  csr.mgr_status = '0;
  csr.meas_status = '0;
  csr.ring_status = '0;
  csr.raw_status = '0;
  csr.time_mark_status = '0;
  csr.pps_status = '0;
  csr.acq_status = '0;
  csr.irq_event = '0;
endtask

task automatic status_random();
  for (int a = 0; a < NUM_ANTENNAS; a++) begin
    csr.fe_status[a] = fe_status_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    begin
      logic [$bits(notch_status_t)-1:0] bits;
      for (int k = 0; k < $bits(notch_status_t); k += 32) bits = (bits << 32) | $bits(notch_status_t)'($urandom());
      csr.notch_status[a] = notch_status_t'(bits);
    end
  end
  csr.time_status = time_status_t'({$urandom(), $urandom()});
  csr.codegen_ready = 1'($urandom());
  for (int l = 0; l < NUM_LANES; l++) csr.lane_status[l] = lane_status_t'($urandom());
  csr.loop_status = loop_status_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                     $urandom()});
  begin
    logic [$bits(mgr_status_t)-1:0] bits;
    for (int k = 0; k < $bits(mgr_status_t); k += 32) bits = (bits << 32) | $bits(mgr_status_t)'($urandom());
    csr.mgr_status = mgr_status_t'(bits);
  end
  csr.pps_status = pps_status_t'({$urandom(), $urandom(), $urandom()});
  csr.acq_status = acq_status_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  csr.meas_status = meas_status_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  for (int r = 0; r < NUM_RINGS; r++) csr.ring_status[r] = ring_status_t'({$urandom(), $urandom()});
  csr.raw_status = raw_status_t'({$urandom(), $urandom()});
  csr.time_mark_status = time_mark_status_t'({$urandom(), $urandom(), $urandom()});
endtask

// Offsets and field shifts from the C header
import "DPI-C" function int kg_header_offset(string reg_name);
import "DPI-C" function int kg_header_shift(string field_name);

task automatic do_reset(int cycles = 5);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

// Command assembled from bank words, from the register map
function automatic host_cmd_t bank_to_cmd(logic [31:0] words[16], int channel, host_cmd_e op);
  host_cmd_t cmd;
  cmd = '0;
  cmd.op = op;
  cmd.channel = channel_t'(channel);
  if (channel >= NUM_CHANNELS) return cmd;
  cmd.ref_sample = {words[1][15:0], words[0]};
  cmd.move_sample = {words[3][15:0], words[2]};
  cmd.ref_chip = words[4][13:0];
  cmd.ref_ms_idx = words[4][19:16];
  cmd.ref_sec_idx = words[4][30:20];
  cmd.ref_code_frac = words[5];
  cmd.carr_rate = words[6];
  cmd.data_code = '{words[7][12:0], words[7][29:16]};
  cmd.pilot_code = '{words[8][12:0], words[8][29:16]};
  cmd.sec_code = '{words[9][10:0], words[9][27:16]};
  cmd.code_spacing = words[10][7:0];
  cmd.subc_spacing = words[10][15:8];
  cmd.antenna = words[10][16];
  cmd.loop_cfg.pll_k1 = words[11][15:0];
  cmd.loop_cfg.pll_k2 = words[11][31:16];
  cmd.loop_cfg.pll_k3 = words[12][15:0];
  cmd.loop_cfg.fll_k1 = words[12][31:16];
  cmd.loop_cfg.fll_k2 = words[13][15:0];
  cmd.loop_cfg.dll_k1 = words[13][31:16];
  cmd.loop_cfg.sll_k1 = words[14][15:0];
  cmd.loop_cfg.coherent_epochs = words[15][3:0];
  cmd.loop_cfg.lock_count = words[15][11:4];
  cmd.loop_cfg.reacquire = words[15][12];
  cmd.loop_cfg.stream_mode = words[15][13];
  cmd.loop_cfg.cn0_lock_min = words[15][31:16];
  return cmd;
endfunction

// Command capture
host_cmd_t cmds_seen[$];

always @(posedge clk) begin
  if (rst_n && host_cmds.valid && host_cmds.ready) cmds_seen.push_back(host_cmds.data);
end
