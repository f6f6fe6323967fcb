// Notch cascade of one antenna for unit synthesis

module kg_fe_notch_unit
  import kg_pkg::*;
  import kg_csr_pkg::*;
  import kg_build_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_held,
    input  cplx_sample_t                    in_sample,
    input  logic                            take_settings,
    input  notch_cfg_t                      cfg,
    output logic                            out_valid,
    output cplx_sample_t                    out_sample,
    output logic                            out_flag,
    output logic          [NOTCH_UNITS-1:0] out_notching,
    output logic          [NOTCH_UNITS-1:0] out_change,
    output notch_status_t                   status
);

  // Register every port, so timing shows only paths that start and end on registers
  logic                            in_valid_q;
  logic                            in_held_q;
  cplx_sample_t                    in_sample_q;
  logic                            take_settings_q;
  notch_cfg_t                      cfg_q;
  logic                            out_valid_d;
  cplx_sample_t                    out_sample_d;
  logic                            out_flag_d;
  logic          [NOTCH_UNITS-1:0] out_notching_d;
  logic          [NOTCH_UNITS-1:0] out_change_d;
  notch_status_t                   status_d;

  // Take the inputs
  always_ff @(posedge clk) begin
    in_valid_q      <= in_valid;
    in_held_q       <= in_held;
    in_sample_q     <= in_sample;
    take_settings_q <= take_settings;
    cfg_q           <= cfg;
  end

  kg_fe_notch u_notch (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid_q),
      .in_held      (in_held_q),
      .in_sample    (in_sample_q),
      .take_settings(take_settings_q),
      .cfg          (cfg_q),
      .out_valid    (out_valid_d),
      .out_sample   (out_sample_d),
      .out_flag     (out_flag_d),
      .out_notching (out_notching_d),
      .out_change   (out_change_d),
      .status       (status_d)
  );

  // Drive the outputs
  always_ff @(posedge clk) begin
    out_valid    <= out_valid_d;
    out_sample   <= out_sample_d;
    out_flag     <= out_flag_d;
    out_notching <= out_notching_d;
    out_change   <= out_change_d;
    status       <= status_d;
  end

endmodule
