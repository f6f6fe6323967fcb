// Notch engage hysteresis proof harness

module kg_fe_notch_engage_formal
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_fe_notch_pkg::*;
#(
    parameter int HOLD_MAX = 5
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                arrive,
    input notch_mode_e                         cfg_mode,
    input logic        [NOTCH_THRESHOLD_W-1:0] cfg_on_threshold,
    input logic        [NOTCH_THRESHOLD_W-1:0] cfg_off_threshold,
    input logic        [     NOTCH_HOLD_W-1:0] cfg_hold,
    input logic                                magnitude_valid,
    input logic        [      NOTCH_MAG_W-1:0] magnitude
);

  localparam int STREAK_W = 8;

  logic                    started = 1'b0;
  logic                    engaged;
  logic [NOTCH_HOLD_W-1:0] run;
  logic [    STREAK_W-1:0] streak;
  logic [    STREAK_W-1:0] needed;
  logic                    meets;
  logic                    engaged_before;
  logic                    completes;
  logic                    sampled;
  logic                    was_auto;
  logic                    completed;

  kg_fe_notch_engage u_engage (
      .clk              (clk),
      .rst_n            (rst_n),
      .arrive           (arrive),
      .cfg_mode         (cfg_mode),
      .cfg_on_threshold (cfg_on_threshold),
      .cfg_off_threshold(cfg_off_threshold),
      .cfg_hold         (cfg_hold),
      .magnitude_valid  (magnitude_valid),
      .magnitude        (magnitude),
      .notching_next    (),
      .notching         (),
      .changed          (),
      .engaged          (engaged),
      .run              (run),
      .engage_count     ()
  );

  // Start in reset, with short holds
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (cfg_hold <= NOTCH_HOLD_W'(HOLD_MAX));
  end

  // Count the samples in a row that meet the threshold of the present state
  assign meets = engaged ? magnitude < NOTCH_MAG_W'(u_engage.off_threshold) :
      magnitude > NOTCH_MAG_W'(u_engage.on_threshold);
  assign needed = u_engage.hold == '0 ? STREAK_W'(1) : STREAK_W'(u_engage.hold);

  assign completes = u_engage.mode == NOTCH_AUTO && meets && streak + 1'b1 >= needed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streak         <= '0;
      engaged_before <= 1'b0;
      sampled        <= 1'b0;
      was_auto       <= 1'b0;
      completed      <= 1'b0;
    end else begin
      engaged_before <= engaged;
      sampled        <= magnitude_valid;
      was_auto       <= u_engage.mode == NOTCH_AUTO;
      completed      <= completes;
      if (magnitude_valid) begin
        if (u_engage.mode != NOTCH_AUTO || !meets || completes) streak <= '0;
        else streak <= streak + 1'b1;
      end
    end
  end

  // Change state only with a sample that completes a run, and always then
  always_comb begin
    if (started && rst_n) begin
      a_run_matches : assert (STREAK_W'(run) == streak && run < NOTCH_HOLD_W'(HOLD_MAX + 1));
      if (!sampled) begin
        a_still : assert (engaged == engaged_before);
      end else if (!was_auto) begin
        a_off_auto : assert (!engaged);
      end else begin
        a_after_run : assert (engaged == (engaged_before ^ completed));
      end
    end
  end

endmodule
