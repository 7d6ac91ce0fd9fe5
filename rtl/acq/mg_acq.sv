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

  typedef enum logic [2:0] {
    ACQ_SEARCH = 3'd0,
    ACQ_PULL   = 3'd1,
    ACQ_BLIND  = 3'd2,
    ACQ_TRACK  = 3'd3,
    ACQ_LOCATE = 3'd4
  } acq_state_e;

  localparam int signed LIMIT = IS_SMALL ? 167772160 : 44739243;
  localparam logic [NCO_W-1:0] SPAN = IS_SMALL ? 32'd134217728 : 32'd35791394;
  // symbol times in units of one fifth (large) or one CIC sample (small)
  localparam int unsigned SAMPLE_UNITS = IS_SMALL ? 1 : 5;
  localparam int unsigned SYMBOL_UNITS = IS_SMALL ? 8 : 24;
  localparam int unsigned TIME_W = 24;
  localparam int unsigned DWELL_BLOCKS = 12;
  // Two windows of the tracking unit's default lock detector
  localparam int unsigned CARRY_SYMBOLS = 2048;
  localparam int unsigned LOST_BLOCKS = 8;
  localparam int unsigned GEAR_BLOCKS = 6;
  localparam logic [2:0] GEAR_MAX = 3'd4;
  // Longer averaging once mg_trk runs, so the last steps stay small against
  // the data-aided estimate over a marker
  localparam logic [2:0] GEAR_TRACKING = 3'd5;
  // Power blocks from an early hand-off to the start, for the AGC to settle
  localparam int unsigned EARLY_BLOCKS = 16;
  localparam int signed SETTLE_LOW = 6554;
  localparam int signed SETTLE_HIGH = 13107;
  // Locate: candidate steps on either side of a detection, as many as the CIC
  // band holds, FLL blocks skipped after each move and blocks measured
  localparam int unsigned LOCATE_REACH = IS_SMALL ? 4 : 3;
  localparam int unsigned LOCATE_STEPS = 2 * LOCATE_REACH + 1;
  localparam int unsigned LOCATE_SKIP = 2;
  localparam int unsigned LOCATE_BLOCKS = 2;

  acq_state_e                   state_q;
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
  logic signed [     NCO_W-1:0] freq_q;
  logic signed [     NCO_W-1:0] entry_q;
  logic signed [     NCO_W-1:0] good_q;
  logic        [     NCO_W-1:0] magnitude_q;
  logic                         negative_q;
  logic        [           4:0] dwell_q;
  logic        [           3:0] lost_q;
  logic        [    TIME_W-1:0] blind_time_q;
  logic        [    TIME_W-1:0] settle_time_q;
  logic        [           2:0] gear_q;
  logic        [           2:0] gear_count_q;
  logic signed [          16:0] smooth_q;
  logic                         blind_handoff_q;
  logic                         good_valid_q;
  logic                         carry;
  logic                         carry_timeout;
  logic                         early_q;
  logic                         tracking_q;
  logic        [           4:0] early_wait_q;
  logic                         early;
  logic                         early_retry;
  logic                         found;
  logic                         rejoin;
  logic        [           2:0] gear_limit;
  logic                         start_q;
  logic                         power_block;
  logic                         detect;
  logic                         fll_start;
  logic                         fll_block;
  logic        [          39:0] upper_sum;
  logic        [          39:0] lower_sum;
  logic                         fll_done;
  logic signed [          16:0] ratio;
  logic signed [     NCO_W-1:0] delta;
  logic        [          11:0] fll_level;
  logic signed [     NCO_W-1:0] step_offset;
  logic signed [     NCO_W-1:0] locate_offset_q;
  logic signed [     NCO_W-1:0] best_offset_q;
  logic        [           3:0] locate_index_q;
  logic        [           2:0] rewind_q;
  logic        [           1:0] locate_count_q;
  logic        [          12:0] score_q;
  logic        [          12:0] best_score_q;
  logic                         locate_move_q;
  logic                         locate_end_q;
  logic                         locate_start_q;
  logic                         locate_in_span;
  logic signed [          16:0] smooth_next;
  logic signed [     NCO_W-1:0] pulled;
  logic signed [       NCO_W:0] tracked;
  logic signed [     NCO_W-1:0] step_freq;
  logic                         settled;
  logic                         handoff;
  logic        [    TIME_W-1:0] settle_next;
  logic        [    TIME_W-1:0] settle_limit;
  logic        [    TIME_W-1:0] blind_limit;
  logic        [    TIME_W-1:0] carry_limit;
  logic                         step_wait_q;
  logic                         step_apply_q;
  logic signed [     NCO_W-1:0] step_freq_q;
  logic signed [     NCO_W-1:0] locate_freq_q;
  logic signed [     NCO_W-1:0] best_freq_q;
  logic signed [     NCO_W-1:0] locate_up_q;
  logic signed [     NCO_W-1:0] locate_down_q;
  logic                         locate_in_span_q;
  logic                         locate_hold_q;
  logic        [    TIME_W-1:0] settle_limit_q;
  logic        [    TIME_W-1:0] blind_limit_q;
  logic        [     NCO_W-1:0] next_magnitude_q;
  logic                         next_in_span_q;
  logic        [       NCO_W:0] span_room_q;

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
      step_size_q  <= NCO_W'(({15'd0, mant_q} << 15) >> shift_q);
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
      .done_o (fll_done),
      .ratio_o(ratio),
      .delta_o(delta),
      .level_o(fll_level)
  );

  // FLL step, clamped around the entry frequency
  assign pulled = freq_q + delta;
  assign smooth_next = smooth_q + ((ratio - smooth_q) >>> 3);
  assign settled = (smooth_next < 17'(SETTLE_LOW)) && (smooth_next > -17'(SETTLE_LOW));
  assign settle_next = settle_time_q + (TIME_W'(32 * SAMPLE_UNITS) << decim_q);
  assign settle_limit = settle_limit_q;
  assign blind_limit = blind_limit_q;
  assign carry_limit = TIME_W'(CARRY_SYMBOLS * SYMBOL_UNITS);
  assign handoff = fll_done && (state_q == ACQ_PULL || state_q == ACQ_BLIND) && settled
                && settle_next >= settle_limit;
  assign tracked = (NCO_W + 1)'(freq_q) + (NCO_W + 1)'(trk_freq_adj_i);
  assign step_freq = step_freq_q;
  assign step_offset = negative_q ? -$signed(magnitude_q) : $signed(magnitude_q);
  assign locate_in_span = locate_offset_q <= $signed(SPAN) && locate_offset_q >= -$signed(SPAN);

  // Form the bounds of a pull and the room left to them in two halves, the
  // high half a clock after the low one. The FLL steps at most once in 16
  // clocks and nothing else moves the frequency in a pull, so both are current
  // whenever a step is taken (assertion pull_room_current).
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

  // Register the search and locate steps and the configured limits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_freq_q      <= '0;
      locate_freq_q    <= '0;
      best_freq_q      <= '0;
      locate_up_q      <= '0;
      locate_down_q    <= '0;
      locate_in_span_q <= 1'b0;
      next_magnitude_q <= '0;
      next_in_span_q   <= 1'b0;
      span_room_q      <= '0;
      settle_limit_q   <= '0;
      blind_limit_q    <= '0;
    end else begin
      step_freq_q <= negative_q ? entry_q - $signed(magnitude_q) : entry_q + $signed(magnitude_q);
      locate_freq_q <= entry_q + locate_offset_q;
      best_freq_q <= entry_q + best_offset_q;
      locate_up_q <= locate_offset_q + $signed(step_size_q);
      locate_down_q <= locate_offset_q - $signed(step_size_q);
      locate_in_span_q <= locate_in_span;
      next_magnitude_q <= magnitude_q + step_size_q;
      span_room_q <= {1'b0, SPAN} - {1'b0, step_size_q};
      next_in_span_q <= !span_room_q[NCO_W] && magnitude_q <= span_room_q[NCO_W-1:0];
      settle_limit_q <= TIME_W'(cfg_i.settle_symbols) * TIME_W'(SYMBOL_UNITS);
      blind_limit_q <= TIME_W'(cfg_i.leadin_symbols) * TIME_W'(SYMBOL_UNITS);
    end
  end

  // Hand off from the last good frequency, without the FLL, once tracking has
  // locked since reset. Any hand-off that neither tracking nor the framer locks
  // within CARRY_SYMBOLS ends, so a hand-off to noise cannot hold the track
  // state for good.
  assign carry = !restart_q && power_block && state_q == ACQ_SEARCH && !below_hail_q
              && good_valid_q && cfg_i.leadin_symbols != '0
              && (detect || blind_time_q + TIME_W'(32 * SAMPLE_UNITS) >= blind_limit);
  assign carry_timeout = power_block && state_q == ACQ_TRACK && !trk_lock_i && !marker_lock_i
                      && blind_time_q + TIME_W'(32 * SAMPLE_UNITS) >= carry_limit;

  // Track without the FLL at a rate where the widest raw offset is within the
  // tolerance of the marker search, and wait again on a detection after a
  // blind start
  assign early = !restart_q && power_block && state_q == ACQ_SEARCH && early_q && !carry
              && (detect || (cfg_i.leadin_symbols != '0
                             && blind_time_q + TIME_W'(32 * SAMPLE_UNITS) >= blind_limit));
  assign early_retry = !restart_q && power_block && state_q == ACQ_TRACK && early_q
                    && detect && blind_handoff_q && !marker_lock_i && !trk_lock_i && !trk_loss_i;

  // A marker found by mg_dmp ends the pull, and a loss while the burst is
  // still detected starts mg_trk again at once
  assign found = dmp_found_i && (state_q == ACQ_PULL || state_q == ACQ_BLIND);
  assign rejoin = state_q == ACQ_TRACK && trk_loss_i && detect && !below_hail_q;
  assign gear_limit = tracking_q ? GEAR_TRACKING : GEAR_MAX;

  // Start the FLL on a detection, a blind timeout or a detection after a blind hand-off
  always_comb begin
    fll_start = 1'b0;
    if (!restart_q && power_block) begin
      unique case (state_q)
        ACQ_SEARCH:
        fll_start = !below_hail_q && !carry && !early_q && (detect || (cfg_i.leadin_symbols != '0
                                           && blind_time_q + TIME_W'(32 * SAMPLE_UNITS) >= blind_limit));
        ACQ_BLIND: fll_start = detect && !tracking_q;
        ACQ_TRACK:
        fll_start = (detect && blind_handoff_q && !marker_lock_i && !early_q
                     || carry_timeout && detect) && !trk_lock_i && !trk_loss_i;
        default: fll_start = 1'b0;
      endcase
    end
    if (!restart_q && state_q == ACQ_LOCATE && locate_start_q) begin
      fll_start = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ACQ_SEARCH;
      freq_q          <= '0;
      entry_q         <= '0;
      good_q          <= '0;
      magnitude_q     <= '0;
      negative_q      <= 1'b0;
      dwell_q         <= '0;
      lost_q          <= '0;
      blind_time_q    <= '0;
      settle_time_q   <= '0;
      gear_q          <= '0;
      gear_count_q    <= '0;
      smooth_q        <= '0;
      blind_handoff_q <= 1'b0;
      good_valid_q    <= 1'b0;
      start_q         <= 1'b0;
      locate_offset_q <= '0;
      best_offset_q   <= '0;
      locate_index_q  <= '0;
      rewind_q        <= '0;
      locate_count_q  <= '0;
      score_q         <= '0;
      best_score_q    <= '0;
      locate_move_q   <= 1'b0;
      locate_end_q    <= 1'b0;
      locate_start_q  <= 1'b0;
      step_wait_q     <= 1'b0;
      step_apply_q    <= 1'b0;
      locate_hold_q   <= 1'b0;
      tracking_q      <= 1'b0;
      early_wait_q    <= '0;
    end else begin
      start_q <= 1'b0;
      locate_start_q <= 1'b0;
      step_wait_q <= 1'b0;
      step_apply_q <= step_wait_q && !restart_q && !(state_q == ACQ_TRACK && trk_loss_i);
      locate_hold_q <= 1'b0;
      if (state_q == ACQ_TRACK && trk_lock_i) begin
        good_q          <= freq_q;
        good_valid_q    <= 1'b1;
        blind_handoff_q <= 1'b0;
      end

      if (restart_q || (state_q == ACQ_TRACK && trk_loss_i)) begin
        // Search again from the last good frequency
        state_q         <= ACQ_SEARCH;
        freq_q          <= good_q;
        entry_q         <= good_q;
        magnitude_q     <= '0;
        negative_q      <= 1'b0;
        dwell_q         <= '0;
        lost_q          <= '0;
        blind_time_q    <= '0;
        blind_handoff_q <= 1'b0;
        tracking_q      <= 1'b0;
        early_wait_q    <= '0;
        if (!restart_q && rejoin) begin
          state_q <= ACQ_TRACK;
          start_q <= 1'b1;
        end
      end else if (found) begin
        // Hold FR and leave the frequency to the data-aided estimates
        state_q         <= ACQ_TRACK;
        blind_handoff_q <= 1'b0;
        tracking_q      <= 1'b0;
      end else if (early || early_retry) begin
        state_q         <= ACQ_TRACK;
        blind_handoff_q <= state_q == ACQ_SEARCH && !detect;
        early_wait_q    <= 5'(EARLY_BLOCKS);
      end else if (carry) begin
        // Wait for the AGC at R = 1 as the early hand-off does. Started on the
        // ramp, the equalizer can settle by CMA where the carrier loop never locks.
        state_q      <= ACQ_TRACK;
        start_q      <= !early_q;
        early_wait_q <= early_q ? 5'(EARLY_BLOCKS) : '0;
        blind_time_q <= '0;
      end else if (fll_start) begin
        if (step_apply_q) freq_q <= step_freq;
        tracking_q    <= 1'b0;
        state_q       <= (state_q == ACQ_SEARCH && !detect) ? ACQ_BLIND : ACQ_PULL;
        lost_q        <= '0;
        gear_q        <= '0;
        gear_count_q  <= '0;
        smooth_q      <= '0;
        settle_time_q <= '0;
      end else begin
        // Move to the search step chosen two clocks before
        if (step_apply_q) freq_q <= step_freq;

        unique case (state_q)
          ACQ_SEARCH: begin
            if (power_block && below_hail_q && detect) begin
              // Measure the steps around this one before the FLL starts
              state_q         <= ACQ_LOCATE;
              locate_hold_q   <= 1'b1;
              locate_offset_q <= step_offset;
              best_offset_q   <= step_offset;
              locate_index_q  <= '0;
              rewind_q        <= 3'(LOCATE_REACH);
              best_score_q    <= '0;
              locate_move_q   <= 1'b1;
              locate_end_q    <= 1'b0;
            end else if (power_block) begin
              blind_time_q <= blind_time_q + TIME_W'(32 * SAMPLE_UNITS);
              if (below_hail_q) begin
                // Step the NCO after a dwell without detection
                if (dwell_q == 5'(DWELL_BLOCKS - 1)) begin
                  dwell_q     <= '0;
                  step_wait_q <= 1'b1;
                  if (magnitude_q == '0) begin
                    magnitude_q <= step_size_q;
                    negative_q  <= 1'b0;
                  end else if (!negative_q) begin
                    negative_q <= 1'b1;
                  end else if (next_in_span_q) begin
                    magnitude_q <= next_magnitude_q;
                    negative_q  <= 1'b0;
                  end else begin
                    magnitude_q <= '0;
                    negative_q  <= 1'b0;
                  end
                end else begin
                  dwell_q <= dwell_q + 1'b1;
                end
              end
            end
          end
          ACQ_PULL, ACQ_BLIND: begin
            // A detection after the start keeps the FLL and its start
            if (power_block && state_q == ACQ_BLIND && tracking_q && detect) begin
              state_q <= ACQ_PULL;
              lost_q  <= '0;
            end
            if (power_block && state_q == ACQ_PULL) begin
              if (detect) begin
                lost_q <= '0;
              end else if (lost_q == 4'(LOST_BLOCKS - 1)) begin
                state_q      <= ACQ_SEARCH;
                freq_q       <= step_freq;
                dwell_q      <= '0;
                blind_time_q <= '0;
                tracking_q   <= 1'b0;
              end else begin
                lost_q <= lost_q + 1'b1;
              end
            end
            if (fll_done && !(power_block && state_q == ACQ_PULL && !detect
                              && lost_q == 4'(LOST_BLOCKS - 1))) begin
              // Step the frequency and track how long it has settled
              if (ROOM_W'(delta) > pull_room[0]) begin
                freq_q <= pull_bound[0];
              end else if (ROOM_W'(delta) < pull_room[1]) begin
                freq_q <= pull_bound[1];
              end else begin
                freq_q <= pulled;
              end
              smooth_q <= smooth_next;
              if (settled) begin
                settle_time_q <= settle_next;
                if (gear_count_q == 3'(GEAR_BLOCKS - 1)) begin
                  gear_count_q <= '0;
                  if (gear_q < gear_limit) gear_q <= gear_q + 1'b1;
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
              // Start mg_trk once and keep pulling until mg_dmp finds a marker
              if (handoff && !tracking_q) begin
                start_q         <= 1'b1;
                tracking_q      <= 1'b1;
                blind_handoff_q <= (state_q == ACQ_BLIND);
              end
            end
          end
          ACQ_LOCATE: begin
            // Wait a clock after every move of the candidate, so that the
            // sums above are formed from it
            if (locate_hold_q) begin
            end else if (locate_end_q) begin
              // Go to the step with the most band-edge power and start the FLL
              freq_q <= best_freq_q;
              locate_end_q <= 1'b0;
              locate_start_q <= 1'b1;
            end else if (rewind_q != '0) begin
              // Start from the lowest candidate
              locate_offset_q <= locate_down_q;
              locate_hold_q <= 1'b1;
              rewind_q <= rewind_q - 1'b1;
            end else if (locate_move_q) begin
              // Move to the next candidate within the span, or pass it over
              if (locate_in_span_q) begin
                freq_q <= locate_freq_q;
                locate_move_q <= 1'b0;
                locate_count_q <= '0;
                score_q <= '0;
              end else if (locate_index_q == 4'(LOCATE_STEPS - 1)) begin
                locate_move_q <= 1'b0;
                locate_end_q  <= 1'b1;
              end else begin
                locate_offset_q <= locate_up_q;
                locate_hold_q   <= 1'b1;
                locate_index_q  <= locate_index_q + 1'b1;
              end
            end else if (fll_done) begin
              // Skip the blocks that saw the move, then sum the log power
              locate_count_q <= locate_count_q + 1'b1;
              if (locate_count_q >= 2'(LOCATE_SKIP)) begin
                score_q <= score_q + 13'(fll_level);
              end
              if (locate_count_q == 2'(LOCATE_SKIP + LOCATE_BLOCKS - 1)) begin
                locate_hold_q <= 1'b1;
                if (score_q + 13'(fll_level) > best_score_q) begin
                  best_score_q  <= score_q + 13'(fll_level);
                  best_offset_q <= locate_offset_q;
                end
                if (locate_index_q == 4'(LOCATE_STEPS - 1)) begin
                  locate_end_q <= 1'b1;
                end else begin
                  locate_offset_q <= locate_up_q;
                  locate_index_q  <= locate_index_q + 1'b1;
                  locate_move_q   <= 1'b1;
                end
              end
            end
          end
          ACQ_TRACK: begin
            if (power_block && early_wait_q != '0) begin
              early_wait_q <= early_wait_q - 1'b1;
              start_q <= early_wait_q == 5'd1;
            end
            if (carry_timeout) begin
              // No lock from the hand-off and no burst: search again
              state_q      <= ACQ_SEARCH;
              freq_q       <= entry_q;
              blind_time_q <= '0;
            end else if (trk_lock_i || marker_lock_i || start_q) begin
              blind_time_q <= '0;
            end else if (power_block) begin
              blind_time_q <= blind_time_q + TIME_W'(32 * SAMPLE_UNITS);
            end
            if (trk_freq_valid_i && !carry_timeout) begin
              // Saturate where the two top bits of the sum differ
              if (tracked[NCO_W:NCO_W-1] == 2'b01) freq_q <= 32'sh7fff_ffff;
              else if (tracked[NCO_W:NCO_W-1] == 2'b10) freq_q <= 32'sh8000_0000;
              else freq_q <= NCO_W'(tracked);
            end
          end
          default: state_q <= ACQ_SEARCH;
        endcase
      end
    end
  end

  assign freq_offset_o = freq_q;
  assign trk_start_o = start_q;
  assign detect_o = detect;
  assign state_o = state_q;

  `MG_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MG_ASSERT(pull_room_current,
             fll_done && (state_q == ACQ_PULL || state_q == ACQ_BLIND) |-> $stable(freq_q)
             && $stable(entry_q) && $past($stable(freq_q)) && $past($stable(entry_q)), clk_i,
             rst_ni)
  `MG_ASSERT(step_freq_current, step_apply_q || (power_block && state_q == ACQ_PULL) |-> $stable
                                (magnitude_q) && $stable(negative_q) && $stable(entry_q), clk_i,
             rst_ni)
  `MG_ASSERT(
      next_magnitude_current,
      power_block && state_q == ACQ_SEARCH && below_hail_q && dwell_q == 5'(DWELL_BLOCKS - 1) |-> $stable
      (magnitude_q) && $stable(step_size_q) && $past($stable(step_size_q)), clk_i, rst_ni)
  `MG_ASSERT_NEVER(step_apply_outside_search, step_apply_q && state_q != ACQ_SEARCH, clk_i, rst_ni)
  `MG_ASSERT(locate_sums_current, state_q == ACQ_LOCATE && !locate_hold_q |-> $stable
                                  (locate_offset_q) && $stable(best_offset_q) && $stable(entry_q)
                                  && $stable(step_size_q), clk_i, rst_ni)
  `MG_ASSERT_NEVER(start_outside_track,
                   start_q && !(state_q == ACQ_TRACK || tracking_q && state_q != ACQ_SEARCH),
                   clk_i, rst_ni)
  `MG_ASSERT_NEVER(gear_beyond_limit, gear_q > GEAR_TRACKING, clk_i, rst_ni)
  `MG_ASSERT(
      pull_within_limit,
      state_q != ACQ_PULL || ((NCO_W + 1)'(freq_q) - (NCO_W + 1)'(entry_q) <= (NCO_W + 1)'(LIMIT) && (NCO_W + 1)'(entry_q) - (NCO_W + 1)'(freq_q) <= (NCO_W + 1)'(LIMIT)),
      clk_i, rst_ni)

endmodule
