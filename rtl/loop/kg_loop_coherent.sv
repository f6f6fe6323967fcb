// Coherent pilot sums

module kg_loop_coherent
  import kg_pkg::*;
  import kg_loop_pkg::*;
(
    input  logic          clk,
    input  logic          read,
    input  logic          add,
    input  channel_t      channel,
    input  logic          sec_chip,
    input  tap_acc_t      prompt,
    output coherent_sum_t sum,
    input  logic          write_en,
    input  channel_t      write_channel,
    input  coherent_sum_t write_sum
);

  coherent_sum_t stored;
  coherent_sum_t wiped;
  logic channel_in_range;
  logic write_in_range;

  assign channel_in_range = channel < CHANNEL_W'(NUM_CHANNELS);
  assign write_in_range   = write_channel < CHANNEL_W'(NUM_CHANNELS);

  kg_ram_1r1w #(
      .WIDTH($bits(coherent_sum_t)),
      .DEPTH(MAX_CHANNELS)
  ) u_sums (
      .clk  (clk),
      .re   (read && channel_in_range),
      .raddr(channel),
      .rdata(stored),
      .we   (write_en && write_in_range),
      .waddr(write_channel),
      .wdata(write_sum)
  );

  // Wipe the secondary chip, 1 counting as -1
  always_comb begin
    wiped.i = COHERENT_W'(prompt.i);
    wiped.q = COHERENT_W'(prompt.q);
    if (sec_chip) begin
      wiped.i = -COHERENT_W'(prompt.i);
      wiped.q = -COHERENT_W'(prompt.q);
    end
  end

  // Add the stored sum of the channel
  always_ff @(posedge clk) begin
    if (add) begin
      sum.i <= stored.i + wiped.i;
      sum.q <= stored.q + wiped.q;
    end
  end

endmodule
