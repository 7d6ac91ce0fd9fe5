// Renegotiation tests

typedef struct {
  int unsigned div;
  int unsigned modulation;
} reneg_phy_t;

typedef struct {
  longint unsigned cycle;
  logic [31:0] value;
  int unsigned forward;
  int unsigned reverse;
} reneg_change_t;

localparam logic [31:0] RENEG_COMMITTED = 32'h1 << 28;
localparam logic [31:0] RENEG_PARAMS = 32'h03FF_03FF;
localparam logic [31:0] RENEG_FIELDS = RENEG_PARAMS | RENEG_COMMITTED;
localparam int unsigned RENEG_ONE_BIT_OFFSET = 12;
localparam int unsigned RENEG_HIGH_MARGIN = 12;
localparam int unsigned RENEG_SWITCHING = 6;
localparam int unsigned RENEG_COMMITTED_STATE = 7;

// Thresholds, ladder and timers
logic [31:0] reneg_adapt;
logic [31:0] reneg_forward_phy;
logic [31:0] reneg_reverse_phy;
longint unsigned reneg_deadline;
longint unsigned reneg_timeout;

// Parameters in use, switches and frames in flight seen through the registers
bit reneg_watching = 1'b0;
logic [31:0] reneg_seen[2];
logic [31:0] reneg_committed[2];
reneg_change_t reneg_log[2][$];
longint unsigned reneg_switch_cycle[2][$];
int unsigned reneg_switch_flight[2][$];

// Traffic kept queued while the ladder moves
bit reneg_feeding = 1'b0;
longint unsigned reneg_traffic_start;

int unsigned cover_reneg_direction;
int unsigned cover_reneg_move;
bit cover_reneg_full;
int unsigned cover_reneg_forward;
int unsigned cover_reneg_reverse;
int unsigned cover_reneg_forward_full;
int unsigned cover_reneg_reverse_full;

// Each direction's moves have their own points, because a test that moves one
// direction only must still be able to reach its own in one run. The value 2
// marks a commit of the other direction and falls in no bin.
covergroup reneg_cover;
  direction: coverpoint cover_reneg_direction {bins forward = {0}; bins reverse = {1};}
  move: coverpoint cover_reneg_move {bins down = {0}; bins up = {1};}
  window: coverpoint cover_reneg_full {bins open = {0}; bins full = {1};}
  direction_by_move: cross direction, move;
  direction_by_window: cross direction, window;
  forward_move: coverpoint cover_reneg_forward {bins down = {0}; bins up = {1};}
  reverse_move: coverpoint cover_reneg_reverse {bins down = {0}; bins up = {1};}
  forward_down_full: coverpoint cover_reneg_forward_full {bins full = {1};}
  reverse_down_full: coverpoint cover_reneg_reverse_full {bins full = {1};}
endgroup

reneg_cover renegotiation_cover = new();

// Under Verilator the bins go to its coverage file, because it has no
// coverage methods on a coverpoint
`ifndef VERILATOR
// Print the renegotiation cover points for the coverage report
final begin
  $display("cover point reneg_cover.direction_by_move %0.1f", renegotiation_cover.direction_by_move.get_inst_coverage());
  $display("cover point reneg_cover.forward_move %0.1f", renegotiation_cover.forward_move.get_inst_coverage());
  $display("cover point reneg_cover.reverse_move %0.1f", renegotiation_cover.reverse_move.get_inst_coverage());
  $display("cover point reneg_cover.forward_down_full %0.1f", renegotiation_cover.forward_down_full.get_inst_coverage());
  $display("cover point reneg_cover.reverse_down_full %0.1f", renegotiation_cover.reverse_down_full.get_inst_coverage());
end
`endif

function automatic bit reneg_one_bit(int unsigned modulation);
  return modulation == MOD_BPSK || modulation == MOD_DBPSK;
endfunction

function automatic string reneg_describe(reneg_phy_t phy_value);
  string names[4] = '{"BPSK", "QPSK", "DBPSK", "DQPSK"};
  return $sformatf("%s R %0d", names[phy_value.modulation], phy_value.div);
endfunction

// Level of the ladder built on a programmed PHY register
function automatic reneg_phy_t reneg_level(logic [31:0] programmed, int unsigned level);
  reneg_phy_t result;
  longint unsigned div = programmed[7:0];
  int unsigned shift = level;
  result.modulation = programmed[9:8];
  if (level > 0 && !reneg_one_bit(result.modulation)) begin
    result.modulation = result.modulation == MOD_DQPSK ? MOD_DBPSK : MOD_BPSK;
    shift = level - 1;
  end
  div = div << shift;
  result.div = div > mg_pkg::RATE_DIV_MAX ? mg_pkg::RATE_DIV_MAX : int'(div);
  return result;
endfunction

function automatic bit reneg_same(reneg_phy_t a, reneg_phy_t b);
  return a.div == b.div && a.modulation == b.modulation;
endfunction

// A level equal to the one above it is never proposed
function automatic int unsigned reneg_bottom(logic [31:0] programmed);
  int unsigned bottom = 0;
  for (int unsigned level = 1; level <= 7; level++) begin
    if (reneg_same(reneg_level(programmed, level), reneg_level(programmed, level - 1))) break;
    bottom = level;
  end
  return bottom;
endfunction

// Level of a direction from the fields of PHY_IN_USE, or -1 off the ladder
function automatic int reneg_find(logic [31:0] programmed, int unsigned div, int unsigned modulation);
  reneg_phy_t wanted = '{div, modulation};
  for (int unsigned level = 0; level <= reneg_bottom(programmed); level++) begin
    if (reneg_same(reneg_level(programmed, level), wanted)) return level;
  end
  return -1;
