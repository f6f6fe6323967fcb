// Dump slot read port

interface kg_dump_rd_if;
  import kg_pkg::*;

  logic       req;
  lane_t      lane;
  slot_t      slot;
  logic       rvalid;
  dump_taps_t taps;

  modport reader(output req, output lane, output slot, input rvalid, input taps);
  modport lanes(input req, input lane, input slot, output rvalid, output taps);
endinterface
