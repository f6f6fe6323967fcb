// Dump-to-update latency seen by the testbench

package kg_update_watch_pkg;
  longint cycle;
  longint dumps;
  longint updates;
  longint total_latency;
  int worst_latency;
  int worst_channel;
  longint worst_sample;
  int worst_from_accept;
  int over_limit;
  int limit = 2000;
  int unplaced;
  int without_update;
  int unmatched_updates;
  int pending;
  longint oldest_pending_cycle;
endpackage
