// Divider smoke test

if (1) begin : loop_divider
  bit selected = kg_tb_test_pkg::picked("loop_divider");

  localparam int WIDTH = 35;
  localparam int LATENCY = 18;
  localparam int COUNT = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic in_valid;
  logic signed [WIDTH-1:0] in_num;
  logic [WIDTH-1:0] in_den;
  logic out_valid;
  logic signed [15:0] out_quotient;

  int passed = 0;
  int failed = 0;
  int results = 0;
  longint enabled_cycles = 0;

  typedef struct {
    longint num;
    longint den;
    longint due;
  } request_t;

  request_t pending[$];

  kg_loop_divider #(
      .NUM_W(WIDTH),
      .DEN_W(WIDTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .in_valid    (in_valid),
      .in_num      (in_num),
      .in_den      (in_den),
      .out_valid   (out_valid),
      .out_quotient(out_quotient)
  );

  initial if (selected) forever #1 clk = ~clk;

  // Hash the seed name
  function automatic int hash_name(input string name);
    int value = 5381;
    for (int index = 0; index < name.len(); index++) value = value * 33 + int'(name[index]);
    return value;
  endfunction

  // Reference quotient by integer division
  function automatic longint expected(input longint num, input longint den);
    longint magnitude;
    longint quotient;
    if (den == 0) return 0;
    magnitude = (num < 0) ? -num : num;
    quotient  = (magnitude * 32768) / den;
    if (quotient > 32767) quotient = 32767;
    return (num < 0) ? -quotient : quotient;
  endfunction

  // Compare results in order, in enabled cycles
  always @(posedge clk) begin
    if (rst_n && enable) begin
      enabled_cycles <= enabled_cycles + 1;
      if (out_valid) begin
        if (pending.size() == 0) begin
          failed++;
          $error("result without a request");
        end else begin
          request_t request;
          request = pending.pop_front();
          results++;
          if (request.due != enabled_cycles) begin
            failed++;
            $error("result latency wrong for %0d / %0d", request.num, request.den);
          end else if (longint'(out_quotient) != expected(request.num, request.den)) begin
            failed++;
            $error("%0d / %0d gave %0d, expected %0d", request.num, request.den, out_quotient, expected(request.num,
                                                                                                        request.den));
          end else begin
            passed++;
          end
        end
      end
      if (in_valid)
        pending.push_back('{num: longint'(in_num), den: longint'(in_den), due: enabled_cycles + LATENCY});
    end
  end

  initial if (selected) begin
    string  seed_name;
    longint den;
    longint num;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    void'($urandom(hash_name(seed_name)));
    $display("loop_divider: seed %s", seed_name);
    enable   = 1'b0;
    in_valid = 1'b0;
    in_num   = '0;
    in_den   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int index = 0; index < COUNT; index++) begin
      den = longint'({$urandom, $urandom}) & ((64'd1 << $urandom_range(34, 1)) - 1);
      num = (den == 0) ? 0 : longint'({$urandom, $urandom}) % (den + 1);
      if (num < 0) num = -num;
      if ($urandom_range(1, 0) != 0) num = -num;
      case (index)
        0: begin
          den = 0;
          num = 0;
        end
        1: begin
          den = 100;
          num = 100;
        end
        2: begin
          den = 100;
          num = -100;
        end
        3: begin
          den = (64'd1 << 34) - 1;
          num = den;
        end
        4: begin
          den = (64'd1 << 34) - 1;
          num = -den;
        end
        5: begin
          den = 3;
          num = 1;
        end
        6: begin
          den = 65536;
          num = -1;
        end
        default: ;
      endcase
      enable   = ($urandom_range(7, 0) != 0);
      in_valid = 1'b1;
      in_num   = WIDTH'(num);
      in_den   = WIDTH'(den);
      @(negedge clk);
      while (!enable) begin
        enable = 1'b1;
        @(negedge clk);
      end
      in_valid = 1'b0;
      if (index % 1000 == 0) $display("loop_divider: %0d operands sent", index);
    end
    enable = 1'b1;
    repeat (LATENCY + 4) @(negedge clk);
    if (pending.size() != 0) begin
      failed++;
      $error("%0d results missing", pending.size());
    end
    if (results != COUNT) begin
      failed++;
      $error("%0d results for %0d operands", results, COUNT);
    end
    $display("loop_divider: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial if (selected) begin
    #200000;
    $fatal(1, "loop_divider: watchdog expired");
  end
end
