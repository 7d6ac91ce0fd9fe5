// Renegotiation ladder and hold timers

`include "mg_assert.svh"

module mg_mac_ladder
  import mg_pkg::*;
  import mg_mac_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     us_tick_i,
    // the programmed parameters, thresholds and hold
    input  mg_phy_cfg_t              proposal_fwd_i,
    input  mg_phy_cfg_t              proposal_rev_i,
    input  logic                     pin_params_i,
    input  logic        [ESN0_W-1:0] up_esn0_i,
    input  logic        [ESN0_W-1:0] down_esn0_i,
    input  logic        [       7:0] hold_ms_i,
    input  logic        [       1:0] step_i,
    input  logic                     renegotiating_i,
    // forward: own transmit code rate and the reports of the peer
    input  mg_rate_e                 tx_rate_i,
    input  logic                     report_valid_i,
    input  logic        [ESN0_W-1:0] report_i,
    // reverse: block headers from the peer
    input  logic                     hdr_valid_i,
    input  mg_rx_blk_t               hdr_i,
    input  mg_mod_e                  fwd_modulation_i,
    input  mg_mod_e                  rev_modulation_i,
    // session events
    input  logic                     new_session_i,
    input  logic                     forget_i,
    input  logic                     restart_i,
    input  logic                     propose_i,
    input  logic                     commit_i,
    input  logic                     revert_i,
    output logic                     due_o,
    output mg_phy_cfg_t              fwd_o,
    output mg_phy_cfg_t              rev_o,
    output logic                     upset_o
);

  localparam int unsigned US_PER_MS = 1000;
  localparam int unsigned PRESCALE_W = $clog2(US_PER_MS);
  localparam int unsigned HIGH_MARGIN = 12;

  typedef enum logic [1:0] {
    COND_NONE = 2'd0,
    COND_LOW  = 2'd1,
    COND_HIGH = 2'd2
  } condition_e;

  typedef struct packed {
    logic              seen;
    logic [ESN0_W-1:0] esn0;
    condition_e        condition;
    logic [7:0]        timer;
  } direction_t;

  typedef struct packed {
    logic [PRESCALE_W-1:0] prescale;
    direction_t            fwd;
    direction_t            rev;
    mg_rate_e              rev_rate;
    level_t                fwd_level;
    level_t                rev_level;
    level_t                fwd_proposed;
    level_t                rev_proposed;
    level_t                fwd_bottom;
    level_t                rev_bottom;
    logic [7:0]            fwd_bottom_rate;
    logic [7:0]            rev_bottom_rate;
    logic                  no_up;
  } state_t;

  state_t                  state_q;
  state_t                  state_d;
  logic                    ms_tick;
  condition_e              fwd_condition;
  condition_e              rev_condition;
  level_t                  fwd_current;
  level_t                  rev_current;
  logic                    fwd_reached;
  logic                    rev_reached;
  logic       [ESN0_W-1:0] fwd_down_threshold;
  logic       [ESN0_W-1:0] fwd_up_threshold;
  logic       [ESN0_W-1:0] rev_down_threshold;
  logic       [ESN0_W-1:0] rev_up_threshold;
  logic                    fwd_down;
  logic                    fwd_up;
  logic                    rev_down;
  logic                    rev_up;
  level_t                  fwd_next;
  level_t                  rev_next;

  // An upset copy is outvoted and written back by the register itself
  logic                    state_mismatch;

  // Parameters of one level: BPSK below a QPSK level 0, then R doubled per
  // level. R saturates at the build's largest divisor, or at R0 if that is
  // larger, so a level never runs faster than the one above it.
  function automatic mg_phy_cfg_t level_phy(mg_phy_cfg_t programmed, level_t level);
    mg_phy_cfg_t        result;
    logic        [ 2:0] doublings;
    logic        [14:0] scaled;
    logic        [ 7:0] ceiling;
    result = programmed;
    doublings = level;
    if (!is_bpsk(programmed.modulation) && level != '0) begin
      result.modulation = (programmed.modulation == MOD_DQPSK) ? MOD_DBPSK : MOD_BPSK;
      doublings = level - 1'b1;
    end
    scaled = 15'(programmed.rate_div) << doublings;
    ceiling = (32'(programmed.rate_div) > RATE_DIV_MAX) ? programmed.rate_div : 8'(RATE_DIV_MAX);
    result.rate_div = (scaled > 15'(ceiling)) ? ceiling : scaled[7:0];
    return result;
  endfunction

  // The bottom of a ladder, where the divisor saturates
  function automatic level_t bottom(mg_phy_cfg_t programmed);
    level_t result;
    result = level_t'(LEVELS - 1);
    for (int level = LEVELS - 2; level >= 0; level--) begin
      if (level_phy(
              programmed, level_t'(level)
          ) == level_phy(
              programmed, level_t'(level + 1)
          )) begin
        result = level_t'(level);
      end
    end
    return result;
  endfunction

  // The same parameters on the path to those in use. No level above the
  // bottom saturates, and the bottom's divisor is found a clock ahead.
  function automatic mg_phy_cfg_t ladder_phy(mg_phy_cfg_t programmed, level_t level,
                                             level_t bottom_level, logic [7:0] bottom_rate);
    mg_phy_cfg_t       result;
    logic        [2:0] doublings;
    result = programmed;
    doublings = level;
    if (!is_bpsk(programmed.modulation) && level != '0) begin
      result.modulation = (programmed.modulation == MOD_DQPSK) ? MOD_DBPSK : MOD_BPSK;
      doublings = level - 1'b1;
    end
    if (level != '0) begin
      result.rate_div = (level == bottom_level) ? bottom_rate : programmed.rate_div << doublings;
    end
    return result;
  endfunction

  // Step 1 is BPSK with R doubled, two levels below a QPSK level 0
  function automatic level_t step_one(mg_mod_e modulation, level_t level, level_t limit);
    logic [3:0] lower;
    lower = {1'b0, level} + ((!is_bpsk(modulation) && level == '0) ? 4'd2 : 4'd1);
    return (lower > {1'b0, limit}) ? limit : lower[2:0];
  endfunction

  // A direction is low at rate 1/2 below the down threshold, and high
  // uncoded at a margin of 3 dB above the up threshold
  function automatic condition_e classify(logic seen, mg_rate_e rate, logic [ESN0_W-1:0] esn0,
                                          logic [ESN0_W-1:0] down, logic [ESN0_W-1:0] up);
    if (!seen) return COND_NONE;
    if (rate == RATE_1_2 && esn0 < down) return COND_LOW;
    if (rate == RATE_UNCODED && {1'b0, esn0} >= {1'b0, up} + (ESN0_W + 1)'(HIGH_MARGIN)) begin
      return COND_HIGH;
    end
    return COND_NONE;
  endfunction

  function automatic direction_t follow(direction_t direction, condition_e condition, logic tick,
                                        logic clear);
    direction_t result;
    result = direction;
    result.condition = condition;
    if (clear || condition != direction.condition) begin
      result.timer = '0;
    end else if (tick && condition != COND_NONE && direction.timer != '1) begin
      result.timer = direction.timer + 1'b1;
    end
    return result;
  endfunction

  // Millisecond prescaler shared by both timers
  assign ms_tick = us_tick_i && state_q.prescale == PRESCALE_W'(US_PER_MS - 1);

  // Classify both directions from what was last seen
  assign fwd_down_threshold = threshold(down_esn0_i, fwd_modulation_i);
  assign fwd_up_threshold = threshold(up_esn0_i, fwd_modulation_i);
  assign rev_down_threshold = threshold(down_esn0_i, rev_modulation_i);
  assign rev_up_threshold = threshold(up_esn0_i, rev_modulation_i);
  assign fwd_condition = classify(
      state_q.fwd.seen, tx_rate_i, state_q.fwd.esn0, fwd_down_threshold, fwd_up_threshold
  );
  assign rev_condition = classify(
      state_q.rev.seen, state_q.rev_rate, state_q.rev.esn0, rev_down_threshold, rev_up_threshold
  );

  // Levels in force and the moves the timers allow
  assign fwd_current = (step_i == 2'd1 && !pin_params_i) ? step_one(
      proposal_fwd_i.modulation, state_q.fwd_level, state_q.fwd_bottom
  ) : state_q.fwd_level;
  assign rev_current = (step_i == 2'd1 && !pin_params_i) ? step_one(
      proposal_rev_i.modulation, state_q.rev_level, state_q.rev_bottom
  ) : state_q.rev_level;

  assign fwd_reached = hold_ms_i != '0 && fwd_condition == state_q.fwd.condition
                       && state_q.fwd.timer >= hold_ms_i;
  assign rev_reached = hold_ms_i != '0 && rev_condition == state_q.rev.condition
                       && state_q.rev.timer >= hold_ms_i;
  assign fwd_down = fwd_reached && fwd_condition == COND_LOW && fwd_current < state_q.fwd_bottom;
  assign rev_down = rev_reached && rev_condition == COND_LOW && rev_current < state_q.rev_bottom;
  assign fwd_up = fwd_reached && fwd_condition == COND_HIGH && fwd_current != '0 && !state_q.no_up;
  assign rev_up = rev_reached && rev_condition == COND_HIGH && rev_current != '0 && !state_q.no_up;
  assign fwd_next = fwd_down ? fwd_current + 1'b1 : fwd_up ? fwd_current - 1'b1 : fwd_current;
  assign rev_next = rev_down ? rev_current + 1'b1 : rev_up ? rev_current - 1'b1 : rev_current;
  assign due_o = fwd_down || fwd_up || rev_down || rev_up;

  always_comb begin
    state_d = state_q;

    // Find the bottom of each ladder a clock ahead, off the path to the
    // parameters in use. The programmed parameters are held from the
    // proposal on, and step 1 or a renegotiation comes far later.
    state_d.fwd_bottom = bottom(proposal_fwd_i);
    state_d.rev_bottom = bottom(proposal_rev_i);
    state_d.fwd_bottom_rate = level_phy(proposal_fwd_i, state_d.fwd_bottom).rate_div;
    state_d.rev_bottom_rate = level_phy(proposal_rev_i, state_d.rev_bottom).rate_div;

    // Count microseconds to the next millisecond
    if (us_tick_i) begin
      state_d.prescale = ms_tick ? '0 : state_q.prescale + 1'b1;
    end

    // Take each report, and each header that is not idle
    if (report_valid_i) begin
      state_d.fwd.seen = 1'b1;
      state_d.fwd.esn0 = report_i;
    end
    if (hdr_valid_i && hdr_i.hdr.btype != BLK_IDLE) begin
      state_d.rev.seen = 1'b1;
      state_d.rev.esn0 = hdr_i.esn0;
      state_d.rev_rate = hdr_i.hdr.rate;
    end

    // Time each direction while its condition holds
    state_d.fwd = follow(state_d.fwd, fwd_condition, ms_tick, restart_i);
    state_d.rev = follow(state_d.rev, rev_condition, ms_tick, restart_i);

    // Latch the proposal, and make its levels the session's on commit
    if (propose_i) begin
      state_d.fwd_proposed = fwd_next;
      state_d.rev_proposed = rev_next;
    end
    if (commit_i) begin
      state_d.fwd_level = state_q.fwd_proposed;
      state_d.rev_level = state_q.rev_proposed;
    end
    if (revert_i) state_d.no_up = 1'b1;

    // Forget what was seen on the parameters before a switch
    if (forget_i || new_session_i) begin
      state_d.fwd = '0;
      state_d.rev = '0;
    end
    if (new_session_i) begin
      state_d.fwd_level = '0;
      state_d.rev_level = '0;
      state_d.fwd_proposed = '0;
      state_d.rev_proposed = '0;
      state_d.no_up = 1'b0;
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  // Parameters of the proposal being made, or of the next one
  assign fwd_o = ladder_phy(
      proposal_fwd_i,
      renegotiating_i ? state_q.fwd_proposed : fwd_current,
      state_q.fwd_bottom,
      state_q.fwd_bottom_rate
  );
  assign rev_o = ladder_phy(
      proposal_rev_i,
      renegotiating_i ? state_q.rev_proposed : rev_current,
      state_q.rev_bottom,
      state_q.rev_bottom_rate
  );

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(1)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i(state_mismatch),
      .upset_o   (upset_o)
  );

  `MG_ASSERT_NEVER(proposal_moves_nothing,
                   propose_i && fwd_next == fwd_current && rev_next == rev_current, clk_i, rst_ni)
  `MG_ASSERT_NEVER(level_below_bottom,
                   propose_i && (fwd_next > state_q.fwd_bottom || rev_next > state_q.rev_bottom),
                   clk_i, rst_ni)

  // Block sizes do not matter here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^hdr_i.hdr.size;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
