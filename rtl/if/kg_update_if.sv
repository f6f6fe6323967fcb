// Lane update port

interface kg_update_if #(
    parameter type T = logic
);
  import kg_pkg::*;

  logic      valid;
  logic      ready;
  lane_t     lane;
  slot_t     slot;
  gen_t      gen;
  sample_n_t apply_sample;
  T          payload;

  modport source(output valid, output lane, output slot, output gen, output apply_sample, output payload,
                 input ready);
  modport sink(input valid, input lane, input slot, input gen, input apply_sample, input payload,
               output ready);
endinterface
