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
  localparam longint WATCHDOG = 64'd40_000_000;

  // A tone at this frequency (cycles per CIC sample) gives a discriminator
  // near +0.1, which stays settled at every gear
  localparam real TONE = IS_SMALL ? -0.0025 : -0.025;
  localparam real TONE_LEVEL = 24000.0;

  logic                    clk;
  logic                    rst_n;
  logic                    restart;
  mg_phy_cfg_t             rx_phy;
  mg_acq_cfg_t             acq_cfg;
  logic                    cic_valid;
  mg_cplx_t                cic_sample;
  logic signed [NCO_W-1:0] freq_offset;
  logic                    trk_start;
  logic                    dmp_found;
  logic                    trk_lock;
  logic                    trk_loss;
  logic                    marker_lock;
  logic                    trk_freq_valid;
  logic signed [NCO_W-1:0] trk_freq_adj;
  logic                    detect;
  logic        [      2:0] state;

  int                      errors;
  longint                  cycles;

  logic                    agc_settled = 1'b1;
  logic                    blank = 1'b0;

  mg_acq u_acq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rx_phy_i        (rx_phy),
      .cfg_i           (acq_cfg),
      .restart_i       (restart),
      .cic_valid_i     (cic_valid),
      .cic_sample_i    (cic_sample),
      .agc_settled_i   (agc_settled),
      .blank_i         (blank),
      .trk_lock_i      (trk_lock),
      .trk_loss_i      (trk_loss),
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
  int     model_leadin;
  bit     model_hold;
  bit     detect_at    [int];

  function automatic void clear_model();
    level = 0;
    noise_floor = 0;
    floor_count = 0;
    block_count = 0;
    model_detect = 1'b0;
    model_state = SEARCH;
    lost_count = 0;
    pull_ends = 0;
    model_leadin = 0;
    model_hold = 1'b0;
    detect_at.delete();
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
    if (model_state == SEARCH && blank) begin
      floor_count = (floor_count + 1 > 256) ? 256 : floor_count + 1;
    end else if (model_state == SEARCH) begin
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
    detect_at[block_count] = model_detect;

    // Leave the search on a detection or at the lead-in, and with model_hold
    // set stay out of it, as the wait and track states do. A blanked input
    // returns to it.
    if (blank && model_state != SEARCH) begin
      model_state = SEARCH;
      lost_count  = 0;
    end else if (model_state == SEARCH) begin
      if (model_detect || (model_leadin > 0 && block_count >= model_leadin)) begin
        model_state = PULL;
        lost_count  = 0;
      end
    end else if (model_detect || model_hold) begin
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

  bit                      check_state;
  longint                  block_sum;
  int                      sample_index;
  int                      state_after     [int];
  logic signed [NCO_W-1:0] freq_after      [int];
  logic signed [NCO_W-1:0] last_good;
  bit                      last_good_valid;
  longint                  tone_index;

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
    if (sample_index % BLOCK == BLOCK / 2) begin
      state_after[block_count] = int'(state);
      freq_after[block_count]  = freq_offset;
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
    last_good_valid = 1'b0;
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

  // ---------------------------------------------------------------------------
  // Hand-offs that may start on noise or on a ramp
  // ---------------------------------------------------------------------------

  localparam int SYMBOL_UNITS = IS_SMALL ? 8 : 24;
  localparam int BLOCK_UNITS = IS_SMALL ? 32 : 160;
  localparam int LEADIN = 200;
  // Silence before a burst. The floor must have averaged 16 blocks, or it rises
  // as fast as the level and the burst is never detected.
  localparam int QUIET_BLOCKS = 19;
  localparam int OTHER_RATE = IS_SMALL ? 1 : 2;
  localparam real QUIET_LEVEL = 12000.0;
  localparam real LOUD_LEVEL = 24000.0;
  localparam int FLOOR_LEVEL = 1000;
  localparam int FALSE_FLOOR_BLOCKS = 64;
  localparam int GOOD_STEP = 5000;
  localparam int TRACK_STEP = 3000;
  localparam int CODE_SEARCH = 0;
  localparam int CODE_PULL = 1;
  localparam int CODE_BLIND = 2;
  localparam int CODE_TRACK = 3;

  int                      start_samples  [$];
  int                      start_states   [$];
  logic signed [NCO_W-1:0] start_freqs    [$];
  int                      expected_blocks[$];
  int                      expected_first [$];
  int                      expected_last  [$];
  int                      expected_states[$];
  bit                      expected_fixed [$];
  logic signed [NCO_W-1:0] expected_freqs [$];

  // Record every start with the number of samples the unit has seen
  always @(posedge clk) begin
    if (trk_start === 1'b1) begin
      start_samples.push_back(sample_index + 1);
      start_states.push_back(int'(state));
      start_freqs.push_back(freq_offset);
    end
  end

  // Power blocks by which a time in symbols has passed
  function automatic int blocks_for(input int symbols);
    return (symbols * SYMBOL_UNITS + BLOCK_UNITS - 1) / BLOCK_UNITS;
  endfunction

  function automatic void clear_starts();
    start_samples.delete();
    start_states.delete();
    start_freqs.delete();
    expected_blocks.delete();
    expected_first.delete();
    expected_last.delete();
    expected_states.delete();
    expected_fixed.delete();
    expected_freqs.delete();
    state_after.delete();
    freq_after.delete();
    tone_index = 0;
  endfunction

  // Expect a start that follows the end of a power block, within its next sample
  function automatic void expect_start(input int block, input int code, input bit fixed = 1'b0,
                                       input logic signed [NCO_W-1:0] freq = '0);
    expected_blocks.push_back(block);
    expected_first.push_back(block * BLOCK);
    expected_last.push_back(block * BLOCK + 1);
    expected_states.push_back(code);
    expected_fixed.push_back(fixed);
    expected_freqs.push_back(freq);
  endfunction

  // An FLL hand-off follows the band-edge output of the last sample of its FLL
  // block. The first FLL block begins with the output of the last sample of the
  // power block that started the FLL, or of the sample after it, depending on
  // whether the detector or the band-edge filter finishes that sample first. The
  // spec does not fix that latency, so the pulse can come one sample before the
  // end of the power block.
  function automatic void expect_handoff(input int block, input int code);
    expect_start(block, code);
    expected_first[$] = block * BLOCK - 1;
  endfunction

  function automatic string as_list(input int values[$]);
    string text = "";
    foreach (values[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", values[k])};
    return (values.size() == 0) ? "none" : text;
  endfunction

  task automatic check_starts(input string name);
    int blocks[$];
    foreach (start_samples[k]) blocks.push_back((start_samples[k] - 1) / BLOCK + 1);
    $display("%s: starts after samples %s (blocks %s) with states %s, expected blocks %s with %s",
             name, as_list(start_samples), as_list(blocks), as_list(start_states), as_list(
             expected_blocks), as_list(expected_states));
    if (start_samples.size() != expected_blocks.size())
      fail($sformatf(
           "%s: %0d starts, expected %0d", name, start_samples.size(), expected_blocks.size()));
    for (int k = 0; k < start_samples.size() && k < expected_blocks.size(); k++) begin
      if (start_samples[k] < expected_first[k] || start_samples[k] > expected_last[k]
          || start_states[k] != expected_states[k]) begin
        fail($sformatf(
             "%s: start %0d after sample %0d with state %0d, expected after %0d to %0d (block %0d) with state %0d",
             name,
             k + 1,
             start_samples[k],
             start_states[k],
             expected_first[k],
             expected_last[k],
             expected_blocks[k],
             expected_states[k]
             ));
      end
      if (expected_fixed[k] && start_freqs[k] !== expected_freqs[k]) begin
        fail($sformatf(
             "%s: start %0d with frequency %0d, expected %0d",
             name,
             k + 1,
             start_freqs[k],
             expected_freqs[k]
             ));
      end
    end
  endtask

  // State and frequency in the middle of the block after the one given
  task automatic check_state_after(input string name, input int block, input int code);
    if (!state_after.exists(block)) fail($sformatf("%s: no state after block %0d", name, block));
    else if (state_after[block] != code)
      fail($sformatf(
           "%s: state %0d after block %0d, expected %0d", name, state_after[block], block, code));
  endtask

  task automatic check_freq_after(input string name, input int block,
                                  input logic signed [NCO_W-1:0] freq);
    if (!freq_after.exists(block)) fail($sformatf("%s: no frequency after block %0d", name, block));
    else if (freq_after[block] !== freq)
      fail($sformatf(
           "%s: frequency %0d after block %0d, expected %0d", name, freq_after[block], block, freq
           ));
  endtask

  // Check that the model detects the burst first in the block given
  task automatic check_detected_first(input string name, input int block);
    for (int b = 1; b <= block; b++) begin
      if (!detect_at.exists(b) || detect_at[b] != (b == block))
        $fatal(
            1, "testbench: %s: detection in block %0d does not start in block %0d", name, b, block
        );
    end
  endtask

  task automatic feed_tone(input int blocks, input real amplitude);
    repeat (blocks * BLOCK) begin
      real angle = 2.0 * PI * TONE * tone_index;
      feed(int'($floor(amplitude * $cos(angle) + 0.5)), int'($floor(amplitude * $sin(angle) + 0.5
           )));
      tone_index++;
    end
  endtask

  // Wait for a quarter of a power block, counted from 1
  task automatic at_block(input int block);
    while (sample_index < (block - 1) * BLOCK + BLOCK / 4) @(posedge clk);
  endtask

  task automatic pulse_found();
    dmp_found <= 1'b1;
    @(posedge clk);
    dmp_found <= 1'b0;
  endtask

  task automatic pulse_loss();
    trk_loss <= 1'b1;
    @(posedge clk);
    trk_loss <= 1'b0;
  endtask

  task automatic adjust(input int step);
    trk_freq_valid <= 1'b1;
    trk_freq_adj   <= NCO_W'(step);
    @(posedge clk);
    trk_freq_valid <= 1'b0;
  endtask

  // Restart at a rate between samples, which keeps the last good frequency
  task automatic restart_at(input int rate);
    rx_phy.rate_div = RATE_DIV_W'(rate);
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    repeat (4) @(posedge clk);
    clear_model();
    block_sum = 0;
    sample_index = 0;
  endtask

  // Steady tone from the start: the blind pull at the lead-in hands off on it
  // without a detection, and a louder tone is then detected. Without lock the
  // FLL starts again in the pull state and tracking starts again at its
  // hand-off. Under marker lock the state becomes pull started and the first
  // start is kept. The marker after the last start ends the FLL.
  task automatic blind_restart_case(input bit locked);
    string name;
    int    handoff;
    int    blind_block;
    int    first_block;
    int    detect_block;
    int    second_block;
    int    found_block;
    int    last_block;

    name = locked ? "blind start kept" : "blind start again";
    handoff = blocks_for(SETTLE_SYMBOLS);
    blind_block = blocks_for(LEADIN);
    first_block = blind_block + handoff;
    detect_block = first_block + 4;
    second_block = detect_block + handoff;
    found_block = second_block + 2;
    last_block = found_block + 6;
    $display("%s: blind from block %0d, hand-offs after %0d blocks, burst in block %0d%s", name,
             blind_block, handoff, detect_block, locked ? " under marker lock" : "");

    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'(LEADIN);
    restart_from_reset();
    check_state  = 1'b0;
    model_leadin = blind_block;
    model_hold   = 1'b1;
    clear_starts();
    fork
      begin
        feed_tone(detect_block - 1, QUIET_LEVEL);
        feed_tone(last_block - detect_block + 1, LOUD_LEVEL);
      end
      begin
        if (locked) begin
          at_block(detect_block);
          marker_lock <= 1'b1;
        end
        at_block(found_block);
        pulse_found();
      end
    join
    marker_lock <= 1'b0;

    // The level reaches 1.375 times the frozen floor in the first loud block
    check_detected_first(name, detect_block);
    expect_handoff(first_block, CODE_BLIND);
    if (!locked) expect_handoff(second_block, CODE_PULL);
    check_starts(name);
    check_state_after(name, blind_block, CODE_BLIND);
    check_state_after(name, first_block, CODE_BLIND);
    check_state_after(name, detect_block, CODE_PULL);
    check_state_after(name, found_block, CODE_TRACK);
    check_freq_after(name, last_block - 1, freq_after[found_block]);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // A marker found before the start of the current pull is ignored, and the
  // first one after it ends the FLL with FR held
  task automatic early_marker_case(input bit blind);
    string name;
    int    handoff;
    int    pull_block;
    int    code;
    int    start_block;
    int    last_block;

    name = blind ? "marker before a blind start" : "marker before a start";
    handoff = blocks_for(SETTLE_SYMBOLS);
    pull_block = blind ? blocks_for(LEADIN) : QUIET_BLOCKS + 1;
    code = blind ? CODE_BLIND : CODE_PULL;
    start_block = pull_block + handoff;
    last_block = start_block + 8;
    $display("%s: FLL from block %0d, markers in blocks %0d and %0d", name, pull_block,
             pull_block + 4, start_block + 2);

    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = blind ? 16'(LEADIN) : 16'd0;
    restart_from_reset();
    check_state  = 1'b0;
    model_leadin = blind ? pull_block : 0;
    model_hold   = 1'b1;
    clear_starts();
    fork
      begin
        if (!blind) feed_blocks(QUIET_BLOCKS, 0, 0);
        feed_tone(last_block - (blind ? 0 : QUIET_BLOCKS), QUIET_LEVEL);
      end
      begin
        at_block(pull_block + 4);
        pulse_found();
        at_block(start_block + 2);
        pulse_found();
      end
    join

    if (!blind) check_detected_first(name, pull_block);
    expect_handoff(start_block, code);
    check_starts(name);
    check_state_after(name, pull_block + 4, code);
    check_state_after(name, start_block + 2, CODE_TRACK);
    check_freq_after(name, last_block - 1, freq_after[start_block+2]);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // Pull on a burst and lock once, so that the last good frequency is valid
  task automatic lock_once();
    int                      start_block;
    logic signed [NCO_W-1:0] pulled;

    start_block = QUIET_BLOCKS + 1 + blocks_for(SETTLE_SYMBOLS);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
    restart_from_reset();
    check_state = 1'b0;
    model_hold  = 1'b1;
    clear_starts();
    fork
      begin
        feed_blocks(QUIET_BLOCKS, 0, 0);
        feed_tone(start_block + 4 - QUIET_BLOCKS, QUIET_LEVEL);
      end
      begin
        at_block(start_block + 2);
        pulse_found();
      end
    join
    expect_handoff(start_block, CODE_PULL);
    check_starts("lock");
    if (state !== 3'(CODE_TRACK)) fail($sformatf("lock: state %0d after the marker", state));

    // Correct the frequency, then lock, which copies FR to G
    pulled = freq_offset;
    adjust(GOOD_STEP);
    repeat (3) @(posedge clk);
    if (freq_offset !== pulled + NCO_W'(GOOD_STEP))
      fail($sformatf(
           "lock: frequency %0d after a correction of %0d from %0d", freq_offset, GOOD_STEP, pulled
           ));
    trk_lock <= 1'b1;
    repeat (2) @(posedge clk);
    last_good = freq_offset;
    trk_lock <= 1'b0;
    @(posedge clk);
    last_good_valid = 1'b1;
    $display("lock: last good frequency %0d", last_good);
  endtask

  // Restart with the last good frequency valid, which E and FR take
  task automatic begin_carried(input string name, input int rate);
    if (!last_good_valid) lock_once();
    acq_cfg.leadin_symbols = 16'(LEADIN);
    restart_at(rate);
    check_state  = 1'b0;
    model_leadin = blocks_for(LEADIN);
    model_hold   = 1'b1;
    clear_starts();
    if (freq_offset !== last_good)
      fail($sformatf(
           "%s: frequency %0d after the restart, expected %0d", name, freq_offset, last_good));
  endtask

  // With G valid a detection waits 16 power blocks, for the gain to settle,
  // before tracking starts from G
  task automatic carried_detect_case(input int rate);
    string name;
    int    detect_block;
    int    start_block;

    name = $sformatf("carried start at R %0d", rate);
    detect_block = QUIET_BLOCKS + 1;
    start_block = detect_block + EARLY_BLOCKS;
    $display("%s: burst in block %0d, start expected in block %0d", name, detect_block,
             start_block);
    begin_carried(name, rate);
    feed_blocks(QUIET_BLOCKS, 0, 0);
    feed_tone(start_block + 4 - QUIET_BLOCKS, QUIET_LEVEL);

    check_detected_first(name, detect_block);
    expect_start(start_block, CODE_TRACK, 1'b1, last_good);
    check_starts(name);
    check_state_after(name, detect_block, CODE_TRACK);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // With G valid the lead-in timeout waits 16 power blocks and starts blind.
  // A burst detected after that start returns to the wait with FR at E, and
  // tracking starts again 16 blocks later.
  task automatic carried_leadin_case();
    string name;
    int    blind_block;
    int    first_block;
    int    detect_block;
    int    second_block;

    name = "carried blind start";
    blind_block = blocks_for(LEADIN);
    first_block = blind_block + EARLY_BLOCKS;
    detect_block = first_block + 4;
    second_block = detect_block + EARLY_BLOCKS;
    $display("%s: blind wait from block %0d, burst in block %0d", name, blind_block, detect_block);
    begin_carried(name, RATE);
    fork
      begin
        feed_blocks(detect_block - 1, 0, 0);
        feed_tone(second_block + 4 - detect_block + 1, QUIET_LEVEL);
      end
      begin
        at_block(first_block + 2);
        adjust(TRACK_STEP);
      end
    join

    check_detected_first(name, detect_block);
    expect_start(first_block, CODE_TRACK, 1'b1, last_good);
    expect_start(second_block, CODE_TRACK, 1'b1, last_good);
    check_starts(name);
    check_freq_after(name, first_block + 2, last_good + NCO_W'(TRACK_STEP));
    check_freq_after(name, detect_block, last_good);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // A loss of lock during the wait is ignored, because the wait ends in a
  // start anyway. The wait is carried from G, or at R = 1 in the large build
  // the one without the FLL.
  task automatic wait_loss_case(input bit carried);
    string                   name;
    int                      detect_block;
    int                      start_block;
    logic signed [NCO_W-1:0] entry;

    name = carried ? "loss in the carried wait" : "loss in the wait at R 1";
    detect_block = QUIET_BLOCKS + 1;
    start_block = detect_block + EARLY_BLOCKS;
    $display("%s: burst in block %0d, loss in block %0d", name, detect_block, detect_block + 5);
    begin_wait_path(name, carried, entry);
    fork
      begin
        feed_blocks(QUIET_BLOCKS, 0, 0);
        feed_tone(start_block + 4 - QUIET_BLOCKS, QUIET_LEVEL);
      end
      begin
        at_block(detect_block + 5);
        pulse_loss();
      end
    join

    check_detected_first(name, detect_block);
    expect_start(start_block, CODE_TRACK, 1'b1, entry);
    check_starts(name);
    check_state_after(name, detect_block + 5, CODE_TRACK);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // Large build at R = 1: a detection that has gone by the end of its wait
  // starts blind, so the burst detected after it starts tracking again
  task automatic false_detect_case();
    string name;
    int    false_block;
    int    first_block;
    int    burst_block;
    int    second_block;

    name = "false detection at R 1";
    false_block = FALSE_FLOOR_BLOCKS + 1;
    first_block = false_block + EARLY_BLOCKS;
    burst_block = first_block + 4;
    second_block = burst_block + EARLY_BLOCKS;
    $display("%s: one block of 4 times the floor power in block %0d, burst in block %0d", name,
             false_block, burst_block);

    rx_phy.rate_div = RATE_DIV_W'(1);
    acq_cfg.leadin_symbols = 16'd0;
    restart_from_reset();
    check_state = 1'b0;
    model_hold  = 1'b1;
    clear_starts();
    feed_blocks(FALSE_FLOOR_BLOCKS, FLOOR_LEVEL, 0);
    feed_blocks(1, 2 * FLOOR_LEVEL, 0);
    feed_blocks(burst_block - false_block - 1, FLOOR_LEVEL, 0);
    feed_blocks(second_block + 4 - burst_block + 1, 2 * FLOOR_LEVEL, 0);

    check_detected_first(name, false_block);
    if (detect_at[first_block] || !detect_at[burst_block] || detect_at[burst_block-1])
      $fatal(1, "testbench: %s: the false detection lasts or the burst is not detected", name);
    expect_start(first_block, CODE_TRACK, 1'b1, '0);
    expect_start(second_block, CODE_TRACK, 1'b1, '0);
    check_starts(name);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
  endtask

  // A blanked input under a held lock returns to the search, where the lead-in
  // does not run, and the next burst starts tracking again after its wait
  localparam int BLANK_FLOOR_BLOCKS = 20;
  localparam int BLANK_BLOCKS = 80;

  task automatic blank_case();
    string name;
    int    detect_block;
    int    start_block;
    int    lock_block;
    int    blank_block;
    int    last_blank;
    int    second_block;
    int    second_start;

    name = "blank under lock";
    detect_block = BLANK_FLOOR_BLOCKS + 1;
    start_block = detect_block + EARLY_BLOCKS;
    lock_block = start_block + 8;
    blank_block = lock_block + 1;
    last_blank = blank_block + BLANK_BLOCKS - 1;
    second_block = last_blank + 1;
    second_start = second_block + EARLY_BLOCKS;
    $display("%s: burst in block %0d, blank from block %0d to %0d, burst again in block %0d", name,
             detect_block, blank_block, last_blank, second_block);
    begin_carried(name, RATE);
    model_leadin = 0;
    if (BLANK_FLOOR_BLOCKS >= blocks_for(LEADIN))
      $fatal(1, "testbench: %s: the floor blocks reach the lead-in", name);

    feed_blocks(BLANK_FLOOR_BLOCKS, FLOOR_LEVEL, 0);
    feed_tone(lock_block - BLANK_FLOOR_BLOCKS, QUIET_LEVEL);
    trk_lock <= 1'b1;
    blank <= 1'b1;
    feed_blocks(BLANK_BLOCKS, 0, 0);
    blank <= 1'b0;
    feed_tone(second_start + 4 - last_blank, QUIET_LEVEL);
    trk_lock <= 1'b0;

    check_detected_first(name, detect_block);
    if (detect_at[last_blank] || !detect_at[second_block])
      $fatal(1, "testbench: %s: the blank is still detected or the second burst is not", name);
    expect_start(start_block, CODE_TRACK, 1'b1, last_good);
    expect_start(second_start, CODE_TRACK, 1'b1, last_good);
    check_starts(name);
    check_state_after(name, lock_block, CODE_TRACK);
    check_state_after(name, blank_block, CODE_SEARCH);
    check_state_after(name, last_blank, CODE_SEARCH);
    check_freq_after(name, last_blank, last_good);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // ---------------------------------------------------------------------------
  // Waits that end once the AGC has settled
  // ---------------------------------------------------------------------------

  localparam int WAIT_BLOCKS = 64;
  localparam int WAIT_CARRIED = 0;
  localparam int WAIT_CARRIED_BLIND = 1;
  localparam int WAIT_EARLY = 2;
  // Power blocks after the entry to the wait in which the AGC reports a
  // settled block too early to count
  localparam int EARLY_SETTLED_FROM = 4;
  localparam int EARLY_SETTLED_TO = 10;
  localparam int LATE_SETTLED = 22;
  localparam int FLOOR_DC = 3000;

  // Change agc_settled a quarter into a power block, counted from 1
  task automatic settle_at(input int block, input logic value);
    at_block(block);
    agc_settled <= value;
  endtask

  // Power blocks, counted from the entry to the wait, whose report counts for
  // the wait's end at a block: that block and the two before it
  localparam int SETTLED_WINDOW = 3;

  // The wait's last block: the first from the 16th on at which the AGC has
  // reported a settled block within the window, or the 64th. The report is
  // high from block settled_from up to settled_to (0 for never, and for no
  // fall).
  function automatic int wait_end(input int settled_from, input int settled_to);
    if (settled_from == 0) return WAIT_BLOCKS;
    for (int block = EARLY_BLOCKS; block < WAIT_BLOCKS; block++) begin
      for (int back = 0; back < SETTLED_WINDOW; back++) begin
        if (block - back >= settled_from && (settled_to == 0 || block - back < settled_to))
          return block;
      end
    end
    return WAIT_BLOCKS;
  endfunction

  // The wait starts mg_trk at its last block. A settled report before the
  // 14th block does not end it.
  task automatic settle_wait_case(input int path, input int settled_from, input int settled_to);
    string                   name;
    int                      entry_block;
    int                      start_block;
    logic signed [NCO_W-1:0] entry;

    if (path == WAIT_CARRIED) name = "carried wait";
    else if (path == WAIT_CARRIED_BLIND) name = "carried blind wait";
    else name = "wait at R 1";
    if (settled_from == 0) name = {name, ", AGC never settled"};
    else if (settled_to == 0) name = {name, $sformatf(", AGC settled from its block %0d", settled_from)};
    else name = {name, $sformatf(", AGC settled in its blocks %0d to %0d", settled_from, settled_to - 1)};
    entry_block = (path == WAIT_CARRIED_BLIND) ? blocks_for(LEADIN) : QUIET_BLOCKS + 1;
    start_block = entry_block + wait_end(settled_from, settled_to);
    $display(
        "%s: wait from block %0d, an early settled report in blocks %0d to %0d, start expected in block %0d",
        name, entry_block, entry_block + EARLY_SETTLED_FROM, entry_block + EARLY_SETTLED_TO - 1,
        start_block);

    agc_settled = 1'b0;
    begin_wait_path(name, path != WAIT_EARLY, entry);
    fork
      begin
        if (path == WAIT_CARRIED_BLIND) begin
          feed_blocks(start_block + 4, 0, 0);
        end else begin
          feed_blocks(QUIET_BLOCKS, 0, 0);
          feed_tone(start_block + 4 - QUIET_BLOCKS, QUIET_LEVEL);
        end
      end
      begin
        settle_at(entry_block + EARLY_SETTLED_FROM, 1'b1);
        settle_at(entry_block + EARLY_SETTLED_TO, 1'b0);
        if (settled_from != 0) settle_at(entry_block + settled_from, 1'b1);
        if (settled_to != 0) settle_at(entry_block + settled_to, 1'b0);
      end
    join
    agc_settled = 1'b1;

    if (path != WAIT_CARRIED_BLIND) check_detected_first(name, entry_block);
    check_state_after(name, entry_block, CODE_TRACK);
    expect_start(start_block, CODE_TRACK, 1'b1, entry);
    check_starts(name);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // ---------------------------------------------------------------------------
  // Markers while mg_trk runs from an earlier start
  // ---------------------------------------------------------------------------

  // A start on a detected burst, into pull started, and a dropout that ends
  // the pull. A marker found in the next pull (or, with the lead-in, in the
  // blind state after it) before that pull's own start ends the FLL with FR
  // held and no new start, because mg_trk still runs from a detected burst.
  task automatic marker_after_detected_case(input bit in_blind);
    string name;
    int    handoff;
    int    first_detect;
    int    first_block;
    int    end_block;
    int    entry_block;
    int    marker_block;
    int    leadin_blocks;

    name = in_blind ? "marker in the blind state after a detected start" :
        "marker in the pull after a detected start";
    handoff = blocks_for(SETTLE_SYMBOLS);
    leadin_blocks = blocks_for(LEADIN);
    first_detect = QUIET_BLOCKS + 1;
    first_block = first_detect + handoff;
    marker_block = 0;
    $display("%s: burst in block %0d, start expected in block %0d, then a dropout from block %0d",
             name, first_detect, first_block, first_block + 3);

    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = in_blind ? 16'(LEADIN) : 16'd0;
    restart_from_reset();
    check_state  = 1'b0;
    model_leadin = in_blind ? leadin_blocks : 0;
    model_hold   = 1'b0;
    clear_starts();
    fork
      begin
        // A burst at 16 times the floor power is detected in its first block
        feed_blocks(QUIET_BLOCKS, FLOOR_DC, 0);
        feed_tone(first_block + 2 - QUIET_BLOCKS, QUIET_LEVEL);

        // Drop out until the pull ends after eight blocks without detection
        while (pull_ends == 0) feed_blocks(1, 0, 0);
        end_block = block_count;
        if (in_blind) begin
          // The lead-in counts again from the entry to the search
          entry_block  = end_block + leadin_blocks;
          model_leadin = entry_block;
          model_hold   = 1'b1;
          marker_block = entry_block + 4;
          feed_blocks(marker_block + 4 - end_block, 0, 0);
        end else begin
          feed_blocks(2, 0, 0);
          entry_block  = block_count + 1;
          marker_block = entry_block + 4;
          model_hold   = 1'b1;
          feed_tone(marker_block + 4 - block_count, QUIET_LEVEL);
        end
      end
      begin
        wait (marker_block != 0);
        at_block(marker_block);
        pulse_found();
      end
    join
    $display("%s: pull ended in block %0d, %s from block %0d, marker in block %0d", name,
             end_block, in_blind ? "blind" : "pull", entry_block, marker_block);

    check_detected_first(name, first_detect);
    if (!in_blind && (!detect_at[entry_block] || detect_at[entry_block-1]))
      $fatal(
          1, "testbench: %s: the second burst is not detected first in block %0d", name, entry_block
      );
    expect_handoff(first_block, CODE_PULL);
    check_starts(name);
    check_state_after(name, first_block + 2, CODE_PULL);
    check_state_after(name, end_block, SEARCH);
    check_state_after(name, entry_block, in_blind ? CODE_BLIND : CODE_PULL);
    check_state_after(name, marker_block, CODE_TRACK);
    check_freq_after(name, marker_block + 3, freq_after[marker_block]);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // A blind start, then a detection that starts the FLL again in the pull. A
  // marker in that pull before its own start is ignored, because mg_trk runs
  // from the blind start. The pull then starts tracking, and the first marker
  // after that start ends the FLL.
  task automatic marker_after_blind_case();
    string name;
    int    handoff;
    int    blind_block;
    int    first_block;
    int    detect_block;
    int    ignored_block;
    int    second_block;
    int    found_block;
    int    last_block;

    name = "marker in the pull after a blind start";
    handoff = blocks_for(SETTLE_SYMBOLS);
    blind_block = blocks_for(LEADIN);
    first_block = blind_block + handoff;
    detect_block = first_block + 4;
    ignored_block = detect_block + 4;
    second_block = detect_block + handoff;
    found_block = second_block + 2;
    last_block = found_block + 6;
    $display(
        "%s: blind start expected in block %0d, burst in block %0d, markers in blocks %0d and %0d",
        name, first_block, detect_block, ignored_block, found_block);

    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'(LEADIN);
    restart_from_reset();
    check_state  = 1'b0;
    model_leadin = blind_block;
    model_hold   = 1'b1;
    clear_starts();
    fork
      begin
        feed_tone(detect_block - 1, QUIET_LEVEL);
        feed_tone(last_block - detect_block + 1, LOUD_LEVEL);
      end
      begin
        at_block(ignored_block);
        pulse_found();
        at_block(found_block);
        pulse_found();
      end
    join

    check_detected_first(name, detect_block);
    expect_handoff(first_block, CODE_BLIND);
    expect_handoff(second_block, CODE_PULL);
    check_starts(name);
    check_state_after(name, first_block, CODE_BLIND);
    check_state_after(name, ignored_block, CODE_PULL);
    check_state_after(name, found_block, CODE_TRACK);
    check_freq_after(name, last_block - 1, freq_after[found_block]);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // ---------------------------------------------------------------------------
  // Detections after a gap, which begin the hand-off again
  // ---------------------------------------------------------------------------

  // A false detection in the block given, ahead of the lead-in timeout. The
  // floor has averaged 16 blocks by then, so it rises by a sixteenth of the
  // step and a step of 9 times its power is detected.
  // Power blocks in a row without detection that make a gap (the unit's rule)
  localparam int GAP_BLOCKS = 3;
  localparam int SPIKE_AMPLITUDE = 3;
  localparam int SPIKE_BLOCKS = 8;
  localparam int FALSE_BLOCK = 20;
  // Twice the power of FLOOR_DC
  localparam int WEAK_LEVEL = 4243;
  localparam int MARKER_OFFSET = 4;

  // Feed the floor until the model's detection has gone, so that the given
  // number of blocks in a row are without detection
  task automatic feed_quiet(input int level, input int blocks);
    if (!model_detect) $fatal(1, "testbench: no detection before a gap");
    while (model_detect) feed_blocks(1, level, 0);
    feed_blocks(blocks - 1, level, 0);
  endtask

  task automatic feed_gap(input int level);
    feed_quiet(level, GAP_BLOCKS);
  endtask

  // After a floor of 64 blocks, which rises by 1/64 of a step, a tone of twice
  // its power is detected in its third block and lost in the fourth block of
  // silence, ahead of the end of a pull
  task automatic feed_weak_tone(input string name);
    feed_blocks(FALSE_FLOOR_BLOCKS, FLOOR_DC, 0);
    for (int k = 0; k < 8 && !model_detect; k++) feed_tone(1, WEAK_LEVEL);
    if (!model_detect) $fatal(1, "testbench: %s: the weak tone is not detected", name);
  endtask

  // Enter the wait without the FLL: at R = 1 in the large build, or carried from G
  task automatic begin_wait_path(input string name, input bit carried,
                                 output logic signed [NCO_W-1:0] entry);
    if (carried) begin
      begin_carried(name, RATE);
      entry = last_good;
    end else begin
      rx_phy.rate_div = RATE_DIV_W'(1);
      acq_cfg.leadin_symbols = 16'd0;
      restart_from_reset();
      check_state = 1'b0;
      model_hold  = 1'b1;
      clear_starts();
      entry = '0;
    end
  endtask

  // A detection on noise opens the wait and has gone before the burst, which
  // is detected before the wait ends. The wait begins again from the burst,
  // so mg_trk starts 16 blocks into it and not on its first blocks.
  task automatic wait_gap_case(input bit carried);
    string                   name;
    int                      burst_block;
    logic signed [NCO_W-1:0] entry;

    name = carried ? "carried wait, burst after a gap" : "wait at R 1, burst after a gap";
    begin_wait_path(name, carried, entry);
    feed_blocks(FALSE_BLOCK - 1, FLOOR_LEVEL, 0);
    feed_blocks(1, SPIKE_AMPLITUDE * FLOOR_LEVEL, 0);
    feed_gap(FLOOR_LEVEL);
    burst_block = block_count + 1;
    $display("%s: one block of %0d times the floor power in block %0d, burst in block %0d", name,
             SPIKE_AMPLITUDE * SPIKE_AMPLITUDE, FALSE_BLOCK, burst_block);
    feed_blocks(EARLY_BLOCKS + 4, 2 * FLOOR_LEVEL, 0);

    check_detected_first(name, FALSE_BLOCK);
    if (!detect_at[burst_block] || detect_at[burst_block-1] || burst_block >= FALSE_BLOCK + EARLY_BLOCKS)
      $fatal(1, "testbench: %s: the burst is not detected after a gap within the wait", name);
    expect_start(burst_block + EARLY_BLOCKS, CODE_TRACK, 1'b1, entry);
    check_starts(name);
    check_state_after(name, burst_block, CODE_TRACK);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // A detection on noise lasts to the end of its wait, so mg_trk starts on
  // noise, and the detection then drops out for the given number of blocks.
  // After a gap the burst begins the wait again with FR at E, and mg_trk
  // starts again 16 blocks later. A shorter drop-out, as a detection flickers
  // within a burst at low Es/N0, leaves tracking and the adjustment of FR.
  task automatic track_gap_case(input bit carried, input int quiet);
    string                   name;
    int                      first_block;
    int                      burst_block;
    logic signed [NCO_W-1:0] entry;
    bit                      gap;

    gap = quiet >= GAP_BLOCKS;
    name = $sformatf("%s, detection back after %0d quiet blocks",
                     carried ? "carried start on noise" : "start on noise at R 1", quiet);
    first_block = FALSE_BLOCK + EARLY_BLOCKS;
    begin_wait_path(name, carried, entry);
    fork
      begin
        feed_blocks(FALSE_BLOCK - 1, FLOOR_LEVEL, 0);
        feed_blocks(SPIKE_BLOCKS, SPIKE_AMPLITUDE * FLOOR_LEVEL, 0);
        feed_quiet(FLOOR_LEVEL, quiet);
        burst_block = block_count + 1;
        feed_blocks(EARLY_BLOCKS + 4, 2 * FLOOR_LEVEL, 0);
      end
      begin
        at_block(first_block + 2);
        adjust(TRACK_STEP);
      end
    join
    $display("%s: %0d blocks of %0d times the floor power from block %0d, burst in block %0d",
             name, SPIKE_BLOCKS, SPIKE_AMPLITUDE * SPIKE_AMPLITUDE, FALSE_BLOCK, burst_block);

    check_detected_first(name, FALSE_BLOCK);
    if (!detect_at[first_block] || !detect_at[burst_block] || !detect_at[burst_block-quiet-1]
        || detect_at[burst_block-1])
      $fatal(1, "testbench: %s: the detection does not last the wait, or its drop-out is not %0d blocks",
             name, quiet);
    expect_start(first_block, CODE_TRACK, 1'b1, entry);
    if (gap) expect_start(burst_block + EARLY_BLOCKS, CODE_TRACK, 1'b1, entry);
    check_starts(name);
    check_freq_after(name, first_block + 2, entry + NCO_W'(TRACK_STEP));
    check_freq_after(name, burst_block, gap ? entry : entry + NCO_W'(TRACK_STEP));
    check_state_after(name, burst_block + EARLY_BLOCKS, CODE_TRACK);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
  endtask

  // The FLL pulls on a weak tone, and the tone drops out for fewer than eight
  // blocks before a stronger one is detected. Before the start the FLL starts
  // again from the detection, so the settled time counts from it.
  task automatic pull_gap_case();
    string name;
    int    handoff;
    int    pull_block;
    int    burst_block;

    name = "pull, burst after a gap before the start";
    handoff = blocks_for(SETTLE_SYMBOLS);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
    restart_from_reset();
    check_state = 1'b1;
    model_hold  = 1'b0;
    clear_starts();
    feed_weak_tone(name);
    pull_block = block_count;
    feed_tone(handoff / 2, WEAK_LEVEL);
    feed_gap(0);
    burst_block = block_count + 1;
    $display("%s: weak tone detected in block %0d, strong tone in block %0d", name, pull_block,
             burst_block);
    model_hold = 1'b1;
    feed_tone(handoff + 4, LOUD_LEVEL);

    if (!detect_at[burst_block] || detect_at[burst_block-1] || model_state != PULL || pull_ends != 0)
      $fatal(1, "testbench: %s: the strong tone is not detected after a gap within the pull", name);
    expect_handoff(burst_block + handoff, CODE_PULL);
    check_starts(name);
    check_state_after(name, burst_block, CODE_PULL);
  endtask

  // The FLL hands off on a weak tone, which then drops out for fewer than
  // eight blocks before a stronger one is detected. Without lock the FLL
  // starts again in the pull state, a marker before its new start is ignored,
  // and mg_trk starts again at its hand-off. Under marker lock the first start
  // is kept, and so it is with dropped set, where the marker lock falls before
  // the gap: a run of mg_trk that has locked since its start is left to the
  // loss of lock. With tracked set, a marker ends the first FLL before the gap,
  // so the detection comes in the track state.
  task automatic started_gap_case(input bit locked, input bit tracked, input bit dropped);
    string name;
    int    handoff;
    int    pull_block;
    int    first_block;
    int    burst_block;
    int    ignored_block;
    int    found_block;

    name = $sformatf("%s%s, burst after a gap", tracked ? "track after the FLL" : "pull started",
                     !locked ? "" : dropped ? ", marker lock seen and lost" : " under marker lock");
    handoff = blocks_for(SETTLE_SYMBOLS);
    rx_phy.rate_div = RATE_DIV_W'(RATE);
    acq_cfg.leadin_symbols = 16'd0;
    restart_from_reset();
    check_state = 1'b0;
    model_hold  = 1'b0;
    clear_starts();
    burst_block = 0;
    fork
      begin
        feed_weak_tone(name);
        pull_block  = block_count;
        first_block = pull_block + handoff;
        feed_tone(handoff + 3, WEAK_LEVEL);
        feed_gap(0);
        model_hold  = 1'b1;
        burst_block = block_count + 1;
        feed_tone(handoff + 8, LOUD_LEVEL);
      end
      begin
        wait (first_block != 0);
        if (tracked) begin
          at_block(first_block + 2);
          pulse_found();
        end
        if (locked) begin
          at_block(first_block + 3);
          marker_lock <= 1'b1;
          if (dropped) begin
            at_block(first_block + 4);
            marker_lock <= 1'b0;
          end
        end
        wait (burst_block != 0);
        ignored_block = burst_block + MARKER_OFFSET;
        found_block   = locked ? ignored_block : burst_block + handoff + 2;
        at_block(ignored_block);
        pulse_found();
        if (!locked) begin
          at_block(found_block);
          pulse_found();
        end
      end
    join
    marker_lock <= 1'b0;
    $display("%s: weak tone detected in block %0d, strong tone in block %0d", name, pull_block,
             burst_block);

    if (!detect_at[burst_block] || detect_at[burst_block-1] || pull_ends != 0)
      $fatal(1, "testbench: %s: the strong tone is not detected after a gap", name);
    expect_handoff(first_block, CODE_PULL);
    if (!locked) expect_handoff(burst_block + handoff, CODE_PULL);
    check_starts(name);
    if (tracked) check_state_after(name, first_block + 2, CODE_TRACK);
    check_state_after(name, burst_block, tracked && locked ? CODE_TRACK : CODE_PULL);
    check_state_after(name, ignored_block, locked ? CODE_TRACK : CODE_PULL);
    check_state_after(name, found_block, CODE_TRACK);
  endtask

  initial begin
    cycles = 0;
    errors = 0;
    rst_n = 1'b0;
    restart = 1'b0;
    cic_valid = 1'b0;
    cic_sample = '0;
    dmp_found = 1'b0;
    trk_lock = 1'b0;
    trk_loss = 1'b0;
    marker_lock = 1'b0;
    trk_freq_valid = 1'b0;
    trk_freq_adj = '0;
    last_good_valid = 1'b0;
    tone_index = 0;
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
    blind_restart_case(1'b0);
    blind_restart_case(1'b1);
    early_marker_case(1'b0);
    early_marker_case(1'b1);
    carried_detect_case(RATE);
    carried_detect_case(OTHER_RATE);
    carried_leadin_case();
    wait_loss_case(1'b1);
    if (!IS_SMALL) begin
      early_blind_case();
      carrier_bound_case(1'b0);
      carrier_bound_case(1'b1);
      false_detect_case();
      wait_loss_case(1'b0);
    end
    settle_wait_case(WAIT_CARRIED, LATE_SETTLED, 0);
    settle_wait_case(WAIT_CARRIED, 0, 0);
    settle_wait_case(WAIT_CARRIED, EARLY_BLOCKS - 2, EARLY_BLOCKS - 1);
    settle_wait_case(WAIT_CARRIED, EARLY_BLOCKS - 4, EARLY_BLOCKS - 2);
    settle_wait_case(WAIT_CARRIED_BLIND, LATE_SETTLED, 0);
    settle_wait_case(WAIT_CARRIED_BLIND, 0, 0);
    if (!IS_SMALL) begin
      settle_wait_case(WAIT_EARLY, LATE_SETTLED, 0);
      settle_wait_case(WAIT_EARLY, 0, 0);
      settle_wait_case(WAIT_EARLY, LATE_SETTLED + 1, LATE_SETTLED + 2);
    end
    marker_after_detected_case(1'b0);
    marker_after_detected_case(1'b1);
    marker_after_blind_case();
    wait_gap_case(1'b1);
    track_gap_case(1'b1, GAP_BLOCKS);
    track_gap_case(1'b1, GAP_BLOCKS - 1);
    pull_gap_case();
    started_gap_case(1'b0, 1'b0, 1'b0);
    started_gap_case(1'b1, 1'b0, 1'b0);
    started_gap_case(1'b0, 1'b1, 1'b0);
    started_gap_case(1'b1, 1'b0, 1'b1);
    started_gap_case(1'b1, 1'b1, 1'b1);
    if (!IS_SMALL) begin
      wait_gap_case(1'b0);
      track_gap_case(1'b0, GAP_BLOCKS);
      track_gap_case(1'b0, GAP_BLOCKS - 1);
    end
    blank_case();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
