// Acquisition back-end testbench

// Testbench models keep state in blocking assignments and mix widths in arithmetic
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_acq_backend;
  import kg_pkg::*;
  import kg_acq_pkg::*;
  import kg_build_pkg::*;

  localparam int H = NUM_HYPOTHESES;
  localparam int MS = ACQ_MS_PER_SNAPSHOT;
  localparam int BINS = ACQ_FINE_BINS;
  localparam int MAX_PASSES = 8;
  localparam int MAX_SIGNALS = 8;
  localparam longint POWER_MAX = 64'hFFFF_FFFF;
  localparam int PSUM_MAX = (1 << (PSUM_W - 1)) - 1;
  localparam int WATCHDOG_CYCLES = 2_500_000;
  localparam int PASS_BUDGET = ACQ_SNAPSHOT_SAMPLES * 9 / 10;
  localparam real PI = 3.14159265358979;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  kg_acq_psum_if psum ();
  kg_stream_if #(.T(acq_pass_t)) passes ();
  kg_stream_if #(.T(acq_peaks_t)) peaks ();
  logic [PSUM_BUFFERS-1:0] buf_free;

  kg_acq_backend u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .psum    (psum.backend),
      .buf_free(buf_free),
      .passes  (passes.sink),
      .peaks   (peaks.source)
  );

  string test_name;
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: [%0d] %s", test_name, cycle, what);
    end
  endfunction

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("%s: watchdog after %0d cycles", test_name, WATCHDOG_CYCLES);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Repeatable noise for both simulators
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int noise_value(int spread);
    int first;
    int second;
    if (spread == 0) return 0;
    first  = int'(next_random() % (2 * spread + 1)) - spread;
    second = int'(next_random() % (2 * spread + 1)) - spread;
    return (first + second) / 2;
  endfunction

  function automatic int unsigned seed_of(string name);
    int unsigned hash = 32'h811C_9DC5;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ int'(name[i])) * 32'h0100_0193;
    return (hash == 0) ? 32'h1234_5678 : hash;
  endfunction

  // Scenario signals
  int signal_count;
  real signal_code[MAX_SIGNALS];
  real signal_hz[MAX_SIGNALS];
  real signal_amplitude[MAX_SIGNALS];
  real signal_carrier[MAX_SIGNALS];
  bit signal_flip[MAX_SIGNALS];
  int noise_spread;
  bit surplus_loud;
  bit repeat_tiles;

  function automatic void add_signal(real code, real hz, real amplitude, bit flip);
    signal_code[signal_count] = code;
    signal_hz[signal_count] = hz;
    signal_amplitude[signal_count] = amplitude;
    signal_carrier[signal_count] = 0.7 * signal_count + 0.3;
    signal_flip[signal_count] = flip;
    signal_count++;
  endfunction

  function automatic real circular_distance(real a, real b);
    real d;
    d = (a > b) ? a - b : b - a;
    while (d >= CODE_PHASES) d -= CODE_PHASES;
    return (d > CODE_PHASES / 2.0) ? CODE_PHASES - d : d;
  endfunction

  function automatic real sinc(real x);
    if (x == 0.0) return 1.0;
    return $sin(PI * x) / (PI * x);
  endfunction

  // Millisecond of the code epoch seen from cell phase q
  function automatic int epoch_sample(int q);
    return (q == 0 || q >= CODE_PHASES) ? 0 : CODE_PHASES - q;
  endfunction

  // Pass list, partials and model expectations
  acq_pass_t pass_list[MAX_PASSES];
  int pass_total;
  int part_re[MAX_PASSES][H][MS];
  int part_im[MAX_PASSES][H][MS];
  longint expect_power[MAX_PASSES][H][BINS];
  longint expect_sum[MAX_PASSES][H][BINS];
  real float_power[MAX_PASSES][H][BINS];
  longint as_is_peak[MAX_PASSES][H];
  longint flipped_peak[MAX_PASSES][H];
  bit pass_final[MAX_PASSES];

  function automatic acq_pass_t make_pass(int block, int coarse, int snapshot, bit first_snapshot,
                                          bit last_snapshot, bit first_tile, bit last_tile,
                                          int shift, int t1, int t2);
    acq_pass_t pass;
    pass = '0;
    pass.snapshot = SNAP_IDX_W'(snapshot);
    pass.block = ACQ_BLOCK_W'(block);
    pass.base_phase = CODE_PHASE_W'(block * H);
    pass.coarse_bin = COARSE_W'(coarse);
    pass.carr_rate = CARR_RATE_W'(coarse * 1_049_600);
    pass.code_rate = CODE_RATE_W'(1 << 30);
    pass.first_snapshot = first_snapshot;
    pass.last_snapshot = last_snapshot;
    pass.first_tile = first_tile;
    pass.last_tile = last_tile;
    pass.power_shift = 5'(shift);
    pass.t1 = ACQ_THRESHOLD_W'(t1);
    pass.t2 = ACQ_THRESHOLD_W'(t2);
    return pass;
  endfunction

  // Generate the partials the array would write
  function automatic void make_partials(int index);
    acq_pass_t pass;
    int block;
    int coarse;
    int snapshot;
    pass = pass_list[index];
    block = int'(pass.block);
    coarse = int'(pass.coarse_bin);
    snapshot = int'(pass.snapshot);
    for (int h = 0; h < H; h++) begin
      int  q;
      real acc_re[MS];
      real acc_im[MS];
      q = block * H + h;
      for (int m = 0; m < MS; m++) begin
        acc_re[m] = noise_value(noise_spread);
        acc_im[m] = noise_value(noise_spread);
      end
      if (surplus_loud && q >= CODE_PHASES) begin
        for (int m = 0; m < MS; m++) begin
          acc_re[m] = PSUM_MAX - 100;
          acc_im[m] = PSUM_MAX - 100;
        end
      end else begin
        for (int s = 0; s < signal_count; s++) begin
          real weight;
          real offset;
          real level;
          int  ke;
          int  me;
          weight = 1.0 - circular_distance(real'(q), signal_code[s]) / 2.0;
          if (weight <= 0.0) continue;
          offset = signal_hz[s] - 1000.0 * coarse;
          level = signal_amplitude[s] * weight * sinc(offset * 1.0e-3);
          ke = epoch_sample(q);
          me = ke / ACQ_SAMPLES_PER_MS;
          for (int m = 0; m < MS; m++) begin
            real angle;
            real sign;
            angle = 2.0 * PI * offset * (m + 0.5) * 1.0e-3 + signal_carrier[s] + 0.9 * snapshot;
            sign  = 1.0;
            if (signal_flip[s] && ke != 0) begin
              if (m > me) sign = -1.0;
              else if (m == me)
                sign = 2.0 * (ke - me * ACQ_SAMPLES_PER_MS) / ACQ_SAMPLES_PER_MS - 1.0;
            end
            acc_re[m] += sign * level * $cos(angle);
            acc_im[m] += sign * level * $sin(angle);
          end
        end
      end
      for (int m = 0; m < MS; m++) begin
        int re;
        int im;
        re = int'(acc_re[m]);
        im = int'(acc_im[m]);
        part_re[index][h][m] = (re > PSUM_MAX) ? PSUM_MAX : (re < -PSUM_MAX) ? -PSUM_MAX : re;
        part_im[index][h][m] = (im > PSUM_MAX) ? PSUM_MAX : (im < -PSUM_MAX) ? -PSUM_MAX : im;
      end
    end
  endfunction

  // Fixed-point 16-point transform as the specification states it
  localparam longint COS_Q14[8] = '{16384, 15137, 11585, 6270, 0, -6270, -11585, -15137};
  localparam longint NEG_SIN_Q14[8] = '{0, -6270, -11585, -15137, -16384, -15137, -11585, -6270};

  function automatic longint round_q14(longint value);
    return (value + 8192) >>> 14;
  endfunction

  function automatic int reverse4(int value);
    return ((value & 1) << 3) | ((value & 2) << 1) | ((value & 4) >> 1) | ((value & 8) >> 3);
  endfunction

  function automatic void model_fft(input longint in_re[BINS], input longint in_im[BINS],
                                    output longint out_re[BINS], output longint out_im[BINS]);
    longint re[BINS];
    longint im[BINS];
    re = in_re;
    im = in_im;
    for (int half = 8; half >= 1; half = half / 2) begin
      for (int group = 0; group < BINS; group += 2 * half) begin
        for (int i = 0; i < half; i++) begin
          longint ar;
          longint ai;
          longint dr;
          longint di;
          int e;
          ar = re[group+i];
          ai = im[group+i];
          dr = ar - re[group+i+half];
          di = ai - im[group+i+half];
          re[group+i] = ar + re[group+i+half];
          im[group+i] = ai + im[group+i+half];
          e = i * (8 / half);
          if (half >= 4) begin
            re[group+i+half] = round_q14(dr * COS_Q14[e] - di * NEG_SIN_Q14[e]);
            im[group+i+half] = round_q14(dr * NEG_SIN_Q14[e] + di * COS_Q14[e]);
          end else if (half == 2 && e == 4) begin
            re[group+i+half] = di;
            im[group+i+half] = -dr;
          end else begin
            re[group+i+half] = dr;
            im[group+i+half] = di;
          end
        end
      end
    end
    for (int i = 0; i < BINS; i++) begin
      out_re[reverse4(i)] = re[i];
      out_im[reverse4(i)] = im[i];
    end
  endfunction

  function automatic longint scaled_power(longint re, longint im, int shift);
    longint value;
    value = (re * re + im * im) >>> shift;
    return (value > POWER_MAX) ? POWER_MAX : value;
  endfunction

  // Power of every bin, fixed point and floating point
  real dft_cos[BINS];
  real dft_sin[BINS];

  initial begin
    for (int n = 0; n < BINS; n++) begin
      dft_cos[n] = $cos(2.0 * PI * n / BINS);
      dft_sin[n] = -$sin(2.0 * PI * n / BINS);
    end
  end

  function automatic void model_powers(int index);
    int shift;
    int block;
    shift = int'(pass_list[index].power_shift);
    block = int'(pass_list[index].block);
    for (int h = 0; h < H; h++) begin
      longint in_re[BINS];
      longint in_im[BINS];
      longint flip_re[BINS];
      longint flip_im[BINS];
      longint x_re[BINS];
      longint x_im[BINS];
      longint y_re[BINS];
      longint y_im[BINS];
      int ke;
      int me;
      // Negate every partial that lies mostly after the epoch
      ke = epoch_sample(block * H + h);
      me = (ke - ACQ_SAMPLES_PER_MS / 2) / ACQ_SAMPLES_PER_MS;
      for (int m = 0; m < BINS; m++) begin
        in_re[m]   = (m < MS) ? part_re[index][h][m] : 0;
        in_im[m]   = (m < MS) ? part_im[index][h][m] : 0;
        flip_re[m] = (ke >= ACQ_SAMPLES_PER_MS / 2 && m > me) ? -in_re[m] : in_re[m];
        flip_im[m] = (ke >= ACQ_SAMPLES_PER_MS / 2 && m > me) ? -in_im[m] : in_im[m];
      end
      model_fft(in_re, in_im, x_re, x_im);
      model_fft(flip_re, flip_im, y_re, y_im);
      as_is_peak[index][h]   = 0;
      flipped_peak[index][h] = 0;
      for (int b = 0; b < BINS; b++) begin
        longint px;
        longint py;
        real fx_re;
        real fx_im;
        real fy_re;
        real fy_im;
        px = scaled_power(x_re[b], x_im[b], shift);
        py = scaled_power(y_re[b], y_im[b], shift);
        expect_power[index][h][b] = (px > py) ? px : py;
        if (px > as_is_peak[index][h]) as_is_peak[index][h] = px;
        if (py > flipped_peak[index][h]) flipped_peak[index][h] = py;
        fx_re = 0.0;
        fx_im = 0.0;
        fy_re = 0.0;
        fy_im = 0.0;
        for (int m = 0; m < MS; m++) begin
          real c;
          real s;
          c = dft_cos[(b*m)%BINS];
          s = dft_sin[(b*m)%BINS];
          fx_re += in_re[m] * c - in_im[m] * s;
          fx_im += in_re[m] * s + in_im[m] * c;
          fy_re += flip_re[m] * c - flip_im[m] * s;
          fy_im += flip_re[m] * s + flip_im[m] * c;
        end
        float_power[index][h][b] = ((fx_re * fx_re + fx_im * fx_im) > (fy_re * fy_re + fy_im * fy_im)) ?
            (fx_re * fx_re + fx_im * fx_im) : (fy_re * fy_re + fy_im * fy_im);
      end
    end
  endfunction

  // Tracker model
  typedef struct {
    longint power;
    int phase;
    int tile;
    int doppler;
    bit edge_bin;
    longint lower;
    longint upper;
  } model_entry_t;

  model_entry_t model_list[$];
  longint noise_total;
  longint noise_terms;
  longint tile_sum[H][BINS];
  longint edge_column[int][H];

  function automatic bit beats(model_entry_t a, model_entry_t b);
    return a.power > b.power || (a.power == b.power && a.tile > b.tile);
  endfunction

  function automatic bit doppler_close(int gap);
    if (gap < 0) gap = -gap;
    return gap <= 2 || (gap >= 14 && gap <= 18);
  endfunction

  // Edge-bin labels stand for 16k-8 and 16k+8 alike
  function automatic bit is_near(model_entry_t a, model_entry_t b);
    int code_gap;
    bit close;
    code_gap = (a.phase > b.phase) ? a.phase - b.phase : b.phase - a.phase;
    if (code_gap > CODE_PHASES / 2) code_gap = CODE_PHASES - code_gap;
    close = 1'b0;
    for (int a_side = 0; a_side <= (a.edge_bin ? 1 : 0); a_side++) begin
      for (int b_side = 0; b_side <= (b.edge_bin ? 1 : 0); b_side++) begin
        if (doppler_close((a.doppler + 16 * a_side) - (b.doppler + 16 * b_side))) close = 1'b1;
      end
    end
    return code_gap <= 4 && close;
  endfunction

  function automatic void place(model_entry_t c);
    int at;
    at = model_list.size();
    for (int i = model_list.size() - 1; i >= 0; i--) begin
      if (beats(c, model_list[i])) at = i;
    end
    model_list.insert(at, c);
    if (model_list.size() > ACQ_NUM_PEAKS) model_list.delete(ACQ_NUM_PEAKS);
  endfunction

  function automatic void model_offer(longint power, int q, int tile, int fine, longint lower);
    model_entry_t c;
    if (q >= CODE_PHASES) return;
    noise_total += power;
    noise_terms++;
    c.power = power;
    c.phase = q;
    c.tile = tile;
    c.doppler = 16 * tile + fine;
    c.edge_bin = fine == -8;
    c.lower = lower;
    c.upper = 0;
    foreach (model_list[i]) begin
      if (model_list[i].edge_bin && c.edge_bin && model_list[i].phase == q &&
          model_list[i].tile == tile - 1) begin
        model_list[i].upper = power;
      end
    end
    for (int i = 0; i < model_list.size(); i++) begin
      if (is_near(c, model_list[i]) && !beats(c, model_list[i])) return;
    end
    for (int i = model_list.size() - 1; i >= 0; i--) begin
      if (is_near(c, model_list[i])) model_list.delete(i);
    end
    place(c);
  endfunction

  localparam int BIN_ORDER[BINS] = '{0, 8, 4, 12, 2, 10, 6, 14, 1, 9, 5, 13, 3, 11, 7, 15};

  // Sum a pass into the tile and offer final sums in stream order
  function automatic void model_pass(int index);
    acq_pass_t pass;
    int block;
    int tile;
    int key;
    bit has_lower;
    pass  = pass_list[index];
    block = int'(pass.block);
    tile  = int'(pass.coarse_bin);
    if (pass.first_tile && pass.first_snapshot) begin
      model_list.delete();
      noise_total = 0;
      noise_terms = 0;
      edge_column.delete();
    end
    for (int h = 0; h < H; h++) begin
      for (int b = 0; b < BINS; b++) begin
        longint total;
        total = pass.first_snapshot ? 0 : tile_sum[h][b];
        total += expect_power[index][h][b];
        tile_sum[h][b] = (total > POWER_MAX) ? POWER_MAX : total;
      end
    end
    pass_final[index] = pass.last_snapshot;
    if (!pass.last_snapshot) return;
    key = block * 16 + tile - 1 + 8;
    has_lower = edge_column.exists(key);
    for (int h = 0; h < H; h++) begin
      for (int i = 0; i < BINS; i++) begin
        int b;
        b = BIN_ORDER[i];
        expect_sum[index][h][b] = tile_sum[h][b];
        model_offer(tile_sum[h][b], block * H + h, tile, (b < 8) ? b : b - 16,
                    (b == 8 && has_lower) ? edge_column[key][h] : 0);
      end
    end
    key = block * 16 + tile + 8;
    for (int h = 0; h < H; h++) edge_column[key][h] = tile_sum[h][8];
  endfunction

  acq_peaks_t expected_results[$];

  function automatic void model_result(int t1, int t2);
    acq_peaks_t result;
    longint mean;
    longint peak1;
    longint peak2;
    result = '0;
    mean   = (noise_terms == 0) ? 0 : noise_total / noise_terms;
    foreach (model_list[i]) begin
      int doppler;
      doppler = model_list[i].doppler;
      if (model_list[i].edge_bin) begin
        doppler = 16 * model_list[i].tile + ((model_list[i].upper > model_list[i].lower) ? 8 : -8);
      end
      result.peaks[i].power = ACQ_POWER_W'(model_list[i].power);
      result.peaks[i].code_phase = CODE_PHASE_W'(model_list[i].phase);
      result.peaks[i].doppler = doppler_t'(doppler);
    end
    peak1 = (model_list.size() > 0) ? model_list[0].power : 0;
    peak2 = (model_list.size() > 1) ? model_list[1].power : 0;
    result.noise_mean = ACQ_POWER_W'(mean);
    result.pass = (peak1 * 256 >= longint'(t1) * mean) && (peak1 * 256 >= longint'(t2) * peak2);
    expected_results.push_back(result);
  endfunction

  function automatic string peak_text(acq_peaks_t result);
    string text;
    text = $sformatf("pass %0d mean %0d", result.pass, result.noise_mean);
    for (int i = 0; i < ACQ_NUM_PEAKS; i++) begin
      acq_peak_t peak;
      int doppler;
      peak = result.peaks[i];
      doppler = int'(peak.doppler);
      text = {text, $sformatf(" [%0d q %0d d %0d]", peak.power, peak.code_phase, doppler)};
    end
    return text;
  endfunction

  // Build one job of passes and its expected result
  function automatic void plan_job(int first_block, int blocks, int tiles, int snapshots, int shift,
                                   int t1, int t2);
    int first_coarse;
    first_coarse = -(tiles / 2);
    for (int block_step = 0; block_step < blocks; block_step++) begin
      for (int tile_step = 0; tile_step < tiles; tile_step++) begin
        for (int s = 0; s < snapshots; s++) begin
          int index;
          index = pass_total;
          pass_list[index] = make_pass(
              (first_block + block_step) % ACQ_BLOCKS,
              first_coarse + tile_step,
              s,
              s == 0,
              s == snapshots - 1,
              block_step == 0 && tile_step == 0 && s == 0,
              block_step == blocks - 1 && tile_step == tiles - 1,
              shift,
              t1,
              t2
          );
          make_partials(index);
          if (repeat_tiles && tile_step > 0) begin
            part_re[index] = part_re[index-snapshots];
            part_im[index] = part_im[index-snapshots];
          end
          model_powers(index);
          model_pass(index);
          pass_total++;
        end
      end
    end
    model_result(t1, t2);
    $display("%s: planned %0d passes, model %s", test_name, pass_total, peak_text(
             expected_results[$]));
  endfunction

  // Array side: write partials into a free buffer, then queue the pass
  acq_pass_t push_queue[$];
  int buffer_of[MAX_PASSES];
  longint write_start[MAX_PASSES];

  bit driver_stop;
  int first_checked;

  task automatic write_partials(int index, int buffer);
    write_start[index] = cycle;
    for (int m = 0; m < MS; m++) begin
      for (int h = 0; h < H; h++) begin
        @(negedge clk);
        if (driver_stop) return;
        psum.valid = 1'b1;
        psum.buffer = 1'(buffer);
        psum.ms = ACQ_MS_W'(m);
        psum.hyp = HYP_W'(h);
        psum.data.i = PSUM_W'(part_re[index][h][m]);
        psum.data.q = PSUM_W'(part_im[index][h][m]);
      end
    end
    @(negedge clk);
    psum.valid = 1'b0;
  endtask

  task automatic drive_passes();
    for (int index = first_checked; index < pass_total; index++) begin
      int buffer;
      while (buf_free == '0) @(negedge clk);
      if (driver_stop) return;
      buffer = buf_free[0] ? 0 : 1;
      buffer_of[index] = buffer;
      write_partials(index, buffer);
      if (driver_stop) return;
      pass_list[index].psum_buffer = 1'(buffer);
      push_queue.push_back(pass_list[index]);
    end
  endtask

  // Offer queued passes on the stream
  int accepted;
  int pass_stalls;
  longint accept_cycle[MAX_PASSES];

  initial begin
    passes.valid = 1'b0;
    passes.data  = '0;
    forever begin
      @(negedge clk);
      if (push_queue.size() != 0) begin
        passes.valid = 1'b1;
        passes.data  = push_queue[0];
        if (passes.ready) begin
          @(posedge clk);
          accept_cycle[accepted] = cycle;
          $display("%s: pass %0d accepted at cycle %0d", test_name, accepted, cycle);
          accepted++;
          void'(push_queue.pop_front());
          #1;
          passes.valid = 1'b0;
        end else begin
          pass_stalls++;
        end
      end else begin
        passes.valid = 1'b0;
      end
    end
  end

  // Take results, with a stall when asked
  acq_peaks_t received[$];
  int result_stall;
  bit result_held;
  acq_peaks_t held_result;
  int held_errors;

  initial begin
    peaks.ready = 1'b0;
    forever begin
      @(negedge clk);
      if (peaks.valid && result_stall > 0) begin
        if (result_held && peaks.data != held_result) held_errors++;
        held_result = peaks.data;
        result_held = 1'b1;
        result_stall--;
        peaks.ready = 1'b0;
      end else begin
        peaks.ready = 1'b1;
        if (peaks.valid) begin
          if (result_held && peaks.data != held_result) held_errors++;
          $display("%s: result taken at cycle %0d, %0d cycles after the last pass", test_name,
                   cycle, cycle - accept_cycle[accepted-1]);
          received.push_back(peaks.data);
          result_held = 1'b0;
        end
      end
    end
  end

  // Compare every bin power and final sum with the model
  int powers_seen;
  int power_errors;
  int float_errors;
  int sums_seen;
  int sum_errors;
  int order_errors;
  int candidate_slot;

  always @(negedge clk) begin
    if (rst_n && u_dut.power_valid && u_dut.power_flip) begin
      int index;
      int hyp;
      int bin;
      longint value;
      real reference;
      real tolerance;
      int shift;
      index = accepted - 1;
      hyp   = int'(u_dut.power_hyp);
      bin   = int'(u_dut.power_bin);
      value = longint'(u_dut.power_value);
      shift = int'(pass_list[index].power_shift);
      powers_seen++;
      if (value != expect_power[index][hyp][bin]) begin
        power_errors++;
        if (power_errors <= 5) begin
          $display("%s: pass %0d hyp %0d bin %0d power %0d, model %0d", test_name, index, hyp, bin,
                   value, expect_power[index][hyp][bin]);
        end
      end
      reference = float_power[index][hyp][bin];
      tolerance = 4.0e-4 * reference + 80.0 * $sqrt(reference) + 800.0;
      if (value < POWER_MAX) begin
        real gap;
        gap = real'(value) * (2.0 ** shift) - reference;
        if (gap < 0.0) gap = -gap;
        if (gap > tolerance + (2.0 ** shift)) begin
          float_errors++;
          if (float_errors <= 5) begin
            $display("%s: pass %0d hyp %0d bin %0d power %0d, exact DFT %f", test_name, index, hyp,
                     bin, value, reference / (2.0 ** shift));
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      candidate_slot = 0;
    end else if (u_dut.cand_valid) begin
      int index;
      int hyp;
      int bin;
      index = accepted - 1;
      hyp   = int'(u_dut.cand_hyp);
      bin   = int'(u_dut.cand_bin);
      sums_seen++;
      if (bin != BIN_ORDER[candidate_slot]) order_errors++;
      candidate_slot = (candidate_slot + 1) % BINS;
      if (!pass_final[index] || longint'(u_dut.cand_sum) != expect_sum[index][hyp][bin]) begin
        sum_errors++;
        if (sum_errors <= 5) begin
          $display("%s: pass %0d hyp %0d bin %0d sum %0d, model %0d", test_name, index, hyp, bin,
                   u_dut.cand_sum, expect_sum[index][hyp][bin]);
        end
      end
    end
  end

  // Time from acceptance to buffer release
  logic [PSUM_BUFFERS-1:0] free_before;
  longint release_cycle[MAX_PASSES];
  int releases;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int buffer = 0; buffer < PSUM_BUFFERS; buffer++) begin
        if (buf_free[buffer] && !free_before[buffer] && accepted > 0) begin
          release_cycle[accepted-1] = cycle;
          $display("%s: buffer %0d released at cycle %0d", test_name, buffer, cycle);
          releases++;
        end
      end
    end
    free_before = buf_free;
  end

  // Run the planned job and compare the result
  task automatic run_job();
    fork
      drive_passes();
    join_none
    while (!(received.size() == expected_results.size())) @(negedge clk);
    repeat (10) @(negedge clk);
  endtask


  task automatic check_streams();
    int expected_powers;
    int expected_sums;
    expected_powers = (pass_total - first_checked) * H * BINS;
    expected_sums   = 0;
    for (int index = first_checked; index < pass_total; index++) begin
      if (pass_final[index]) expected_sums += H * BINS;
    end
    $display("%s: %0d bin powers, %0d final sums seen", test_name, powers_seen, sums_seen);
    check(powers_seen == expected_powers, $sformatf(
          "%0d bin powers seen, %0d expected", powers_seen, expected_powers));
    check(power_errors == 0, $sformatf("%0d bin powers differ from the model", power_errors));
    check(float_errors == 0, $sformatf(
          "%0d bin powers outside the exact DFT tolerance", float_errors));
    check(sums_seen == expected_sums, $sformatf(
          "%0d final sums seen, %0d expected", sums_seen, expected_sums));
    check(sum_errors == 0, $sformatf("%0d final sums differ from the model", sum_errors));
    check(order_errors == 0, $sformatf("%0d final sums out of bin order", order_errors));
    check(held_errors == 0, "peaks held stable while stalled");
    for (int index = first_checked; index < pass_total; index++) begin
      check(
          release_cycle[index] > accept_cycle[index] &&
                release_cycle[index] - accept_cycle[index] <= PASS_BUDGET,
          $sformatf(
          "pass %0d released its buffer %0d cycles after acceptance",
          index,
          release_cycle[index] - accept_cycle[index]
          ));
    end
    check(received.size() == expected_results.size(), $sformatf(
          "%0d results, %0d expected", received.size(), expected_results.size()));
    foreach (received[i]) begin
      $display("%s: result %0d %s", test_name, i, peak_text(received[i]));
      check(received[i] == expected_results[i], $sformatf(
            "result %0d differs from model %s", i, peak_text(expected_results[i])));
    end
  endtask

  function automatic int code_gap(int a, int b);
    int gap;
    gap = (a > b) ? a - b : b - a;
    return (gap > CODE_PHASES / 2) ? CODE_PHASES - gap : gap;
  endfunction

  function automatic int doppler_of(int slot);
    acq_peak_t peak;
    peak = received[0].peaks[slot];
    return int'(peak.doppler);
  endfunction

  function automatic int phase_of(int slot);
    return int'(received[0].peaks[slot].code_phase);
  endfunction

  // Count other entries that the merge rule would have joined to an entry
  function automatic int merged_misses(int slot);
    int count;
    count = 0;
    for (int other = 0; other < ACQ_NUM_PEAKS; other++) begin
      if (other != slot && received[0].peaks[other].power != 0 && code_gap(
              phase_of(other), phase_of(slot)
          ) <= 4 && doppler_close(
              doppler_of(other) - doppler_of(slot)
          )) begin
        count++;
      end
    end
    return count;
  endfunction

  // Tests
  task automatic test_plain();
    int q;
    q = 3 * H + 100;
    noise_spread = 600;
    add_signal(q, 187.5, 2500.0, 1'b0);
    plan_job(3, 1, 1, 1, 2, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    check(phase_of(0) == q && doppler_of(0) == 3, "peak at its code phase and fine bin 3");
    check(received[0].pass, "ratio tests pass");
  endtask

  task automatic test_flip();
    int q;
    int h;
    q = CODE_PHASES - 9 * ACQ_SAMPLES_PER_MS / 2;
    h = q % H;
    noise_spread = 300;
    add_signal(q, 250.0, 2500.0, 1'b1);
    plan_job(q / H, 1, 1, 1, 2, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    $display("%s: cell %0d best as-is %0d, best flipped %0d", test_name, q, as_is_peak[0][h],
             flipped_peak[0][h]);
    check(flipped_peak[0][h] * 4 > as_is_peak[0][h] * 5, "flipped run is the stronger one");
    check(received[0].peaks[0].power == ACQ_POWER_W'(flipped_peak[0][h]),
          "peak power comes from the flipped run");
    check(phase_of(0) == q && doppler_of(0) == 4, "peak at its code phase and fine bin 4");
    check(merged_misses(0) == 0, "peak is not split");
  endtask

  // Noise-free, the runner-up is 16 times weaker, or as strong as the peak if partial 4 keeps its sign
  task automatic test_flip_early();
    int q;
    int h;
    q = CODE_PHASES - (4 * ACQ_SAMPLES_PER_MS + 61);
    h = q % H;
    noise_spread = 300;
    add_signal(q, 3.5 * 62.5, 2500.0, 1'b1);
    plan_job(q / H, 1, 1, 1, 2, 8 * 256, 4 * 256);
    run_job();
    check_streams();
    $display("%s: cell %0d best as-is %0d, best flipped %0d, runner-up %0d", test_name, q,
             as_is_peak[0][h], flipped_peak[0][h], received[0].peaks[1].power);
    check(received[0].peaks[0].power == ACQ_POWER_W'(flipped_peak[0][h]),
          "peak power comes from the flipped run");
    check(phase_of(0) == q && (doppler_of(0) == 3 || doppler_of(0) == 4),
          "peak at its code phase in fine bin 3 or 4");
    check(received[0].peaks[0].power >= 8 * received[0].peaks[1].power,
          "runner-up at least 8 times weaker");
    check(received[0].pass, "ratio tests pass with t2 of 4");
  endtask

  task automatic test_offset();
    int q;
    q = 10 * H + 7;
    noise_spread = 100;
    add_signal(q, 5 * 62.5 + 30.0, 3000.0, 1'b0);
    plan_job(10, 1, 1, 1, 2, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    check(phase_of(0) == q && doppler_of(0) == 5, "peak in the nearest fine bin 5");
    check(merged_misses(0) == 0, "neighbour bins merged into the peak");
  endtask

  task automatic test_edge();
    int upper_q;
    int lower_q;
    upper_q = 6 * H + H / 5;
    lower_q = 6 * H + H * 7 / 10;
    noise_spread = 300;
    add_signal(upper_q, 500.0, 2500.0, 1'b0);
    add_signal(lower_q, -500.0, 2000.0, 1'b0);
    plan_job(6, 1, 3, 1, 3, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    check(phase_of(0) == upper_q && doppler_of(0) == 8, "upper edge reported at +8 fine bins");
    check(phase_of(1) == lower_q && doppler_of(1) == -8, "lower edge reported at -8 fine bins");
    check(merged_misses(0) == 0, "upper edge seen in two tiles merged");
    check(merged_misses(1) == 0, "lower edge seen in two tiles merged");
  endtask

  task automatic test_wrap();
    int found;
    noise_spread = 300;
    add_signal(20.0, 125.0, 2500.0, 1'b0);
    add_signal(CODE_PHASES - 0.5, -250.0, 2200.0, 1'b0);
    plan_job(ACQ_BLOCKS - 1, 2, 1, 1, 2, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    found = 0;
    for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin
      if (phase_of(slot) == 20 && doppler_of(slot) == 2) found++;
    end
    check(found == 1, "peak at code phase 20");
    found = 0;
    for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin
      if (code_gap(phase_of(slot), CODE_PHASES - 1) <= 2 && doppler_of(slot) == -4) begin
        found++;
        check(merged_misses(slot) == 0, "peak across 40,919 and 0 kept once");
      end
    end
    check(found == 1, "wrapped peak at fine bin -4");
  endtask

  task automatic test_surplus();
    int q;
    q = (ACQ_BLOCKS - 1) * H + (CODE_PHASES - (ACQ_BLOCKS - 1) * H) / 2;
    noise_spread = 300;
    surplus_loud = 1'b1;
    add_signal(q, -125.0, 2000.0, 1'b0);
    plan_job(ACQ_BLOCKS - 1, 1, 1, 2, 4, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    for (int slot = 0; slot < ACQ_NUM_PEAKS; slot++) begin
      check(phase_of(slot) < CODE_PHASES, $sformatf("entry %0d is not a surplus cell", slot));
    end
    check(phase_of(0) == q && doppler_of(0) == -2, "real peak found beside the surplus cells");
    check(received[0].pass, "ratio tests pass");
  endtask

  task automatic test_four();
    int base;
    base = 12 * H;
    noise_spread = 300;
    add_signal(base + H / 10, 2 * 62.5, 3000.0, 1'b0);
    add_signal(base + H * 3 / 10, -5 * 62.5, 2400.0, 1'b0);
    add_signal(base + H * 6 / 10, 6 * 62.5, 2000.0, 1'b0);
    add_signal(base + H * 8 / 10, 0.0, 1200.0, 1'b0);
    add_signal(base + H / 10 + 3, 3 * 62.5, 1200.0, 1'b0);
    plan_job(12, 1, 1, 2, 4, 8 * 256, 1 * 256);
    run_job();
    check_streams();
    check(phase_of(0) == base + H / 10 && doppler_of(0) == 2, "strongest peak first");
    check(phase_of(1) == base + H * 3 / 10 && doppler_of(1) == -5, "second peak");
    check(phase_of(2) == base + H * 6 / 10 && doppler_of(2) == 6, "third peak");
    check(phase_of(3) == base + H * 8 / 10 && doppler_of(3) == 0, "fourth peak");
    check(merged_misses(0) == 0, "close fifth signal merged into the first");
  endtask

  task automatic test_absent();
    noise_spread = 600;
    plan_job(7, 1, 2, 1, 2, 20 * 256, 384);
    run_job();
    check_streams();
    check(!received[0].pass, "noise alone fails the ratio tests");
    check(received[0].noise_mean != 0, "noise mean measured");
  endtask

  task automatic test_tie();
    int q;
    q = 9 * H + H * 3 / 10;
    noise_spread = 300;
    repeat_tiles = 1'b1;
    add_signal(q, -1000.0 + 3 * 62.5, 2500.0, 1'b0);
    plan_job(9, 1, 2, 1, 2, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    check(phase_of(0) == q && doppler_of(0) == 3,
          "equal alias powers keep the higher tile's label");
    check(merged_misses(0) == 0, "aliases of equal power merged");
  endtask

  task automatic test_buffers();
    noise_spread = 300;
    add_signal(2 * H + 40, -187.5, 1500.0, 1'b0);
    plan_job(2, 1, 1, 3, 4, 8 * 256, 2 * 256);
    result_stall = 200;
    check(buf_free == 2'b11, "both buffers free after reset");
    fork
      drive_passes();
    join_none

    // First write takes buffer 0
    while (!(psum.valid)) @(negedge clk);
    repeat (2) @(negedge clk);
    check(buf_free == 2'b10, "buffer 0 taken by its first write");

    // Second pass fills buffer 1 while the first is read
    while (!(accepted == 1)) @(negedge clk);
    while (!(write_start[1] != 0)) @(negedge clk);
    check(buffer_of[1] == 1, "second pass written into buffer 1");
    repeat (2) @(negedge clk);
    check(buf_free == 2'b00, "both buffers held with two passes queued");
    while (!(push_queue.size() == 1 && !psum.valid)) @(negedge clk);
    repeat (2) @(negedge clk);
    check(!passes.ready && passes.valid, "second pass waits while the first is processed");

    // Third pass waits for buffer 0
    while (!(write_start[2] != 0)) @(negedge clk);
    check(buffer_of[2] == 0, "third pass reuses buffer 0");
    check(write_start[2] >= release_cycle[0], "buffer 0 reused only after its release");
    check(release_cycle[0] - accept_cycle[0] >= 32 * H, $sformatf(
          "buffer 0 released %0d cycles after acceptance, all rows read",
          release_cycle[0] - accept_cycle[0]
          ));
    while (!(received.size() == expected_results.size())) @(negedge clk);
    repeat (10) @(negedge clk);
    check(pass_stalls > 0, $sformatf("pass stream stalled %0d cycles", pass_stalls));
    check_streams();
    check(phase_of(0) == 2 * H + 40 && doppler_of(0) == -3, "peak over three snapshots");
  endtask

  task automatic test_reset();
    int q;
    noise_spread = 300;
    add_signal(4 * H + 77, 62.5, 2000.0, 1'b0);
    plan_job(4, 1, 1, 2, 3, 8 * 256, 2 * 256);
    fork
      drive_passes();
    join_none

    // Reset while the FFT runs and the array writes
    while (accepted < 1) @(negedge clk);
    repeat (5 * H) @(negedge clk);
    check(psum.valid && u_dut.feed_active, "reset lands in mid-traffic");
    driver_stop = 1'b1;
    rst_n = 1'b0;
    psum.valid = 1'b0;
    push_queue.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    driver_stop = 1'b0;
    #1;
    check(passes.ready, "pass stream ready in the first cycle after reset");
    check(buf_free == 2'b11, "both buffers free after reset");
    check(!peaks.valid, "no result after reset");
    $display("%s: reset done at cycle %0d", test_name, cycle);

    // A new job starts at once and must be whole
    expected_results.delete();
    first_checked = pass_total;
    accepted = pass_total;
    powers_seen = 0;
    sums_seen = 0;
    signal_count = 0;
    q = 5 * H + H * 9 / 10;
    add_signal(q, -62.5 * 7, 2500.0, 1'b0);
    plan_job(5, 1, 2, 1, 3, 8 * 256, 2 * 256);
    run_job();
    check_streams();
    check(phase_of(0) == q && doppler_of(0) == -7, "peak of the job after reset");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "acq_backend_plain";
    begin
      string seed_name;
      if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "amber";
      rng_state = seed_of({test_name, seed_name});
      $display("%s: build %s, %0d hypotheses, seed %s", test_name, BUILD_NAME, H, seed_name);
    end

    psum.valid = 1'b0;
    psum.buffer = 1'b0;
    psum.ms = '0;
    psum.hyp = '0;
    psum.data = '0;
    free_before = '1;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "acq_backend_plain": test_plain();
      "acq_backend_flip": test_flip();
      "acq_backend_flip_early": test_flip_early();
      "acq_backend_offset": test_offset();
      "acq_backend_edge": test_edge();
      "acq_backend_wrap": test_wrap();
      "acq_backend_surplus": test_surplus();
      "acq_backend_four": test_four();
      "acq_backend_absent": test_absent();
      "acq_backend_buffers": test_buffers();
      "acq_backend_reset": test_reset();
      "acq_backend_tie": test_tie();
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
