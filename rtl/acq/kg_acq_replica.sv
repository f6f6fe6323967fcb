// Replica generator

module kg_acq_replica
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter int START_LEVEL = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
           kg_code_rd_if.client                    code_rd,
    // pass setup
    input  logic                                   restart,
    input  logic                [CODE_PHASE_W-1:0] restart_phase,
    input  logic                [ CODE_RATE_W-1:0] restart_rate,
    input  primary_code_t                          restart_code,
    output logic                                   filled,
    // one replica sample per step, in the next cycle
    input  logic                                   step,
    output logic                                   replica
);

  localparam int PTR_W = 14;
  localparam int BUFFER_BITS = 64;
  localparam int HELD_W = $clog2(BUFFER_BITS + 1);

  typedef logic [PTR_W-1:0] ptr_t;

  // Setup pipeline
  logic setup1_valid;
  logic setup2_valid;
  logic [CODE_PHASE_W-1:0] setup1_phase;
  primary_code_t setup1_code;
  ptr_t setup2_reload_a;
  ptr_t setup2_reload_b;
  logic [CHIP_IDX_W-1:0] setup2_chip;
  ptr_t start_a;
  ptr_t start_b;

  // Code NCO
  logic [CODE_RATE_W-1:0] rate;
  logic [CODE_FRAC_W-1:0] frac;
  logic [CODE_FRAC_W-1:0] frac_start;
  logic [CODE_FRAC_W:0] frac_sum;
  logic consume;
  logic chip;
  logic [HELD_W-1:0] held_a;
  logic [HELD_W-1:0] held_b;

  function automatic ptr_t wrap(input int value);
    return ptr_t'((value >= PRIMARY_N) ? value - PRIMARY_N : value);
  endfunction

  // Register the pass code and phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup1_valid <= 1'b0;
      setup2_valid <= 1'b0;
    end else begin
      setup1_valid <= restart;
      setup2_valid <= setup1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      setup1_phase <= restart_phase;
      setup1_code  <= restart_code;
      rate         <= restart_rate;
    end
  end

  // Form epoch pointers p - 1 and p - 1 + w
  always_ff @(posedge clk) begin
    int reload_a;
    reload_a = (setup1_code.p == '0) ? PRIMARY_N - 1 : int'(setup1_code.p) - 1;
    if (setup1_valid) begin
      setup2_reload_a <= ptr_t'(reload_a);
      setup2_reload_b <= wrap(reload_a + int'(setup1_code.w));
      setup2_chip     <= CHIP_IDX_W'(setup1_phase >> 2);
    end
  end

  // Form start pointers at the first chip
  assign start_a = wrap(int'(setup2_chip) + int'(setup2_reload_a));
  assign start_b = wrap(int'(setup2_chip) + int'(setup2_reload_b));

  kg_acq_chip_fetch #(
      .BUFFER_BITS (BUFFER_BITS),
      .REFILL_LEVEL(BUFFER_BITS / 2)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .code_rd      (code_rd),
      .restart      (setup2_valid),
      .restart_chip (setup2_chip),
      .restart_ptr_a(start_a),
      .restart_ptr_b(start_b),
      .reload_ptr_a (setup2_reload_a),
      .reload_ptr_b (setup2_reload_b),
      .consume      (consume),
      .chip         (chip),
      .held_a       (held_a),
      .held_b       (held_b)
  );

  // Start the fraction in the middle of the quarter chip. Started on the edge, a negative code
  // Doppler would drop every chip boundary one sample late and test the next phase down.
  assign frac_start = {setup1_phase[1:0], 1'b1, {(CODE_FRAC_W - 3) {1'b0}}};

  // Advance the code NCO, taking a chip on each carry. The sum for the next step is kept in a
  // register, so the carry that shifts the chip buffers leaves a flop rather than an adder.
  always_ff @(posedge clk) begin
    if (setup1_valid) begin
      frac     <= frac_start;
      frac_sum <= {1'b0, frac_start} + {1'b0, rate};
    end else if (step) begin
      frac     <= frac_sum[CODE_FRAC_W-1:0];
      frac_sum <= {1'b0, frac_sum[CODE_FRAC_W-1:0]} + {1'b0, rate};
    end
  end

  assign consume = step && frac_sum[CODE_FRAC_W];

  // Chip sign times the BOC(1,1) subcarrier
  always_ff @(posedge clk) begin
    if (step) replica <= chip ^ frac[CODE_FRAC_W-1];
  end

  // Report both chip buffers filled
  always_ff @(posedge clk) begin
    if (!rst_n) filled <= 1'b0;
    else if (restart || setup1_valid || setup2_valid) filled <= 1'b0;
    else filled <= (held_a >= HELD_W'(START_LEVEL)) && (held_b >= HELD_W'(START_LEVEL));
  end

endmodule
