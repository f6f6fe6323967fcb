// Partial-sum write stream

interface kg_acq_psum_if;
  import kg_pkg::*;
  import kg_acq_pkg::*;

  logic                 valid;
  logic                 buffer;
  logic  [ACQ_MS_W-1:0] ms;
  logic  [   HYP_W-1:0] hyp;
  psum_t                data;

  modport array(output valid, output buffer, output ms, output hyp, output data);
  modport backend(input valid, input buffer, input ms, input hyp, input data);
endinterface
