// Completed AXI write burst

class kg_axi_burst;
  longint address;
  int length;
  logic [AXI_DATA_W-1:0] data[$];
  logic [AXI_DATA_W/8-1:0] strobe[$];
  logic [1:0] resp;
  longint cycle;
endclass
