// Snapshot read stream

interface kg_acq_snap_if;
  import kg_pkg::*;
  import kg_acq_pkg::*;

  logic                           start;
  logic                           bank;
  logic          [SNAP_IDX_W-1:0] snapshot;
  logic                           valid;
  decim_sample_t                  sample;

  modport store(input start, input bank, input snapshot, output valid, output sample);
  modport array(output start, output bank, output snapshot, input valid, input sample);
endinterface
