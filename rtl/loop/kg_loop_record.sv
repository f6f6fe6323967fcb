// Tracking record format

module kg_loop_record
  import kg_pkg::*;
(
    input  dump_event_t                    dump,
    input  logic                           live,
    input  logic signed  [      TAP_W-1:0] pilot_i,
    input  logic signed  [      TAP_W-1:0] pilot_q,
    input  logic signed  [      TAP_W-1:0] data_i,
    input  logic signed  [      TAP_W-1:0] data_q,
    input  logic signed  [           15:0] pll_disc,
    input  logic signed  [           15:0] fll_disc,
    input  logic signed  [           15:0] dll_disc,
    input  logic signed  [           15:0] sll_disc,
    input  logic signed  [           15:0] coherent_disc,
    input  logic signed  [ SUBC_OFS_W-1:0] subc_ofs,
    input  logic signed  [      TAP_W-1:0] soft_symbol,
    input  logic                           symbol,
    input  logic signed  [CARR_RATE_W-1:0] carr_rate,
    input  logic         [CODE_RATE_W-1:0] code_rate,
    input  chan_status_t                   status,
    output entry_t                         entry
);

  track_record_t record;
  logic [7:0] flags;

  // Loop outputs are zero in a discarded record
  always_comb begin
    flags = '0;
    flags[FLAG_EPOCH] = dump.epoch;
    if (live) begin
      flags[FLAG_POLARITY]  = status.polarity;
      flags[FLAG_PLL_LOCK]  = status.pll_lock;
      flags[FLAG_FLL_LOCK]  = status.fll_lock;
      flags[FLAG_CODE_LOCK] = status.code_lock;
      flags[FLAG_SEC_SYNC]  = status.sec_sync;
      flags[FLAG_SYMBOL]    = symbol;
    end else begin
      flags[FLAG_DISCARDED] = 1'b1;
    end
  end

  always_comb begin
    record            = '0;
    record.entry_type = ENTRY_TYPE_TRACK;
    record.channel    = 8'({dump.lane, dump.slot});
    record.gen        = dump.gen;
    record.flags      = flags;
    record.sample_hi  = dump.sample[SAMPLE_N_W-1:32];
    record.sample_lo  = dump.sample[31:0];
    record.ms_idx     = dump.ms_idx;
    record.sec_idx    = dump.sec_idx;
    record.sec_chip   = dump.sec_chip;
    record.antenna    = dump.antenna;
    record.pilot_i    = pilot_i;
    record.pilot_q    = pilot_q;
    record.data_i     = data_i;
    record.data_q     = data_q;
    if (live) begin
      record.track_state   = 4'(status.state);
      record.soft_symbol   = soft_symbol;
      record.pll_disc      = pll_disc;
      record.fll_disc      = fll_disc;
      record.dll_disc      = dll_disc;
      record.sll_disc      = sll_disc;
      record.coherent_disc = coherent_disc;
      record.subc_ofs      = subc_ofs;
      record.cn0           = status.cn0;
      record.carr_rate     = carr_rate;
      record.code_rate     = code_rate;
    end
  end

  assign entry = entry_t'(record);

endmodule
