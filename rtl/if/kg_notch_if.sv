// Notch event path

interface kg_notch_if;
  import kg_pkg::*;

  logic         valid;
  logic         ready;
  notch_event_t event_data;
  logic         drop;

  modport source(output valid, output event_data, output drop, input ready);
  modport sink(input valid, input event_data, input drop, output ready);
endinterface