endfunction

// Es/N0 code of a direction at rate divisor div; the channel's Es/N0 is set at the session rate
function automatic int reneg_code(real esn0_db, int unsigned div);
  real db = esn0_db + 10.0 * $log10(real'(div) / real'(session_div));
  int code = int'($floor(4.0 * (db + 8.0) + 0.5));
  if (code < 0) code = 0;
  if (code > 127) code = 127;
  return code;
endfunction

function automatic int reneg_threshold(int unsigned modulation, bit up);
  int value = up ? int'(reneg_adapt[7:0]) : int'(reneg_adapt[15:8]);
  if (reneg_one_bit(modulation)) value = value < RENEG_ONE_BIT_OFFSET ? 0 : value - RENEG_ONE_BIT_OFFSET;
  return up ? value + RENEG_HIGH_MARGIN : value;
endfunction

// Level a direction settles at from a start level, moving down while it is
// low or up while it is high; margin is the closest any code met comes to
// changing the outcome
function automatic int unsigned reneg_walk(logic [31:0] programmed, real esn0_db, int unsigned from,
                                           bit up, output int margin);
  int unsigned level = from;
  margin = 1000;
  forever begin
    reneg_phy_t here;
    int code;
    int threshold;
    bit moves;
    int distance;
    if (up ? level == 0 : level >= reneg_bottom(programmed)) break;
    here = reneg_level(programmed, level);
    code = reneg_code(esn0_db, here.div);
    threshold = reneg_threshold(here.modulation, up);
    moves = up ? code >= threshold : code < threshold;
    distance = up ? (moves ? code - threshold + 1 : threshold - code)
                  : (moves ? threshold - code : code - threshold + 1);
    if (distance < margin) margin = distance;
    if (!moves) break;
    level = up ? level - 1 : level + 1;
  end
  return level;
endfunction

// Expected PHY_IN_USE of modem m, which transmits forward as A and reverse as B
function automatic logic [31:0] reneg_expected(int unsigned m, int unsigned forward, int unsigned reverse);
  reneg_phy_t tx = m == 0 ? reneg_level(reneg_forward_phy, forward) : reneg_level(reneg_reverse_phy, reverse);
  reneg_phy_t rx = m == 0 ? reneg_level(reneg_reverse_phy, reverse) : reneg_level(reneg_forward_phy, forward);
  return RENEG_COMMITTED | (32'(rx.modulation) << 24) | (32'(rx.div) << 16) | (32'(tx.modulation) << 8) |
      32'(tx.div);
endfunction

// Sender timeout in force at a pair of levels, in microseconds
function automatic longint unsigned reneg_sender_timeout(int unsigned forward, int unsigned reverse);
  reneg_phy_t levels[2] = '{reneg_level(reneg_forward_phy, forward), reneg_level(reneg_reverse_phy, reverse)};
  longint unsigned total = setup[0].sender_timeout_us;
  foreach (levels[i]) begin
    longint unsigned airtime;
    if (IS_SMALL) airtime = reneg_one_bit(levels[i].modulation) ? 8856 : 4428;
    else airtime = reneg_one_bit(levels[i].modulation) ? 1417 : 709;
    total += airtime * levels[i].div;
  end
  return total > 24'hFF_FFFF ? 24'hFF_FFFF : total;
endfunction

// Sender timeout in force at the programmed parameters
function automatic longint unsigned reneg_timeout_level0();
  reneg_forward_phy = setup[0].fwd_phy;
  reneg_reverse_phy = setup[0].rev_phy;
  return reneg_sender_timeout(0, 0);
endfunction

function automatic string reneg_show(logic [31:0] value);
  reneg_phy_t tx = '{value[7:0], value[9:8]};
  reneg_phy_t rx = '{value[23:16], value[25:24]};
  return $sformatf("0x%08h (transmit %s, receive %s%s)", value, reneg_describe(tx), reneg_describe(rx),
                   value[28] ? ", committed" : "");
endfunction

// Decode both directions from the PHY_IN_USE of modem m
function automatic bit reneg_decode(int unsigned m, logic [31:0] value, output int unsigned forward,
                                    output int unsigned reverse);
  int tx_level;
  int rx_level;
  tx_level = reneg_find(m == 0 ? reneg_forward_phy : reneg_reverse_phy, value[7:0], value[9:8]);
  rx_level = reneg_find(m == 0 ? reneg_reverse_phy : reneg_forward_phy, value[23:16], value[25:24]);
  forward = m == 0 ? tx_level : rx_level;
  reverse = m == 0 ? rx_level : tx_level;
  return tx_level >= 0 && rx_level >= 0 && (value & ~RENEG_FIELDS) == 0;
endfunction

// Poll STATUS, ARQ_STATE and PHY_IN_USE of both modems
task automatic reneg_watch();
  for (int m = 0; m < 2; m++) begin
    regs[m].rd(PHY_IN_USE, reneg_seen[m]);
    reneg_committed[m] = reneg_seen[m];
  end
  reneg_watching = 1'b1;
  fork
    begin
      int unsigned period = arg("watch_period", 1000);
      int unsigned state_was[2] = '{RENEG_COMMITTED_STATE, RENEG_COMMITTED_STATE};
      while (reneg_watching) begin
        repeat (period) @(posedge clk);
        for (int m = 0; m < 2; m++) begin
          logic [31:0] status_value;
          logic [31:0] value;
          int unsigned state;
          regs[m].rd(STATUS, status_value);
          state = status_state(status_value);
          if (state == RENEG_SWITCHING && state_was[m] != RENEG_SWITCHING) begin
            logic [31:0] arq;
            int unsigned flight;
            regs[m].rd(ARQ_STATE, arq);
            flight = 8'(arq[7:0] - arq[15:8]);
            reneg_switch_cycle[m].push_back(cycle);
            reneg_switch_flight[m].push_back(flight);
            progress($sformatf("%s switching with %0d SEQ frames in flight (ARQ_STATE 0x%08h)", modem_name[m],
                               flight, arq));
          end
          state_was[m] = state;

          regs[m].rd(PHY_IN_USE, value);
          if (value === reneg_seen[m]) continue;
          progress($sformatf("%s PHY_IN_USE %s", modem_name[m], reneg_show(value)));
          reneg_seen[m] = value;
          if ((value & RENEG_COMMITTED) && (value & RENEG_PARAMS) != (reneg_committed[m] & RENEG_PARAMS)) begin
            reneg_change_t change;
            change.cycle = cycle;
            change.value = value;
            if (!reneg_decode(m, value, change.forward, change.reverse)) begin
              fail($sformatf("%s: PHY_IN_USE %s is on neither ladder", modem_name[m], reneg_show(value)));
            end
            reneg_log[m].push_back(change);
          end
          if (value & RENEG_COMMITTED) reneg_committed[m] = value;
        end
      end
    end
  join_none
endtask

// Keep A busy with one-block SEQ frames, add an EXP frame every exp_period
// clocks, and give B a light stream of its own
task automatic reneg_feed();
  reneg_feeding = 1'b1;
  reneg_traffic_start = cycle;
  traffic = 1'b1;
  fork
    begin
      int unsigned backlog = arg("backlog", 24);
      while (reneg_feeding) begin
        while (host[0].seq_pending.size() + host[0].seq_ring.handed < backlog) begin
          void'(e2e_frame(1'b0, 0, lengths.pick()));
        end
        host[0].kick = 1'b1;
        repeat (2000) @(posedge clk);
      end
    end
    begin
      int unsigned period = arg("exp_period", 100_000);
      while (reneg_feeding) begin
        repeat (period) @(posedge clk);
        if (!reneg_feeding) break;
        void'(e2e_frame(1'b1, 0, lengths.pick()));
        host[0].kick = 1'b1;
      end
    end
    begin
      int unsigned period = arg("reverse_period", 100_000);
      int unsigned count = 0;
      while (reneg_feeding) begin
        repeat ($urandom_range(period, period / 2)) @(posedge clk);
        if (!reneg_feeding) break;
        void'(e2e_frame(++count % 4 == 0, 1, lengths.pick()));
        host[1].kick = 1'b1;
      end
    end
  join_none
