// Bursts heard after a hail

function automatic int unsigned acq_count(longint unsigned list[$], longint unsigned from, longint unsigned to);
  int unsigned count = 0;
  foreach (list[i]) if (list[i] >= from && list[i] < to) count++;
  return count;
endfunction

// Burst of the second transmitter, from the pre-step
mg_conv_t acq_samples[$];
int unsigned acq_control_start;
int unsigned acq_control_end;

// Header word and eight beats of the control block as A's decoder must give them
logic [63:0] acq_control[9];

task automatic acq_load(string directory);
  logic [23:0] words[];
  int unsigned count, symbols;
  real power;
  int fd = $fopen({directory, "/burst_info.txt"}, "r");
  if (fd == 0) $fatal(1, "cannot open %s/burst_info.txt", directory);
  if ($fscanf(fd, "%d %d %d %d %f", count, acq_control_start, acq_control_end, symbols, power) != 5) begin
    $fatal(1, "cannot read %s/burst_info.txt", directory);
  end
  $fclose(fd);
  words = new[count];
  $readmemh({directory, "/burst.hex"}, words);
  if ($isunknown(words[count-1])) $fatal(1, "%s/burst.hex holds fewer than %0d samples", directory, count);
  acq_samples.delete();
  foreach (words[i]) begin
    mg_conv_t sample;
    sample.re = words[i][23:12];
    sample.im = words[i][11:0];
    acq_samples.push_back(sample);
  end

  // Take the control block that A must decode
  acq_control[8] = 'x;
  $readmemh({directory, "/control_block.hex"}, acq_control);
  if ($isunknown(acq_control[8])) $fatal(1, "cannot read %s/control_block.hex", directory);
  note($sformatf("burst of %0d symbols in %0d samples, control block in samples %0d to %0d, mean power %0.0f",
                 symbols, count, acq_control_start, acq_control_end, power));
  note($sformatf("control block: header 0x%02h, beats %h %h %h %h %h %h %h %h", acq_control[0][5:0],
                 acq_control[1], acq_control[2], acq_control[3], acq_control[4], acq_control[5], acq_control[6],
                 acq_control[7], acq_control[8]));
endtask

// Readable headers of A, blocks leaving A's decoder, and control blocks that
// A's framing layer takes, by clock. The decoder output and the framing
// event are probed because no register names the control block. BLK_OK
// steps for every block decoded that is not idle, and null words never leave
// the framing layer.
typedef struct {
  longint unsigned cycle;
  mg_pkg::mg_dec_info_t info;
  bit as_sent;
} acq_block_t;

longint unsigned acq_headers[$];
bit acq_follow = 1'b0;
acq_block_t acq_blocks[$];
longint unsigned acq_control_taken[$];
logic [63:0] acq_beats[$];

function automatic bit acq_as_sent(mg_pkg::mg_dec_info_t info, logic [63:0] beats[$]);
  if (info.hdr !== acq_control[0][5:0] || info.uncorrectable !== 1'b0 || info.mem_error !== 1'b0) return 1'b0;
  if (beats.size() != 8) return 1'b0;
  foreach (beats[i]) if (beats[i] !== acq_control[i+1]) return 1'b0;
  return 1'b1;
endfunction

