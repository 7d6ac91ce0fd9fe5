// Acquisition pull-state testbench

`timescale 1ns / 1ps

module tb_mg_acq_pull;
  import mg_pkg::*;

  localparam int BLOCK = 32;
  localparam int RATE = HAIL_RATE_DIV;
  localparam int CLOCKS_PER_SAMPLE = IS_SMALL ? 15 * RATE : 4 * RATE;
  localparam real SPS = IS_SMALL ? 8.0 : 4.8;
  localparam int TAPS = IS_SMALL ? 17 : 11;
  localparam real ROLLOFF = 0.35;
  localparam int DETECT_RATIO = 5120;
  localparam int FLL_GAIN = 9830;
  localparam int SETTLE_SYMBOLS = 150;
  localparam int LOST_BLOCKS = 8;
  localparam int GEAR_BLOCKS = 6;
  localparam int GEAR_MAX = 4;
  localparam int GEAR_TRACKING = 5;
  // FLL steps after the hand-off before the framer reports a marker
  localparam int STEPS_AFTER = 10;
  localparam int SETTLE_LOW = 6554;
  localparam int SETTLE_HIGH = 13107;
  localparam int FLOOR_BLOCKS = 300;
  localparam real PI = 3.14159265358979;
  localparam longint WATCHDOG = 64'd8_000_000;

  // A tone at this frequency (cycles per CIC sample) gives a discriminator
  // near +0.1, which stays settled at every gear
  localparam real TONE = IS_SMALL ? -0.0025 : -0.025;
  localparam real TONE_LEVEL = 24000.0;

  logic                    clk;
  logic                    rst_n;
  mg_phy_cfg_t             rx_phy;
  mg_acq_cfg_t             acq_cfg;
  logic                    cic_valid;
  mg_cplx_t                cic_sample;
  logic signed [NCO_W-1:0] freq_offset;
  logic                    trk_start;
  logic                    dmp_found;
  logic                    trk_lock;
  logic                    marker_lock;
  logic                    trk_freq_valid;
  logic signed [NCO_W-1:0] trk_freq_adj;
  logic                    detect;
  logic        [      2:0] state;

  int                      errors;
  longint                  cycles;

  mg_acq u_acq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rx_phy_i        (rx_phy),
      .cfg_i           (acq_cfg),
      .restart_i       (1'b0),
      .cic_valid_i     (cic_valid),
      .cic_sample_i    (cic_sample),
      .trk_lock_i      (trk_lock),
      .trk_loss_i      (1'b0),
      .marker_lock_i   (marker_lock),
      .dmp_found_i     (dmp_found),
      .trk_freq_valid_i(trk_freq_valid),
      .trk_freq_adj_i  (trk_freq_adj),
      .freq_offset_o   (freq_offset),
      .trk_start_o     (trk_start),
      .detect_o        (detect),
      .state_o         (state)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG);
  end

  task automatic fail(string message);
    $error("ERROR: %s", message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Power detector and pull-state model
  // ---------------------------------------------------------------------------

  localparam int SEARCH = 0;
  localparam int PULL = 1;

  longint level;
  longint noise_floor;
  int     floor_count;
  int     block_count;
  bit     model_detect;
  int     model_state;
  int     lost_count;
  int     pull_ends;

  function automatic void clear_model();
    level = 0;
    noise_floor = 0;
    floor_count = 0;
    block_count = 0;
    model_detect = 1'b0;
    model_state = SEARCH;
    lost_count = 0;
    pull_ends = 0;
  endfunction

  function automatic int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  function automatic int floor_log2(int value);
    return bit_length(longint'(value)) - 1;
  endfunction

  // Update level, floor and detection after a block, then the search and pull states
  function automatic void end_block(longint sum);
    int     shift;
    longint larger;

    if (block_count == 0) level = sum;
    else level = level + ((sum - level) >>> 3);
    if (model_state == SEARCH) begin
      if (floor_count == 0) begin
        noise_floor = sum;
        floor_count = 1;
      end else begin
        floor_count = (floor_count + 1 > 256) ? 256 : floor_count + 1;
        if (level < noise_floor) begin
          noise_floor = level;
        end else begin
          shift = floor_log2(floor_count);
          if (shift > 8) shift = 8;
          noise_floor = noise_floor + ((sum - noise_floor) >>> shift);
        end
      end
    end
    larger = (level > noise_floor) ? level : noise_floor;
    shift  = bit_length(larger) - 17;
    if (shift < 0) shift = 0;
    model_detect = floor_count >= 8
        && (level >> shift) * 4096 > (noise_floor >> shift) * DETECT_RATIO;
    block_count++;

    if (model_state == SEARCH) begin
      if (model_detect) begin
        model_state = PULL;
        lost_count  = 0;
      end
    end else if (model_detect) begin
      lost_count = 0;
    end else if (lost_count == LOST_BLOCKS - 1) begin
      model_state = SEARCH;
      pull_ends++;
    end else begin
      lost_count++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Band-edge discriminator and FLL model
  // ---------------------------------------------------------------------------

  int rate_mant;
  int rate_shift;

  // Table values of the rate, from the formula of the specification
  function automatic void rate_table();
    real quotient;
    quotient   = 131072.0 / (SPS * RATE);
    rate_shift = 0;
    while ($floor(quotient * (2.0 ** rate_shift) + 0.5) < 32768.0) rate_shift++;
    rate_mant = int'($floor(quotient * (2.0 ** rate_shift) + 0.5));
  endfunction

  function automatic real sinc(real x);
    if (x == 0.0) return 1.0;
    return $sin(PI * x) / (PI * x);
  endfunction

  // Discriminator for a steady tone, from the rounded filter taps
  function automatic int tone_ratio(real frequency);
    real prototype [TAPS];
    real sum;
    real edge_freq;
    real center;
    real upper_re;
    real upper_im;
    real lower_re;
    real lower_im;
    real upper;
    real lower;

    center = (TAPS - 1) / 2.0;
    sum = 0.0;
    for (int i = 0; i < TAPS; i++) begin
      real k = (i - center) * 2.0 / SPS;
      prototype[i] = sinc(ROLLOFF * k - 0.5) + sinc(ROLLOFF * k + 0.5);
      sum += prototype[i];
    end
    edge_freq = (1.0 + ROLLOFF) / (2.0 * SPS);
    upper_re  = 0.0;
    upper_im  = 0.0;
    lower_re  = 0.0;
    lower_im  = 0.0;
    for (int i = 0; i < TAPS; i++) begin
      real tap_cos = $floor(
          32768.0 * prototype[i] / sum * $cos(2.0 * PI * edge_freq * (i - center)) + 0.5
      );
      real tap_sin = $floor(
          32768.0 * prototype[i] / sum * $sin(2.0 * PI * edge_freq * (i - center)) + 0.5
      );
      real angle = -2.0 * PI * frequency * i;
      upper_re += tap_cos * $cos(angle) - tap_sin * $sin(angle);
      upper_im += tap_cos * $sin(angle) + tap_sin * $cos(angle);
      lower_re += tap_cos * $cos(angle) + tap_sin * $sin(angle);
      lower_im += tap_cos * $sin(angle) - tap_sin * $cos(angle);
    end
    upper = upper_re * upper_re + upper_im * upper_im;
    lower = lower_re * lower_re + lower_im * lower_im;
    return int'($floor(32768.0 * (upper - lower) / (upper + lower) + 0.5));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  bit     check_state;
  longint block_sum;
  int     sample_index;

  // Feed one CIC sample, with the block checks of the model
  task automatic feed(input int re, input int im);
    cic_valid <= 1'b1;
    cic_sample.re <= 16'(re);
    cic_sample.im <= 16'(im);
    @(posedge clk);
    cic_valid <= 1'b0;
    repeat (CLOCKS_PER_SAMPLE - 1) @(posedge clk);
    block_sum += longint'(re) * re + longint'(im) * im;
    sample_index++;

    // Compare in the middle of the next block, well after the update
    if (sample_index % BLOCK == BLOCK / 2 && block_count > 0) begin
      if (detect !== model_detect) begin
        fail($sformatf(
             "block %0d: detect %0b, expected %0b (level %0d, floor %0d)",
             block_count - 1,
             detect,
             model_detect,
             level,
             noise_floor
             ));
      end
      if (check_state && state !== 3'(model_state)) begin
        fail($sformatf(
             "block %0d: state %0d, expected %0d after %0d blocks without detection",
             block_count - 1,
             state,
             model_state,
             lost_count
             ));
      end
    end
    if (sample_index % BLOCK == 0) begin
      end_block(block_sum);
      block_sum = 0;
    end
  endtask

  task automatic feed_blocks(input int blocks, input int re, input int im);
    repeat (blocks * BLOCK) feed(re, im);
  endtask

  task automatic restart_from_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    clear_model();
    block_sum = 0;
    sample_index = 0;
  endtask

  // A short burst: detection for one block, then eight blocks end the pull
  task automatic short_burst_case();
    int spike;
    $display("short burst: %0d blocks of floor, one block of burst, then silence", FLOOR_BLOCKS);
    restart_from_reset();
    check_state = 1'b1;
    feed_blocks(FLOOR_BLOCKS, 1000, 0);

    // The burst block lifts the level to about 1.34 times the floor
    spike = int'($floor(1000.0 * $sqrt(3.839) + 0.5));
    feed_blocks(1, spike, 0);
    if (model_state != PULL) $fatal(1, "testbench: the burst block does not start the pull");
    feed_blocks(LOST_BLOCKS + 4, 0, 0);
    if (pull_ends != 1) $fatal(1, "testbench: the model saw %0d ends of the pull", pull_ends);
    if (freq_offset !== '0)
      fail($sformatf("frequency %0d after the pull, expected 0", freq_offset));
    $display("short burst: pull ended after %0d blocks without detection", LOST_BLOCKS);
  endtask

  // A steady tone: the FLL steps once per block, and the gear rises every sixth block
  task automatic steady_tone_case();
    int                      ratio;
    int                      expected        [$];
    int                      handoff_step;
    int                      gear;
    int                      gear_count;
    int                      smooth;
    int                      settled_samples;
    int                      steps           [$];
    int                      starts;
    int                      start_step;
    int                      worst;
    logic signed [NCO_W-1:0] last_freq;
    int                      found_at;

    rate_table();
    found_at = -1;
    ratio = tone_ratio(TONE);
    $display("steady tone: R %0d, MANT %0d, SH %0d, discriminator about %0d", RATE, rate_mant,
             rate_shift, ratio);

    // Expected FLL steps up to the hand-off
    gear = 0;
    gear_count = 0;
    smooth = 0;
    settled_samples = 0;
    handoff_step = 0;
    while (handoff_step == 0 || expected.size() < handoff_step + STEPS_AFTER) begin
      longint step = (longint'(ratio) * FLL_GAIN) >>> (16 + gear);
      expected.push_back(int'((step * rate_mant) >>> rate_shift));
      smooth = smooth + ((ratio - smooth) >>> 3);
      if (smooth < SETTLE_LOW && smooth > -SETTLE_LOW) begin
        settled_samples += BLOCK;
        if (gear_count == GEAR_BLOCKS - 1) begin
          gear_count = 0;
          if (gear < ((handoff_step != 0) ? GEAR_TRACKING : GEAR_MAX)) gear++;
        end else begin
          gear_count++;
        end
        if (handoff_step == 0 && real'(settled_samples) >= SETTLE_SYMBOLS * SPS)
          handoff_step = expected.size();
      end else begin
        settled_samples = 0;
        gear_count = 0;
        if (smooth >= SETTLE_HIGH || smooth <= -SETTLE_HIGH) gear = 0;
      end
      if (expected.size() > 200) $fatal(1, "testbench: the model never hands off");
    end

    restart_from_reset();
    check_state = 1'b0;
    feed_blocks(40, 0, 0);

    // Record each frequency step and the hand-off while the tone plays
    starts = 0;
    start_step = -1;
    last_freq = freq_offset;
    fork
      begin
        for (int n = 0; n < (handoff_step + STEPS_AFTER + 12) * BLOCK; n++) begin
          real angle = 2.0 * PI * TONE * n;
          feed(int'($floor(TONE_LEVEL * $cos(angle) + 0.5)), int'($floor(
               TONE_LEVEL * $sin(angle) + 0.5)));
        end
      end
      begin
        forever begin
          @(posedge clk);
          if (freq_offset !== last_freq) begin
            steps.push_back(int'(freq_offset - last_freq));
            last_freq = freq_offset;
          end
          if (trk_start) begin
            starts++;
            start_step = steps.size();
          end
          if (steps.size() == handoff_step + STEPS_AFTER && found_at < 0) begin
            found_at = steps.size();
            dmp_found <= 1'b1;
            @(posedge clk);
            dmp_found <= 1'b0;
          end
        end
      end
    join_any
    disable fork;

    // Compare each step, allowing for the rounding of the filters and the divider
    worst = 0;
    for (int k = 0; k < steps.size() && k < expected.size(); k++) begin
      int error = steps[k] - expected[k];
      int limit = expected[k] / 20 + 2 * (rate_mant >> rate_shift);
      if (error > worst || -error > worst) worst = (error < 0) ? -error : error;
      if (error > limit || error < -limit) begin
        fail($sformatf(
             "FLL step %0d moved the frequency by %0d, expected %0d within %0d",
             k + 1,
             steps[k],
             expected[k],
             limit
             ));
      end
    end
    // The FLL runs on after the start at up to gear 5, and the marker ends it
    if (steps.size() != handoff_step + STEPS_AFTER || found_at != handoff_step + STEPS_AFTER) begin
      fail($sformatf(
           "%0d FLL steps, marker found after %0d, expected %0d and no step after it",
           steps.size(),
           found_at,
           handoff_step + STEPS_AFTER
           ));
    end
    if (starts != 1 || start_step != handoff_step) begin
      fail($sformatf(
           "%0d hand-offs, the first with step %0d, expected one with step %0d",
           starts,
           start_step,
           handoff_step
           ));
    end
    if (state !== 3'd3) fail($sformatf("state %0d after the marker, expected 3", state));
    $display("steady tone: %0d FLL steps from %0d to %0d, hand-off with step %0d", steps.size(),
             steps.size() > 0 ? steps[0] : 0, steps.size() > 0 ? steps[$] : 0, start_step);
    $display("steady tone: steps within %0d of the model, expected %0d to %0d", worst, expected[0],
             expected[$]);
  endtask

  // Large build at R = 1: the blind start tracks without the FLL after a wait
  // of 16 power blocks, and a detection after it begins the wait again
  localparam int EARLY_BLOCKS = 16;
  localparam int EARLY_LEADIN = 100;

  task automatic early_blind_case();
    int blind_block;
    int starts[$];
    int states[$];
    int expected_first;
    int expected_second;
    int detect_block;

    // Blind timeout in power blocks of 32 CIC samples, 24 units per 5 symbols
    blind_block = (EARLY_LEADIN * 24 + 159) / 160;
    expected_first = blind_block + EARLY_BLOCKS;
    detect_block = expected_first + 4;
    expected_second = detect_block + EARLY_BLOCKS;
    $display("early blind start: blind at block %0d, starts expected at blocks %0d and %0d",
             blind_block, expected_first, expected_second);

    rx_phy.rate_div = RATE_DIV_W'(1);
    acq_cfg.leadin_symbols = 16'(EARLY_LEADIN);
    restart_from_reset();
    check_state = 1'b0;
    fork
      begin
        // Silence, then a tone that the detector sees at once over the empty floor
        feed_blocks(detect_block - 1, 0, 0);
        feed_blocks(expected_second + 4 - detect_block + 1, 4000, 0);
      end
      begin
        forever begin
          @(posedge clk);
          // The start follows the last sample of a block while it is fed
          if (trk_start) begin
            starts.push_back((sample_index + 1) / BLOCK);
            states.push_back(int'(state));
          end
        end
      end
    join_any
    disable fork;

    $display("early blind start: %0d starts, at blocks %0d and %0d", starts.size(),
             starts.size() > 0 ? starts[0] : -1, starts.size() > 1 ? starts[1] : -1);
    if (starts.size() != 2) begin
      fail($sformatf("%0d starts, expected 2", starts.size()));
    end else begin
      if (starts[0] != expected_first)
        fail($sformatf("first start in block %0d, expected %0d", starts[0], expected_first));
      if (starts[1] != expected_second)
        fail($sformatf("second start in block %0d, expected %0d", starts[1], expected_second));
      if (states[0] != 3 || states[1] != 3)
        fail($sformatf("states %p at the starts, expected 3", states));
    end
    if (freq_offset !== '0)
      fail($sformatf("frequency %0d, expected 0 without the FLL", freq_offset));
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
  endtask


  // Large build at R = 1: marker lock without carrier lock holds the 2,048-symbol bound
  // off, and the hand-off ends when four lock windows (4,096 symbols) have passed since the
  // start or the last lock, counted in whole power blocks. Without a last good frequency
  // the burst, still detected, starts the FLL. With one, tracking starts again from it.
  localparam int CARRIER_SYMBOLS = 4096;
  localparam int DETECT_BLOCK = 20;

  task automatic carrier_bound_case(input bit with_good);
    int limit_blocks;
    int start_block;
    int lock_block;
    int end_block;
    int end_state;
    int starts;
    int expected_block;
    logic signed [NCO_W-1:0] good;
    logic signed [NCO_W-1:0] end_freq;

    // Blocks of 160 units (32 CIC samples) to 4,096 symbols of 24 units per 5
    limit_blocks = (CARRIER_SYMBOLS * 24 + 159) / 160;
    $display("carrier bound%s: expected %0d power blocks after the start or the last lock",
             with_good ? " after a lock" : "", limit_blocks);

    rx_phy.rate_div = RATE_DIV_W'(1);
    restart_from_reset();
    check_state = 1'b0;
    start_block = -1;
    lock_block = -1;
    end_block = -1;
    end_state = -1;
    starts = 0;
    good = '0;
    fork
      begin
        feed_blocks(DETECT_BLOCK - 1, 0, 0);
        feed_blocks(DETECT_BLOCK + EARLY_BLOCKS + 2 * limit_blocks, 4000, 0);
      end
      begin
        forever begin
          @(posedge clk);
          if (trk_start) begin
            starts++;
            if (start_block < 0) begin
              start_block = (sample_index + 1) / BLOCK;
              marker_lock <= 1'b1;
            end else if (end_block < 0) begin
              end_block = (sample_index + 1) / BLOCK;
              end_state = int'(state);
              end_freq  = freq_offset;
            end
          end
          if (state !== 3'd3 && start_block >= 0 && end_block < 0) begin
            end_block = (sample_index + 1) / BLOCK;
            end_state = int'(state);
            end_freq  = freq_offset;
          end
          if (end_block >= 0) break;

          // Lock for a while in mid-block, with a correction while locked and one after
          if (with_good && start_block >= 0 && lock_block < 0
              && sample_index == (start_block + 10) * BLOCK + BLOCK / 2) begin
            lock_block = start_block + 10;
            trk_lock <= 1'b1;
            trk_freq_valid <= 1'b1;
            trk_freq_adj <= NCO_W'(5000);
            @(posedge clk);
            trk_freq_valid <= 1'b0;
            repeat (3) @(posedge clk);
            good = freq_offset;
            trk_lock <= 1'b0;
            trk_freq_valid <= 1'b1;
            trk_freq_adj <= NCO_W'(7000);
            @(posedge clk);
            trk_freq_valid <= 1'b0;
          end
        end
      end
    join_any
    disable fork;
    marker_lock = 1'b0;
    trk_lock = 1'b0;
    trk_freq_valid = 1'b0;

    expected_block = with_good ? lock_block + limit_blocks : start_block + limit_blocks;
    $display(
        "carrier bound: start in block %0d, end in block %0d (expected %0d), state %0d, frequency %0d",
        start_block, end_block, expected_block, end_state, end_freq);
    if (start_block != DETECT_BLOCK + EARLY_BLOCKS)
      fail($sformatf("start in block %0d, expected %0d", start_block, DETECT_BLOCK + EARLY_BLOCKS));
    if (end_block != expected_block)
      fail($sformatf("hand-off ended in block %0d, expected %0d", end_block, expected_block));
    if (with_good) begin
      // Tracking starts again from the last good frequency and stays in the track state
      if (end_state != 3 || starts != 2 || end_freq !== good || good !== NCO_W'(5000))
        fail($sformatf(
             "after the bound: state %0d, %0d starts, frequency %0d, expected 3, 2 and %0d",
             end_state,
             starts,
             end_freq,
             good
             ));
    end else begin
      // The burst is still detected, so the FLL starts in the pull state without a start
      if (end_state != 1 || starts != 1)
        fail($sformatf(
             "after the bound: state %0d, %0d starts, expected the pull and 1 start",
             end_state,
             starts
             ));
    end
    rx_phy.rate_div = RATE_DIV_W'(RATE);
  endtask

  initial begin
    cycles = 0;
    errors = 0;
    rst_n = 1'b0;
    cic_valid = 1'b0;
    cic_sample = '0;
    dmp_found = 1'b0;
    trk_lock = 1'b0;
    marker_lock = 1'b0;
    trk_freq_valid = 1'b0;
    trk_freq_adj = '0;
    rx_phy = '0;
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    rx_phy.rolloff = ROLLOFF_035;
    acq_cfg = '{
        detect_ratio: 16'(DETECT_RATIO),
        fll_gain: 16'(FLL_GAIN),
        settle_symbols: 16'(SETTLE_SYMBOLS),
        leadin_symbols: 16'd0
    };
    $display("tb_mg_acq_pull: R %0d, %0d clocks per CIC sample", RATE, CLOCKS_PER_SAMPLE);

    short_burst_case();
    steady_tone_case();
    if (!IS_SMALL) begin
      early_blind_case();
      carrier_bound_case(1'b0);
      carrier_bound_case(1'b1);
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
