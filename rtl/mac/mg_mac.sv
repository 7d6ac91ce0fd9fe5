// Session unit

`include "mg_assert.svh"

module mg_mac
  import mg_pkg::*;
  import mg_mac_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          us_tick_i,
    input  mg_mac_cfg_t                   cfg_i,
    input  logic                          connect_i,
    input  logic                          teardown_i,
    input  logic                          hdr_valid_i,
    input  mg_rx_blk_t                    hdr_i,
    input  logic                          rx_cw_valid_i,
    input  logic             [  CW_W-1:0] rx_cw_i,
    output logic                          mac_cw_valid_o,
    input  logic                          mac_cw_ready_i,
    output logic             [  CW_W-1:0] mac_cw_o,
    input  logic                          peer_esn0_valid_i,
    input  logic             [ESN0_W-1:0] peer_esn0_i,
    input  logic                          retx_limit_i,
    input  logic                          refetch_error_i,
    input  logic                          tx_blk_start_i,
    input  logic                          tx_blk_done_i,
    input  logic                          tx_taken_i,
    input  logic                          tx_taken_ctrl_i,
    input  logic                          tx_frame_busy_i,
    input  logic                          tx_on_i,
    output mg_phy_cfg_t                   tx_phy_o,
    output mg_phy_cfg_t                   rx_phy_o,
    output logic                          tx_enable_o,
    output logic                          tx_restart_o,
    output logic                          tx_frames_o,
    output logic                          tx_drop_o,
    output logic                          tx_flush_o,
    output logic                          rx_restart_o,
    output mg_session_info_t              session_o,
    output logic                          session_reset_o,
    output logic                          session_end_o,
    output mg_end_cause_e                 end_cause_o,
    output logic                          session_start_o,
    output logic             [      23:0] sender_timeout_us_o,
    output logic             [      23:0] plcw_floor_us_o,
    output logic             [       3:0] state_o,
    output logic                          tmr_upset_o
);

  localparam int unsigned TIMER_W = 24;
  localparam int unsigned STEP_HAIL = 2;

  // session state, voted
  typedef struct packed {
    mac_state_e         state;
    mg_session_t        session;
    mg_session_t        next_session;
    logic [1:0]         tag;
    logic [1:0]         step;
    params_t            in_use;
    params_t            committed;
    params_t            target;
    logic               revert_run;
    logic               renegotiating;
    logic               proposal_due;
    logic               heard;
    logic               confirming;
    logic               want;
    logic [TIMER_W-1:0] silence;
    logic [TIMER_W-1:0] phase;
    logic [TIMER_W-1:0] watchdog;
    logic               switch_after_send;
    logic               dropping;
    logic [1:0]         guard;
    mg_end_cause_e      cause;
  } state_t;

  // registered outputs, voted
  typedef struct packed {
    logic          tx_restart;
    logic          rx_restart;
    logic          session_reset;
    logic          session_end;
    logic          session_start;
    mg_end_cause_e end_cause;
  } outputs_t;

  mg_mac_cfg_t          cfg_q;
  mg_mac_cfg_t          cfg_d;
  rate_cfg_t            rate_cfg_live;
  rate_cfg_t            rate_cfg_held;
  rate_cfg_t            rate_cfg;
  logic                 take_rate_cfg;
  state_t               state_q;
  state_t               state_d;
  outputs_t             outputs_q;
  outputs_t             outputs_d;

  // An upset copy is outvoted and written back by the register itself
  logic                 state_mismatch;
  logic                 cfg_mismatch;
  logic                 outputs_mismatch;
  logic                 upset_mismatch;
  logic                 own_upset;
  logic                 ladder_upset;
  logic                 rate_upset;
  logic                 words_upset;
  logic                 turn_upset;

  logic                 proposal_valid;
  proposal_t            proposal;
  logic          [23:0] airtime;
  logic                 in_session;
  logic                 holding;
  logic                 restart;
  logic                 end_now;
  mg_end_cause_e        end_cause;
  logic                 start_pulse;
  logic                 reset_pulse;
  logic                 take_turn;
  logic                 repropose;
  logic                 word_sent;
  logic                 sending;
  logic                 frames;
  logic                 tx_drop;
  logic                 end_bound;
  logic                 confirm;
  logic                 confirm_sparse;
  answer_e              answer;
  logic                 propose;
  logic                 ending;
  logic                 hold;
  logic                 accept_sent;
  logic                 renegotiation_sent;
  logic                 caller;
  logic          [ 3:0] rx_type;
  mg_session_t          rx_session;
  logic                 rx_ours;
  params_t              hail_params;
  params_t              proposal_params;
  logic                 renegotiate;
  logic                 new_session;
  logic                 ladder_due;
  logic                 ladder_restart;
  logic                 ladder_commit;
  logic                 ladder_revert;
  mg_phy_cfg_t          ladder_fwd;
  mg_phy_cfg_t          ladder_rev;
  mg_rate_e             rate;

  assign caller = cfg_q.caller;
  assign rx_type = rx_cw_i[31:28];
  assign rx_session = rx_cw_i[27:24];
  assign in_session = state_q.state inside {MAC_WAIT, MAC_PROPOSE, MAC_SWITCH, MAC_RUN};
  assign rx_ours = rx_cw_valid_i && in_session && rx_session == state_q.session;
  assign ending = end_now && (in_session || state_q.state == MAC_HAIL);
  assign hold = !cfg_q.enable && state_q.state != MAC_OFF;
  assign confirm = state_q.state == MAC_SWITCH && state_q.heard
                   || state_q.state == MAC_RUN && state_q.confirming;
  assign confirm_sparse = state_q.state == MAC_RUN;

  // Parameters of the hailing channel, and of the proposal step or the
  // renegotiation from the ladder
  always_comb begin
    hail_params = '{fwd: cfg_q.hail_phy, rev: cfg_q.hail_phy, full_duplex: 1'b0, hailing: 1'b1};
    proposal_params = '{
        fwd: ladder_fwd,
        rev: ladder_rev,
        full_duplex: cfg_q.full_duplex,
        hailing: 1'b0
    };
    if (!cfg_q.pin_params && state_q.step >= 2'(STEP_HAIL) && !state_q.renegotiating) begin
      proposal_params = hail_params;
      proposal_params.hailing = 1'b0;
    end
  end

  mg_mac_ladder u_ladder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .us_tick_i       (us_tick_i),
      .proposal_fwd_i  (cfg_q.proposal_fwd),
      .proposal_rev_i  (cfg_q.proposal_rev),
      .pin_params_i    (cfg_q.pin_params),
      .up_esn0_i       (cfg_q.adapt_up_esn0),
      .down_esn0_i     (cfg_q.adapt_down_esn0),
      .hold_ms_i       (cfg_q.reneg_hold_ms),
      .step_i          (state_q.step),
      .renegotiating_i (state_q.renegotiating),
      .tx_rate_i       (rate),
      .report_valid_i  (peer_esn0_valid_i),
      .report_i        (peer_esn0_i),
      .hdr_valid_i     (hdr_valid_i),
      .hdr_i           (hdr_i),
      .fwd_modulation_i(state_q.in_use.fwd.modulation),
      .rev_modulation_i(state_q.in_use.rev.modulation),
      .new_session_i   (new_session),
      .forget_i        (restart || start_pulse),
      .restart_i       (ladder_restart),
      .propose_i       (renegotiate),
      .commit_i        (ladder_commit),
      .revert_i        (ladder_revert),
      .due_o           (ladder_due),
      .fwd_o           (ladder_fwd),
      .rev_o           (ladder_rev),
      .upset_o         (ladder_upset)
  );

  mg_mac_rate u_rate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (rate_cfg),
      .modulation_i  (tx_phy_o.modulation),
      .start_i       (start_pulse),
      .run_i         (state_q.state == MAC_RUN),
      .hold_i        (hold),
      .report_valid_i(peer_esn0_valid_i),
      .report_i      (peer_esn0_i),
      .rate_o        (rate),
      .upset_o       (rate_upset)
  );

  mg_mac_words u_words (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rx_cw_valid_i   (rx_cw_valid_i),
      .rx_cw_i         (rx_cw_i),
      .proposal_valid_o(proposal_valid),
      .proposal_o      (proposal),
      .tx_phy_i        (tx_phy_o),
      .rx_phy_i        (rx_phy_o),
      .airtime_us_o    (airtime),
      .plcw_floor_us_o (plcw_floor_us_o),
      .upset_o         (words_upset)
  );

  mg_mac_turn u_turn (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .us_tick_i           (us_tick_i),
      .caller_i            (caller),
      .local_addr_i        (cfg_q.local_addr),
      .peer_addr_i         (cfg_q.peer_addr),
      .burst_blocks_i      (cfg_q.burst_blocks),
      .turn_timeout_us_i   (cfg_q.turn_timeout_us),
      .state_i             (state_q.state),
      .next_state_i        (state_d.state),
      .session_i           (state_q.session),
      .tag_i               (state_q.tag),
      .params_i            (proposal_params),
      .full_duplex_i       (state_q.in_use.full_duplex),
      .next_full_duplex_i  (state_d.in_use.full_duplex),
      .heard_i             (state_q.heard),
      .confirm_i           (confirm),
      .confirm_sparse_i    (confirm_sparse),
      .switch_pending_i    (state_q.switch_after_send),
      .renegotiation_due_i (state_q.proposal_due),
      .take_turn_i         (take_turn),
      .restart_i           (restart),
      .renegotiate_i       (renegotiate),
      .answer_i            (answer),
      .propose_i           (propose),
      .end_i               (ending),
      .end_cause_i         (end_cause),
      .end_bound_i         (end_bound),
      .session_reset_i     (reset_pulse),
      .dropping_i          (state_q.dropping),
      .hold_i              (hold),
      .hdr_valid_i         (hdr_valid_i),
      .rx_cw_valid_i       (rx_cw_valid_i),
      .rx_head_i           (rx_cw_i[CW_W-1-:$bits(cw_head_t)]),
      .mac_cw_valid_o      (mac_cw_valid_o),
      .mac_cw_ready_i      (mac_cw_ready_i),
      .mac_cw_o            (mac_cw_o),
      .blk_start_i         (tx_blk_start_i),
      .blk_done_i          (tx_blk_done_i),
      .tx_taken_i          (tx_taken_i),
      .tx_taken_ctrl_i     (tx_taken_ctrl_i),
      .frame_busy_i        (tx_frame_busy_i),
      .holding_o           (holding),
      .sending_o           (sending),
      .frames_o            (frames),
      .tx_enable_o         (tx_enable_o),
      .tx_drop_o           (tx_drop),
      .accept_sent_o       (accept_sent),
      .renegotiation_sent_o(renegotiation_sent),
      .word_sent_o         (word_sent),
      .upset_o             (turn_upset)
  );

  // The ending state sends the teardown word for at most one recovery time
  assign end_bound = state_q.state == MAC_ENDING && state_q.phase >= cfg_q.recovery_us;

  always_comb begin
    state_d = state_q;
    restart = 1'b0;
    end_now = 1'b0;
    end_cause = END_NONE;
    start_pulse = 1'b0;
    reset_pulse = 1'b0;
    take_turn = 1'b0;
    repropose = 1'b0;
    answer = ANS_NONE;
    propose = 1'b0;
    renegotiate = 1'b0;
    new_session = 1'b0;
    ladder_restart = 1'b0;
    ladder_commit = 1'b0;
    ladder_revert = 1'b0;

    // Count contact, the phase timer and the watchdog. Silence adds up over
    // the turns of the peer.
    if (hdr_valid_i) begin
      state_d.silence = '0;
    end else if (us_tick_i && state_q.silence != '1 && !(holding && !state_q.in_use.full_duplex)) begin
      state_d.silence = state_q.silence + 1'b1;
    end
    if (us_tick_i && state_q.phase != '1) state_d.phase = state_q.phase + 1'b1;
    if (us_tick_i && (in_session || state_q.state == MAC_HAIL) && state_q.state != MAC_RUN
        && state_q.watchdog != '1) begin
      state_d.watchdog = state_q.watchdog + 1'b1;
    end

    // Host connect, remembered until the unit can act on it
    if (connect_i) state_d.want = 1'b1;

    // Let the transmitter drop what it holds for a whole microsecond once it
    // is off, which outlasts a block still being handed over and encoded
    if (!tx_drop || tx_on_i) begin
      state_d.guard = '0;
    end else if (us_tick_i) begin
      state_d.guard = state_q.guard + 1'b1;
      if (state_q.guard == 2'd1) state_d.dropping = 1'b0;
    end

    unique case (state_q.state)
      MAC_OFF: begin
        if (cfg_q.enable && state_q.want) begin
          state_d.want = 1'b0;
          state_d.phase = '0;
          state_d.in_use = hail_params;
          restart = 1'b1;
          state_d.state = caller ? MAC_QUIET : MAC_LISTEN;
        end
      end

      // Keep silent for a recovery time before hailing, counted from the
      // transmitter being off
      MAC_QUIET: begin
        if (tx_on_i) state_d.phase = '0;
        if (state_q.phase >= cfg_q.recovery_us && !tx_on_i && !state_q.dropping) begin
          state_d.state = MAC_HAIL;
          // next_session holds the number less one, so the first is 1
          state_d.session = state_q.next_session + 1'b1;
          state_d.next_session = state_q.next_session + 1'b1;
          state_d.step = '0;
          state_d.watchdog = '0;
          new_session = 1'b1;
          take_turn = 1'b1;
        end
      end

      MAC_HAIL: begin
        if (rx_cw_valid_i && rx_type == CW_HAIL_REPLY && rx_cw_i[23]
            && rx_session == state_q.session && rx_cw_i[15:0] == cfg_q.peer_addr) begin
          reset_pulse = 1'b1;
          state_d.state = MAC_PROPOSE;
          state_d.revert_run = 1'b0;
          state_d.tag = state_q.tag + 1'b1;
          // Queue the proposal now only while sending, else in the next turn.
          // Words queued without the turn would wait in the framer and delay
          // the confirm after a switch, and behind a turn word they would
          // reach the responder in its own turn.
          propose = sending;
        end
      end

      MAC_PROPOSE: begin
        if (rx_ours && rx_type == CW_ACCEPT && rx_cw_i[22:21] == state_q.tag) begin
          if (rx_cw_i[23]) begin
            state_d.state = MAC_SWITCH;
            state_d.target = state_q.in_use;
            state_d.in_use = proposal_params;
            state_d.heard = 1'b0;
            state_d.phase = '0;
            restart = 1'b1;
          end else if (rx_cw_i[20:18] == REJECT_PARAMS && !cfg_q.pin_params
                       && state_q.step != 2'(STEP_HAIL)) begin
            // propose the next step in the next burst
            state_d.step = bump(state_q.step);
            state_d.tag  = state_q.tag + 1'b1;
          end else begin
            end_now   = 1'b1;
            end_cause = END_PEER;
          end
        end
      end

      MAC_SWITCH: begin
        if (hdr_valid_i && !state_q.heard) state_d.heard = 1'b1;
        if (rx_ours && rx_type == CW_CONFIRM && rx_cw_i[23:22] == state_q.tag) begin
          state_d.state = MAC_RUN;
          state_d.committed = state_q.in_use;
          state_d.confirming = 1'b1;
          state_d.watchdog = '0;
          start_pulse = 1'b1;
          if (!state_q.heard) state_d.heard = 1'b1;
          // a renegotiation moves the session to its levels at step 0
          if (state_q.renegotiating) begin
            state_d.renegotiating = 1'b0;
            state_d.step = '0;
            ladder_commit = 1'b1;
          end
        end else if (state_q.phase >= cfg_q.switch_deadline_us) begin
          // revert to what was in use before the switch
          restart = 1'b1;
          if (state_q.renegotiating) begin
            state_d.renegotiating = 1'b0;
            ladder_revert = 1'b1;
          end else if (caller && !state_q.in_use.hailing) begin
            state_d.step = bump(state_q.step);
          end
          if (state_q.revert_run) begin
            state_d.state = MAC_RUN;
            state_d.in_use = state_q.committed;
            state_d.confirming = 1'b0;
            state_d.watchdog = '0;
          end else begin
            state_d.in_use = hail_params;
            state_d.state  = caller ? MAC_PROPOSE : MAC_WAIT;
            if (caller) begin
              state_d.tag = state_q.tag + 1'b1;
              propose = 1'b1;
            end
          end
        end
      end

      MAC_RUN: begin
        if (state_q.confirming && state_q.phase >= cfg_q.switch_deadline_us) begin
          state_d.confirming = 1'b0;
        end
        if (caller && rx_ours && rx_type == CW_HAIL_REPLY && !rx_cw_i[23]) begin
          // the responder waits at the hailing parameters
          repropose = 1'b1;
        end

        // Renegotiate when a hold timer has run out, staying committed
        if (caller && !state_q.renegotiating && !state_q.confirming && !cfg_q.pin_params
            && state_q.step < 2'(STEP_HAIL) && ladder_due) begin
          renegotiate = 1'b1;
          state_d.renegotiating = 1'b1;
          state_d.proposal_due = 1'b1;
          state_d.tag = state_q.tag + 1'b1;
          state_d.phase = '0;
        end

        // Wait for the answer until the deadline, counted once the words are queued
        if (caller && state_q.renegotiating && rx_ours && rx_type == CW_ACCEPT
            && rx_cw_i[22:21] == state_q.tag) begin
          if (rx_cw_i[23]) begin
            state_d.state = MAC_SWITCH;
            state_d.in_use = proposal_params;
            state_d.revert_run = 1'b1;
            state_d.heard = 1'b0;
            state_d.phase = '0;
            restart = 1'b1;
          end else if (rx_cw_i[20:18] == REJECT_PARAMS) begin
            state_d.renegotiating = 1'b0;
            ladder_restart = 1'b1;
          end
        end else if (state_q.renegotiating && !state_q.proposal_due
                     && state_q.phase >= cfg_q.switch_deadline_us) begin
          state_d.renegotiating = 1'b0;
          ladder_restart = 1'b1;
        end
      end

      MAC_LISTEN, MAC_WAIT: begin
      end

      // Leave once the teardown word has left, or a recovery time has passed,
      // and the transmitter has dropped what it still held
      MAC_ENDING: begin
        if (!state_q.dropping) begin
          state_d.state = MAC_OFF;
          state_d.want  = cfg_i.enable && (cfg_i.auto_rehail || !caller);
        end
      end

      default: begin
        state_d.state = MAC_OFF;
      end
    endcase

    // Responder: a marked hail for this modem starts a new session
    if (!caller && rx_cw_valid_i && rx_type == CW_HAIL && rx_cw_i[23]
        && rx_cw_i[15:0] == cfg_q.local_addr && state_q.state inside {MAC_LISTEN, MAC_WAIT,
        MAC_SWITCH, MAC_RUN}) begin
      if (in_session) begin
        end_now   = 1'b1;
        end_cause = END_NEW_SESSION;
      end
      reset_pulse = 1'b1;
      state_d.state = MAC_WAIT;
      state_d.session = rx_session;
      state_d.watchdog = '0;
      if (!state_q.in_use.hailing) begin
        state_d.in_use = hail_params;
        restart = 1'b1;
      end
      answer = ANS_REPLY;
      state_d.switch_after_send = 1'b0;
    end

    // Responder: answer a proposal of the session with its tag
    if (!caller && proposal_valid && in_session && proposal.session == state_q.session) begin
      state_d.tag = proposal.tag;
      if (proposal.usable) begin
        answer = ANS_ACCEPT;
        state_d.target = proposal.params;
        if (state_q.state != MAC_SWITCH) state_d.revert_run = state_q.state == MAC_RUN;
      end else begin
        answer = ANS_REJECT;
      end
    end

    // Responder: switch once the block that carries the accept has left
    if (state_q.switch_after_send && word_sent) begin
      state_d.switch_after_send = 1'b0;
      state_d.state = MAC_SWITCH;
      if (state_q.state == MAC_RUN) state_d.committed = state_q.in_use;
      state_d.in_use = state_q.target;
      state_d.heard = 1'b0;
      state_d.phase = '0;
      restart = 1'b1;
    end

    // Silence: move to the hailing parameters within the session
    if (in_session && state_q.silence >= cfg_q.recovery_us
        && !(state_q.in_use.hailing && (state_q.state == MAC_WAIT || caller))) begin
      state_d.silence = '0;
      if (caller) begin
        repropose = 1'b1;
      end else begin
        state_d.state = MAC_WAIT;
        state_d.in_use = hail_params;
        state_d.switch_after_send = 1'b0;
        answer = ANS_WAITING;
        restart = 1'b1;
      end
    end

    // Words from the peer that end the session
    if (rx_ours && rx_type == CW_TEARDOWN) begin
      end_now   = 1'b1;
      end_cause = END_PEER;
    end
    if (caller && rx_ours && rx_type == CW_ACCEPT && !rx_cw_i[23]
        && rx_cw_i[20:18] == REJECT_SESSION && rx_cw_i[22:21] == state_q.tag
        && (state_q.state == MAC_PROPOSE
            || state_q.state == MAC_RUN && state_q.renegotiating)) begin
      end_now   = 1'b1;
      end_cause = END_PEER;
    end

    // Local reasons to end the session
    if (in_session || state_q.state == MAC_HAIL) begin
      if (teardown_i) begin
        end_now   = 1'b1;
        end_cause = END_HOST;
      end else if (retx_limit_i) begin
        end_now   = 1'b1;
        end_cause = END_RETX_LIMIT;
      end else if (refetch_error_i) begin
        end_now   = 1'b1;
        end_cause = END_REFETCH_ERR;
      end else if (state_q.watchdog >= cfg_q.watchdog_us
                   && (in_session || state_q.state == MAC_HAIL)) begin
        end_now   = 1'b1;
        end_cause = END_WATCHDOG;
      end
    end

    // Go to the hailing parameters and propose again, one step more robust
    // if the parameters lost were not the hailing ones
    if (repropose) begin
      if (!state_q.in_use.hailing) begin
        state_d.step = bump(state_q.step);
        restart = 1'b1;
      end
      state_d.in_use = hail_params;
      state_d.state = MAC_PROPOSE;
      state_d.revert_run = 1'b0;
      state_d.confirming = 1'b0;
      state_d.renegotiating = 1'b0;
      state_d.proposal_due = 1'b0;
      state_d.tag = state_q.tag + 1'b1;
      take_turn = 1'b1;
    end

    // Take the words queued for this burst
    if (accept_sent) state_d.switch_after_send = 1'b1;
    if (renegotiation_sent) begin
      state_d.proposal_due = 1'b0;
      state_d.phase = '0;
    end

    // Count silence from the restart of the receiver
    if (restart) state_d.silence = '0;

    // End the session, send a teardown where the cause asks for one
    if (end_now && in_session || end_now && state_q.state == MAC_HAIL) begin
      state_d.state = MAC_ENDING;
      state_d.cause = end_cause;
      state_d.phase = '0;
      state_d.dropping = 1'b1;
      state_d.guard = '0;
      state_d.switch_after_send = 1'b0;
      state_d.confirming = 1'b0;
      // a new session follows at once on the responder
      if (end_cause == END_NEW_SESSION) begin
        state_d.state = MAC_WAIT;
        state_d.cause = END_NEW_SESSION;
      end
    end
    if (hold) begin
      state_d = state_q;
      state_d.state = MAC_OFF;
      state_d.want = 1'b0;
    end

    // Drop a renegotiation outside a committed session and its switch
    if (!(state_d.state inside {MAC_RUN, MAC_SWITCH})) begin
      state_d.renegotiating = 1'b0;
      state_d.proposal_due  = 1'b0;
    end
  end

  function automatic logic [1:0] bump(logic [1:0] step);
    return (step == 2'(STEP_HAIL)) ? step : step + 1'b1;
  endfunction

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

  // Code rate controls, as written and as held
  assign rate_cfg_live = '{
          pin: cfg_i.pin_code_rate,
          pinned: cfg_i.pinned_code_rate,
          up_esn0: cfg_i.adapt_up_esn0,
          down_esn0: cfg_i.adapt_down_esn0,
          hold_reports: cfg_i.adapt_hold_blocks
      };
  assign rate_cfg_held = '{
          pin: cfg_q.pin_code_rate,
          pinned: cfg_q.pinned_code_rate,
          up_esn0: cfg_q.adapt_up_esn0,
          down_esn0: cfg_q.adapt_down_esn0,
          hold_reports: cfg_q.adapt_hold_blocks
      };

  // A report or a readable header of the peer takes the code rate controls,
  // and the rate unit already steps on the values taken with the report
  assign take_rate_cfg = peer_esn0_valid_i || hdr_valid_i;
  assign rate_cfg = take_rate_cfg ? rate_cfg_live : rate_cfg_held;

  // Follow the configuration outside a session, and hold it from the start
  // of a session to the end of its teardown. The enable and CFG_MODE bit 2
  // are read once more when the ending state is left.
  always_comb begin
    cfg_d = cfg_i;
    if (in_session || state_q.state == MAC_ENDING) begin
      cfg_d = cfg_q;
      if (take_rate_cfg) begin
        cfg_d.pin_code_rate = cfg_i.pin_code_rate;
        cfg_d.pinned_code_rate = cfg_i.pinned_code_rate;
        cfg_d.adapt_up_esn0 = cfg_i.adapt_up_esn0;
        cfg_d.adapt_down_esn0 = cfg_i.adapt_down_esn0;
        cfg_d.adapt_hold_blocks = cfg_i.adapt_hold_blocks;
        cfg_d.reneg_hold_ms = cfg_i.reneg_hold_ms;
      end
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(mg_mac_cfg_t))
  ) u_cfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (cfg_d),
      .q_o       (cfg_q),
      .mismatch_o(cfg_mismatch)
  );

  // Register the pulses and the end cause
  always_comb begin
    outputs_d = outputs_q;
    outputs_d.tx_restart = restart;
    outputs_d.rx_restart = restart;
    outputs_d.session_reset = reset_pulse;
    outputs_d.session_end = ending;
    outputs_d.session_start = start_pulse;
    if (outputs_d.session_end) outputs_d.end_cause = end_cause;
  end

  mg_tmr_reg #(
      .WIDTH($bits(outputs_t))
  ) u_outputs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (outputs_d),
      .q_o       (outputs_q),
      .mismatch_o(outputs_mismatch)
  );

  assign tx_restart_o = outputs_q.tx_restart;
  assign rx_restart_o = outputs_q.rx_restart;
  assign session_reset_o = outputs_q.session_reset;
  assign session_end_o = outputs_q.session_end;
  assign session_start_o = outputs_q.session_start;
  assign end_cause_o = outputs_q.end_cause;

  // Gather the upsets of the voted registers into one event per clock
  mg_tmr_gather #(
      .REGISTERS(4)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i({state_mismatch, cfg_mismatch, outputs_mismatch, upset_mismatch}),
      .upset_o   (own_upset)
  );

  mg_tmr_reg #(
      .WIDTH(1)
  ) u_upset (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (own_upset || ladder_upset || rate_upset || words_upset || turn_upset),
      .q_o       (tmr_upset_o),
      .mismatch_o(upset_mismatch)
  );

  assign tx_phy_o = caller ? state_q.in_use.fwd : state_q.in_use.rev;
  assign rx_phy_o = caller ? state_q.in_use.rev : state_q.in_use.fwd;
  assign sender_timeout_us_o = airtime;
  assign state_o = state_q.state;
  assign tx_frames_o = frames;
  assign tx_drop_o = tx_drop;
  assign tx_flush_o = outputs_q.session_end || tx_drop;

  always_comb begin
    session_o = '0;
    session_o.active = in_session;
    session_o.committed = state_q.state == MAC_RUN;
    session_o.hailing = state_q.in_use.hailing;
    session_o.caller = caller;
    session_o.session = state_q.session;
    session_o.full_duplex = state_q.in_use.full_duplex;
    session_o.tx_turn = state_q.in_use.full_duplex || sending;
    session_o.tx_code_rate = state_q.state == MAC_RUN ? rate : RATE_1_2;
  end

  `MG_ASSERT_NEVER(
      commit_without_confirm,
      state_q.state == MAC_SWITCH && state_d.state == MAC_RUN && !(rx_ours && rx_type == CW_CONFIRM) && !state_q.revert_run,
      clk_i, rst_ni)
  `MG_ASSERT_NEVER(end_twice, session_end_o && $past(session_end_o), clk_i, rst_ni)
  `MG_ASSERT_NEVER(renegotiation_outside_session,
                   state_q.renegotiating && !(caller && state_q.state inside {MAC_RUN, MAC_SWITCH}),
                   clk_i, rst_ni)

endmodule