// Keep every probe in this one block. Another process here would shift the
// random streams of the processes declared after it, and with them the
// offsets and noise that each seed gives.
always @(posedge clk) begin
  if (started && rst_n[0] === 1'b1 && header_now[0] === 1'b1) acq_headers.push_back(cycle);

  if (acq_follow && rst_n[0] === 1'b1) begin
    mg_pkg::mg_dec_beat_t beat;
    beat = g_modem[0].u_modem.u_ldd.dec_o;
    if (g_modem[0].u_modem.cs_evt.rx_ctrl_ok === 1'b1) acq_control_taken.push_back(cycle);
    if (g_modem[0].u_modem.u_ldd.dec_valid_o === 1'b1 && g_modem[0].u_modem.u_ldd.dec_ready_i === 1'b1) begin
      acq_beats.push_back(beat.data);
      if (beat.last === 1'b1) begin
        acq_block_t block;
        block.cycle = cycle;
        block.info = beat.info;
        block.as_sent = acq_as_sent(beat.info, acq_beats);
        acq_blocks.push_back(block);
        acq_beats.delete();
      end
    end
  end else begin
    acq_beats.delete();
  end
end

function automatic string acq_block_text(acq_block_t block, longint unsigned start, real clocks_per_symbol);
  string types[4] = '{"frame start", "continuation", "control", "idle"};
  string rates[4] = '{"uncoded", "1/2", "2/3", "4/5"};
  string sizes[4] = '{"512", "768", "1024", "size 3"};
  string text = $sformatf("%s %s %s", types[block.info.hdr.btype], rates[block.info.hdr.rate],
                          sizes[block.info.hdr.size]);
  if (block.as_sent) text = {text, " as sent"};
  if (block.info.uncorrectable) text = {text, " uncorrectable"};
  if (block.info.mem_error) text = {text, " memory error"};
  return {text, $sformatf(" @%0d", longint'(real'(block.cycle - start) / clocks_per_symbol))};
endfunction

// Counters of A read before and after each burst
localparam int unsigned ACQ_COUNTERS = 4;
localparam logic [15:0] ACQ_COUNTER_ADDR[ACQ_COUNTERS] = '{CNT_BLK_OK, CNT_BLK_UNCORRECTABLE, CNT_HDR_BAD,
                                                           CNT_CTRL_BAD};

task automatic acq_read_counters(output logic [31:0] values[ACQ_COUNTERS]);
  foreach (values[i]) regs[0].rd(ACQ_COUNTER_ADDR[i], values[i]);
endtask

// STATUS of A while a burst plays: each change of acquisition state, lock
// and detection, with its time in symbols from the start of the burst
localparam logic [31:0] ACQ_STATUS_BITS = STATUS_DETECT | STATUS_MARKER_LOCK | STATUS_TRK_LOCK | 32'h7000;

bit acq_watching = 1'b0;
bit acq_watch_busy = 1'b0;
string acq_trace;
logic [31:0] acq_last_status;

function automatic string acq_state_text(logic [31:0] status);
  string names[5] = '{"search", "pull", "blind", "track", "locate"};
  int unsigned code = status[14:12];
  string text = code < 5 ? names[code] : $sformatf("state %0d", code);
  if (status & STATUS_DETECT) text = {text, " detect"};
  if (status & STATUS_TRK_LOCK) text = {text, " lock"};
  if (status & STATUS_MARKER_LOCK) text = {text, " marker"};
  return text;
endfunction

task automatic acq_watch(longint unsigned start, real clocks_per_symbol, int unsigned period);
  logic [31:0] value;
  logic [31:0] shown = '0;
  int unsigned changes = 0;
  acq_watch_busy = 1'b1;
  acq_trace = "";
  while (acq_watching) begin
    regs[0].rd(STATUS, value);
    acq_last_status = value;
    if (changes == 0 || (value & ACQ_STATUS_BITS) != (shown & ACQ_STATUS_BITS)) begin
      if (changes < 14) begin
        acq_trace = {acq_trace, changes == 0 ? "" : ", ", acq_state_text(value),
                     $sformatf(" @%0d", longint'(real'(cycle - start) / clocks_per_symbol))};
      end else if (changes == 14) begin
        acq_trace = {acq_trace, ", ..."};
      end
      changes++;
      shown = value;
    end
    repeat (period) @(posedge clk);
  end
  acq_watch_busy = 1'b0;
endtask

