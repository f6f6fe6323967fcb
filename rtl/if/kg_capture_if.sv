// Measurement capture port

interface kg_capture_if;
  import kg_pkg::*;

  logic      arm;
  sample_n_t epoch_sample;
  logic      done;
  logic      req;
  lane_t     lane;
  slot_t     slot;
  logic      rvalid;
  capture_t  state;

  modport latch(output arm, output epoch_sample, input done, output req, output lane, output slot,
                input rvalid, input state);
  modport lanes(input arm, input epoch_sample, output done, input req, input lane, input slot,
                output rvalid, output state);
endinterface
