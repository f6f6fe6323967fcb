// AXI4-Lite host

module kg_axil_host
  import kg_pkg::*;
  import kg_tb_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     awvalid,
    input  logic                     awready,
    output logic [  AXIL_ADDR_W-1:0] awaddr,
    output logic [              2:0] awprot,
    output logic                     wvalid,
    input  logic                     wready,
    output logic [  AXIL_DATA_W-1:0] wdata,
    output logic [AXIL_DATA_W/8-1:0] wstrb,
    input  logic                     bvalid,
    output logic                     bready,
    input  logic [              1:0] bresp,
    output logic                     arvalid,
    input  logic                     arready,
    output logic [  AXIL_ADDR_W-1:0] araddr,
    output logic [              2:0] arprot,
    input  logic                     rvalid,
    output logic                     rready,
    input  logic [  AXIL_DATA_W-1:0] rdata,
    input  logic [              1:0] rresp
);
  timeunit 1ps; timeprecision 1ps;

  // Sample indices and addresses are 64-bit while the parameters are 32-bit
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  int timeout_cycles = 2000;
  int errors;
  int reads;
  int writes;
  bit busy;

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    awprot = '0;
    arprot = '0;
    busy = 1'b0;
  end

  // Offsets from the C header
  function automatic int offset(string name, int index = 0);
    int value = kg_reg_offset(name, index);
    if (value < 0) $fatal(1, "axil host: no register %s", name);
    return value;
  endfunction

  function automatic int shift(string field);
    int value = kg_reg_field_shift(field);
    if (value < 0) $fatal(1, "axil host: no field %s", field);
    return value;
  endfunction

  task automatic acquire();
    while (busy) @(posedge clk);
    busy = 1'b1;
  endtask

  // Drop every request at once, from a falling edge
  task automatic abandon_now();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    busy    = 1'b0;
  endtask

  // Drop every request, for a reset of the core
  task automatic abandon();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
  endtask

  // Drive and sample only at the falling edge. The slave's outputs are stable there and a value
  // driven there is settled at the next rising edge, so no simulator can order the host against
  // the slave's clocked logic differently. A ready seen high at a falling edge together with our
  // valid means the transfer happens at the next rising edge.
  task automatic write_addr(int address, logic [31:0] data, output logic [1:0] resp, input logic [3:0] strobe = 4'hF);
    int waited = 0;
    acquire();
    @(negedge clk);
    resp = 2'bxx;
    if (!rst_n) begin
      busy = 1'b0;
      return;
    end
    awvalid = 1'b1;
    awaddr  = AXIL_ADDR_W'(address);
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strobe;
    bready  = 1'b1;

    // Hand over address and data
    while (awvalid || wvalid) begin
      bit address_taken;
      bit data_taken;
      address_taken = awvalid && awready;
      data_taken = wvalid && wready;
      @(negedge clk);
      if (!rst_n) begin
        abandon_now();
        return;
      end
      if (address_taken) awvalid = 1'b0;
      if (data_taken) wvalid = 1'b0;
      if (++waited > timeout_cycles) $fatal(1, "axil host: write to %h not accepted", address);
    end

    // Wait for the response
    while (!bvalid) begin
      @(negedge clk);
      if (!rst_n) begin
        abandon_now();
        return;
      end
      if (++waited > timeout_cycles) $fatal(1, "axil host: no write response from %h", address);
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
    writes++;
    busy = 1'b0;
  endtask

  task automatic read_addr(int address, output logic [31:0] data, output logic [1:0] resp);
    int waited = 0;
    acquire();
    @(negedge clk);
    data = 'x;
    resp = 2'bxx;
    if (!rst_n) begin
      busy = 1'b0;
      return;
    end
    arvalid = 1'b1;
    araddr  = AXIL_ADDR_W'(address);
    rready  = 1'b1;

    // Hand over the address
    while (!arready) begin
      @(negedge clk);
      if (!rst_n) begin
        abandon_now();
        return;
      end
      if (++waited > timeout_cycles) $fatal(1, "axil host: read of %h not accepted", address);
    end
    @(negedge clk);
    arvalid = 1'b0;

    // Wait for the data
    while (!rvalid) begin
      @(negedge clk);
      if (!rst_n) begin
        abandon_now();
        return;
      end
      if (++waited > timeout_cycles) $fatal(1, "axil host: no read data from %h", address);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
    reads++;
    busy = 1'b0;
  endtask

  // Named accesses that expect OKAY
  task automatic write(string name, logic [31:0] data, int index = 0);
    logic [1:0] resp;
    write_addr(offset(name, index), data, resp);
    if (rst_n && resp !== AXI_RESP_OKAY) begin
      errors++;
      $error("axil host: write of %s[%0d] answered %0d", name, index, resp);
    end
  endtask

  task automatic read(string name, output logic [31:0] data, input int index = 0);
    logic [1:0] resp;
    read_addr(offset(name, index), data, resp);
    if (rst_n && resp !== AXI_RESP_OKAY) begin
      errors++;
      $error("axil host: read of %s[%0d] answered %0d", name, index, resp);
    end
  endtask
endmodule
