// Secondary store read port

interface kg_sec_rd_if;
  import kg_pkg::*;

  logic                        en;
  logic [SEC_STORE_ADDR_W-1:0] addr;
  logic [     CODE_WORD_W-1:0] rdata;
  logic                        ready;

  modport client(output en, output addr, input rdata, input ready);
  modport server(input en, input addr, output rdata, output ready);
endinterface
