// Bursts and turns on air

// Caller hailing in half duplex with nobody answering. The responder is out
// of reset but never programmed, so it stays silent. Every hail burst is
// checked against the link chapter.
task automatic turn_hail_test();
  int unsigned bursts = arg("bursts", 3);
  int unsigned modulation = arg("hail_mod", MOD_BPSK);
  int unsigned per_block = modulation == MOD_QPSK ? AIR_IDLE_QPSK : AIR_IDLE_BPSK;
  int unsigned leadin_blocks;
  longint unsigned limit;
  modem_setup();
  setup[0].full_duplex = 1'b0;
  setup[0].hail_phy = phy(hail_div, modulation, 1);
  leadin_blocks = air_leadin_blocks(leadin, per_block);
  limit = longint'(bursts + 2) * (longint'(setup[0].recovery_us) + 10 * longint'(setup[0].turn[15:0])) * CLOCKS_PER_US
          + 4_000_000;
  air_print_blocks = 1'b1;
  reset_both($urandom_range(40, 5));
  host[0].start();
  fork
    host[0].run();
  join_none
  progress($sformatf("caller hailing in %s with a lead-in of %0d symbols (%0d blocks), responder silent",
                     modulation == MOD_QPSK ? "QPSK" : "BPSK", leadin, leadin_blocks));

  begin
    longint unsigned start = cycle;
    while (air_bursts[0].size() < bursts) begin
      @(posedge clk);
      if (cycle - start > limit) stall($sformatf("%0d of %0d hail bursts on air", air_bursts[0].size(), bursts));
    end
  end
  if (host[0].session_ends != 0) fail("hailing ended before the bursts were checked");
  foreach (air_bursts[0][i]) check_hail_burst_exact(0, air_bursts[0][i], leadin_blocks, setup[0].peer_addr);
  if (air_bursts[1].size() != 0) fail("the responder transmitted while not programmed");
  progress($sformatf("%0d hail bursts checked", air_bursts[0].size()));
  air_report_overlap();
  host[0].halt();
  finish_test();
endtask

// PLCWs that mg_arq offers while its side passes the turn, from the clock in
// which the turn word is queued to the side's next burst
logic air_plcw_offer[2];
logic air_plcw_offer_was[2] = '{1'b0, 1'b0};
bit air_passing_on[2] = '{1'b0, 1'b0};
bit air_passing[2] = '{1'b0, 1'b0};
int unsigned air_plcw_passing[2] = '{0, 0};

always_comb begin
  air_plcw_offer[0] = g_modem[0].u_modem.plcw_valid;
  air_plcw_offer[1] = g_modem[1].u_modem.plcw_valid;
