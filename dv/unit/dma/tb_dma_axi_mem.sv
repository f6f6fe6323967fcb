// AXI4 write memory model for the DMA tests

// Testbench models keep state in blocking assignments, mix widths in checks and use part of wide records
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */

module tb_dma_axi_mem
  import kg_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic [    AXI_ID_W-1:0] awid,
    input  logic [  AXI_ADDR_W-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic [             3:0] awcache,
    input  logic [             2:0] awprot,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic [  AXI_DATA_W-1:0] wdata,
    input  logic [AXI_DATA_W/8-1:0] wstrb,
    input  logic                    wlast,
    output logic                    bvalid,
    input  logic                    bready,
    output logic [    AXI_ID_W-1:0] bid,
    output logic [             1:0] bresp
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  typedef struct {
    longint addr;
    int     len;
  } aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } w_t;

  typedef struct {
    longint     addr;
    int         len;
    logic [1:0] resp;
    longint     due;
  } b_t;

  // Stall settings, set by the testbench
  int aw_stall_pct = 30;
  int w_stall_pct = 30;
  int b_delay_max = 6;
  bit w_half_mode = 0;
  bit hold_bus = 0;

  // Error window, set by the testbench
  bit err_enable = 0;
  longint err_lo = 0;
  longint err_hi = 0;
  logic [1:0] err_code = AXI_RESP_SLVERR;

  // Memory and logs
  bit [7:0] bytes[longint];
  longint okay_cycle[longint];
  longint issue_cycle[longint];
  longint aw_log[$];
  aw_t aw_queue[$];
  w_t w_queue[$];
  b_t b_queue[$];
  longint cycle = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  int bursts_done = 0;
  int errors = 0;

  function automatic logic [31:0] read_word(longint addr);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) word[b*8+:8] = bytes.exists(addr + b) ? bytes[addr+b] : 8'h00;
    return word;
  endfunction

  function automatic entry_t read_entry(longint addr);
    entry_t entry;
    for (int w = 0; w < ENTRY_WORDS; w++) entry[w*32+:32] = read_word(addr + 4 * w);
    return entry;
  endfunction

  function automatic bit written(longint addr);
    return bytes.exists(addr);
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("axi_mem: %s", what);
  endfunction

  // Check and store one finished burst
  function automatic void complete_burst();
    aw_t aw;
    w_t  beat;
    b_t  b;
    bit  in_error;
    aw = aw_queue.pop_front();
    in_error = 0;
    for (int i = 0; i <= aw.len; i++) begin
      beat = w_queue.pop_front();
      if (beat.last != (i == aw.len)) fail($sformatf("wlast %0d on beat %0d of %0d", beat.last, i, aw.len + 1));
      for (int k = 0; k < BEAT_BYTES; k++) begin
        longint byte_addr = aw.addr + i * BEAT_BYTES + k;
        if (beat.strb[k]) bytes[byte_addr] = beat.data[k*8+:8];
        if (err_enable && byte_addr >= err_lo && byte_addr < err_hi) in_error = 1;
      end
    end
    b.addr = aw.addr;
    b.len  = aw.len;
    b.resp = in_error ? err_code : AXI_RESP_OKAY;
    b.due  = cycle + longint'($urandom_range(b_delay_max, 0));
    b_queue.push_back(b);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      outstanding = 0;
    end else begin
      // Take address
      if (awvalid && awready) begin
        aw_t aw;
        aw.addr = longint'(awaddr);
        aw.len  = int'(awlen);
        if (awlen > 8'd15) fail($sformatf("burst of %0d beats", awlen + 1));
        if ((aw.addr & 4095) + (aw.len + 1) * BEAT_BYTES > 4096) fail($sformatf("burst at %h crosses 4 KB", awaddr));
        if (awsize != 3'd4) fail($sformatf("awsize %0d", awsize));
        if (awburst != AXI_BURST_INCR) fail("awburst not INCR");
        if (awid != '0) fail("awid not 0");
        if (awcache != 4'b0011) fail($sformatf("awcache %b", awcache));
        if (awprot != 3'b000) fail($sformatf("awprot %b", awprot));
        if (awaddr[3:0] != 4'h0) fail($sformatf("awaddr %h not beat aligned", awaddr));
        aw_queue.push_back(aw);
        aw_log.push_back(aw.addr);
        issue_cycle[aw.addr] = cycle;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // Take data
      if (wvalid && wready) begin
        w_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end

      while (aw_queue.size() > 0 && w_queue.size() > aw_queue[0].len) complete_burst();

      // Answer
      if (bvalid && bready) begin
        b_t b;
        b = b_queue.pop_front();
        if (b.resp == AXI_RESP_OKAY) okay_cycle[b.addr] = cycle;
        outstanding--;
        bursts_done++;
        bvalid <= 1'b0;
        if (b_queue.size() > 0 && b_queue[0].due <= cycle && $urandom_range(99, 0) >= 30) begin
          bvalid <= 1'b1;
          bresp  <= b_queue[0].resp;
        end
      end else if (!bvalid && b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
      end

      // Stall
      awready <= !hold_bus && ($urandom_range(99, 0) >= aw_stall_pct);
      if (w_half_mode) wready <= !hold_bus && ($urandom_range(1, 0) == 0);
      else wready <= !hold_bus && ($urandom_range(99, 0) >= w_stall_pct);
    end
  end

endmodule
