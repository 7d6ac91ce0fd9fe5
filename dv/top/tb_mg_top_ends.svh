// Rejects and session ends on air

// ---------------------------------------------------------------------------
// Step 0 refused: the caller's part 0 of every step 0 proposal is rewritten
// on its way to mg_cs so that the responder's build cannot convert its rate
// divisor, and the responder must reject it with cause 2
// ---------------------------------------------------------------------------

localparam bit REFUSED_SMALL_BIT = !IS_SMALL;
logic [7:0] step0_div;
logic [1:0] step0_mod;
int unsigned rewritten_words;

always @(posedge clk) begin
  if (started && rst_n[0] === 1'b1 && g_modem[0].u_modem.mac_cw_valid === 1'b1
      && g_modem[0].u_modem.mac_cw_ready === 1'b1 && g_modem[0].u_modem.mac_cw[31:28] == mg_pkg::CW_PROPOSAL
      && g_modem[0].u_modem.mac_cw[21:19] == 3'd0 && g_modem[0].u_modem.mac_cw[15:8] == step0_div
      && g_modem[0].u_modem.mac_cw[7:6] == step0_mod) begin
    rewritten_words++;
  end
end

task automatic refuse_step0_test();
  int unsigned frames = arg("frames", 4);
  longint unsigned connect_at, committed_at, limit;
  int unsigned rejects = 0;
  int unsigned proposals = 0;
  int unsigned checked_b = 0;
  int unsigned checked_a = 0;
  int last_tag = -1;
  logic [31:0] value;
  modem_setup();
  for (int m = 0; m < 2; m++) begin
    setup[m].pin_params = 1'b0;
    setup[m].adapt[31:24] = 8'd0;
  end
  step0_div = 8'(session_div);
  step0_mod = 2'(arg("mod", MOD_QPSK));
  force g_modem[0].u_modem.u_cs.mac_cw_i = (g_modem[0].u_modem.mac_cw[31:28] == mg_pkg::CW_PROPOSAL
      && g_modem[0].u_modem.mac_cw[21:19] == 3'd0 && g_modem[0].u_modem.mac_cw[15:8] == step0_div
      && g_modem[0].u_modem.mac_cw[7:6] == step0_mod)
      ? {g_modem[0].u_modem.mac_cw[31:3], REFUSED_SMALL_BIT, g_modem[0].u_modem.mac_cw[1:0]}
      : g_modem[0].u_modem.mac_cw;
  progress($sformatf("part 0 of every step 0 proposal (R %0d, modulation %0d) leaves A with bit 2 %0d",
                     step0_div, step0_mod, REFUSED_SMALL_BIT));

  // Connect both and follow the proposals and answers on air
  limit = arg("session_limit", 3_000_000);
  reset_both($urandom_range(40, 5));
  fork
    host[0].start();
    host[1].start();
  join
  start_hosts();
  connect_at = cycle;
  while (!(host[0].session_ups >= 1 && host[1].session_ups >= 1 && (host[0].status & STATUS_COMMITTED)
           && (host[1].status & STATUS_COMMITTED))) begin
    @(posedge clk);

    // Proposals of A in the order they left, with their part 0
    while (checked_a < air_bursts[0].size()) begin
      air_burst burst = air_bursts[0][checked_a];
      foreach (burst.blocks[b]) begin
        air_block block = burst.blocks[b];
        foreach (block.words[w]) begin
          automatic logic [31:0] word = block.words[w];
          if (word[31:28] == mg_pkg::CW_PROPOSAL && word[21:19] == 3'd0) begin
            proposals++;
            last_tag = word[23:22];
            progress($sformatf("A proposal %08h: tag %0d, R %0d, modulation %0d, bit 2 %0d", word, word[23:22],
                               word[15:8], word[7:6], word[2]));
            if (word[15:8] == step0_div && word[7:6] == step0_mod && word[2] != REFUSED_SMALL_BIT) begin
              fail("a step 0 proposal went on air without the rewritten bit 2");
            end
          end
        end
      end
      checked_a++;
    end

    // Each reject of B carries the tag of the proposal it answers
    while (checked_b < air_bursts[1].size()) begin
      air_burst burst = air_bursts[1][checked_b];
      foreach (burst.blocks[b]) begin
        air_block block = burst.blocks[b];
        foreach (block.words[w]) begin
          automatic logic [31:0] word = block.words[w];
          if (word[31:28] == mg_pkg::CW_ACCEPT && !word[23]) begin
            automatic logic [31:0] expected = reject_word(word[27:24], last_tag < 0 ? 0 : last_tag, 2);
            rejects++;
            if (word != expected) begin
              fail($sformatf("B rejects with %08h, expected %08h (tag %0d of the proposal, cause 2)", word,
                             expected, last_tag));
              fail("the caller cannot act on a reject without its tag, so the test stops here");
              $fatal(1, "%0d errors", errors);
            end
            progress($sformatf("B rejects with %08h, the tag of the proposal", word));
          end
        end
      end
      checked_b++;
    end
    if (cycle - connect_at > limit) stall($sformatf("no session within %0d clocks of connect", limit));
  end
  committed_at = cycle;
  board.last_progress = cycle;
  progress($sformatf("session committed %0.1f us after connect, %0d proposals and %0d rejects on air",
                     to_us(committed_at - connect_at), proposals, rejects));
  if (rewritten_words == 0) fail("no step 0 proposal was rewritten");
  if (rejects == 0) fail("the responder never rejected step 0");

  // Step 1 of the proposal steps: BPSK both ways, R doubled
  for (int m = 0; m < 2; m++) begin
    regs[m].rd(PHY_IN_USE, value);
    if (phy_in_use_tx_rate_div(value) != 2 * session_div || phy_in_use_tx_mod(value) != MOD_BPSK
        || phy_in_use_rx_rate_div(value) != 2 * session_div || phy_in_use_rx_mod(value) != MOD_BPSK
        || !(value & PHY_IN_USE_COMMITTED)) begin
      fail($sformatf("%s: PHY_IN_USE 0x%08h, expected step 1 (BPSK, R %0d both ways, committed)", modem_name[m],
                     value, 2 * session_div));
    end
  end

  // SEQ traffic both ways within the stated bound
  traffic = 1'b1;
  queue_traffic(frames, 0);
  wait_idle(arg("phase_limit", 8_000_000));
  progress($sformatf("%0d SEQ frames each way delivered at step 1", frames));
  release g_modem[0].u_modem.u_cs.mac_cw_i;
  modem_finish(1'b0);
endtask

// ---------------------------------------------------------------------------
// Teardown in mid-frame, then the next session
// ---------------------------------------------------------------------------

task automatic teardown_mid_frame_test();
  int unsigned ender = arg("ender", 0);
  int unsigned other = 1 - ender;
  longint unsigned recovery;
  longint unsigned queued, ending, limit;
  int unsigned session;
  int unsigned ends_before;
  mg_top_frame frame;
  air_burst first;
  air_burst earlier;
  modem_setup();
  recovery = longint'(setup[0].recovery_us) * CLOCKS_PER_US;
  setup[0].auto_rehail = 1'b1;
  for (int m = 0; m < 2; m++) setup[m].resend_unconfirmed = 1'b0;
  lengths.min_length = arg("min_len", 900);
  lengths.max_length = arg("max_len", 2000);
  progress($sformatf("bringing up a session, %s will tear it down in mid-frame", modem_name[ender]));
  bring_up();
  check_hail_burst(0, air_bursts[0][0], 1, "first");
  session = status_session(host[0].status);

  // One SEQ frame from the ending side; tear down once its start block has left
  traffic = 1'b1;
  frame = new(1'b0, ender, lengths.pick());
  host[ender].queue_seq(frame);
  host[ender].kick = 1'b1;
  queued = cycle;
  limit = arg("frame_limit", 2_000_000);
  ends_before = end_at[ender].size();
  begin
    bit left = 1'b0;
    while (!left) begin
      @(posedge clk);
      if (cycle - queued > limit) stall("the frame never started on air");
      if (air_now[ender] != null) begin
        foreach (air_now[ender].blocks[b]) begin
          if (air_now[ender].blocks[b].kind == AIR_START && air_now[ender].blocks[b].done >= queued
              && air_now[ender].blocks[b].frame_len == int'(frame.payload.size())) left = 1'b1;
        end
      end
    end
  end
  regs[ender].wr(CMD, CMD_TEARDOWN);
  progress($sformatf("%s: teardown written after the start block of a %0d-byte SEQ frame left", modem_name[ender],
                     frame.payload.size()));
  wait_end(ender, ends_before + 1, 400_000, "the teardown did not end the session");
  ending = end_at[ender][ends_before];
  if (end_cause_at[ender][ends_before] != END_HOST) begin
    fail($sformatf("%s ended with cause %0d, expected 1", modem_name[ender], end_cause_at[ender][ends_before]));
  end

  // The next session's first burst of the ending side: the hail of the caller,
  // or the responder's hail reply
  limit = arg("rehail_limit", 6_000_000);
  if (ender == 0) begin
    wait_burst_with_word(0, hail_word(session + 1, setup[0].peer_addr), ending, limit,
                         "the caller did not hail again");
  end else begin
    longint unsigned start = cycle;
    while (burst_from(1, ending) == null) begin
      @(posedge clk);
      if (cycle - start > limit) stall("the responder did not answer the next session's hail");
    end
  end
  first = burst_from(ender, ending);
  progress($sformatf("%s: first burst after the end is burst %0d, %0.1f us after it", modem_name[ender], first.index,
                     to_us(first.on - ending)));
  void'(old_blocks(ender, first, session, 0, 1'b0, "the next session's first"));
  begin
    bit new_word = 1'b0;
    foreach (first.blocks[b]) begin
      air_block block = first.blocks[b];
      foreach (block.words[w]) begin
        if (names_session(block.words[w], session + 1)
            && block.words[w][31:28] inside {mg_pkg::CW_HAIL, mg_pkg::CW_HAIL_REPLY}) new_word = 1'b1;
      end
    end
    if (!new_word) fail($sformatf("%s: burst %0d carries no hail or hail reply of session %0d", modem_name[ender],
                                  first.index, session + 1));
  end
  earlier = burst_before(ender, first);
  if (ender == 0) begin
    if (earlier == null || first.on - earlier.off + CLOCKS_PER_US < recovery) begin
      fail($sformatf("A: %0.1f us with tx_on_o low before the next session's first burst, recovery time %0d us",
                     earlier == null ? 0.0 : to_us(first.on - earlier.off), setup[0].recovery_us));
    end else begin
      progress($sformatf("A: %0.1f us with tx_on_o low before the next session's first burst", to_us(first.on - earlier.off)));
    end
    check_hail_burst(0, first, session + 1, "the next session's first");
  end

  // The torn-down frame completes, and nothing is left open
  begin
    longint unsigned start = cycle;
    while (frame.status == -1) begin
      @(posedge clk);
      if (cycle - start > 2_000_000) stall("the torn-down frame never completed");
    end
  end
  progress($sformatf("the torn-down frame completed with status %0d", frame.status));
  traffic = 1'b0;
  finish_test();
endtask

// ---------------------------------------------------------------------------
// A hailing caller ended by the watchdog with nobody answering
// ---------------------------------------------------------------------------

task automatic hail_end_test();
  int unsigned count = arg("ends", 4);
  int unsigned leadin_symbols = arg("hail_leadin", 300);
  longint unsigned recovery;
  longint unsigned watchdog_us[$];
  longint unsigned limit;
  modem_setup();
  setup[0].hail_phy = phy(hail_div, MOD_QPSK, 1);
  setup[0].full_duplex = 1'b0;
  setup[0].auto_rehail = 1'b1;
  setup[0].tx0 = {setup[0].tx0[31:16], 16'(leadin_symbols)};
  recovery = longint'(setup[0].recovery_us) * CLOCKS_PER_US;
  watchdog_us.push_back(setup[0].watchdog_us);
  reset_both($urandom_range(40, 5));
  host[0].start();
  fork
    host[0].run();
  join_none
  progress($sformatf("A hails at QPSK, R %0d, lead-in %0d symbols, B off; watchdog %0d us, recovery %0d us", hail_div,
                     leadin_symbols, setup[0].watchdog_us, setup[0].recovery_us));

  for (int k = 0; k < count; k++) begin
    limit = watchdog_us[k] * CLOCKS_PER_US + 4 * recovery + 1_000_000;
    wait_end(0, k + 1, limit, $sformatf("hailing of session %0d did not end", k + 1));

    // After the first end, place the later ends across a hail burst, from
    // the period and length of the bursts seen in session 1
    if (k == 0) begin
      longint unsigned hailing = first_after(mac_enter[0][2], 0);
      air_burst one;
      air_burst two;
      longint unsigned offset, period, length;
      if (air_bursts[0].size() < 2 || air_bursts[0][1].on > end_at[0][0]) begin
        fail("fewer than two hail bursts in session 1, the first watchdog is too short");
        break;
      end
      one = air_bursts[0][0];
      two = air_bursts[0][1];
      check_hail_burst(0, one, 1, "first");
      offset = one.on - hailing;
      period = two.on - one.on;
      length = one.off - one.on;
      progress($sformatf("hail bursts of %0.1f us every %0.1f us, the first %0.1f us after hailing began",
                         to_us(length), to_us(period), to_us(offset)));
      for (int j = 1; j < count; j++) begin
        longint unsigned at = offset + period + (length + 20 * CLOCKS_PER_US) * (j - 1) / (count - 1);
        watchdog_us.push_back(at / CLOCKS_PER_US);
      end
    end
    if (k + 1 < count) begin
      regs[0].wr(CFG_WATCHDOG, 32'(watchdog_us[k + 1]));
      progress($sformatf("watchdog of the next session %0d us", watchdog_us[k + 1]));
    end
  end

  // The hail of the session after the last end
  wait_burst_with_word(0, hail_word(end_session_at[0][count - 1] + 1, setup[0].peer_addr), end_at[0][count - 1],
                       4 * recovery + 1_000_000, "the caller did not hail after the last end");

  for (int k = 0; k < count; k++) begin
    longint unsigned ending = end_at[0][k];
    int unsigned session = end_session_at[0][k];
    air_burst hail = burst_with_word(0, hail_word(session + 1, setup[0].peer_addr), ending);
    air_burst earlier;
    air_burst teardown_burst = burst_with_word(0, teardown_word(session, END_WATCHDOG), ending);
    string place = "in silence";
    if (hail == null) begin
      fail($sformatf("no hail of session %0d on air after the end of session %0d", session + 1, session));
      continue;
    end
    earlier = burst_before(0, hail);
    foreach (air_bursts[0][i]) begin
      if (air_bursts[0][i].on <= ending && air_bursts[0][i].off > ending) begin
        place = $sformatf("%0.1f us into burst %0d of %0.1f us", to_us(ending - air_bursts[0][i].on),
                          air_bursts[0][i].index, to_us(air_bursts[0][i].off - air_bursts[0][i].on));
      end
    end
    progress($sformatf("session %0d ended by the watchdog (%0d us) %s, cause %0d", session, watchdog_us[k], place,
                       end_cause_at[0][k]));
    if (end_cause_at[0][k] != END_WATCHDOG) fail($sformatf("session %0d ended with cause %0d, expected 3", session,
                                                           end_cause_at[0][k]));
    if (teardown_burst == null || teardown_burst.index > hail.index) begin
      fail($sformatf("the teardown word %08h of session %0d was not on air before the next hail",
                     teardown_word(session, END_WATCHDOG), session));
    end

    // No word of the ended session after its end but the teardown, and none at all in the hail burst
    for (int i = 0; i < air_bursts[0].size() && air_bursts[0][i].index < hail.index; i++) begin
      if (air_bursts[0][i].off > ending) void'(old_blocks(0, air_bursts[0][i], session, ending, 1'b1, "ending"));
    end
    void'(old_blocks(0, hail, session, 0, 1'b0, "the next session's first hail"));
    check_hail_burst(0, hail, session + 1, "the next session's first hail");
    if (earlier == null || hail.on - earlier.off + CLOCKS_PER_US < recovery) begin
      fail($sformatf("A: %0.1f us with tx_on_o low between the last burst of session %0d and the first hail of session %0d, recovery time %0d us",
                     earlier == null ? 0.0 : to_us(hail.on - earlier.off), session, session + 1, setup[0].recovery_us));
    end else begin
      progress($sformatf("A: %0.1f us with tx_on_o low before the first hail of session %0d", to_us(hail.on - earlier.off),
                         session + 1));
    end
  end
  if (air_bursts[1].size() != 0) fail("B transmitted while off");
  host[0].halt();
  finish_test();
endtask

task automatic ends_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "refuse_step0": refuse_step0_test();
    "teardown_mid_frame": teardown_mid_frame_test();
    "hail_end": hail_end_test();
    default: found = 1'b0;
  endcase
endtask
