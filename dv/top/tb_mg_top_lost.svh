// Responder that lost its session

// Session ends of modem A
longint unsigned lost_end_at[$];
int unsigned lost_end_cause[$];

always @(posedge clk) begin
  if (started && rst_n[0] === 1'b1 && session_end_now[0] === 1'b1) begin
    lost_end_at.push_back(cycle);
    lost_end_cause.push_back(end_cause_now[0]);
  end
end

// Control words each modem decoded, as a check of the on-air monitor
longint unsigned lost_heard_at[2][$];
logic [31:0] lost_heard[2][$];

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (started && rst_n[m] === 1'b1 && heard_word_now[m] === 1'b1) begin
      lost_heard_at[m].push_back(cycle);
      lost_heard[m].push_back(heard_word_value[m]);
    end
  end
end

// Words of a session that one modem decoded from a clock on, other than cause 1 rejects if allowed
function automatic int unsigned heard_old_words(int unsigned m, int unsigned session, longint unsigned from,
                                                bit allow_reject, string why);
  int unsigned found = 0;
  foreach (lost_heard[m][i]) begin
    if (lost_heard_at[m][i] < from || !names_session(lost_heard[m][i], session)) continue;
    if (allow_reject && is_reject(lost_heard[m][i]) && lost_heard[m][i][20:18] == 3'd1) continue;
    fail($sformatf("%s decoded word %08h of session %0d at %0.1f us, %s", modem_name[m], lost_heard[m][i], session,
                   to_us(lost_heard_at[m][i]), why));
    found++;
  end
  return found;
endfunction

// Ended bursts of one modem that start at or after from and before last_on
function automatic void lost_bursts(int unsigned m, longint unsigned from, longint unsigned last_on,
                                    ref air_burst list[$]);
  air_burst burst = burst_from(m, from);
  list.delete();
  while (burst != null && burst.on < last_on) begin
    list.push_back(burst);
    burst = burst_from(m, burst.on + 1);
  end
endfunction

function automatic bit is_reject(logic [31:0] word);
  return word[31:28] == mg_pkg::CW_ACCEPT && !word[23];
endfunction

// Tag of the last proposal of a session in the given bursts, or -1
function automatic int last_proposal_tag(air_burst list[$], int unsigned session);
  int tag = -1;
  foreach (list[i]) begin
    air_burst burst = list[i];
    foreach (burst.blocks[b]) begin
      foreach (burst.blocks[b].words[w]) begin
        automatic logic [31:0] word = burst.blocks[b].words[w];
        if (word[31:28] == mg_pkg::CW_PROPOSAL && word[27:24] == 4'(session)) tag = word[23:22];
      end
    end
  end
  return tag;
endfunction

// Words of an old session that a reset responder sends: only its cause 1
// rejects may name it, and no frame block of it may follow
function automatic int unsigned reset_responder_words(air_burst burst, int unsigned session, string what);
  int unsigned found = 0;
  foreach (burst.blocks[b]) begin
    if (burst.blocks[b].frame_session == int'(session)) begin
      fail($sformatf("B: %s burst %0d carries frame block %s of session %0d that B lost in its reset",
                     what, burst.index, burst.blocks[b].text(), session));
      found++;
    end
    foreach (burst.blocks[b].words[w]) begin
      automatic logic [31:0] word = burst.blocks[b].words[w];
      if (names_session(word, session) && !(is_reject(word) && word[20:18] == 3'd1)) begin
        fail($sformatf("B: %s burst %0d carries word %08h of session %0d, which B no longer holds after its reset and may answer only with a cause 1 reject",
                       what, burst.index, word, session));
        found++;
      end
    end
  end
  return found;
endfunction

task automatic lost_session_test();
  longint unsigned recovery, turn_clocks, limit;
  longint unsigned reset_at, end_clock, silent_from, start;
  int unsigned session;
  int unsigned ups[2];
  logic [31:0] value;
  air_burst before_end[$];
  air_burst proposals[$];
  air_burst list[$];
  air_burst reject_burst;
  air_burst hail;
  air_burst earlier;
  air_burst answer;
  logic [31:0] reject_seen;
  longint unsigned reject_done;
  int tag;

  // Committed half-duplex session at the programmed parameters
  modem_setup();
  for (int m = 0; m < 2; m++) setup[m].full_duplex = 1'b0;
  setup[0].auto_rehail = 1'b1;
  recovery = longint'(setup[0].recovery_us) * CLOCKS_PER_US;
  turn_clocks = longint'(setup[0].turn[15:0]) * 10 * CLOCKS_PER_US;
  progress($sformatf("half duplex at R %0d, hailing at R %0d; recovery %0d us, turn timeout %0d us, watchdog %0d us",
                     session_div, hail_div, setup[0].recovery_us, setup[0].turn[15:0] * 10, setup[0].watchdog_us));
  bring_up();
  check_hail_burst(0, burst_from(0, 0), 1, "first");
  session = status_session(host[0].status);
  for (int m = 0; m < 2; m++) begin
    if (host[m].status & STATUS_FULL_DUPLEX) fail($sformatf("%s: session is full duplex", modem_name[m]));
    if (status_session(host[m].status) != session) begin
      fail($sformatf("%s: STATUS session %0d, A's is %0d", modem_name[m], status_session(host[m].status), session));
    end
  end
  if (host[0].session_ends != 0 || host[1].session_ends != 0) fail("a session ended during the bring-up");
  progress($sformatf("session %0d committed in half duplex", session));

  // Reset B alone after a few turns and bring it back as a listening responder
  repeat ($urandom_range(arg("reset_max", 150_000), arg("reset_min", 30_000))) @(posedge clk);
  ups[0] = host[0].session_ups;
  ups[1] = host[1].session_ups;
  host[1].halt();
  reset_at = cycle;
  progress($sformatf("resetting B in session %0d", session));
  periphery_reset_one(1);
  host[1].forget();
  host[1].start();
  fork
    host[1].run();
  join_none
  start = cycle;
  do begin
    regs[1].rd(STATUS, value);
    if (cycle - start > 20_000) begin
      fail($sformatf("B: STATUS 0x%08h, state %0d 20,000 clocks after connect, expected 3 (listening for hails)",
                     value, status_state(value)));
      break;
    end
  end while (status_state(value) != 3);
  if (status_state(value) == 3) progress("B listens for hails again");

  // A loses B, reaches the hailing parameters, proposes, and ends its session
  limit = longint'(setup[0].watchdog_us) * CLOCKS_PER_US + 4 * (recovery + turn_clocks) + 1_000_000;
  wait_end(0, 1, limit, $sformatf("A's session %0d did not end after B's reset", session));
  end_clock = lost_end_at[0];
  progress($sformatf("A: session %0d ended with cause %0d, %0.1f us after B's reset", session, lost_end_cause[0],
                     to_us(end_clock - reset_at)));

  // Let B's burst that carries the reject close
  start = cycle;
  while (port_vif[1].tx_on === 1'b1) begin
    @(posedge clk);
    if (cycle - start > 4 * turn_clocks + 1_000_000) stall("B kept transmitting after A's end");
  end
  @(posedge clk);

  // B's first reject after its reset answers A's proposal before it
  lost_bursts(1, reset_at, end_clock, before_end);
  reject_burst = null;
  foreach (before_end[i]) begin
    air_burst burst = before_end[i];
    foreach (burst.blocks[b]) begin
      foreach (burst.blocks[b].words[w]) begin
        if (reject_burst == null && is_reject(burst.blocks[b].words[w])) begin
          reject_burst = burst;
          reject_seen = burst.blocks[b].words[w];
          reject_done = burst.blocks[b].done;
        end
      end
    end
  end
  lost_bursts(0, reset_at, reject_burst == null ? end_clock : reject_burst.on, proposals);
  tag = last_proposal_tag(proposals, session);
  if (tag < 0) begin
    fail($sformatf("A sent no proposal of session %0d between B's reset and %s; a caller that hears nothing for the recovery time moves to the hailing parameters and proposes again",
                   session, reject_burst == null ? "its end" : "B's reject"));
  end else begin
    progress($sformatf("A proposed in session %0d with tag %0d after B's reset", session, tag));
  end
  if (reject_burst == null) begin
    fail($sformatf("B sent no reject before A's session %0d ended with cause %0d; a responder that does not hold the session named in a proposal rejects it with cause 1",
                   session, lost_end_cause[0]));
  end else if (tag >= 0 && reject_seen != reject_word(session, tag, 1)) begin
    fail($sformatf("B rejected with %08h in burst %0d, expected %08h (cause 1, tag %0d of the proposal, session %0d of the proposal)",
                   reject_seen, reject_burst.index, reject_word(session, tag, 1), tag, session));
  end else if (tag >= 0) begin
    progress($sformatf("B: burst %0d rejects with %08h (cause 1, tag %0d, session %0d)", reject_burst.index,
                       reject_seen, tag, session));
  end
  if (reject_burst != null && end_clock < reject_done) begin
    fail($sformatf("A ended session %0d at %0.1f us, before the block with B's reject left at %0.1f us", session,
                   to_us(end_clock), to_us(reject_done)));
  end

  // Cause 5 at the end, in END_CAUSE and by the session_end interrupt
  if (lost_end_cause[0] != END_PEER) begin
    fail($sformatf("A ended session %0d with cause %0d; a caller rejected with cause 1 ends its session with cause 5",
                   session, lost_end_cause[0]));
  end
  start = cycle;
  while (host[0].session_ends == 0) begin
    @(posedge clk);
    if (cycle - start > 100_000) begin
      fail("A: no session_end interrupt within 100,000 clocks of the end");
      break;
    end
  end
  if (host[0].session_ends != 0 && host[0].end_cause != END_PEER) begin
    fail($sformatf("A: END_CAUSE %0d read on the session_end interrupt, expected 5", host[0].end_cause));
  end
  regs[0].rd(END_CAUSE, value);
  if (value[2:0] != END_PEER) fail($sformatf("A: END_CAUSE reads %0d after the end, expected 5", value[2:0]));
  else progress("A: session_end interrupt taken, END_CAUSE 5");

  // One recovery time of silence, then a hail of the next session
  wait_burst_with_word(0, hail_word(session + 1, setup[0].peer_addr), end_clock, 4 * recovery + 2_000_000,
                       $sformatf("A did not hail with session %0d after its end", session + 1));
  hail = burst_with_word(0, hail_word(session + 1, setup[0].peer_addr), end_clock);
  earlier = burst_before(0, hail);
  silent_from = earlier != null && earlier.off > end_clock ? earlier.off : end_clock;
  if (hail.on + CLOCKS_PER_US < silent_from + recovery) begin
    fail($sformatf("A: hail of session %0d %0.1f us after its end and %0.1f us after its last burst; a caller keeps tx_on_o low for one recovery time (%0d us) after a session end before it hails",
                   session + 1, to_us(hail.on - end_clock), earlier == null ? 0.0 : to_us(hail.on - earlier.off),
                   setup[0].recovery_us));
  end else begin
    progress($sformatf("A: %0.1f us with tx_on_o low after the end before the hail of session %0d",
                       to_us(hail.on - silent_from), session + 1));
  end
  check_hail_burst(0, hail, session + 1, "the next session's first");
  void'(old_blocks(0, hail, session, 0, 1'b0, "the next session's first"));

  // The next session commits on both sides
  limit = arg("rehail_limit", 8_000_000);
  start = cycle;
  while (!(host[0].session_ups > ups[0] && host[1].session_ups > ups[1] && (host[0].status & STATUS_COMMITTED)
           && (host[1].status & STATUS_COMMITTED))) begin
    @(posedge clk);
    if (cycle - start > limit) stall($sformatf("no session %0d within %0d clocks of A's hail", session + 1, limit));
  end
  for (int m = 0; m < 2; m++) begin
    if (status_session(host[m].status) != session + 1) begin
      fail($sformatf("%s: committed in session %0d, expected %0d", modem_name[m], status_session(host[m].status),
                     session + 1));
    end
  end
  progress($sformatf("session %0d committed, %0.1f us after A's end", session + 1, to_us(cycle - end_clock)));

  // B's first burst in the next session answers the hail and names only it
  answer = burst_from(1, hail.on);
  if (answer == null) begin
    fail($sformatf("B sent no burst after A's hail of session %0d", session + 1));
  end else begin
    bit reply = 1'b0;
    foreach (answer.blocks[b]) begin
      foreach (answer.blocks[b].words[w]) begin
        automatic logic [31:0] word = answer.blocks[b].words[w];
        if (word[31:28] == mg_pkg::CW_HAIL_REPLY && word[27:24] == 4'(session + 1) && word[23]) reply = 1'b1;
      end
    end
    if (!reply) fail($sformatf("B: burst %0d, its first after the hail, carries no marked hail reply of session %0d",
                               answer.index, session + 1));
    if (old_blocks(1, answer, session, 0, 1'b0, "the next session's first") == 0) begin
      progress($sformatf("B: burst %0d, its first of session %0d, carries no word or block of session %0d",
                         answer.index, session + 1, session));
    end
  end

  // Let the new session pass a few turns, then check every burst since the reset
  repeat (arg("after_clocks", 300_000)) @(posedge clk);
  lost_bursts(1, reset_at, cycle, list);
  begin
    int unsigned found = 0;
    foreach (list[i]) found += reset_responder_words(list[i], session, "after its reset");
    if (found == 0) progress($sformatf("B: %0d bursts since its reset, none with a word of session %0d but the cause 1 reject",
                                       list.size(), session));
  end
  lost_bursts(0, end_clock, cycle, list);
  begin
    int unsigned found = 0;
    foreach (list[i]) found += old_blocks(0, list[i], session, end_clock, 1'b0, "after the end");
    if (found == 0) progress($sformatf("A: %0d bursts since its end, none with a word or block of session %0d",
                                       list.size(), session));
  end

  // The peers decoded no such word either
  begin
    air_burst first_after_reset = burst_from(1, reset_at);
    air_burst first_after_end = burst_from(0, end_clock);
    int unsigned found = 0;
    if (first_after_end != null) begin
      found += heard_old_words(1, session, first_after_end.on, 1'b0,
                               "from A after the end of that session, which sends no teardown word at cause 5");
    end
    if (first_after_reset != null) begin
      found += heard_old_words(0, session, first_after_reset.on, 1'b1,
                               "from B after B's reset, which may name it only in a cause 1 reject");
    end
    if (found == 0) progress($sformatf("neither side decoded a word of session %0d from the other after the reset and the end but the reject",
                                       session));
  end
  if (lost_end_at.size() != 1) fail($sformatf("A: %0d session ends, expected one", lost_end_at.size()));
  finish_test();
endtask

task automatic lost_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "lost_session": lost_session_test();
    default: found = 1'b0;
  endcase
endtask
