// Ordered merge of loop commands, sync results and dump events

module kg_loop_merge
  import kg_pkg::*;
(
    input  logic             take_enable,
           kg_stream_if.sink dump_events,
           kg_stream_if.sink loop_cmds,
           kg_stream_if.sink sync_results,
    output logic             take,
    output logic             take_dump,
    output logic             take_sync,
    output dump_event_t      take_event,
    output loop_cmd_t        take_cmd,
    output sync_result_t     take_result
);

  // Commands go first so a restart is never overtaken by a later dump
  assign loop_cmds.ready    = take_enable;
  assign sync_results.ready = take_enable && !loop_cmds.valid;
  assign dump_events.ready  = take_enable && !loop_cmds.valid && !sync_results.valid;

  assign take               = take_enable && (loop_cmds.valid || sync_results.valid || dump_events.valid);
  assign take_sync          = !loop_cmds.valid && sync_results.valid;
  assign take_dump          = !loop_cmds.valid && !sync_results.valid;
  assign take_event         = dump_events.data;
  assign take_cmd           = loop_cmds.data;
  assign take_result        = sync_results.data;

endmodule
