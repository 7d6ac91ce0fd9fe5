// Session unit test, caller and responder back to back

module tb_mg_mac_unit;
  import mg_pkg::*;

  localparam int unsigned TICK_CLOCKS = 4;
  localparam int unsigned BLOCK_CLOCKS = 40;
  localparam int unsigned LEADIN_BLOCKS = 3;
  localparam int unsigned AIR_DELAY = 30;
  localparam longint unsigned WATCHDOG_CLOCKS = 3_000_000;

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
  logic             [     3:0] state          [2];
  logic                        esn0_valid     [2];
  logic             [     7:0] esn0           [2];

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
        .hdr_i              ('0),
        .marker_lock_i      (1'b0),
        .rx_cw_valid_i      (rx_cw_valid[side]),
        .rx_cw_i            (rx_cw[side]),
        .mac_cw_valid_o     (cw_valid[side]),
        .mac_cw_ready_i     (cw_ready[side]),
        .mac_cw_o           (cw[side]),
        .peer_esn0_valid_i  (esn0_valid[side]),
        .peer_esn0_i        (esn0[side]),
        .retx_limit_i       (1'b0),
        .refetch_error_i    (1'b0),
        .tx_evt_i           (tx_evt[side]),
        .tx_taken_i         (tx_taken[side]),
        .tx_taken_ctrl_i    (tx_taken[side]),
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
        .state_o            (state[side])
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
          if (heard_by_peer(side)) hdr_valid[1-side] <= 1'b1;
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
            && !cw_ready[side] && block_clock[side] < BLOCK_CLOCKS - 3) begin
          cw_ready[side] <= 1'b1;
        end
      end
      if (cw_valid[side] && cw_ready[side]) begin
        words_in_block[side]++;
        if (heard_by_peer(side)) air[side].push_back('{word: cw[side], due: cycle + AIR_DELAY});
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

  function automatic void model_report(int unsigned report, mg_mac_cfg_t c);
    int unsigned hold = c.adapt_hold_blocks == 0 ? 1 : c.adapt_hold_blocks;
    if (c.pin_code_rate) begin
      model_rate = c.pinned_code_rate;
    end else if (report < c.adapt_down_esn0) begin
      model_rate = rate_down(model_rate);
      model_run  = 0;
    end else if (report >= c.adapt_up_esn0) begin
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
    model_report(report, cfg[0]);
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

`ifdef MG_MAC_NETLIST

  // The units are synthesized netlists. The generated task forces the output
  // of one flip-flop of a voted copy up to the next clock edge.
  `include "tb_mac_netlist_upsets.svh"

  task automatic upset_one();
    int unsigned index = $urandom_range(NETLIST_UPSETS - 1);
    bit          taken;
    @(negedge clk);
    #0.6ns;
    if (!rst_n[0] || !rst_n[1]) return;
    netlist_upset(index, taken);
    if (!taken)
      fail($sformatf("flip-flop of %s did not take its upset", netlist_upset_name(index)));
    upsets++;
  endtask

`else

  `define TB_MAC_UPSET(side) \
  case (copy) \
    0: g_side[side].dut.u_state.g_copy[0].u_copy.upset_mask[bit_index] = flip; \
    1: g_side[side].dut.u_state.g_copy[1].u_copy.upset_mask[bit_index] = flip; \
    default: g_side[side].dut.u_state.g_copy[2].u_copy.upset_mask[bit_index] = flip; \
  endcase

  function automatic void set_upset(int unsigned side, int unsigned copy, int unsigned bit_index,
                                    bit flip);
    if (side == 0) `TB_MAC_UPSET(0)
    else `TB_MAC_UPSET(1)
  endfunction

  `undef TB_MAC_UPSET

  // Flip one bit of one copy for one clock edge, check that the vote hides
  // it, and that the copy is written back on the next edge
  task automatic upset_one();
    int unsigned side = $urandom_range(1);
    int unsigned copy = $urandom_range(2);
    int unsigned bit_index = $urandom_range($bits(g_side[0].dut.state_q) - 1);
    logic [2:0] copies;
    logic voted;
    @(negedge clk);
    if (!rst_n[0] || !rst_n[1]) return;
    set_upset(side, copy, bit_index, 1'b1);
    @(negedge clk);
    set_upset(side, copy, bit_index, 1'b0);
    if (!rst_n[0] || !rst_n[1]) return;
    for (int index = 0; index < 3; index++) begin
      copies[index] = side == 0 ? g_side[0].dut.u_state.copy_value[index][bit_index]
                                : g_side[1].dut.u_state.copy_value[index][bit_index];
    end
    voted = side == 0 ? g_side[0].dut.state_q[bit_index] : g_side[1].dut.state_q[bit_index];
    if (copies[copy] === copies[(copy+1)%3] || copies[(copy+1)%3] !== copies[(copy+2)%3]
        || voted !== copies[(copy+1)%3]) begin
      fail($sformatf(
           "upset of side %0d bit %0d copy %0d: copies %b, vote %b",
           side,
           bit_index,
           copy,
           copies,
           voted
           ));
    end
    @(negedge clk);
    if (!rst_n[0] || !rst_n[1]) return;
    if (side == 0 ? g_side[0].dut.u_state.mismatch_o : g_side[1].dut.u_state.mismatch_o) begin
      fail($sformatf("side %0d copy %0d not written back after its upset", side, copy));
    end
    upsets++;
  endtask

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
    if (airtime[0] != 24'(2 * mg_mac_pkg::AIRTIME_QPSK)) begin
      fail($sformatf(
           "case 1: airtime terms %0d, expected %0d", airtime[0], 2 * mg_mac_pkg::AIRTIME_QPSK));
    end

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
    // holds of 1 and 0 step at every report, longer holds count on
    cfg[0].adapt_hold_blocks = 4'd1;
    reports(80, 2, "case 6 hold 1");
    cfg[0].adapt_hold_blocks = 4'd0;
    reports(0, 2, "case 6 hold 0 fall");
    reports(80, 2, "case 6 hold 0");
    cfg[0].adapt_hold_blocks = 4'd15;
    reports(0, 3, "case 6 hold 15 fall");
    reports(90, 14, "case 6 hold 15 run");
    reports(90, 1, "case 6 hold 15 step");
    // a pinned rate follows the register at each report
    cfg[0].pin_code_rate = 1'b1;
    cfg[0].pinned_code_rate = RATE_4_5;
    reports(0, 2, "case 6 pinned");
    cfg[0].pin_code_rate = 1'b0;
    // random reports and holds
    for (int i = 0; i < 300; i++) begin
      if (i % 50 == 0) cfg[0].adapt_hold_blocks = 4'($urandom_range(6));
      report_esn0($urandom_range(40, 72), "case 6 random");
    end
    cfg[0].adapt_hold_blocks = 4'd4;
    // every commit starts again at 1/2
    reports(64, 4, "case 6 before the new session");
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    clocks(200);
    wait_committed("case 6 new session", 400_000);
    if (session[0].tx_code_rate != RATE_1_2)
      fail("case 6: a new session did not start at rate 1/2");
    $display("case 6: %0d code rates checked against the model", rate_checks);

    $display("case 7: no responder, the watchdog ends the hailing");
    enabled[1] = 1'b0;
    cfg[1].enable = 1'b0;
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    begin
      automatic longint start = cycle;
      while (end_cause[0] != END_WATCHDOG && cycle - start < 600_000) clocks(100);
      if (end_cause[0] != END_WATCHDOG) fail("case 7: no watchdog end");
      else $display("case 7: watchdog ended the session at cycle %0d", cycle);
    end

    $display("sessions started %0d and %0d, ended %0d and %0d", starts[0], starts[1], ends[0],
             ends[1]);
    if (upset_period != 0) begin
      $display("%0d upsets", upsets);
      if (upsets == 0) fail("no upset was made");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