end

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (rst_n[m] !== 1'b1) begin
      air_passing[m] = 1'b0;
      air_plcw_offer_was[m] = 1'b0;
      air_passing_on[m] = 1'b0;
      continue;
    end
    if (mac_word_now[m] === 1'b1 && mac_word_value[m][31:28] == mg_pkg::CW_TURN) air_passing[m] = 1'b1;
    if (port_vif[m].tx_on === 1'b1 && !air_passing_on[m]) air_passing[m] = 1'b0;
    air_passing_on[m] = port_vif[m].tx_on === 1'b1;
    if (air_plcw_offer[m] === 1'b1 && !air_plcw_offer_was[m] && air_passing[m] && air_count_session) begin
      air_plcw_passing[m]++;
    end
    air_plcw_offer_was[m] = air_plcw_offer[m] === 1'b1;
  end
end

// PLCWs on air in a burst
function automatic int unsigned air_plcw_count(air_burst burst);
  int unsigned count = 0;
  foreach (burst.blocks[b]) begin
    foreach (burst.blocks[b].words[w]) if (burst.blocks[b].words[w][31:28] == mg_pkg::CW_PLCW) count++;
  end
  return count;
endfunction

// Committed half-duplex session with SEQ frames both ways, on a channel where
// each side hears nothing while it transmits. Every frame must arrive once,
// and every burst meets the rule after the turn word. With plcw set, PLCWs
// must have fallen due on both sides while they passed the turn.
task automatic turn_frames_test(bit plcw);
  int unsigned frames = arg("frames", 2);
  int unsigned ends_before;
  int unsigned plcws_on_air[2] = '{0, 0};
  int unsigned first_burst[2];
  modem_setup();
  for (int m = 0; m < 2; m++) setup[m].full_duplex = 1'b0;
  lengths.min_length = arg("min_len", PAYLOAD_BYTES_MAX);
  lengths.edge_percent = 0;
  deafen = arg("deafen", 1) != 0;
  air_print_blocks = arg("print_bursts", 1) != 0;
  progress($sformatf("half duplex, bursts of %0d blocks, frames of %0d to %0d bytes, PLCW timer %0d us, %s while transmitting",
                     setup[0].turn[31:16], lengths.min_length, lengths.max_length, setup[0].plcw_timer_us,
                     deafen ? "deaf" : "hearing"));
  bring_up();
  for (int m = 0; m < 2; m++) begin
    if (host[m].status & STATUS_FULL_DUPLEX) fail($sformatf("%s: session is full duplex", modem_name[m]));
    first_burst[m] = air_bursts[m].size();
  end
  ends_before = host[0].session_ends + host[1].session_ends;

  // Send the frames, counting the bursts as they close
  air_count_session = 1'b1;
  traffic = 1'b1;
  for (int m = 0; m < 2; m++) begin
    for (int i = 0; i < frames; i++) begin
      mg_top_frame frame = new(1'b0, m, lengths.pick());
      host[m].queue_seq(frame);
    end
    host[m].kick = 1'b1;
  end
  wait_idle(arg("phase_limit", 20_000_000));
  traffic = 1'b0;
  air_count_session = 1'b0;

  // Summarize the session's bursts
  for (int m = 0; m < 2; m++) begin
    for (int i = first_burst[m]; i < air_bursts[m].size(); i++) plcws_on_air[m] += air_plcw_count(air_bursts[m][i]);
    progress($sformatf("%s: %0d bursts in the session, %0d with a turn word, %0d frame blocks, %0d PLCWs on air, %0d PLCWs offered while passing the turn, %0d samples blanked",
                       modem_name[m], air_session_bursts[m], air_session_turns[m], air_session_frame_blocks[m],
                       plcws_on_air[m], air_plcw_passing[m], blanked[m]));
    if (air_session_turns[m] == 0) fail($sformatf("%s sent no turn word in the session", modem_name[m]));
    if (air_session_frame_blocks[m] < frames * ((lengths.min_length + 12 + 127) / 128)) begin
      fail($sformatf("%s sent %0d frame blocks, fewer than its frames hold", modem_name[m],
                     air_session_frame_blocks[m]));
    end
    if (plcw && air_plcw_passing[m] == 0) begin
      fail($sformatf("%s: no PLCW fell due while it passed the turn, so the test did not exercise it",
                     modem_name[m]));
    end
  end
  if (deafen && (blanked[0] == 0 || blanked[1] == 0)) fail("the channel blanked nothing");
  if (host[0].session_ends + host[1].session_ends != ends_before) fail("the session ended during the traffic");
  progress($sformatf("rule after the turn word: A %0d bursts checked, %0d failed; B %0d checked, %0d failed",
                     air_turn_bursts[0], air_turn_faults[0], air_turn_bursts[1], air_turn_faults[1]));
  air_report_overlap();
  modem_finish(1'b0);
endtask

task automatic turns_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "turn_hail": turn_hail_test();
    "turn_frames": turn_frames_test(1'b0);
    "turn_plcw": turn_frames_test(1'b1);
    default: found = 1'b0;
  endcase
endtask