endtask

// Delay both channels further by inserting silence, which the receivers
// take as one dropout. Hailing over the full delay would take many round
// trips, so the session comes up first.
task automatic reneg_add_delay(int unsigned samples);
  if (samples == 0) return;
  for (int m = 0; m < 2; m++) repeat (samples) channel[m].channel.put(0.0, 0.0);
  progress($sformatf("both channels delayed by %0d more samples (%0.1f us)", samples,
                     real'(samples) * real'(CLKS_PER_SAMPLE) / real'(CLOCKS_PER_US)));
endtask

function automatic void reneg_set_channel(int unsigned m, int unsigned tenths);
  real esn0 = real'(tenths) / 10.0;
  channel[m].set_noise(esn0, expected_power(setup[m].tx1[11:0], 0.35));
  progress($sformatf("channel from %s at Es/N0 %0.1f dB", modem_name[m], esn0));
endfunction

// The pinned code rate reaches the transmitters, which the up phase needs
task automatic reneg_wait_code_rate(int unsigned rate, longint unsigned limit);
  longint unsigned start = cycle;
  for (int m = 0; m < 2; m++) begin
    logic [31:0] value;
    logic [31:0] mode;
    do begin
      repeat (1000) @(posedge clk);
      regs[m].rd(STATUS, value);
    end while (status_code_rate(value) != rate && cycle - start < limit);
    regs[m].rd(16'(live(CFG_MODE)), mode);
    if (status_code_rate(value) != rate) begin
      fail($sformatf("%s: transmit code rate %0d %0.1f us after CFG_MODE pinned %0d (live CFG_MODE 0x%08h)",
                     modem_name[m], status_code_rate(value), to_us(cycle - start), rate, mode));
    end else begin
      progress($sformatf("%s transmits at code rate %0d", modem_name[m], rate));
    end
  end
endtask

// Commits, frames in flight at each switch and delivery gaps so far
function automatic void reneg_summary();
  reneg_cover_commits(1'b0);
  void'(reneg_gaps(0, reneg_deadline, reneg_timeout));
  void'(reneg_gaps(1, reneg_deadline, reneg_timeout));
endfunction

// Both modems must show the given levels committed, and each commit must
// have raised session_up
task automatic reneg_wait_levels(int unsigned forward, int unsigned reverse, longint unsigned limit);
  longint unsigned start = cycle;
  logic [31:0] wanted[2] = '{reneg_expected(0, forward, reverse), reneg_expected(1, forward, reverse)};
  progress($sformatf("waiting for forward %s (level %0d) and reverse %s (level %0d)",
                     reneg_describe(reneg_level(reneg_forward_phy, forward)), forward,
                     reneg_describe(reneg_level(reneg_reverse_phy, reverse)), reverse));
  while (!(reneg_committed[0] == wanted[0] && reneg_committed[1] == wanted[1] &&
           host[0].session_ups >= 1 + reneg_log[0].size() && host[1].session_ups >= 1 + reneg_log[1].size())) begin
    repeat (100) @(posedge clk);
    if (cycle - start > limit) begin
      reneg_summary();
      stall($sformatf("no renegotiation to forward level %0d and reverse level %0d within %0d clocks: A %s, B %s, %0d and %0d session_up",
                      forward, reverse, limit, reneg_show(reneg_committed[0]), reneg_show(reneg_committed[1]),
                      host[0].session_ups, host[1].session_ups));
    end
  end
  progress($sformatf("both modems committed to forward level %0d and reverse level %0d after %0.1f us",
                     forward, reverse, to_us(cycle - start)));
endtask

// Each commit moves each direction at most one level, the right way, and
// both modems go through the same levels
function automatic void reneg_check_log(int unsigned up_from);
  for (int m = 0; m < 2; m++) begin
    int unsigned forward = 0;
    int unsigned reverse = 0;
    foreach (reneg_log[m][i]) begin
      reneg_change_t change = reneg_log[m][i];
      bit up = i >= up_from;
      int step_forward = int'(change.forward) - int'(forward);
      int step_reverse = int'(change.reverse) - int'(reverse);
      int allowed = up ? -1 : 1;
      if (!(step_forward == 0 || step_forward == allowed) || !(step_reverse == 0 || step_reverse == allowed) ||
          step_forward == 0 && step_reverse == 0) begin
        fail($sformatf("%s: commit %0d went from forward %0d and reverse %0d to %0d and %0d, %s one level at a time expected",
                       modem_name[m], i + 1, forward, reverse, change.forward, change.reverse,
                       up ? "up" : "down"));
      end
      if (m == 1 && i < reneg_log[0].size() &&
          (change.forward != reneg_log[0][i].forward || change.reverse != reneg_log[0][i].reverse)) begin
        fail($sformatf("commit %0d: A at forward %0d and reverse %0d, B at %0d and %0d", i + 1,
                       reneg_log[0][i].forward, reneg_log[0][i].reverse, change.forward, change.reverse));
      end
      forward = change.forward;
      reverse = change.reverse;
    end
    if (host[m].session_ups != 1 + reneg_log[m].size()) begin
      fail($sformatf("%s: %0d session_up interrupts for %0d commits", modem_name[m], host[m].session_ups,
                     1 + reneg_log[m].size()));
    end
    if (reneg_switch_cycle[m].size() != reneg_log[m].size()) begin
      fail($sformatf("%s switched %0d times for %0d renegotiations, so a switch reverted",
                     modem_name[m], reneg_switch_cycle[m].size(), reneg_log[m].size()));
    end
  end
  if (reneg_log[0].size() != reneg_log[1].size()) begin
    fail($sformatf("A committed %0d renegotiations, B %0d", reneg_log[0].size(), reneg_log[1].size()));
  end
endfunction

// Frames in flight at the switch that led to a commit of modem m
function automatic int reneg_flight_at(int unsigned m, int unsigned index, longint unsigned commit);
  int found = -1;
  if (reneg_switch_cycle[m].size() == reneg_log[m].size()) return int'(reneg_switch_flight[m][index]);
  foreach (reneg_switch_cycle[m][k]) if (reneg_switch_cycle[m][k] < commit) found = int'(reneg_switch_flight[m][k]);
  return found;
endfunction

// Sample the cover points of each commit, and check that A had its window
// full when it first switched down in the forward direction. A later switch
// down may come one frame short, because the peer's last PLCW before its own
// switch can free a place that A has no time to fill.
function automatic void reneg_cover_commits(bit require_full);
  int unsigned levels[2] = '{0, 0};
  bit first_down = 1'b1;
  foreach (reneg_log[0][i]) begin
    reneg_change_t change = reneg_log[0][i];
    int unsigned now[2] = '{change.forward, change.reverse};
    for (int direction = 0; direction < 2; direction++) begin
      int flight = reneg_flight_at(direction, i, change.cycle);
      int unsigned window = setup[direction].window;
      if (now[direction] == levels[direction]) continue;
      cover_reneg_direction = direction;
      cover_reneg_move = now[direction] < levels[direction];
      cover_reneg_full = flight >= int'(window);
      cover_reneg_forward = direction == 0 ? cover_reneg_move : 2;
      cover_reneg_reverse = direction == 1 ? cover_reneg_move : 2;
      cover_reneg_forward_full = direction == 0 && !cover_reneg_move ? cover_reneg_full : 2;
      cover_reneg_reverse_full = direction == 1 && !cover_reneg_move ? cover_reneg_full : 2;
      renegotiation_cover.sample();
      note($sformatf("commit %0d: %s direction %s from level %0d to %0d, %0d of %0d frames in flight at the switch",
                     i + 1, direction == 0 ? "forward" : "reverse", cover_reneg_move ? "up" : "down",
                     levels[direction], now[direction], flight, window));
      if (direction == 0 && !cover_reneg_move && require_full && first_down && !cover_reneg_full) begin
        fail($sformatf("commit %0d: A switched down with %0d SEQ frames in flight, window %0d", i + 1, flight,
                       window));
      end
      if (direction == 0 && !cover_reneg_move) first_down = 1'b0;
    end
    levels = now;
  end
endfunction

// Gaps in the SEQ delivery of one direction while frames were outstanding.
// A switch takes at most one switch deadline, and the go-back that follows
// at most one sender timeout, so a gap across n commits may last n switch
// deadlines and n + 2 sender timeouts. The second ladder step can begin
// before the first has recovered its frames, and one gap then spans both.
function automatic longint unsigned reneg_gap_bound(int unsigned commits, longint unsigned deadline,
                                                    longint unsigned timeout);
  int unsigned n = commits == 0 ? 1 : commits;
  return n * (deadline + timeout) + 2 * timeout;
endfunction

function automatic longint unsigned reneg_gaps(int unsigned s, longint unsigned deadline, longint unsigned timeout);
  mg_top_stream stream = board.streams[s][0];
  longint unsigned previous = 0;
  longint unsigned worst = 0;
  foreach (stream.sent[i]) begin
    mg_top_frame frame = stream.sent[i];
    longint unsigned from;
    longint unsigned gap;
    int unsigned commits = 0;
    longint unsigned bound;
    if (frame.delivered == 0) continue;
    from = previous > frame.submit_cycle ? previous : frame.submit_cycle;
    gap = frame.deliver_cycle > from ? frame.deliver_cycle - from : 0;
    foreach (reneg_log[0][k]) begin
      if (reneg_log[0][k].cycle >= from && reneg_log[0][k].cycle < frame.deliver_cycle) commits++;
    end
    bound = reneg_gap_bound(commits, deadline, timeout);
    if (gap > worst) worst = gap;
    if (commits > 0) begin
      note($sformatf("%s: gap of %0.1f us across %0d commits, from clock %0d to %0d, bound %0.1f us", stream.name,
                     to_us(gap), commits, from, frame.deliver_cycle, to_us(bound)));
    end
    if (gap > bound) begin
      fail($sformatf("%s: no SEQ delivery for %0.1f us before %s, bound %0.1f us", stream.name, to_us(gap),
                     frame.describe(), to_us(bound)));
    end
    previous = frame.deliver_cycle;
  end
  progress($sformatf("%s: longest gap in delivery %0.1f us", stream.name, to_us(worst)));
  return worst;
endfunction

// EXP frames from A arrive on every parameter set the session used
function automatic void reneg_check_exp();
  mg_top_stream stream = board.streams[0][1];
  longint unsigned edges[$];
  edges.push_back(reneg_traffic_start);
  foreach (reneg_log[0][i]) edges.push_back(reneg_log[0][i].cycle);
  edges.push_back(cycle);
  for (int k = 0; k + 1 < edges.size(); k++) begin
    int unsigned arrived = 0;
    foreach (stream.sent[i]) begin
      if (stream.sent[i].delivered > 0 && stream.sent[i].deliver_cycle >= edges[k] &&
          stream.sent[i].deliver_cycle < edges[k+1]) arrived++;
    end
    note($sformatf("A to B EXP: %0d frames arrived between clocks %0d and %0d", arrived, edges[k], edges[k+1]));
    if (arrived == 0) fail($sformatf("no EXP frame from A arrived between clocks %0d and %0d", edges[k], edges[k+1]));
  end
endfunction

// Airtime in microseconds of the longest block A sends here, a one-block
// frame of up to 72 bytes on air (K' = 768 at rate 1/2, which every commit
// starts at): 64 marker, 32 header and 1,536 codeblock bits
function automatic real reneg_block_us(reneg_phy_t phy_value);
  real symbols = 1632.0 / (reneg_one_bit(phy_value.modulation) ? 1.0 : 2.0);
  real msym_per_r = IS_SMALL ? 4.0 : 25.0;
  return symbols * real'(phy_value.div) / msym_per_r;
endfunction

// EXP frames from A flow again soon after every commit. Once both sides
// have committed, an EXP frame waits at most one EXP period to be queued and
// two to cover one lost on the old parameters. It then goes on air behind
// the three blocks mg_tx may hold, the SEQ frame in progress and a control
// block before each frame block, and one more block covers decoding and
// delivery, so eight blocks at A's new level and the one-way delay follow.
function automatic void reneg_check_resume(longint unsigned one_way_us, longint unsigned exp_period);
  mg_top_stream stream = board.streams[0][1];
  foreach (reneg_log[0][i]) begin
    longint unsigned commit = reneg_log[0][i].cycle;
    longint unsigned first = 0;
    reneg_phy_t level = reneg_level(reneg_forward_phy, reneg_log[0][i].forward);
    longint unsigned blocks = longint'($ceil(8.0 * reneg_block_us(level) * real'(CLOCKS_PER_US)));
    longint unsigned bound = one_way_us * CLOCKS_PER_US + 2 * exp_period + blocks;
    if (i < reneg_log[1].size() && reneg_log[1][i].cycle > commit) commit = reneg_log[1][i].cycle;
    foreach (stream.sent[k]) begin
      if (stream.sent[k].delivered > 0 && stream.sent[k].deliver_cycle >= commit &&
          (first == 0 || stream.sent[k].deliver_cycle < first)) first = stream.sent[k].deliver_cycle;
    end
    if (first == 0) begin
      fail($sformatf("commit %0d: no EXP frame from A arrived after both modems committed", i + 1));
    end else begin
      note($sformatf("commit %0d: first EXP frame from A %0.1f us after both modems committed at %s, bound %0.1f us",
                     i + 1, to_us(first - commit), reneg_describe(level), to_us(bound)));
      if (first - commit > bound) begin
        fail($sformatf("commit %0d: EXP traffic from A resumed %0.1f us after both modems committed, bound %0.1f us",
                       i + 1, to_us(first - commit), to_us(bound)));
      end
    end
  end
endfunction

// Common setup: thresholds from the plusargs, both modems free to
// renegotiate, and the Es/N0 of each phase checked against the ladder
task automatic reneg_setup(bit pinned, output int unsigned start_tenths[2], output int unsigned down_tenths[2],
                           output int unsigned up_tenths[2], output int unsigned down_target[2],
                           output int unsigned up_target[2]);
  int least = 1000;
  int unsigned min_margin = arg("min_margin", 4);
  modem_setup();
  lengths.min_length = 1;
  lengths.max_length = arg("fill_len", 60);
  lengths.edge_percent = 0;
  reneg_adapt = {8'(arg("reneg_hold_ms", 1)), 4'h0, 4'(arg("adapt_reports", 4)), 8'(arg("adapt_down", 90)),
                 8'(arg("adapt_up", 96))};
  reneg_forward_phy = setup[0].fwd_phy;
  reneg_reverse_phy = setup[0].rev_phy;
  for (int m = 0; m < 2; m++) begin
    setup[m].pin_params = pinned;
    setup[m].adapt = reneg_adapt;
    setup[m].code_rate = RATE_1_2;
    host[m].follow_commits = 1'b1;
  end

  // Plan the levels from the thresholds and the ladder
  for (int d = 0; d < 2; d++) begin
    logic [31:0] programmed = d == 0 ? reneg_forward_phy : reneg_reverse_phy;
    string name = d == 0 ? "forward" : "reverse";
    int margin;
    start_tenths[d] = arg("esn0_tenths", 120);
    down_tenths[d] = arg(d == 0 ? "down_forward_tenths" : "down_reverse_tenths", start_tenths[d]);
    up_tenths[d] = arg(d == 0 ? "up_forward_tenths" : "up_reverse_tenths", down_tenths[d]);
    if (reneg_walk(programmed, real'(start_tenths[d]) / 10.0, 0, 1'b0, margin) != 0) begin
      $fatal(1, "the %s direction is low at the start Es/N0", name);
    end
    if (margin < least) least = margin;
    down_target[d] = reneg_walk(programmed, real'(down_tenths[d]) / 10.0, 0, 1'b0, margin);
    if (margin < least) least = margin;
    up_target[d] = reneg_walk(programmed, real'(up_tenths[d]) / 10.0, down_target[d], 1'b1, margin);
    if (margin < least) least = margin;
    progress($sformatf("%s: %s programmed, ladder bottom at level %0d; Es/N0 %0.1f dB then %0.1f dB gives level %0d, then %0.1f dB gives level %0d",
                       name, reneg_describe(reneg_level(programmed, 0)), reneg_bottom(programmed),
                       real'(start_tenths[d]) / 10.0, real'(down_tenths[d]) / 10.0, down_target[d],
                       real'(up_tenths[d]) / 10.0, up_target[d]));
  end
  progress($sformatf("CFG_ADAPT 0x%08h: hold %0d ms, codes down %0d and up %0d; least margin %0d codes",
                     reneg_adapt, reneg_adapt[31:24], reneg_adapt[15:8], reneg_adapt[7:0], least));
  if (least < int'(min_margin)) $fatal(1, "the Es/N0 plan comes within %0d codes of a threshold", least);
  if (down_target[0] == 0) $fatal(1, "the Es/N0 plan moves the forward direction nowhere");
endtask

function automatic void reneg_check_start();
  for (int m = 0; m < 2; m++) begin
    logic [31:0] wanted = reneg_expected(m, 0, 0);
    if (reneg_seen[m] !== wanted) begin
      fail($sformatf("%s: PHY_IN_USE %s at the first commit, expected %s", modem_name[m], reneg_show(reneg_seen[m]),
                     reneg_show(wanted)));
    end
  end
endfunction

// The window fills at the session parameters, the forward channel drops
// until the ladder goes down, then rises until it comes back up
task automatic reneg_ladder_test();
  int unsigned start_tenths[2];
  int unsigned down_tenths[2];
  int unsigned up_tenths[2];
  int unsigned down_target[2];
  int unsigned up_target[2];
  int unsigned up_from;
  int unsigned steps;
  int unsigned window;
  int unsigned one_way_us;
  longint unsigned step_us;
  longint unsigned timeout_us;
  longint unsigned start;
  bit require_full = arg("require_full", 1);

  reneg_setup(1'b0, start_tenths, down_tenths, up_tenths, down_target, up_target);
  window = setup[0].window;
  one_way_us = (arg("delay", 300) + arg("extra_delay", 0)) * CLKS_PER_SAMPLE / CLOCKS_PER_US;

  // A renegotiation waits for the hold, then an answer and a commit within
  // a switch deadline each, and may be delayed by a recovery time
  step_us = arg("step_us", 1000 * longint'(reneg_adapt[31:24]) + 2 * longint'(setup[0].switch_deadline_us) +
                           longint'(setup[0].recovery_us) + 4 * one_way_us);
  timeout_us = reneg_sender_timeout(down_target[0], down_target[1]);
  reneg_deadline = longint'(setup[0].switch_deadline_us) * CLOCKS_PER_US;
  reneg_timeout = timeout_us * CLOCKS_PER_US;
  stall_limit = reneg_gap_bound(2, reneg_deadline, reneg_timeout) + 2_000_000;
  progress($sformatf("one-way delay %0d us, sender timeout in force up to %0d us, delivery gap bound %0.1f us across one commit",
                     one_way_us, timeout_us, to_us(reneg_gap_bound(1, reneg_deadline, reneg_timeout))));

  e2e_bring_up();
  reneg_watch();
  reneg_check_start();
  reneg_add_delay(arg("extra_delay", 0));
  reneg_feed();

  // Fill the window at the session parameters
  start = cycle;
  while (require_full && in_flight_max[0] < window) begin
    @(posedge clk);
    if (cycle - start > arg("fill_limit", 20_000_000)) stall($sformatf("A never filled its window of %0d", window));
  end
  if (!require_full) repeat (arg("settle", 100_000)) @(posedge clk);
  progress($sformatf("A has had up to %0d SEQ frames in flight", in_flight_max[0]));

  // Down the ladder
  reneg_set_channel(0, down_tenths[0]);
  if (down_tenths[1] != start_tenths[1]) reneg_set_channel(1, down_tenths[1]);
  steps = down_target[0] > down_target[1] ? down_target[0] : down_target[1];
  reneg_wait_levels(down_target[0], down_target[1], steps * step_us * CLOCKS_PER_US);
  up_from = reneg_log[0].size();

  // Up again, uncoded so the direction can be high
  for (int m = 0; m < 2; m++) begin
    setup[m].code_rate = RATE_UNCODED;
    regs[m].wr(CFG_MODE, setup[m].mode());
  end
  reneg_wait_code_rate(RATE_UNCODED, arg("rate_wait", 1_000_000));
  reneg_set_channel(0, up_tenths[0]);
  if (up_tenths[1] != down_tenths[1]) reneg_set_channel(1, up_tenths[1]);
  steps = down_target[0] - up_target[0] > down_target[1] - up_target[1] ? down_target[0] - up_target[0]
                                                                          : down_target[1] - up_target[1];
  reneg_wait_levels(up_target[0], up_target[1], steps * step_us * CLOCKS_PER_US);

  // No further renegotiation once the ladder has settled
  repeat (arg("dwell_us", 1000 * reneg_adapt[31:24] + 2 * one_way_us + 1000) * CLOCKS_PER_US) @(posedge clk);
  reneg_feeding = 1'b0;
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  reneg_watching = 1'b0;
  repeat (2 * arg("watch_period", 1000) + 200) @(posedge clk);

  reneg_check_log(up_from);
  reneg_cover_commits(require_full);
  void'(reneg_gaps(0, reneg_deadline, reneg_timeout));
  void'(reneg_gaps(1, reneg_deadline, reneg_timeout));
  reneg_check_exp();
  reneg_check_resume(one_way_us, arg("exp_period", 100_000));
  if (host[0].session_ends + host[1].session_ends != ends_at_commit) fail("the session ended during renegotiation");
  progress($sformatf("cover: renegotiation %0.0f%%", renegotiation_cover.get_inst_coverage()));

  // Frames lost in a switch with the window full come back only by go-back
  e2e_finish(require_full);
endtask

// With CFG_MODE bit 4 set, or a hold of 0, the same fall of the channel
// leaves the parameters alone
task automatic reneg_still_test();
  int unsigned start_tenths[2];
  int unsigned down_tenths[2];
  int unsigned up_tenths[2];
  int unsigned down_target[2];
  int unsigned up_target[2];
  int unsigned hold_ms;
  bit pinned = arg("pin", 1);

  reneg_setup(pinned, start_tenths, down_tenths, up_tenths, down_target, up_target);
  hold_ms = reneg_adapt[31:24] == 0 ? 1 : reneg_adapt[31:24];
  progress($sformatf("CFG_MODE bit 4 %0d, hold %0d ms: forward level %0d expected if renegotiation ran",
                     pinned, reneg_adapt[31:24], down_target[0]));

  e2e_bring_up();
  reneg_watch();
  reneg_check_start();
  reneg_feed();
  repeat (arg("settle", 100_000)) @(posedge clk);
  reneg_set_channel(0, down_tenths[0]);
  if (down_tenths[1] != start_tenths[1]) reneg_set_channel(1, down_tenths[1]);
  repeat (arg("observe_us", 1000 * hold_ms + 2000) * CLOCKS_PER_US) @(posedge clk);
  progress("observation over");

  reneg_feeding = 1'b0;
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  reneg_watching = 1'b0;
  repeat (2 * arg("watch_period", 1000) + 200) @(posedge clk);
  for (int m = 0; m < 2; m++) begin
    if (reneg_log[m].size() != 0 || reneg_switch_cycle[m].size() != 0) begin
      fail($sformatf("%s switched %0d times and committed %0d new parameter sets", modem_name[m],
                     reneg_switch_cycle[m].size(), reneg_log[m].size()));
    end
    if (host[m].session_ups != 1) fail($sformatf("%s: %0d session_up interrupts", modem_name[m], host[m].session_ups));
  end
  if (host[0].session_ends + host[1].session_ends != ends_at_commit) fail("the session ended");
  e2e_finish(1'b0);
endtask

// Frames flow as soon as both sides have committed. Traffic is queued when
// both hosts have seen session_up, and the first frame each way must arrive
// within one sender timeout in force, well inside the switch deadline.
task automatic reneg_resume_test();
  longint unsigned start;
  longint unsigned first[2] = '{0, 0};
  longint unsigned bound;
  modem_setup();
  e2e_bring_up();
  bound = reneg_timeout_level0() * CLOCKS_PER_US;
  start = cycle;
  progress($sformatf("both modems committed, switch deadline %0d us; first frames expected within %0.1f us",
                     setup[0].switch_deadline_us, to_us(bound)));
  traffic = 1'b1;
  for (int m = 0; m < 2; m++) e2e_queue(m, arg("frames", 8), arg("exp_frames", 2));
  while (first[0] == 0 || first[1] == 0) begin
    @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (first[s] == 0 && board.streams[s][0].delivered + board.streams[s][1].delivered > 0) begin
        first[s] = cycle;
        progress($sformatf("first frame from %s arrived %0.1f us after both modems committed", modem_name[s],
                           to_us(cycle - start)));
      end
    end
    if (cycle - start > 10 * bound + 4_000_000) stall("no frame arrived after the commit");
  end
  for (int s = 0; s < 2; s++) begin
    if (first[s] - start > bound) begin
      fail($sformatf("frames from %s waited %0.1f us after both modems had committed, bound %0.1f us", modem_name[s],
                     to_us(first[s] - start), to_us(bound)));
    end
  end
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  e2e_finish(1'b0);
endtask

// A renegotiation whose switch fails one way. A's signal is cut from A's
// switch until both switch deadlines have passed, so B never hears A on the
// new parameters and keeps its transmitter off, and both sides revert to the
// committed parameters. The channel stays low, so the next renegotiation down
// commits. Frames flow both ways under the scoreboard throughout.
task automatic reneg_revert_test();
  int unsigned start_tenths[2];
  int unsigned down_tenths[2];
  int unsigned up_tenths[2];
  int unsigned down_target[2];
  int unsigned up_target[2];
  int unsigned switches_before;
  int unsigned reverts_before[2];
  longint unsigned cut_clocks;
  longint unsigned start;
  longint unsigned step_us;

  reneg_setup(1'b0, start_tenths, down_tenths, up_tenths, down_target, up_target);
  reneg_deadline = longint'(setup[0].switch_deadline_us) * CLOCKS_PER_US;
  reneg_timeout = reneg_sender_timeout(down_target[0], down_target[1]) * CLOCKS_PER_US;
  cut_clocks = reneg_deadline + arg("cut_margin", 100_000);
  step_us = 1000 * longint'(reneg_adapt[31:24]) + 2 * longint'(setup[0].switch_deadline_us) +
            longint'(setup[0].recovery_us);
  stall_limit = reneg_gap_bound(2, reneg_deadline, reneg_timeout) + cut_clocks + 2_000_000;
  if (longint'(setup[0].recovery_us) * CLOCKS_PER_US <= cut_clocks) begin
    $fatal(1, "recovery time %0d us within the cut of %0.1f us", setup[0].recovery_us, to_us(cut_clocks));
  end

  e2e_bring_up();
  reneg_watch();
  reneg_check_start();
  reneg_feed();
  repeat (arg("settle", 100_000)) @(posedge clk);

  // Lower the forward channel and wait for A to switch
  switches_before = mac_enter[0][mg_mac_pkg::MAC_SWITCH].size();
  for (int m = 0; m < 2; m++) reverts_before[m] = switch_reverts[m];
  reneg_set_channel(0, down_tenths[0]);
  start = cycle;
  while (mac_enter[0][mg_mac_pkg::MAC_SWITCH].size() == switches_before) begin
    @(posedge clk);
    if (cycle - start > step_us * CLOCKS_PER_US) stall("A did not switch after the forward channel fell");
  end

  // Cut A's signal past both deadlines
  channel[0].cut = 1'b1;
  progress($sformatf("A switched, its signal is cut for %0.1f us, switch deadline %0d us", to_us(cut_clocks),
                     setup[0].switch_deadline_us));
  repeat (cut_clocks) @(posedge clk);
  channel[0].cut = 1'b0;

  // Both sides are back on the committed parameters, and the session is up
  for (int m = 0; m < 2; m++) begin
    logic [31:0] value;
    logic [31:0] wanted = reneg_expected(m, 0, 0);
    regs[m].rd(PHY_IN_USE, value);
    progress($sformatf("%s after the cut: %0d reverts, PHY_IN_USE %s", modem_name[m],
                       switch_reverts[m] - reverts_before[m], reneg_show(value)));
    if (switch_reverts[m] == reverts_before[m]) fail($sformatf("%s did not revert its switch", modem_name[m]));
    if (value !== wanted) begin
      fail($sformatf("%s: PHY_IN_USE %s after the revert, expected %s", modem_name[m], reneg_show(value),
                     reneg_show(wanted)));
    end
    if (reneg_log[m].size() != 0) fail($sformatf("%s committed to new parameters in the cut", modem_name[m]));
  end

  // The channel is still low, so the next renegotiation goes down and commits
  reneg_wait_levels(down_target[0], down_target[1], 2 * step_us * CLOCKS_PER_US);

  reneg_feeding = 1'b0;
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  reneg_watching = 1'b0;
  repeat (2 * arg("watch_period", 1000) + 200) @(posedge clk);
  if (host[0].session_ends + host[1].session_ends != ends_at_commit) fail("the session ended in the revert");
`ifndef VERILATOR
  progress($sformatf("cover: session revert %0.0f%%", mac_cover.revert.get_inst_coverage()));
`endif
  e2e_finish(1'b0);
endtask

task automatic reneg_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "reneg_ladder": reneg_ladder_test();
    "reneg_still": reneg_still_test();
    "reneg_resume": reneg_resume_test();
    "reneg_revert": reneg_revert_test();
    default: found = 1'b0;
  endcase
endtask
