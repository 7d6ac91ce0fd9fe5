// mg_dmp unit testbench

`timescale 1ns / 1ps

module tb_mg_dmp;
  import mg_pkg::*;

  localparam int MAX_SYMBOLS = 40000;
  localparam int MAX_EVENTS = 80000;

  logic clk;
  logic rst_n;
  mg_phy_cfg_t rx_phy;
  mg_dmp_cfg_t cfg;
  logic restart;
  logic trk_lock;
  logic trk_slip;
  logic sym_valid;
  mg_cplx_t sym;
  logic blk_valid;
  mg_rx_blk_t blk;
  logic llr_valid;
  mg_llr_t llr;
  logic llr_last;
  logic blk_abort;
  logic hdr_valid;
  mg_rx_blk_t hdr;
  logic marker_lock;
  logic [ESN0_W-1:0] esn0;
  mg_dmp_evt_t evt;
  logic trk_held;
  logic found;
  logic searching;
  logic load_valid;
  mg_carrier_load_t load_record;

  mg_dmp dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rx_phy_i     (rx_phy),
      .cfg_i        (cfg),
      .restart_i    (restart),
      .trk_lock_i   (trk_lock),
      .trk_slip_i   (trk_slip),
      .sym_valid_i  (sym_valid),
      .sym_i        (sym),
      .blk_valid_o  (blk_valid),
      .blk_o        (blk),
      .llr_valid_o  (llr_valid),
      .llr_o        (llr),
      .llr_last_o   (llr_last),
      .blk_abort_o  (blk_abort),
      .hdr_valid_o  (hdr_valid),
      .hdr_o        (hdr),
      .marker_lock_o(marker_lock),
      .esn0_o       (esn0),
      .evt_o        (evt),
      .trk_held_i   (trk_held),
      .trk_start_i  (1'b0),
      .found_o      (found),
      .searching_o  (searching),
      .load_valid_o (load_valid),
      .load_o       (load_record)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int sym_re[MAX_SYMBOLS];
  int sym_im[MAX_SYMBOLS];
  int num_symbols;
  // expected data events: kind, a, b
  byte exp_kind[MAX_EVENTS];
  int exp_a[MAX_EVENTS];
  int exp_b[MAX_EVENTS];
  int num_data;
  int exp_lock[$];
  int data_index;
  int lock_index;
  int llr_count;
  int block_count;
  int errors;
  int slips_seen;
  int trk_slip_at;
  int expected_esn0;
  string events_file;
  string after_file;
  int after_count;

  // expected carrier loads while the loop is held
  int held;
  int num_loads;
  int load_symbol[64];
  longint load_freq[64];
  longint load_phase[64];
  int load_rotation[64];
  int load_refine[64];
  int load_header[64];
  int load_seen[64];
  longint freq_tolerance;
  longint phase_tolerance;
  int loads_matched;

  // Runs of exact zeros, as a cut channel delivers them
  int zero_run;
  int window_symbols;
  int header_symbols;
  int lock_bound;
  bit run_began_locked;
  bit zeros_in_lock;
  bit zeros_in_search;
  int locks_after_zeros;
  int longest_zero_run;

  task automatic load_loads(string dir);
    int fd;
    int found;
    fd = $fopen({dir, "/loads.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/loads.txt", dir);
    void'($fscanf(fd, "%d %d %d", num_loads, freq_tolerance, phase_tolerance));
    if (num_loads > 64) $fatal(1, "too many loads");
    for (int i = 0; i < num_loads; i++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          load_symbol[i],
          load_freq[i],
          load_phase[i],
          load_rotation[i],
          load_refine[i],
          load_header[i],
          found
      ));
      load_seen[i] = 0;
    end
    $fclose(fd);
  endtask

  // Phase difference in 2^-32 turn, wrapped to a half turn either way
  function automatic longint wrapped(longint a, longint b);
    longint d;
    d = (a - b) % 64'sd4294967296;
    if (d >= 64'sd2147483648) d -= 64'sd4294967296;
    if (d < -64'sd2147483648) d += 64'sd4294967296;
    return d;
  endfunction

  // Check a load against the model's estimate over the same marker
  task automatic check_load();
    longint steps;
    longint quarter;
    longint at_marker;
    longint span;
    int i;
    i = -1;
    for (int k = 0; k < num_loads; k++) begin
      if (load_symbol[k] == int'(load_record.symbol)) i = k;
    end
    if (i < 0) begin
      fail($sformatf("load at symbol %0d matches no marker", load_record.symbol));
      return;
    end
    load_seen[i]++;
    steps = (rx_phy.modulation inside {MOD_QPSK, MOD_DQPSK}) ? 4 : 2;
    quarter = 64'sd4294967296 / steps;
    span = (steps == 4) ? 21 : 37;
    at_marker = longint'($unsigned(load_record.phase)) - longint'(load_record.freq) * span +
        longint'(load_record.rotation) * quarter;
    $display(
        "[%0t] load at symbol %0d: freq %0d (model %0d), phase at marker %0d (model %0d), rotation %0d (model %0d), refine %0d",
        $time, load_record.symbol, load_record.freq, load_freq[i], wrapped(at_marker, 0), wrapped(
        load_phase[i], 0), load_record.rotation, load_rotation[i], load_record.refine);
    if (longint'(load_record.freq) - load_freq[i] > freq_tolerance
        || load_freq[i] - longint'(load_record.freq) > freq_tolerance)
      fail($sformatf("load %0d: frequency %0d, model %0d", i, load_record.freq, load_freq[i]));
    if (wrapped(
            at_marker, load_phase[i]
        ) > phase_tolerance || wrapped(
            at_marker, load_phase[i]
        ) < -phase_tolerance)
      fail($sformatf(
           "load %0d: phase at the marker %0d, model %0d", i, wrapped(at_marker, 0), load_phase[i]
           ));
    if (int'(load_record.rotation) != load_rotation[i])
      fail($sformatf("load %0d: rotation %0d, model %0d", i, load_record.rotation, load_rotation[i]
           ));
    if (int'(load_record.refine) != load_refine[i])
      fail($sformatf("load %0d: refine %0d, expected %0d", i, load_record.refine, load_refine[i]));
    if (!hdr_valid || int'(hdr.hdr) != load_header[i])
      fail($sformatf("load %0d: header %0d, sent %0d", i, hdr.hdr, load_header[i]));
    loads_matched++;
  endtask

  task automatic fail(string msg);
    if (errors < 20) $error("ERROR: %s", msg);
    errors++;
  endtask

  task automatic load(string dir, output int mod, output int threshold, output int flywheel,
                      output int lock_drop, output int reset_at);
    int fd;
    int count;
    int count_after;
    fd = $fopen({dir, "/info.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/info.txt", dir);
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        num_symbols,
        count,
        mod,
        threshold,
        flywheel,
        lock_drop,
        expected_esn0,
        reset_at,
        count_after,
        trk_slip_at
    ));
    $fclose(fd);
    events_file = {dir, "/events.txt"};
    after_file  = {dir, "/events_after_reset.txt"};
    after_count = count_after;
    if (num_symbols > MAX_SYMBOLS || count > MAX_EVENTS) $fatal(1, "vectors too long");
    fd = $fopen({dir, "/symbols.txt"}, "r");
    for (int i = 0; i < num_symbols; i++) begin
      void'($fscanf(fd, "%d %d", sym_re[i], sym_im[i]));
    end
    $fclose(fd);
    load_events(events_file, count);
  endtask

  // Read an expected event list, marker events apart
  task automatic load_events(string name, int count);
    int fd;
    int length;
    int a;
    int b;
    string kind;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    num_data   = 0;
    data_index = 0;
    lock_index = 0;
    exp_lock.delete();
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%s", kind));
      a = 0;
      b = 0;
      if (kind == "M" || kind == "L") begin
        void'($fscanf(fd, "%d", a));
      end else if (kind == "H") begin
        void'($fscanf(fd, "%d %d", a, b));
      end else if (kind == "B") begin
        void'($fscanf(fd, "%d %d %d", a, b, length));
      end
      if (kind == "M") begin
        exp_lock.push_back(a);
      end else begin
        exp_kind[num_data] = byte'(kind.getc(0));
        exp_a[num_data] = a;
        exp_b[num_data] = b;
        num_data++;
      end
    end
    $fclose(fd);
  endtask

  // Compare one output event with the next expected one
  task automatic expect_data(byte kind, int a, int b);
    if (data_index >= num_data) begin
      fail($sformatf("unexpected event %c %0d %0d", kind, a, b));
      return;
    end
    if (exp_kind[data_index] != kind || exp_a[data_index] != a || exp_b[data_index] != b) begin
      fail($sformatf(
           "event %0d: got %c %0d %0d, expected %c %0d %0d",
           data_index,
           kind,
           a,
           b,
           exp_kind[data_index],
           exp_a[data_index],
           exp_b[data_index]
           ));
    end
    data_index++;
  endtask

  // Check that a window or header of exact zeros yields no marker and no header
  always @(posedge clk) begin
    if (rst_n && !held) begin
      if (dut.marker_hit && zero_run >= window_symbols)
        fail($sformatf("marker found after %0d zero symbols", zero_run));
      if (hdr_valid && zero_run >= header_symbols + 3)
        fail($sformatf("header %0d read after %0d zero symbols", hdr.hdr, zero_run));
      if (evt.marker_lock && zero_run == 0 && longest_zero_run >= window_symbols)
        locks_after_zeros++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (held && load_valid) check_load();
      if (held && (found || searching || hdr_valid || evt.hdr_bad))
        $display(
            "[%0t] symbol %0d: found %0d, searching %0d, header %0d, unreadable %0d",
            $time,
            dut.u_search.count_q,
            found,
            searching,
            hdr_valid ? int'(hdr.hdr) : -1,
            evt.hdr_bad
        );
      if (!held && (evt.marker_lock || evt.marker_lost)) begin
        if (lock_index >= exp_lock.size()) begin
          fail("unexpected marker lock event");
        end else if (exp_lock[lock_index] != int'(evt.marker_lock)) begin
          fail($sformatf(
               "marker event %0d is %0d, expected %0d",
               lock_index,
               evt.marker_lock,
               exp_lock[lock_index]
               ));
        end
        $display("[%0t] marker %s", $time, evt.marker_lock ? "lock" : "lost");
        lock_index++;
      end
      if (evt.slip && !held) begin
        expect_data("S", 0, 0);
        slips_seen++;
        $display("[%0t] slip at the marker", $time);
      end
      if (evt.marker_lock && evt.marker_lost) fail("lock and loss together");
      if (found != evt.marker_lock) fail("found_o differs from the marker lock event");
      if (searching != evt.marker_lost) fail("searching_o differs from the marker loss event");
      if (load_valid && !trk_held) fail("load sent while the carrier loop is not held");
      if (evt.hdr_ok != hdr_valid) fail("hdr_ok without hdr_valid");
      if (hdr_valid && !held) expect_data("H", int'(hdr.hdr), int'(hdr.esn0));
      if (blk_valid && !held) begin
        expect_data("B", int'(blk.hdr), int'(blk.esn0));
        block_count++;
        llr_count = 0;
      end
      if (llr_valid && !held) begin
        expect_data("L", int'(llr), 0);
        llr_count++;
        if (llr_last) begin
          expect_data("E", 0, 0);
          $display("[%0t] block %0d done, %0d LLRs", $time, block_count, llr_count);
        end
      end
      if (llr_last && !llr_valid) fail("llr_last without llr_valid");
      if (blk_abort && !held) begin
        expect_data("A", 0, 0);
        $display("[%0t] block %0d aborted after %0d LLRs", $time, block_count, llr_count);
      end
    end
  end

  initial begin
    string dir;
    int mod;
    int threshold;
    int flywheel;
    int lock_drop;
    int gap;
    int reset_at;
    int min_blocks;
    int min_headers;
    int min_loads;
    int expected_slips;
    int headers_seen;
    int zeros;
    longint cycles;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors");
    if (!$value$plusargs("gap=%d", gap)) gap = 19;
    if (!$value$plusargs("min_blocks=%d", min_blocks)) min_blocks = 1;
    if (!$value$plusargs("min_headers=%d", min_headers)) min_headers = 1;
    if (!$value$plusargs("held=%d", held)) held = 0;
    if (!$value$plusargs("min_loads=%d", min_loads)) min_loads = 1;
    if (!$value$plusargs("slips=%d", expected_slips)) expected_slips = -1;
    if (!$value$plusargs("zeros=%d", zeros)) zeros = 0;
    loads_matched = 0;
    if (held != 0) load_loads(dir);
    load(dir, mod, threshold, flywheel, lock_drop, reset_at);
    $display("tb_mg_dmp: %0d symbols, %0d data events, %0d lock events from %s", num_symbols,
             num_data, exp_lock.size(), dir);

    rx_phy = '0;
    rx_phy.modulation = mg_mod_e'(mod);
    window_symbols = mod inside {MOD_QPSK, MOD_DQPSK} ? 32 : 64;
    header_symbols = window_symbols / 2;
    lock_bound = (2048 + 64 + 64) / (64 / window_symbols) + 4;
    zero_run = 0;
    longest_zero_run = 0;
    run_began_locked = 1'b0;
    zeros_in_lock = 1'b0;
    zeros_in_search = 1'b0;
    locks_after_zeros = 0;
    cfg.marker_threshold = 6'(threshold);
    cfg.flywheel_misses = 4'(flywheel);
    restart = 1'b0;
    trk_lock = 1'b1;
    trk_slip = 1'b0;
    trk_held = held != 0;
    sym_valid = 1'b0;
    sym = '0;
    errors = 0;
    slips_seen = 0;
    block_count = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    cycles = 0;
    for (int i = 0; i < num_symbols; i++) begin
      // Follow the zero runs, and the framer's state when each began
      if (sym_re[i] == 0 && sym_im[i] == 0) begin
        zero_run++;
        if (zero_run == 1) begin
          run_began_locked  = marker_lock;
          locks_after_zeros = 0;
        end
        if (zero_run == window_symbols && !run_began_locked && !marker_lock) zeros_in_search = 1'b1;
        if (zero_run == lock_bound && run_began_locked) zeros_in_lock = 1'b1;
        if (zero_run == lock_bound && marker_lock)
          fail($sformatf("marker lock held through %0d zero symbols", zero_run));
        if (zero_run > longest_zero_run) longest_zero_run = zero_run;
      end else begin
        zero_run = 0;
      end
      sym_valid <= 1'b1;
      sym.re <= 16'(sym_re[i]);
      sym.im <= 16'(sym_im[i]);
      @(posedge clk);
      sym_valid <= 1'b0;
      trk_slip  <= i == trk_slip_at;
      @(posedge clk);
      trk_slip <= 1'b0;
      repeat (gap - 2 + (i % 3 == 0 ? 1 : 0)) @(posedge clk);
      if (i == reset_at) begin
        // Reset in mid-traffic, with a symbol in the first clock after it
        $display("[%0t] reset after symbol %0d with %0d of %0d events seen", $time, i, data_index,
                 num_data);
        rst_n <= 1'b0;
        @(posedge clk);
        if (llr_valid || blk_valid || hdr_valid || marker_lock) fail("output active in reset");
        load_events(after_file, after_count);
        rst_n <= 1'b1;
        continue;
      end
      if (i == lock_drop) begin
        trk_lock <= 1'b0;
      end else if (i == lock_drop + 3) begin
        trk_lock <= 1'b1;
      end
      cycles += gap;
      if (i % 1000 == 0) $display("[%0t] symbol %0d, %0d events matched", $time, i, data_index);
    end
    repeat (400) @(posedge clk);

    if (held != 0) begin
      if (loads_matched < min_loads)
        fail($sformatf("only %0d loads matched, %0d needed", loads_matched, min_loads));
      for (int i = 0; i < num_loads; i++) begin
        if (load_seen[i] > 1) fail($sformatf("marker %0d loaded %0d times", i, load_seen[i]));
      end
      $display("%0d of %0d markers loaded, %0d errors", loads_matched, num_loads, errors);
      if (errors == 0) $display("TEST PASSED");
      $finish;
    end
    if (data_index != num_data)
      fail($sformatf("%0d of %0d data events seen", data_index, num_data));
    if (lock_index != exp_lock.size()) begin
      fail($sformatf("%0d of %0d marker events seen", lock_index, exp_lock.size()));
    end
    headers_seen = 0;
    for (int i = 0; i < num_data; i++) begin
      if (exp_kind[i] == "H") headers_seen++;
    end
    if (block_count < min_blocks)
      fail($sformatf("only %0d blocks, %0d needed", block_count, min_blocks));
    if (headers_seen < min_headers) begin
      fail($sformatf("only %0d headers, %0d needed", headers_seen, min_headers));
    end
    if (int'(esn0) != expected_esn0) fail($sformatf("esn0 %0d, expected %0d", esn0, expected_esn0));
    if (zeros != 0) begin
      if (!zeros_in_search) fail("no zero window fed while searching");
      if (!zeros_in_lock) fail("no zero run fed in marker lock");
      if (longest_zero_run < lock_bound)
        fail($sformatf("longest zero run %0d symbols, %0d needed", longest_zero_run, lock_bound));
      if (locks_after_zeros == 0) fail("no marker lock after the zeros");
      $display("zero runs: longest %0d symbols, %0d marker locks after them", longest_zero_run,
               locks_after_zeros);
    end
    if (expected_slips >= 0 && slips_seen != expected_slips)
      fail($sformatf("%0d slips at the marker, %0d turns applied", slips_seen, expected_slips));
    $display("%0d blocks, %0d data events matched, %0d slips, esn0 %0d, %0d errors", block_count,
             data_index, slips_seen, esn0, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd400000000);
    $fatal(1, "watchdog expired");
  end

  // Cover points
  header_bad :
  cover property (@(posedge clk) disable iff (!rst_n) evt.hdr_bad);
  marker_lost :
  cover property (@(posedge clk) disable iff (!rst_n) evt.marker_lost);

endmodule
