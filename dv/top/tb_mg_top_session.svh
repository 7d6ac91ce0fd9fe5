// Session bring-up tests

// Events inside each modem, by clock
longint unsigned mac_enter[2][16][$];
longint unsigned rx_restarts[2][$];
longint unsigned tx_restarts[2][$];
longint unsigned marker_rises[2][$];
longint unsigned lock_losses[2][$];

logic [3:0] mac_state_now[2];
logic rx_restart_now[2];
logic tx_restart_now[2];
logic marker_lock_now[2];
logic trk_loss_now[2];
logic [3:0] mac_state_was[2] = '{4'hF, 4'hF};
logic marker_lock_was[2] = '{1'b0, 1'b0};

// The unit states and pulses are read inside each modem because they have no port
always_comb begin
  mac_state_now[0] = g_modem[0].u_modem.mac_state;
  mac_state_now[1] = g_modem[1].u_modem.mac_state;
  rx_restart_now[0] = g_modem[0].u_modem.rx_restart;
  rx_restart_now[1] = g_modem[1].u_modem.rx_restart;
  tx_restart_now[0] = g_modem[0].u_modem.tx_restart;
  tx_restart_now[1] = g_modem[1].u_modem.tx_restart;
  marker_lock_now[0] = g_modem[0].u_modem.marker_lock;
  marker_lock_now[1] = g_modem[1].u_modem.marker_lock;
  trk_loss_now[0] = g_modem[0].u_modem.trk_loss;
  trk_loss_now[1] = g_modem[1].u_modem.trk_loss;
