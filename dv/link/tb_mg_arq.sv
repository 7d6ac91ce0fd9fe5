// Go-back-n testbench

module tb_mg_arq;
  import mg_pkg::*;
  import mg_link_model_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned TICK_CLOCKS = 8;
  localparam longint unsigned WATCHDOG_CLOCKS = 20_000_000;
  localparam longint unsigned PHASE_CLOCKS = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic us_tick = 1'b0;
  int unsigned tick_count = 0;

  always #(PERIOD / 2) clk = !clk;

  // Microsecond tick, compressed so that timers expire within the test
  always @(posedge clk) begin
    tick_count <= tick_count == TICK_CLOCKS - 1 ? 0 : tick_count + 1;
    us_tick <= tick_count == TICK_CLOCKS - 1;
  end

  tb_mg_arq_side #(
      .NAME("A")
  ) a (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .us_tick_i(us_tick)
  );

  tb_mg_arq_side #(
      .NAME("B")
  ) b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .us_tick_i(us_tick)
  );

  // Carry what each side puts on air to the other
  always @(posedge clk) begin
    while (a.to_peer.size() > 0) b.from_peer.push_back(a.to_peer.pop_front());
    while (b.to_peer.size() > 0) a.from_peer.push_back(b.to_peer.pop_front());
  end

  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  int unsigned     scale = 1;
  bit              short_run;

  always @(posedge clk) cycle <= cycle + 1;

  // Cover points
  window_full_plcws_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      b.lose_word_percent == 100 && a.session.committed && mg_seq_t'(a.vs - a.va) == a.cfg.window);

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  task automatic clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Session set-up, as the session unit would do it
  // ---------------------------------------------------------------------------

  int unsigned session_number = 0;

  task automatic start_session(input int unsigned window, input int unsigned timeout_us,
                               input int unsigned plcw_us, input int unsigned limit);
    mg_session_info_t info = '0;
    link_scoreboard   a_to_b = new("A to B");
    link_scoreboard   b_to_a = new("B to A");
    session_number = (session_number + 1) % (1 << SESSION_W);
    info.active = 1'b1;
    info.committed = 1'b1;
    info.full_duplex = 1'b1;
    info.session = 4'(session_number);
    info.tx_code_rate = RATE_1_2;
    a.cfg = '{
        window: 7'(window),
        sender_timeout_us: 24'(timeout_us),
        plcw_timer_us: 24'(plcw_us),
        retx_limit: 8'(limit)
    };
    b.cfg = a.cfg;
    a.sender_timeout_us = 24'(timeout_us);
    b.sender_timeout_us = 24'(timeout_us);
    a.sender = new(window, limit);
    b.sender = new(window, limit);
    a.sender.session = info.session;
    b.sender.session = info.session;
    a.receiver.reset();
    b.receiver.reset();
    a.receiver.session = info.session;
    b.receiver.session = info.session;
    a.outgoing = a_to_b;
    b.incoming = a_to_b;
    b.outgoing = b_to_a;
    a.incoming = b_to_a;
    a.session_ended = 1'b0;
    b.session_ended = 1'b0;
    @(negedge clk);
    a.session = info;
    b.session = info;
    a.session_reset = 1'b1;
    b.session_reset = 1'b1;
    @(negedge clk);
    a.session_reset = 1'b0;
    b.session_reset = 1'b0;
  endtask

  // A retransmission limit ends the session at both ends
  always @(posedge clk) begin
    if (rst_n && (a.retx_limit || b.retx_limit)) begin
      a.session_ended = 1'b1;
      b.session_ended = 1'b1;
      a.session_end <= 1'b1;
      b.session_end <= 1'b1;
    end else begin
      a.session_end <= 1'b0;
      b.session_end <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function automatic link_frame make_frame(mg_frame_type_e ftype, int unsigned max_len);
    link_frame frame = new();
    frame.ftype = ftype;
    frame.addr  = 16'h0001;
    frame.fill_random($urandom_range(max_len));
    return frame;
  endfunction

  task automatic offer(input int unsigned seq_frames, input int unsigned exp_frames,
                       input int unsigned gap);
    int unsigned seq_left = seq_frames;
    int unsigned exp_left = exp_frames;
    fork
      begin
        running.push_back(process::self());
        while (seq_left + exp_left > 0) begin
          bit exp = exp_left > 0 && $urandom_range(seq_left + exp_left - 1) < exp_left;
          if (exp) exp_left--;
          else seq_left--;
          a.host_send(make_frame(exp ? FRAME_EXP : FRAME_SEQ, 300));
          clocks($urandom_range(gap));
        end
      end
      begin
        int unsigned back_seq = seq_frames;
        int unsigned back_exp = exp_frames;
        running.push_back(process::self());
        while (back_seq + back_exp > 0) begin
          bit exp = back_exp > 0 && $urandom_range(back_seq + back_exp - 1) < back_exp;
          if (exp) back_exp--;
          else back_seq--;
          b.host_send(make_frame(exp ? FRAME_EXP : FRAME_SEQ, 300));
          clocks($urandom_range(gap));
        end
      end
    join
  endtask

  // Wait until every SEQ frame of both directions is delivered and acknowledged
  task automatic settle(input string phase, input longint unsigned bound);
    longint unsigned start = cycle;
    while (!(a.outgoing.seq_acked == a.outgoing.seq_sent.size()
             && b.outgoing.seq_acked == b.outgoing.seq_sent.size())) begin
      clocks(100);
      if (a.session_ended) break;
      if (cycle - start > bound) begin
        fail($sformatf(
             "%s: stalled, A to B %0d of %0d acknowledged, B to A %0d of %0d",
             phase,
             a.outgoing.seq_acked,
             a.outgoing.seq_sent.size(),
             b.outgoing.seq_acked,
             b.outgoing.seq_sent.size()
             ));
        break;
      end
    end
    // A session end completes every frame still held before the next session
    while (a.session_ended && (a.handed_over.size() != 0 || b.handed_over.size() != 0)) begin
      clocks(100);
      if (cycle - start > bound) begin
        fail($sformatf("%s: frames never completed after the session end", phase));
        break;
      end
    end
    a.outgoing.check_complete(a.session_ended);
    b.outgoing.check_complete(b.session_ended);
    errors += a.outgoing.errors + b.outgoing.errors;
    a.outgoing.summary();
    b.outgoing.summary();
    $display(
        "tb_mg_arq: %s in %0d clocks: go-backs %0d/%0d, timeouts %0d/%0d, resent %0d/%0d, limits %0d/%0d, no receive buffer %0d/%0d",
        phase, cycle - start, a.go_backs, b.go_backs, a.timeouts, b.timeouts, a.seq_resent,
        b.seq_resent, a.limits, b.limits, a.no_buffer_drops, b.no_buffer_drops);
  endtask

  task automatic clear_counts();
    a.go_backs = 0;
    b.go_backs = 0;
    a.timeouts = 0;
    b.timeouts = 0;
    a.seq_resent = 0;
    b.seq_resent = 0;
    a.limits = 0;
    b.limits = 0;
    a.no_buffer_drops = 0;
    b.no_buffer_drops = 0;
  endtask

  // Framing and delivery models of both sides, restarted after a reset. Each
  // process that the test starts is killed by its own handle at a reset,
  // because the coverage simulator leaves the children of a killed process
  // running, and old workers would then take requests beside the new ones.
  process      running              [$];
  bit          queued_before_commit;
  int unsigned held_corrupted;

  task automatic start_workers();
    fork
      begin
        running.push_back(process::self());
        fork
          begin
            running.push_back(process::self());
            a.framing_tx();
          end
          begin
            running.push_back(process::self());
            b.framing_tx();
          end
          begin
            running.push_back(process::self());
            a.framing_rx();
          end
          begin
            running.push_back(process::self());
            b.framing_rx();
          end
          begin
            running.push_back(process::self());
            a.deliver_worker();
          end
          begin
            running.push_back(process::self());
            b.deliver_worker();
          end
        join
      end
    join_none
    #0;
  endtask

  function automatic void stop_running();
    foreach (running[index]) running[index].kill();
    running.delete();
  endfunction

  // Single upsets in one copy of a voted register of either unit, one every
  // few hundred clocks when +upsets gives the period
  int unsigned upset_period = 0;

  initial begin
    if ($value$plusargs("upsets=%d", upset_period) && upset_period != 0) begin
      $display("tb_mg_arq: one upset about every %0d clocks", upset_period);
      forever begin
        clocks($urandom_range(upset_period / 2, upset_period));
        if (rst_n) begin
          if ($urandom_range(1)) a.upset_one();
          else b.upset_one();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PLCW timer in force
  // ---------------------------------------------------------------------------

  // Measure the spacing of the PLCWs that A's timer alone requests, with no
  // traffic, after the register and the floor from the session unit change.
  // The first capture after a change may still end a period counted under
  // the old setting, so the spacing is taken from the second capture on.
  task automatic check_plcw_period(input int unsigned timer_us, input int unsigned floor_us,
                                   input int unsigned expected_us);
    localparam int unsigned SPACINGS = 4;
    longint unsigned start = cycle;
    longint unsigned spacing;
    longint unsigned nominal = longint'(expected_us) * TICK_CLOCKS;
    @(negedge clk);
    a.cfg.plcw_timer_us = 24'(timer_us);
    a.plcw_floor_us = 24'(floor_us);
    a.plcw_cycles.delete();
    while (a.plcw_cycles.size() < SPACINGS + 2) begin
      clocks(TICK_CLOCKS);
      if (cycle - start > (SPACINGS + 4) * (nominal + 100) * 2) begin
        fail($sformatf(
             "timer %0d us, floor %0d us: %0d PLCWs, %0d expected",
             timer_us,
             floor_us,
             a.plcw_cycles.size(),
             SPACINGS + 2
             ));
        return;
      end
    end
    for (int k = 2; k < SPACINGS + 2; k++) begin
      spacing = a.plcw_cycles[k] - a.plcw_cycles[k-1];
      if (spacing + 2 * TICK_CLOCKS < nominal || spacing > nominal + 2 * TICK_CLOCKS) begin
        fail($sformatf(
             "timer %0d us, floor %0d us: PLCWs %0d clocks apart, %0d expected",
             timer_us,
             floor_us,
             spacing,
             nominal
             ));
      end
    end
    $display("tb_mg_arq: timer %0d us, floor %0d us: PLCWs every %0d clocks (%0d us)", timer_us,
             floor_us, spacing, spacing / TICK_CLOCKS);
  endtask

  task automatic plcw_period_phase();
    start_session(8, 4000, 300, 8);
    clocks(100);
    check_plcw_period(300, 0, 300);
    check_plcw_period(300, 120, 300);
    check_plcw_period(100, 700, 700);
    check_plcw_period(0, 450, 450);
    check_plcw_period(100, 200, 200);
    check_plcw_period(250, 250, 250);
    if (a.frames_sent + b.frames_sent != 0) fail("frames were sent in the PLCW timer phase");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("scale=%d", scale));
    short_run = $test$plusargs("short");
    #10ps rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    start_workers();

    // Check the PLCW timer in force alone when asked
    if ($test$plusargs("plcw_period")) begin
      plcw_period_phase();
      if (errors + a.errors + b.errors == 0) $display("TEST PASSED");
      else $display("FATAL: tb_mg_arq: %0d errors", errors + a.errors + b.errors);
      $finish;
    end

    // Nothing goes out before the session commits
    start_session(WINDOW_MAX, 4000, 400, 8);
    a.session.committed = 1'b0;
    b.session.committed = 1'b0;
    fork
      begin
        offer(10, 2, 0);
        queued_before_commit = 1'b1;
      end
    join_none
    clocks(20_000);
    if (a.frames_sent + b.frames_sent != 0) fail("frames sent before the session committed");
    a.session.committed = 1'b1;
    b.session.committed = 1'b1;
    while (!queued_before_commit) clocks(1);
    settle("commit after frames were queued", PHASE_CLOCKS);

    // Full window, clean, past the sequence wrap in both directions, with hosts fast enough
    // that no receive buffer runs out
    clear_counts();
    a.deliver_delay_max = 8;
    b.deliver_delay_max = 8;
    offer(300 * scale, 30, 20);
    settle("full window across the wrap", PHASE_CLOCKS);
    if (a.no_buffer_drops + b.no_buffer_drops != 0)
      fail("receive buffers ran out with a fast host");
    if (a.go_backs + b.go_backs != 0) fail("go-back on a clean channel");

    // One lost SEQ frame with many in flight: one go-back and no termination
    clear_counts();
    a.drop_next_seq = 0;
    fork
      offer(120, 0, 5);
      begin
        clocks(3000);
        a.drop_next_seq = 1;
      end
    join
    settle("one loss with many in flight", PHASE_CLOCKS);
    if (a.go_backs != 1 || a.limits != 0) begin
      fail($sformatf("one lost frame gave %0d go-backs and %0d limits", a.go_backs, a.limits));
    end
    a.deliver_delay_max = 200;
    b.deliver_delay_max = 200;

    // Skip to the reset phase in a short run
    if (!short_run) begin
      // Every copy of one SEQ frame lost for a while: the peer's timer PLCWs repeat the held V(R),
      // and only the sender timeout can end the hold
      clear_counts();
      start_session(8, 2000, 100, 30);
      a.drop_seq = 8'd5;
      a.drop_seq_until = cycle + 40_000;
      offer(20, 0, 20);
      settle("one frame lost until the hold must time out", 200_000);
      $display("tb_mg_arq: %0d copies of seq 5 lost, %0d sender timeouts", a.dropped_copies,
               a.timeouts);
      if (a.timeouts == 0) fail("the sender never timed out while its held frame stayed lost");

      // A rewind to the resume point the sender holds: the flag is ignored, so the sender
      // timeout must end the hold
      clear_counts();
      start_session(16, 2000, 400, 30);
      b.deliver_delay_max = 3000;
      a.drop_seq = 8'd5;
      a.drop_seq_copies = 1;
      fork
        offer(24, 0, 10);
        begin
          automatic longint unsigned start = cycle;
          while (!(a.go_backs > 0 && b.receiver.vr > 8'd7)) begin
            clocks(10);
            if (cycle - start > 200_000) break;
          end
          if (!b.corrupt_waiting_seq(8'd5))
            fail("seq 5 was not waiting for delivery to be corrupted");
        end
      join
      settle("rewind to the held resume point", 300_000);
      b.deliver_delay_max = 200;
      if (a.timeouts == 0) fail("no sender timeout ended the hold after the rewind");

      // Window 1, and losses of frames and PLCWs both ways
      clear_counts();
      start_session(1, 3000, 300, 16);
      a.lose_frame_percent = 10;
      b.lose_frame_percent = 10;
      a.lose_word_percent  = 10;
      b.lose_word_percent  = 10;
      offer(60 * scale, 10, 50);
      settle("window 1 with losses", PHASE_CLOCKS);

      // Full window with losses, EXP between SEQ frames
      clear_counts();
      start_session(WINDOW_MAX, 3000, 300, 16);
      offer(400 * scale, 80, 10);
      settle("full window with losses and EXP", PHASE_CLOCKS);

      // Control words lost until the window fills, then the link returns
      clear_counts();
      start_session(8, 3000, 300, 16);
      a.lose_frame_percent = 0;
      b.lose_frame_percent = 0;
      b.lose_word_percent  = 100;
      fork
        offer(40, 0, 5);
        begin
          clocks(30_000);
          b.lose_word_percent = 0;
        end
      join
      settle("PLCWs lost until the window filled", PHASE_CLOCKS);
      a.lose_word_percent = 0;

      // Double errors in accepted frames behind the head and in the frame handed to the host
      clear_counts();
      start_session(16, 20000, 400, 16);
      b.deliver_delay_max = 600;
      fork
        offer(150, 10, 20);
        repeat (12) begin
          clocks(3000 + $urandom_range(3000));
          if ($urandom_range(1)) void'(b.corrupt_waiting_frame());
          else void'(b.corrupt_handed_frame());
        end
      join
      settle("double errors in received frames", PHASE_CLOCKS);
      b.deliver_delay_max = 200;
      $display("tb_mg_arq: %0d deliveries answered not ok, %0d rewinds in the model",
               b.delivered_bad, b.receiver.rewinds);
      if (b.receiver.rewinds == 0) fail("no rewind was reached");

      // Double errors in queued transmit frames: fetch again, EXP dropped, acknowledgments meanwhile
      clear_counts();
      start_session(WINDOW_MAX, 4000, 300, 16);
      a.corrupt_exp_percent = 30;
      a.fetch_clocks = 4000;
      fork
        offer(150, 40, 10);
        repeat (16) begin
          clocks(2000 + $urandom_range(2000));
          void'(a.corrupt_queued_frame($urandom_range(2) == 0 ? FRAME_EXP : FRAME_SEQ));
        end
      join
      settle("double errors in transmit frames", PHASE_CLOCKS);
      $display("tb_mg_arq: %0d fetched again, %0d EXP dropped", a.fetches_again, a.dropped_exp);
      if (a.fetches_again == 0) fail("no frame was fetched again");
      if (a.dropped_exp == 0) fail("no EXP frame was dropped after a double error");
      a.corrupt_exp_percent = 0;
      a.fetch_clocks = 0;

      // Acknowledgments racing resends and the sender timeout. Two copies of one
      // frame are lost as well, so at least one go-back must end by a timeout.
      clear_counts();
      start_session(WINDOW_MAX, 150, 100, 30);
      a.lose_frame_percent = 5;
      b.lose_word_percent = 50;
      a.send_clocks = 2500;
      a.drop_seq = 8'd40;
      a.drop_seq_copies = 2;
      offer(300, 0, 5);
      settle("timeouts racing PLCWs", PHASE_CLOCKS);
      if (a.timeouts == 0) fail("no sender timeout was reached");
      a.send_clocks = 0;
      a.lose_frame_percent = 0;
      b.lose_word_percent = 0;

      // An acknowledgment that arrives while its frame is being sent again
      clear_counts();
      start_session(8, 400, 100, 30);
      b.lose_word_percent = 100;
      offer(8, 0, 0);
      clocks(1000);
      a.send_fixed = 6000;
      begin
        automatic longint unsigned start = cycle;
        while (a.timeouts == 0 && cycle - start < 100_000) clocks(10);
      end
      b.lose_word_percent = 0;
      settle("acknowledgment during a resend", PHASE_CLOCKS);
      a.send_fixed = 0;

      // A full small window: a PLCW follows every N(R) step, long before the PLCW timer
      clear_counts();
      start_session(4, 20000, 50000, 8);
      b.nr_follow_bound = 2000;
      offer(60, 0, 0);
      settle("full window of 4", PHASE_CLOCKS);
      b.nr_follow_bound = 0;

      // A lost SEQ frame held back by EXP traffic is not counted until it goes again
      clear_counts();
      start_session(WINDOW_MAX, 100, 300, 2);
      a.deliver_delay_max = 8;
      b.deliver_delay_max = 8;
      fork
        begin
          a.drop_next_seq = 1;
          offer(20, 0, 0);
        end
        begin
          clocks(200);
          offer(0, 300, 0);
        end
      join
      settle("EXP traffic ahead of a lost SEQ frame", PHASE_CLOCKS);
      if (a.go_backs == 0) fail("the lost SEQ frame caused no go-back");
      if (a.limits != 0) fail("EXP traffic ran up the retransmission limit");
      a.deliver_delay_max = 200;
      b.deliver_delay_max = 200;

      // The PLCW for the last frame lost, the peer's PLCW timer far longer than the sender timeout
      clear_counts();
      start_session(8, 1500, 60000, 4);
      offer(10, 0, 50);
      b.lose_word_percent = 100;
      clocks(6000);
      b.lose_word_percent = 0;
      settle("last PLCW lost with a long PLCW timer", PHASE_CLOCKS);
      if (a.limits != 0) fail("a lost PLCW ended the session");
    end

    // Reset in mid-traffic, then a new session from the first clock after
    begin
      process traffic;
      fork
        begin
          traffic = process::self();
          offer(100, 10, 5);
        end
      join_none
      clocks(15_000);
      #($urandom_range(1900) * 1ps);
      rst_n = 1'b0;
      if (traffic != null) traffic.kill();
      stop_running();
      a.reset_models();
      b.reset_models();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      start_workers();
    end
    start_session(WINDOW_MAX, 4000, 400, 8);
    offer(100, 10, 5);
    settle("after a reset in mid-traffic", PHASE_CLOCKS);

    // Double errors in SEQ frames held for retransmission: each is fetched again
    if (!short_run) begin
      automatic int unsigned fetched_before = a.fetches_again;
      clear_counts();
      start_session(16, 4000, 300, 16);
      fork
        offer(80, 0, 10);
        repeat (12) begin
          clocks(800 + $urandom_range(800));
          if (a.corrupt_held_frame()) held_corrupted++;
        end
      join
      settle("double errors in held frames", PHASE_CLOCKS);
      $display("tb_mg_arq: %0d held frames corrupted, %0d fetched again", held_corrupted,
               a.fetches_again - fetched_before);
      if (held_corrupted == 0) fail("no held frame was corrupted");
      if (a.fetches_again == fetched_before) fail("no held frame was fetched again");
    end

    clocks(5000);
    a.check_no_leak();
    b.check_no_leak();

    // Releases that meet a fetch again or a resend
    $display("tb_mg_arq: releases during a fetch again %0d/%0d, during a resend %0d/%0d",
             a.acks_during_fetch, b.acks_during_fetch, a.acks_during_send, b.acks_during_send);
    if (!short_run && a.acks_during_fetch + b.acks_during_fetch == 0) begin
      fail("no acknowledgment met a fetch again");
    end
    if (!short_run && a.acks_during_send + b.acks_during_send == 0) begin
      fail("no acknowledgment met a resend");
    end

    // Accepted frames must wait for delivery in OWN_RX_DELIVERY, where the scrub reads them
    $display(
        "tb_mg_arq: %0d/%0d accepted frames offered from OWN_RX_ASSEMBLY, %0d/%0d freed without the move",
        a.offered_from_assembly, b.offered_from_assembly, a.skipped_delivery_owner,
        b.skipped_delivery_owner);
    if (a.offered_from_assembly + b.offered_from_assembly != 0) begin
      fail("accepted frames were delivered without the move to OWN_RX_DELIVERY");
    end

    // Every voted register took upsets while it held frames or work
    if (upset_period != 0) begin
      a.upset_summary();
      b.upset_summary();
`ifdef MG_ARQ_NETLIST
      if (a.upsets + b.upsets == 0) fail("no upset was made in the netlist");
`else
      foreach (a.upsets_in_use_by_register[index]) begin
        if (a.upsets_in_use_by_register[index] + b.upsets_in_use_by_register[index] == 0) begin
          fail($sformatf("no upset reached the %s while it was in use", a.VOTED_NAMES[index]));
        end
      end
`endif
    end

    if (errors + a.errors + b.errors == 0) $display("TEST PASSED");
    else $display("FATAL: tb_mg_arq: %0d errors", errors + a.errors + b.errors);
    $finish;
  end

  initial begin
    #1ps;
    wait (cycle > WATCHDOG_CLOCKS * scale);
    $fatal(1, "watchdog: %0d clocks", WATCHDOG_CLOCKS * scale);
  end

endmodule
