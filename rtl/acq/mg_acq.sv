// Burst acquisition

`include "mg_assert.svh"

module mg_acq
  import mg_pkg::*;
(
    input  logic                    clk_i,
    // The assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    // The modulation and channel fields belong to the other units
    // verilator lint_off UNUSEDSIGNAL
    input  mg_phy_cfg_t             rx_phy_i,
    // verilator lint_on UNUSEDSIGNAL
    input  mg_acq_cfg_t             cfg_i,
    input  logic                    restart_i,
    input  logic                    cic_valid_i,
    input  mg_cplx_t                cic_sample_i,
    input  logic                    agc_settled_i,
    input  logic                    blank_i,
    input  logic                    trk_lock_i,
    input  logic                    trk_loss_i,
    input  logic                    marker_lock_i,
    input  logic                    dmp_found_i,
    input  logic                    trk_freq_valid_i,
    input  logic signed [NCO_W-1:0] trk_freq_adj_i,
    output logic signed [NCO_W-1:0] freq_offset_o,
    output logic                    trk_start_o,
    output logic                    detect_o,
    output logic        [      2:0] state_o
);

  // The hand-off paths are states of their own, and the public state code
  // groups them as search, pull, blind, track and locate
  typedef enum logic [3:0] {
    ACQ_SEARCH        = 4'd0,
    ACQ_LOCATE        = 4'd1,
    ACQ_PULL          = 4'd2,
    ACQ_BLIND         = 4'd3,
    ACQ_PULL_STARTED  = 4'd4,
    ACQ_BLIND_STARTED = 4'd5,
    ACQ_WAIT          = 4'd6,
    ACQ_WAIT_BLIND    = 4'd7,
    ACQ_TRACK         = 4'd8,
    ACQ_TRACK_BLIND   = 4'd9
  } acq_state_e;

  localparam logic [2:0] CODE_SEARCH = 3'd0;
  localparam logic [2:0] CODE_PULL = 3'd1;
  localparam logic [2:0] CODE_BLIND = 3'd2;
  localparam logic [2:0] CODE_TRACK = 3'd3;
  localparam logic [2:0] CODE_LOCATE = 3'd4;

  localparam int signed LIMIT = IS_SMALL ? 167772160 : 44739243;
  localparam logic [NCO_W-1:0] SPAN = IS_SMALL ? 32'd134217728 : 32'd35791394;
  // symbol times in units of one fifth (large) or one CIC sample (small)
  localparam int unsigned SAMPLE_UNITS = IS_SMALL ? 1 : 5;
  localparam int unsigned SYMBOL_UNITS = IS_SMALL ? 8 : 24;
  localparam int unsigned TIME_W = 24;
  localparam int unsigned BLOCK_UNITS = 32 * SAMPLE_UNITS;
  // Two and four windows of the tracking unit's default lock detector
  localparam int unsigned BOUND_SYMBOLS = 2048;
  localparam int unsigned CARRIER_SYMBOLS = 4096;
  localparam int unsigned LOST_BLOCKS = 8;
  localparam int unsigned GEAR_BLOCKS = 6;
  localparam logic [2:0] GEAR_MAX = 3'd4;
  // Longer averaging once mg_trk runs, so the last steps stay small against
  // the data-aided estimate over a marker
  localparam logic [2:0] GEAR_TRACKING = 3'd5;
  // Power blocks from a hand-off without the FLL to the start, for the AGC to
  // settle: at least EARLY_BLOCKS, and then until the AGC reports a settled
  // block, or WAIT_BLOCKS at most. From the highest gain, after silence or
  // while deaf, the AGC takes about 38 blocks at its suggested step.
  localparam int unsigned EARLY_BLOCKS = 16;
  localparam int unsigned WAIT_BLOCKS = 64;
  // Power blocks in a row without detection that make a gap before a new burst
  localparam logic [1:0] GAP_BLOCKS = 2'd3;
  localparam int signed SETTLE_LOW = 6554;
  localparam int signed SETTLE_HIGH = 13107;

  acq_state_e                   state_q;
  acq_state_e                   state_d;
  logic                         primed_q;
  logic        [RATE_DIV_W-1:0] rate_q;
  mg_rolloff_e                  rolloff_q;
  logic                         restart_q;
  logic        [RATE_DIV_W-1:0] rate_eff;
  logic        [          16:0] mant_q;
  logic        [           3:0] shift_q;
  logic        [           1:0] decim_q;
  logic        [     NCO_W-1:0] step_size_q;
  logic                         below_hail_q;
  logic                         early_q;
  logic signed [     NCO_W-1:0] freq_q;
  logic signed [     NCO_W-1:0] entry_q;
  logic signed [     NCO_W-1:0] good_q;
  logic                         good_valid_q;
  logic        [           3:0] lost_q;
  logic        [    TIME_W-1:0] time_q;
  logic        [    TIME_W-1:0] carrier_time_q;
  logic        [           5:0] wait_q;
  logic        [           1:0] settled_recent_q;
  logic                         agc_ready;
  logic                         wait_over;
  logic                         run_detected_q;
  logic        [           1:0] quiet_q;
  logic                         gap;
  logic                         again;
  logic                         running;
  logic                         run_locked_q;
  logic                         drop_run;
  logic        [    TIME_W-1:0] settle_time_q;
  logic        [           2:0] gear_q;
  logic        [           2:0] gear_count_q;
  logic signed [          16:0] smooth_q;
  logic                         start_q;
  logic                         start_d;
  logic                         power_block;
  logic                         detect;
  logic                         fll_start;
  logic                         fll_block;
  logic        [          39:0] upper_sum;
  logic        [          39:0] lower_sum;
  logic                         fll_ready;
  logic                         fll_done;
  logic signed [          16:0] ratio;
  logic signed [     NCO_W-1:0] delta;
  logic        [          11:0] fll_level;
  logic signed [          16:0] smooth_next;
  logic                         above_q;
  logic                         below_q;
  logic signed [       NCO_W:0] tracked;
  logic signed [       NCO_W:0] tracked_q;
  logic                         track_apply_q;
  logic                         settled;
  logic                         handoff;
  logic        [    TIME_W-1:0] settle_next;
  logic        [    TIME_W-1:0] settle_limit_q;
  logic        [    TIME_W-1:0] blind_limit_q;
  logic        [    TIME_W-1:0] bound_limit;
  logic        [    TIME_W-1:0] carrier_limit;
  logic                         in_pull;
  logic                         in_wait;
  logic                         in_track;
  logic                         started;
  logic                         leadin_over;
  logic                         bound_over;
  logic                         carrier_over;
  logic                         reenter;
  logic                         blanked;
  logic                         rejoin;
  logic                         carried;
  logic                         carry;
  logic                         without_fll;
  logic                         unlocked;
  logic                         pull_lost;
  logic                         fll_step;
  logic                         restart_carrier;
  logic                         end_to_search;
  logic                         track_adjust;
  logic                         wait_load;
  logic                         step_clear;
  logic                         step_dwell;
  logic                         step_locate;
  logic                         step_freq_valid;
  logic signed [     NCO_W-1:0] step_write;
  logic signed [     NCO_W-1:0] step_freq;
  logic                         step_done;

  // Take a new rate or roll-off as a restart, except in the first clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q  <= 1'b0;
      rate_q    <= '0;
      rolloff_q <= ROLLOFF_025;
      restart_q <= 1'b0;
    end else begin
      primed_q <= 1'b1;
      rate_q <= rx_phy_i.rate_div;
      rolloff_q <= rx_phy_i.rolloff;
      restart_q <= restart_i || (primed_q && (rx_phy_i.rate_div != rate_q || rx_phy_i.rolloff != rolloff_q));
    end
  end

  // Look up the rate tables
  always_comb begin
    if (rate_q == '0) rate_eff = RATE_DIV_W'(1);
    else if (rate_q > RATE_DIV_W'(RATE_DIV_MAX)) rate_eff = RATE_DIV_W'(RATE_DIV_MAX);
    else rate_eff = rate_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mant_q       <= '0;
      shift_q      <= '0;
      decim_q      <= '0;
      step_size_q  <= '0;
      below_hail_q <= 1'b0;
      early_q      <= 1'b0;
    end else begin
      if (IS_SMALL) begin
        mant_q  <= mg_acq_tables_pkg::RATE_SMALL_MANT[6'(rate_eff)];
        shift_q <= mg_acq_tables_pkg::RATE_SMALL_SHIFT[6'(rate_eff)];
        decim_q <= mg_acq_tables_pkg::RATE_SMALL_DECIM[6'(rate_eff)];
      end else begin
        mant_q  <= mg_acq_tables_pkg::RATE_LARGE_MANT[rate_eff];
        shift_q <= mg_acq_tables_pkg::RATE_LARGE_SHIFT[rate_eff];
        decim_q <= mg_acq_tables_pkg::RATE_LARGE_DECIM[rate_eff];
      end
      step_size_q <= NCO_W'(({15'd0, mant_q} << 15) >> shift_q);
      below_hail_q <= rate_eff > RATE_DIV_W'(HAIL_RATE_DIV);
      early_q      <= !below_hail_q && (NCO_W + 5)'(SPAN) * (NCO_W + 5)'(20)
                                       <= (NCO_W + 5)'(step_size_q);
    end
  end

  mg_acq_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(restart_q),
      .search_i (state_q == ACQ_SEARCH),
      .blank_i  (blank_i),
      .ratio_i  (cfg_i.detect_ratio),
      .valid_i  (cic_valid_i),
      .sample_i (cic_sample_i),
      .block_o  (power_block),
      .detect_o (detect)
  );

  mg_acq_band_edge u_band_edge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (restart_q),
      .clear_i     (fll_start),
      .rolloff_i   (rolloff_q),
      .decim_log2_i(decim_q),
      .valid_i     (cic_valid_i),
      .sample_i    (cic_sample_i),
      .block_o     (fll_block),
      .upper_o     (upper_sum),
      .lower_o     (lower_sum)
  );

  mg_acq_fll u_fll (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(fll_start || restart_q),
      .block_i(fll_block),
      .upper_i(upper_sum),
      .lower_i(lower_sum),
      .gain_i (cfg_i.fll_gain),
      .gear_i (gear_q),
      .mant_i (mant_q),
      .shift_i(shift_q),
      .ready_o(fll_ready),
      .done_o (fll_done),
      .ratio_o(ratio),
      .delta_o(delta),
      .level_o(fll_level)
  );

  assign smooth_next = smooth_q + ((ratio - smooth_q) >>> 3);
  assign settled = (smooth_next < 17'(SETTLE_LOW)) && (smooth_next > -17'(SETTLE_LOW));
  assign settle_next = settle_time_q + (TIME_W'(BLOCK_UNITS) << decim_q);
  assign tracked = (NCO_W + 1)'(freq_q) + (NCO_W + 1)'(trk_freq_adj_i);

  // Form the bounds of a pull and the room left to them in two halves, the
  // high half a clock after the low one. The FLL steps at most once in 17
  // clocks and nothing else moves the frequency in a pull, so both are current
  // whenever a step is formed (assertion pull_room_current).
  localparam int unsigned HALF_W = NCO_W / 2;
  localparam int unsigned ROOM_W = NCO_W + 2;
  localparam logic signed [ROOM_W-1:0] BOUND_OFFSET[2] = '{ROOM_W'(LIMIT), -ROOM_W'(LIMIT)};

  logic        [       HALF_W-1:0] bound_low_q  [2];
  logic                            bound_carry_q[2];
  logic        [       HALF_W-1:0] bound_high_q [2];
  logic        [       HALF_W-1:0] room_low_q   [2];
  logic signed [              2:0] room_carry_q [2];
  logic signed [ROOM_W-HALF_W-1:0] room_high_q  [2];
  logic signed [        NCO_W-1:0] pull_bound   [2];
  logic signed [       ROOM_W-1:0] pull_room    [2];
  logic        [       HALF_W-1:0] pulled_low_q;
  logic                            pulled_carry_q;
  logic        [       HALF_W-1:0] pulled_high_q[2];
  logic signed [        NCO_W-1:0] pulled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        bound_low_q[k]   <= '0;
        bound_carry_q[k] <= 1'b0;
        bound_high_q[k]  <= '0;
        room_low_q[k]    <= '0;
        room_carry_q[k]  <= '0;
        room_high_q[k]   <= '0;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        logic [HALF_W:0] bound_sum;
        logic signed [HALF_W+2:0] room_sum;
        bound_sum = (HALF_W + 1)'(entry_q[HALF_W-1:0]) + (HALF_W + 1)'(BOUND_OFFSET[k][HALF_W-1:0]);
        room_sum = $signed((HALF_W + 3)'(entry_q[HALF_W-1:0])) +
            $signed((HALF_W + 3)'(BOUND_OFFSET[k][HALF_W-1:0])) -
            $signed((HALF_W + 3)'(freq_q[HALF_W-1:0]));
        bound_low_q[k] <= bound_sum[HALF_W-1:0];
        bound_carry_q[k] <= bound_sum[HALF_W];
        bound_high_q[k] <= entry_q[NCO_W-1:HALF_W] + BOUND_OFFSET[k][NCO_W-1:HALF_W]
            + HALF_W'(bound_carry_q[k]);
        room_low_q[k] <= room_sum[HALF_W-1:0];
        room_carry_q[k] <= room_sum[HALF_W+2:HALF_W];
        room_high_q[k] <= (ROOM_W - HALF_W)'($signed(
            entry_q[NCO_W-1:HALF_W]
        )) + BOUND_OFFSET[k][ROOM_W-1:HALF_W] - (ROOM_W - HALF_W)'($signed(
            freq_q[NCO_W-1:HALF_W]
        )) + (ROOM_W - HALF_W)'(room_carry_q[k]);
      end
    end
  end

  // The high bound is index 0, the low one index 1
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      pull_bound[k] = {bound_high_q[k], bound_low_q[k]};
      pull_room[k]  = {room_high_q[k], room_low_q[k]};
    end
  end

  // Form the FLL step and its clamp a clock before the FLL block is done, so
  // that no sum feeds FR directly. The high half of the step is formed for
  // both carries of the low half, which picks one of them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulled_low_q   <= '0;
      pulled_carry_q <= 1'b0;
      pulled_high_q  <= '{default: '0};
      above_q        <= 1'b0;
      below_q        <= 1'b0;
    end else if (fll_ready) begin
      {pulled_carry_q, pulled_low_q} <= {1'b0, freq_q[HALF_W-1:0]} + {1'b0, delta[HALF_W-1:0]};
      pulled_high_q[0] <= freq_q[NCO_W-1:HALF_W] + delta[NCO_W-1:HALF_W];
      pulled_high_q[1] <= freq_q[NCO_W-1:HALF_W] + delta[NCO_W-1:HALF_W] + 1'b1;
      above_q <= ROOM_W'(delta) > pull_room[0];
      below_q <= ROOM_W'(delta) < pull_room[1];
    end
  end

  assign pulled = {pulled_high_q[pulled_carry_q], pulled_low_q};

  // Register the configured limits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_limit_q <= '0;
      blind_limit_q  <= '0;
    end else begin
      settle_limit_q <= TIME_W'(cfg_i.settle_symbols) * TIME_W'(SYMBOL_UNITS);
      blind_limit_q  <= TIME_W'(cfg_i.leadin_symbols) * TIME_W'(SYMBOL_UNITS);
    end
  end

  assign bound_limit = TIME_W'(BOUND_SYMBOLS * SYMBOL_UNITS);
  assign carrier_limit = TIME_W'(CARRIER_SYMBOLS * SYMBOL_UNITS);

  // Search steps and locate below the hailing rate
  assign step_clear = reenter;
  assign step_dwell = !reenter && power_block && state_q == ACQ_SEARCH && below_hail_q && !detect;
  assign step_locate = !reenter && power_block && state_q == ACQ_SEARCH && below_hail_q && detect;

  mg_acq_step #(
      .SPAN(SPAN)
  ) u_step (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (step_clear),
      .dwell_clear_i(pull_lost),
      .dwell_i      (step_dwell),
      .locate_i     (step_locate),
      .entry_i      (entry_q),
      .step_size_i  (step_size_q),
      .fll_done_i   (fll_done),
      .level_i      (fll_level),
      .freq_valid_o (step_freq_valid),
      .freq_o       (step_write),
      .step_freq_o  (step_freq),
      .done_o       (step_done)
  );

  // State groups
  assign in_pull = state_q == ACQ_PULL || state_q == ACQ_BLIND || state_q == ACQ_PULL_STARTED
                || state_q == ACQ_BLIND_STARTED;
  assign started = state_q == ACQ_PULL_STARTED || state_q == ACQ_BLIND_STARTED;
  assign in_wait = state_q == ACQ_WAIT || state_q == ACQ_WAIT_BLIND;
  assign in_track = in_wait || state_q == ACQ_TRACK || state_q == ACQ_TRACK_BLIND;

  // Timers at a power block: the lead-in in the search state, and in the track
  // state the bound without any lock and the one without carrier lock
  assign leadin_over = !blank_i && time_q + TIME_W'(BLOCK_UNITS) >= blind_limit_q;
  assign bound_over = time_q + TIME_W'(BLOCK_UNITS) >= bound_limit;
  assign carrier_over = carrier_time_q + TIME_W'(BLOCK_UNITS) >= carrier_limit;

  // Search again from the last good frequency on a restart or a loss of lock,
  // or start mg_trk again at once while the burst is still detected. A wait
  // ignores the loss, because it ends in a start anyway.
  assign reenter = restart_q || (in_track && !in_wait && trk_loss_i) || blanked;
  assign rejoin = !restart_q && in_track && !in_wait && trk_loss_i && detect && !below_hail_q
                  && !blanked;

  // Leave every other state for the search while the input is blanked. The
  // lock detector of mg_trk stays high on a blanked input, so tracking would
  // otherwise hold through the blank and miss the peer's next lead-in.
  assign blanked = power_block && blank_i && state_q != ACQ_SEARCH;

  // Hand off from the last good frequency, without the FLL, once tracking has
  // locked since reset
  assign carried = !below_hail_q && good_valid_q && cfg_i.leadin_symbols != '0;
  assign carry = power_block && carried && (detect || leadin_over);
  assign without_fll = early_q || carried;
  assign unlocked = !marker_lock_i && !trk_lock_i;

  // Keep the AGC reports of the last two power blocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_recent_q <= '0;
    end else if (power_block) begin
      settled_recent_q <= {settled_recent_q[0], agc_settled_i};
    end
  end

  // A settled AGC at low Es/N0 reports one unsettled block (two power blocks)
  // now and then, so a report at any of the last three power blocks counts.
  // Asking for it at the exact block delays the start at random.
  assign agc_ready = agc_settled_i || (|settled_recent_q);

  // A detection that follows a gap of GAP_BLOCKS power blocks without one,
  // while neither lock is high, is taken as a new burst, and the hand-off
  // begins again from it. The start before it may have been made on noise, or
  // on a ramp with the AGC still settled on the noise before it. A shorter
  // gap is a detection that flickers within one burst at low Es/N0.
  // A run of mg_trk that has locked since its start ran on a burst, so a loss
  // of that burst is left to the loss of lock and does not begin the hand-off
  // again. The waits, which have no run of their own, keep the rule.
  assign gap = quiet_q == GAP_BLOCKS;
  assign again = power_block && detect && unlocked && gap && !run_locked_q;
  assign running = started || state_q == ACQ_TRACK || state_q == ACQ_TRACK_BLIND;

  assign wait_over = power_block && ((wait_q >= 6'(EARLY_BLOCKS - 1) && agc_ready)
                                  || wait_q == 6'(WAIT_BLOCKS - 1));

  assign handoff = fll_done && (state_q == ACQ_PULL || state_q == ACQ_BLIND) && settled
                && settle_next >= settle_limit_q;

  // Next state, and the events that move the frequency register
  always_comb begin
    state_d         = state_q;
    fll_start       = 1'b0;
    start_d         = 1'b0;
    pull_lost       = 1'b0;
    fll_step        = 1'b0;
    restart_carrier = 1'b0;
    end_to_search   = 1'b0;
    track_adjust    = 1'b0;
    wait_load       = 1'b0;
    drop_run        = 1'b0;

    if (reenter) begin
      state_d = rejoin ? ACQ_TRACK : ACQ_SEARCH;
      start_d = rejoin;
    end else begin
      unique case (state_q)
        ACQ_SEARCH: begin
          if (power_block && !below_hail_q) begin
            if (carry) begin
              // Wait for the AGC in every build and at every rate. Started on
              // the ramp, the equalizer can settle by CMA where the carrier
              // loop never locks.
              state_d   = detect ? ACQ_WAIT : ACQ_WAIT_BLIND;
              wait_load = 1'b1;
            end else if (detect || (cfg_i.leadin_symbols != '0 && leadin_over)) begin
              // Track without the FLL where the widest raw offset is within
              // the tolerance of the marker search
              if (early_q) begin
                state_d   = detect ? ACQ_WAIT : ACQ_WAIT_BLIND;
                wait_load = 1'b1;
              end else begin
                fll_start = 1'b1;
                state_d   = detect ? ACQ_PULL : ACQ_BLIND;
              end
            end
          end else if (step_locate) begin
            state_d = ACQ_LOCATE;
          end
        end

        ACQ_LOCATE: begin
          if (step_done) begin
            fll_start = 1'b1;
            state_d   = ACQ_PULL;
          end
        end

        ACQ_PULL, ACQ_BLIND, ACQ_PULL_STARTED, ACQ_BLIND_STARTED: begin
          if (dmp_found_i && (started || run_detected_q)) begin
            // Hold FR and leave the frequency to the data-aided estimates. A
            // marker before the start of this pull is ignored when mg_trk runs
            // from a blind start, because its loops then adapted to noise.
            state_d = ACQ_TRACK;
          end else if ((power_block && detect && (state_q == ACQ_BLIND
                       || (state_q == ACQ_BLIND_STARTED && unlocked))) || again) begin
            // Pull again from the detection, because the pull or its start
            // may have run on noise. Markers of a run started in this pull
            // no longer count.
            fll_start = 1'b1;
            drop_run  = started;
            state_d   = ACQ_PULL;
          end else begin
            if (power_block && detect && state_q == ACQ_BLIND_STARTED) begin
              // Keep the FLL and its start while tracking follows a signal
              state_d = ACQ_PULL_STARTED;
            end
            if (power_block && !detect && lost_q == 4'(LOST_BLOCKS - 1)
                && (state_q == ACQ_PULL || state_q == ACQ_PULL_STARTED)) begin
              pull_lost = 1'b1;
              state_d   = ACQ_SEARCH;
            end
            fll_step = fll_done && !pull_lost;
            // Start mg_trk once and keep pulling until mg_dmp finds a marker
            if (handoff && !pull_lost) begin
              start_d = 1'b1;
              state_d = state_q == ACQ_BLIND ? ACQ_BLIND_STARTED : ACQ_PULL_STARTED;
            end
          end
        end

        ACQ_WAIT, ACQ_WAIT_BLIND: begin
          if ((power_block && state_q == ACQ_WAIT_BLIND && detect && unlocked) || again) begin
            // Wait again from a detection
            state_d   = ACQ_WAIT;
            wait_load = 1'b1;
          end else begin
            if (trk_lock_i) begin
              state_d = ACQ_WAIT;
            end
            if (wait_over) begin
              // Start blind where the detection has gone, so that the next
              // one starts mg_trk again
              start_d = 1'b1;
              state_d = (trk_lock_i || (state_q == ACQ_WAIT && detect)) ? ACQ_TRACK
                                                                        : ACQ_TRACK_BLIND;
            end
            track_adjust = trk_freq_valid_i;
          end
        end

        ACQ_TRACK, ACQ_TRACK_BLIND: begin
          if ((power_block && state_q == ACQ_TRACK_BLIND && detect && unlocked) || again) begin
            // Hand off again from the detection, because the start may have
            // run on noise
            if (without_fll) begin
              state_d   = ACQ_WAIT;
              wait_load = 1'b1;
            end else begin
              fll_start = 1'b1;
              drop_run  = 1'b1;
              state_d   = ACQ_PULL;
            end
          end else if (power_block && !trk_lock_i && !marker_lock_i && bound_over) begin
            // No lock of either kind within the bound
            if (detect) begin
              fll_start = 1'b1;
              state_d   = ACQ_PULL;
            end else begin
              end_to_search = 1'b1;
              state_d       = ACQ_SEARCH;
            end
          end else if (power_block && !trk_lock_i && carrier_over) begin
            // No carrier lock within four windows, whatever the framer holds
            if (good_valid_q) begin
              restart_carrier = 1'b1;
              start_d         = 1'b1;
              state_d         = ACQ_TRACK;
            end else if (detect) begin
              fll_start = 1'b1;
              state_d   = ACQ_PULL;
            end else begin
              end_to_search = 1'b1;
              state_d       = ACQ_SEARCH;
            end
          end else begin
            if (trk_lock_i) begin
              state_d = ACQ_TRACK;
            end
            track_adjust = trk_freq_valid_i;
          end
        end

        default: state_d = ACQ_SEARCH;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ACQ_SEARCH;
      start_q        <= 1'b0;
      freq_q         <= '0;
      tracked_q      <= '0;
      track_apply_q  <= 1'b0;
      entry_q        <= '0;
      good_q         <= '0;
      good_valid_q   <= 1'b0;
      lost_q         <= '0;
      time_q         <= '0;
      carrier_time_q <= '0;
      wait_q         <= '0;
      run_detected_q <= 1'b0;
      quiet_q        <= '0;
      run_locked_q   <= 1'b0;
      settle_time_q  <= '0;
      gear_q         <= '0;
      gear_count_q   <= '0;
      smooth_q       <= '0;
    end else begin
      state_q <= state_d;
      start_q <= start_d;

      // Keep the last good frequency
      if (in_track && trk_lock_i) begin
        good_q       <= freq_q;
        good_valid_q <= 1'b1;
      end

      // Frequency register
      if (reenter) begin
        freq_q  <= good_q;
        entry_q <= good_q;
      end else if (restart_carrier) begin
        freq_q <= good_q;
      end else if (end_to_search || wait_load) begin
        freq_q <= entry_q;
      end else if (pull_lost) begin
        freq_q <= step_freq;
      end else if (step_freq_valid) begin
        freq_q <= step_write;
      end else if (fll_step) begin
        if (above_q) freq_q <= pull_bound[0];
        else if (below_q) freq_q <= pull_bound[1];
        else freq_q <= pulled;
      end else if (track_apply_q) begin
        // Saturate where the two top bits of the sum differ
        if (tracked_q[NCO_W:NCO_W-1] == 2'b01) freq_q <= 32'sh7fff_ffff;
        else if (tracked_q[NCO_W:NCO_W-1] == 2'b10) freq_q <= 32'sh8000_0000;
        else freq_q <= NCO_W'(tracked_q);
      end

      // Apply a tracking adjustment a clock after its sum, because the sum and
      // its saturation do not fit one clock. Tracking moves the frequency only
      // once in several symbols, and a reload of the frequency cancels it.
      tracked_q <= tracked;
      track_apply_q <= track_adjust && !reenter && !restart_carrier && !end_to_search && !wait_load;

      // Lead-in and hand-off timers, cleared with every change of state
      if (reenter || state_d != state_q) begin
        time_q         <= '0;
        carrier_time_q <= '0;
      end else if (state_q == ACQ_SEARCH) begin
        if (power_block && !blank_i) time_q <= time_q + TIME_W'(BLOCK_UNITS);
      end else if (in_track) begin
        if (trk_lock_i || marker_lock_i || start_q) begin
          time_q <= '0;
        end else if (power_block) begin
          time_q <= time_q + TIME_W'(BLOCK_UNITS);
        end
        if (trk_lock_i || start_q) begin
          carrier_time_q <= '0;
        end else if (power_block) begin
          carrier_time_q <= carrier_time_q + TIME_W'(BLOCK_UNITS);
        end
      end

      // Note whether mg_trk runs from a start on a detected burst
      if (start_d) begin
        run_detected_q <= !(state_d == ACQ_TRACK_BLIND || state_d == ACQ_BLIND_STARTED);
      end else if (drop_run) begin
        run_detected_q <= 1'b0;
      end

      // Count power blocks in a row without detection since the last start of
      // the wait, of the FLL or of mg_trk, and hold the count at a gap
      if (start_d || wait_load || fll_start || !(in_pull || in_track)) begin
        quiet_q <= '0;
      end else if (power_block && !gap) begin
        quiet_q <= detect ? '0 : quiet_q + 1'b1;
      end

      // Note a marker or tracking lock since the last start of mg_trk
      if (start_d || wait_load || fll_start || !running) begin
        run_locked_q <= 1'b0;
      end else if (trk_lock_i || marker_lock_i) begin
        run_locked_q <= 1'b1;
      end

      // Power blocks to the start after a hand-off without the FLL
      if (wait_load) begin
        wait_q <= '0;
      end else if (in_wait && power_block && wait_q != 6'(WAIT_BLOCKS - 1)) begin
        wait_q <= wait_q + 1'b1;
      end

      // Pull: blocks without detection, and the settling of the FLL
      if (fll_start) begin
        lost_q        <= '0;
        gear_q        <= '0;
        gear_count_q  <= '0;
        smooth_q      <= '0;
        settle_time_q <= '0;
      end else begin
        if (in_pull && power_block) begin
          if (detect) begin
            lost_q <= '0;
          end else if (!pull_lost && (state_q == ACQ_PULL || state_q == ACQ_PULL_STARTED)) begin
            lost_q <= lost_q + 1'b1;
          end
        end
        if (fll_step) begin
          smooth_q <= smooth_next;
          if (settled) begin
            settle_time_q <= settle_next;
            if (gear_count_q == 3'(GEAR_BLOCKS - 1)) begin
              gear_count_q <= '0;
              if (gear_q < (started ? GEAR_TRACKING : GEAR_MAX)) gear_q <= gear_q + 1'b1;
            end else begin
              gear_count_q <= gear_count_q + 1'b1;
            end
          end else begin
            settle_time_q <= '0;
            gear_count_q  <= '0;
            if (smooth_next >= 17'(SETTLE_HIGH) || smooth_next <= -17'(SETTLE_HIGH)) begin
              gear_q <= '0;
            end
          end
        end
      end
    end
  end

  // Public state code
  always_comb begin
    unique case (state_q)
      ACQ_SEARCH: state_o = CODE_SEARCH;
      ACQ_LOCATE: state_o = CODE_LOCATE;
      ACQ_PULL, ACQ_PULL_STARTED: state_o = CODE_PULL;
      ACQ_BLIND, ACQ_BLIND_STARTED: state_o = CODE_BLIND;
      default: state_o = CODE_TRACK;
    endcase
  end

  assign freq_offset_o = freq_q;
  assign trk_start_o = start_q;
  assign detect_o = detect;

  `MG_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MG_ASSERT(pull_room_current, fll_done && in_pull |-> $stable(freq_q) && $stable(entry_q)
                                && $past($stable(freq_q)) && $past($stable(entry_q))
                                && $past($stable(freq_q), 2) && $past($stable(entry_q), 2), clk_i,
             rst_ni)
  `MG_ASSERT(pull_step_current, power_block && in_pull |-> $stable(step_freq) && $stable(entry_q),
             clk_i, rst_ni)
  `MG_ASSERT_NEVER(step_write_outside_search,
                   step_freq_valid && !(state_q == ACQ_SEARCH || state_q == ACQ_LOCATE), clk_i,
                   rst_ni)
  `MG_ASSERT_NEVER(start_outside_track, start_q && !(in_track || started), clk_i, rst_ni)
  `MG_ASSERT_NEVER(
      wait_past_limit,
      in_wait && power_block && wait_q == 6'(WAIT_BLOCKS - 1) && state_d == state_q && !wait_load,
      clk_i, rst_ni)
  `MG_ASSERT_NEVER(gear_beyond_limit, gear_q > GEAR_TRACKING, clk_i, rst_ni)
  `MG_ASSERT(
      pull_within_limit,
      !(state_q == ACQ_PULL || state_q == ACQ_PULL_STARTED) || ((NCO_W + 1)'(freq_q) - (NCO_W + 1)'(entry_q) <= (NCO_W + 1)'(LIMIT) && (NCO_W + 1)'(entry_q) - (NCO_W + 1)'(freq_q) <= (NCO_W + 1)'(LIMIT)),
      clk_i, rst_ni)

endmodule