end

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (rst_n[m] !== 1'b1) begin
      mac_state_was[m] = 4'hF;
      marker_lock_was[m] = 1'b0;
      continue;
    end
    if (mac_state_now[m] !== mac_state_was[m]) mac_enter[m][mac_state_now[m]].push_back(cycle);
    if (rx_restart_now[m] === 1'b1) rx_restarts[m].push_back(cycle);
    if (tx_restart_now[m] === 1'b1) tx_restarts[m].push_back(cycle);
    if (marker_lock_now[m] === 1'b1 && !marker_lock_was[m]) marker_rises[m].push_back(cycle);
    if (trk_loss_now[m] === 1'b1) lock_losses[m].push_back(cycle);
    mac_state_was[m] = mac_state_now[m];
    marker_lock_was[m] = marker_lock_now[m] === 1'b1;
  end
end

// Session steps and end causes, sampled at each state change and each session end.
// A switch left with other parameters than it switched to, or back towards
// hailing, is a revert, because a reverted renegotiation returns to Run. Both
// directions are compared, because a renegotiation can leave a side's
// transmit parameters as they were.
int unsigned cover_mac_entered;
int unsigned cover_switch_exit;
int unsigned cover_session_end;
mg_pkg::mg_phy_cfg_t switch_phy[2];
mg_pkg::mg_phy_cfg_t switch_rx_phy[2];
mg_pkg::mg_phy_cfg_t tx_phy_now[2];
mg_pkg::mg_phy_cfg_t rx_phy_now[2];
logic session_end_now[2];
mg_pkg::mg_end_cause_e end_cause_now[2];
logic [3:0] cover_state_was[2] = '{4'hF, 4'hF};

localparam int unsigned SWITCH_COMMIT = 1;
localparam int unsigned SWITCH_REVERT = 2;

// Switches each modem has left by a revert
int unsigned switch_reverts[2];

covergroup session_cover;
  hail: coverpoint cover_mac_entered {bins hail = {mg_mac_pkg::MAC_HAIL};}
  negotiate: coverpoint cover_mac_entered {bins switch = {mg_mac_pkg::MAC_SWITCH};}
  commit: coverpoint cover_switch_exit {bins commit = {SWITCH_COMMIT};}
  revert: coverpoint cover_switch_exit {bins revert = {SWITCH_REVERT};}
  end_host: coverpoint cover_session_end {bins host = {mg_pkg::END_HOST};}
  end_retx_limit: coverpoint cover_session_end {bins retx_limit = {mg_pkg::END_RETX_LIMIT};}
  end_watchdog: coverpoint cover_session_end {bins watchdog = {mg_pkg::END_WATCHDOG};}
  end_refetch: coverpoint cover_session_end {bins refetch_error = {mg_pkg::END_REFETCH_ERR};}
  end_peer: coverpoint cover_session_end {bins peer = {mg_pkg::END_PEER};}
  end_new_session: coverpoint cover_session_end {bins new_session = {mg_pkg::END_NEW_SESSION};}
endgroup

session_cover mac_cover = new();

// SEQ delivery after a loss of lock and a reacquisition
bit cover_recovered;
covergroup recovery_cover;
  resumed: coverpoint cover_recovered {bins resumed = {1'b1};}
endgroup

recovery_cover lock_recovery_cover = new();

always_comb begin
  tx_phy_now[0] = g_modem[0].u_modem.tx_phy;
  tx_phy_now[1] = g_modem[1].u_modem.tx_phy;
  rx_phy_now[0] = g_modem[0].u_modem.rx_phy;
  rx_phy_now[1] = g_modem[1].u_modem.rx_phy;
  session_end_now[0] = g_modem[0].u_modem.session_end;
  session_end_now[1] = g_modem[1].u_modem.session_end;
  end_cause_now[0] = g_modem[0].u_modem.end_cause;
  end_cause_now[1] = g_modem[1].u_modem.end_cause;
end

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (rst_n[m] !== 1'b1) begin
      cover_state_was[m] = 4'hF;
      continue;
    end

    // Sample each state entered, and how a switch was left
    if (mac_state_now[m] !== cover_state_was[m] && !$isunknown(mac_state_now[m])) begin
      cover_mac_entered = mac_state_now[m];
      cover_switch_exit = 0;
      if (mac_state_now[m] == mg_mac_pkg::MAC_SWITCH) begin
        switch_phy[m] = tx_phy_now[m];
        switch_rx_phy[m] = rx_phy_now[m];
      end
      if (cover_state_was[m] == mg_mac_pkg::MAC_SWITCH) begin
        if (mac_state_now[m] == mg_mac_pkg::MAC_RUN && tx_phy_now[m] == switch_phy[m]
            && rx_phy_now[m] == switch_rx_phy[m]) begin
          cover_switch_exit = SWITCH_COMMIT;
        end else if (mac_state_now[m] inside {mg_mac_pkg::MAC_RUN, mg_mac_pkg::MAC_PROPOSE, mg_mac_pkg::MAC_WAIT}) begin
          cover_switch_exit = SWITCH_REVERT;
          switch_reverts[m]++;
        end
      end
      cover_session_end = 0;
      mac_cover.sample();
    end
    cover_state_was[m] = mac_state_now[m];

    // Sample the cause of each session end
    if (session_end_now[m] === 1'b1) begin
      cover_mac_entered = mg_mac_pkg::MAC_OFF;
      cover_switch_exit = 0;
      cover_session_end = end_cause_now[m];
      mac_cover.sample();
    end
  end
end

// Under Verilator the bins go to its coverage file, because it has no
// coverage methods on a coverpoint
`ifndef VERILATOR
// Print the session cover points for the coverage report
final begin
  $display("cover point session_cover.hail %0.1f", mac_cover.hail.get_inst_coverage());
  $display("cover point session_cover.negotiate %0.1f", mac_cover.negotiate.get_inst_coverage());
  $display("cover point session_cover.commit %0.1f", mac_cover.commit.get_inst_coverage());
  $display("cover point session_cover.revert %0.1f", mac_cover.revert.get_inst_coverage());
  $display("cover point session_cover.end_host %0.1f", mac_cover.end_host.get_inst_coverage());
  $display("cover point session_cover.end_retx_limit %0.1f", mac_cover.end_retx_limit.get_inst_coverage());
  $display("cover point session_cover.end_watchdog %0.1f", mac_cover.end_watchdog.get_inst_coverage());
  $display("cover point session_cover.end_refetch %0.1f", mac_cover.end_refetch.get_inst_coverage());
  $display("cover point session_cover.end_peer %0.1f", mac_cover.end_peer.get_inst_coverage());
  $display("cover point session_cover.end_new_session %0.1f", mac_cover.end_new_session.get_inst_coverage());
  $display("cover point recovery_cover.resumed %0.1f", lock_recovery_cover.resumed.get_inst_coverage());
end
`endif

// Control words of the session unit, readable headers, frames for another
// address and go-back events, printed with +trace_words=1. PLCWs are left out.
bit trace_words;
logic mac_word_now[2];
logic [31:0] mac_word_value[2];
logic heard_word_now[2];
logic [31:0] heard_word_value[2];
logic header_now[2];
logic other_address_now[2];
mg_pkg::mg_arq_evt_t link_events_now[2];
logic retx_limit_now[2];
int unsigned headers_since_word[2] = '{0, 0};
logic [3:0] trace_state_was[2] = '{4'hF, 4'hF};

initial trace_words = $test$plusargs("trace_words=1");

always_comb begin
  mac_word_now[0] = g_modem[0].u_modem.mac_cw_valid && g_modem[0].u_modem.mac_cw_ready;
  mac_word_now[1] = g_modem[1].u_modem.mac_cw_valid && g_modem[1].u_modem.mac_cw_ready;
  mac_word_value[0] = g_modem[0].u_modem.mac_cw;
  mac_word_value[1] = g_modem[1].u_modem.mac_cw;
  heard_word_now[0] = g_modem[0].u_modem.rx_cw_valid;
  heard_word_now[1] = g_modem[1].u_modem.rx_cw_valid;
  heard_word_value[0] = g_modem[0].u_modem.rx_cw;
  heard_word_value[1] = g_modem[1].u_modem.rx_cw;
  header_now[0] = g_modem[0].u_modem.hdr_valid;
  header_now[1] = g_modem[1].u_modem.hdr_valid;
  other_address_now[0] = g_modem[0].u_modem.cs_evt.rx_addr_mismatch;
  other_address_now[1] = g_modem[1].u_modem.cs_evt.rx_addr_mismatch;
  link_events_now[0] = g_modem[0].u_modem.arq_evt;
  link_events_now[1] = g_modem[1].u_modem.arq_evt;
  retx_limit_now[0] = g_modem[0].u_modem.retx_limit;
  retx_limit_now[1] = g_modem[1].u_modem.retx_limit;
end

always @(posedge clk) begin
  if (trace_words) begin
    for (int m = 0; m < 2; m++) begin
      if (rst_n[m] !== 1'b1) continue;
      if (mac_state_now[m] !== trace_state_was[m]) note($sformatf("%s enters state %0d", modem_name[m], mac_state_now[m]));
      trace_state_was[m] = mac_state_now[m];
      if (header_now[m] === 1'b1) headers_since_word[m]++;
      if (other_address_now[m] === 1'b1) note($sformatf("%s drops a frame addressed to another modem", modem_name[m]));
      if (link_events_now[m].timeout === 1'b1) note($sformatf("%s sender timeout", modem_name[m]));
      if (link_events_now[m].go_back === 1'b1) note($sformatf("%s goes back", modem_name[m]));
      if (link_events_now[m].seq_retx === 1'b1) note($sformatf("%s sends a SEQ frame again", modem_name[m]));
      if (retx_limit_now[m] === 1'b1) note($sformatf("%s reaches its retransmission limit", modem_name[m]));
      if (mac_word_now[m] === 1'b1) note($sformatf("%s queues word 0x%08h", modem_name[m], mac_word_value[m]));
      if (heard_word_now[m] === 1'b1 && heard_word_value[m][31:28] != mg_pkg::CW_PLCW) begin
        note($sformatf("%s hears word 0x%08h, %0d headers since the last", modem_name[m], heard_word_value[m],
                       headers_since_word[m]));
        headers_since_word[m] = 0;
      end
    end
  end
end

// First entry at or after a clock, or 0
function automatic longint unsigned first_after(longint unsigned events[$], longint unsigned from);
  foreach (events[i]) if (events[i] >= from) return events[i];
  return 0;
endfunction

// Last entry before a clock, or 0
function automatic longint unsigned last_before(longint unsigned events[$], longint unsigned limit);
  longint unsigned found = 0;
  foreach (events[i]) if (events[i] < limit) found = events[i];
  return found;
endfunction

function automatic int unsigned count_between(longint unsigned events[$], longint unsigned from,
                                              longint unsigned limit);
  int unsigned count = 0;
  foreach (events[i]) if (events[i] >= from && events[i] < limit) count++;
  return count;
endfunction

function automatic real to_us(longint unsigned clocks);
  return real'(clocks) / real'(CLOCKS_PER_US);
endfunction

// The caller hears the responder's accept on the hailing parameters. The
// responder switches when its accept block has left and stays silent until it
// hears the caller's lead-in on the new parameters, so each side's receiver
// restarts on silence and detects the other's lead-in. Both commit at the
// first switch.
task automatic accept_heard_test();
  longint unsigned caller_switch, responder_switch, responder_burst, commit;
  modem_setup();
  progress("bringing up a session");
  bring_up();
  progress("session committed on both sides");

  if (mac_enter[0][6].size() != 1 || mac_enter[1][6].size() != 1) begin
    fail($sformatf("switches before commit: caller %0d, responder %0d, expected one each",
                   mac_enter[0][6].size(), mac_enter[1][6].size()));
    modem_finish(1'b0);
    return;
  end
  caller_switch = mac_enter[0][6][0];
  responder_switch = mac_enter[1][6][0];
  commit = first_after(mac_enter[1][7], responder_switch);
  responder_burst = first_after(burst_on[1], responder_switch);

  if (caller_switch <= responder_switch) begin
    fail($sformatf("the caller switched %0d clocks before the responder's accept had left",
                   responder_switch - caller_switch));
  end
  if (count_between(rx_restarts[0], caller_switch, caller_switch + 4) != 1
      || count_between(rx_restarts[1], responder_switch, responder_switch + 4) != 1) begin
    fail("a receiver did not restart at its switch");
  end
  if (responder_burst == 0 || count_between(burst_off[1], responder_switch, responder_burst) != 1) begin
    fail("the responder's transmitter did not stop between its accept and its new lead-in");
  end
  if (responder_burst == 0 || responder_burst <= caller_switch || commit == 0 || responder_burst > commit) begin
    fail("the responder did not start its lead-in between the caller's switch and its commit");
  end else if (first_after(marker_rises[0], responder_burst) == 0) begin
    fail("the caller never had marker lock on the responder's new lead-in");
  end
  progress($sformatf("caller switched %0.1f us after the responder, responder transmitted again %0.1f us after that",
                     to_us(caller_switch - responder_switch),
                     responder_burst > caller_switch ? to_us(responder_burst - caller_switch) : 0.0));
  if (mac_enter[0][8].size() + mac_enter[1][8].size() != 0) fail("a session ended during bring-up");

  // Acquisition time of every burst at the hailing parameters, for the lead-in
  begin
    real worst = 0.0;
    for (int m = 0; m < 2; m++) begin
      int unsigned p = 1 - m;
      for (int i = 0; i < burst_on[p].size(); i++) begin
        longint unsigned on = burst_on[p][i];
        longint unsigned off = i < burst_off[p].size() ? burst_off[p][i] : cycle;
        longint unsigned lock = first_after(marker_rises[m], on);
        real symbols;
        if (on >= caller_switch) continue;
        if (lock == 0 || lock >= off) begin
          progress($sformatf("%s had no marker lock in burst %0d of %s", modem_name[m], i + 1,
                             modem_name[p]));
          continue;
        end
        symbols = real'(lock - on) / hail_clocks_per_symbol;
        if (symbols > worst) worst = symbols;
        progress($sformatf("%s had marker lock %0.0f symbols into burst %0d of %s", modem_name[m],
                           symbols, i + 1, modem_name[p]));
      end
    end
    progress($sformatf("longest acquisition at the hailing parameters: %0.0f symbols, lead-in %0d symbols",
                       worst, leadin));
  end
  modem_finish(1'b0);
endtask

// After connect, and after the end of a session, the caller keeps its
// transmitter off for one recovery time before it hails
task automatic quiet_before_hail_test();
  longint unsigned quiet_start, hail_start, ending, rehail;
  longint unsigned silent_clocks;
  modem_setup();
  setup[0].auto_rehail = 1'b1;
  silent_clocks = longint'(setup[0].recovery_us) * CLOCKS_PER_US;
  progress("connecting both modems");
  bring_up();
  progress("session committed on both sides");

  quiet_start = first_after(mac_enter[0][1], 0);
  hail_start = first_after(mac_enter[0][2], 0);
  if (quiet_start == 0 || hail_start == 0) begin
    fail("the caller never entered its silent time or never hailed");
  end else begin
    if (hail_start - quiet_start + CLOCKS_PER_US < silent_clocks) begin
      fail($sformatf("the caller hailed %0.1f us after connect, recovery time %0d us",
                     to_us(hail_start - quiet_start), setup[0].recovery_us));
    end
    if (burst_on[0].size() == 0 || burst_on[0][0] < hail_start) begin
      fail("the caller transmitted during its silent time after connect");
    end
    progress($sformatf("first hail %0.1f us after connect, first burst %0.1f us after connect",
                       to_us(hail_start - quiet_start),
                       burst_on[0].size() > 0 ? to_us(burst_on[0][0] - quiet_start) : 0.0));
  end
  if (burst_on[1].size() > 0 && burst_on[1][0] < first_after(mac_enter[1][5], 0)) begin
    fail("the responder transmitted before it heard a hail");
  end

  // End the session from the caller; it hails again on its own
  regs[0].wr(CMD, CMD_TEARDOWN);
  progress("caller teardown");
  begin
    longint unsigned start = cycle;
    while (first_after(mac_enter[0][2], hail_start + 1) == 0) begin
      @(posedge clk);
      if (cycle - start > 4 * silent_clocks + 400_000) stall("the caller did not hail again");
    end
  end
  ending = first_after(mac_enter[0][8], hail_start);
  quiet_start = first_after(mac_enter[0][1], ending);
  rehail = first_after(mac_enter[0][2], hail_start + 1);
  if (quiet_start == 0 || rehail - quiet_start + CLOCKS_PER_US < silent_clocks) begin
    fail("the caller hailed again without a silent recovery time");
  end
  for (int i = 0; i < burst_on[0].size(); i++) begin
    if (burst_on[0][i] >= quiet_start && burst_on[0][i] < rehail) begin
      fail($sformatf("the caller started a burst %0.1f us into its silent time",
                     to_us(burst_on[0][i] - quiet_start)));
    end
  end
  // The last block's pad symbols and ramp may reach into the silent time
  if (count_between(burst_on[0], 0, quiet_start) != count_between(burst_off[0], 0, quiet_start + 1000)) begin
    fail("the caller was still transmitting 1,000 clocks into its silent time");
  end
  progress($sformatf("ended %0.1f us after the teardown command, silent for %0.1f us, hailing again",
                     to_us(quiet_start - ending), to_us(rehail - quiet_start)));

  // The responder heard the teardown word
  begin
    longint unsigned start = cycle;
    while (host[1].session_ends == 0 || host[0].session_ends == 0) begin
      @(posedge clk);
      if (cycle - start > 400_000) stall("the responder did not end its session");
    end
  end
  if (host[1].end_cause != 5) fail($sformatf("responder ended with cause %0d, expected 5", host[1].end_cause));
  if (host[0].end_cause != 1) fail($sformatf("caller ended with cause %0d, expected 1", host[0].end_cause));
  modem_finish(1'b0);
endtask

// With nobody answering, hailing ends at the session watchdog with cause 3,
// and the caller then stays silent when it is not set to hail again
task automatic hail_watchdog_test();
  longint unsigned hail_start, ending, off, limit;
  longint unsigned watchdog_clocks;
  int unsigned hails;
  modem_setup();
  watchdog_clocks = longint'(setup[0].watchdog_us) * CLOCKS_PER_US;
  limit = watchdog_clocks + 2 * longint'(setup[0].recovery_us) * CLOCKS_PER_US + 400_000;
  reset_both($urandom_range(40, 5));
  host[0].start();
  fork
    host[0].run();
  join_none
  progress($sformatf("caller connected, responder off, watchdog %0d us", setup[0].watchdog_us));

  begin
    longint unsigned start = cycle;
    while (host[0].session_ends == 0) begin
      @(posedge clk);
      if (cycle - start > limit) stall("hailing did not end");
    end
  end
  progress($sformatf("caller reported the end of its session, cause %0d", host[0].end_cause));

  hail_start = first_after(mac_enter[0][2], 0);
  ending = first_after(mac_enter[0][8], 0);
  if (hail_start == 0 || ending == 0) begin
    fail("the caller never hailed or never ended");
  end else if (ending - hail_start + CLOCKS_PER_US < watchdog_clocks
               || ending - hail_start > watchdog_clocks + 2 * CLOCKS_PER_US) begin
    fail($sformatf("hailing ended %0.1f us after it began, watchdog %0d us", to_us(ending - hail_start),
                   setup[0].watchdog_us));
  end
  if (host[0].end_cause != 3) fail($sformatf("end cause %0d, expected 3 (watchdog)", host[0].end_cause));
  hails = count_between(burst_on[0], hail_start, ending);
  if (hails < 2) fail($sformatf("%0d hail bursts before the watchdog, the turn timeout never repeated one", hails));

  // The teardown word leaves, then the caller waits for a new connect
  repeat (2 * setup[0].recovery_us * CLOCKS_PER_US) @(posedge clk);
  off = first_after(mac_enter[0][0], ending);
  if (off == 0 || off - ending > longint'(setup[0].recovery_us) * CLOCKS_PER_US + CLOCKS_PER_US) begin
    fail("the caller did not leave its ending state within one recovery time");
  end else if (mac_enter[0][2].size() != 1 || first_after(burst_on[0], off) != 0 || was_on[0]) begin
    fail("the caller transmitted again after the watchdog without being asked to");
  end
  if (burst_on[1].size() != 0) fail("the responder transmitted while off");
  progress($sformatf("%0d hail bursts, watchdog end %0.1f us after hailing began, off %0.1f us later",
                     hails, to_us(ending - hail_start), off > ending ? to_us(off - ending) : 0.0));
  host[0].halt();
  finish_test();
endtask

// Loss of lock in mid-transfer: a dropout from A takes B's receiver out of
// lock, and SEQ delivery to B must resume within four sender timeouts of
// B's reacquisition
task automatic recovery_test();
  int unsigned frames = arg("frames", 24);
  int unsigned drop_samples = arg("drop_samples", 16000);
  longint unsigned dropped_at, lost_at, regained_at, delivered_at, start, delivery_limit;
  int unsigned delivered_before;
  int unsigned delivered_regained;
  real sender_timeout_us, figure_us;
  int unsigned airtime;
  modem_setup();
  setup[0].code_rate = arg("rate", RATE_UNCODED);
  setup[1].code_rate = setup[0].code_rate;
  progress("bringing up a session");
  bring_up();
  progress("session committed on both sides");
  counters_exact = 1'b0;

  // Sender timeout in force, from the link chapter's airtime constants
  airtime = IS_SMALL ? (arg("mod", MOD_QPSK) inside {MOD_BPSK, MOD_DBPSK} ? 8856 : 4428)
                     : (arg("mod", MOD_QPSK) inside {MOD_BPSK, MOD_DBPSK} ? 1417 : 709);
  sender_timeout_us = real'(setup[0].sender_timeout_us) + 2.0 * real'(airtime * session_div);

  traffic = 1'b1;
  queue_traffic(frames, 0);
  while (board.streams[0][0].delivered < frames / 3) begin
    @(posedge clk);
    if (!traffic) return;
  end

  // Drop A's signal long enough for the lock detector to give up
  delivered_before = board.streams[0][0].delivered;
  dropped_at = cycle;
  channel[0].drop_now(drop_samples);
  progress($sformatf("dropout of %0d samples from A after %0d of %0d frames delivered to B", drop_samples,
                     delivered_before, frames));
  start = cycle;
  while (first_after(lock_losses[1], dropped_at) == 0) begin
    @(posedge clk);
    if (cycle - start > 4 * longint'(drop_samples) * CLKS_PER_SAMPLE) stall("B never lost lock in the dropout");
  end
  lost_at = first_after(lock_losses[1], dropped_at);
  while (first_after(marker_rises[1], lost_at) == 0) begin
    @(posedge clk);
    if (cycle - start > 8_000_000) stall("B did not reacquire after the dropout");
  end
  regained_at = first_after(marker_rises[1], lost_at);
  delivered_regained = board.streams[0][0].delivered;
  progress($sformatf("B lost lock %0.1f us into the dropout and had marker lock again %0.1f us later",
                     to_us(lost_at - dropped_at), to_us(regained_at - lost_at)));

  // Wait past four sender timeouts, so that a late delivery is reported with its figure
  delivery_limit = longint'(4.0 * sender_timeout_us * real'(CLOCKS_PER_US)) + 1_000_000;
  if (delivery_limit < 8_000_000) delivery_limit = 8_000_000;
  while (board.streams[0][0].delivered == delivered_regained) begin
    @(posedge clk);
    if (cycle - regained_at > delivery_limit) stall("no SEQ delivery to B after reacquisition");
  end
  delivered_at = cycle;
  cover_recovered = 1'b1;
  lock_recovery_cover.sample();
  figure_us = to_us(delivered_at - regained_at);
  progress($sformatf("recovery: first SEQ delivery %0.1f us after reacquisition, %0.2f sender timeouts of %0.0f us",
                     figure_us, figure_us / sender_timeout_us, sender_timeout_us));
  if (figure_us > 4.0 * sender_timeout_us) begin
    fail($sformatf("SEQ delivery resumed %0.1f us after reacquisition, above four sender timeouts (%0.0f us)",
                   figure_us, 4.0 * sender_timeout_us));
  end
  if (mac_enter[0][8].size() + mac_enter[1][8].size() != 0) fail("the session ended in the dropout");

  wait_idle(arg("phase_limit", 100_000_000));
  progress("every frame delivered");
  modem_finish(1'b0);
endtask

// Parameters in use, polled while a channel is cut
bit hailing_watch;
longint unsigned hailing_seen[2];

function automatic bit shows_hailing(int unsigned m, logic [31:0] value);
  logic [31:0] hailing = setup[m].hail_phy;
  return value[7:0] == hailing[7:0] && value[9:8] == hailing[9:8] && value[23:16] == hailing[7:0]
         && value[25:24] == hailing[9:8] && value[28] == 1'b0;
endfunction

task automatic watch_hailing(int unsigned m);
  logic [31:0] value;
  hailing_seen[m] = 0;
  while (hailing_watch) begin
    repeat (2000) @(posedge clk);
    regs[m].rd(PHY_IN_USE, value);
    if (hailing_seen[m] == 0 && shows_hailing(m, value)) hailing_seen[m] = cycle;
  end
endtask

// A side that hears no readable header for its recovery time moves to the
// hailing parameters within its session, and no earlier. The last header can
// come up to a block before the cut or a receive latency after it, and the
// poll adds 2,000 clocks, so the move is allowed a margin either side.
task automatic check_cut_move(int unsigned m, longint unsigned cut_at);
  longint unsigned recovery = longint'(setup[m].recovery_us) * CLOCKS_PER_US;
  longint unsigned margin = longint'(IS_SMALL ? 400 : 100) * CLOCKS_PER_US;
  longint unsigned ending = first_after(mac_enter[m][8], cut_at);
  longint unsigned limit = ending != 0 ? ending : cycle;
  longint unsigned moved = hailing_seen[m] != 0 && hailing_seen[m] < limit ? hailing_seen[m] : 0;

  if (moved != 0) begin
    progress($sformatf("%s moved to the hailing parameters %0.1f us after the cut, recovery time %0d us",
                       modem_name[m], to_us(moved - cut_at), setup[m].recovery_us));
    if (moved + margin < cut_at + recovery || moved > cut_at + recovery + margin) begin
      fail($sformatf("%s moved to the hailing parameters %0.1f us after the cut, recovery time %0d us",
                     modem_name[m], to_us(moved - cut_at), setup[m].recovery_us));
    end
  end else if (limit > cut_at + recovery + margin) begin
    fail($sformatf("%s heard nothing for %0.1f us and kept the parameters of its session, recovery time %0d us",
                   modem_name[m], to_us(limit - cut_at), setup[m].recovery_us));
  end else begin
    progress($sformatf("%s ended its session %0.1f us after the cut, within its recovery time of %0d us",
                       modem_name[m], to_us(limit - cut_at), setup[m].recovery_us));
  end
endtask

// Session controls written in a session: the live copy, the reports the
// session unit takes the code rate controls with, and the rate it sends at
mg_pkg::mg_mac_cfg_t controls_live[2];
logic controls_report[2];
mg_pkg::mg_rate_e controls_rate[2];
int unsigned controls_point;

always_comb begin
  controls_live[0] = g_modem[0].u_modem.mac_cfg;
  controls_live[1] = g_modem[1].u_modem.mac_cfg;
  controls_report[0] = g_modem[0].u_modem.peer_esn0_valid;
  controls_report[1] = g_modem[1].u_modem.peer_esn0_valid;
  controls_rate[0] = g_modem[0].u_modem.session.tx_code_rate;
  controls_rate[1] = g_modem[1].u_modem.session.tx_code_rate;
end

localparam int unsigned CONTROLS_RATE = 1;
localparam int unsigned CONTROLS_OFF = 2;
localparam int unsigned CONTROLS_HAIL = 3;

covergroup controls_cover;
  taken: coverpoint controls_point {
    bins rate_at_report = {CONTROLS_RATE};
    bins off_at_end = {CONTROLS_OFF};
    bins hail_at_end = {CONTROLS_HAIL};
  }
endgroup

controls_cover session_controls_cover = new();

`ifndef VERILATOR
final begin
  $display("cover point controls_cover.taken %0.1f", session_controls_cover.taken.get_inst_coverage());
end
`endif

function automatic void controls_hit(int unsigned point);
  controls_point = point;
  session_controls_cover.sample();
endfunction

// A pinned rate written in the session reaches the transmit code rate in the
// clock after the first report of the peer that finds it in the live copy
task automatic controls_watch_rate(int unsigned m, int unsigned rate, longint unsigned limit);
  longint unsigned start = cycle;
  longint unsigned taken = 0;
  int unsigned was = controls_rate[m];
  while (cycle - start < limit) begin
    @(posedge clk);
    if (taken != 0) begin
      if (int'(controls_rate[m]) != rate) begin
        fail($sformatf("%s: code rate %0d in the clock after the report that took the pinned rate %0d",
                       modem_name[m], controls_rate[m], rate));
      end else begin
        progress($sformatf("%s: pinned rate %0d taken with a report %0.1f us after the write",
                           modem_name[m], rate, to_us(taken - start)));
        controls_hit(CONTROLS_RATE);
      end
      return;
    end
    if (int'(controls_rate[m]) != was) begin
      fail($sformatf("%s: code rate %0d before a report took the pinned rate %0d", modem_name[m],
                     controls_rate[m], rate));
      return;
    end
    if (controls_report[m] === 1'b1 && controls_live[m].pin_code_rate
        && int'(controls_live[m].pinned_code_rate) == rate) begin
      taken = cycle;
    end
  end
  fail($sformatf("%s: no report took the pinned rate %0d within %0d clocks", modem_name[m], rate, limit));
endtask

// The pinned code rate, the enable and CFG_MODE bit 2 written in a session
// take effect at the points of the link chapter, under traffic
task automatic session_controls_test();
  int unsigned frames = arg("frames", 8);
  int unsigned exp_frames = arg("exp_frames", 2);
  longint unsigned silent_clocks, ending, rehail;
  int unsigned ends_before;
  logic [31:0] value;
  modem_setup();
  silent_clocks = longint'(setup[0].recovery_us) * CLOCKS_PER_US;
  bring_up();
  progress("session committed on both sides");

  // While frames flow, pin another rate on both sides, set bit 2 on the
  // caller, which connected without it, and clear the responder's enable.
  // The rate changes at the next report, and both keep the session.
  ends_before = host[0].session_ends + host[1].session_ends;
  traffic = 1'b1;
  queue_traffic(frames, exp_frames);
  for (int m = 0; m < 2; m++) setup[m].code_rate = RATE_4_5;
  setup[0].auto_rehail = 1'b1;
  fork
    controls_watch_rate(0, RATE_4_5, arg("rate_limit", 1_000_000));
    controls_watch_rate(1, RATE_4_5, arg("rate_limit", 1_000_000));
    begin
      regs[0].wr(CFG_MODE, setup[0].mode());
      regs[1].wr(CFG_MODE, setup[1].mode() & ~MODE_ENABLE);
    end
  join
  wait_idle(arg("phase_limit", 20_000_000));
  traffic = 1'b0;
  check_code_rate(RATE_4_5);
  regs[1].rd(16'(live(CFG_MODE)), value);
  if (value[0]) fail($sformatf("B: live CFG_MODE 0x%08h still enabled after the traffic", value));
  for (int m = 0; m < 2; m++) begin
    regs[m].rd(STATUS, value);
    if (!(value & STATUS_COMMITTED) || status_state(value) != 7) begin
      fail($sformatf("%s: STATUS 0x%08h, the session left its commit after the write", modem_name[m], value));
    end
  end
  if (host[0].session_ends + host[1].session_ends != ends_before) fail("a session ended after the write");
  progress("both still committed with bit 2 set on A and B's enable clear");

  // End from the caller: it hails again, the responder stays off
  regs[0].wr(CMD, CMD_TEARDOWN);
  ending = cycle;
  begin
    longint unsigned start = cycle;
    while (host[0].session_ends + host[1].session_ends < ends_before + 2) begin
      @(posedge clk);
      if (cycle - start > 400_000) stall("the teardown did not end both sides");
    end
  end
  if (host[0].end_cause != 1) fail($sformatf("caller ended with cause %0d, expected 1", host[0].end_cause));
  if (host[1].end_cause != 5) fail($sformatf("responder ended with cause %0d, expected 5", host[1].end_cause));
  begin
    longint unsigned start = cycle;
    while (first_after(mac_enter[0][2], ending) == 0) begin
      @(posedge clk);
      if (cycle - start > 4 * silent_clocks + 400_000) stall("the caller did not hail again");
    end
  end
  rehail = first_after(mac_enter[0][2], ending);
  progress($sformatf("A hails again %0.1f us after the teardown", to_us(rehail - ending)));
  controls_hit(CONTROLS_HAIL);

  // Let the caller's hail go on air, then the responder must still be off
  repeat (arg("hail_us", 100) * CLOCKS_PER_US) @(posedge clk);
  if (first_after(mac_enter[1][0], ending) == 0 || mac_state_now[1] != 0) begin
    fail($sformatf("B is in state %0d after its end, not off", mac_state_now[1]));
  end else if (first_after(mac_enter[1][3], ending) != 0) begin
    fail("B listened for hails after its end with its enable clear");
  end else begin
    progress($sformatf("B off since %0.1f us after the teardown",
                       to_us(first_after(mac_enter[1][0], ending) - ending)));
    controls_hit(CONTROLS_OFF);
  end
  if (count_between(burst_on[0], rehail, cycle) == 0) fail("A sent no hail burst");
  progress($sformatf("cover: session controls %0.0f%%", session_controls_cover.get_inst_coverage()));
  modem_finish(1'b0);
endtask

task automatic session_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "accept_heard": accept_heard_test();
    "quiet_before_hail": quiet_before_hail_test();
    "hail_watchdog": hail_watchdog_test();
    "recovery": recovery_test();
    "session_controls": session_controls_test();
    default: found = 1'b0;
  endcase
endtask
