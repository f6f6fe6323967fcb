// CORDIC smoke test

if (1) begin : loop_cordic
  bit selected = kg_tb_test_pkg::picked("loop_cordic");

  localparam int IN_W = 32;
  localparam int MAG_W = IN_W + 2;
  localparam int LATENCY = 20;
  localparam int COUNT = 4000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real GAIN = 1.6467602581210656;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic in_valid;
  logic [1:0] in_tag;
  logic signed [IN_W-1:0] in_i;
  logic signed [IN_W-1:0] in_q;
  logic out_valid;
  logic [1:0] out_tag;
  logic [15:0] out_angle;
  logic [MAG_W-1:0] out_mag;
  logic [MAG_W+5:0] out_mag_fine;
  real worst_fine = 0.0;
  real worst_angle = 0.0;

  int passed = 0;
  int failed = 0;
  int results = 0;
  int seed;
  longint cycle = 0;

  typedef struct {
    longint i;
    longint q;
    logic [1:0] tag;
    longint due;
  } request_t;

  request_t pending[$];
  longint enabled_cycles = 0;

  kg_loop_cordic #(
      .IN_W (IN_W),
      .TAG_W(2)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .in_valid    (in_valid),
      .in_tag      (in_tag),
      .in_i        (in_i),
      .in_q        (in_q),
      .out_valid   (out_valid),
      .out_tag     (out_tag),
      .out_angle   (out_angle),
      .out_mag     (out_mag),
      .out_mag_fine(out_mag_fine)
  );

  initial if (selected) forever #1 clk = ~clk;

  // Hash the seed name
  function automatic int hash_name(input string name);
    int value = 5381;
    for (int index = 0; index < name.len(); index++) value = value * 33 + int'(name[index]);
    return value;
  endfunction

  // Bit-exact vectoring model with its own arctangent table
  task automatic exact_model(input longint value_i, input longint value_q, output longint angle, output longint mag,
                             output longint mag_fine);
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint table_value;
    x = value_i <<< 6;
    y = value_q <<< 6;
    z = 0;
    if (value_i < 0) begin
      x = -x;
      y = -y;
      z = 64'd1 << 19;
    end
    for (int stage = 0; stage < 18; stage++) begin
      table_value = longint'($floor($atan(2.0 ** (-stage)) / TWO_PI * 1048576.0 + 0.5));
      if (y >= 0) begin
        x_next = x + (y >>> stage);
        y = y - (x >>> stage);
        z = z + table_value;
      end else begin
        x_next = x - (y >>> stage);
        y = y + (x >>> stage);
        z = z - table_value;
      end
      x = x_next;
    end
    angle = ((z + 8) >>> 4) & 16'hffff;
    mag = x >>> 6;
    mag_fine = x;
  endtask

  // Check one result against floating point
  task automatic check(input request_t request);
    real angle;
    real expected_angle;
    real error;
    real magnitude;
    real expected_mag;
    longint exact_angle;
    longint exact_mag;
    longint exact_fine;
    exact_model(request.i, request.q, exact_angle, exact_mag, exact_fine);
    angle = $atan2(real'(request.q), real'(request.i)) / TWO_PI * 65536.0;
    expected_angle = angle;
    error = real'($signed(out_angle)) - expected_angle;
    while (error > 32768.0) error -= 65536.0;
    while (error < -32768.0) error += 65536.0;
    magnitude = $sqrt(real'(request.i) * real'(request.i) + real'(request.q) * real'(request.q));
    expected_mag = magnitude * GAIN;
    if (out_tag != request.tag) begin
      failed++;
      $error("tag %0d, expected %0d", out_tag, request.tag);
    end else if ((magnitude >= 1024.0 && (error > 4.0 || error < -4.0)) ||
                 (magnitude >= 65536.0 && (error > 1.0 || error < -1.0))) begin
      failed++;
      $error("angle of (%0d, %0d) is %0d, expected %f", request.i, request.q, $signed(out_angle), expected_angle);
    end else if (real'(out_mag) > expected_mag * 1.0001 + 4.0 || real'(out_mag) < expected_mag * 0.9999 - 4.0) begin
      failed++;
      $error("magnitude of (%0d, %0d) is %0d, expected %f", request.i, request.q, out_mag, expected_mag);
    end else if (real'(out_mag_fine) / 64.0 > expected_mag * 1.0001 + 1.0 ||
                 real'(out_mag_fine) / 64.0 < expected_mag * 0.9999 - 1.0) begin
      failed++;
      $error("fine magnitude of (%0d, %0d) is %0d / 64, expected %f", request.i, request.q, out_mag_fine, expected_mag);
    end else if (exact_angle != longint'(out_angle) || exact_mag != longint'(out_mag) ||
                 exact_fine != longint'(out_mag_fine)) begin
      failed++;
      $error("(%0d, %0d) gave angle %0d, magnitude %0d, fine %0d, the exact model %0d, %0d, %0d", request.i, request.q,
             out_angle, out_mag, out_mag_fine, exact_angle, exact_mag, exact_fine);
    end else begin
      passed++;
    end
    if (magnitude >= 65536.0 && (error > worst_angle || -error > worst_angle))
      worst_angle = (error > 0.0) ? error : -error;
    if (magnitude < 1.0e6 && (real'(out_mag_fine) / 64.0 - expected_mag) > worst_fine)
      worst_fine = real'(out_mag_fine) / 64.0 - expected_mag;
    if (magnitude < 1.0e6 && (expected_mag - real'(out_mag_fine) / 64.0) > worst_fine)
      worst_fine = expected_mag - real'(out_mag_fine) / 64.0;
  endtask

  // Compare results in order, in enabled cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && enable) begin
      enabled_cycles <= enabled_cycles + 1;
      if (out_valid) begin
        if (pending.size() == 0) begin
          failed++;
          $error("result without a request");
        end else begin
          if (pending[0].due != enabled_cycles) begin
            failed++;
            $error("result after %0d enabled cycles, expected %0d", enabled_cycles - pending[0].due + LATENCY, LATENCY);
          end
          results++;
          check(pending.pop_front());
        end
      end
      if (in_valid) pending.push_back('{i: in_i, q: in_q, tag: in_tag, due: enabled_cycles + LATENCY});
    end
  end

  initial if (selected) begin
    string seed_name;
    longint value_i;
    longint value_q;
    int scale;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    seed = hash_name(seed_name);
    void'($urandom(seed));
    $display("loop_cordic: seed %s", seed_name);
    enable = 1'b0;
    in_valid = 1'b0;
    in_tag = '0;
    in_i = '0;
    in_q = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int index = 0; index < COUNT; index++) begin
      scale   = $urandom_range(31, 10);
      value_i = longint'($signed($urandom)) >>> (32 - scale);
      value_q = longint'($signed($urandom)) >>> (32 - scale);
      case (index)
        0: begin
          value_i = -64'sd2147483648;
          value_q = -64'sd2147483648;
        end
        1: begin
          value_i = 64'sd2147483647;
          value_q = 0;
        end
        2: begin
          value_i = -64'sd2147483648;
          value_q = 0;
        end
        3: begin
          value_i = 0;
          value_q = -64'sd2147483648;
        end
        4: begin
          value_i = -5000;
          value_q = 1;
        end
        5: begin
          value_i = -5000;
          value_q = -1;
        end
        default: ;
      endcase
      enable   = ($urandom_range(7, 0) != 0);
      in_valid = 1'b1;
      in_tag   = 2'($urandom);
      in_i     = IN_W'(value_i);
      in_q     = IN_W'(value_q);
      @(negedge clk);
      while (!enable) begin
        enable = 1'b1;
        @(negedge clk);
      end
      in_valid = 1'b0;
      if (index % 1000 == 0) $display("loop_cordic: %0d operands sent", index);
    end
    in_valid = 1'b0;
    enable   = 1'b1;
    repeat (LATENCY + 4) @(negedge clk);
    if (pending.size() != 0) begin
      failed++;
      $error("%0d results missing", pending.size());
    end
    $display("loop_cordic: worst fine magnitude error %f below 10^6", worst_fine);
    $display("loop_cordic: worst angle error %f LSB above 2^16", worst_angle);
    if (results != COUNT) begin
      failed++;
      $error("%0d results for %0d operands", results, COUNT);
    end
    $display("loop_cordic: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial if (selected) begin
    #200000;
    $fatal(1, "loop_cordic: watchdog expired");
  end
end
