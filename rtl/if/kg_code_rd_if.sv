// Legendre store read ports

interface kg_code_rd_if #(
    parameter int NUM_CLIENTS = 1
);
  import kg_pkg::*;

  logic [NUM_CLIENTS-1:0]                   req;
  code_store_e [NUM_CLIENTS-1:0]            store;
  logic [NUM_CLIENTS-1:0][CODE_ADDR_W-1:0]  addr;
  logic [NUM_CLIENTS-1:0]                   gnt;
  logic [NUM_CLIENTS-1:0]                   rvalid;
  logic [CODE_WORD_W-1:0]                   rdata;
  logic                                     ready;

  modport client(output req, output store, output addr, input gnt, input rvalid, input rdata, input ready);
  modport server(input req, input store, input addr, output gnt, output rvalid, output rdata, output ready);
endinterface
