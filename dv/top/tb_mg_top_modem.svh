// Tests of two modems back to back

int unsigned hail_div;
int unsigned session_div;
int unsigned leadin;
real hail_clocks_per_symbol;
bit counters_exact = 1'b1;
bit counters_restarted = 1'b0;
// Set by a test that clears the counters and checks the PLCW rows against the ports
bit counters_cleared = 1'b0;

// Mean power of the shaped transmit signal per converter sample. A lone pulse
// peaks at half the transmit gain, and the pulse has unit energy, so the mean
// is the square of that peak over g(0).
function automatic real expected_power(int unsigned tx_gain, real rolloff);
  real peak_gain = 1.0 - rolloff + 4.0 * rolloff / 3.14159265358979;
  return (real'(tx_gain) / 2.0) ** 2 / (peak_gain * peak_gain);
endfunction

// Channel, session parameters and timers from the plusargs
task automatic modem_setup();
  real esn0 = real'(arg("esn0_tenths", 120)) / 10.0;
  real cfo = real'(arg("cfo_hz", 100_000));
  real ppm = real'(arg("ppm_tenths", 500)) / 10.0;
  int unsigned delay = arg("delay", 300);
  int unsigned modulation = arg("mod", MOD_QPSK);
  int unsigned ramp = arg("ramp", 16);
  real rs;

  hail_div = arg("hail_div", HAIL_RATE_DIV);
  session_div = arg("div", 1);
  leadin = arg("leadin", 1500);
  rs = real'(SYM_RATE_MAX_HZ) / real'(session_div);
  hail_clocks_per_symbol = real'(CLK_HZ) * real'(hail_div) / real'(SYM_RATE_MAX_HZ);
  lengths.max_length = arg("max_len", PAYLOAD_BYTES_MAX);
  lengths.min_length = arg("min_len", 1);
  stall_limit = arg("stall_limit", 4_000_000);
  cycle_limit = arg("cycle_limit", 400_000_000);

  for (int m = 0; m < 2; m++) begin
    setup[m] = new(IS_SMALL);
    setup[m].hail_phy = phy(hail_div, MOD_BPSK, 1);
    setup[m].fwd_phy = phy(session_div, modulation, 1);
    setup[m].rev_phy = phy(session_div, modulation, 1);
    setup[m].window = arg("window", WINDOW_MAX);
    setup[m].retx_limit = arg("retx_limit", 8);
    setup[m].code_rate = arg("rate", RATE_1_2);
    setup[m].sender_timeout_us = arg("sender_timeout_us", 200);
    setup[m].plcw_timer_us = arg("plcw_timer_us", 200);
    setup[m].recovery_us = arg("recovery_us", 300);
    setup[m].watchdog_us = arg("watchdog_us", 20000);
    setup[m].switch_deadline_us = arg("switch_deadline_us", 1000);
    setup[m].turn = {16'(arg("burst_blocks", 16)), 16'(arg("turn_10us", 500))};
    setup[m].tx0 = {8'h0, 8'(ramp), 16'(leadin)};
    setup[m].acq1 = {16'(leadin), 16'(arg("settle", setup[m].acq1[15:0]))};
    setup[m].poll_min = arg("poll_min", 500);
    setup[m].poll_max = arg("poll_max", 3000);
    setup[m].rx_supply = arg("rx_supply", 0);
  end
  setup[0].caller = 1'b1;

  // A receiver clock that runs slow needs a longer head start in the channel
  build(rs, delay);
  for (int m = 0; m < 2; m++) begin
    real sign_cfo = $urandom_range(1) ? cfo : -cfo;
    real sign_ppm = $urandom_range(1) ? ppm : -ppm;
    int unsigned head_start = delay;
    if (sign_ppm > 0.0) head_start += int'(sign_ppm * 1.0e-6 * real'(cycle_limit / CLKS_PER_SAMPLE)) + 8;
    channel[m].tune(sign_cfo, sign_ppm, head_start);
    if (esn0 < 60.0) channel[m].set_noise(esn0, expected_power(setup[m].tx1[11:0], 0.35));
    axi_sub[m].ready_percent = arg("axi_ready", 70);
    axi_sub[m].gap_percent = arg("axi_gap", 20);
    axi_sub[m].latency_max = arg("axi_latency", 40);
  end
endtask

// Reset, program and connect both, then wait for the session
task automatic bring_up();
  reset_both($urandom_range(40, 5));
  fork
    host[0].start();
    host[1].start();
  join
  start_hosts();
  wait_session(arg("session_limit", 40_000_000));
endtask

// Transmit bursts of each modem, from tx_on
longint unsigned burst_on[2][$];
longint unsigned burst_off[2][$];
bit was_on[2] = '{1'b0, 1'b0};

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    automatic bit on = port_vif[m].tx_on === 1'b1;
    if (on && !was_on[m]) begin
      burst_on[m].push_back(cycle);
      note($sformatf("%s starts burst %0d", modem_name[m], burst_on[m].size()));
    end
    if (!on && was_on[m]) begin
      burst_off[m].push_back(cycle);
      note($sformatf("%s ends burst %0d after %0d clocks", modem_name[m], burst_off[m].size(),
                     cycle - burst_on[m][$]));
    end
    was_on[m] = on;
  end
end

// Counter values against the host's own record
task automatic check_counters(bit expect_go_back);
  int unsigned values[2][NUM_COUNTERS];
  host[0].read_counters(values[0]);
  host[1].read_counters(values[1]);
  for (int m = 0; m < 2; m++) begin
    int unsigned p = 1 - m;
    int unsigned sent = values[m][0] + values[m][1] + values[m][2];
    mg_top_stream seq_in = board.streams[p][0];
    mg_top_stream exp_in = board.streams[p][1];
    mg_top_stream seq_out = board.streams[m][0];
    mg_top_stream exp_out = board.streams[m][1];

    if (values[m][3] != sent) begin
      fail($sformatf("%s: Total Tx %0d is not EXP Tx + SEQ Tx + SEQ Re-Tx = %0d", modem_name[m],
                     values[m][3], sent));
    end
    // A reset clears one side's counters, so only the other side's own
    // totals stay comparable
    if (values[m][8] > values[p][3] && !counters_restarted) begin
      fail($sformatf("%s: Total Rx %0d above the peer's Total Tx %0d", modem_name[m], values[m][8],
                     values[p][3]));
    end
    if (values[m][10] > values[p][9] && !counters_restarted && !counters_cleared) begin
      fail($sformatf("%s: PLCW Rx %0d above the peer's PLCW Tx %0d", modem_name[m],
                     values[m][10], values[p][9]));
    end
    if (values[m][5] + values[m][6] + values[m][7] > values[p][1] + values[p][2] && !counters_restarted) begin
      fail($sformatf("%s: %0d SEQ frames received in order, gap or repeat, peer sent %0d",
                     modem_name[m], values[m][5] + values[m][6] + values[m][7],
                     values[p][1] + values[p][2]));
    end
    if (values[m][1] < seq_out.acked && !counters_restarted || values[m][1] > seq_out.sent.size()) begin
      fail($sformatf("%s: SEQ Tx %0d with %0d acknowledged of %0d posted", modem_name[m],
                     values[m][1], seq_out.acked, seq_out.sent.size()));
    end
    if (counters_exact) begin
      if (values[m][4] != exp_in.delivered) begin
        fail($sformatf("%s: EXP Rx-ok %0d, host received %0d", modem_name[m], values[m][4],
                       exp_in.delivered));
      end
      if (values[m][5] != seq_in.delivered) begin
        fail($sformatf("%s: SEQ Rx-ok %0d, host received %0d", modem_name[m], values[m][5],
                       seq_in.delivered));
      end
      if (values[m][0] != exp_out.sent_ok) begin
        fail($sformatf("%s: EXP Tx %0d, %0d descriptors completed as sent", modem_name[m],
                       values[m][0], exp_out.sent_ok));
      end
    end
  end
  for (int m = 0; m < 2; m++) begin
    if (board.streams[m][0].unconfirmed > 0 && host[0].session_ends + host[1].session_ends == 0) begin
      fail($sformatf("%s: %0d SEQ frames unconfirmed with no session end", modem_name[m],
                     board.streams[m][0].unconfirmed));
    end
  end
  if (expect_go_back && values[0][24] + values[1][24] == 0) begin
    fail("the dropouts forced no go-back, so retransmission went untested");
  end
endtask

task automatic check_code_rate(int unsigned rate);
  for (int m = 0; m < 2; m++) begin
    logic [31:0] value;
    regs[m].rd(STATUS, value);
    if (status_code_rate(value) != rate) begin
      fail($sformatf("%s: transmit code rate %0d after a phase pinned at %0d", modem_name[m],
                     status_code_rate(value), rate));
    end
  end
endtask

task automatic modem_finish(bit expect_go_back);
  traffic = 1'b0;
  halt_hosts();
  check_counters(expect_go_back);
  for (int m = 0; m < 2; m++) note(channel[m].summary());
  finish_test();
endtask

// Traffic at one pinned code rate, with dropouts
task automatic traffic_phase(int unsigned rate, int unsigned frames, int unsigned exp_frames,
                             int unsigned drops);
  longint unsigned start = cycle;
  bit aimed = arg("aimed", 0) > 0;
  note($sformatf("phase at code rate %0d: %0d SEQ and %0d EXP frames each way, %0d dropouts", rate,
                 frames, exp_frames, drops));
  for (int m = 0; m < 2; m++) begin
    setup[m].code_rate = rate;
    regs[m].wr(CFG_MODE, setup[m].mode());
  end
  traffic = 1'b1;
  queue_traffic(frames, exp_frames);
  fork
    dropouts(drops, arg("drop_min", 1500), arg("drop_max", 4000), arg("drop_spacing", 150_000));
  join_none

  // Aimed dropouts find their frames with the on-air monitor
`ifdef MG_TOP_NO_AIR
  if (aimed) fail("aimed dropouts need the on-air monitor, which this build leaves out");
`else
  if (aimed) air_aim_start();
`endif
  wait_idle(arg("phase_limit", 100_000_000));
  traffic = 1'b0;
`ifndef MG_TOP_NO_AIR
  if (aimed) air_aim_check();
`endif
  check_code_rate(rate);
  note($sformatf("phase at code rate %0d done in %0d clocks", rate, cycle - start));
endtask

// Hailing to a full-duplex session, then SEQ and EXP both ways at each code rate
task automatic session_test();
  int unsigned rates = arg("rates", 3);
  int unsigned drops = arg("drops", 2);
  modem_setup();
  setup[0].code_rate = rates[0] ? RATE_UNCODED : RATE_1_2;
  setup[1].code_rate = setup[0].code_rate;
  bring_up();
  if (!(host[0].status & STATUS_FULL_DUPLEX) || !(host[1].status & STATUS_FULL_DUPLEX)) begin
    fail("session is not full duplex");
  end
  if (rates[0]) traffic_phase(RATE_UNCODED, arg("frames", 12), arg("exp_frames", 4), drops);
  if (rates[1]) traffic_phase(RATE_1_2, arg("frames", 12), arg("exp_frames", 4), drops);
  modem_finish(drops > 0);
endtask

// Every burst starts with its lead-in, so the first hail and the first reply
// are both heard: the caller hails once before the reply and proposes before
// the responder sends a second burst
task automatic hail_reply_test();
  longint unsigned hail_start, proposing, reply_on, reply_off;
  real leadin_symbols, shortest;
  int unsigned hails = 0;
  modem_setup();
  setup[0].poll_min = 100;
  setup[0].poll_max = 300;
  setup[1].poll_min = 100;
  setup[1].poll_max = 300;
  bring_up();

  hail_start = host[0].state_seen[2];
  proposing = host[0].state_seen[4];
  if (hail_start == 0 || proposing == 0 || burst_on[1].size() == 0 || burst_off[1].size() == 0) begin
    fail("the caller never hailed or never proposed, or the responder never answered");
    modem_finish(1'b0);
    return;
  end
  reply_on = burst_on[1][0];
  reply_off = burst_off[1][0];

  // Bursts of the caller that carry a hail before the reply began
  for (int i = 0; i < burst_on[0].size(); i++) begin
    longint unsigned off = i < burst_off[0].size() ? burst_off[0][i] : cycle;
    if (off > hail_start && burst_on[0][i] < reply_on) hails++;
  end
  if (hails != 1) fail($sformatf("the caller sent %0d hail bursts before the first reply", hails));

  if (burst_on[1].size() > 1 && burst_on[1][1] < proposing) begin
    fail("the caller proposed only after the responder's second burst, so the first reply was lost");
  end

  // The reply burst holds its lead-in and at least one block
  leadin_symbols = real'((leadin + 607) / 608 == 0 ? 608 : 608 * ((leadin + 607) / 608));
  shortest = (leadin_symbols + 608.0) * hail_clocks_per_symbol;
  note($sformatf("reply burst of %0d clocks (%0.0f symbols), lead-in %0.0f symbols, proposal %0d clocks after it ended",
                 reply_off - reply_on, real'(reply_off - reply_on) / hail_clocks_per_symbol,
                 leadin_symbols, longint'(proposing) - longint'(reply_off)));
  if (real'(reply_off - reply_on) < shortest) begin
    fail($sformatf("reply burst of %0d clocks is shorter than its lead-in and one block (%0.0f)",
                   reply_off - reply_on, shortest));
  end
  modem_finish(1'b0);
endtask

// Reset of one modem in mid-traffic, an access in the first clock after it,
// and a new session that delivers everything once
task automatic reset_test();
  int unsigned frames = arg("frames", 16);
  int unsigned victim = $urandom_range(1);
  int unsigned other = 1 - victim;
  int unsigned ups_before;
  modem_setup();
  setup[0].code_rate = arg("rate", RATE_UNCODED);
  setup[1].code_rate = setup[0].code_rate;
  // A caller whose responder was reset ends its session and must hail again
  setup[0].auto_rehail = 1'b1;
  bring_up();
  counters_exact = 1'b0;

  traffic = 1'b1;
  queue_traffic(frames, arg("exp_frames", 4));
  while (board.streams[victim][0].acked + board.streams[other][0].acked < frames / 2) begin
    @(posedge clk);
    if (!traffic) return;
  end

  // Reset at a random point of the clock, with the DMA busy
  note($sformatf("resetting %s with %0d frames open", modem_name[victim], board.open_count()));
  host[victim].halt();
  counters_restarted = 1'b1;
  ups_before = host[other].session_ups;
  repeat ($urandom_range(20)) #100ps;
  first_access(victim);
  host[victim].forget();
  host[victim].start();
  fork
    host[victim].run();
  join_none

  // Both sides must take up a new session
  begin
    longint unsigned start = cycle;
    while (!(host[victim].session_ups >= 1 && host[other].session_ups > ups_before &&
             (host[victim].status & STATUS_COMMITTED) && (host[other].status & STATUS_COMMITTED))) begin
      @(posedge clk);
      if (cycle - start > arg("session_limit", 40_000_000)) stall("no new session after the reset");
    end
    note($sformatf("new session after %0d clocks, %s saw %0d session ends", cycle - start,
                   modem_name[other], host[other].session_ends));
  end
  wait_idle(arg("phase_limit", 100_000_000));
  modem_finish(1'b0);
endtask

// Reset values, field masks, read-only and unmapped addresses, a write and a
// read in one clock, and an access in the first clock after reset
task automatic register_test();
  reg_reset_t resets[$];
  logic [31:0] value;
  logic [31:0] expected;
  logic [15:0] read_only[$];
  logic [15:0] unmapped[$];

  build(1.0e6, 16);
  reset_both(10);

  // Identity and build
  for (int m = 0; m < 2; m++) begin
    regs[m].rd(ID, value);
    if (value !== ID_VALUE) fail($sformatf("%s: ID 0x%08h", modem_name[m], value));
    regs[m].rd(BUILD, value);
    expected = {8'(LDD_LANES), 8'(NUM_BUFS), 8'(WINDOW_MAX), 7'h0, IS_SMALL};
    if (value !== expected) fail($sformatf("%s: BUILD 0x%08h, expected 0x%08h", modem_name[m], value, expected));
  end

  // Reset values of both copies
  cfg_resets(IS_SMALL, resets);
  foreach (resets[i]) begin
    regs[0].rd(resets[i].addr, value);
    if (value !== resets[i].value) begin
      fail($sformatf("register 0x%03h resets to 0x%08h, expected 0x%08h", resets[i].addr, value,
                     resets[i].value));
    end
    regs[0].rd(16'(live(resets[i].addr)), value);
    if (value !== resets[i].value) begin
      fail($sformatf("live copy of 0x%03h resets to 0x%08h, expected 0x%08h", resets[i].addr, value,
                     resets[i].value));
    end
  end
  for (int ring = 0; ring < 3; ring++) begin
    for (int offset = 0; offset < 24; offset += 4) begin
      regs[0].rd(SEQ_RING + 16'(32 * ring + offset), value);
      if (value !== 0) fail($sformatf("ring register 0x%03h resets to 0x%08h", SEQ_RING + 32 * ring + offset, value));
    end
  end
  for (int k = 0; k < NUM_COUNTERS; k++) begin
    regs[0].rd(counter_addr(k), value);
    if (value !== 0) fail($sformatf("counter %s resets to %0d", COUNTER_NAMES[k], value));
  end

  // Field masks and byte strobes; no session, so the live copy follows at once
  foreach (resets[i]) begin
    logic [31:0] data = $urandom;
    logic [3:0] strobe = 4'($urandom_range(15, 1));
    logic [31:0] bytes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    bit ok;
    if (resets[i].addr == CFG_MODE) data &= ~32'h1;
    regs[0].write(resets[i].addr, data, strobe, ok);
    expected = ((resets[i].value & ~bytes) | (data & bytes)) & resets[i].mask;
    regs[0].rd(resets[i].addr, value);
    if (value !== expected) begin
      fail($sformatf("register 0x%03h reads 0x%08h after writing 0x%08h with strobes %b, expected 0x%08h",
                     resets[i].addr, value, data, strobe, expected));
    end
    repeat (4) @(posedge clk);
    regs[0].rd(16'(live(resets[i].addr)), value);
    if (value !== expected) begin
      fail($sformatf("live copy of 0x%03h reads 0x%08h with no session, shadow 0x%08h",
                     resets[i].addr, value, expected));
    end
  end

  // Read-only and unmapped addresses ignore writes and answer OKAY
  read_only = '{ID, BUILD, STATUS, END_CAUSE, ARQ_STATE, PHY_IN_USE, SEQ_RING + RING_TAIL, CNT_EXP_TX, CNT_PARITY,
                16'(live(CFG_ADDR)), SNAP_AGC};
  foreach (read_only[i]) begin
    logic [31:0] before_value;
    regs[0].rd(read_only[i], before_value);
    regs[0].wr(read_only[i], $urandom);
    regs[0].rd(read_only[i], value);
    if (read_only[i] != STATUS && value !== before_value) begin
      fail($sformatf("read-only 0x%03h changed from 0x%08h to 0x%08h by a write", read_only[i],
                     before_value, value));
    end
  end
  unmapped = '{16'h024, 16'h03C, 16'h0A0, 16'h0FC, 16'h1A0, 16'h260, 16'h3FC, 16'h5FC, 16'h7FC,
               16'h840, 16'hA00, 16'hFFFC};
  foreach (unmapped[i]) begin
    regs[0].wr(unmapped[i], 32'hFFFF_FFFF);
    regs[0].rd(unmapped[i], value);
    if (value !== 0) fail($sformatf("unmapped 0x%03h reads 0x%08h", unmapped[i], value));
  end
  regs[0].rd(CMD, value);
  if (value !== 0) fail($sformatf("CMD reads 0x%08h", value));

  // A write and a read of one register in the same clock: the read sees the old value
  begin
    virtual mg_top_axil_if vif = axil_vif[0];
    logic [31:0] old_value;
    logic [31:0] new_value = $urandom & 32'hFFFF_FFFF;
    regs[0].rd(CFG_FWD_FREQ, old_value);
    @(posedge clk);
    vif.awvalid <= 1'b1;
    vif.awaddr <= CFG_FWD_FREQ;
    vif.wvalid <= 1'b1;
    vif.wdata <= new_value;
    vif.wstrb <= 4'hF;
    vif.arvalid <= 1'b1;
    vif.araddr <= CFG_FWD_FREQ;
    vif.rready <= 1'b1;
    vif.bready <= 1'b1;
    // Hold each request until it is taken; only the clock of the taking matters
    begin
      bit aw_done = 1'b0;
      bit w_done = 1'b0;
      bit ar_done = 1'b0;
      longint unsigned aw_at, ar_at;
      int unsigned waited = 0;
      while (!(aw_done && w_done && ar_done) && waited++ < 1000) begin
        @(posedge clk);
        if (!aw_done && vif.awready) begin
          aw_done = 1'b1;
          aw_at = cycle;
          vif.awvalid <= 1'b0;
        end
        if (!w_done && vif.wready) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
        if (!ar_done && vif.arready) begin
          ar_done = 1'b1;
          ar_at = cycle;
          vif.arvalid <= 1'b0;
        end
      end
      if (!(aw_done && w_done && ar_done)) fail("register write or read not taken in 1,000 clocks");
      else note($sformatf("write address taken in clock %0d, read address in clock %0d", aw_at, ar_at));
    end
    begin
      bit r_done = 1'b0;
      bit b_done = 1'b0;
      int unsigned waited = 0;
      while (!(r_done && b_done) && waited++ < 1000) begin
        @(posedge clk);
        if (!r_done && vif.rvalid && vif.rready) begin
          r_done = 1'b1;
          vif.rready <= 1'b0;
          if (vif.rdata !== old_value) begin
            fail($sformatf("read in the clock of a write returned 0x%08h, old value 0x%08h",
                           vif.rdata, old_value));
          end
        end
        if (!b_done && vif.bvalid && vif.bready) begin
          b_done = 1'b1;
          vif.bready <= 1'b0;
        end
      end
      if (!(r_done && b_done)) fail("register read data or write response missing");
    end
    regs[0].rd(CFG_FWD_FREQ, value);
    if (value !== new_value) fail("write in the clock of a read was lost");
  end

  // Ring base and size hold while the ring is enabled
  regs[0].wr(SEQ_RING + RING_BASE_LO, 32'h0000_1000);
  regs[0].wr(SEQ_RING + RING_SIZE, 4);
  regs[0].wr(SEQ_RING + RING_CTRL, RING_ENABLE);
  regs[0].wr(SEQ_RING + RING_BASE_LO, 32'h0000_2000);
  regs[0].wr(SEQ_RING + RING_SIZE, 6);
  regs[0].rd(SEQ_RING + RING_BASE_LO, value);
  if (value !== 32'h0000_1000) fail($sformatf("BASE_LO written while enabled: 0x%08h", value));
  regs[0].rd(SEQ_RING + RING_SIZE, value);
  if (value !== 4) fail($sformatf("SIZE written while enabled: %0d", value));
  regs[0].wr(SEQ_RING + RING_CTRL, 0);

  // Access in the first clock after reset, on both modems
  first_access(0);
  first_access(1);
  for (int m = 0; m < 2; m++) begin
    regs[m].rd(CFG_MODE, value);
    if (value !== 0) fail($sformatf("%s: CFG_MODE 0x%08h after the second reset", modem_name[m], value));
  end

  // The frame store comes ready within its initialization time
  begin
    longint unsigned start = cycle;
    do begin
      regs[0].rd(STATUS, value);
    end while (!(value & STATUS_BUF_READY) && cycle - start < 4096);
    if (!(value & STATUS_BUF_READY)) fail("STATUS.buf_ready not set 4,096 clocks after reset");
  end

  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask

// Double error in a held SEQ frame: the frame is fetched again and delivered once
task automatic double_error_test();
  mg_macro_backdoor_pkg::macro_handle macros[$];
  mg_top_frame target;
  mg_top_frame frame;
  longint unsigned mark;
  int unsigned flips = 0;
  int unsigned frames = arg("frames", 8);
  string modem_path = "g_modem[0]";

  modem_setup();
  lengths.max_length = PAYLOAD_BYTES_MAX - 8;
  setup[0].code_rate = RATE_UNCODED;
  setup[1].code_rate = RATE_UNCODED;
  bring_up();
  counters_exact = 1'b0;

  // Only the target fills word 255 of its buffer, so the backdoor can find it
  mg_macro_backdoor_pkg::find_macros(2048, 39, macros);
  foreach (macros[i]) if (has_text(macros[i].path, modem_path)) macros[i].record_accesses = 1'b1;
  mark = cycle;
  traffic = 1'b1;
  for (int i = 0; i < frames; i++) begin
    frame = new(1'b0, 0, i == frames / 2 ? PAYLOAD_BYTES_MAX : lengths.pick());
    if (i == frames / 2) target = frame;
    host[0].queue_seq(frame);
  end
  host[0].kick = 1'b1;

  // Cut the acknowledgments, so the frame is held once it is sent
  while (target.submit_cycle == 0) @(posedge clk);
  channel[1].cut = 1'b1;
  repeat (arg("hold_wait", 400_000)) @(posedge clk);

  foreach (macros[i]) begin
    if (!has_text(macros[i].path, modem_path)) continue;
    for (int k = 0; k < macros[i].accesses.size(); k++) begin
      mg_macro_backdoor_pkg::macro_access_t access = macros[i].accesses[k];
      if (flips == 0 && access.write && access.cycle > mark && access.addr % 256 == 255) begin
        int unsigned word = access.addr - 255 + $urandom_range(254, 1);
        int unsigned first = $urandom_range(38);
        macros[i].flip(word, first);
        macros[i].flip(word, (first + $urandom_range(37, 1)) % 39);
        note($sformatf("two bits flipped in word %0d of %s", word, macros[i].path));
        flips++;
      end
    end
    macros[i].record_accesses = 1'b0;
    macros[i].accesses.delete();
  end
  if (flips == 0) fail("the backdoor found no buffer holding the target frame");

  // Restore the return path after the sender has met the error
  repeat (arg("hold_wait", 400_000)) @(posedge clk);
  channel[1].cut = 1'b0;
  wait_idle(arg("phase_limit", 100_000_000));
  if (target.delivered != 1) fail($sformatf("%s delivered %0d times", target.describe(), target.delivered));
  if (host[0].double_errors == 0) fail("no double-error interrupt from the modem holding the frame");
  modem_finish(1'b0);
endtask

// AXI error responses: a read error stops a transmit ring and a write error
// the receive ring, and after the host enables them again every frame arrives once
task automatic dma_error_test();
  mg_top_frame frame;
  longint unsigned start;
  int unsigned slot;
  modem_setup();
  setup[0].code_rate = RATE_UNCODED;
  setup[1].code_rate = RATE_UNCODED;
  bring_up();
  counters_exact = 1'b0;
  traffic = 1'b1;

  // Read error on the payload of an EXP frame of A
  host[0].halt();
  frame = new(1'b1, 0, 300);
  host[0].queue_exp(frame);
  slot = host[0].exp_ring.head;
  host[0].feed(host[0].exp_ring, host[0].exp_pending);
  memory[0].add_error(host[0].exp_ring.buffers[slot] + 8 * $urandom_range(36), 8, 1'b0);
  fork
    host[0].run();
  join_none
  start = cycle;
  while (host[0].exp_ring.stop_cause == 0) begin
    @(posedge clk);
    if (cycle - start > arg("stop_limit", 2_000_000)) stall("EXP ring did not stop on a read error");
  end
  if (host[0].exp_ring.stop_cause != RING_CAUSE_READ) begin
    fail($sformatf("EXP ring stopped with cause %0d on a read error", host[0].exp_ring.stop_cause));
  end
  memory[0].clear_errors();
  host[0].halt();
  host[0].restart_ring(host[0].exp_ring);
  fork
    host[0].run();
  join_none

  // Write error on the next receive buffer of B
  host[1].halt();
  slot = host[1].rx_ring.tail;
  memory[1].add_error(host[1].rx_ring.buffers[slot], PAYLOAD_BYTES_MAX, 1'b1);
  fork
    host[1].run();
  join_none
  for (int i = 0; i < 4; i++) begin
    frame = new(1'b0, 0, lengths.pick());
    host[0].queue_seq(frame);
  end
  host[0].kick = 1'b1;
  start = cycle;
  while (host[1].rx_ring.stop_cause == 0) begin
    @(posedge clk);
    if (cycle - start > arg("stop_limit", 2_000_000)) stall("receive ring did not stop on a write error");
  end
  if (host[1].rx_ring.stop_cause != RING_CAUSE_WRITE) begin
    fail($sformatf("receive ring stopped with cause %0d on a write error", host[1].rx_ring.stop_cause));
  end
  memory[1].clear_errors();
  host[1].halt();
  host[1].restart_ring(host[1].rx_ring);
  fork
    host[1].run();
  join_none

  queue_traffic(arg("frames", 4), 1);
  wait_idle(arg("phase_limit", 100_000_000));
  if (host[0].dma_errors == 0 || host[1].dma_errors == 0) fail("a ring stop raised no dma_error interrupt");
  modem_finish(1'b0);
endtask

// Simulation speed: both modems, or A alone with B held in reset, hail for a
// fixed number of clocks with noise on both receivers
task automatic speed_test();
  int unsigned modems = arg("modems", 2);
  longint unsigned clocks = arg("clocks", 1_000_000);
  longint unsigned start;
  modem_setup();
  reset_both(10);
  if (modems == 1) rst_n[1] = 1'b0;
  host[0].start();
  if (modems == 2) host[1].start();
  fork
    host[0].run();
  join_none
  if (modems == 2) begin
    fork
      host[1].run();
    join_none
  end
  start = cycle;
  note($sformatf("running %0d clocks with %0d modems", clocks, modems));
  repeat (clocks) @(posedge clk);
  note($sformatf("ran %0d clocks", cycle - start));
  host[0].halt();
  if (modems == 2) host[1].halt();
  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask
