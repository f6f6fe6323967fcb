// AXI4 write-only memory slave

module kg_axi_mem_slave
  import kg_pkg::*;
  import kg_tb_pkg::*;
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
  timeunit 1ps; timeprecision 1ps;

  // Sample indices and addresses are 64-bit while the parameters are 32-bit
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  // The model keeps its queues in place on the clock edge, as a testbench does
  /* verilator lint_off BLKSEQ */

  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  typedef struct {
    longint address;
    int length;
    logic [AXI_ID_W-1:0] id;
  } address_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [BEAT_BYTES-1:0] strobe;
    logic last;
  } beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint due;
  } response_t;

  // Settings the test may change at any time
  real aw_ready_probability = 1.0;
  real w_ready_probability = 1.0;
  int response_delay_max = 0;
  real error_probability = 0.0;
  int error_at_burst = -1;
  logic [1:0] error_resp = AXI_RESP_SLVERR;

  logic [AXI_DATA_W-1:0] memory[longint];
  kg_axi_burst completed[$];
  longint burst_count;
  longint beat_count;
  longint cycle;
  int protocol_errors;

  kg_tb_random random;
  address_t addresses[$];
  beat_t beats[$];
  response_t responses[$];
  kg_axi_burst current;
  int current_beat;

  function automatic void seed(longint unsigned value);
    random = new(value ^ 64'hA71);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_beat(longint address);
    longint key = address / BEAT_BYTES;
    if (!memory.exists(key)) return '0;
    return memory[key];
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    $error("axi slave: %s", message);
  endfunction

  // Check an accepted address against the burst rules of the master
  function automatic void check_address(address_t request, logic [2:0] size, logic [1:0] burst);
    longint last_byte = request.address + longint'(request.length) * BEAT_BYTES - 1;
    if (size != 3'd4) protocol_error($sformatf("awsize %0d", size));
    if (burst != AXI_BURST_INCR) protocol_error($sformatf("awburst %0d", burst));
    if (request.length > AXI_MAX_BURST) protocol_error($sformatf("burst of %0d beats", request.length));
    if ((request.address % BEAT_BYTES) != 0) protocol_error($sformatf("unaligned address %h", request.address));
    if ((request.address / 4096) != (last_byte / 4096))
      protocol_error($sformatf("burst at %h crosses 4 KB", request.address));
  endfunction

  // Write one beat into memory under its strobes
  function automatic void store(longint address, beat_t beat);
    longint key = address / BEAT_BYTES;
    logic [AXI_DATA_W-1:0] word = memory.exists(key) ? memory[key] : '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (beat.strobe[b]) word[b*8+:8] = beat.data[b*8+:8];
    end
    memory[key] = word;
  endfunction

  // Pair beats with addresses and retire finished bursts
  function automatic void retire();
    while (addresses.size() > 0 && beats.size() > 0) begin
      address_t request = addresses[0];
      beat_t beat = beats.pop_front();
      if (current == null) begin
        current = new();
        current.address = request.address;
        current.length = request.length;
        current_beat = 0;
      end
      store(request.address + longint'(current_beat) * BEAT_BYTES, beat);
      current.data.push_back(beat.data);
      current.strobe.push_back(beat.strobe);
      if (beat.last != (current_beat == request.length - 1)) begin
        protocol_error($sformatf(
                       "wlast %0d on beat %0d of %0d at %h", beat.last, current_beat, request.length, request.address));
      end
      current_beat++;
      if (current_beat == request.length) begin
        response_t response;
        void'(addresses.pop_front());
        response.id   = request.id;
        response.resp = AXI_RESP_OKAY;
        if (burst_count == longint'(error_at_burst)) response.resp = error_resp;
        if (error_probability > 0.0 && random.chance(error_probability)) response.resp = error_resp;
        response.due  = cycle + ((response_delay_max > 0) ? random.range(0, response_delay_max) : 0);
        current.resp  = response.resp;
        current.cycle = cycle;
        completed.push_back(current);
        responses.push_back(response);
        current = null;
        burst_count++;
      end
    end
  endfunction

  initial begin
    if (random == null) random = new(64'd1);
  end

  // Channels, reset with the core
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      addresses.delete();
      beats.delete();
      responses.delete();
      current = null;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin
      if (awvalid && awready) begin
        address_t request;
        request.address = longint'(awaddr);
        request.length = int'(awlen) + 1;
        request.id = awid;
        check_address(request, awsize, awburst);
        addresses.push_back(request);
      end
      if (wvalid && wready) begin
        beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        beats.push_back(beat);
        beat_count++;
      end
      retire();

      // Present responses in order, each after its delay
      begin
        automatic logic presenting = bvalid;
        if (bvalid && bready) begin
          void'(responses.pop_front());
          presenting = 1'b0;
        end
        if (!presenting && responses.size() > 0 && responses[0].due <= cycle) begin
          presenting = 1'b1;
          bid   <= responses[0].id;
          bresp <= responses[0].resp;
        end
        bvalid <= presenting;
      end
      awready <= random.chance(aw_ready_probability);
      wready  <= random.chance(w_ready_probability);
    end
  end

  // Master handshake rules
  property hold_address;
    @(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        awaddr
    ) && $stable(
        awlen
    );
  endproperty

  property hold_data;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        wdata
    ) && $stable(
        wstrb
    ) && $stable(
        wlast
    );
  endproperty

  property write_attributes;
    @(posedge clk) disable iff (!rst_n) awvalid |-> awcache == 4'b0011 && awprot == 3'b000;
  endproperty

  property quiet_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !awvalid && !wvalid;
  endproperty

  property known_valids;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {awvalid, wvalid, bready}
    );
  endproperty

  assert property (hold_address)
  else protocol_error("AW changed before awready");
  assert property (hold_data)
  else protocol_error("W changed before wready");
  assert property (write_attributes)
  else protocol_error($sformatf("awcache %b awprot %b", awcache, awprot));
  assert property (quiet_in_reset)
  else protocol_error("valid during reset");
  assert property (known_valids)
  else protocol_error("unknown valid or ready");
  /* verilator lint_on BLKSEQ */
endmodule
