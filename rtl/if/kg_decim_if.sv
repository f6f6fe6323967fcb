// Decimated sample stream

interface kg_decim_if;
  import kg_pkg::*;
  import kg_build_pkg::*;

  logic                             valid;
  decim_sample_t [NUM_ANTENNAS-1:0] sample;
  sample_n_t                        sample_n;

  modport source(output valid, output sample, output sample_n);
  modport sink(input valid, input sample, input sample_n);
endinterface
