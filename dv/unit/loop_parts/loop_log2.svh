// Logarithm table smoke test

if (1) begin : loop_log2
  bit selected = kg_tb_test_pkg::picked("loop_log2");

  localparam int IN_W = 36;
  localparam int COUNT = 5000;

  logic [IN_W-1:0] value;
  logic [15:0] log2_value;
  int passed = 0;
  int failed = 0;

  kg_loop_log2 #(
      .IN_W(IN_W)
  ) dut (
      .value     (value),
      .log2_value(log2_value)
  );

  // Hash the seed name
  function automatic int hash_name(input string name);
    int hash = 5381;
    for (int index = 0; index < name.len(); index++) hash = hash * 33 + int'(name[index]);
    return hash;
  endfunction

  // Leading one, six bits below it and the rounded table value
  function automatic int expected(input longint x);
    int exponent;
    longint fraction;
    if (x == 0) return 0;
    exponent = 0;
    while ((x >> (exponent + 1)) != 0) exponent++;
    fraction = ((x << 6) >> exponent) & 63;
    return exponent * 1024 + int'($floor(1024.0 * $ln(1.0 + real'(fraction) / 64.0) / $ln(2.0) + 0.5));
  endfunction

  initial if (selected) begin
    string  seed_name;
    longint x;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
    void'($urandom(hash_name(seed_name)));
    $display("loop_log2: seed %s", seed_name);
    for (int index = 0; index < COUNT; index++) begin
      if (index < 64) begin
        x = longint'(index);
      end else if (index < 64 + IN_W) begin
        x = 64'd1 << (index - 64);
      end else begin
        x = longint'({$urandom, $urandom}) & ((64'd1 << $urandom_range(IN_W, 1)) - 1);
      end
      value = IN_W'(x);
      #1;
      if (int'(log2_value) != expected(x)) begin
        failed++;
        $error("log2q(%0d) is %0d, expected %0d", x, log2_value, expected(x));
      end else begin
        passed++;
      end
      if (index % 1000 == 0) $display("loop_log2: %0d values checked", index);
    end
    $display("loop_log2: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial if (selected) begin
    #100000;
    $fatal(1, "loop_log2: watchdog expired");
  end
end
