// Go-back-n unit test, two units back to back

module tb_mg_arq_unit;
  import mg_pkg::*;
  import tb_arq_pkg::*;

  localparam int unsigned TICK_CLOCKS = 8;
  localparam longint unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam longint unsigned PHASE_CLOCKS = 600_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic us_tick = 1'b0;
  int unsigned tick_count = 0;
  longint unsigned cycle = 0;
  board_t board;
  int unsigned retx[2];
  int unsigned timeouts[2];
  int unsigned go_backs[2];

  always #1 clk = !clk;

  // Microsecond tick, compressed so that timers expire within the test
  always @(posedge clk) begin
    tick_count <= (tick_count == TICK_CLOCKS - 1) ? 0 : tick_count + 1;
    us_tick <= tick_count == TICK_CLOCKS - 1;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", cycle);
  end

  tb_arq_end #(
      .NAME("A"),
      .SIDE(0)
  ) a (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .us_tick_i(us_tick)
  );

  tb_arq_end #(
      .NAME("B"),
      .SIDE(1)
  ) b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .us_tick_i(us_tick)
  );

  // Carry what each end puts on air to the other
  always @(posedge clk) begin
    while (a.to_peer.size() > 0) b.from_peer.push_back(a.to_peer.pop_front());
    while (b.to_peer.size() > 0) a.from_peer.push_back(b.to_peer.pop_front());
  end

  task automatic clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic configure(int unsigned window, int unsigned limit);
    a.cfg = '0;
    a.cfg.window = WINDOW_W'(window);
    a.cfg.retx_limit = 8'(limit);
    a.cfg.plcw_timer_us = 24'd150;
    b.cfg = a.cfg;
    a.sender_timeout_us = 24'd600;
    b.sender_timeout_us = 24'd600;
  endtask

  task automatic start_session(int number);
    @(posedge clk);
    a.session_number = number;
    b.session_number = number;
    a.session = '{
        active: 1'b1,
        committed: 1'b1,
        hailing: 1'b0,
        caller: 1'b1,
        session: mg_session_t'(number),
        full_duplex: 1'b1,
        tx_turn: 1'b1,
        tx_code_rate: RATE_1_2
    };
    b.session = a.session;
    b.session.caller = 1'b0;
    a.session_reset <= 1'b1;
    b.session_reset <= 1'b1;
    @(posedge clk);
    a.session_reset <= 1'b0;
    b.session_reset <= 1'b0;
  endtask

  task automatic end_session();
    @(posedge clk);
    a.session_end <= 1'b1;
    b.session_end <= 1'b1;
    @(posedge clk);
    a.session_end <= 1'b0;
    b.session_end <= 1'b0;
    a.session.active = 1'b0;
    b.session.active = 1'b0;
    a.session.committed = 1'b0;
    b.session.committed = 1'b0;
  endtask

  // Wait until both ends are quiet, or fail at the phase limit
  task automatic settle(string phase);
    longint unsigned start = cycle;
    while (!(a.quiet() && b.quiet())) begin
      clocks(100);
      if (cycle - start > PHASE_CLOCKS) begin
        $display("ERROR: %s did not settle: A %0d to send %0d to complete, B %0d %0d", phase,
                 a.submit.size(), a.seq_expect_done.size(), b.submit.size(),
                 b.seq_expect_done.size());
        a.errors++;
        return;
      end
    end
    clocks(2000);
    $display("%s: done at cycle %0d, A completions %0d, B completions %0d, retx A %0d B %0d",
             phase, cycle, a.completions, b.completions, retx[0], retx[1]);
  endtask

  // Count only out of reset, as the ends count the limit pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (a.evt.seq_retx) retx[0]++;
      if (b.evt.seq_retx) retx[1]++;
      if (a.evt.timeout) timeouts[0]++;
      if (b.evt.timeout) timeouts[1]++;
      if (a.evt.go_back) go_backs[0]++;
      if (b.evt.go_back) go_backs[1]++;
    end
  end

  function automatic int delivered_in(int side, int session);
    if (side == 0) return a.delivered_count.exists(session) ? a.delivered_count[session] : 0;
    return b.delivered_count.exists(session) ? b.delivered_count[session] : 0;
  endfunction

  // Every SEQ frame of the session reached the other host, once and in order
  task automatic check_all_delivered(int session);
    int sent_a = board.sent.exists(
        board.sent_key(0, session)
    ) ? board.sent[board.sent_key(
        0, session
    )].size() : 0;
    int sent_b = board.sent.exists(
        board.sent_key(1, session)
    ) ? board.sent[board.sent_key(
        1, session
    )].size() : 0;
    if (delivered_in(1, session) != sent_a) begin
      $display("ERROR: session %0d: B's host got %0d of A's %0d SEQ frames", session, delivered_in(
               1, session), sent_a);
      a.errors++;
    end
    if (delivered_in(0, session) != sent_b) begin
      $display("ERROR: session %0d: A's host got %0d of B's %0d SEQ frames", session, delivered_in(
               0, session), sent_b);
      b.errors++;
    end
  endtask

  initial begin
    board   = new();
    a.board = board;
    b.board = board;
    configure(8, 16);
    a.session = '0;
    b.session = '0;
    $display("reset");
    clocks(5);
    rst_n = 1'b1;

    // A frame waits at the port in the first clock after reset
    a.queue_frames(1, 0);
    start_session(1);

    $display("phase 1: clean channel, window 8, SEQ and EXP both ways");
    a.queue_frames(200, 15);
    b.queue_frames(200, 15);
    settle("phase 1");
    check_all_delivered(1);
    if (retx[0] != 0 || retx[1] != 0) begin
      $display("ERROR: retransmissions on a clean channel: %0d %0d", retx[0], retx[1]);
      a.errors++;
    end

    $display("phase 2: 10%% loss of frames and PLCWs, double errors in waiting frames");
    a.loss_percent = 10;
    b.loss_percent = 10;
    a.ded_per_mille = 20;
    b.ded_per_mille = 20;
    a.rx_ready_percent = 3;
    b.rx_ready_percent = 3;
    a.queue_frames(300, 10);
    b.queue_frames(300, 10);
    settle("phase 2");
    check_all_delivered(1);

    a.rx_ready_percent = 70;
    b.rx_ready_percent = 70;
    $display("phase 3: window 1, loss 20%%, sequence wrap");
    configure(1, 30);
    a.loss_percent = 20;
    b.loss_percent = 20;
    a.queue_frames(120, 0);
    b.queue_frames(120, 0);
    settle("phase 3");
    check_all_delivered(1);

    $display("phase 4: full window, one lost frame with many in flight");
    configure(WINDOW_MAX, 16);
    a.loss_percent = 0;
    b.loss_percent = 0;
    a.ded_per_mille = 0;
    b.ded_per_mille = 0;
    a.air_clocks = 20;
    b.air_clocks = 20;
    a.air_delay = 1500;
    b.air_delay = 1500;
    go_backs[0] = 0;
    timeouts[0] = 0;
    retx[0] = 0;
    a.queue_frames(40, 0);
    // lose exactly one of A's frames once ten are in flight
    wait (mg_seq_t'(a.dut.vs_o - a.dut.va_o) >= 8'd10);
    a.drop_next_frame = 1'b1;
    settle("phase 4");
    check_all_delivered(1);
    if (a.frames_dropped != 1 || go_backs[0] != 1 || timeouts[0] != 0) begin
      $display("ERROR: one lost frame gave %0d go-backs and %0d timeouts", go_backs[0],
               timeouts[0]);
      a.errors++;
    end
    $display("phase 4: one lost frame, %0d go-back, %0d frames sent again", go_backs[0], retx[0]);

    $display("phase 5: session ends in mid-traffic, then a new session");
    a.air_delay  = 100;
    b.air_delay  = 100;
    a.air_clocks = 60;
    b.air_clocks = 60;
    configure(8, 16);
    a.loss_percent = 5;
    b.loss_percent = 5;
    a.queue_frames(100, 10);
    b.queue_frames(100, 10);
    clocks(6000);
    end_session();
    // the host stops handing over frames until the next session
    clocks(20000);
    a.submit.delete();
    b.submit.delete();
    start_session(2);
    a.queue_frames(80, 10);
    b.queue_frames(80, 10);
    settle("phase 5");
    check_all_delivered(2);
    $display("phase 5: %0d and %0d completions unconfirmed at the session end", a.unconfirmed,
             b.unconfirmed);

    $display("phase 6: reset in mid-traffic");
    a.queue_frames(100, 10);
    b.queue_frames(100, 10);
    clocks(5000);
    rst_n = 1'b0;
    clocks(3);
    a.reset_models();
    b.reset_models();
    rst_n = 1'b1;
    start_session(3);
    a.loss_percent = 5;
    b.loss_percent = 5;
    a.queue_frames(60, 10);
    b.queue_frames(60, 10);
    settle("phase 6");
    check_all_delivered(3);

    // Everything handed back
    if (a.held_buffers() != 0 || b.held_buffers() != 0) begin
      $display("ERROR: buffers still held at the end: A %0d B %0d", a.held_buffers(),
               b.held_buffers());
      a.errors++;
    end
    if (a.limit_pulses + b.limit_pulses != 0) begin
      $display("ERROR: retransmission limit reached %0d times", a.limit_pulses + b.limit_pulses);
      a.errors++;
    end
    $display("double errors injected: A %0d B %0d, frames without a receive buffer: %0d %0d",
             a.ded_injected, b.ded_injected, a.dropped_rx, b.dropped_rx);

    if (a.errors + b.errors != 0) begin
      $fatal(1, "%0d errors", a.errors + b.errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
