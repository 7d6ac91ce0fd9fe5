// End-to-end traffic tests

mg_top_check_pkg::mg_top_link_check link_check;
int unsigned in_flight_max[2];
int unsigned ends_at_commit = 0;
logic [31:0] arq_seen[2];
bit arq_watching = 1'b0;

task automatic e2e_progress(longint unsigned period);
  fork
    forever begin
      repeat (period) @(posedge clk);
      if (board == null) continue;
      progress($sformatf("A to B %0d of %0d SEQ and %0d EXP delivered, B to A %0d of %0d SEQ and %0d EXP",
                         board.streams[0][0].delivered, board.streams[0][0].sent.size(),
                         board.streams[0][1].delivered, board.streams[1][0].delivered,
                         board.streams[1][0].sent.size(), board.streams[1][1].delivered));
    end
  join_none
endtask

// Frames in flight on both sides, from ARQ_STATE, never above the window
task automatic arq_monitor();
  arq_watching = 1'b1;
  fork
    begin
      int unsigned period = arg("arq_period", 2000);
      while (arq_watching) begin
        repeat (period) @(posedge clk);
        for (int m = 0; m < 2; m++) begin
          logic [31:0] value;
          int unsigned flight;
          int unsigned window = setup[m].window == 0 ? 1 : setup[m].window;
          if (rst_n[m] !== 1'b1) continue;
          regs[m].rd(ARQ_STATE, value);
          arq_seen[m] = value;
          flight = 8'(value[7:0] - value[15:8]);
          if (flight > in_flight_max[m]) in_flight_max[m] = flight;
          if (flight > window) begin
            fail($sformatf("%s: %0d SEQ frames in flight with a window of %0d (ARQ_STATE 0x%08h)",
                           modem_name[m], flight, window, value));
          end
        end
      end
    end
  join_none
endtask

// Bring up the session, then follow it with the link model
task automatic e2e_bring_up();
  progress($sformatf("test %s: bring-up starts", test_name));
  e2e_progress(arg("progress", 1_000_000));
  bring_up();
  progress("session committed on both sides");
  link_check = new(host[0], host[1]);
  board.observers.push_back(link_check);
  link_check.attach(board);

  // Start the stall watchdog's window with the traffic, not at reset
  board.last_progress = cycle;
  ends_at_commit = host[0].session_ends + host[1].session_ends;
  in_flight_max = '{0, 0};
  arq_monitor();
endtask

function automatic mg_top_frame e2e_frame(bit exp, int unsigned m, int unsigned length);
  mg_top_frame frame = new(exp, m, length);
  if (exp) host[m].queue_exp(frame);
  else host[m].queue_seq(frame);
  return frame;
endfunction

// Frames of the current phase, SEQ and EXP, by source
mg_top_frame queued_seq[2][$];
mg_top_frame queued_exp[2][$];

// V(S) of each sender when the frames of the phase were queued
int unsigned seq_base[2];

// SEQ frames first, then EXP frames, so the EXP frames must overtake. The
// first two SEQ frames take the shortest and longest lengths of the phase.
task automatic e2e_queue(int unsigned m, int unsigned seq_frames, int unsigned exp_frames);
  logic [31:0] state;
  regs[m].rd(ARQ_STATE, state);
  seq_base[m] = state[7:0];
  for (int i = 0; i < seq_frames; i++) begin
    int unsigned length = i == 0 ? lengths.min_length : i == 1 ? lengths.max_length : lengths.pick();
    queued_seq[m].push_back(e2e_frame(1'b0, m, length));
  end
  for (int i = 0; i < exp_frames; i++) queued_exp[m].push_back(e2e_frame(1'b1, m, lengths.pick()));
  host[m].kick = 1'b1;
endtask

// An EXP frame goes ahead of SEQ frames not yet sent. Queued together, at
// most the SEQ quota and the frame on air can be delivered before it.
function automatic void check_exp_ahead(int unsigned m);
  int unsigned allowance = mg_pkg::BUFS_SEQ + 2;
  int unsigned checked = 0;
  if (queued_seq[m].size() <= allowance) return;
  foreach (queued_exp[m][i]) begin
    mg_top_frame frame = queued_exp[m][i];
    int unsigned earlier = 0;
    if (frame.delivered == 0) continue;
    foreach (queued_seq[m][k]) begin
      if (queued_seq[m][k].delivered > 0 && queued_seq[m][k].deliver_cycle < frame.deliver_cycle) earlier++;
    end
    checked++;
    if (earlier > allowance) begin
      fail($sformatf("%s arrived after %0d SEQ frames queued before it, at most %0d expected",
                     frame.describe(), earlier, allowance));
    end
  end
  if (queued_exp[m].size() > 0 && checked == 0) fail("no EXP frame arrived, so its priority went unchecked");
  else note($sformatf("EXP priority checked on %0d frames behind %0d SEQ frames", checked, queued_seq[m].size()));
endfunction

// ---------------------------------------------------------------------------
// Hits aimed at SEQ frame blocks on air
// ---------------------------------------------------------------------------

localparam int unsigned AIM_START = 0;
localparam int unsigned AIM_CONTINUATION = 1;
localparam real TURN = 2.0 * 3.14159265358979323846;

int unsigned aimed_phases = 0;
int unsigned traffic_epoch = 0;

// Block kind a dropout was seen to hit, and the quarter turns of a slip
// with the go-back that resent its frame
int unsigned cover_block;
int unsigned cover_turn;
bit cover_go_back;

covergroup corner_drop_cover;
  block: coverpoint cover_block {bins start = {AIM_START}; bins continuation = {AIM_CONTINUATION};}
endgroup

covergroup corner_slip_cover;
  turn: coverpoint cover_turn {bins quarter = {1}; bins half = {2};}
  go_back: coverpoint cover_go_back {bins across = {1};}
  turn_by_go_back: cross turn, go_back;
endgroup

// Window filled with the return path cut, a go-back across sequence wrap,
// and maximum-length frames delivered at each code rate
bit cover_plcw_full;
bit cover_wrap_spanned;
int unsigned cover_max_rate;

covergroup corner_plcw_cover;
  window: coverpoint cover_plcw_full {bins full = {1};}
endgroup

covergroup corner_wrap_cover;
  go_back: coverpoint cover_wrap_spanned {bins across = {1};}
endgroup

covergroup corner_max_frame_cover;
  rate: coverpoint cover_max_rate {
    bins uncoded = {RATE_UNCODED};
    bins rate_1_2 = {RATE_1_2};
    bins rate_2_3 = {RATE_2_3};
    bins rate_4_5 = {RATE_4_5};
  }
endgroup

corner_drop_cover drop_cover = new();
corner_slip_cover slip_cover = new();
corner_plcw_cover plcw_cover = new();
corner_wrap_cover wrap_cover = new();
corner_max_frame_cover max_frame_cover = new();

// Under Verilator the bins go to its coverage file, because it has no
// coverage methods on a coverpoint
`ifndef VERILATOR
// Print the corner-case cover points for the coverage report
final begin
  $display("cover point corner_drop_cover.block %0.1f", drop_cover.block.get_inst_coverage());
  $display("cover point corner_slip_cover.turn %0.1f", slip_cover.turn.get_inst_coverage());
  $display("cover point corner_slip_cover.turn_by_go_back %0.1f", slip_cover.turn_by_go_back.get_inst_coverage());
  $display("cover point corner_plcw_cover.window %0.1f", plcw_cover.window.get_inst_coverage());
  $display("cover point corner_wrap_cover.go_back %0.1f", wrap_cover.go_back.get_inst_coverage());
  $display("cover point corner_max_frame_cover.rate %0.1f", max_frame_cover.rate.get_inst_coverage());
end
`endif

// Symbols of one block on air
function automatic int unsigned block_symbols(int unsigned rate, int unsigned size);
  int unsigned information = 512 + 256 * size;
  int unsigned modulation = arg("mod", MOD_QPSK);
  int unsigned coded;
  case (rate)
    RATE_1_2: coded = 2 * information;
    RATE_2_3: coded = 3 * information / 2;
    RATE_4_5: coded = 5 * information / 4;
    default: coded = information;
  endcase
  return (96 + coded) / ((modulation == MOD_QPSK || modulation == MOD_DQPSK) ? 2 : 1);
endfunction

// Symbols of each block of a frame, segmented by the link model
function automatic void frame_symbols(mg_top_frame frame, int unsigned rate, ref int unsigned symbols[$]);
  mg_link_model_pkg::link_frame model = new();
  mg_link_model_pkg::link_block blocks[$];
  model.fill_random(frame.length());
  model.to_blocks(mg_pkg::mg_rate_e'(rate), blocks);
  symbols.delete();
  foreach (blocks[i]) symbols.push_back(block_symbols(rate, int'(blocks[i].hdr.size)));
endfunction

// Span of symbols after a frame's first send that holds the part aimed at.
// When the send is seen, the transmitter can still hold two full blocks
// ahead of the frame and a control block can go in front, so only the span
// from the latest start of block 1 to the earliest end of the frame surely
// carries its continuation blocks (control blocks may still fall between
// them). The start block is aimed where it falls with the transmitter full,
// which is an estimate.
function automatic bit aim_span(int unsigned rate, int unsigned part, ref int unsigned symbols[$],
                                output int unsigned first, output int unsigned last);
  int unsigned full = block_symbols(rate, 2);
  int unsigned control = block_symbols(rate, 0);
  int unsigned total = 0;
  foreach (symbols[i]) total += symbols[i];
  if (part == AIM_START) begin
    first = 2 * full;
    last = first + symbols[0];
    return symbols.size() > 1;
  end
  first = 2 * full + control + symbols[0];
  last = total;
  return last > first + full;
endfunction

// Wait for the first send of the next SEQ frame of sender m that holds the
// part aimed at, then drop its signal for half a block there, or turn its
// carrier phase there when radians is not zero. The settle cycle is when
// the whole frame and two more blocks have reached the receiver.
task automatic aim_hit(int unsigned m, int unsigned part, real radians, output mg_top_frame target,
                       output longint unsigned hit_cycle, output longint unsigned settle_cycle);
  real samples_per_symbol = real'(SAMPLE_HZ) * real'(session_div) / real'(SYM_RATE_MAX_HZ);
  int unsigned rate = setup[m].code_rate;
  int unsigned full = block_symbols(rate, 2);
  longint unsigned length = longint'(real'(full) * samples_per_symbol / 2.0);
  int unsigned epoch = traffic_epoch;
  int unsigned taken;
  logic [31:0] value;
  target = null;
  hit_cycle = 0;
  settle_cycle = 0;
  regs[m].rd(ARQ_STATE, value);
  taken = 8'(value[7:0] - seq_base[m]);
  while (traffic && epoch == traffic_epoch && taken < queued_seq[m].size()) begin
    int unsigned symbols[$];
    int unsigned first;
    int unsigned last;
    int unsigned now_taken;
    int unsigned total = 0;
    longint unsigned later;

    // Poll V(S) until it steps past a frame
    repeat (64) @(posedge clk);
    regs[m].rd(ARQ_STATE, value);
    if (!traffic || epoch != traffic_epoch) break;
    now_taken = 8'(value[7:0] - seq_base[m]);
    if (now_taken == taken || now_taken > queued_seq[m].size()) continue;
    taken = now_taken;
    frame_symbols(queued_seq[m][taken-1], rate, symbols);
    if (!aim_span(rate, part, symbols, first, last)) continue;

    // Hit the middle of the span
    later = longint'(real'(first + last) / 2.0 * samples_per_symbol);
    if (radians == 0.0) channel[m].drop_sent(later - length / 2, length);
    else channel[m].jump_sent(later, radians);
    target = queued_seq[m][taken-1];
    foreach (symbols[i]) total += symbols[i];
    hit_cycle = cycle + (channel[m].output_of(later) - channel[m].outputs) * CLKS_PER_SAMPLE;
    settle_cycle = hit_cycle + longint'(real'(total + 2 * full) * samples_per_symbol) * CLKS_PER_SAMPLE;
    note($sformatf("%s first sent with V(S) %0d, %0d blocks: %s aimed %0d symbols on at its %s, reaching %s at clock %0d",
                   target.describe(), 8'(value[7:0] - 1), symbols.size(),
                   radians == 0.0 ? $sformatf("dropout of %0d samples", length) :
                                    $sformatf("phase jump of %0.2f turn", radians / TURN),
                   (first + last) / 2, part == AIM_START ? "start block" : "continuation blocks",
                   modem_name[1-m], hit_cycle));
    return;
  end
endtask

// Counter changes between two readings
function automatic int unsigned delta(int unsigned earlier[NUM_COUNTERS], int unsigned later[NUM_COUNTERS],
                                      logic [15:0] addr);
  return later[counter_index(addr)] - earlier[counter_index(addr)];
endfunction

// One dropout aimed at a SEQ frame of sender m, sorted by the receiver's
// counters. A continuation block lost drops the frame being assembled, as a
// partial drop, or as a length error when its header was misread. A start
// block lost drops nothing that is counted, because the continuation blocks
// that follow find no frame, so it shows as a coded block failing its
// syndrome with no frame dropped and no bad control block, or, when the
// dropout hid the whole block, as the aimed frame missing at the settle time
// with no frame cut short and no CRC error.
task automatic aimed_dropout(int unsigned m, int unsigned part, output bit seq_hit);
  int unsigned peer = 1 - m;
  int unsigned earlier[NUM_COUNTERS];
  int unsigned later[NUM_COUNTERS];
  mg_top_frame target;
  longint unsigned hit_cycle;
  longint unsigned settle_cycle;
  int unsigned epoch = traffic_epoch;
  int unsigned partial;
  int unsigned uncorrectable;
  int unsigned header_bad;
  int unsigned length_error;
  int unsigned crc_error;
  int unsigned control;
  bit coded = setup[m].code_rate != RATE_UNCODED;
  seq_hit = 1'b0;
  aim_hit(m, part, 0.0, target, hit_cycle, settle_cycle);
  if (target == null) begin
    note($sformatf("no SEQ frame from %s left to aim a dropout at", modem_name[m]));
    return;
  end
  host[peer].read_counters(earlier);
  while (cycle < settle_cycle && traffic && epoch == traffic_epoch) @(posedge clk);
  host[peer].read_counters(later);

  // Sort by the receiver's counters
  partial = delta(earlier, later, CNT_PARTIAL_DROP);
  uncorrectable = delta(earlier, later, CNT_BLK_UNCORRECTABLE);
  header_bad = delta(earlier, later, CNT_HDR_BAD);
  length_error = delta(earlier, later, CNT_LEN_ERROR) + delta(earlier, later, CNT_ADDR_MISMATCH);
  crc_error = delta(earlier, later, CNT_CRC_ERROR);
  control = delta(earlier, later, CNT_CTRL_BAD);
  note($sformatf("%s after the aimed dropout: %0d partial drops, %0d uncorrectable blocks, %0d bad headers, %0d length or address errors, %0d CRC errors, %0d bad control blocks",
                 modem_name[peer], partial, uncorrectable, header_bad, length_error, crc_error, control));
  if (partial > 0 || length_error > 0 || (!coded && part == AIM_CONTINUATION && crc_error > 0)) begin
    cover_block = AIM_CONTINUATION;
    seq_hit = 1'b1;
  end else if (crc_error == 0 && control == 0
               && (coded && uncorrectable > 0 || part == AIM_START && target.delivered == 0)) begin
    cover_block = AIM_START;
    seq_hit = 1'b1;
  end
  if (seq_hit) drop_cover.sample();
  note($sformatf("aimed dropout from %s %s", modem_name[m],
                 !seq_hit ? "met no SEQ frame block that the counters show" :
                 cover_block == AIM_START ? "met a frame start block" : "met a frame continuation block"));
endtask

// Aimed dropouts of one phase, each direction on its own. The part aimed
// at alternates between directions and phases.
task automatic e2e_aimed(int unsigned count);
  int unsigned phase = aimed_phases++;
  if (count == 0) return;
  fork
    for (int i = 0; i < count; i++) begin
      bit seq_hit;
      aimed_dropout(0, (phase + i) % 2 == 0 ? AIM_CONTINUATION : AIM_START, seq_hit);
    end
    for (int i = 0; i < count; i++) begin
      bit seq_hit;
      aimed_dropout(1, (phase + i) % 2 == 0 ? AIM_START : AIM_CONTINUATION, seq_hit);
    end
  join
endtask

// One phase jump of the given turn aimed at continuation blocks of a SEQ
// frame of sender m. The jump can meet a control block between two blocks of
// the frame, or the last part of a block, whose turned symbols the decoder
// corrects, so it is aimed again at the next frame until a frame was lost.
task automatic slip_one(int unsigned m, real turns);
  int unsigned peer = 1 - m;
  int unsigned attempts = arg("slip_attempts", 3);
  for (int attempt = 1; attempt <= attempts; attempt++) begin
    int unsigned receiver_before[NUM_COUNTERS];
    int unsigned receiver_after[NUM_COUNTERS];
    int unsigned sender_before[NUM_COUNTERS];
    int unsigned sender_after[NUM_COUNTERS];
    mg_top_frame target;
    longint unsigned hit_cycle;
    longint unsigned settle_cycle;
    longint unsigned start;
    int unsigned slips;
    int unsigned failed;
    int unsigned control;
    int unsigned partial;
    int unsigned header_bad;
    int unsigned marker_lost;
    int unsigned lock_lost;
    int unsigned go_backs;
    int unsigned resent;

    aim_hit(m, AIM_CONTINUATION, turns * TURN, target, hit_cycle, settle_cycle);
    if (target == null) begin
      fail($sformatf("no SEQ frame from %s left to aim a phase jump of %0.2f turn at", modem_name[m], turns));
      return;
    end
    host[peer].read_counters(receiver_before);
    host[m].read_counters(sender_before);

    // Wait for the frame to arrive, resent if it was lost
    start = cycle;
    while (target.delivered == 0 || cycle < settle_cycle) begin
      @(posedge clk);
      if (cycle - start > arg("slip_limit", 8_000_000)) break;
    end
    host[peer].read_counters(receiver_after);
    host[m].read_counters(sender_after);
    slips = delta(receiver_before, receiver_after, CNT_CYCLE_SLIP);
    failed = delta(receiver_before, receiver_after, CNT_BLK_UNCORRECTABLE);
    if (setup[m].code_rate == RATE_UNCODED) failed = delta(receiver_before, receiver_after, CNT_CRC_ERROR);
    control = delta(receiver_before, receiver_after, CNT_CTRL_BAD);
    header_bad = delta(receiver_before, receiver_after, CNT_HDR_BAD);
    partial = delta(receiver_before, receiver_after, CNT_PARTIAL_DROP);
    marker_lost = delta(receiver_before, receiver_after, CNT_MARKER_LOST);
    lock_lost = delta(receiver_before, receiver_after, CNT_LOSS_OF_LOCK);
    go_backs = delta(sender_before, sender_after, CNT_GO_BACK);
    resent = delta(sender_before, sender_after, CNT_SEQ_RETX);
    progress($sformatf("%s after a %0.2f turn jump from %s: %0d cycle slips, %0d failed blocks, %0d bad control blocks, %0d bad headers, %0d partial drops, %0d marker losses, %0d losses of lock; %s: %0d go-backs, %0d frames resent; %s delivered at clock %0d",
                       modem_name[peer], turns, modem_name[m], slips, failed, control, header_bad, partial,
                       marker_lost, lock_lost, modem_name[m], go_backs, resent, target.describe(),
                       target.deliver_cycle));

    // Every jump: one slip counted and the marker kept. A jump that makes a
    // header unreadable sends the framer to Search, and a marker found there
    // is not a marker check, so that slip may go uncounted.
    if (marker_lost == 0 && slips != 1 || marker_lost != 0 && slips > 1) begin
      fail($sformatf("%s counted %0d cycle slips for one phase jump of %0.2f turn", modem_name[peer], slips, turns));
    end
    if (marker_lost != 0 && slips == 0) begin
      note($sformatf("%s lost the marker at the jump and took up the new rotation in Search, uncounted", modem_name[peer]));
    end
    if (header_bad == 0 && marker_lost != 0) begin
      fail($sformatf("%s lost marker lock %0d times after a phase jump of %0.2f turn", modem_name[peer], marker_lost, turns));
    end
    if (target.delivered == 0) begin
      fail($sformatf("%s not delivered within %0d clocks of the phase jump", target.describe(), cycle - start));
      return;
    end

    // A frame lost: its block failed, and go-back-n resent it after the jump
    if (partial > 0) begin
      if (failed + header_bad == 0) fail($sformatf("%s dropped a frame with no failed block", modem_name[peer]));
      if (go_backs == 0) fail($sformatf("%s did not go back after losing %s", modem_name[m], target.describe()));
      if (resent == 0) fail($sformatf("%s resent no SEQ frame after losing %s", modem_name[m], target.describe()));
      if (target.deliver_cycle < hit_cycle) begin
        fail($sformatf("%s was delivered at clock %0d, before the phase jump reached %s", target.describe(),
                       target.deliver_cycle, modem_name[peer]));
      end
      cover_turn = turns == 0.5 || turns == -0.5 ? 2 : 1;
      cover_go_back = go_backs > 0 && target.delivered == 1 && target.deliver_cycle > hit_cycle;
      slip_cover.sample();
      return;
    end
    note($sformatf("the phase jump from %s lost no frame block, so it met a control block or so late a part of a block that the decoder corrected it; aiming again",
                   modem_name[m]));
  end
  fail($sformatf("no phase jump from %s met a SEQ frame block in %0d attempts", modem_name[m], attempts));
endtask

// Cycle slips in coherent QPSK: phase jumps of a quarter and a half turn in
// mid-codeword of SEQ frames, both ways at once
task automatic e2e_cycle_slip_test();
  real turns[2][2] = '{'{0.25, 0.5}, '{0.5, -0.25}};
  int unsigned slips = arg("slips", 2);
  modem_setup();
  e2e_bring_up();
  for (int m = 0; m < 2; m++) begin
    setup[m].code_rate = arg("rate", RATE_1_2);
    regs[m].wr(CFG_MODE, setup[m].mode());
  end
  traffic = 1'b1;
  for (int m = 0; m < 2; m++) e2e_queue(m, arg("frames", 6), arg("exp_frames", 1));
  fork
    for (int i = 0; i < slips; i++) slip_one(0, turns[0][i%2]);
    for (int i = 0; i < slips; i++) slip_one(1, turns[1][i%2]);
  join
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  if (host[0].session_ends + host[1].session_ends != ends_at_commit) fail("the session ended after a cycle slip");
  progress($sformatf("cover: slips %0.0f%%", slip_cover.get_inst_coverage()));
  e2e_finish(1'b1);
endtask

// Wait for the traffic of a phase. A session end leaves its frames waiting
// for a session that the test never brings up, so stop there and name it
// rather than wait for the stall limit.
task automatic e2e_wait_idle(longint unsigned limit);
  longint unsigned start = cycle;
  while (!(host[0].idle() && host[1].idle())) begin
    @(posedge clk);
    if (host[0].session_ends + host[1].session_ends != ends_at_commit) begin
      stall($sformatf("the session ended during the traffic (A cause %0d, B cause %0d)", host[0].end_cause,
                      host[1].end_cause));
    end
    if (cycle - start > limit) stall($sformatf("traffic not done within %0d clocks", limit));
  end
  wait_idle(limit);
endtask

// One phase at a pinned code rate, traffic both ways unless told otherwise
task automatic e2e_phase(int unsigned rate, int unsigned frames, int unsigned exp_frames,
                         int unsigned drops, int unsigned sources = 3);
  longint unsigned start = cycle;
  progress($sformatf("phase at code rate %0d: %0d SEQ and %0d EXP frames, lengths %0d to %0d, %0d dropouts",
                     rate, frames, exp_frames, lengths.min_length, lengths.max_length, drops));
  for (int m = 0; m < 2; m++) begin
    setup[m].code_rate = rate;
    regs[m].wr(CFG_MODE, setup[m].mode());
  end
  traffic = 1'b1;
  traffic_epoch++;
  for (int m = 0; m < 2; m++) begin
    queued_seq[m].delete();
    queued_exp[m].delete();
    if (sources[m]) e2e_queue(m, frames, exp_frames);
  end

  // Aimed dropouts first, while the long frames go out, then the random ones
  fork
    begin
      e2e_aimed(arg("aimed", 0));
      dropouts(drops, arg("drop_min", 1500), arg("drop_max", 4000), arg("drop_spacing", 150_000));
    end
  join_none
  e2e_wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  check_code_rate(rate);
  for (int m = 0; m < 2; m++) if (sources[m]) check_exp_ahead(m);
  progress($sformatf("phase at code rate %0d done in %0d clocks", rate, cycle - start));
endtask

// Short frames, enough to fill the window when the round trip is long
task automatic e2e_fill_phase(int unsigned rate);
  int unsigned saved_min = lengths.min_length;
  int unsigned saved_max = lengths.max_length;
  int unsigned saved_edge = lengths.edge_percent;
  int unsigned window = setup[0].window;
  lengths.min_length = 1;
  lengths.max_length = arg("fill_len", 60);
  lengths.edge_percent = 0;
  in_flight_max = '{0, 0};
  e2e_phase(rate, mg_pkg::BUFS_SEQ + window + 4, arg("fill_exp", 2), 0);
  for (int m = 0; m < 2; m++) begin
    note($sformatf("%s: at most %0d SEQ frames in flight, window %0d", modem_name[m], in_flight_max[m],
                   setup[m].window));
    if (in_flight_max[m] < setup[m].window) begin
      fail($sformatf("%s never filled its window of %0d (at most %0d in flight)", modem_name[m],
                     setup[m].window, in_flight_max[m]));
    end
  end
  lengths.min_length = saved_min;
  lengths.max_length = saved_max;
  lengths.edge_percent = saved_edge;
endtask

function automatic int unsigned counter_index(logic [15:0] addr);
  return (addr - CNT_EXP_TX) / 4;
endfunction

// Final checks of the link model, then the counters and the scoreboard
task automatic e2e_finish(bit expect_go_back);
  int unsigned values[2][NUM_COUNTERS];
  arq_watching = 1'b0;
  link_check.final_check();

  // Bad frames and blocks were dropped: every delivery matched a frame sent
  host[0].read_counters(values[0]);
  host[1].read_counters(values[1]);
  for (int m = 0; m < 2; m++) begin
    int unsigned exp_tx = values[m][counter_index(CNT_EXP_TX)];
    int unsigned exp_rx = values[1-m][counter_index(CNT_EXP_RX_OK)];
    note($sformatf("%s received %0d frames failing their CRC and %0d blocks failing their syndrome, none delivered",
                   modem_name[m], values[m][counter_index(CNT_CRC_ERROR)],
                   values[m][counter_index(CNT_BLK_UNCORRECTABLE)]));
    if (exp_rx > exp_tx) fail($sformatf("%s counts %0d EXP frames received of %0d sent", modem_name[1-m], exp_rx, exp_tx));
    if (exp_tx > board.streams[m][1].sent.size()) begin
      fail($sformatf("%s sent %0d EXP frames of %0d handed over", modem_name[m], exp_tx, board.streams[m][1].sent.size()));
    end
  end
  progress($sformatf("test %s: traffic done", test_name));
  modem_finish(expect_go_back);
endtask

// Full-duplex SEQ and EXP both ways at each code rate in +rates (bit 0
// uncoded, 1 rate 1/2, 2 rate 2/3, 3 rate 4/5), then a phase that fills
// the window
task automatic e2e_duplex_test();
  int unsigned rates = arg("rates", 15);
  int unsigned rate_order[4] = '{RATE_UNCODED, RATE_1_2, RATE_2_3, RATE_4_5};
  int unsigned drops = arg("drops", 1);
  modem_setup();
  e2e_bring_up();
  if (arg("full_duplex", 1) && !((host[0].status & STATUS_FULL_DUPLEX) && (host[1].status & STATUS_FULL_DUPLEX))) begin
    fail("session is not full duplex");
  end
  foreach (rate_order[i]) begin
    if (rates[i]) e2e_phase(rate_order[i], arg("frames", 4), arg("exp_frames", 2), drops);
  end
  if (arg("fill", 1)) e2e_fill_phase(arg("fill_rate", RATE_UNCODED));
  if (arg("aimed", 0) > 0) progress($sformatf("cover: aimed dropouts %0.0f%%", drop_cover.get_inst_coverage()));
  e2e_finish(drops > 0);
endtask

// Phase jumps and short dropouts until a control block has failed on a
// receiver; the gaps they leave force go-back-n
task automatic e2e_control_hits_test();
  int unsigned values[2][NUM_COUNTERS];
  int unsigned hits = 0;
  int unsigned ctrl_bad = 0;
  int unsigned go_backs = 0;
  modem_setup();
  e2e_bring_up();
  fork
    begin
      int unsigned spacing = arg("hit_spacing", 40_000);
      while (hits < arg("hits", 60)) begin
        int unsigned m = $urandom_range(1);
        int unsigned tally[2][NUM_COUNTERS];
        repeat ($urandom_range(spacing, spacing / 2)) @(posedge clk);
        if (!traffic) break;
        if ($urandom_range(1)) begin
          channel[m].channel.add_phase_jump(channel[m].outputs + 1, ($urandom_range(1) ? 1.0 : -1.0) * 3.14159265358979 / 2.0);
        end else begin
          channel[m].drop_now($urandom_range(arg("hit_max", 300), arg("hit_min", 40)));
        end
        hits++;
        host[0].read_counters(tally[0]);
        host[1].read_counters(tally[1]);
        if (hits >= arg("hits_min", 8) &&
            tally[0][counter_index(CNT_CTRL_BAD)] + tally[1][counter_index(CNT_CTRL_BAD)] >= arg("ctrl_target", 3)) break;
      end
      note($sformatf("%0d hits on the channels", hits));
    end
  join_none
  e2e_phase(arg("rate", RATE_UNCODED), arg("frames", 20), arg("exp_frames", 4), 0);
  host[0].read_counters(values[0]);
  host[1].read_counters(values[1]);
  for (int m = 0; m < 2; m++) begin
    ctrl_bad += values[m][counter_index(CNT_CTRL_BAD)];
    go_backs += values[m][counter_index(CNT_GO_BACK)] + values[m][counter_index(CNT_TIMEOUT)];
  end
  note($sformatf("%0d control blocks failed, %0d go-backs and timeouts", ctrl_bad, go_backs));
  if (ctrl_bad == 0) fail($sformatf("%0d hits corrupted no control block", hits));
  e2e_finish(1'b1);
endtask

// Receive descriptors given one at a time by a slow host, so received
// frames wait in the modem. The interrupt line stays disabled, because the
// host polls at once when it rises and would never be slow.
task automatic e2e_rx_wait_test();
  modem_setup();
  for (int m = 0; m < 2; m++) begin
    setup[m].irq_enable = '0;
    setup[m].rx_supply = arg("rx_supply", 1);
    setup[m].poll_min = arg("poll_min", 20_000);
    setup[m].poll_max = arg("poll_max", 60_000);
  end
  e2e_bring_up();
  e2e_phase(arg("rate", RATE_UNCODED), arg("frames", 12), arg("exp_frames", 3), 0);
  if (host[0].irq_counts[9] + host[1].irq_counts[9] == 0) fail("no received frame ever waited for a descriptor");
  else note($sformatf("rx_waiting raised in %0d and %0d polls", host[0].irq_counts[9], host[1].irq_counts[9]));
  e2e_finish(1'b0);
endtask

// Ramp at the start of every burst: a quarter of the way into the ramp the
// envelope is still well below its level after the ramp. The ramp must be
// several times longer than the filter span, or the filter's own rise
// looks like a ramp.
int unsigned ramp_sample[2];
real ramp_head[2];
real ramp_body[2];
int unsigned ramp_bursts[2];
bit ramp_watch = 1'b0;
int unsigned ramp_samples = 0;

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (ramp_watch && port_vif[m].dac_valid === 1'b1) begin
      if (port_vif[m].tx_on === 1'b1) begin
        automatic real size = $sqrt(real'(port_vif[m].dac.re) ** 2 + real'(port_vif[m].dac.im) ** 2);
        automatic int unsigned head_first = ramp_samples / 4;
        automatic int unsigned head_last = 2 * ramp_samples / 5;
        automatic int unsigned body_first = ramp_samples + 64;
        if (ramp_sample[m] >= head_first && ramp_sample[m] < head_last) ramp_head[m] += size;
        else if (ramp_sample[m] >= body_first && ramp_sample[m] < body_first + 64) ramp_body[m] += size;
        ramp_sample[m]++;
        if (ramp_sample[m] == body_first + 64) begin
          automatic real head = ramp_head[m] / real'(head_last - head_first);
          automatic real body = ramp_body[m] / 64.0;
          ramp_bursts[m]++;
          note($sformatf("%s burst ramp: %0.0f a quarter of the way in, %0.0f after it", modem_name[m], head,
                         body));
          if (head > 0.5 * body) begin
            fail($sformatf("%s burst has no ramp: %0.0f a quarter of the way in, %0.0f after it",
                           modem_name[m], head, body));
          end
        end
      end else begin
        ramp_sample[m] = 0;
        ramp_head[m] = 0.0;
        ramp_body[m] = 0.0;
      end
    end
  end
end

// Half-duplex session: both sides take turns, and every burst ramps up
task automatic e2e_half_duplex_test();
  int unsigned bursts_before[2];
  real samples_per_symbol;
  modem_setup();
  for (int m = 0; m < 2; m++) setup[m].full_duplex = 1'b0;
  if (hail_div != session_div) $fatal(1, "the ramp check needs one symbol rate for hailing and session");
  samples_per_symbol = real'(SAMPLE_HZ) * real'(session_div) / real'(SYM_RATE_MAX_HZ);
  ramp_samples = int'(real'(arg("ramp_check", arg("ramp", 16))) * samples_per_symbol);
  ramp_watch = 1'b1;
  e2e_bring_up();
  for (int m = 0; m < 2; m++) begin
    if (host[m].status & STATUS_FULL_DUPLEX) fail($sformatf("%s: session is full duplex", modem_name[m]));
    bursts_before[m] = burst_on[m].size();
  end
  e2e_phase(arg("rate", RATE_1_2), arg("frames", 8), arg("exp_frames", 2), 0);
  for (int m = 0; m < 2; m++) begin
    int unsigned turns = burst_on[m].size() - bursts_before[m];
    note($sformatf("%s: %0d bursts in the session, %0d ramps checked", modem_name[m], turns, ramp_bursts[m]));
    if (turns < 2) fail($sformatf("%s sent %0d bursts while traffic ran both ways", modem_name[m], turns));
  end
  ramp_watch = 1'b0;
  e2e_finish(1'b0);
endtask

// PLCWs of B are lost while A sends, until A has filled its window; then
// the return path comes back and every frame arrives once
task automatic e2e_plcw_loss_test();
  longint unsigned start;
  int unsigned window;
  modem_setup();
  window = setup[0].window;
  lengths.min_length = 1;
  lengths.max_length = arg("fill_len", 60);
  lengths.edge_percent = 0;
  e2e_bring_up();
  for (int m = 0; m < 2; m++) begin
    setup[m].code_rate = arg("rate", RATE_UNCODED);
    regs[m].wr(CFG_MODE, setup[m].mode());
  end

  traffic = 1'b1;
  channel[1].cut = 1'b1;
  note("return path from B cut");
  e2e_queue(0, window + 8, 0);
  start = cycle;
  while (in_flight_max[0] < window) begin
    @(posedge clk);
    if (cycle - start > arg("fill_limit", 4_000_000)) begin
      fail($sformatf("A filled %0d of its %0d window slots with the PLCWs lost", in_flight_max[0], window));
      break;
    end
  end
  progress($sformatf("A holds %0d frames unacknowledged after %0d clocks", in_flight_max[0], cycle - start));
  cover_plcw_full = in_flight_max[0] >= window;
  plcw_cover.sample();
  repeat (arg("hold", 50_000)) @(posedge clk);
  channel[1].cut = 1'b0;
  note("return path from B restored");
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
  if (host[0].session_ends + host[1].session_ends != ends_at_commit) fail("the session ended while the PLCWs were lost");
  e2e_finish(1'b0);
endtask

// One loss with many frames in flight: the gaps behind it cause one go-back,
// no timeout and no session end
task automatic e2e_one_loss_test();
  logic [31:0] go_backs[2];
  logic [31:0] timeouts[2];
  int unsigned in_flight = arg("loss_in_flight", 30);
  longint unsigned start;
  modem_setup();
  lengths.min_length = 1;
  lengths.max_length = arg("fill_len", 60);
  lengths.edge_percent = 0;
  e2e_bring_up();
  for (int m = 0; m < 2; m++) begin
    setup[m].code_rate = arg("rate", RATE_1_2);
    regs[m].wr(CFG_MODE, setup[m].mode());
  end
  regs[0].rd(CNT_GO_BACK, go_backs[0]);
  regs[0].rd(CNT_TIMEOUT, timeouts[0]);
  traffic = 1'b1;
  e2e_queue(0, arg("frames", 100), 0);

  // Drop A's signal once enough frames are in flight
  start = cycle;
  while (in_flight_max[0] < in_flight) begin
    @(posedge clk);
    if (cycle - start > arg("fill_limit", 8_000_000)) begin
      fail($sformatf("A never had %0d frames in flight (at most %0d)", in_flight, in_flight_max[0]));
      break;
    end
  end
  channel[0].drop_now(arg("loss_samples", 1500));
  note($sformatf("one dropout from A with %0d frames in flight", in_flight_max[0]));
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;

  regs[0].rd(CNT_GO_BACK, go_backs[1]);
  regs[0].rd(CNT_TIMEOUT, timeouts[1]);
  note($sformatf("A: %0d go-backs and %0d sender timeouts after the loss", go_backs[1] - go_backs[0],
                 timeouts[1] - timeouts[0]));
  if (go_backs[1] - go_backs[0] != 1) fail($sformatf("%0d go-backs after one loss", go_backs[1] - go_backs[0]));
  if (timeouts[1] != timeouts[0]) fail("a sender timeout after one loss");
  if (host[0].session_ends + host[1].session_ends != ends_at_commit) fail("the session ended after one loss");
  e2e_finish(1'b1);
endtask

// A frame just before sequence wrap is lost, so the go-back resends frames
// on both sides of the wrap
task automatic e2e_seq_wrap_test();
  int unsigned frames = arg("frames", 300);
  int unsigned wrap_vs;
  logic [31:0] value;
  logic [31:0] go_backs;
  logic [31:0] go_backs_before;
  bit spanned = 1'b0;
  longint unsigned start;
  modem_setup();
  lengths.min_length = 1;
  lengths.max_length = arg("fill_len", 60);
  lengths.edge_percent = 0;
  e2e_bring_up();
  for (int m = 0; m < 2; m++) begin
    setup[m].code_rate = arg("rate", RATE_UNCODED);
    regs[m].wr(CFG_MODE, setup[m].mode());
  end
  traffic = 1'b1;
  e2e_queue(0, frames, 0);

  // Lose the frame on air once V(S) reaches 255, or steps on to wrap_vs
  // after it. A dropout shorter than a block can meet a control block alone,
  // so the small build drops two blocks from V(S) 0, when every frame still
  // on air lies before the wrap.
  wrap_vs = arg("wrap_vs", 255);
  start = cycle;
  do begin
    repeat (200) @(posedge clk);
    regs[0].rd(ARQ_STATE, value);
    if (cycle - start > arg("wrap_limit", 60_000_000)) stall("V(S) of A never reached 255");
  end while (value[7:0] != 8'd255);
  while (value[7:0] != 8'(wrap_vs)) begin
    repeat (200) @(posedge clk);
    regs[0].rd(ARQ_STATE, value);
    if (cycle - start > arg("wrap_limit", 60_000_000)) stall($sformatf("V(S) of A never stepped on to %0d", wrap_vs));
  end
  regs[0].rd(CNT_GO_BACK, go_backs_before);
  channel[0].drop_now(arg("wrap_drop", 1500));
  note($sformatf("dropout of %0d samples on air from A, ARQ_STATE 0x%08h", arg("wrap_drop", 1500), value));

  // The go-back that follows must leave V(A) before the wrap and V(S) after it
  start = cycle;
  while (cycle - start < arg("go_back_wait", 2_000_000)) begin
    repeat (200) @(posedge clk);
    regs[0].rd(CNT_GO_BACK, go_backs);
    if (go_backs != go_backs_before) begin
      regs[0].rd(ARQ_STATE, value);
      note($sformatf("go-back with ARQ_STATE 0x%08h: V(A) %0d, V(S) %0d", value, value[15:8], value[7:0]));
      spanned = value[15:8] > value[7:0];
      cover_wrap_spanned = spanned;
      wrap_cover.sample();
      break;
    end
  end
  if (go_backs == go_backs_before) fail("the frame lost before sequence wrap caused no go-back");
  else if (!spanned) fail("the go-back after the loss did not span sequence wrap");
  wait_idle(arg("phase_limit", 200_000_000));
  traffic = 1'b0;
  e2e_finish(1'b1);
endtask

// Maximum-length frames, whose last codeblock is shortened, at each code rate
task automatic e2e_max_frame_test();
  int unsigned rate_order[4] = '{RATE_UNCODED, RATE_1_2, RATE_2_3, RATE_4_5};
  int unsigned rates = arg("rates", 15);
  mg_link_model_pkg::link_frame model = new();
  mg_link_model_pkg::link_block blocks[$];

  // The transaction model gives the segmentation the test relies on
  model.fill_random(PAYLOAD_BYTES_MAX);
  model.to_blocks(mg_pkg::RATE_UNCODED, blocks);
  if (blocks.size() != 17 || blocks[16].hdr.size != mg_pkg::SIZE_512) begin
    fail($sformatf("a frame of %0d bytes makes %0d blocks in the link model, the last of size %0d",
                   PAYLOAD_BYTES_MAX, blocks.size(), blocks[blocks.size()-1].hdr.size));
  end
  modem_setup();
  lengths.min_length = PAYLOAD_BYTES_MAX;
  lengths.max_length = PAYLOAD_BYTES_MAX;
  e2e_bring_up();
  foreach (rate_order[i]) begin
    if (!rates[i]) continue;
    e2e_phase(rate_order[i], arg("frames", 3), arg("exp_frames", 1), 0);

    // Sample the rate once a maximum-length SEQ frame of the phase arrived
    cover_max_rate = rate_order[i];
    foreach (queued_seq[0][k]) begin
      if (queued_seq[0][k].delivered > 0 && queued_seq[0][k].length() == PAYLOAD_BYTES_MAX) begin
        max_frame_cover.sample();
        break;
      end
    end
  end
  for (int s = 0; s < 2; s++) begin
    for (int service = 0; service < 2; service++) begin
      mg_top_stream stream = board.streams[s][service];
      foreach (stream.sent[k]) begin
        if (stream.sent[k].length() != PAYLOAD_BYTES_MAX) fail("a frame below maximum length was sent");
      end
    end
  end
  e2e_finish(1'b0);
endtask

// Byte of a scenario image, a hash of its source and position, so every job
// that sends a slice of the image sends the same bytes
function automatic byte unsigned image_byte(int unsigned source, int unsigned index);
  logic [31:0] x = 32'h9e37_79b9 * (index + 1) ^ 32'h85eb_ca6b * (source + 1);
  x = x ^ (x >> 16);
  x = x * 32'h7feb_352d;
  x = x ^ (x >> 15);
  x = x * 32'h846c_a68b;
  x = x ^ (x >> 16);
  return x[7:0];
endfunction

localparam int unsigned SCENARIO_SEQ_AHEAD = 1;

// Reference scenario: an image sent once by EXP and once by SEQ from each
// modem, with the counter rows printed at the end. A job may send a
// contiguous slice of the image's frames (+first_frame, +slice_frames) in a
// session of its own.
task automatic e2e_scenario_test();
  int unsigned image_bytes = arg("image_bytes", 77_800);
  int unsigned frame_bytes = arg("frame_bytes", 2000);
  int unsigned rate = arg("rate", RATE_UNCODED);
  int unsigned image_frames = (image_bytes + frame_bytes - 1) / frame_bytes;
  int unsigned first_frame = arg("first_frame", 0);
  int unsigned end_frame = first_frame + arg("slice_frames", image_frames);
  string service_name[2] = '{"SEQ", "EXP"};
  mg_top_frame sent[2][2][$];
  longint unsigned start;

  // Check the slice
  if (end_frame > image_frames) end_frame = image_frames;
  if (first_frame >= end_frame) begin
    $fatal(1, "scenario: no frames to send (frames %0d to %0d of %0d)", first_frame, end_frame, image_frames);
  end

  modem_setup();
  for (int m = 0; m < 2; m++) setup[m].code_rate = rate;
  e2e_bring_up();
  for (int m = 0; m < 2; m++) regs[m].wr(CFG_MODE, setup[m].mode());

  // Queue the slice of each image, EXP ahead of SEQ at each offset
  for (int m = 0; m < 2; m++) begin
    for (int index = first_frame; index < end_frame; index++) begin
      int unsigned offset = index * frame_bytes;
      int unsigned length = image_bytes - offset < frame_bytes ? image_bytes - offset : frame_bytes;
      for (int service = 1; service >= 0; service--) begin
        mg_top_frame frame = new(service[0], m, length);
        for (int i = 0; i < length; i++) frame.payload[i] = image_byte(m, offset + i);
        if (service == 1) host[m].queue_exp(frame);
        else host[m].queue_seq(frame);
        sent[m][service].push_back(frame);
      end
    end
    host[m].kick = 1'b1;
  end
  progress($sformatf("scenario: frames %0d to %0d of %0d (%0d bytes) by EXP and by SEQ from each modem, code rate %0d",
                     first_frame, end_frame - 1, image_frames, image_bytes, rate));

  traffic = 1'b1;
  start = cycle;
  wait_idle(arg("phase_limit", 300_000_000));
  traffic = 1'b0;
  progress($sformatf("scenario: transfer done in %0d clocks (%0.1f ms)", cycle - start,
                     real'(cycle - start) / real'(CLOCKS_PER_US) / 1000.0));

  // SEQ must deliver every frame exactly once, EXP losses are only counted
  for (int m = 0; m < 2; m++) begin
    for (int service = 0; service < 2; service++) begin
      int unsigned once = 0;
      int unsigned arrived = 0;
      foreach (sent[m][service][i]) begin
        mg_top_frame frame = sent[m][service][i];
        if (frame.delivered > 0) arrived++;
        if (frame.delivered == 1) once++;
        else if (service == 0) fail($sformatf("%s delivered %0d times", frame.describe(), frame.delivered));
      end
      $display("Scenario %s %s to %s: frames %0d to %0d of %0d, %0d arrived, %0d delivered once",
               service_name[service], modem_name[m], modem_name[1-m], first_frame, end_frame - 1,
               image_frames, arrived, once);
    end
  end

  // Check that the EXP frames went ahead of the SEQ frames queued with them.
  // mg_arq requests a SEQ frame only while no EXP frame is queued, and the
  // AXI model fetches a frame in about 1 us while each takes at least 300 us
  // on air. Only the SEQ frame requested before the first EXP frame was
  // queued may therefore arrive ahead of the last EXP frame.
  for (int m = 0; m < 2; m++) begin
    longint unsigned last_exp = 0;
    int unsigned exp_arrived = 0;
    int unsigned earlier = 0;
    foreach (sent[m][1][i]) begin
      if (sent[m][1][i].delivered == 0) continue;
      exp_arrived++;
      if (sent[m][1][i].deliver_cycle > last_exp) last_exp = sent[m][1][i].deliver_cycle;
    end
    foreach (sent[m][0][k]) begin
      if (sent[m][0][k].delivered > 0 && sent[m][0][k].deliver_cycle < last_exp) earlier++;
    end
    $display("Scenario EXP %s to %s: %0d SEQ frames arrived ahead of the last of %0d EXP frames, at most %0d allowed",
             modem_name[m], modem_name[1-m], earlier, exp_arrived, SCENARIO_SEQ_AHEAD);
    if (exp_arrived == 0) fail($sformatf("no EXP frame from %s arrived, so its priority went unchecked", modem_name[m]));
    if (earlier > SCENARIO_SEQ_AHEAD) begin
      fail($sformatf("%0d SEQ frames from %s arrived ahead of its last EXP frame, at most %0d expected", earlier,
                     modem_name[m], SCENARIO_SEQ_AHEAD));
    end
  end

  $display("Reference scenario counters, modulation %0d, code rate %0d, window %0d", arg("mod", MOD_QPSK),
           rate, setup[0].window);
  print_counters(host[0], host[1], NUM_SCENARIO_ROWS);
  e2e_finish(1'b0);
endtask

`ifdef MG_TOP_E2E_MODEL
// The link check on the host-side model must catch each planted fault
task automatic e2e_model_fault_test();
  string kind;
  if (!$value$plusargs("fault=%s", kind)) kind = "duplicate";
  modem_setup();
  for (int m = 0; m < 2; m++) begin
    setup[m].poll_min = 50;
    setup[m].poll_max = 400;
  end
  e2e_bring_up();

  // The model scoreboards print their own errors, which would fail the run
  link_check.boards[0].printed = 1000;
  link_check.boards[1].printed = 1000;
  expect_errors = 1'b1;
  case (kind)
    "duplicate": mg_top_model_pkg::fault_duplicate = 1;
    "corrupt": mg_top_model_pkg::fault_corrupt = 1;
    "swap": mg_top_model_pkg::fault_swap = 1;
    "ack_unsent": mg_top_model_pkg::fault_ack_unsent = 1;
    default: $fatal(1, "no fault %s", kind);
  endcase
  traffic = 1'b1;
  queue_traffic(8, 0);
  wait_idle(5_000_000);
  link_check.final_check();
  expect_errors = 1'b0;
  traffic = 1'b0;
  arq_watching = 1'b0;
  halt_hosts();
  if (mg_top_model_pkg::faults_done != 1) fail($sformatf("fault '%s' was not planted", kind));
  if (link_check.caught == 0) fail($sformatf("the link check missed the planted fault '%s'", kind));
  else note($sformatf("planted fault '%s' caught %0d times by the link check", kind, link_check.caught));
  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask
`endif

task automatic e2e_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "e2e_duplex": e2e_duplex_test();
    "e2e_control_hits": e2e_control_hits_test();
    "e2e_rx_wait": e2e_rx_wait_test();
    "e2e_half_duplex": e2e_half_duplex_test();
    "e2e_plcw_loss": e2e_plcw_loss_test();
    "e2e_seq_wrap": e2e_seq_wrap_test();
    "e2e_one_loss": e2e_one_loss_test();
    "e2e_max_frame": e2e_max_frame_test();
    "e2e_cycle_slip": e2e_cycle_slip_test();
    "scenario": e2e_scenario_test();
`ifdef MG_TOP_E2E_MODEL
    "e2e_model_fault": e2e_model_fault_test();
`endif
    default: found = 1'b0;
  endcase
endtask
