// Time-mark pulse source

module kg_time_mark_source (
    output logic mark
);
  timeunit 1ps; timeprecision 1ps;

  // Delays are computed at run time and are never zero
  /* verilator lint_off ZERODLY */

  longint rise_times[$];

  initial mark = 1'b0;

  // Raise the mark after a delay and hold it for the given width
  task automatic emit(longint delay_ps, longint width_ps);
    #(delay_ps);
    mark = 1'b1;
    rise_times.push_back($time);
    #(width_ps);
    mark = 1'b0;
  endtask
endmodule
