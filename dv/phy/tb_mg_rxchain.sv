// Receive-chain testbench

`timescale 1ns / 1ps

module tb_mg_rxchain;
  import mg_pkg::*;

  localparam int unsigned MAX_BLOCKS = 4096;
  localparam real CLK_PERIOD = 1000.0 / 480.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_PERIOD / 2.0) clk = ~clk;

  import "DPI-C" function longint mg_wall_seconds();
  longint wall_start;
  initial wall_start = mg_wall_seconds();

  function automatic longint wall_seconds();
    return mg_wall_seconds() - wall_start;
  endfunction

  // configuration
  mg_phy_cfg_t rx_phy;
  mg_dfe_cfg_t dfe_cfg;
  mg_acq_cfg_t acq_cfg;
  mg_trk_cfg_t trk_cfg;
  mg_dmp_cfg_t dmp_cfg;
  mg_ldd_cfg_t ldd_cfg;

  // converter input
  logic adc_valid = 1'b0;
  mg_conv_t adc = '0;

  // unit interconnect
  logic cic_valid;
  mg_cplx_t cic_sample;
  logic mf_valid;
  mg_cplx_t mf_sample;
  mg_dfe_snap_t dfe_snap;
  logic signed [NCO_W-1:0] freq_offset;
  logic trk_start;
  logic detect;
  logic [2:0] acq_state;
  logic sym_valid;
  mg_cplx_t sym;
  logic trk_lock;
  logic trk_loss;
  logic trk_slip;
  logic trk_freq_valid;
  logic signed [NCO_W-1:0] trk_freq_adj;
  mg_trk_snap_t trk_snap;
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
  mg_dmp_evt_t dmp_evt;
  logic dec_valid;
  mg_dec_beat_t dec;
  mg_ldd_evt_t ldd_evt;

  logic dmp_load_valid;
  mg_carrier_load_t dmp_load;
  logic dmp_searching;
  logic dmp_found;
  logic trk_held;
  logic dmp_restart;

  logic agc_settled;
  logic adc_blank;

  mg_dfe u_dfe (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_valid_i  (adc_valid),
      .adc_i        (adc),
      .rx_phy_i     (rx_phy),
      .cfg_i        (dfe_cfg),
      .restart_i    (1'b0),
      .freq_offset_i(freq_offset),
      .cic_valid_o  (cic_valid),
      .cic_sample_o (cic_sample),
      .mf_valid_o   (mf_valid),
      .mf_sample_o  (mf_sample),
      .snap_o       (dfe_snap),
      .agc_settled_o(agc_settled),
      .blank_o      (adc_blank)
  );

  mg_acq u_acq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rx_phy_i        (rx_phy),
      .cfg_i           (acq_cfg),
      .restart_i       (1'b0),
      .cic_valid_i     (cic_valid),
      .cic_sample_i    (cic_sample),
      .agc_settled_i   (agc_settled),
      .blank_i         (adc_blank),
      .trk_lock_i      (trk_lock),
      .trk_loss_i      (trk_loss),
      .marker_lock_i   (marker_lock),
      .dmp_found_i     (dmp_found),
      .trk_freq_valid_i(trk_freq_valid),
      .trk_freq_adj_i  (trk_freq_adj),
      .freq_offset_o   (freq_offset),
      .trk_start_o     (trk_start),
      .detect_o        (detect),
      .state_o         (acq_state)
  );

  mg_trk u_trk (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rx_phy_i    (rx_phy),
      .cfg_i       (trk_cfg),
      .start_i     (trk_start),
      .load_valid_i(dmp_load_valid),
      .load_i      (dmp_load),
      .searching_i (dmp_searching),
      .held_o      (trk_held),
      .mf_valid_i  (mf_valid),
      .mf_sample_i (mf_sample),
      .sym_valid_o (sym_valid),
      .sym_o       (sym),
      .lock_o      (trk_lock),
      .loss_o      (trk_loss),
      .slip_o      (trk_slip),
      .freq_valid_o(trk_freq_valid),
      .freq_adj_o  (trk_freq_adj),
      .snap_o      (trk_snap)
  );

  mg_dmp u_dmp (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rx_phy_i     (rx_phy),
      .cfg_i        (dmp_cfg),
      .restart_i    (dmp_restart),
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
      .evt_o        (dmp_evt),
      .trk_held_i   (trk_held),
      .trk_start_i  (trk_start),
      .found_o      (dmp_found),
      .searching_o  (dmp_searching),
      .load_valid_o (dmp_load_valid),
      .load_o       (dmp_load)
  );

  mg_ldd u_ldd (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rx_phy_i   (rx_phy),
      .cfg_i      (ldd_cfg),
      .blk_valid_i(blk_valid),
      .blk_i      (blk),
      .llr_valid_i(llr_valid),
      .llr_i      (llr),
      .llr_last_i (llr_last),
      .blk_abort_i(blk_abort),
      .dec_valid_o(dec_valid),
      .dec_ready_i(1'b1),
      .dec_o      (dec),
      .evt_o      (ldd_evt)
  );

  // expected blocks of the current burst
  logic [5:0] expected_word[MAX_BLOCKS];
  logic [63:0] expected_data[MAX_BLOCKS][16];
  bit block_good[MAX_BLOCKS];
  int unsigned expected_count;
  int unsigned next_expected;

  // channel events of the current burst, in receiver samples
  bit use_events;
  longint unsigned block_first[MAX_BLOCKS];
  longint unsigned block_last[MAX_BLOCKS];
  longint unsigned block_done_sample[MAX_BLOCKS];
  bit block_hit[MAX_BLOCKS];
  int unsigned jump_count;
  bit dropout_seen;
  longint unsigned dropout_first;
  longint unsigned dropout_end;
  longint unsigned sample_index;
  longint unsigned first_event_sample;
  bit event_locked;
  real recover_symbols;
  int expected_slips;
  int unsigned event_failures = 0;
  int unsigned required_count;
  int unsigned dropout_bursts = 0;
  int unsigned recoveries = 0;
  real recover_sum = 0.0;
  real recover_worst = 0.0;

  // per-burst and total results
  longint unsigned clock_count = 0;
  longint unsigned burst_start_clock;
  longint unsigned lock_rise_clock;
  bit lock_pending;
  bit lock_seen;
  real lock_symbols;
  logic [5:0] lock_word;
  real samples_per_symbol;
  int unsigned decoded_good;
  int unsigned decoded_bad;
  int unsigned decoded_flagged;
  int unsigned headers;
  int unsigned total_blocks = 0;
  int unsigned total_errors = 0;
  int unsigned bursts_locked = 0;
  int unsigned bursts_in_time = 0;
  int unsigned bursts_excluded = 0;
  bit acquired;
  real lock_sum = 0.0;
  real lock_worst = 0.0;

  always @(posedge clk) clock_count <= clock_count + 1;

  // measurement modes
  bit check_position;
  bit survey;
  bit noise_only;
  real clock_ratio = 1.0;

  // marker lock counts once the header behind it is readable
  always @(posedge clk) begin
    if (rst_n) begin
      if (marker_lock && !lock_pending && !lock_seen) begin
        lock_pending <= 1'b1;
        lock_rise_clock <= clock_count;
      end
      if (!marker_lock) lock_pending <= 1'b0;
      if (hdr_valid) headers <= headers + 1;
      if (hdr_valid && lock_pending && !lock_seen) begin
        lock_seen <= 1'b1;
        lock_symbols <= burst_symbol(lock_rise_clock);
        lock_word <= hdr.hdr;
      end
    end
  end

  // Print the acquisition steps of each burst
  logic trace_detect;
  logic trace_start;
  logic trace_lock;
  logic trace_marker;

  function automatic real symbols_since_start();
    if (burst_start_clock == 0 || clock_count < burst_start_clock) return 0.0;
    return real'(clock_count - burst_start_clock) / (real'(CLKS_PER_SAMPLE) * samples_per_symbol);
  endfunction

  function automatic real offset_hz();
    return real'(freq_offset) * real'(SAMPLE_HZ) / (2.0 ** NCO_W);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      trace_detect <= 1'b0;
      trace_start  <= 1'b0;
      trace_lock   <= 1'b0;
      trace_marker <= 1'b0;
    end else begin
      trace_detect <= detect;
      trace_start  <= trk_start;
      trace_lock   <= trk_lock;
      trace_marker <= marker_lock;
      if (detect != trace_detect)
        $display(
            "%0t: symbol %0.1f, burst detect %0b, NCO offset %0.0f Hz",
            $time,
            symbols_since_start(),
            detect,
            offset_hz()
        );
      if (trk_start && !trace_start)
        $display(
            "%0t: symbol %0.1f, tracking starts at NCO offset %0.0f Hz",
            $time,
            symbols_since_start(),
            offset_hz()
        );
      if (trk_lock != trace_lock)
        $display(
            "%0t: symbol %0.1f, carrier lock %0b, NCO offset %0.0f Hz",
            $time,
            symbols_since_start(),
            trk_lock,
            offset_hz()
        );
      if (marker_lock != trace_marker)
        $display("%0t: symbol %0.1f, marker lock %0b", $time, symbols_since_start(), marker_lock);
    end
  end

  // Restart the framer after every marker it finds in a survey, so that the search never
  // stops, and record each find
  real hit_symbol[$];
  real start_symbol;
  bit start_seen;
  logic survey_marker;

  always @(posedge clk) begin
    if (!rst_n) begin
      dmp_restart   <= 1'b0;
      survey_marker <= 1'b0;
    end else begin
      survey_marker <= marker_lock;
      dmp_restart   <= survey && marker_lock && !survey_marker;
      if (marker_lock && !survey_marker) hit_symbol.push_back(burst_symbol(clock_count));
      if (trk_start && !start_seen) begin
        start_seen   <= 1'b1;
        start_symbol <= burst_symbol(clock_count);
      end
    end
  end

  // count restarts, losses and slips of the burst
  int unsigned starts;
  int unsigned starts_after_loss;
  int unsigned losses;
  int unsigned slips;
  int unsigned marker_slips;
  int unsigned markers_lost;
  int unsigned uncorrectable;
  int unsigned track_exits;
  int unsigned reentry_errors;
  logic [2:0] previous_state;
  logic signed [NCO_W-1:0] last_good_freq;
  bit reentry_pending;
  longint unsigned loss_clock;
  longint unsigned relock_sample;

  // Count from the first event to the last data block only, because acquisition may
  // restart in the lead-in and the framer loses the marker after every burst.
  bit in_window;
  assign in_window = use_events && sample_index >= first_event_sample &&
      sample_index <= block_last[expected_count-1];

  always @(posedge clk) begin
    if (rst_n) begin
      previous_state <= acq_state;
      if (in_window) begin
        if (trk_start) starts <= starts + 1;
        if (trk_start && losses != 0) starts_after_loss <= starts_after_loss + 1;
        if (trk_slip) slips <= slips + 1;
        if (dmp_evt.slip) marker_slips <= marker_slips + 1;
        if (dmp_evt.marker_lost) markers_lost <= markers_lost + 1;
        if (previous_state == 3'd3 && acq_state != 3'd3) track_exits <= track_exits + 1;
      end
      if (ldd_evt.blk_uncorrectable) uncorrectable <= uncorrectable + 1;
      if (dropout_seen && dmp_evt.marker_lock && sample_index >= dropout_end && relock_sample == 0)
        relock_sample <= sample_index;
      if (trk_lock) last_good_freq <= freq_offset;
      if (trk_loss) begin
        if (in_window) losses <= losses + 1;
        loss_clock <= clock_count;
        reentry_pending <= (acq_state == 3'd3);
        $display("%0t: loss of lock at sample %0d, last good frequency %0d", $time, sample_index,
                 last_good_freq);
      end

      // re-entry takes the last good frequency
      if (reentry_pending && acq_state == 3'd0) begin
        reentry_pending <= 1'b0;
        if (freq_offset != last_good_freq) begin
          reentry_errors <= reentry_errors + 1;
          $display("%0t: search entered at frequency %0d, last good frequency %0d", $time,
                   freq_offset, last_good_freq);
        end
      end

      // a loss of lock sends the framer back to the search
      if (loss_clock != 0 && clock_count == loss_clock + 64 && marker_lock) begin
        reentry_errors <= reentry_errors + 1;
        $display("%0t: framer still locked 64 clocks after the loss of lock", $time);
      end
    end
  end

  // End of every hand-off that neither tracking nor the framer locks, at the bound of the
  // acquisition chapter, to within one power block of 32 CIC samples either way
  localparam real BOUND_SYMBOLS = 2048.0;
  localparam real POWER_BLOCK_SYMBOLS = IS_SMALL ? 4.0 : 32.0 * 5.0 / 24.0;
  bit check_bound;
  longint unsigned unlocked_clock;
  longint unsigned last_loss_clock;
  int unsigned bound_exits = 0;
  int unsigned bound_errors = 0;
  bit overdue_seen;

  function automatic real clocks_to_symbols(longint unsigned clocks);
    return real'(clocks) / (real'(CLKS_PER_SAMPLE) * samples_per_symbol);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      unlocked_clock <= clock_count;
      last_loss_clock <= 0;
      overdue_seen <= 1'b0;
    end else if (check_bound) begin
      real held_symbols;
      held_symbols = clocks_to_symbols(clock_count - unlocked_clock);
      if (acq_state != 3'd3 || trk_start || trk_lock || marker_lock) unlocked_clock <= clock_count;
      if (trk_loss) last_loss_clock <= clock_count;

      // a re-entry on a loss of lock is not a bound exit
      if (previous_state == 3'd3 && acq_state != 3'd3 && !trk_lock && !marker_lock &&
          clock_count > last_loss_clock + 8) begin
        bound_exits++;
        $display("%0t: hand-off ended without lock after %0.1f symbols, state %0d", $time,
                 held_symbols, acq_state);
        if (held_symbols < BOUND_SYMBOLS - POWER_BLOCK_SYMBOLS - 1.0 ||
            held_symbols > BOUND_SYMBOLS + POWER_BLOCK_SYMBOLS + 1.0) begin
          bound_errors++;
          $display("%0t: expected the end after %0.0f symbols", $time, BOUND_SYMBOLS);
        end
      end
      if (previous_state == 3'd3 && acq_state == 3'd3 && !trk_lock && !marker_lock && !overdue_seen &&
          held_symbols > BOUND_SYMBOLS + POWER_BLOCK_SYMBOLS + 1.0) begin
        overdue_seen <= 1'b1;
        bound_errors++;
        $display("%0t: still tracking without lock %0.1f symbols after the hand-off", $time,
                 held_symbols);
      end
    end
  end

  // Carrier bound of the acquisition chapter: a hand-off that tracking does not lock within
  // 4,096 symbols ends or starts again then, whatever the framer holds. An earlier end
  // must be one of the bound above, 2,048 symbols without lock of either kind.
  localparam real CARRIER_SYMBOLS = 4096.0;
  bit check_carrier;
  longint unsigned carrier_clock;
  longint unsigned quiet_clock;
  longint unsigned carrier_loss_clock;
  int unsigned carrier_exits = 0;
  int unsigned carrier_errors = 0;
  bit carrier_overdue;

  always @(posedge clk) begin
    if (!rst_n) begin
      carrier_clock <= clock_count;
      quiet_clock <= clock_count;
      carrier_loss_clock <= 0;
      carrier_overdue <= 1'b0;
    end else if (check_carrier) begin
      real held_symbols;
      real quiet_symbols;
      bit  ended;
      held_symbols  = clocks_to_symbols(clock_count - carrier_clock);
      quiet_symbols = clocks_to_symbols(clock_count - quiet_clock);
      if (acq_state != 3'd3 || trk_start || trk_lock) carrier_clock <= clock_count;
      if (acq_state != 3'd3 || trk_start || trk_lock || marker_lock) quiet_clock <= clock_count;
      if (trk_loss) carrier_loss_clock <= clock_count;

      ended = previous_state == 3'd3 && (acq_state != 3'd3 || trk_start) && !trk_lock &&
          clock_count > carrier_loss_clock + 8;
      if (ended && held_symbols >= CARRIER_SYMBOLS - POWER_BLOCK_SYMBOLS - 1.0) begin
        carrier_exits++;
        $display("%0t: hand-off without carrier lock %s after %0.1f symbols, marker lock %0b",
                 $time, acq_state == 3'd3 ? "started again" : "ended", held_symbols, marker_lock);
        if (held_symbols > CARRIER_SYMBOLS + POWER_BLOCK_SYMBOLS + 1.0) carrier_errors++;
      end else if (ended && acq_state != 3'd3 &&
                   quiet_symbols < BOUND_SYMBOLS - POWER_BLOCK_SYMBOLS - 1.0) begin
        carrier_errors++;
        $display("%0t: hand-off ended after %0.1f symbols, %0.1f without marker lock", $time,
                 held_symbols, quiet_symbols);
      end
      if (previous_state == 3'd3 && acq_state == 3'd3 && !trk_lock && !carrier_overdue &&
          held_symbols > CARRIER_SYMBOLS + POWER_BLOCK_SYMBOLS + 1.0) begin
        carrier_overdue <= 1'b1;
        carrier_errors++;
        $display("%0t: still tracking without carrier lock %0.1f symbols after the hand-off",
                 $time, held_symbols);
      end
    end
  end

  // collect decoded blocks and match them to the sent ones in order
  logic [63:0] beat_data[16];
  int unsigned beat_count;

  always @(posedge clk) begin
    if (rst_n && dec_valid) begin
      beat_data[beat_count] = dec.data;
      beat_count = beat_count + 1;
      if (dec.last) begin
        check_block(dec.info.hdr, dec.info.uncorrectable || dec.info.mem_error, beat_count);
        beat_count = 0;
      end
    end
  end

  function automatic void check_block(mg_blk_hdr_t header, bit flagged, int unsigned beats);
    int unsigned found = MAX_BLOCKS;
    if (flagged) begin
      decoded_flagged++;
      return;
    end
    for (int unsigned j = next_expected; j < expected_count && found == MAX_BLOCKS; j++) begin
      bit same = (expected_word[j] == header) && (beats == 16);
      for (int unsigned w = 0; w < 16 && same; w++) same = (expected_data[j][w] == beat_data[w]);
      if (same) found = j;
    end
    if (found == MAX_BLOCKS) begin
      decoded_bad++;
      $display("%0t: block with header %02h matches no sent block", $time, header);
      if (next_expected < expected_count) begin
        int unsigned differ;
        differ = 0;
        for (int unsigned w = 0; w < beats && w < 16; w++) begin
          differ += $countones(beat_data[w] ^ expected_data[next_expected][w]);
        end
        $display("  %0d bits differ from block %0d (header %02h)", differ, next_expected,
                 expected_word[next_expected]);
      end
    end else begin
      block_good[found] = 1'b1;
      block_done_sample[found] = sample_index;
      decoded_good++;
      next_expected = found + 1;
    end
  endfunction

  // load one burst description
  string directory;
  int unsigned bursts;
  int unsigned burst_samples;
  int unsigned burst_start_sample;
  int unsigned noise_step_sample;

  // Sent markers of a channel burst: last marker symbol and header word of each block.
  // A marker event counts at a sent marker from the model's delay minus its tolerance to
  // that delay plus its tolerance and PIPELINE_CLOCKS, because the model leaves out the
  // pipeline latency. The unit chapters give 75 clocks from a converter sample to the
  // framer's decision without the equalizer.
  localparam int unsigned MAX_MARKERS = 64;
  localparam real PIPELINE_CLOCKS = 128.0;
  int unsigned marker_count = 0;
  longint marker_end[MAX_MARKERS];
  logic [5:0] marker_word[MAX_MARKERS];
  real lock_delay;
  real position_tolerance;

  task automatic load_markers();
    int fd;
    int code;
    fd = $fopen({directory, "/markers.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/markers.txt", directory);
    code = $fscanf(fd, "%d %f %f", marker_count, lock_delay, position_tolerance);
    if (code != 3 || marker_count > MAX_MARKERS || marker_count < 2)
      $fatal(1, "malformed %s/markers.txt", directory);
    for (int unsigned k = 0; k < marker_count; k++) begin
      code = $fscanf(fd, "%d %h", marker_end[k], marker_word[k]);
      if (code != 2) $fatal(1, "short marker list in %s/markers.txt", directory);
    end
    $fclose(fd);
  endtask

  // symbols from the start of the burst as sent, clock offset included
  function automatic real burst_symbol(longint unsigned clock);
    real sample;
    sample = real'(burst_start_sample) +
        real'(longint'(clock) - longint'(burst_start_clock)) / real'(CLKS_PER_SAMPLE);
    return (sample * clock_ratio - real'(burst_start_sample)) / samples_per_symbol;
  endfunction

  // offset of a marker event from a sent marker
  function automatic real marker_offset(real position, int unsigned k);
    return position - (real'(marker_end[k]) + lock_delay);
  endfunction

  // sent marker whose window holds a marker event, or -1
  function automatic int marker_at(real position);
    real late;
    late = position_tolerance + PIPELINE_CLOCKS / (real'(CLKS_PER_SAMPLE) * samples_per_symbol);
    for (int unsigned k = 0; k < marker_count; k++) begin
      real offset;
      offset = marker_offset(position, k);
      if (offset >= -position_tolerance && offset <= late) return int'(k);
    end
    return -1;
  endfunction

  task automatic load_expected(input string stem);
    int fd;
    int code;
    fd = $fopen({stem, "_info.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_info.txt", stem);
    begin
      int unsigned sps_milli;
      code = $fscanf(
          fd,
          "%d %d %d %d %d",
          burst_start_sample,
          sps_milli,
          expected_count,
          burst_samples,
          noise_step_sample
      );
      if (code != 5) $fatal(1, "malformed %s_info.txt", stem);
      samples_per_symbol = real'(sps_milli) / 1000.0;
    end
    $fclose(fd);
    if (expected_count > MAX_BLOCKS) $fatal(1, "too many blocks in %s", stem);
    fd = $fopen({stem, "_blocks.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_blocks.txt", stem);
    for (int unsigned j = 0; j < expected_count; j++) begin
      code = $fscanf(fd, "%h", expected_word[j]);
      for (int unsigned w = 0; w < 16; w++) code = $fscanf(fd, "%h", expected_data[j][w]);
      if (code != 1) $fatal(1, "short block list in %s", stem);
      block_good[j] = 1'b0;
      block_hit[j]  = 1'b0;
    end
    $fclose(fd);
    if (use_events) load_events(stem);
  endtask

  task automatic load_events(input string stem);
    int fd;
    int code;
    int unsigned count;
    string kind;
    longint unsigned first;
    longint unsigned second;
    fd = $fopen({stem, "_events.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_events.txt", stem);
    code = $fscanf(fd, "%d", count);
    if (code != 1) $fatal(1, "malformed %s_events.txt", stem);
    jump_count = 0;
    dropout_seen = 1'b0;
    first_event_sample = '1;
    for (int unsigned e = 0; e < count; e++) begin
      code = $fscanf(fd, "%s %d %d", kind, first, second);
      if (code != 3) $fatal(1, "malformed event %0d in %s_events.txt", e, stem);
      if (first < first_event_sample) first_event_sample = first;
      if (kind == "jump" && second < expected_count) begin
        block_hit[second] = 1'b1;
        jump_count++;
      end else if (kind == "dropout" && !dropout_seen) begin
        dropout_seen  = 1'b1;
        dropout_first = first;
        dropout_end   = second;
      end else begin
        $fatal(1, "unsupported event %s %0d %0d in %s_events.txt", kind, first, second, stem);
      end
    end
    for (int unsigned j = 0; j < expected_count; j++) begin
      code = $fscanf(fd, "%d %d", block_first[j], block_last[j]);
      if (code != 2) $fatal(1, "short block timing in %s_events.txt", stem);
    end
    $fclose(fd);
  endtask

  // feed one converter sample every CLKS_PER_SAMPLE clocks
  task automatic run_burst(input string stem);
    int fd;
    int code;
    int sample_re;
    int sample_im;
    fd = $fopen({stem, "_samples.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_samples.txt", stem);
    for (int unsigned n = 0; n < burst_samples; n++) begin
      code = $fscanf(fd, "%d %d", sample_re, sample_im);
      if (code != 2) $fatal(1, "short sample file %s at %0d", stem, n);
      @(negedge clk);
      adc_valid = 1'b1;
      adc.re = CONV_W'(sample_re);
      adc.im = CONV_W'(sample_im);
      sample_index = n;
      if (use_events && n == first_event_sample) event_locked = marker_lock;
      if (n == burst_start_sample) burst_start_clock = clock_count;

      // record the marker lock at the noise step, bursts without it leave the FER
      if (noise_step_sample != 0 && n == noise_step_sample) begin
        acquired = marker_lock;
        $display("%0t: noise step at sample %0d, marker lock %0b", $time, n, marker_lock);
      end
      @(negedge clk);
      adc_valid = 1'b0;
      repeat (CLKS_PER_SAMPLE - 2) @(negedge clk);
      if (n % 200000 == 0 && n > 0) begin
        $display(
            "%0t: sample %0d of %0d, acq state %0d, trk lock %0b, marker lock %0b, %0d clocks, %0d s",
            $time, n, burst_samples, acq_state, trk_lock, marker_lock, clock_count, wall_seconds());
      end
    end
    $fclose(fd);

    // let the decoder finish the last block
    adc_valid = 1'b0;
    repeat (60000) @(negedge clk);
  endtask

  // acquisition bursts: one transmitter burst through a seeded channel each time
  real tx_re[$];
  real tx_im[$];
  real tx_power;
  real channel_esn0;
  real channel_cfo;
  real channel_ppm;
  real channel_fs;
  real channel_rs;
  bit stop_at_lock;

  task automatic load_transmitter();
    int fd;
    int code;
    int unsigned count;
    int unsigned sps_milli;
    int unsigned bursts_in_file;
    int sample_re;
    int sample_im;
    fd = $fopen({directory, "/channel.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/channel.txt", directory);
    code = $fscanf(
        fd,
        "%d %d %d %f %f %f %f %f %f %d",
        count,
        burst_start_sample,
        sps_milli,
        channel_fs,
        channel_rs,
        tx_power,
        channel_esn0,
        channel_cfo,
        channel_ppm,
        bursts_in_file
    );
    $fclose(fd);
    if (code != 10) $fatal(1, "malformed %s/channel.txt", directory);
    samples_per_symbol = real'(sps_milli) / 1000.0;
    clock_ratio = 1.0 + channel_ppm * 1.0e-6;
    load_markers();

    // noise alone has no marker, so every lock is false
    if (noise_only) marker_count = 0;
    fd = $fopen({directory, "/tx.txt"}, "r");
    for (int unsigned n = 0; n < count; n++) begin
      code = $fscanf(fd, "%d %d", sample_re, sample_im);
      tx_re.push_back(real'(sample_re));
      tx_im.push_back(real'(sample_im));
    end
    $fclose(fd);
    burst_samples  = count;
    expected_count = 0;
  endtask

  task automatic run_channel_burst(input int unsigned seed);
    mg_channel channel;
    real re;
    real im;
    int unsigned fed = 0;
    channel = new(channel_fs, channel_rs, seed);
    channel.cfo_hz = channel_cfo;
    channel.ppm = channel_ppm;
    channel.reset();
    channel.set_noise(channel_esn0, tx_power);
    channel.gain = 512.0 / $sqrt(tx_power + channel.noise_power);
    for (int unsigned n = 0; n < tx_re.size() && !(stop_at_lock && lock_seen); n++) begin
      if (noise_only) channel.put(0.0, 0.0);
      else channel.put(tx_re[n], tx_im[n]);
      while (channel.get(
          re, im
      )) begin
        @(negedge clk);
        adc_valid = 1'b1;
        adc.re = CONV_W'(mg_channel::quantize(re));
        adc.im = CONV_W'(mg_channel::quantize(im));
        if (fed == burst_start_sample) burst_start_clock = clock_count;
        fed++;
        if (fed % 100000 == 0) begin
          $display(
              "%0t: sample %0d of %0d, acq state %0d, trk lock %0b, marker lock %0b, %0d clocks, %0d s",
              $time, fed, tx_re.size(), acq_state, trk_lock, marker_lock, clock_count,
              wall_seconds());
        end
        @(negedge clk);
        adc_valid = 1'b0;
        repeat (CLKS_PER_SAMPLE - 2) @(negedge clk);
      end
    end
    repeat (2000) @(negedge clk);
  endtask

  // check the blocks and the restarts around the channel events of one burst
  function automatic int unsigned check_events(int unsigned burst, bit counted);
    int unsigned failures_before = event_failures;
    int unsigned errors = 0;
    int unsigned coded_hits = 0;
    int unsigned uncoded_hits = 0;
    int unsigned first_good = MAX_BLOCKS;
    bit restarted;
    longint unsigned recover_sample;
    recover_sample = dropout_end + longint'(recover_symbols * samples_per_symbol);
    required_count = 0;

    // data blocks: a jump loses its own block only, a dropout those up to the recovery time
    for (int unsigned j = 0; j < expected_count; j++) begin
      bit required;
      required = !block_hit[j] && (!dropout_seen || block_last[j] < dropout_first ||
                                   block_first[j] >= recover_sample);
      if (block_hit[j]) begin
        if (expected_word[j][1:0] != 2'd0) coded_hits++;
        else uncoded_hits++;
        if (block_good[j]) begin
          event_failures++;
          $display("burst %0d: block %0d decoded good across the phase jump", burst, j);
        end
      end
      if (required) required_count++;
      if (required && !block_good[j]) begin
        errors++;
        $display("burst %0d: block %0d (samples %0d to %0d) lost", burst, j, block_first[j],
                 block_last[j]);
      end
      if (dropout_seen && block_good[j] && block_first[j] >= dropout_end && first_good == MAX_BLOCKS)
        first_good = j;
    end

    // a jump costs its block, flagged when coded, and nothing else
    if (jump_count != 0 && !dropout_seen) begin
      $display("burst %0d: %0d jumps, %0d flagged and %0d wrong blocks, %0d uncorrectable events",
               burst, jump_count, decoded_flagged, decoded_bad, uncorrectable);
      if (decoded_flagged != coded_hits || uncorrectable != coded_hits ||
          decoded_bad != uncoded_hits) begin
        event_failures++;
        $display("burst %0d: expected %0d flagged and %0d wrong blocks", burst, coded_hits,
                 uncoded_hits);
      end
    end

    $display(
        "burst %0d: after the first event %0d starts, %0d losses, %0d loop slips, %0d slips at the marker, %0d marker losses, %0d exits from track",
        burst, starts, losses, slips, marker_slips, markers_lost, track_exits);

    // every slip counts once, from the loop or from the marker
    if ($test$plusargs("slips_from_jumps")) expected_slips = int'(jump_count);
    if (expected_slips >= 0 && slips + marker_slips != expected_slips) begin
      event_failures++;
      $display("burst %0d: %0d slips counted, expected %0d", burst, slips + marker_slips,
               expected_slips);
    end
    restarted = starts != 0 || losses != 0 || markers_lost != 0 || track_exits != 0;
    if ($test$plusargs("no_restart") && restarted) begin
      event_failures++;
      $display("burst %0d: acquisition or the framer restarted", burst);
    end
    if ($test$plusargs("lock_loss")) begin
      if (losses == 0 || starts_after_loss == 0 || reentry_errors != 0) begin
        event_failures++;
        $display("burst %0d: no loss of lock, no restart after it, or a faulty re-entry", burst);
      end
    end

    // recovery time after the dropout
    if (dropout_seen && counted) dropout_bursts++;
    if (dropout_seen) begin
      if (relock_sample != 0) begin
        $display("burst %0d: marker lock again %0.1f symbols after the dropout", burst,
                 real'(relock_sample - dropout_end) / samples_per_symbol);
      end
      if (first_good == MAX_BLOCKS) begin
        event_failures++;
        $display("burst %0d: no good block after the dropout", burst);
      end else begin
        real symbols;
        real delivered;
        symbols   = real'(block_first[first_good] - dropout_end) / samples_per_symbol;
        delivered = real'(block_done_sample[first_good] - dropout_end) / samples_per_symbol;
        $display(
            "burst %0d: first good block %0d starts %0.1f symbols after the dropout, delivered after %0.1f",
            burst, first_good, symbols, delivered);
        if (counted) begin
          recoveries++;
          recover_sum += symbols;
          if (symbols > recover_worst) recover_worst = symbols;
        end
      end
    end
    if (!counted) event_failures = failures_before;
    return errors;
  endfunction

  // First lock of a burst: at a sent marker and with its header, or false
  int unsigned true_locks = 0;
  int unsigned false_locks = 0;

  function automatic bit classify_lock(int unsigned burst);
    int k;
    if (!check_position) return 1'b1;
    k = marker_at(lock_symbols);
    if (k < 0) begin
      $display("burst %0d: false lock at %0.1f symbols, at no sent marker", burst, lock_symbols);
      return 1'b0;
    end
    if (lock_word != marker_word[k]) begin
      $display("burst %0d: false lock at marker %0d, header %02h read, %02h sent", burst, k,
               lock_word, marker_word[k]);
      return 1'b0;
    end
    $display("burst %0d: lock at marker %0d, %0.1f symbols after its last symbol, header %02h",
             burst, k, lock_symbols - real'(marker_end[k]), lock_word);
    return 1'b1;
  endfunction

  // Survey of one burst: markers that pass from survey_settle symbols after tracking starts
  // up to one block after lock_max, the finds among them, and finds at no sent marker
  int unsigned survey_markers = 0;
  int unsigned survey_found = 0;
  int unsigned survey_false = 0;
  int unsigned survey_alarmed = 0;
  int unsigned survey_bursts = 0;
  int unsigned noise_handoffs = 0;
  real survey_settle;

  function automatic void tally_survey(int unsigned burst, real last_symbol);
    real settled;
    int unsigned markers = 0;
    int unsigned found = 0;
    int unsigned wrong = 0;
    if (!start_seen) begin
      $display("burst %0d: tracking never started, left out of the survey", burst);
      return;
    end
    settled = start_symbol + survey_settle;
    for (int unsigned k = 0; k < marker_count; k++) begin
      real at;
      at = real'(marker_end[k]) + lock_delay;
      if (at >= settled && at <= last_symbol) begin
        bit hit = 1'b0;
        markers++;
        foreach (hit_symbol[h]) if (marker_at(hit_symbol[h]) == int'(k)) hit = 1'b1;
        if (hit) found++;
      end
    end
    foreach (hit_symbol[h]) begin
      if (hit_symbol[h] >= settled && marker_at(hit_symbol[h]) < 0) begin
        wrong++;
        $display("burst %0d: marker found at %0.1f symbols, at no sent marker", burst,
                 hit_symbol[h]);
      end
    end
    $display("burst %0d: tracking starts at %0.1f symbols, %0d of %0d markers found, %0d false finds",
             burst, start_symbol, found, markers, wrong);
    survey_bursts++;
    survey_markers += markers;
    survey_found += found;
    survey_false += wrong;
    if (wrong != 0) survey_alarmed++;
  endfunction

  // watchdog
  longint unsigned watchdog_limit;
  initial begin
    wait (watchdog_limit != 0);
    while (clock_count < watchdog_limit) @(posedge clk);
    $fatal(1, "watchdog: %0d clocks", clock_count);
  end

  real fer_limit;
  real lock_limit;
  real lock_fraction;
  int unsigned require_all;
  int unsigned first_burst;

  initial begin
    int fd;
    int code;
    int unsigned rate_div;
    int unsigned modulation;
    int unsigned rolloff;
    if (!$value$plusargs("stream=%s", directory)) $fatal(1, "+stream=DIR is required");
    if (!$value$plusargs("fer_max=%f", fer_limit)) fer_limit = 0.0;
    if (!$value$plusargs("lock_max=%f", lock_limit)) lock_limit = 1.0e9;
    if (!$value$plusargs("lock_fraction=%f", lock_fraction)) lock_fraction = 1.0;
    stop_at_lock = $test$plusargs("stop_at_lock");
    use_events   = $test$plusargs("events");
    if (!$value$plusargs("recover_symbols=%f", recover_symbols)) recover_symbols = 1500.0;
    if (!$value$plusargs("slips=%d", expected_slips)) expected_slips = -1;
    check_bound = $test$plusargs("handoff_bound");
    check_carrier = $test$plusargs("carrier_bound");
    survey = $test$plusargs("survey");
    noise_only = $test$plusargs("noise_only");
    check_position = $test$plusargs("channel");
    if (!$value$plusargs("first_burst=%d", first_burst)) first_burst = 0;
    if (!$value$plusargs("survey_settle=%f", survey_settle)) survey_settle = 400.0;
    fd = $fopen({directory, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/config.txt", directory);
    code = $fscanf(fd, "%d %d %d %d", bursts, rate_div, modulation, rolloff);
    $fclose(fd);

    // settings of the unit specifications
    rx_phy = '{
        chan_freq: '0,
        rate_div: RATE_DIV_W'(rate_div),
        modulation: mg_mod_e'(modulation),
        rolloff: mg_rolloff_e'(rolloff)
    };
    dfe_cfg = '{agc_target: 16'd2896, agc_step: 4'd4, dc_shift: 4'd15};
    // Take the suggested acquisition settings, or those for Es/N0 3 dB of the
    // acquisition chapter where a test names them
    begin
      int unsigned detect_ratio = 5120;
      int unsigned settle_symbols = 150;
      void'($value$plusargs("detect_ratio=%d", detect_ratio));
      void'($value$plusargs("settle_symbols=%d", settle_symbols));
      acq_cfg = '{
          detect_ratio: 16'(detect_ratio),
          fll_gain: 16'd9830,
          settle_symbols: 16'(settle_symbols),
          leadin_symbols: 16'd1500
      };
    end
    trk_cfg = '{
        timing_kp: 4'(IS_SMALL ? 5 : 6),
        timing_ki: 4'(IS_SMALL ? 7 : 8),
        carrier_kp: 4'd3,
        carrier_ki: 4'd10,
        cma_step: 4'd8,
        lms_step: 4'd10,
        lock_threshold: 16'd568,
        lock_symbols: 16'd1024
    };
    dmp_cfg = '{marker_threshold: 6'd32, flywheel_misses: 4'd4};
    ldd_cfg = '{max_iter: ITER_W'(30)};
    $display("receive chain: %0d bursts, R %0d, modulation %0d, roll-off code %0d", bursts,
             rate_div, modulation, rolloff);

    for (int unsigned b = first_burst; b < first_burst + bursts; b++) begin
      string stem;
      stem = $sformatf("%s/burst%0d", directory, b - first_burst);
      if ($test$plusargs("channel")) begin
        if (b == first_burst) load_transmitter();
      end else begin
        load_expected(stem);
      end
      watchdog_limit = clock_count + longint'(burst_samples + 20000) * CLKS_PER_SAMPLE + 200000;

      // reset the chain before every burst
      rst_n = 1'b0;
      repeat (5) @(negedge clk);
      next_expected = 0;
      decoded_good = 0;
      decoded_bad = 0;
      decoded_flagged = 0;
      headers = 0;
      beat_count = 0;
      lock_seen = 1'b0;
      lock_pending = 1'b0;
      lock_symbols = 0.0;
      lock_word = '0;
      hit_symbol.delete();
      start_seen = 1'b0;
      start_symbol = 0.0;
      burst_start_clock = 0;
      acquired = 1'b1;
      event_locked = 1'b0;
      sample_index = 0;
      starts = 0;
      starts_after_loss = 0;
      losses = 0;
      slips = 0;
      marker_slips = 0;
      markers_lost = 0;
      uncorrectable = 0;
      track_exits = 0;
      reentry_errors = 0;
      reentry_pending = 1'b0;
      loss_clock = 0;
      relock_sample = 0;
      previous_state = 3'd0;
      rst_n = 1'b1;
      if ($test$plusargs("channel")) run_channel_burst(b + 1);
      else run_burst(stem);

      // tally the burst
      begin
        int unsigned errors;
        int unsigned counted;
        errors = 0;
        // bursts not yet framed at the first event leave the tally, as at the noise step
        if (use_events && $test$plusargs("locked_at_event") && !event_locked) acquired = 1'b0;
        if (use_events) errors = check_events(b, acquired);
        else for (int unsigned j = 0; j < expected_count; j++) if (!block_good[j]) errors++;
        counted = use_events ? required_count : expected_count;
        if (acquired) begin
          total_blocks += counted;
          total_errors += errors;
        end else begin
          bursts_excluded++;
          $display("burst %0d: no marker lock at the %s, left out of the FER", b,
                   use_events ? "first channel event" : "noise step");
        end
        // a false first lock is a missed burst
        if (lock_seen) begin
          bursts_locked++;
          if (classify_lock(b)) begin
            true_locks++;
            lock_sum += lock_symbols;
            if (lock_symbols > lock_worst) lock_worst = lock_symbols;
            if (lock_symbols <= lock_limit) bursts_in_time++;
          end else begin
            false_locks++;
          end
        end
        if (survey) tally_survey(b, lock_limit + real'(marker_end[1] - marker_end[0]));
        if (noise_only && start_seen) noise_handoffs++;
        $display(
            "burst %0d: marker lock %s at %0.1f symbols, %0d headers, %0d of %0d blocks good, %0d bad, %0d flagged, %0d clocks, %0d s",
            b, lock_seen ? "yes" : "no", lock_symbols, headers, counted - errors, counted,
            decoded_bad, decoded_flagged, clock_count, wall_seconds());
      end
    end

    // summary and verdict
    begin
      real fer;
      real in_time;
      fer = total_blocks ? real'(total_errors) / real'(total_blocks) : 1.0;
      in_time = real'(bursts_in_time) / real'(bursts);
      $display("FER %0.4f (%0d of %0d blocks lost, %0d bursts left out)", fer, total_errors,
               total_blocks, bursts_excluded);
      $display(
          "marker lock in %0d of %0d bursts, %0d false, %0d %swithin %0.0f symbols (%0.3f), mean %0.1f, worst %0.1f",
          bursts_locked, bursts, false_locks, bursts_in_time,
          check_position ? "at a sent marker " : "(position not checked) ", lock_limit, in_time,
          true_locks ? lock_sum / true_locks : 0.0, lock_worst);
      if (survey) begin
        $display("survey of %0d bursts: %0d of %0d markers found, %0d false finds in %0d bursts",
                 survey_bursts, survey_found, survey_markers, survey_false, survey_alarmed);
      end

      // totals for the summary over parallel runs
      $display(
          "RESULT bursts=%0d locked=%0d false_locks=%0d in_time=%0d blocks=%0d errors=%0d survey_bursts=%0d markers=%0d found=%0d alarmed=%0d",
          bursts, bursts_locked, false_locks, bursts_in_time, total_blocks, total_errors,
          survey_bursts, survey_markers, survey_found, survey_alarmed);
      if (use_events && dropout_bursts != 0) begin
        $display(
            "recovery in %0d bursts, mean %0.1f, worst %0.1f symbols from the end of the dropout",
            recoveries, recoveries ? recover_sum / recoveries : 0.0, recover_worst);
      end
      if (check_bound) begin
        int unsigned min_exits;
        if (!$value$plusargs("min_bound_exits=%d", min_exits)) min_exits = 1;
        $display("%0d hand-offs ended without lock, %0d outside the bound", bound_exits,
                 bound_errors);
        if (bound_errors != 0 || bound_exits < min_exits)
          $fatal(
              1,
              "%0d hand-offs ended without lock, %0d needed, %0d outside the bound",
              bound_exits,
              min_exits,
              bound_errors
          );
      end
      if (check_carrier) begin
        int unsigned min_exits;
        if (!$value$plusargs("min_carrier_exits=%d", min_exits)) min_exits = 1;
        $display("%0d hand-offs ended or started again without carrier lock, %0d faults",
                 carrier_exits, carrier_errors);
        if (carrier_errors != 0 || carrier_exits < min_exits)
          $fatal(
              1,
              "%0d hand-offs ended without carrier lock, %0d needed, %0d faults",
              carrier_exits,
              min_exits,
              carrier_errors
          );
      end
      // cover points, also for the runs outside the coverage run
      $display("cover point tb_mg_rxchain.lock_at_sent_marker %0.1f",
               check_position && bursts_in_time != 0 ? 100.0 : 0.0);
      $display("cover point tb_mg_rxchain.survey_marker_found %0.1f",
               survey_found != 0 ? 100.0 : 0.0);
      $display("cover point tb_mg_rxchain.noise_handed_to_tracking %0.1f",
               noise_handoffs != 0 ? 100.0 : 0.0);
      if (event_failures != 0) $fatal(1, "%0d event checks failed", event_failures);
      if (total_blocks == 0 && !$test$plusargs("channel")) $fatal(1, "no data block was counted");
      if (fer > fer_limit) $fatal(1, "FER %0.4f above the limit %0.4f", fer, fer_limit);
      if (in_time < lock_fraction)
        $fatal(1, "marker lock in time in %0.3f of bursts, below %0.3f", in_time, lock_fraction);
      $display("TEST PASSED");
      $finish;
    end
  end

  // Cover points
  lock_at_sent_marker :
  cover property (@(posedge clk) check_position && bursts_in_time != 0);
  survey_marker_found :
  cover property (@(posedge clk) survey_found != 0);
  noise_handed_to_tracking :
  cover property (@(posedge clk) noise_only && noise_handoffs != 0);

endmodule
