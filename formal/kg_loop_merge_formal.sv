// Loop merge proof harness

module kg_loop_merge_formal
  import kg_pkg::*;
(
    input logic         take_enable,
    input logic         dump_valid,
    input dump_event_t  dump_data,
    input logic         cmd_valid,
    input loop_cmd_t    cmd_data,
    input logic         result_valid,
    input sync_result_t result_data
);

  kg_stream_if #(.T(dump_event_t)) dump_events ();
  kg_stream_if #(.T(loop_cmd_t)) loop_cmds ();
  kg_stream_if #(.T(sync_result_t)) sync_results ();

  logic         take;
  logic         take_dump;
  logic         take_sync;
  dump_event_t  take_event;
  loop_cmd_t    take_cmd;
  sync_result_t take_result;
  logic         dump_take;
  logic         cmd_take;
  logic         result_take;

  assign dump_events.valid  = dump_valid;
  assign dump_events.data   = dump_data;
  assign loop_cmds.valid    = cmd_valid;
  assign loop_cmds.data     = cmd_data;
  assign sync_results.valid = result_valid;
  assign sync_results.data  = result_data;

  kg_loop_merge u_merge (
      .take_enable (take_enable),
      .dump_events (dump_events),
      .loop_cmds   (loop_cmds),
      .sync_results(sync_results),
      .take        (take),
      .take_dump   (take_dump),
      .take_sync   (take_sync),
      .take_event  (take_event),
      .take_cmd    (take_cmd),
      .take_result (take_result)
  );

  assign dump_take   = dump_valid && dump_events.ready;
  assign cmd_take    = cmd_valid && loop_cmds.ready;
  assign result_take = result_valid && sync_results.ready;

  // Take commands first, then sync results, then dumps, one at a time
  always_comb begin
    if (cmd_valid) begin
      a_cmd_first : assert (!dump_take && !result_take);
    end
    if (result_valid) begin
      a_result_before_dump : assert (!dump_take);
    end
    a_take_one : assert (take == (dump_take || cmd_take || result_take));
    a_take_one_kind : assert (32'(dump_take) + 32'(cmd_take) + 32'(result_take) <= 1);
  end

  // Pass the taken item and its kind
  always_comb begin
    if (cmd_take) begin
      a_cmd_passed : assert (!take_dump && !take_sync && take_cmd == cmd_data);
    end
    if (result_take) begin
      a_result_passed : assert (take_sync && !take_dump && take_result == result_data);
    end
    if (dump_take) begin
      a_dump_passed : assert (take_dump && !take_sync && take_event == dump_data);
    end
  end

endmodule
