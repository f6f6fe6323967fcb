// Sample slot bus

interface kg_slot_if;
  import kg_pkg::*;
  import kg_build_pkg::*;

  logic                                   slot_start;
  sample_n_t                              sample_n;
  cplx_sample_t [NUM_ANTENNAS-1:0]        sample;
  logic [NUM_ANTENNAS-1:0]                notch_flag;
  logic [CYCLE_IN_SLOT_W-1:0]             cycle;

  modport source(output slot_start, output sample_n, output sample, output notch_flag, output cycle);
  modport sink(input slot_start, input sample_n, input sample, input notch_flag, input cycle);
endinterface
