// Streamed dump record format

module kg_loop_dump_record
  import kg_pkg::*;
(
    input  dump_event_t        dump,
    input  dump_taps_t         taps,
    input  logic         [2:0] tap_shift,
    /* verilator lint_off UNUSEDSIGNAL */
    // The record carries the flags of the status, not its C/N0 or state
    input  chan_status_t       status,
    /* verilator lint_on UNUSEDSIGNAL */
    output entry_t             entry
);

  dump_record_t record;

  always_comb begin
    record                       = '0;
    record.entry_type            = ENTRY_TYPE_DUMP;
    record.channel               = 8'({dump.lane, dump.slot});
    record.gen                   = dump.gen;
    record.flags[FLAG_POLARITY]  = status.polarity;
    record.flags[FLAG_PLL_LOCK]  = status.pll_lock;
    record.flags[FLAG_FLL_LOCK]  = status.fll_lock;
    record.flags[FLAG_CODE_LOCK] = status.code_lock;
    record.flags[FLAG_SEC_SYNC]  = status.sec_sync;
    record.flags[FLAG_EPOCH]     = dump.epoch;
    record.sample_hi             = dump.sample[SAMPLE_N_W-1:32];
    record.sample_lo             = dump.sample[31:0];
    record.ms_idx                = dump.ms_idx;
    record.sec_chip              = dump.sec_chip;
    record.sec_idx               = dump.sec_idx;
    record.tap_shift             = tap_shift;
    record.antenna               = dump.antenna;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      record.taps[tap].i = DUMP_TAP_W'(taps[tap].i >>> tap_shift);
      record.taps[tap].q = DUMP_TAP_W'(taps[tap].q >>> tap_shift);
    end
  end

  assign entry = entry_t'(record);

endmodule
