// Session words, bursts and turns

`include "mg_assert.svh"

module mg_mac_turn
  import mg_pkg::*;
  import mg_mac_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     us_tick_i,
    input  logic                     caller_i,
    input  link_addr_t               local_addr_i,
    input  link_addr_t               peer_addr_i,
    input  logic          [    15:0] burst_blocks_i,
    input  logic          [    23:0] turn_timeout_us_i,
    // session state in use, and its next value
    input  mac_state_e               state_i,
    input  mac_state_e               next_state_i,
    input  mg_session_t              session_i,
    input  logic          [     1:0] tag_i,
    input  params_t                  params_i,
    input  logic                     full_duplex_i,
    input  logic                     next_full_duplex_i,
    input  logic                     heard_i,
    input  logic                     confirm_i,
    input  logic                     confirm_sparse_i,
    input  logic                     switch_pending_i,
    input  logic                     renegotiation_due_i,
    // requests of the session, for one clock
    input  logic                     take_turn_i,
    input  logic                     restart_i,
    input  logic                     renegotiate_i,
    input  answer_e                  answer_i,
    input  logic                     propose_i,
    input  logic                     end_i,
    input  mg_end_cause_e            end_cause_i,
    input  logic                     end_bound_i,
    input  logic                     session_reset_i,
    input  logic                     dropping_i,
    input  logic                     hold_i,
    // link
    input  logic                     hdr_valid_i,
    input  logic                     rx_cw_valid_i,
    input  cw_head_t                 rx_head_i,
    output logic                     mac_cw_valid_o,
    input  logic                     mac_cw_ready_i,
    output logic          [CW_W-1:0] mac_cw_o,
    input  logic                     blk_start_i,
    input  logic                     blk_done_i,
    input  logic                     tx_taken_i,
    input  logic                     tx_taken_ctrl_i,
    input  logic                     frame_busy_i,
    // turn and words
    output logic                     holding_o,
    output logic                     sending_o,
    output logic                     frames_o,
    output logic                     tx_enable_o,
    output logic                     tx_drop_o,
    output logic                     accept_sent_o,
    output logic                     renegotiation_sent_o,
    output logic                     word_sent_o,
    output logic                     upset_o
);

  localparam int unsigned TIMER_W = 24;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned PARTS = 6;

  typedef enum logic [1:0] {
    TURN_NONE    = 2'd0,
    TURN_SENDING = 2'd1,
    TURN_PASSING = 2'd2,
    TURN_DRAIN   = 2'd3
  } turn_e;

  typedef struct packed {
    turn_e              turn;
    logic [15:0]        blocks;
    logic               burst_words;
    logic [2:0]         prop_left;
    answer_e            answer;
    logic               reject_due;
    logic [1:0]         reject_tag;
    mg_session_t        reject_session;
    logic [TIMER_W-1:0] turn_wait;
  } state_t;

  state_t                                 state_q;
  state_t                                 state_d;

  // An upset copy is outvoted and written back by the register itself
  logic                                   state_mismatch;
  logic                                   state_upset;
  logic                                   words_upset;
  logic                                   track_upset;

  logic                                   caller;
  logic                                   holding;
  logic                                   in_session;
  logic        [                     3:0] rx_type;
  mg_session_t                            rx_session;
  logic                                   push;
  logic        [                CW_W-1:0] push_word;
  logic                                   track;
  logic                                   turn_push;
  logic        [                CW_W-1:0] turn_word;
  logic                                   push_ready;
  logic        [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic                                   fifo_empty;
  logic                                   send_burst;
  logic                                   pass_due;
  logic                                   pass_turn;
  logic                                   passing;
  logic                                   word_sent;
  logic                                   word_on_air;
  logic        [                     1:0] blocks_after;
  logic                                   responder_pause;
  logic                                   ending_send;
  logic                                   clear;
  logic                                   drop;
  logic                                   words_kept;
  logic                                   stranger;
  logic                                   reject_sent;

  assign caller = caller_i;
  assign holding = state_q.turn != TURN_NONE;
  assign in_session = state_i inside {MAC_WAIT, MAC_PROPOSE, MAC_SWITCH, MAC_RUN};
  assign rx_type = rx_head_i.kind;
  assign rx_session = rx_head_i.session;
  assign fifo_empty = fifo_count == '0;

  // Part 0 of a proposal for a session this responder does not hold
  assign stranger = !caller && rx_cw_valid_i && rx_type == CW_PROPOSAL && rx_head_i.part == 3'd0
                    && (state_i == MAC_LISTEN || rx_session != session_i
                        && state_i inside {MAC_WAIT, MAC_SWITCH, MAC_RUN});

  // The hailing flag stays local
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] part_data(params_t p, int unsigned part);
    unique case (part)
      0: return {p.fwd.rate_div, p.fwd.modulation, p.fwd.rolloff, p.full_duplex, IS_SMALL, 2'b00};
      1: return {p.rev.rate_div, p.rev.modulation, p.rev.rolloff, 4'b0000};
      2: return p.fwd.chan_freq[15:0];
      3: return p.fwd.chan_freq[31:16];
      4: return p.rev.chan_freq[15:0];
      default: return p.rev.chan_freq[31:16];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [23:0] reply_body(logic mark);
    return {mark, IS_SMALL, 1'b1, 5'd0, local_addr_i};
  endfunction

  // The turn word falls due once the words of the burst are queued and the
  // burst has lasted long enough. From then on no new frame starts, so the
  // frame in progress is the last one before the turn word.
  assign pass_due = state_q.turn == TURN_SENDING && !full_duplex_i && !state_q.burst_words
                    && state_q.prop_left == '0 && !state_q.reject_due
                    && state_q.blocks >= 16'd2 && !switch_pending_i
                    && state_i != MAC_ENDING
                    && (state_i != MAC_RUN || state_q.blocks >= burst_blocks_i);

  // Words that fall due from the turn word on wait for the next turn, because
  // behind the turn word they would reach the peer in its own turn
  assign passing = pass_due || state_q.turn inside {TURN_PASSING, TURN_NONE};

  // Words in order of priority: proposal, reject, confirm, burst, turn
  always_comb begin
    turn_push = 1'b0;
    turn_word = '0;
    send_burst = 1'b0;
    pass_turn = 1'b0;
    accept_sent_o = 1'b0;
    renegotiation_sent_o = 1'b0;
    reject_sent = 1'b0;

    // Send the proposal words one per clock
    if (state_q.prop_left != '0 && push_ready) begin
      turn_push = 1'b1;
      turn_word = word(
        CW_PROPOSAL,
        session_i,
        {
          tag_i,
          3'(PARTS - 32'(state_q.prop_left)),
          3'b000,
          part_data(params_i, PARTS - 32'(state_q.prop_left))
        }
      );
    end

    // Reject a proposal for a session not held, while holding the turn. It is
    // held back while an accept is pending, because the block that carries
    // the accept ends the burst.
    if (state_q.reject_due && state_q.turn == TURN_SENDING && !turn_push && push_ready
        && !switch_pending_i && state_i != MAC_ENDING) begin
      turn_push = 1'b1;
      turn_word = word(CW_ACCEPT, state_q.reject_session,
                       {1'b0, state_q.reject_tag, REJECT_SESSION, 18'd0});
      reject_sent = 1'b1;
    end

    // Confirm in every block while no other word waits. Once committed,
    // confirm in every fourth block only, because each confirm opens a
    // control block and frames would otherwise wait for the deadline. A
    // responder confirms nothing between its accept and the switch.
    if (confirm_i && fifo_empty && !turn_push && blk_done_i && !passing && !switch_pending_i
        && (!confirm_sparse_i || state_q.blocks[1:0] == 2'd3)) begin
      turn_push = 1'b1;
      turn_word = word(CW_CONFIRM, session_i, {tag_i, 22'd0});
    end

    // Start the words of a burst while sending
    if (state_q.burst_words && state_q.turn == TURN_SENDING && state_q.prop_left == '0 && !turn_push
        && push_ready && state_i != MAC_ENDING) begin
      send_burst = 1'b1;
    end

    // Words of one burst: the caller's hail or proposal, the responder's answer
    if (send_burst) begin
      if (caller) begin
        if (state_i == MAC_HAIL) begin
          turn_push = 1'b1;
          turn_word = word(CW_HAIL, session_i, {1'b1, 7'd0, peer_addr_i});
        end else if (state_i != MAC_PROPOSE && renegotiation_due_i) begin
          renegotiation_sent_o = 1'b1;
        end
      end else begin
        unique case (state_q.answer)
          ANS_REPLY: begin
            turn_push = 1'b1;
            turn_word = word(CW_HAIL_REPLY, session_i, reply_body(1'b1));
          end
          ANS_WAITING: begin
            turn_push = 1'b1;
            turn_word = word(CW_HAIL_REPLY, session_i, reply_body(1'b0));
          end
          ANS_ACCEPT: begin
            turn_push = 1'b1;
            turn_word = word(CW_ACCEPT, session_i, {1'b1, tag_i, 3'd0, 18'd0});
            accept_sent_o = 1'b1;
          end
          ANS_REJECT: begin
            turn_push = 1'b1;
            turn_word = word(CW_ACCEPT, session_i, {1'b0, tag_i, REJECT_PARAMS, 18'd0});
          end
          default: begin
          end
        endcase
      end
    end

    // Pass the turn once the burst has left and lasted long enough, and the
    // frame in progress has ended
    if (pass_due && fifo_empty && !turn_push && !propose_i && word_sent && !frame_busy_i) begin
      turn_push = 1'b1;
      turn_word = word(CW_TURN, session_i, 24'h80_0000);
      pass_turn = 1'b1;
    end
  end

  // Drop the words of a session at its end, and queue only its teardown
  // word where the cause asks for one
  always_comb begin
    push = turn_push && !end_i;
    push_word = turn_word;
    track = push;
    if (end_i && end_cause_i != END_PEER && end_cause_i != END_NEW_SESSION) begin
      push = 1'b1;
      push_word = word(CW_TEARDOWN, session_i, {end_cause_i, 21'd0});
      track = 1'b1;
    end
  end

  // After the end the transmitter drops the blocks it still holds while it
  // is off, so that none of them opens the next burst
  assign drop  = dropping_i && !tx_enable_o;
  assign clear = end_i || drop;

  always_comb begin
    state_d = state_q;

    // Restart the turn wait at every header, hold it while this side has the turn
    if (hdr_valid_i) begin
      state_d.turn_wait = '0;
    end else if (us_tick_i && state_q.turn_wait != '1 && !holding) begin
      state_d.turn_wait = state_q.turn_wait + 1'b1;
    end

    // Count the proposal words out, or start them again
    if (state_q.prop_left != '0 && push_ready) state_d.prop_left = state_q.prop_left - 1'b1;
    if (propose_i) state_d.prop_left = 3'(PARTS);

    // Forget the words due in the burst of an ended session
    if (end_i) begin
      state_d.burst_words = 1'b0;
      state_d.answer = ANS_NONE;
    end

    // Note a reject of a session not held for this turn or the next. One
    // that falls due while passing the turn is dropped, and the caller's
    // next proposal brings it back.
    if (reject_sent) state_d.reject_due = 1'b0;
    if (stranger && !(pass_due || state_q.turn == TURN_PASSING)) begin
      state_d.reject_due = 1'b1;
      state_d.reject_tag = rx_head_i.tag;
      state_d.reject_session = rx_session;
    end

    // Drop that reject at the end or the start of a session and when off, so
    // that no burst of a new session carries it
    if (end_i || session_reset_i || next_state_i inside {MAC_OFF, MAC_QUIET}) begin
      state_d.reject_due = 1'b0;
    end

    // Note the answer or the renegotiation for the next burst
    if (answer_i != ANS_NONE) state_d.answer = answer_i;
    if (answer_i != ANS_NONE || renegotiate_i) state_d.burst_words = 1'b1;

    // Take the turn to hail or propose
    if (take_turn_i) begin
      state_d.turn = TURN_SENDING;
      state_d.blocks = '0;
      state_d.burst_words = 1'b1;
    end
    if (holding && blk_done_i) state_d.blocks = state_q.blocks + 1'b1;

    // Take the words of this burst
    if (send_burst) begin
      state_d.burst_words = 1'b0;
      if (caller) begin
        if (state_i == MAC_PROPOSE || state_i != MAC_HAIL && renegotiation_due_i) begin
          state_d.prop_left = 3'(PARTS);
        end
      end else if (state_q.answer inside {ANS_REPLY, ANS_ACCEPT, ANS_REJECT}) begin
        state_d.answer = ANS_NONE;
      end
    end

    // Pass the turn, and let it go while the second block after the turn
    // word is on air. The transmitter samples its enable at the boundary that
    // ends that block, so it then stops.
    if (pass_turn) begin
      state_d.turn   = TURN_PASSING;
      state_d.blocks = '0;
    end
    if (state_q.turn == TURN_PASSING && fifo_empty && !mac_cw_valid_o && word_sent
        && blocks_after >= 2'd1) begin
      state_d.turn = TURN_NONE;
      state_d.turn_wait = '0;
    end

    // Take the turn from the peer, or back after the turn timeout
    if (state_q.turn == TURN_NONE && !full_duplex_i
        && state_i inside {MAC_HAIL, MAC_PROPOSE, MAC_WAIT, MAC_SWITCH, MAC_RUN, MAC_LISTEN}) begin
      if (rx_cw_valid_i && rx_type == CW_TURN
          && (rx_session == session_i || state_i == MAC_LISTEN)) begin
        state_d.turn = TURN_SENDING;
        state_d.blocks = '0;
        state_d.burst_words = state_q.burst_words
                            || state_i inside {MAC_WAIT, MAC_HAIL, MAC_PROPOSE};
      end else if (caller && state_q.turn_wait >= turn_timeout_us_i) begin
        state_d.turn = TURN_SENDING;
        state_d.blocks = '0;
        state_d.burst_words = 1'b1;
      end
    end
    if (full_duplex_i) state_d.turn = TURN_SENDING;

    // Hold no turn while off or silent before hailing. The parameters of an
    // ended full-duplex session are still in use in the clock that leaves it.
    if (next_state_i inside {MAC_OFF, MAC_QUIET}) state_d.turn = TURN_NONE;

    // A caller that switches holds the turn first on the new parameters, but
    // keeps silent before it hails
    if (restart_i && caller && next_state_i != MAC_QUIET) begin
      state_d.turn   = TURN_SENDING;
      state_d.blocks = '0;
    end
    if (restart_i && !caller && !next_full_duplex_i) state_d.turn = TURN_NONE;

    // Drop the proposal words at the end of a session
    if (end_i) state_d.prop_left = '0;

    // Keep everything but the turn while the session unit is switched off
    if (hold_i) begin
      state_d = state_q;
      state_d.turn = TURN_NONE;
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

  // Words to send, and when the last word followed has left on air
  mg_mac_queue #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(CW_W)
  ) u_words_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_word),
      .pop_valid_o (mac_cw_valid_o),
      .pop_ready_i (mac_cw_ready_i),
      .pop_data_o  (mac_cw_o),
      .count_o     (fifo_count),
      .kept_o      (words_kept),
      .upset_o     (words_upset)
  );

  mg_mac_track #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .track_i        (track),
      .clear_i        (clear),
      .drop_i         (drop),
      .kept_i         (words_kept),
      .fifo_count_i   (fifo_count),
      .pop_i          (mac_cw_valid_o && mac_cw_ready_i),
      .tx_taken_i     (tx_taken_i),
      .tx_taken_ctrl_i(tx_taken_ctrl_i),
      .blk_start_i    (blk_start_i),
      .blk_done_i     (blk_done_i),
      .sent_o         (word_sent),
      .on_air_o       (word_on_air),
      .blocks_after_o (blocks_after),
      .upset_o        (track_upset)
  );

  // A responder stops transmitting at the end of the block that carries its
  // accept, and after the switch stays off until it hears the caller on the
  // new parameters. An ending side stops at the end of the block that carries
  // its teardown word. The caller's receiver then restarts on silence and detects
  // the responder's lead-in as the start of a burst. The enable falls while
  // that block is on air, because the transmitter samples it at boundaries.
  assign responder_pause = !caller && (switch_pending_i && word_on_air
                                       || state_i == MAC_SWITCH && !heard_i);
  assign ending_send = state_i == MAC_ENDING && !end_bound_i
                       && !(fifo_empty && (word_sent || word_on_air));
  assign tx_enable_o = !responder_pause
                       && (full_duplex_i ? in_session || ending_send
                           : holding && state_i != MAC_ENDING || ending_send);

  assign holding_o = holding;
  assign sending_o = state_q.turn == TURN_SENDING;
  assign frames_o = full_duplex_i || state_q.turn == TURN_SENDING && !pass_due;
  assign word_sent_o = word_sent;
  assign tx_drop_o = drop;

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(1)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i(state_mismatch),
      .upset_o   (state_upset)
  );

  assign upset_o = state_upset || words_upset || track_upset;

  `MG_ASSERT_NEVER(push_full, push && !push_ready && !clear, clk_i, rst_ni)
  `MG_ASSERT(cw_stable, mac_cw_valid_o && !mac_cw_ready_i |=> mac_cw_valid_o && $stable(mac_cw_o),
             clk_i, rst_ni)

endmodule
