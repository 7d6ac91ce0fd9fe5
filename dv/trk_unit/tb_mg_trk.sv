// mg_trk unit testbench

`timescale 1ns / 1ps

module tb_mg_trk;
  import mg_pkg::*;

  localparam int MAX_SAMPLES = 200000;
  localparam int MAX_SYMBOLS = 80000;
  localparam real PI = 3.14159265358979;

  logic clk;
  logic rst_n;
  mg_phy_cfg_t rx_phy;
  mg_trk_cfg_t cfg;
  logic start;
  logic mf_valid;
  mg_cplx_t mf_sample;
  logic sym_valid;
  mg_cplx_t sym;
  logic lock;
  logic loss;
  logic slip;
  logic freq_valid;
  logic signed [NCO_W-1:0] freq_adj;
  mg_trk_snap_t snap;
  logic load_valid;
  mg_carrier_load_t load_rec;
  logic searching;
  logic held;

  mg_trk dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rx_phy_i    (rx_phy),
      .cfg_i       (cfg),
      .start_i     (start),
      .load_valid_i(load_valid),
      .load_i      (load_rec),
      .searching_i (searching),
      .held_o      (held),
      .mf_valid_i  (mf_valid),
      .mf_sample_i (mf_sample),
      .sym_valid_o (sym_valid),
      .sym_o       (sym),
      .lock_o      (lock),
      .loss_o      (loss),
      .slip_o      (slip),
      .freq_valid_o(freq_valid),
      .freq_adj_o  (freq_adj),
      .snap_o      (snap)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Stimulus and expected symbols
  int sample_re[MAX_SAMPLES];
  int sample_im[MAX_SAMPLES];
  int sent[MAX_SYMBOLS];
  int num_samples;
  int num_symbols;
  string dir;
  int gap;
  int burst;
  int bpsk;
  int rate_div;
  int use_nco;

  // Observed
  int out_re[MAX_SYMBOLS];
  int out_im[MAX_SYMBOLS];
  int out_count;
  int lock_symbol;
  int loss_symbol;
  int slip_count;
  int first_slip;
  longint nco_sum;
  int offloads;
  real nco_phase;
  int errors;
  int report_every = 2000;

  // Carrier loads sent as mg_dmp would, after every start
  int load_at;
  real load_freq;
  real load_phase;
  int load_refine;
  int search_at;
  int since_start;
  int start_symbol;
  bit load_sent;
  bit held_at[MAX_SYMBOLS];
  int lock_at_start;
  int load_rotation;

  // Idle blocks: the testbench finds a block and loads the loop as mg_dmp would
  int align_at;
  int block_delay;
  real load_error;
  real phase_error;
  int refined_symbol;
  int refined_freq;
  real freq_in_run;

  // Report when the second estimate is taken, one symbol late or not
  always @(posedge clk) begin
    if (rst_n && dut.u_carrier.refine_apply) begin
      $display("[%0t] second estimate taken after symbol %0d, %0s", $time,
               since_start - 1, dut.u_carrier.extra_q ? "one symbol late" : "in time");
    end
  end

  // Lock detector model, one step per output symbol
  int lock_model;
  int window_len;
  int window_count;
  int window_good;
  bit model_lock;
  bit model_bad_window;
  int model_losses;
  int loss_count;

  task automatic fail(string msg);
    $error("ERROR: %s", msg);
    errors++;
  endtask

  // Count a symbol as good when its phase error is within half a decision sector
  function automatic bit symbol_good(int re, int im);
    int error;
    if (bpsk != 0) return ((im < 0) ? -im : im) <= ((re < 0) ? -re : re);
    error = ((re >= 0) ? im : -im) - ((im >= 0) ? re : -re);
    if (error < 0) error = -error;
    return error <= (((re < 0) ? -re : re) + ((im < 0) ? -im : im)) * 53 / 128;
  endfunction

  function automatic void clear_lock_model();
    window_count = 0;
    window_good = 0;
    model_lock = 1'b0;
    model_bad_window = 1'b0;
  endfunction

  // Check the lock level held since the last symbol, then add this symbol
  task automatic step_lock_model(int re, int im);
    if (lock !== model_lock) begin
      fail($sformatf(
           "symbol %0d: lock %0b, expected %0b after %0d good of %0d in this window",
           out_count,
           lock,
           model_lock,
           window_good,
           window_count
           ));
    end
    window_good += symbol_good(re, im);
    window_count++;
    if (window_count < window_len) return;
    if (window_good >= cfg.lock_threshold) begin
      model_lock = 1'b1;
      model_bad_window = 1'b0;
    end else if (model_lock && model_bad_window) begin
      model_lock = 1'b0;
      model_bad_window = 1'b0;
      model_losses++;
    end else if (model_lock) begin
      model_bad_window = 1'b1;
    end
    window_count = 0;
    window_good  = 0;
  endtask

  task automatic load();
    int fd;
    int a;
    int b;
    fd = $fopen({dir, "/info.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/info.txt", dir);
    void'($fscanf(fd, "%d %d", num_samples, num_symbols));
    $fclose(fd);
    if (num_samples > MAX_SAMPLES || num_symbols > MAX_SYMBOLS) $fatal(1, "vectors too long");
    fd = $fopen({dir, "/samples.txt"}, "r");
    for (int i = 0; i < num_samples; i++) begin
      void'($fscanf(fd, "%d %d", a, b));
      sample_re[i] = a;
      sample_im[i] = b;
    end
    $fclose(fd);
    fd = $fopen({dir, "/symbols.txt"}, "r");
    for (int i = 0; i < num_symbols; i++) begin
      void'($fscanf(fd, "%d", a));
      sent[i] = a;
    end
    $fclose(fd);
  endtask

  // Send the load two symbols before its symbol n_L, and the search pulse
  function automatic mg_carrier_load_t load_record();
    mg_carrier_load_t rec;
    rec.symbol = LOAD_SYMBOL_W'(load_at);
    rec.freq = 32'($rtoi(load_freq * 4294967296.0));
    rec.phase = 32'($rtoi((load_phase - $floor(load_phase)) * 4294967296.0 - 2147483648.0)
                    + 32'h8000_0000);
    rec.rotation = 2'(load_rotation);
    rec.refine = load_refine != 0;
    return rec;
  endfunction

  always @(posedge clk) begin
    load_valid <= 1'b0;
    searching  <= 1'b0;
    if (rst_n && !start && !load_sent && load_at >= 0 &&
        (load_at < 3 || (sym_valid && since_start == load_at - 3))) begin
      load_valid <= 1'b1;
      load_rec   <= load_record();
      load_sent  = 1'b1;
      $display("[%0t] load for symbol %0d sent at symbol %0d", $time, load_at, since_start);
    end
    if (rst_n && sym_valid && since_start == search_at) begin
      searching <= 1'b1;
      lock_at_start = lock;
      $display("[%0t] search pulse at symbol %0d, lock %0b", $time, since_start, lock);
    end
  end

  // Collect outputs and events
  always @(posedge clk) begin
    if (rst_n && start) begin
      since_start  = 0;
      start_symbol = out_count;
      load_sent    = 1'b0;
    end
    if (rst_n && sym_valid) begin
      if (out_count < MAX_SYMBOLS) held_at[out_count] = held;
      since_start++;
      if (since_start == align_at) find_block();
      if (load_refine != 0 && since_start == load_at + ((bpsk != 0) ? 513 : 257)) begin
        refined_symbol = out_count;
        refined_freq   = snap.carrier_freq;
      end
      if (lock_model != 0) step_lock_model(sym.re, sym.im);
      if (out_count < MAX_SYMBOLS) begin
        out_re[out_count] = sym.re;
        out_im[out_count] = sym.im;
      end
      out_count++;
      if (out_count % report_every == 0) begin
        $display("[%0t] %0d symbols, lock %0d, carrier freq %0d, timing freq %0d", $time,
                 out_count, lock, snap.carrier_freq, snap.timing_freq);
      end
    end
    if (rst_n && lock && lock_symbol < 0) begin
      lock_symbol = out_count;
      $display("[%0t] lock after %0d symbols", $time, out_count);
    end
    if (rst_n && loss) begin
      loss_count++;
      if (loss_symbol < 0) loss_symbol = out_count;
      $display("[%0t] loss of lock at symbol %0d", $time, out_count);
    end
    if (rst_n && slip) begin
      slip_count++;
      if (first_slip < 0) first_slip = out_count;
      $display("[%0t] slip at symbol %0d", $time, out_count);
    end
    if (rst_n && freq_valid) begin
      nco_sum += freq_adj;
      offloads++;
    end
  end

  // Decide the quadrant or sign of a symbol
  function automatic int decide(int re, int im);
    if (bpsk != 0) return (re < 0) ? 1 : 0;
    if (re >= 0 && im >= 0) return 0;
    if (re < 0 && im >= 0) return 1;
    if (re < 0) return 2;
    return 3;
  endfunction

  // Compare the tail with the sent symbols at the best delay and rotation
  task automatic check_tail(int tail, int ser_limit_ppm, real evm_limit_db);
    int  best_err;
    int  best_delay;
    int  best_rot;
    int  order;
    real evm;
    real ideal_re;
    real ideal_im;
    real angle;
    int  first;
    order = (bpsk != 0) ? 2 : 4;
    best_err = tail + 1;
    first = out_count - tail;
    if (first < 0) begin
      fail($sformatf("only %0d symbols out", out_count));
      return;
    end
    for (int d = -8; d <= 40; d++) begin
      for (int r = 0; r < order; r++) begin
        int err;
        err = 0;
        for (int j = first; j < out_count; j++) begin
          if (j + d < 0 || j + d >= num_symbols) begin
            err++;
          end else if ((decide(
                  out_re[j], out_im[j]
              ) - sent[j+d] - r + 2 * order) % order != 0) begin
            err++;
          end
        end
        if (err < best_err) begin
          best_err   = err;
          best_delay = d;
          best_rot   = r;
        end
      end
    end
    evm = 0.0;
    for (int j = first; j < out_count; j++) begin
      if (bpsk != 0) begin
        angle = PI * (sent[j+best_delay] + best_rot);
      end else begin
        angle = PI / 4 + PI / 2 * (sent[j+best_delay] + best_rot);
      end
      ideal_re = SYM_RADIUS * $cos(angle);
      ideal_im = SYM_RADIUS * $sin(angle);
      evm += (out_re[j] - ideal_re) ** 2 + (out_im[j] - ideal_im) ** 2;
    end
    evm = 10.0 * $log10(evm / tail / (SYM_RADIUS * SYM_RADIUS));
    $display("tail of %0d symbols: %0d errors at delay %0d rotation %0d, EVM %0.1f dB", tail,
             best_err, best_delay, best_rot, evm);
    if (longint'(best_err) * 1000000 > longint'(ser_limit_ppm) * tail) begin
      fail($sformatf("%0d symbol errors in %0d", best_err, tail));
    end
    if (evm > evm_limit_db) begin
      fail($sformatf("EVM %0.1f dB above %0.1f dB", evm, evm_limit_db));
    end
  endtask

  // Phase of z^4 (z^2 for BPSK) in radians, which removes the modulation
  function automatic real power_angle(int k, real turn);
    real re;
    real im;
    real a;
    real b;
    re = out_re[k];
    im = out_im[k];
    a  = re * $cos(turn) + im * $sin(turn);
    b  = im * $cos(turn) - re * $sin(turn);
    if (bpsk != 0) return $atan2(2.0 * a * b, a * a - b * b);
    re = a * a - b * b;
    im = 2.0 * a * b;
    return $atan2(2.0 * re * im, re * re - im * im);
  endfunction

  function automatic real wrap_pi(real x);
    return x - 2.0 * PI * $floor((x + PI) / (2.0 * PI));
  endfunction

  // Sent symbol as a complex value
  function automatic void sent_point(int j, output real re, output real im);
    real angle;
    angle = (bpsk != 0) ? PI * sent[j] : PI / 4 + PI / 2 * sent[j];
    re = $cos(angle);
    im = $sin(angle);
  endfunction

  // Correlate the held symbols with the sent ones, derotated by the input
  // offset, over the last 200 symbols, at output-to-sent delay d
  function automatic real held_correlation(int d, output real angle);
    real sum_re;
    real sum_im;
    real s_re;
    real s_im;
    real turn;
    real a;
    real b;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int k = out_count - 200; k < out_count; k++) begin
      if (k + d < 0 || k + d >= num_symbols) continue;
      sent_point(k + d, s_re, s_im);
      turn = 2.0 * PI * freq_in_run * (k - start_symbol);
      a = out_re[k] * $cos(turn) + out_im[k] * $sin(turn);
      b = out_im[k] * $cos(turn) - out_re[k] * $sin(turn);
      sum_re += a * s_re + b * s_im;
      sum_im += b * s_re - a * s_im;
    end
    angle = $atan2(sum_im, sum_re);
    return sum_re * sum_re + sum_im * sum_im;
  endfunction

  // Find the delay to the sent symbols and the carrier phase, then set the
  // load for the first known symbol of the next idle block with the chosen
  // errors, as a fine phase and a rotation

  task automatic find_block();
    real best;
    real power;
    real angle;
    real best_angle;
    real turns;
    int length;
    int first;
    int k;
    int steps;
    int nearest;
    best = -1.0;
    for (int d = -8; d <= 40; d++) begin
      power = held_correlation(d, angle);
      if (power > best) begin
        best = power;
        block_delay = d;
        best_angle = angle;
      end
    end
    length = (bpsk != 0) ? 608 : 304;
    first = (bpsk != 0) ? 100 : 52;
    k = out_count + 8;
    while ((k + block_delay) % length != first) k++;
    load_at = k - start_symbol;
    turns = best_angle / (2.0 * PI) + freq_in_run * load_at + phase_error;
    turns = turns - $floor(turns);
    steps = (bpsk != 0) ? 2 : 4;
    nearest = int'($floor(turns * steps + 0.5));
    load_rotation = nearest % steps;
    load_phase = turns - real'(nearest) / steps;
    load_freq = freq_in_run + load_error;
    load_sent = 1'b0;
    $display("[%0t] block found at delay %0d, load for symbol %0d, phase %0.4f turn, rotation %0d",
             $time, block_delay, load_at, load_phase, load_rotation);
  endtask

  // Frequency after the second estimate, and the phase of the symbols after it
  task automatic check_refine(real freq_limit, real phase_limit);
    real error;
    real sum_re;
    real sum_im;
    real s_re;
    real s_im;
    real rot;
    real a;
    real b;
    real phase;
    if (refined_symbol < 0) begin
      fail("no symbol after the open mode");
      return;
    end
    error = real'(refined_freq) / 16777216.0 - freq_in_run;
    $display("after the second estimate: frequency %0.6f cycles per symbol, error %0.6f (limit %0.6f)",
             real'(refined_freq) / 16777216.0, error, freq_limit);
    if (error > freq_limit || -error > freq_limit) fail("refined frequency beyond its limit");
    sum_re = 0.0;
    sum_im = 0.0;
    rot = PI / ((bpsk != 0) ? 1.0 : 2.0) * load_rotation;
    for (int k = refined_symbol; k < refined_symbol + 64; k++) begin
      sent_point(k + block_delay, s_re, s_im);
      a = s_re * $cos(rot) - s_im * $sin(rot);
      b = s_re * $sin(rot) + s_im * $cos(rot);
      sum_re += out_re[k] * a + out_im[k] * b;
      sum_im += out_im[k] * a - out_re[k] * b;
    end
    phase = $atan2(sum_im, sum_re) / (2.0 * PI);
    $display("after the second estimate: phase error %0.4f turn over 64 symbols (limit %0.4f)", phase,
             phase_limit);
    if (phase > phase_limit || -phase > phase_limit) fail("refined phase beyond its limit");
  endtask

  // Mean turn per symbol of the symbols first to last, in cycles
  function automatic real turn_rate(int first, int last);
    real power;
    real sum_re;
    real sum_im;
    real step;
    power  = (bpsk != 0) ? 2.0 : 4.0;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int k = first; k < last; k++) begin
      step = power_angle(k + 1, 0.0) - power_angle(k, 0.0);
      sum_re += $cos(step);
      sum_im += $sin(step);
    end
    return $atan2(sum_im, sum_re) / power / (2.0 * PI);
  endfunction

  // Check the held loop and the loaded phase and frequency. In held, theta = 0, so
  // the symbols turn by the input offset freq_in. From n_L the loop takes the loaded
  // phase and frequency, and in the open mode it turns by the loaded frequency alone.
  task automatic check_load(int n_load, real freq_in, int open_len);
    real power;
    real sum_re;
    real sum_im;
    real base;
    real slope;
    real residual;
    real turn;
    real offset;
    int first;
    int last;
    power = (bpsk != 0) ? 2.0 : 4.0;
    first = start_symbol + n_load - 200;
    last = start_symbol + n_load;
    for (int k = start_symbol; k < out_count && k < start_symbol + n_load + open_len + 2; k++) begin
      if (held_at[k] !== (k < last)) begin
        fail($sformatf("symbol %0d: held %0b", k - start_symbol, held_at[k]));
        break;
      end
    end

    // Slope and phase of the held symbols
    slope = turn_rate(first, last - 1);
    $display("held: %0.6f cycles per symbol, input %0.6f", slope, freq_in);
    if (slope - freq_in > 2e-4 || freq_in - slope > 2e-4) begin
      fail($sformatf("held symbols turn by %0.6f cycles per symbol, input %0.6f", slope, freq_in));
    end
    sum_re = 0.0;
    sum_im = 0.0;
    for (int k = first; k < last; k++) begin
      residual = power_angle(k, 2.0 * PI * freq_in * (k - start_symbol));
      sum_re += $cos(residual);
      sum_im += $sin(residual);
    end
    base = $atan2(sum_im, sum_re);

    // Symbols n_L - 1 and n_L on either side of the load
    residual = wrap_pi(power_angle(last - 1, 2.0 * PI * freq_in * (n_load - 1)) - base);
    $display("symbol n_L - 1: %0.3f rad from the held line", residual);
    if (residual > 0.5 || residual < -0.5) fail("symbol n_L - 1 not derotated as held");
    for (int k = last; k < last + open_len && k < out_count; k++) begin
      turn = 2.0 * PI * (freq_in * (k - start_symbol)
                         - load_phase - load_freq * (k - last));
      residual = wrap_pi(power_angle(k, turn) - base);
      if (k == last) $display("symbol n_L: %0.3f rad from the loaded line", residual);
      if (residual > 0.5 || residual < -0.5) begin
        fail($sformatf("symbol %0d: %0.3f rad from the loaded phase and frequency", k - start_symbol,
                       residual));
        break;
      end
    end
  endtask

  initial begin
    int lock_by;
    int tail;
    int ser_ppm;
    real evm_db;
    int expect_slip;
    int slip_after;
    int expect_loss;
    int expect_lock;
    int restart_at;
    int reset_at;
    real freq_expect;
    real freq_tol;
    int load_check;
    real freq_in;
    int expect_held;
    real refine_freq_limit;
    real refine_phase_limit;
    int value;
    longint cycles;
    longint limit;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors");
    if (!$value$plusargs("gap=%d", gap)) gap = 8;
    if (!$value$plusargs("burst=%d", burst)) burst = 1;
    if (!$value$plusargs("lock_model=%d", lock_model)) lock_model = 0;
    void'($value$plusargs("report=%d", report_every));
    if (!$value$plusargs("bpsk=%d", bpsk)) bpsk = 0;
    if (!$value$plusargs("rate_div=%d", rate_div)) rate_div = 1;
    if (!$value$plusargs("nco=%d", use_nco)) use_nco = 1;
    if (!$value$plusargs("lock_by=%d", lock_by)) lock_by = 1500;
    if (!$value$plusargs("tail=%d", tail)) tail = 1000;
    if (!$value$plusargs("ser_ppm=%d", ser_ppm)) ser_ppm = 0;
    if (!$value$plusargs("evm_db=%f", evm_db)) evm_db = -20.0;
    if (!$value$plusargs("expect_slip=%d", expect_slip)) expect_slip = 0;
    if (!$value$plusargs("slip_after=%d", slip_after)) slip_after = 0;
    if (!$value$plusargs("expect_loss=%d", expect_loss)) expect_loss = 0;
    if (!$value$plusargs("expect_lock=%d", expect_lock)) expect_lock = 1;
    if (!$value$plusargs("restart_at=%d", restart_at)) restart_at = -1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("freq_expect=%f", freq_expect)) freq_expect = 0.0;
    if (!$value$plusargs("freq_tol=%f", freq_tol)) freq_tol = -1.0;
    if (!$value$plusargs("load_at=%d", load_at)) load_at = 0;
    if (!$value$plusargs("load_freq=%f", load_freq)) load_freq = 0.0;
    if (!$value$plusargs("load_phase=%f", load_phase)) load_phase = 0.0;
    if (!$value$plusargs("refine=%d", load_refine)) load_refine = 0;
    if (!$value$plusargs("search_at=%d", search_at)) search_at = -1;
    if (!$value$plusargs("check_load=%d", load_check)) load_check = 0;
    if (!$value$plusargs("freq_in=%f", freq_in)) freq_in = 0.0;
    if (!$value$plusargs("expect_held=%d", expect_held)) expect_held = 0;
    if (!$value$plusargs("rotation=%d", load_rotation)) load_rotation = 0;
    if (!$value$plusargs("align_at=%d", align_at)) align_at = -1;
    if (!$value$plusargs("load_error=%f", load_error)) load_error = 0.0;
    if (!$value$plusargs("phase_error=%f", phase_error)) phase_error = 0.0;
    if (!$value$plusargs("refine_freq_limit=%f", refine_freq_limit)) refine_freq_limit = -1.0;
    if (!$value$plusargs("refine_phase_limit=%f", refine_phase_limit)) refine_phase_limit = 0.02;
    freq_in_run = freq_in;
    refined_symbol = -1;
    if (align_at >= 0) load_at = 1 << 20;
    load();
    $display("tb_mg_trk: %0d samples, %0d symbols from %s, gap %0d, bursts of %0d", num_samples,
             num_symbols, dir, gap, burst);

    rx_phy = '0;
    rx_phy.rate_div = RATE_DIV_W'(rate_div);
    rx_phy.modulation = (bpsk != 0) ? MOD_BPSK : MOD_QPSK;
    cfg.timing_kp = IS_SMALL ? 4'd5 : 4'd6;
    cfg.timing_ki = IS_SMALL ? 4'd7 : 4'd8;
    cfg.carrier_kp = 4'd3;
    cfg.carrier_ki = 4'd10;
    cfg.cma_step = 4'd8;
    cfg.lms_step = 4'd10;
    cfg.lock_threshold = 16'd568;
    cfg.lock_symbols = 16'd1024;
    if ($value$plusargs("timing_kp=%d", value)) cfg.timing_kp = 4'(value);
    if ($value$plusargs("timing_ki=%d", value)) cfg.timing_ki = 4'(value);
    if ($value$plusargs("carrier_kp=%d", value)) cfg.carrier_kp = 4'(value);
    if ($value$plusargs("carrier_ki=%d", value)) cfg.carrier_ki = 4'(value);
    if ($value$plusargs("cma_step=%d", value)) cfg.cma_step = 4'(value);
    if ($value$plusargs("lms_step=%d", value)) cfg.lms_step = 4'(value);
    if ($value$plusargs("lock_threshold=%d", value)) cfg.lock_threshold = 16'(value);
    if ($value$plusargs("lock_symbols=%d", value)) cfg.lock_symbols = 16'(value);
    window_len = (cfg.lock_symbols == 0) ? 1 : int'(cfg.lock_symbols);
    clear_lock_model();
    model_losses = 0;
    loss_count = 0;

    out_count = 0;
    lock_symbol = -1;
    loss_symbol = -1;
    slip_count = 0;
    first_slip = -1;
    nco_sum = 0;
    offloads = 0;
    nco_phase = 0.0;
    errors = 0;
    since_start = 0;
    start_symbol = 0;
    load_sent = 1'b1;
    load_valid = 1'b0;
    load_rec = '0;
    searching = 1'b0;
    lock_at_start = 0;
    start = 1'b0;
    mf_valid = 1'b0;
    mf_sample = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // A sample in the first clock after reset is ignored before start
    mf_valid <= 1'b1;
    mf_sample <= '{re: 16'sd1000, im: -16'sd1000};
    @(posedge clk);
    mf_valid <= 1'b0;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // Feed samples, emulating the NCO for offloaded frequency. A burst of
    // samples comes 4 clocks apart, and the gap after it keeps the mean spacing.
    cycles = 0;
    limit  = longint'(num_samples) * gap * 2 + 100000;
    for (int i = 0; i < num_samples; i++) begin
      int  spacing;
      real rot;
      real re;
      real im;
      rot = 2.0 * PI * nco_phase;
      re  = sample_re[i] * $cos(rot) + sample_im[i] * $sin(rot);
      im  = sample_im[i] * $cos(rot) - sample_re[i] * $sin(rot);
      if (use_nco != 0) begin
        nco_phase += real'(nco_sum) * 2.0 * rate_div / 4294967296.0;
        nco_phase -= $floor(nco_phase);
      end else begin
        re = sample_re[i];
        im = sample_im[i];
      end
      mf_valid <= 1'b1;
      mf_sample.re <= 16'($rtoi(re));
      mf_sample.im <= 16'($rtoi(im));
      @(posedge clk);
      mf_valid <= 1'b0;
      spacing = (i % burst == burst - 1) ? gap * burst - 4 * (burst - 1) : 4;
      repeat (spacing - 1) @(posedge clk);
      cycles += spacing;
      if (out_count == restart_at) begin
        $display("[%0t] start again at symbol %0d", $time, out_count);
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        restart_at  = -1;
        lock_symbol = -2;
        clear_lock_model();
      end
      if (out_count == reset_at) begin
        $display("[%0t] reset at symbol %0d", $time, out_count);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        mf_valid <= 1'b1;
        @(posedge clk);
        mf_valid <= 1'b0;
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        reset_at = -1;
        lock_symbol = -2;
        clear_lock_model();
      end
      if (lock_symbol == -2 && !lock) lock_symbol = -1;
      if (cycles > limit) $fatal(1, "watchdog: sample feed stalled");
    end
    repeat (200) @(posedge clk);

    // Checks
    $display("%0d symbols out, lock at %0d, %0d slips, %0d offloads, NCO sum %0d", out_count,
             lock_symbol, slip_count, offloads, nco_sum);
    if (expect_loss == 0) begin
      if (expect_lock == 0) begin
        if (lock_symbol >= 0) fail($sformatf("lock at symbol %0d, expected none", lock_symbol));
      end else begin
        if (lock_symbol < 0 || lock_symbol > lock_by)
          fail($sformatf("no lock by symbol %0d", lock_by));
        if (!lock) fail("lock lost at the end");
      end
      if (tail > 0) check_tail(tail, ser_ppm, evm_db);
    end else begin
      if (loss_symbol < 0) fail("no loss of lock reported");
      if (lock) fail("still locked at the end");
    end
    if (expect_slip != 0) begin
      if (first_slip < slip_after)
        fail($sformatf("slip expected after %0d, first at %0d", slip_after, first_slip));
    end else if (expect_loss == 0 && slip_count != 0) begin
      fail($sformatf("%0d unexpected slips", slip_count));
    end
    if (lock_model != 0) begin
      $display("lock detector model: %0d losses expected, %0d seen", model_losses, loss_count);
      if (lock !== model_lock)
        fail($sformatf("lock %0b at the end, expected %0b", lock, model_lock));
      if (loss_count != model_losses) begin
        fail($sformatf("%0d losses of lock, expected %0d", loss_count, model_losses));
      end
    end
    if (load_check != 0) begin
      check_load(load_at, freq_in, (load_refine != 0) ? ((bpsk != 0) ? 510 : 254) : 1);
    end
    if (search_at >= 0) begin
      if (lock_at_start != 0 && held) fail("held after a search while locked");
      if (lock_at_start == 0 && !held) fail("not held after a search before lock");
      if (lock_at_start == 0) begin
        real rate;
        rate = turn_rate(start_symbol + search_at + 8, out_count - 1);
        $display("after the search: %0.6f cycles per symbol, input %0.6f", rate, freq_in);
        if (rate - freq_in > 2e-4 || freq_in - rate > 2e-4) fail("symbols not held after the search");
      end
    end
    if (expect_held != 0 && !held) fail("not held at the end");
    if (refine_freq_limit >= 0.0) check_refine(refine_freq_limit, refine_phase_limit);
    if (freq_tol >= 0.0) begin
      if (real'(nco_sum) - freq_expect > freq_tol || freq_expect - real'(nco_sum) > freq_tol) begin
        fail($sformatf("NCO offload sum %0d, expected %0.0f", nco_sum, freq_expect));
      end
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // Cover points
  slip_detected :
  cover property (@(posedge clk) disable iff (!rst_n) slip);
  lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) loss);

endmodule
