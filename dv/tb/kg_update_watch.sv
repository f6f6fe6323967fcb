// Dump-to-update latency monitor on the loop engine

module kg_update_watch
  import kg_pkg::*;
  import kg_build_pkg::*;
  import kg_tb_pkg::kg_update_log;
  import kg_tb_pkg::kg_observed_update_t;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               slot_start,
    input sample_n_t                          sample_n,
    input logic         [CYCLE_IN_SLOT_W-1:0] cycle_in_slot,
    input logic                               dump_valid,
    input logic                               dump_ready,
    input dump_event_t                        dump_data,
    input logic                               update_valid,
    input logic                               update_ready,
    input lane_t                              update_lane,
    input slot_t                              update_slot,
    input gen_t                               update_gen,
    input sample_n_t                          update_apply,
    input loop_update_t                       update_payload
);
  // Slot starts kept, far more than a dump waits
  localparam int SLOT_HISTORY = 65536;

  typedef struct {
    int channel;
    int gen;
    longint sample;
    longint dump_cycle;
    longint accept_cycle;
  } dump_t;

  longint slot_cycle[SLOT_HISTORY];
  longint slot_sample[SLOT_HISTORY];
  dump_t waiting[$];

  // Find the sample from which an update taken now is in force
  function automatic longint effect_sample(longint apply, int slot);
    longint current = longint'(sample_n);
    bit in_time = int'(cycle_in_slot) <= slot;
    if (apply > current || (apply == current && in_time)) return apply;

    // A late update waits for its channel's turn in this slot or the next one
    return in_time ? current : current + 1;
  endfunction

  always @(posedge clk) begin
    kg_update_watch_pkg::cycle++;
    if (!rst_n) begin
      waiting.delete();
      kg_update_log::clear();
      kg_update_watch_pkg::pending = 0;
      kg_update_watch_pkg::oldest_pending_cycle = -1;
    end else begin
      // Note the cycle of every slot start
      if (slot_start) begin
        slot_cycle[int'(longint'(sample_n)%SLOT_HISTORY)]  = kg_update_watch_pkg::cycle;
        slot_sample[int'(longint'(sample_n)%SLOT_HISTORY)] = longint'(sample_n);
      end

      // Take each dump at the slot of its last sample
      if (dump_valid && dump_ready) begin
        automatic dump_t dump;
        automatic longint last = longint'(dump_data.sample) - 1;
        automatic int index = int'(last % SLOT_HISTORY);
        dump.channel = int'(dump_data.lane) * CHANNELS_PER_LANE + int'(dump_data.slot);
        dump.gen = int'(dump_data.gen);
        dump.sample = longint'(dump_data.sample);
        dump.accept_cycle = kg_update_watch_pkg::cycle;
        if (slot_sample[index] == last && slot_cycle[index] > 0) begin
          dump.dump_cycle = slot_cycle[index];
        end else begin
          dump.dump_cycle = kg_update_watch_pkg::cycle;
          kg_update_watch_pkg::unplaced++;
        end
        waiting.push_back(dump);
        kg_update_watch_pkg::dumps++;
      end

      // Match each update to the oldest dump of its channel and generation
      if (update_valid && update_ready) begin
        automatic int channel = int'(update_lane) * CHANNELS_PER_LANE + int'(update_slot);
        automatic bit found = 1'b0;
        automatic kg_observed_update_t observed;
        kg_update_watch_pkg::updates++;
        observed.gen = int'(update_gen);
        observed.dump = -1;
        observed.apply = longint'(update_apply);
        observed.effect = effect_sample(longint'(update_apply), int'(update_slot));
        observed.carr_rate = int'(update_payload.carr_rate);
        observed.code_rate = update_payload.code_rate;
        observed.subc_ofs = int'(update_payload.subc_ofs);
        while (waiting.size() > 0 && !found) begin
          automatic dump_t dump = waiting.pop_front();
          if (dump.channel == channel && dump.gen == int'(update_gen)) begin
            automatic int latency = int'(kg_update_watch_pkg::cycle - dump.dump_cycle);
            automatic int from_accept = int'(kg_update_watch_pkg::cycle - dump.accept_cycle);
            found = 1'b1;
            observed.dump = dump.sample;
            kg_update_watch_pkg::total_latency += latency;
            if (latency > kg_update_watch_pkg::limit) kg_update_watch_pkg::over_limit++;
            if (latency > kg_update_watch_pkg::worst_latency) begin
              kg_update_watch_pkg::worst_latency = latency;
              kg_update_watch_pkg::worst_channel = channel;
              kg_update_watch_pkg::worst_sample  = dump.sample;
            end
            if (from_accept > kg_update_watch_pkg::worst_from_accept) begin
              kg_update_watch_pkg::worst_from_accept = from_accept;
            end
          end else begin
            kg_update_watch_pkg::without_update++;
          end
        end
        if (!found) kg_update_watch_pkg::unmatched_updates++;

        // Log what the lanes take, leaving out lanes that drop the update
        if (channel < NUM_CHANNELS) kg_update_log::add(channel, observed);
      end

      kg_update_watch_pkg::pending = waiting.size();
      kg_update_watch_pkg::oldest_pending_cycle = (waiting.size() > 0) ? waiting[0].dump_cycle : -1;
    end
  end
endmodule
