// Session unit test, caller and responder back to back

module tb_mg_mac_unit;
  import mg_pkg::*;

  localparam int unsigned TICK_CLOCKS = 4;
  localparam int unsigned BLOCK_CLOCKS = 40;
  localparam int unsigned LEADIN_BLOCKS = 3;
  localparam int unsigned AIR_DELAY = 30;
  localparam longint unsigned WATCHDOG_CLOCKS = 8_000_000;
  localparam int unsigned MS_CLOCKS = 1000 * TICK_CLOCKS;
  localparam int unsigned HOLD_MS = 2;

  // Airtime of a maximum frame at rate 1/2, us per unit of R, by build and
  // modulation (BPSK, QPSK), from the link timer table
  localparam int unsigned AIRTIME_BPSK_US = IS_SMALL ? 8856 : 1417;
  localparam int unsigned AIRTIME_QPSK_US = IS_SMALL ? 4428 : 709;

  typedef struct {
    logic [31:0] word;
    longint      due;
  } word_t;

  logic                        clk = 1'b0;
  logic                        rst_n          [2];
  logic                        us_tick = 1'b0;
  int unsigned                 tick_count = 0;
  longint                      cycle = 0;
  int unsigned                 errors = 0;

  // rate divisors that fail, per direction (0 caller to responder)
  bit                          dead_rate      [2] [256];
  bit                          enabled        [2];

  mg_mac_cfg_t                 cfg            [2];
  logic                        connect        [2];
  logic                        teardown       [2];
  logic                        hdr_valid      [2];
  logic                        rx_cw_valid    [2];
  logic             [CW_W-1:0] rx_cw          [2];
  logic                        cw_valid       [2];
  logic                        cw_ready       [2];
  logic             [CW_W-1:0] cw             [2];
  mg_tx_evt_t                  tx_evt         [2];
  logic                        tx_taken       [2];
  mg_phy_cfg_t                 tx_phy         [2];
  mg_phy_cfg_t                 rx_phy         [2];
  logic                        tx_enable      [2];
  logic                        tx_restart     [2];
  logic                        rx_restart     [2];
  mg_session_info_t            session        [2];
  logic                        session_reset  [2];
  logic                        session_end    [2];
  mg_end_cause_e               end_cause      [2];
  logic                        session_start  [2];
  logic             [    23:0] airtime        [2];
  logic             [    23:0] plcw_floor     [2];
  logic             [     3:0] state          [2];
  logic                        tmr_upset      [2];
  logic                        esn0_valid     [2];
  logic             [     7:0] esn0           [2];
  // block header each side sends, and the one each side last heard
  mg_rx_blk_t                  air_hdr        [2];
  mg_rx_blk_t                  heard_hdr      [2];

  always #1 clk = !clk;

  always @(posedge clk) begin
    tick_count <= (tick_count == TICK_CLOCKS - 1) ? 0 : tick_count + 1;
    us_tick <= tick_count == TICK_CLOCKS - 1;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", cycle);
  end

  for (genvar side = 0; side < 2; side++) begin : g_side
    mg_mac dut (
        .clk_i              (clk),
        .rst_ni             (rst_n[side]),
        .us_tick_i          (us_tick),
        .cfg_i              (cfg[side]),
        .connect_i          (connect[side]),
        .teardown_i         (teardown[side]),
        .hdr_valid_i        (hdr_valid[side]),
        .hdr_i              (heard_hdr[side]),
        .rx_cw_valid_i      (rx_cw_valid[side]),
        .rx_cw_i            (rx_cw[side]),
        .mac_cw_valid_o     (cw_valid[side]),
        .mac_cw_ready_i     (cw_ready[side]),
        .mac_cw_o           (cw[side]),
        .peer_esn0_valid_i  (esn0_valid[side]),
        .peer_esn0_i        (esn0[side]),
        .retx_limit_i       (1'b0),
        .refetch_error_i    (1'b0),
        .tx_blk_start_i     (tx_evt[side].blk_start),
        .tx_blk_done_i      (tx_evt[side].blk_done),
        .tx_taken_i         (tx_taken[side]),
        .tx_taken_ctrl_i    (tx_taken[side]),
        .tx_frame_busy_i    (1'b0),
        .tx_on_i            (1'b0),
        .tx_phy_o           (tx_phy[side]),
        .rx_phy_o           (rx_phy[side]),
        .tx_enable_o        (tx_enable[side]),
        .tx_restart_o       (tx_restart[side]),
        .rx_restart_o       (rx_restart[side]),
        .session_o          (session[side]),
        .session_reset_o    (session_reset[side]),
        .session_end_o      (session_end[side]),
        .end_cause_o        (end_cause[side]),
        .session_start_o    (session_start[side]),
        .sender_timeout_us_o(airtime[side]),
        .plcw_floor_us_o    (plcw_floor[side]),
        .state_o            (state[side]),
        .tmr_upset_o        (tmr_upset[side])
    );
  end

  // ---------------------------------------------------------------------------
  // Transmitters and the air between them
  // ---------------------------------------------------------------------------

  int unsigned block_clock   [2];
  int unsigned leadin_left   [2];
  int unsigned words_in_block[2];
  bit          was_on        [2];
  word_t       air           [2] [$];
  int unsigned starts        [2];
  int unsigned ends          [2];
  int unsigned resets_seen   [2];
  longint      last_restart  [2];

  // the peer hears this side when tuned alike and the rate works that way
  function automatic bit heard_by_peer(int side);
    int peer = 1 - side;
    return tx_enable[side] && enabled[peer] && rst_n[peer]
        && tx_phy[side] == rx_phy[peer] && !dead_rate[side][tx_phy[side].rate_div];
  endfunction

  for (genvar side = 0; side < 2; side++) begin : g_air
    always @(posedge clk) begin
      tx_evt[side] <= '0;
      tx_taken[side] <= 1'b0;
      hdr_valid[1-side] <= 1'b0;
      cw_ready[side] <= 1'b0;
      if (!tx_enable[side] || !rst_n[side]) begin
        was_on[side] = 1'b0;
      end else begin
        if (!was_on[side] || tx_restart[side]) begin
          leadin_left[side] = LEADIN_BLOCKS;
          block_clock[side] = 0;
        end
        was_on[side] = 1'b1;
        block_clock[side]++;
        if (block_clock[side] == BLOCK_CLOCKS) begin
          block_clock[side] = 0;
          words_in_block[side] = 0;
          tx_evt[side].blk_done <= 1'b1;
          if (leadin_left[side] > 0) leadin_left[side]--;
          if (heard_by_peer(side) && !(side == 1 && mute_headers)) begin
            hdr_valid[1-side] <= 1'b1;
            heard_hdr[1-side] <= air_hdr[side];
          end
        end
        // A block with words is taken by the transmitter and starts just
        // before its boundary, so the unit sees it leave in that block
        if (block_clock[side] == BLOCK_CLOCKS - 2 && words_in_block[side] > 0) begin
          tx_taken[side] <= 1'b1;
        end
        if (block_clock[side] == BLOCK_CLOCKS - 1 && words_in_block[side] > 0) begin
          tx_evt[side].blk_start <= 1'b1;
        end
        // words go into the control block after the lead-in, 15 a block
        if (leadin_left[side] == 0 && words_in_block[side] < 15 && cw_valid[side]
            && !cw_ready[side] && block_clock[side] < BLOCK_CLOCKS - 3
            && !(side == 0 && hold_turn_word && cw[side][31:28] == 4'(CW_TURN))) begin
          cw_ready[side] <= 1'b1;
        end
      end
      if (cw_valid[side] && cw_ready[side]) begin
        words_in_block[side]++;
        if (heard_by_peer(
                side
            ) && !(side == 0 && drop_proposals && cw[side][31:28] == 4'(CW_PROPOSAL))
              && !(side == 0 && drop_confirms && cw[side][31:28] == 4'(CW_CONFIRM))) begin
          air[side].push_back('{word: cw[side], due: cycle + AIR_DELAY});
        end
      end
    end

    always @(posedge clk) begin
      rx_cw_valid[1-side] <= 1'b0;
      if (air[side].size() > 0 && air[side][0].due <= cycle) begin
        automatic word_t item = air[side].pop_front();
        if (enabled[1-side] && rst_n[1-side]) begin
          rx_cw_valid[1-side] <= 1'b1;
          rx_cw[1-side] <= item.word;
        end
      end
      if (session_start[side]) starts[side]++;
      if (tx_restart[side]) last_restart[side] = cycle;
      if (session_end[side]) ends[side]++;
      if (session_reset[side]) resets_seen[side]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  task automatic clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until both sides run a committed session, or time out
  task automatic wait_committed(string name, int unsigned limit);
    automatic longint start = cycle;
    while (!(session[0].committed && session[1].committed)) begin
      clocks(50);
      if (cycle - start > limit) begin
        fail($sformatf("%s: no commit, states %0d %0d", name, state[0], state[1]));
        return;
      end
    end
    // settle any confirm still in flight, then both must agree
    clocks(3000);
    if (!(session[0].committed && session[1].committed)) begin
      fail($sformatf("%s: commit did not hold", name));
    end else if (tx_phy[0] != rx_phy[1] || tx_phy[1] != rx_phy[0]
                 || session[0].session != session[1].session) begin
      fail($sformatf("%s: the ends settled on different parameters or sessions", name));
    end
    $display("%s: committed in session %0d at cycle %0d, R %0d/%0d", name, session[0].session,
             cycle, tx_phy[0].rate_div, tx_phy[1].rate_div);
  endtask

  // ---------------------------------------------------------------------------
  // Code rate model: a report below the down threshold steps down at once, a
  // run of hold reports at or above the up threshold steps up (a hold of 0
  // acts as 1), and any other report, and every step, starts the run again
  // ---------------------------------------------------------------------------

  mg_rate_e    model_rate;
  int unsigned model_run;
  int unsigned rate_checks;

  function automatic mg_rate_e rate_down(mg_rate_e rate);
    unique case (rate)
      RATE_UNCODED: return RATE_4_5;
      RATE_4_5: return RATE_2_3;
      default: return RATE_1_2;
    endcase
  endfunction

  function automatic mg_rate_e rate_up(mg_rate_e rate);
    unique case (rate)
      RATE_1_2: return RATE_2_3;
      RATE_2_3: return RATE_4_5;
      default:  return RATE_UNCODED;
    endcase
  endfunction

  // Thresholds hold for QPSK, and are 12 codes lower for BPSK, not below 0
  function automatic int model_threshold(int code, mg_mod_e modulation);
    if (modulation == MOD_QPSK || modulation == MOD_DQPSK) return code;
    return code >= 12 ? code - 12 : 0;
  endfunction

  function automatic void model_report(int unsigned report, mg_mac_cfg_t c, mg_mod_e modulation);
    int unsigned hold = c.adapt_hold_blocks == 0 ? 1 : c.adapt_hold_blocks;
    if (c.pin_code_rate) begin
      model_rate = c.pinned_code_rate;
    end else if (report < model_threshold(c.adapt_down_esn0, modulation)) begin
      model_rate = rate_down(model_rate);
      model_run  = 0;
    end else if (report >= model_threshold(c.adapt_up_esn0, modulation)) begin
      model_run++;
      if (model_run >= hold) begin
        model_rate = rate_up(model_rate);
        model_run  = 0;
      end
    end else begin
      model_run = 0;
    end
  endfunction

  // Send one Es/N0 report to the caller and check its transmit code rate
  task automatic report_esn0(int unsigned report, string name);
    @(negedge clk);
    esn0_valid[0] = 1'b1;
    esn0[0] = 8'(report);
    @(negedge clk);
    esn0_valid[0] = 1'b0;
    model_report(report, cfg[0], tx_phy[0].modulation);
    clocks(3);
    rate_checks++;
    if (!session[0].committed) begin
      fail($sformatf("%s: the session is no longer committed", name));
    end else if (session[0].tx_code_rate != model_rate) begin
      fail($sformatf(
           "%s: report %0d gives rate %s, the model %s (run %0d, hold %0d)",
           name,
           report,
           session[0].tx_code_rate.name(),
           model_rate.name(),
           model_run,
           cfg[0].adapt_hold_blocks
           ));
    end
  endtask

  task automatic reports(int unsigned report, int unsigned count, string name);
    repeat (count) report_esn0(report, name);
  endtask

  // ---------------------------------------------------------------------------
  // Renegotiation model: the ladder of one direction, the levels of the
  // session and the proposals the caller sends
  // ---------------------------------------------------------------------------

  // drop the caller's proposal words on air, or keep its turn word queued
  bit                 drop_proposals = 1'b0;
  // drop the caller's confirm words on air
  bit                 drop_confirms = 1'b0;
  bit                 hold_turn_word = 1'b0;
  // the caller hears no block header of the responder
  bit                 mute_headers = 1'b0;
  longint             turn_word_held = 0;
  longint             turn_to_caller = 0;
  int                 model_fwd_level;
  int                 model_rev_level;
  int unsigned        proposals = 0;
  longint             proposal_cycle;
  logic        [ 1:0] proposal_tag;
  logic        [15:0] proposal_part            [6];
  bit                 proposal_while_committed;
  bit                 proposal_in_turn;

  // A QPSK or DQPSK ladder steps to BPSK (DBPSK) at R0 first, then both
  // double R per level, saturated at the build's largest divisor
  // Ladder level that step 1 proposes from level 0
  function automatic int step1_level(mg_phy_cfg_t programmed);
    return (programmed.modulation == MOD_QPSK || programmed.modulation == MOD_DQPSK) ? 2 : 1;
  endfunction

  function automatic mg_phy_cfg_t model_level(mg_phy_cfg_t programmed, int level);
    mg_phy_cfg_t result = programmed;
    int          rate = programmed.rate_div;
    int          doublings = level;
    if (programmed.modulation == MOD_QPSK || programmed.modulation == MOD_DQPSK) begin
      if (level > 0) begin
        result.modulation = programmed.modulation == MOD_QPSK ? MOD_BPSK : MOD_DBPSK;
        doublings = level - 1;
      end
    end
    repeat (doublings) rate = rate * 2;
    // a programmed R0 above the largest divisor is kept
    if (rate > RATE_DIV_MAX)
      rate = programmed.rate_div > RATE_DIV_MAX ? programmed.rate_div : RATE_DIV_MAX;
    result.rate_div = 8'(rate);
    return result;
  endfunction

  // Sender timeout terms from the airtime table
  function automatic int unsigned model_airtime(mg_phy_cfg_t tx, mg_phy_cfg_t rx);
    int unsigned tx_c = (tx.modulation == MOD_QPSK || tx.modulation == MOD_DQPSK)
        ? AIRTIME_QPSK_US : AIRTIME_BPSK_US;
    int unsigned rx_c = (rx.modulation == MOD_QPSK || rx.modulation == MOD_DQPSK)
        ? AIRTIME_QPSK_US : AIRTIME_BPSK_US;
    return tx_c * tx.rate_div + rx_c * rx.rate_div;
  endfunction

  // PLCW timer floor, a quarter of the transmit term
  function automatic int unsigned model_plcw_floor(mg_phy_cfg_t tx);
    mg_phy_cfg_t silent = '0;
    return model_airtime(tx, silent) / 4;
  endfunction

  task automatic check_airtime(string name);
    clocks(10);
    for (int side = 0; side < 2; side++) begin
      if (plcw_floor[side] != 24'(model_plcw_floor(tx_phy[side]))) begin
        fail($sformatf(
             "%s: side %0d PLCW floor %0d us, the table gives %0d",
             name,
             side,
             plcw_floor[side],
             model_plcw_floor(
                 tx_phy[side]
             )
             ));
      end
      if (airtime[side] != 24'(model_airtime(tx_phy[side], rx_phy[side]))) begin
        fail($sformatf(
             "%s: side %0d airtime terms %0d, the table gives %0d",
             name,
             side,
             airtime[side],
             model_airtime(
                 tx_phy[side], rx_phy[side]
             )
             ));
      end
    end
  endtask

  // Follow the proposal words of the caller
  always @(posedge clk) begin
    if (cw_valid[0] && cw_ready[0] && cw[0][31:28] == 4'(CW_PROPOSAL)) begin
      proposal_part[cw[0][21:19]] = cw[0][15:0];
      if (cw[0][21:19] == 3'd0) begin
        proposal_cycle = cycle;
        proposal_tag = cw[0][23:22];
        proposal_while_committed = session[0].committed;
        proposal_in_turn = session[0].tx_turn;
      end
      if (cw[0][21:19] == 3'd5) proposals++;
    end
    if (hold_turn_word && turn_word_held == 0 && cw_valid[0] && cw[0][31:28] == 4'(CW_TURN)) begin
      turn_word_held = cycle;
    end
    if (rx_cw_valid[0] && rx_cw[0][31:28] == 4'(CW_TURN)) turn_to_caller = cycle;
  end

  function automatic bit proposal_is(mg_phy_cfg_t fwd, mg_phy_cfg_t rev);
    return proposal_part[0][15:8] == fwd.rate_div && proposal_part[0][7:6] == fwd.modulation
        && proposal_part[1][15:8] == rev.rate_div && proposal_part[1][7:6] == rev.modulation
        && {proposal_part[3], proposal_part[2]} == fwd.chan_freq
        && {proposal_part[5], proposal_part[4]} == rev.chan_freq;
  endfunction

  // Wait for the next proposal, and check its parameters against the levels
  task automatic expect_proposal(string name, int fwd_level, int rev_level, longint limit);
    automatic int unsigned proposals_then = proposals;
    automatic longint start = cycle;
    mg_phy_cfg_t fwd;
    mg_phy_cfg_t rev;
    fwd = model_level(cfg[0].proposal_fwd, fwd_level);
    rev = model_level(cfg[0].proposal_rev, rev_level);
    while (proposals == proposals_then && cycle - start < limit) clocks(10);
    if (proposals == proposals_then) begin
      fail($sformatf("%s: no proposal within %0d clocks", name, limit));
      return;
    end
    if (!proposal_is(fwd, rev)) begin
      fail($sformatf(
           "%s: proposal R %0d mod %0d / R %0d mod %0d, levels %0d/%0d give R %0d mod %0d / R %0d mod %0d",
           name,
           proposal_part[0][15:8],
           proposal_part[0][7:6],
           proposal_part[1][15:8],
           proposal_part[1][7:6],
           fwd_level,
           rev_level,
           fwd.rate_div,
           fwd.modulation,
           rev.rate_div,
           rev.modulation
           ));
    end
    if (!proposal_while_committed)
      fail($sformatf("%s: the caller left its commit to propose", name));
    $display("%s: proposal of levels %0d/%0d at cycle %0d", name, fwd_level, rev_level,
             proposal_cycle);
  endtask

  // Wait for both sides to commit the proposed levels
  task automatic expect_switch(string name, int fwd_level, int rev_level);
    automatic int unsigned starts_then[2] = '{starts[0], starts[1]};
    automatic longint start = cycle;
    mg_phy_cfg_t fwd;
    mg_phy_cfg_t rev;
    fwd = model_level(cfg[0].proposal_fwd, fwd_level);
    rev = model_level(cfg[0].proposal_rev, rev_level);
    while ((starts[0] == starts_then[0] || starts[1] == starts_then[1]) && cycle - start < 40_000)
      clocks(10);
    if (starts[0] == starts_then[0] || starts[1] == starts_then[1]) begin
      fail($sformatf("%s: no commit after the proposal", name));
      return;
    end
    clocks(200);
    if (!(session[0].committed && session[1].committed)) fail($sformatf("%s: not committed", name));
    if (tx_phy[0] != fwd || rx_phy[1] != fwd || rx_phy[0] != rev || tx_phy[1] != rev) begin
      fail($sformatf(
           "%s: in use R %0d mod %0d / R %0d mod %0d, expected R %0d / R %0d",
           name,
           tx_phy[0].rate_div,
           tx_phy[0].modulation,
           rx_phy[0].rate_div,
           rx_phy[0].modulation,
           fwd.rate_div,
           rev.rate_div
           ));
    end
    check_airtime(name);
    model_fwd_level = fwd_level;
    model_rev_level = rev_level;
    model_rate = RATE_1_2;
    model_run = 0;
    $display("%s: committed levels %0d/%0d, R %0d/%0d at cycle %0d", name, fwd_level, rev_level,
             fwd.rate_div, rev.rate_div, cycle);
  endtask

  // No proposal, no switch and no end for a while
  task automatic expect_quiet(string name, longint length);
    automatic int unsigned proposals_then = proposals;
    automatic int unsigned ended = ends[0] + ends[1];
    automatic longint start = cycle;
    automatic bit dropped = 1'b0;
    while (cycle - start < length) begin
      clocks(10);
      if (!(session[0].committed && session[1].committed)) dropped = 1'b1;
    end
    if (proposals != proposals_then)
      fail($sformatf("%s: %0d proposals", name, proposals - proposals_then));
    if (dropped) fail($sformatf("%s: the session left its commit", name));
    if (ends[0] + ends[1] != ended) fail($sformatf("%s: the session ended", name));
  endtask

  // Answers of the responder to proposals
  logic [31:0] responder_answers[$];

  always @(posedge clk) begin
    if (cw_valid[1] && cw_ready[1] && cw[1][31:28] == 4'(CW_ACCEPT)) responder_answers.push_back(cw[1]);
  end

  // Send the six words of a proposal to the responder as if the caller had
  // sent them, at the programmed parameters. Unless the divisor is to be
  // convertible, part 0 claims a caller of the other build with R = 1, which
  // no divisor of this build matches.
  // Reset the responder alone and connect it, so that it listens for hails
  task automatic restart_responder(string name);
    rst_n[1] = 1'b0;
    clocks(3);
    rst_n[1] = 1'b1;
    connect[1] <= 1'b1;
    clocks(1);
    connect[1] <= 1'b0;
    clocks(10);
    if (state[1] != 4'(mg_mac_pkg::MAC_LISTEN)) fail({name, ": the responder does not listen after reset"});
  endtask

  task automatic responder_propose(mg_session_t named, logic [1:0] tag, bit foreign);
    logic [15:0] data[6];
    logic [31:0] fwd_freq = cfg[0].proposal_fwd.chan_freq;
    logic [31:0] rev_freq = cfg[0].proposal_rev.chan_freq;
    data[0] = {8'd1, 2'(MOD_QPSK), 2'(ROLLOFF_035), 1'b1, foreign ? !IS_SMALL : IS_SMALL, 2'b00};
    data[1] = {8'd1, 2'(MOD_QPSK), 2'(ROLLOFF_035), 4'd0};
    data[2] = fwd_freq[15:0];
    data[3] = fwd_freq[31:16];
    data[4] = rev_freq[15:0];
    data[5] = rev_freq[31:16];
    @(negedge clk);
    for (int part = 0; part < 6; part++) begin
      air[0].push_back('{word: {4'(CW_PROPOSAL), named, tag, 3'(part), 3'd0, data[part]}, due: cycle + AIR_DELAY});
    end
  endtask

  // Words the responder hands over, with the clock and whether it held the turn
  typedef struct {
    logic [31:0] word;
    longint      at;
    bit          turn;
  } sent_t;

  sent_t responder_sent[$];

  always @(posedge clk) begin
    if (cw_valid[1] && cw_ready[1]) begin
      responder_sent.push_back('{word: cw[1], at: cycle, turn: session[1].tx_turn});
    end
  end

  // What a reject of another session must leave alone in the responder
  typedef struct packed {
    logic [3:0]          state;
    mg_session_t         session;
    logic                committed;
    mg_phy_cfg_t         tx;
    mg_phy_cfg_t         rx;
    int unsigned         ends;
    longint              restart;
    logic [1:0]          tag;
    mg_mac_pkg::params_t kept;
  } held_t;

  function automatic held_t responder_held();
    held_t h;
    h.state = state[1];
    h.session = session[1].session;
    h.committed = session[1].committed;
    h.tx = tx_phy[1];
    h.rx = rx_phy[1];
    h.ends = ends[1];
    h.restart = last_restart[1];
`ifdef MG_MAC_NETLIST
    h.tag = '0;
    h.kept = '0;
`else
    h.tag = g_side[1].dut.state_q.tag;
    h.kept = g_side[1].dut.state_q.committed;
`endif
    return h;
  endfunction

  // Wait for the responder to transmit in its turn and then stop. A reject
  // that falls due while it passes the turn is not sent.
  task automatic wait_responder_passed(string name, longint limit);
    automatic longint start = cycle;
    while (!tx_enable[1] && cycle - start < limit) clocks(1);
    while (tx_enable[1] && cycle - start < limit) clocks(1);
    if (cycle - start >= limit) fail($sformatf("%s: the responder passes no turn", name));
  endtask

  // Propose a session the responder does not hold. The reject (cause 1, the
  // tag and session of the proposal) must come in the turn the responder
  // holds next, ahead of its turn word, and leave its own session as it was.
  task automatic expect_stranger_reject(string name, mg_mac_pkg::mac_state_e in_state,
                                        mg_session_t named, logic [1:0] tag, bit give_turn,
                                        longint limit);
    automatic logic [31:0] expected = {4'(CW_ACCEPT), named, 1'b0, tag, 3'd1, 18'd0};
    automatic int unsigned from = responder_sent.size();
    held_t earlier = responder_held();
    held_t later;
    automatic longint start;
    automatic int found = -1;
    if (earlier.state != 4'(in_state)) begin
      fail($sformatf("%s: responder in state %0d, not %0d", name, earlier.state, in_state));
    end
    responder_propose(named, tag, 1'b0);
    if (give_turn) begin
      air[0].push_back('{word: {4'(CW_TURN), earlier.session, 1'b1, 23'd0},
                         due: cycle + AIR_DELAY});
    end
    start = cycle;
    while (found < 0 && cycle - start < limit) begin
      clocks(10);
      for (int i = from; i < responder_sent.size(); i++) begin
        if (responder_sent[i].word[31:28] == 4'(CW_ACCEPT)) begin
          found = i;
          break;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf("%s: no answer within %0d clocks to the proposal of session %0d, tag %0d",
                     name, limit, named, tag));
      return;
    end
    if (responder_sent[found].word != expected) begin
      fail($sformatf("%s: answer %08h, expected %08h", name, responder_sent[found].word, expected));
    end
    if (!responder_sent[found].turn) fail($sformatf("%s: reject sent without the turn", name));
    for (int i = from; i < found; i++) begin
      if (responder_sent[i].word[31:28] == 4'(CW_TURN)) begin
        fail($sformatf("%s: the responder passed the turn before its reject", name));
        break;
      end
    end
    clocks(2000);
    later = responder_held();
    if (later != earlier) begin
      fail($sformatf(
           "%s: own session changed, state %0d to %0d, session %0d to %0d, tag %0d to %0d, %s",
           name, earlier.state, later.state, earlier.session, later.session, earlier.tag, later.tag,
           $sformatf("ends %0d to %0d", earlier.ends, later.ends)));
    end else begin
      $display("%s: proposal of session %0d, tag %0d rejected with %08h %0d clocks later", name,
               named, tag, expected, responder_sent[found].at - start);
    end
  endtask

  // Send a word to the caller as if the responder had sent it
  task automatic inject(logic [31:0] word);
    @(negedge clk);
    air[1].push_back('{word: word, due: cycle + AIR_DELAY});
  endtask

  function automatic mg_rx_blk_t header(mg_blk_type_e btype, mg_rate_e rate, int esn0_code);
    mg_rx_blk_t h;
    h.hdr.size = SIZE_1024;
    h.hdr.btype = btype;
    h.hdr.rate = rate;
    h.esn0 = 8'(esn0_code);
    return h;
  endfunction

  // Headers that leave the reverse direction neither low nor high
  function automatic mg_rx_blk_t neutral_header();
    return header(BLK_CONTROL, RATE_1_2, 100);
  endfunction

  task automatic end_and_commit_again(string name, longint limit);
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    clocks(200);
    wait_committed(name, limit);
    model_rate = RATE_1_2;
    model_run  = 0;
  endtask

  function automatic mg_mac_cfg_t base_cfg(bit is_caller);
    mg_mac_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.caller = is_caller;
    c.auto_rehail = 1'b1;
    c.full_duplex = 1'b1;
    c.local_addr = is_caller ? 16'h00A1 : 16'h00B2;
    c.peer_addr = is_caller ? 16'h00B2 : 16'h00A1;
    c.hail_phy = '{
        chan_freq: 32'h1000_0000,
        rate_div: 8'(HAIL_RATE_DIV),
        modulation: MOD_BPSK,
        rolloff: ROLLOFF_035
    };
    c.proposal_fwd = '{
        chan_freq: 32'h2000_0000,
        rate_div: 8'd1,
        modulation: MOD_QPSK,
        rolloff: ROLLOFF_035
    };
    c.proposal_rev = '{
        chan_freq: 32'h3000_0000,
        rate_div: 8'd1,
        modulation: MOD_QPSK,
        rolloff: ROLLOFF_035
    };
    c.recovery_us = 24'd800;
    c.watchdog_us = 24'd20000;
    c.switch_deadline_us = 24'd600;
    c.burst_blocks = 16'd8;
    c.turn_timeout_us = 24'd600;
    c.adapt_up_esn0 = 8'd64;
    c.adapt_down_esn0 = 8'd48;
    c.adapt_hold_blocks = 4'd4;
    return c;
  endfunction

  // Every control output is known from the first clock out of reset, also
  // in a netlist started from X
  for (genvar side = 0; side < 2; side++) begin : g_known
    always @(posedge clk) begin
      if (rst_n[side] && $isunknown(
              {
                cw_valid[side],
                tx_enable[side],
                tx_restart[side],
                rx_restart[side],
                session_reset[side],
                session_end[side],
                session_start[side]
              }
          )) begin
        fail($sformatf("side %0d: a control output is unknown out of reset", side));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Single upsets in one copy of the voted state of either side
  // ---------------------------------------------------------------------------

  int unsigned upset_period = 0;
  int unsigned upsets = 0;

  // Each side reports every clock with an upset in its event, two clocks
  // after the edge that samples the disagreement. The testbench keeps that
  // edge of every upset it makes, and a reset drops the upsets in flight.
  localparam int unsigned UPSET_LATENCY = 2;

  longint      upset_edges [2][$];
  int unsigned upsets_made [2];
  int unsigned upset_events[2];
  int unsigned upsets_cut  [2];

  for (genvar side = 0; side < 2; side++) begin : g_upset_events
    always @(posedge clk) begin
      if (!rst_n[side]) begin
        upsets_cut[side] += upset_edges[side].size();
        upset_edges[side].delete();
      end else begin
        if (tmr_upset[side] === 1'b1) begin
          if (upset_edges[side].size() == 0 || cycle != upset_edges[side][0] + UPSET_LATENCY) begin
            fail($sformatf("side %0d: upset event with no upset made %0d clocks before", side,
                           UPSET_LATENCY));
          end else begin
            void'(upset_edges[side].pop_front());
            upset_events[side]++;
          end
        end
        while (upset_edges[side].size() != 0 && upset_edges[side][0] + UPSET_LATENCY < cycle) begin
          fail($sformatf("side %0d: no upset event for the upset sampled in cycle %0d", side,
                         upset_edges[side][0]));
          void'(upset_edges[side].pop_front());
        end
      end
    end
  end

  function automatic void upset_made(int unsigned side, longint sampled);
    upset_edges[side].push_back(sampled);
    upsets_made[side]++;
  endfunction

  function automatic void upset_events_summary();
    for (int side = 0; side < 2; side++) begin
      $display("side %0d: %0d upset events for %0d upsets, %0d cut by a reset, %0d in flight",
               side, upset_events[side], upsets_made[side], upsets_cut[side],
               upset_edges[side].size());
      if (upset_events[side] + upsets_cut[side] + upset_edges[side].size() != upsets_made[side]) begin
        fail($sformatf("side %0d: %0d upsets made, %0d recorded", side, upsets_made[side],
                       upset_events[side] + upsets_cut[side] + upset_edges[side].size()));
      end
    end
    if (upsets != 0 && upset_events[0] + upset_events[1] == 0) fail("no upset event was seen");
  endfunction

`ifdef MG_MAC_NETLIST

  // The units are synthesized netlists. The generated task forces the output
  // of one flip-flop of a voted copy up to the next clock edge, which samples
  // the disagreement.
  `include "tb_mac_netlist_upsets.svh"

  task automatic upset_one();
    int unsigned index = $urandom_range(NETLIST_UPSETS - 1);
    bit          taken;
    longint      sampled;
    @(negedge clk);
    #0.6ns;
    if (!rst_n[0] || !rst_n[1]) return;
    sampled = cycle;
    netlist_upset(index, taken);
    if (!taken)
      fail($sformatf("flip-flop of %s did not take its upset", netlist_upset_name(index)));
    upset_made(netlist_upset_instance(index), sampled);
    upsets++;
  endtask

`else

  // Flip one bit of one copy of a voted register for the clock after the
  // next edge, check that the vote hides it, and that the copy is written
  // back on the edge after
  `define TB_MAC_FLIP(side, path) \
  case (copy) \
    0: g_side[side].dut.path.g_copy[0].u_copy.u_upset.arm_bit(bit_index); \
    1: g_side[side].dut.path.g_copy[1].u_copy.u_upset.arm_bit(bit_index); \
    default: g_side[side].dut.path.g_copy[2].u_copy.u_upset.arm_bit(bit_index); \
  endcase

  `define TB_MAC_UPSET(side, path) \
  begin \
    bit_index = $urandom_range($bits(g_side[side].dut.path.q_o) - 1); \
    `TB_MAC_FLIP(side, path) \
    upset_made(side, cycle + 1); \
    @(negedge clk); \
    for (int index = 0; index < 3; index++) begin \
      copies[index] = g_side[side].dut.path.copy_value[index][bit_index]; \
    end \
    voted = g_side[side].dut.path.q_o[bit_index]; \
    @(negedge clk); \
    mismatch = g_side[side].dut.path.mismatch_o; \
  end

  `define TB_MAC_UPSET_SIDE(side) \
  case (register) \
    0: `TB_MAC_UPSET(side, u_state) \
    1: `TB_MAC_UPSET(side, u_cfg) \
    2: `TB_MAC_UPSET(side, u_outputs) \
    3: `TB_MAC_UPSET(side, u_turn.u_words_out.u_state) \
    4: `TB_MAC_UPSET(side, u_turn.u_track.u_state) \
    5: `TB_MAC_UPSET(side, u_words.u_collect) \
    6: `TB_MAC_UPSET(side, u_words.u_airtime) \
    7: `TB_MAC_UPSET(side, u_ladder.u_state) \
    8: `TB_MAC_UPSET(side, u_turn.u_state) \
    9: `TB_MAC_UPSET(side, u_rate.u_state) \
    default: `TB_MAC_UPSET(side, u_upset) \
  endcase

  localparam string REGISTER_NAMES[11] = '{
      "u_state",
      "u_cfg",
      "u_outputs",
      "u_turn.u_words_out.u_state",
      "u_turn.u_track.u_state",
      "u_words.u_collect",
      "u_words.u_airtime",
      "u_ladder.u_state",
      "u_turn.u_state",
      "u_rate.u_state",
      "u_upset"
  };

  task automatic upset_one();
    int unsigned side = $urandom_range(1);
    int unsigned copy = $urandom_range(2);
    int unsigned register = $urandom_range(10);
    int unsigned bit_index;
    logic [2:0] copies;
    logic voted;
    logic mismatch;
    @(negedge clk);
    if (!rst_n[0] || !rst_n[1]) return;
    if (side == 0) `TB_MAC_UPSET_SIDE(0)
    else `TB_MAC_UPSET_SIDE(1)
    if (!rst_n[0] || !rst_n[1]) return;
    if (copies[copy] === copies[(copy+1)%3] || copies[(copy+1)%3] !== copies[(copy+2)%3]
        || voted !== copies[(copy+1)%3]) begin
      fail($sformatf(
           "upset of side %0d %s bit %0d copy %0d: copies %b, vote %b",
           side,
           REGISTER_NAMES[register],
           bit_index,
           copy,
           copies,
           voted
           ));
    end
    if (mismatch) begin
      fail($sformatf(
           "side %0d %s copy %0d not written back after its upset",
           side,
           REGISTER_NAMES[register],
           copy
           ));
    end
    upsets++;
  endtask

  `undef TB_MAC_UPSET_SIDE
  `undef TB_MAC_UPSET
  `undef TB_MAC_FLIP

`endif

  initial begin
    if ($value$plusargs("upsets=%d", upset_period) && upset_period != 0) begin
      $display("one upset about every %0d clocks", upset_period);
      forever begin
        clocks($urandom_range(upset_period / 2, upset_period));
        upset_one();
      end
    end
  end

  initial begin
    cfg[0] = base_cfg(1'b1);
    cfg[1] = base_cfg(1'b0);
    foreach (dead_rate[s, r]) dead_rate[s][r] = 1'b0;
    enabled[0] = 1'b1;
    enabled[1] = 1'b1;
    connect[0] = 1'b0;
    connect[1] = 1'b0;
    teardown[0] = 1'b0;
    teardown[1] = 1'b0;
    esn0_valid[0] = 1'b0;
    esn0_valid[1] = 1'b0;
    esn0[0] = '0;
    esn0[1] = '0;
    air_hdr[0] = neutral_header();
    air_hdr[1] = neutral_header();
    heard_hdr[0] = neutral_header();
    heard_hdr[1] = neutral_header();
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    clocks(5);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;

    // Connect in the first clock after reset
    $display("case 1: hail, propose and commit at the programmed parameters");
    connect[0] <= 1'b1;
    connect[1] <= 1'b1;
    clocks(1);
    connect[0] <= 1'b0;
    connect[1] <= 1'b0;
    wait_committed("case 1", 400_000);
    if (tx_phy[0].rate_div != 8'd1 || tx_phy[0].modulation != MOD_QPSK) begin
      fail("case 1: not at the programmed parameters");
    end
    check_airtime("case 1");

    $display("case 2: host teardown, the caller hails again with the next session number");
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    clocks(200);
    if (end_cause[0] != END_HOST) fail($sformatf("case 2: caller cause %0d", end_cause[0]));
    wait_committed("case 2", 400_000);
    if (end_cause[1] != END_PEER && end_cause[1] != END_NEW_SESSION) begin
      fail($sformatf("case 2: responder cause %0d", end_cause[1]));
    end
    if (session[0].session != 4'd2) fail("case 2: session number did not step");

    $display("case 3: proposed rate fails both ways, the next step commits");
    dead_rate[0][1] = 1'b1;
    dead_rate[1][1] = 1'b1;
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    clocks(200);
    wait_committed("case 3", 800_000);
    if (tx_phy[0].rate_div != 8'd2 || tx_phy[0].modulation != MOD_BPSK) begin
      fail("case 3: not at step 1 (BPSK, R doubled)");
    end

    $display("case 4: step 1 fails one way only, the hailing parameters commit");
    dead_rate[1][2] = 1'b1;
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    clocks(200);
    wait_committed("case 4", 1_000_000);
    if (tx_phy[0] != cfg[0].hail_phy) fail("case 4: not at the hailing parameters");

    $display("case 5: caller reset in a session, the responder ends it for the new one");
    foreach (dead_rate[s, r]) dead_rate[s][r] = 1'b0;
    rst_n[0] = 1'b0;
    clocks(3);
    rst_n[0] = 1'b1;
    connect[0] <= 1'b1;
    clocks(1);
    connect[0] <= 1'b0;
    clocks(2000);
    wait_committed("case 5", 800_000);
    if (end_cause[1] != END_NEW_SESSION) begin
      fail($sformatf("case 5: responder cause %0d, expected a new session", end_cause[1]));
    end
    if (session[0].session != 4'd1) fail("case 5: caller did not restart at session 1");

    $display("case 6: code rate adaptation with hysteresis and hold");
    model_rate = RATE_1_2;
    model_run  = 0;
    if (session[0].tx_code_rate != RATE_1_2) fail("case 6: the code rate is not 1/2 after commit");
    // a run one short of the hold, then the report that completes it
    reports(64, 3, "case 6 first run");
    reports(64, 1, "case 6 first step");
    if (session[0].tx_code_rate != RATE_2_3)
      fail("case 6: four reports at the threshold gave no step");
    // a report between the thresholds breaks the run
    reports(70, 2, "case 6 broken run");
    reports(50, 1, "case 6 between");
    reports(100, 3, "case 6 run after a break");
    reports(127, 1, "case 6 second step");
    // down at once below the threshold, nothing at it
    reports(47, 1, "case 6 down");
    reports(48, 1, "case 6 at the down threshold");
    reports(63, 1, "case 6 below the up threshold");
    // up to uncoded and beyond, then down to 1/2 and beyond
    reports(64, 14, "case 6 climb");
    reports(0, 4, "case 6 fall");
    // a step down starts the run again
    reports(64, 3, "case 6 run before a fall");
    reports(40, 1, "case 6 fall within a run");
    reports(64, 4, "case 6 run after a fall");
    // Holds of 1 and 0 step at every report, longer holds count on. The unit
    // takes the configuration a clock after it is written, so wait before the
    // next report.
    cfg[0].adapt_hold_blocks = 4'd1;
    clocks(2);
    reports(80, 2, "case 6 hold 1");
    cfg[0].adapt_hold_blocks = 4'd0;
    clocks(2);
    reports(0, 2, "case 6 hold 0 fall");
    reports(80, 2, "case 6 hold 0");
    cfg[0].adapt_hold_blocks = 4'd15;
    clocks(2);
    reports(0, 3, "case 6 hold 15 fall");
    reports(90, 14, "case 6 hold 15 run");
    reports(90, 1, "case 6 hold 15 step");
    // a pinned rate follows the register at each report
    cfg[0].pin_code_rate = 1'b1;
    cfg[0].pinned_code_rate = RATE_4_5;
    clocks(2);
    reports(0, 2, "case 6 pinned");
    cfg[0].pin_code_rate = 1'b0;
    clocks(2);
    // random reports and holds
    for (int i = 0; i < 300; i++) begin
      if (i % 50 == 0) begin
        cfg[0].adapt_hold_blocks = 4'($urandom_range(6));
        clocks(2);
      end
      report_esn0($urandom_range(40, 72), "case 6 random");
    end
    cfg[0].adapt_hold_blocks = 4'd4;
    clocks(2);
    // every commit starts again at 1/2
    reports(64, 4, "case 6 before the new session");
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    clocks(200);
    wait_committed("case 6 new session", 400_000);
    if (session[0].tx_code_rate != RATE_1_2)
      fail("case 6: a new session did not start at rate 1/2");
    // The unit starts every session at 1/2 with an empty run, so the model
    // must too, or the random reports above leave it at another rate.
    model_rate = RATE_1_2;
    model_run  = 0;
    $display("case 6: %0d code rates checked against the model", rate_checks);

    $display("case 7: forward low, QPSK to BPSK at R0, then R doubled");
    model_fwd_level = 0;
    model_rev_level = 0;
    cfg[0].reneg_hold_ms = 8'(HOLD_MS);
    clocks(2);
    begin
      automatic longint low_since;
      report_esn0(40, "case 7 low");
      low_since = cycle;
      expect_proposal("case 7 first", 1, 0, 3 * MS_CLOCKS);
      if (proposal_cycle - low_since < (HOLD_MS - 1) * MS_CLOCKS
          || proposal_cycle - low_since > HOLD_MS * MS_CLOCKS + 200) begin
        fail($sformatf(
             "case 7: proposal %0d clocks after the direction went low, hold %0d ms",
             proposal_cycle - low_since,
             HOLD_MS
             ));
      end
    end
    expect_switch("case 7 first", 1, 0);
    // BPSK takes the down threshold 12 codes lower, so 40 is no longer low
    report_esn0(40, "case 7 not low at BPSK");
    expect_quiet("case 7 not low at BPSK", 3 * HOLD_MS * MS_CLOCKS);
    report_esn0(30, "case 7 low at BPSK");
    expect_proposal("case 7 second", 2, 0, 3 * HOLD_MS * MS_CLOCKS);
    expect_switch("case 7 second", 2, 0);

    $display("case 8: code rate steps at BPSK thresholds, hold 0 never renegotiates");
    cfg[0].reneg_hold_ms = 8'd0;
    clocks(2);
    reports(52, 4, "case 8 up at the BPSK threshold");
    if (session[0].tx_code_rate != RATE_2_3) fail("case 8: no step up at the BPSK up threshold");
    reports(40, 1, "case 8 above the BPSK down threshold");
    if (session[0].tx_code_rate != RATE_2_3) fail("case 8: stepped down above the BPSK threshold");
    reports(35, 1, "case 8 below the BPSK down threshold");
    if (session[0].tx_code_rate != RATE_1_2) fail("case 8: no step down below the BPSK threshold");
    reports(0, 1, "case 8 low");
    expect_quiet("case 8 hold 0", 3 * HOLD_MS * MS_CLOCKS);
    report_esn0(45, "case 8 neither low nor high");

    $display("case 9: reverse low from the headers, idle blocks ignored");
    cfg[0].reneg_hold_ms = 8'(HOLD_MS);
    air_hdr[1] = header(BLK_CONTROL, RATE_1_2, 40);
    clocks(MS_CLOCKS);
    air_hdr[1] = header(BLK_IDLE, RATE_UNCODED, 100);
    expect_proposal("case 9", 2, 1, 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = neutral_header();
    expect_switch("case 9", 2, 1);

    $display("case 10: both directions low at once");
    air_hdr[1] = header(BLK_CONTROL, RATE_1_2, 30);
    @(posedge hdr_valid[0]);
    report_esn0(30, "case 10 forward low");
    expect_proposal("case 10", 3, 2, 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = neutral_header();
    expect_switch("case 10", 3, 2);

    $display("case 11: high with the margin steps up one level, below it nothing");
    // BPSK up threshold 52, so high needs 64
    air_hdr[1] = header(BLK_CONTROL, RATE_UNCODED, 64);
    expect_proposal("case 11 reverse high", 3, 1, 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = header(BLK_CONTROL, RATE_UNCODED, 63);
    expect_switch("case 11 reverse high", 3, 1);
    expect_quiet("case 11 below the margin", 3 * HOLD_MS * MS_CLOCKS);
    reports(70, 11, "case 11 forward climb");
    if (session[0].tx_code_rate != RATE_4_5) fail("case 11: not at rate 4/5 before the last step");
    reports(64, 1, "case 11 forward uncoded");
    expect_proposal("case 11 forward high", 2, 1, 3 * HOLD_MS * MS_CLOCKS);
    expect_switch("case 11 forward high", 2, 1);
    air_hdr[1] = neutral_header();

    $display("case 12: a reject with cause 2 keeps the session and restarts the timers");
    drop_proposals = 1'b1;
    begin
      automatic int unsigned ended = ends[0] + ends[1];
      automatic longint rejected;
      automatic logic [1:0] first_tag;
      report_esn0(30, "case 12 low");
      expect_proposal("case 12 first", 3, 1, 3 * HOLD_MS * MS_CLOCKS);
      first_tag = proposal_tag;
      clocks(100);
      inject({4'(CW_ACCEPT), session[0].session, 1'b0, first_tag, 3'd2, 18'd0});
      rejected = cycle + AIR_DELAY;
      expect_proposal("case 12 after the reject", 3, 1, 3 * HOLD_MS * MS_CLOCKS);
      if (proposal_cycle - rejected < (HOLD_MS - 1) * MS_CLOCKS
          || proposal_cycle - rejected > HOLD_MS * MS_CLOCKS + 200) begin
        fail($sformatf(
             "case 12: proposed again %0d clocks after the reject, hold %0d ms",
             proposal_cycle - rejected,
             HOLD_MS
             ));
      end
      if (proposal_tag == first_tag) fail("case 12: the tag did not change");
      if (ends[0] + ends[1] != ended) fail("case 12: the reject ended the session");

      $display("case 13: no answer by the deadline is taken as a reject");
      begin
        automatic longint queued = proposal_cycle;
        automatic logic [1:0] second_tag = proposal_tag;
        expect_proposal("case 13 after no answer", 3, 1,
                        2 * cfg[0].switch_deadline_us * TICK_CLOCKS + 3 * HOLD_MS * MS_CLOCKS);
        if (proposal_cycle - queued
            < cfg[0].switch_deadline_us * TICK_CLOCKS + (HOLD_MS - 1) * MS_CLOCKS
            || proposal_cycle - queued
            > cfg[0].switch_deadline_us * TICK_CLOCKS + HOLD_MS * MS_CLOCKS + 200) begin
          fail($sformatf(
               "case 13: proposed again %0d clocks after the last, deadline %0d us",
               proposal_cycle - queued,
               cfg[0].switch_deadline_us
               ));
        end
        // a late accept of an earlier proposal is ignored
        inject({4'(CW_ACCEPT), session[0].session, 1'b1, second_tag, 3'd0, 18'd0});
        clocks(AIR_DELAY + 20);
        if (!session[0].committed || tx_phy[0] != model_level(cfg[0].proposal_fwd, 2)) begin
          fail("case 13: a late accept started a switch");
        end
      end
      if (ends[0] + ends[1] != ended) fail("case 13: the session ended");
    end
    drop_proposals = 1'b0;
    expect_proposal("case 13 answered", 3, 1,
                    2 * cfg[0].switch_deadline_us * TICK_CLOCKS + 3 * HOLD_MS * MS_CLOCKS);
    expect_switch("case 13 answered", 3, 1);

    $display("case 14: a reverted switch stops renegotiation up, down still works");
    begin
      automatic mg_phy_cfg_t up_one = model_level(cfg[0].proposal_fwd, 2);
      dead_rate[0][up_one.rate_div] = 1'b1;
    end
    reports(70, 12, "case 14 forward climb");
    expect_proposal("case 14 up", 2, 1, 3 * HOLD_MS * MS_CLOCKS);
    begin
      automatic int unsigned starts_then[2] = '{starts[0], starts[1]};
      clocks(3 * cfg[0].switch_deadline_us * TICK_CLOCKS);
      if (starts[0] != starts_then[0] || starts[1] != starts_then[1])
        fail("case 14: the dead level committed");
    end
    if (!(session[0].committed && session[1].committed))
      fail("case 14: not committed after the revert");
    if (tx_phy[0] != model_level(
            cfg[0].proposal_fwd, 3
        ) || tx_phy[1] != model_level(
            cfg[0].proposal_rev, 1
        ))
      fail("case 14: not back on the committed parameters");
    check_airtime("case 14 revert");
    reports(70, 1, "case 14 forward high again");
    air_hdr[1] = header(BLK_CONTROL, RATE_UNCODED, 64);
    expect_quiet("case 14 no renegotiation up", 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = neutral_header();
    reports(0, 3, "case 14 forward falls");
    expect_proposal("case 14 down", 4, 1, 3 * HOLD_MS * MS_CLOCKS);
    expect_switch("case 14 down", 4, 1);
    foreach (dead_rate[s, r]) dead_rate[s][r] = 1'b0;

    $display("case 15: renegotiation from step 1, then the levels are the session's at step 0");
    // end the session while a renegotiation waits for its answer
    drop_proposals = 1'b1;
    report_esn0(0, "case 15 low before the end");
    expect_proposal("case 15 ended while waiting", 5, 1, 3 * HOLD_MS * MS_CLOCKS);
    drop_proposals  = 1'b0;
    dead_rate[0][1] = 1'b1;
    dead_rate[1][1] = 1'b1;
    begin
      automatic int unsigned proposals_then = proposals;
      teardown[0] <= 1'b1;
      clocks(1);
      teardown[0] <= 1'b0;
      while (proposals == proposals_then) clocks(10);
      if (!proposal_is(model_level(cfg[0].proposal_fwd, 0), model_level(cfg[0].proposal_rev, 0)))
        fail("case 15: a new session did not start at level 0");
      clocks(200);
      wait_committed("case 15 step 1", 800_000);
      model_rate = RATE_1_2;
      model_run  = 0;
    end
    if (tx_phy[0] != model_level(
            cfg[0].proposal_fwd, 2
        ) || rx_phy[0] != model_level(
            cfg[0].proposal_rev, 2
        ))
      fail("case 15: step 1 is not level 2 of a QPSK ladder");
    check_airtime("case 15 step 1");
    report_esn0(30, "case 15 forward low");
    expect_proposal("case 15 from step 1", 3, 2, 3 * HOLD_MS * MS_CLOCKS);
    expect_switch("case 15 from step 1", 3, 2);
    air_hdr[1] = header(BLK_CONTROL, RATE_1_2, 30);
    expect_proposal("case 15 at step 0", 3, 3, 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = neutral_header();
    expect_switch("case 15 at step 0", 3, 3);

    $display("case 16: no renegotiation at step 2, down or up");
    dead_rate[1][2] = 1'b1;
    end_and_commit_again("case 16 step 2", 1_000_000);
    if (tx_phy[0] != cfg[0].hail_phy) fail("case 16: not at the hailing parameters");
    report_esn0(0, "case 16 forward low");
    air_hdr[1] = header(BLK_CONTROL, RATE_1_2, 0);
    expect_quiet("case 16 step 2", 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = header(BLK_CONTROL, RATE_UNCODED, 64);
    reports(70, 11, "case 16 forward climb");
    if (session[0].tx_code_rate != RATE_4_5) fail("case 16: not at rate 4/5 before the last step");
    reports(64, 1, "case 16 forward uncoded");
    expect_quiet("case 16 step 2 high", 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = neutral_header();
    foreach (dead_rate[s, r]) dead_rate[s][r] = 1'b0;

    $display("case 17: no renegotiation with pinned session parameters");
    cfg[0].pin_params = 1'b1;
    end_and_commit_again("case 17 pinned", 400_000);
    if (tx_phy[0] != cfg[0].proposal_fwd) fail("case 17: not at the programmed parameters");
    report_esn0(0, "case 17 forward low");
    air_hdr[1] = header(BLK_CONTROL, RATE_1_2, 0);
    expect_quiet("case 17 pinned", 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = neutral_header();
    cfg[0].pin_params = 1'b0;

    $display("case 18: half duplex, no proposal while confirming, then one in the caller's turn");
    // confirm for longer than the hold after the commit
    cfg[0].full_duplex = 1'b0;
    cfg[0].switch_deadline_us = 24'(2 * HOLD_MS * 1000);
    end_and_commit_again("case 18 half duplex", 400_000);
    if (session[0].full_duplex || tx_phy[0] != cfg[0].proposal_fwd)
      fail("case 18: not a half-duplex session at the programmed parameters");
    report_esn0(40, "case 18 forward low");
    expect_proposal("case 18", 1, 0, 3 * HOLD_MS * MS_CLOCKS + 20_000);
    if (!proposal_in_turn) fail("case 18: proposal words queued without the turn");
    // confirms go on until the deadline counted from the switch
    if (proposal_cycle - last_restart[0] < cfg[0].switch_deadline_us * TICK_CLOCKS) begin
      fail($sformatf(
           "case 18: proposal %0d clocks after the switch, while still confirming",
           proposal_cycle - last_restart[0]
           ));
    end
    expect_switch("case 18", 1, 0);
    cfg[0].full_duplex = 1'b1;
    cfg[0].switch_deadline_us = base_cfg(1'b1).switch_deadline_us;

    $display("case 19: a direction at the bottom of its ladder stays there");
    cfg[0].proposal_fwd.modulation = MOD_BPSK;
    cfg[0].proposal_fwd.rate_div   = 8'(RATE_DIV_MAX / 2);
    end_and_commit_again("case 19 BPSK at half the largest divisor", 400_000);
    if (tx_phy[0] != cfg[0].proposal_fwd) fail("case 19: not at the programmed parameters");
    report_esn0(0, "case 19 forward low");
    expect_proposal("case 19 to the bottom", 1, 0, 3 * HOLD_MS * MS_CLOCKS);
    expect_switch("case 19 to the bottom", 1, 0);
    report_esn0(0, "case 19 forward low at the bottom");
    expect_quiet("case 19 at the bottom", 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = header(BLK_CONTROL, RATE_1_2, 0);
    expect_proposal("case 19 reverse alone", 1, 1, 3 * HOLD_MS * MS_CLOCKS);
    air_hdr[1] = neutral_header();
    expect_switch("case 19 reverse alone", 1, 1);
    cfg[0].proposal_fwd  = base_cfg(1'b1).proposal_fwd;
    cfg[0].reneg_hold_ms = 8'd0;

    $display("case 20: reverted renegotiations restart the watchdog, the session goes on");
    // Ten reverts switch for longer than the watchdog in all
    cfg[0].watchdog_us   = 24'd5000;
    cfg[1].watchdog_us   = 24'd5000;
    cfg[0].reneg_hold_ms = 8'(HOLD_MS);
    end_and_commit_again("case 20", 400_000);
    report_esn0(40, "case 20 forward low");
    expect_proposal("case 20 down", 1, 0, 3 * HOLD_MS * MS_CLOCKS);
    expect_switch("case 20 down", 1, 0);
    begin
      automatic mg_phy_cfg_t dead = model_level(cfg[0].proposal_fwd, 2);
      automatic int unsigned ended = ends[0] + ends[1];
      automatic longint first = cycle;
      dead_rate[0][dead.rate_div] = 1'b1;
      for (int revert = 0; revert < 10; revert++) begin
        automatic int unsigned starts_then[2] = '{starts[0], starts[1]};
        report_esn0(30, $sformatf("case 20 low before revert %0d", revert));
        expect_proposal($sformatf("case 20 revert %0d", revert), 2, 0, 3 * HOLD_MS * MS_CLOCKS);
        clocks(3 * cfg[0].switch_deadline_us * TICK_CLOCKS);
        if (starts[0] != starts_then[0] || starts[1] != starts_then[1])
          fail($sformatf("case 20: the dead level committed at revert %0d", revert));
        if (!(session[0].committed && session[1].committed))
          fail($sformatf("case 20: not committed after revert %0d", revert));
        if (tx_phy[0] != model_level(
                cfg[0].proposal_fwd, 1
            ) || rx_phy[0] != model_level(
                cfg[0].proposal_rev, 0
            ))
          fail($sformatf("case 20: not back on the committed parameters after revert %0d", revert));
        if (ends[0] + ends[1] != ended)
          fail($sformatf(
               "case 20: the session ended at revert %0d, causes %0d %0d",
               revert,
               end_cause[0],
               end_cause[1]
               ));
      end
      if ((cycle - first) / TICK_CLOCKS < cfg[0].watchdog_us * 2)
        fail("case 20: the reverts did not last two watchdog times");
      $display("case 20: 10 reverts over %0d us, watchdog %0d us", (cycle - first) / TICK_CLOCKS,
               cfg[0].watchdog_us);
    end
    foreach (dead_rate[s, r]) dead_rate[s][r] = 1'b0;
    cfg[0].watchdog_us = base_cfg(1'b1).watchdog_us;
    cfg[1].watchdog_us = base_cfg(1'b0).watchdog_us;

    $display("case 21: half duplex, a renegotiation due while the caller passes the turn waits");
    // Renegotiation waits for the end of confirming, a switch deadline after
    // the switch. Keep the caller's turn word queued across that clock.
    cfg[0].full_duplex = 1'b0;
    cfg[0].switch_deadline_us = 24'(2 * HOLD_MS * 1000);
    end_and_commit_again("case 21 half duplex", 400_000);
    report_esn0(40, "case 21 forward low");
    begin
      automatic longint due = last_restart[0] + cfg[0].switch_deadline_us * TICK_CLOCKS;
      if (cycle + HOLD_MS * MS_CLOCKS > due - 1500) fail("case 21: the hold ends after confirming");
      while (cycle < due - 1500) clocks(1);
      turn_word_held = 0;
      hold_turn_word = 1'b1;
      while (cycle < due + 400) clocks(1);
      hold_turn_word = 1'b0;
      if (turn_word_held == 0 || turn_word_held > due - 20) begin
        fail($sformatf("case 21: no turn word held from before the renegotiation at cycle %0d", due
             ));
      end
      expect_proposal("case 21", 1, 0, 3 * HOLD_MS * MS_CLOCKS);
      if (!proposal_in_turn) fail("case 21: proposal words queued without the turn");
      if (turn_to_caller < turn_word_held || proposal_cycle < turn_to_caller) begin
        fail($sformatf(
             "case 21: proposal at cycle %0d, turn word held at %0d, turn back at %0d",
             proposal_cycle,
             turn_word_held,
             turn_to_caller
             ));
      end
    end
    expect_switch("case 21", 1, 0);
    cfg[0].full_duplex = 1'b1;
    cfg[0].switch_deadline_us = base_cfg(1'b1).switch_deadline_us;
    cfg[0].reneg_hold_ms = 8'd0;

    $display("case 22: no responder, the watchdog ends the hailing");
    // Switch the responder off: its enable is read when its own session ends
    enabled[1] = 1'b0;
    cfg[1].enable = 1'b0;
    teardown[0] <= 1'b1;
    teardown[1] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    teardown[1] <= 1'b0;
    begin
      automatic longint start = cycle;
      clocks(2000);
      if (state[1] != 4'(mg_mac_pkg::MAC_OFF)) begin
        fail($sformatf("case 22: the responder is in state %0d after its end, not off", state[1]));
      end
      while (end_cause[0] != END_WATCHDOG && cycle - start < 600_000) clocks(100);
      if (end_cause[0] != END_WATCHDOG) fail("case 22: no watchdog end");
      else $display("case 22: watchdog ended the session at cycle %0d", cycle);
    end

    $display("case 23: a hail reply heard while the caller passes the turn, the proposal waits");
    begin
      automatic longint start = cycle;
      automatic longint released;
      automatic int unsigned proposals_then;
      while (state[0] != 4'(mg_mac_pkg::MAC_HAIL) && cycle - start < 100_000) clocks(10);
      turn_word_held = 0;
      hold_turn_word = 1'b1;
      while (turn_word_held == 0 && cycle - start < 200_000) clocks(1);
      if (turn_word_held == 0) fail("case 23: the caller passed no turn while hailing");
      proposals_then = proposals;
      inject({
             4'(CW_HAIL_REPLY), session[0].session, 1'b1, 1'(IS_SMALL), 1'b1, 5'd0, cfg[0].peer_addr
             });
      clocks(AIR_DELAY + 200);
      if (state[0] != 4'(mg_mac_pkg::MAC_PROPOSE)) fail("case 23: the hail reply was not taken");
      released = cycle;
      hold_turn_word = 1'b0;
      while (proposals == proposals_then && cycle - released < 20_000) clocks(10);
      if (proposals == proposals_then) begin
        fail("case 23: no proposal after the hail reply");
      end else if (!proposal_in_turn) begin
        fail("case 23: proposal words queued without the turn");
      end else begin
        $display("case 23: proposal %0d clocks after the turn word was let go",
                 proposal_cycle - released);
      end
    end

    $display("case 24: rejects with cause 2 of proposals from the hailing parameters step on");
    begin
      automatic int unsigned ended = ends[0];
      mg_phy_cfg_t fwd_expected[3];
      mg_phy_cfg_t rev_expected[3];
      fwd_expected = '{
          cfg[0].proposal_fwd,
          model_level(cfg[0].proposal_fwd, step1_level(cfg[0].proposal_fwd)),
          cfg[0].hail_phy
      };
      rev_expected = '{
          cfg[0].proposal_rev,
          model_level(cfg[0].proposal_rev, step1_level(cfg[0].proposal_rev)),
          cfg[0].hail_phy
      };
      for (int step = 0; step < 3 && errors == 0; step++) begin
        automatic int unsigned proposals_then = proposals;
        automatic longint start = cycle;
        while (proposals == proposals_then && cycle - start < 200_000) clocks(10);
        if (proposals == proposals_then) begin
          fail($sformatf("case 24: no proposal of step %0d", step));
        end else if (!proposal_is(fwd_expected[step], rev_expected[step])) begin
          fail($sformatf(
               "case 24: step %0d proposed R %0d mod %0d / R %0d mod %0d, expected R %0d mod %0d / R %0d mod %0d",
               step,
               proposal_part[0][15:8],
               proposal_part[0][7:6],
               proposal_part[1][15:8],
               proposal_part[1][7:6],
               fwd_expected[step].rate_div,
               fwd_expected[step].modulation,
               rev_expected[step].rate_div,
               rev_expected[step].modulation
               ));
        end
        inject({4'(CW_ACCEPT), session[0].session, 1'b0, proposal_tag, 3'd2, 18'd0});
        clocks(AIR_DELAY + 50);
        if (step < 2 && ends[0] != ended)
          fail($sformatf("case 24: the reject of step %0d ended the session", step));
      end
      if (ends[0] != ended + 1 || end_cause[0] != END_PEER) begin
        fail($sformatf(
             "case 24: the reject of the hailing parameters gave %0d ends, cause %0d",
             ends[0] - ended,
             end_cause[0]
             ));
      end else begin
        $display(
            "case 24: steps 0, 1 and 2 proposed, the last reject ended the session with cause 5");
      end
    end

    $display(
        "case 25: code rate controls written in a session are taken at the next report or header");
    // Bring the responder back. The recovery time, taken at the start of the
    // session, outlasts the headers muted below.
    cfg[1].recovery_us = 24'd20000;
    cfg[1].enable = 1'b1;
    enabled[1] = 1'b1;
    connect[1] <= 1'b1;
    clocks(1);
    connect[1] <= 1'b0;
    begin
      automatic longint start = cycle;
      while (state[0] != 4'(mg_mac_pkg::MAC_HAIL) && cycle - start < 400_000) clocks(10);
      if (state[0] != 4'(mg_mac_pkg::MAC_HAIL)) fail("case 25: the caller does not hail again");
    end
    cfg[0].recovery_us = 24'd20000;
    wait_committed("case 25", 1_000_000);
    model_rate = RATE_1_2;
    model_run = 0;
    model_fwd_level = 0;
    model_rev_level = 0;
    // The forward direction is low from here on, with renegotiation off
    cfg[0].reneg_hold_ms = 8'd0;
    report_esn0(40, "case 25 forward low");
    // A hold written and written back while nothing is heard never applies
    mute_headers = 1'b1;
    cfg[0].reneg_hold_ms = 8'(HOLD_MS);
    expect_quiet("case 25 hold written, nothing heard", 3 * HOLD_MS * MS_CLOCKS);
    cfg[0].reneg_hold_ms = 8'd0;
    clocks(10);
    mute_headers = 1'b0;
    expect_quiet("case 25 hold written back before a header", 3 * HOLD_MS * MS_CLOCKS);
    // A hold written while nothing is heard applies at the next report. The
    // direction has been low for longer than the hold, so the caller
    // proposes at once.
    mute_headers = 1'b1;
    cfg[0].reneg_hold_ms = 8'(HOLD_MS);
    expect_quiet("case 25 hold written again, nothing heard", 3 * HOLD_MS * MS_CLOCKS);
    begin
      automatic longint taken;
      report_esn0(40, "case 25 report takes the hold");
      taken = cycle;
      mute_headers = 1'b0;
      expect_proposal("case 25 hold taken", 1, 0, 3 * HOLD_MS * MS_CLOCKS);
      if (proposal_cycle + 5 < taken || proposal_cycle > taken + 1000) begin
        fail($sformatf(
             "case 25: proposal %0d clocks after the report that took the hold",
             proposal_cycle - taken
             ));
      end
    end
    expect_switch("case 25", 1, 0);
    cfg[0].reneg_hold_ms = 8'd0;

    $display("case 26: the enable and CFG_MODE bit 2 written in a session take effect at its end");
    cfg[0].auto_rehail = 1'b0;
    cfg[1].enable = 1'b0;
    expect_quiet("case 26 written in the session", 20_000);
    if (!tx_enable[1]) fail("case 26: the responder stopped sending in its session");
    begin
      automatic int unsigned ended[2] = '{ends[0], ends[1]};
      automatic longint start = cycle;
      automatic bit left_off[2] = '{1'b0, 1'b0};
      teardown[0] <= 1'b1;
      clocks(1);
      teardown[0] <= 1'b0;
      while ((ends[0] == ended[0] || ends[1] == ended[1]) && cycle - start < 100_000) clocks(10);
      if (ends[0] == ended[0] || ends[1] == ended[1]) begin
        fail("case 26: the teardown ended the session on one side only");
      end else if (end_cause[0] != END_HOST || end_cause[1] != END_PEER) begin
        fail($sformatf("case 26: end causes %0d and %0d", end_cause[0], end_cause[1]));
      end
      // Both must reach off and stay there: no hail, no listening
      start = cycle;
      while (cycle - start < 40_000) begin
        clocks(1);
        for (int side = 0; side < 2; side++) begin
          if (state[side] == 4'(mg_mac_pkg::MAC_OFF)) left_off[side] = 1'b1;
          else if (left_off[side]) left_off[side] = 1'b0;
        end
        if (state[0] inside {4'(mg_mac_pkg::MAC_QUIET), 4'(mg_mac_pkg::MAC_HAIL)}) begin
          fail("case 26: the caller hails again with bit 2 cleared in the session");
          break;
        end
        if (state[1] == 4'(mg_mac_pkg::MAC_LISTEN)) begin
          fail("case 26: the responder listens again with its enable cleared in the session");
          break;
        end
      end
      if (!left_off[0] || !left_off[1]) begin
        fail($sformatf("case 26: states %0d and %0d after the end, not off", state[0], state[1]));
      end
    end
    // Setting the enable again does not connect by itself
    cfg[1].enable = 1'b1;
    clocks(2000);
    if (state[1] != 4'(mg_mac_pkg::MAC_OFF))
      fail("case 26: the responder left off without a connect");
    connect[1] <= 1'b1;
    clocks(1);
    connect[1] <= 1'b0;
    clocks(10);
    if (state[1] != 4'(mg_mac_pkg::MAC_LISTEN))
      fail("case 26: the responder does not listen after a connect");
    connect[0] <= 1'b1;
    clocks(1);
    connect[0] <= 1'b0;
    wait_committed("case 26 connected again", 1_000_000);
    // Bit 2 set in a session that started without it makes the caller hail again
    begin
      automatic mg_session_t earlier = session[0].session;
      cfg[0].auto_rehail = 1'b1;
      clocks(1000);
      end_and_commit_again("case 26 bit 2 set in the session", 1_000_000);
      if (session[0].session != earlier + 1'b1) begin
        fail($sformatf("case 26: session %0d after session %0d", session[0].session, earlier));
      end
    end

    $display("case 27: a reject carries the tag of the proposal it answers");
    // The caller is made deaf, so only the responder acts on the words sent
    // in its name and the caller never hears the rejects
    enabled[0] = 1'b0;
    clocks(200);
    for (int tag = 1; tag <= 4; tag++) begin
      // Tags 1 to 3 name the session held with a divisor this build cannot
      // convert (cause 2). The last goes to a responder reset and listening,
      // which holds no session (cause 1).
      automatic bit unknown = tag == 4;
      automatic logic [1:0] proposal_tag_sent = unknown ? 2'd2 : 2'(tag);
      automatic mg_session_t held = session[1].session;
      automatic mg_session_t named = unknown ? held + 4'd1 : held;
      automatic logic [31:0] expected = {
        4'(CW_ACCEPT), named, 1'b0, proposal_tag_sent, unknown ? 3'd1 : 3'd2, 18'd0
      };
      automatic logic [31:0] answer;
      automatic int unsigned seen_then = responder_answers.size();
      automatic longint start;
      if (unknown) begin
        restart_responder("case 27");
        seen_then = responder_answers.size();
      end
      responder_propose(named, proposal_tag_sent, !unknown);

      // A listening responder answers in its own turn, so hand it the turn
      if (unknown) begin
        @(negedge clk);
        air[0].push_back('{word: {4'(CW_TURN), named, 1'b1, 23'd0}, due: cycle + AIR_DELAY});
      end
      start = cycle;
      while (responder_answers.size() == seen_then && cycle - start < 20_000) clocks(10);
      if (responder_answers.size() == seen_then) begin
        fail($sformatf("case 27: no answer to the proposal with tag %0d", proposal_tag_sent));
      end else begin
        answer = responder_answers[seen_then];
        if (answer != expected) begin
          fail($sformatf("case 27: proposal for session %0d with tag %0d answered with %08h, expected %08h",
                         named, proposal_tag_sent, answer, expected));
        end else begin
          $display("case 27: proposal for session %0d with tag %0d rejected with %08h", named,
                   proposal_tag_sent, answer);
        end
      end
      clocks(500);
    end
    enabled[0] = 1'b1;

    $display({"case 28: the caller ends with cause 5 at the reject of its proposal by a ",
              "listening responder"});
    // The caller loses the reset responder and proposes again at the hailing parameters
    begin
      automatic int unsigned ended = ends[0];
      automatic int unsigned from = responder_sent.size();
      automatic mg_session_t held = session[0].session;
      automatic longint start = cycle;
      while (ends[0] == ended && cycle - start < 400_000) clocks(10);
      if (ends[0] == ended) begin
        fail("case 28: the caller did not end its session");
      end else begin
        automatic logic [31:0] expected = {
          4'(CW_ACCEPT), held, 1'b0, proposal_tag, 3'd1, 18'd0
        };
        automatic int found = -1;
        for (int i = from; i < responder_sent.size(); i++) begin
          if (responder_sent[i].word[31:28] == 4'(CW_ACCEPT)) begin
            found = i;
            break;
          end
        end
        if (end_cause[0] != END_PEER) fail($sformatf("case 28: caller cause %0d", end_cause[0]));
        if (found < 0) fail("case 28: the caller ended with no reject sent");
        else if (responder_sent[found].word != expected)
          fail($sformatf("case 28: reject %08h, expected %08h", responder_sent[found].word,
                         expected));
        else $display("case 28: reject %08h ended session %0d", expected, held);
      end
    end
    wait_committed("case 28", 1_000_000);

    $display("case 29: the caller ignores a reject with cause 1 when no proposal is outstanding");
    begin
      automatic int unsigned ended = ends[0];
      for (int tag = 0; tag < 4; tag++) begin
        inject({4'(CW_ACCEPT), session[0].session, 1'b0, 2'(tag), 3'd1, 18'd0});
        clocks(500);
      end
      clocks(2000);
      if (ends[0] != ended || !session[0].committed) fail("case 29: the caller left its session");
    end

    $display("case 30: a committed full-duplex responder rejects another session with cause 1");
    for (int tag = 1; tag <= 3; tag++) begin
      expect_stranger_reject($sformatf("case 30 tag %0d", tag), mg_mac_pkg::MAC_RUN,
                             session[1].session + 4'(tag),
                             2'(tag), 1'b0, 1000);
    end

    $display("case 31: a committed half-duplex responder rejects another session in its next turn");
    cfg[0].full_duplex = 1'b0;
    end_and_commit_again("case 31 half duplex", 1_000_000);
    if (session[1].full_duplex) fail("case 31: not a half-duplex session");
    for (int tag = 1; tag <= 3; tag++) begin
      wait_responder_passed("case 31", 20_000);
      expect_stranger_reject($sformatf("case 31 tag %0d", tag), mg_mac_pkg::MAC_RUN,
                             session[1].session + 4'(tag),
                             2'(tag), 1'b0, 20_000);
    end
    cfg[0].full_duplex = 1'b1;

    $display("case 32: a responder waiting at the hailing parameters rejects another session");
    // With the caller held in reset the responder falls back to waiting after silence
    rst_n[0] = 1'b0;
    begin
      automatic longint start = cycle;
      while (state[1] != 4'(mg_mac_pkg::MAC_WAIT) && cycle - start < 200_000) clocks(10);
      if (state[1] != 4'(mg_mac_pkg::MAC_WAIT)) begin
        fail($sformatf("case 32: the responder does not wait, state %0d", state[1]));
      end
    end
    clocks(1000);
    for (int tag = 1; tag <= 3; tag++) begin
      expect_stranger_reject($sformatf("case 32 tag %0d", tag), mg_mac_pkg::MAC_WAIT,
                             session[1].session + 4'(tag),
                             2'(tag), 1'b1, 2000);
    end
    rst_n[0] = 1'b1;
    connect[0] <= 1'b1;
    clocks(1);
    connect[0] <= 1'b0;
    wait_committed("case 32", 1_000_000);

    $display("case 33: a switching responder rejects another session with cause 1");
    // The responder hears no confirm and keeps switching for a long deadline
    cfg[1].switch_deadline_us = 24'd5000;
    drop_confirms = 1'b1;
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    begin
      automatic longint start = cycle;
      while (!(state[1] == 4'(mg_mac_pkg::MAC_SWITCH) && tx_enable[1]) && cycle - start < 400_000)
        clocks(1);
      if (state[1] != 4'(mg_mac_pkg::MAC_SWITCH)) fail("case 33: the responder does not switch");
    end
    for (int tag = 1; tag <= 3; tag++) begin
      expect_stranger_reject($sformatf("case 33 tag %0d", tag), mg_mac_pkg::MAC_SWITCH,
                             session[1].session + 4'(tag),
                             2'(tag), 1'b0, 1000);
    end
    drop_confirms = 1'b0;
    cfg[1].switch_deadline_us = base_cfg(1'b0).switch_deadline_us;
    wait_committed("case 33", 1_000_000);

    $display({"case 34: a reject due while listening does not open the first burst of a new ",
              "session"});
    rst_n[0] = 1'b0;
    clocks(200);
    restart_responder("case 34");
    begin
      automatic int unsigned from = responder_sent.size();
      // The first session of the caller after its reset is 1
      automatic mg_session_t stale = 4'd8;
      automatic mg_session_t fresh;
      automatic int unsigned resets = resets_seen[1];
      automatic longint start;
      automatic bit replied = 1'b0;
      responder_propose(stale, 2'd3, 1'b0);
      clocks(500);
      rst_n[0] = 1'b1;
      connect[0] <= 1'b1;
      clocks(1);
      connect[0] <= 1'b0;
      start = cycle;
      while (resets_seen[1] == resets && cycle - start < 400_000) clocks(10);
      fresh = session[1].session;
      if (resets_seen[1] == resets || fresh == stale) begin
        fail("case 34: the responder took no hail of a new session");
      end
      // Every word up to the turn word of the first burst must be of the new session
      start = cycle;
      while (!replied && cycle - start < 20_000) begin
        clocks(10);
        foreach (responder_sent[i]) begin
          if (i >= from && responder_sent[i].word[31:28] == 4'(CW_TURN)) replied = 1'b1;
        end
      end
      if (!replied) fail("case 34: no turn word after the hail");
      for (int i = from; i < responder_sent.size(); i++) begin
        if (responder_sent[i].word[27:24] != fresh) begin
          fail($sformatf("case 34: word %08h of session %0d in the first burst of session %0d",
                         responder_sent[i].word, responder_sent[i].word[27:24], fresh));
        end
        if (responder_sent[i].word[31:28] == 4'(CW_TURN)) break;
      end
      if (responder_sent.size() <= from || responder_sent[from].word[31:28] != 4'(CW_HAIL_REPLY)
          || !responder_sent[from].word[23]) begin
        fail("case 34: the first burst does not open with a marked hail reply");
      end else begin
        $display("case 34: first burst of session %0d opens with %08h", fresh,
                 responder_sent[from].word);
      end
    end
    wait_committed("case 34", 1_000_000);

    $display("sessions started %0d and %0d, ended %0d and %0d", starts[0], starts[1], ends[0],
             ends[1]);
    if (upset_period != 0) begin
      $display("%0d upsets", upsets);
      if (upsets == 0) fail("no upset was made");
      upset_events_summary();
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Session steps of the caller, and the end the responder hears
  logic        [3:0] state_was     [2];
  mg_phy_cfg_t       tx_phy_was    [2];
  logic              switch_commit;
  logic              switch_revert;

  always @(posedge clk) begin
    state_was  <= state;
    tx_phy_was <= tx_phy;
  end

  // A switch left with other parameters than it switched to, or back towards
  // hailing, is a revert
  assign switch_commit = state_was[0] == mg_mac_pkg::MAC_SWITCH && state[0] == mg_mac_pkg::MAC_RUN
      && tx_phy[0] == tx_phy_was[0];
  assign switch_revert = state_was[0] == mg_mac_pkg::MAC_SWITCH && state[0] != mg_mac_pkg::MAC_SWITCH
      && !switch_commit;

  hail :
  cover property (@(posedge clk) rst_n[0] && state[0] == mg_mac_pkg::MAC_HAIL);
  negotiate :
  cover property (@(posedge clk) rst_n[0] && state[0] == mg_mac_pkg::MAC_SWITCH);
  commit :
  cover property (@(posedge clk) rst_n[0] && switch_commit);
  revert :
  cover property (@(posedge clk) rst_n[0] && switch_revert);
  teardown_host :
  cover property (@(posedge clk) rst_n[0] && session_end[0] && end_cause[0] == END_HOST);
  teardown_watchdog :
  cover property (@(posedge clk) rst_n[0] && session_end[0] && end_cause[0] == END_WATCHDOG);
  teardown_peer :
  cover property (@(posedge clk) rst_n[1] && session_end[1] && end_cause[1] == END_PEER);

endmodule
