// Ordered merge of loop commands and dump events

module kg_loop_merge
  import kg_pkg::*;
(
    input  logic             take_enable,
           kg_stream_if.sink dump_events,
           kg_stream_if.sink loop_cmds,
    output logic             take,
    output logic             take_dump,
    output dump_event_t      take_event,
    output loop_cmd_t        take_cmd
);

  // Commands go first so a restart is never overtaken by a later dump
  assign loop_cmds.ready   = take_enable;
  assign dump_events.ready = take_enable && !loop_cmds.valid;

  assign take              = take_enable && (loop_cmds.valid || dump_events.valid);
  assign take_dump         = !loop_cmds.valid;
  assign take_event        = dump_events.data;
  assign take_cmd          = loop_cmds.data;

endmodule
