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
        .peer_esn0_valid_i  (1'b0),
        .peer_esn0_i        ('0),
        .retx_limit_i       (1'b0),
        .refetch_error_i    (1'b0),
        .tx_evt_i           (tx_evt[side]),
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
        // words go into the control block after the lead-in, 15 a block
        if (leadin_left[side] == 0 && words_in_block[side] < 15 && cw_valid[side]
            && !cw_ready[side]) begin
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

    $display("case 6: no responder, the watchdog ends the hailing");
    enabled[1] = 1'b0;
    cfg[1].enable = 1'b0;
    teardown[0] <= 1'b1;
    clocks(1);
    teardown[0] <= 1'b0;
    begin
      automatic longint start = cycle;
      while (end_cause[0] != END_WATCHDOG && cycle - start < 600_000) clocks(100);
      if (end_cause[0] != END_WATCHDOG) fail("case 6: no watchdog end");
      else $display("case 6: watchdog ended the session at cycle %0d", cycle);
    end

    $display("sessions started %0d and %0d, ended %0d and %0d", starts[0], starts[1], ends[0],
             ends[1]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