// Modem A hails with nobody answering. After each hail burst a second
// transmitter sends one burst of five idle blocks, a control block of null
// words and an idle block into A's converter input, with a carrier and clock
// offset drawn once per run. The burst starts when A's block with the turn
// word has gone out, or 200 symbols after tx_on_o falls. A reads the burst
// when its decoder gives the control block with the bits sent, after the
// whole block has reached A. At most one burst in eight may be missed unless
// +misses sets the number allowed.
task automatic acq_hail_bursts_test();
  int unsigned bursts = arg("bursts", 8);
  int unsigned trigger = arg("trigger", 0);
  int unsigned turn_10us = arg("turn_10us", 60);
  real noise_rms = real'(arg("noise_tenths", 20)) / 10.0;
  real clocks_per_symbol = real'(CLK_HZ) / real'(SYM_RATE_MAX_HZ);
  int unsigned poll = int'(16.0 * clocks_per_symbol);
  longint unsigned hail_limit, play_limit;
  int cfo_hz, ppm_tenths;
  real ppm;
  int unsigned head_start = 16;
  string directory;
  logic [31:0] arq_reset;
  bit heard[$];
  int unsigned read_count = 0;
  int unsigned turn_read = 0, turn_count = 0;
  int unsigned missed, allowed;
  string missed_list = "";

  if (!$value$plusargs("burst_dir=%s", directory)) $fatal(1, "no +burst_dir");
  acq_load(directory);
  acq_follow = 1'b1;
  cycle_limit = arg("cycle_limit", 20_000_000);

  // Draw the offsets of the second transmitter once per run
  cfo_hz = $urandom_range(1_000_000, 500_000);
  if ($urandom_range(1)) cfo_hz = -cfo_hz;
  ppm_tenths = $urandom_range(2000, 1000);
  if ($urandom_range(1)) ppm_tenths = -ppm_tenths;
  void'($value$plusargs("acq_cfo_hz=%d", cfo_hz));
  void'($value$plusargs("acq_ppm_tenths=%d", ppm_tenths));
  ppm = real'(ppm_tenths) / 10.0;

  // Hail at R = 1 in QPSK with roll-off 0.25, every receive setting at reset
  for (int m = 0; m < 2; m++) setup[m] = new(IS_SMALL);
  arq_reset = cfg_reset_value(IS_SMALL, CFG_ARQ);
  setup[0].caller = 1'b1;
  setup[0].full_duplex = 1'b0;
  setup[0].pin_params = 1'b0;
  setup[0].pin_code_rate = 1'b0;
  setup[0].code_rate = RATE_UNCODED;
  setup[0].scrub = 1'b0;
  setup[0].window = arq_reset[6:0];
  setup[0].retx_limit = arq_reset[15:8];
  setup[0].hail_phy = phy(1, MOD_QPSK, 0);
  setup[0].tx0 = {8'h0, setup[0].tx0[23:16], 16'(arg("leadin", 300))};
  setup[0].turn = {16'd16, 16'(turn_10us)};
  setup[0].recovery_us = arg("recovery_us", 20);
  setup[0].watchdog_us = arg("watchdog_us", 24'hFF_FFFF);

  // Take acquisition and lock settings other than at reset
  void'($value$plusargs("acq1=%h", setup[0].acq1));
  void'($value$plusargs("trk1=%h", setup[0].trk1));
  build(real'(SYM_RATE_MAX_HZ), head_start);

  // A receiver clock that runs slow takes inputs faster than they come, so
  // the channel holds a head start that lasts the whole run
  if (ppm > 0.0) head_start += int'(ppm * 1.0e-6 * real'(cycle_limit / CLKS_PER_SAMPLE)) + 8;
  channel[1].tune(real'(cfo_hz), ppm, head_start);
  channel[1].channel.noise_power = 2.0 * noise_rms * noise_rms;

  hail_limit = 3 * (longint'(setup[0].recovery_us) + 10 * longint'(turn_10us)) * CLOCKS_PER_US
               + longint'(8000.0 * clocks_per_symbol);
  play_limit = longint'(acq_samples.size() + head_start + 1000) * CLKS_PER_SAMPLE;

  // B stays in reset, and A hails
  reset_both($urandom_range(40, 5));
  rst_n[1] = 1'b0;
  host[0].start();
  fork
    host[0].run();
  join_none
  progress($sformatf("A hails at R = 1 in QPSK, nobody answers; %0d bursts at %0d Hz and %0.1f ppm, noise %0.1f LSB rms per rail, %s",
                     bursts, cfo_hz, ppm, noise_rms,
                     trigger == 0 ? "starting alternately after the turn word and after A stops" :
                     trigger == 1 ? "each starting after the turn word" : "each starting after A stops"));

  for (int k = 1; k <= bursts; k++) begin
    bit turn_start = trigger == 1 || (trigger == 0 && k % 2 == 1);
    longint unsigned start = cycle;
    longint unsigned play_start, control_output, control_end_output, end_output, control_heard;
    logic [31:0] first[ACQ_COUNTERS], last[ACQ_COUNTERS], steps[ACQ_COUNTERS], at_control;
    int unsigned sent_before;
    int unsigned decoded = 0, early = 0, taken;
    string decoded_list = "";
    bit read;

    // Wait for A's hail burst
    while (burst_on[0].size() < k) begin
      @(posedge clk);
      if (cycle - start > hail_limit) stall($sformatf("A sent no hail burst %0d within %0d clocks", k, hail_limit));
    end

    // Start when the block with A's turn word has gone out, or 200 symbols after A stops
    if (turn_start) begin
      forever begin
        int turn_block, turn_slot;
        if (air_now[0] != null && air_now[0].index == k) begin
          air_now[0].find_turn(turn_block, turn_slot);
          if (turn_block >= 0) break;
        end
        if (air_bursts[0].size() >= k) stall($sformatf("A's hail burst %0d ended without a turn word", k));
        if (cycle - start > hail_limit) stall($sformatf("no turn word in A's burst %0d", k));
        @(posedge clk);
      end
    end else begin
      while (burst_off[0].size() < k) begin
        @(posedge clk);
        if (cycle - start > hail_limit) stall($sformatf("A's hail burst %0d did not end", k));
      end
      repeat (int'(200.0 * clocks_per_symbol)) @(posedge clk);
    end

    // Play the burst and follow A's STATUS
    play_start = cycle;
    sent_before = replayed[1];
    foreach (acq_samples[i]) replay[1].push_back(acq_samples[i]);
    control_output = channel[1].output_of(acq_control_start + 1);
    control_end_output = channel[1].output_of(acq_control_end + 1);
    end_output = channel[1].output_of(acq_samples.size());

    // Read the counters once the burst is queued, so that blocks framed on the
    // noise ahead of it are not counted. Its first block takes hundreds of
    // symbols to reach the decoder, far longer than these reads.
    acq_read_counters(first);
    acq_watching = 1'b1;
    fork
      acq_watch(play_start, clocks_per_symbol, poll);
    join_none

    while (channel[1].outputs < control_output) begin
      @(posedge clk);
      if (cycle - play_start > play_limit) stall($sformatf("burst %0d did not reach A", k));
    end
    regs[0].rd(STATUS, at_control);
    while (channel[1].outputs < control_end_output) begin
      @(posedge clk);
      if (cycle - play_start > play_limit) stall($sformatf("burst %0d did not reach A", k));
    end
    control_heard = cycle;
    while (channel[1].outputs < end_output) begin
      @(posedge clk);
      if (cycle - play_start > play_limit) stall($sformatf("burst %0d was not sent whole", k));
    end
    if (replay[1].size() != 0 || replayed[1] - sent_before != acq_samples.size()) begin
      fail($sformatf("burst %0d: %0d of %0d samples sent", k, replayed[1] - sent_before, acq_samples.size()));
    end

    // Let the decoder finish, then count what A read
    repeat (int'(608.0 * clocks_per_symbol)) @(posedge clk);
    acq_watching = 1'b0;
    while (acq_watch_busy) @(posedge clk);
    acq_read_counters(last);
    foreach (steps[i]) steps[i] = last[i] - first[i];

    // Find the control block among the blocks decoded since the burst started
    foreach (acq_blocks[i]) begin
      if (acq_blocks[i].cycle < play_start) continue;
      decoded_list = {decoded_list, decoded_list.len() == 0 ? "" : ", ",
                      acq_block_text(acq_blocks[i], play_start, clocks_per_symbol)};
      if (!acq_blocks[i].as_sent) continue;
      if (acq_blocks[i].cycle < control_heard) early++;
      else decoded++;
    end
    acq_blocks.delete();
    taken = acq_count(acq_control_taken, play_start, cycle);
    read = decoded != 0;

    // Check that a decoded control block had arrived whole, and was taken and counted
    if (early != 0) fail($sformatf("burst %0d: the control block left the decoder before it had reached A", k));
    if (taken != decoded + early) begin
      fail($sformatf("burst %0d: %0d control blocks decoded as sent, %0d taken by the framing layer", k,
                     decoded + early, taken));
    end
    if (read && steps[0] == 0) fail($sformatf("burst %0d: the control block was decoded, BLK_OK did not step", k));

    // The control block is the burst's only coded block
    if (read && steps[3] != 0) fail($sformatf("burst %0d: the control block was read and CTRL_BAD stepped", k));

    heard.push_back(read);
    if (read) read_count++;
    if (turn_start) begin
      turn_count++;
      if (read) turn_read++;
    end
    progress($sformatf("burst %0d %s, from clock %0d: %s (BLK_OK +%0d, BLK_UNCORRECTABLE +%0d, HDR_BAD +%0d, CTRL_BAD +%0d), %0d headers, %0d marker locks, %0d losses of lock, %0d receiver restarts; at the control block %s, Es/N0 code %0d; after the burst %s, Es/N0 code %0d",
                       k, turn_start ? "after the turn word" : "after A stopped", play_start, read ? "read" : "MISSED",
                       steps[0], steps[1], steps[2], steps[3], acq_count(acq_headers, play_start, cycle),
                       acq_count(marker_rises[0], play_start, cycle), acq_count(lock_losses[0], play_start, cycle),
                       acq_count(rx_restarts[0], play_start, cycle), acq_state_text(at_control),
                       at_control[31:24], acq_state_text(acq_last_status), acq_last_status[31:24]));
    note($sformatf("  STATUS of A, symbols from the burst start: %s", acq_trace));
    note($sformatf("  blocks decoded by A, symbols from the burst start: %s",
                   decoded_list.len() == 0 ? "none" : decoded_list));
  end

  // Count the bursts read
  missed = bursts - read_count;
  allowed = arg("misses", bursts / 8);
  foreach (heard[i]) begin
    if (!heard[i]) missed_list = {missed_list, missed_list.len() == 0 ? "" : ", ", $sformatf("%0d", i + 1)};
  end
  progress($sformatf("A read %0d of %0d bursts: %0d of %0d after the turn word, %0d of %0d after A stopped; missed %s",
                     read_count, bursts, turn_read, turn_count, read_count - turn_read, bursts - turn_count,
                     missed == 0 ? "none" : missed_list));
  note(channel[1].summary());
  begin
    logic [31:0] value;
    string line = "A's counters:";
    logic [15:0] shown[6] = '{CNT_BLK_OK, CNT_BLK_UNCORRECTABLE, CNT_HDR_BAD, CNT_CTRL_BAD, CNT_MARKER_LOST,
                              CNT_LOSS_OF_LOCK};
    string names[6] = '{"BLK_OK", "BLK_UNCORRECTABLE", "HDR_BAD", "CTRL_BAD", "MARKER_LOST", "LOSS_OF_LOCK"};
    foreach (shown[i]) begin
      regs[0].rd(shown[i], value);
      line = {line, $sformatf(" %s %0d", names[i], value)};
    end
    note(line);
  end
  host[0].halt();
  if (channel[1].underruns != 0) fail($sformatf("the channel ran dry %0d times", channel[1].underruns));
  if (host[0].session_ends != 0) fail("A's hailing ended");
  if (missed > allowed) begin
    fail($sformatf("A missed %0d of %0d bursts, at most %0d may be missed", missed, bursts, allowed));
  end
  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask

task automatic acq_group(string name, output bit found);
  found = 1'b1;
  case (name)
    "hail_bursts": acq_hail_bursts_test();
    default: found = 1'b0;
  endcase
endtask
