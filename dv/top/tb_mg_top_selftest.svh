// Self-tests of the testbench on the host-side model

task automatic model_start(int unsigned frames, int unsigned exp_frames);
  lengths.max_length = arg("max_len", PAYLOAD_BYTES_MAX);
  build(1.0e6, 64);
  reset_both(10);
  for (int m = 0; m < 2; m++) begin
    setup[m].poll_min = 50;
    setup[m].poll_max = 400;
  end
  fork
    host[0].start();
    host[1].start();
  join
  start_hosts();
  wait_session(100_000);
  traffic = 1'b1;
  queue_traffic(frames, exp_frames);
endtask

task automatic model_loop();
  model_start(arg("frames", 60), arg("exp_frames", 20));
  wait_idle(20_000_000);
  for (int m = 0; m < 2; m++) begin
    if (axi_sub[m].most_reads < 2) fail($sformatf("AXI %s never had two reads outstanding", modem_name[m]));
  end
  finish_test();
endtask

// Each planted fault must be caught
task automatic model_faults();
  string kinds[4] = '{"duplicate", "corrupt", "swap", "ack_unsent"};
  model_start(0, 0);
  expect_errors = 1'b1;
  foreach (kinds[k]) begin
    int unsigned seen_before = expected_seen;
    case (kinds[k])
      "duplicate": mg_top_model_pkg::fault_duplicate = 1;
      "corrupt": mg_top_model_pkg::fault_corrupt = 1;
      "swap": mg_top_model_pkg::fault_swap = 1;
      default: mg_top_model_pkg::fault_ack_unsent = 1;
    endcase
    queue_traffic(8, 0);
    wait_idle(5_000_000);
    board.final_check();
    if (expected_seen == seen_before) fail($sformatf("planted fault '%s' was not caught", kinds[k]));
    else note($sformatf("planted fault '%s' caught %0d times", kinds[k], expected_seen - seen_before));
  end
  expect_errors = 1'b0;
  if (mg_top_model_pkg::faults_done != 4) fail("not every fault was planted");
  traffic = 1'b0;
  halt_hosts();
  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask

// Reset of one side in mid-traffic
task automatic model_reset();
  int unsigned frames = arg("frames", 60);
  model_start(frames, arg("exp_frames", 10));
  while (board.streams[1][0].acked < frames / 3) @(posedge clk);
  host[1].halt();
  note("resetting B");
  first_access(1);
  host[1].forget();
  host[1].start();
  fork
    host[1].run();
  join_none
  wait_idle(20_000_000);
  finish_test();
endtask

// Copies of unconfirmed frames, matched by the scoreboard alone
task automatic model_copies();
  for (int lost_copy = 0; lost_copy < 2; lost_copy++) begin
    mg_top_stream stream = new(lost_copy ? "copy lost" : "copies", 1'b0);
    mg_top_frame first[4];
    mg_top_frame again[4];
    mg_top_frame later = new(1'b0, 0, 40);
    int unsigned seen_before = expected_seen;

    // Deliver the first frame, end the session with three unconfirmed
    foreach (first[i]) begin
      first[i] = new(1'b0, 0, 20 + i);
      stream.submit(first[i]);
    end
    stream.deliver(first[0].payload, 1, 0);
    stream.complete(first[0], TXS_ACKED);
    for (int i = 1; i < 4; i++) stream.complete(first[i], TXS_UNCONFIRMED);

    // Send the three again in the next session, then a new frame
    for (int i = 1; i < 4; i++) begin
      again[i] = new(1'b0, 0, 0);
      again[i].payload = first[i].payload;
      stream.submit(again[i]);
    end
    stream.submit(later);
    stream.receiver_session_up();

    // Deliver the copies and the new frame, or skip the second copy
    expect_errors = lost_copy;
    for (int i = 1; i < 4; i++) begin
      if (!(lost_copy && i == 2)) stream.deliver(again[i].payload, 1, i - 1);
    end
    stream.deliver(later.payload, 1, 3);
    for (int i = 1; i < 4; i++) stream.complete(again[i], TXS_ACKED);
    stream.complete(later, TXS_ACKED);
    stream.final_check(1'b0);
    expect_errors = 1'b0;
    note(stream.summary());

    if (lost_copy && expected_seen == seen_before) fail("a copy acknowledged but never delivered was not caught");
    else if (lost_copy) note($sformatf("lost copy caught %0d times", expected_seen - seen_before));
    for (int i = 1; i < 4; i++) begin
      if (!lost_copy && again[i].delivered != 1) fail($sformatf("copy %0d counted %0d deliveries", i, again[i].delivered));
      if (first[i].delivered != 0) fail($sformatf("unconfirmed frame %0d counted %0d deliveries", i, first[i].delivered));
    end
  end
  if (errors != 0) $fatal(1, "%0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask

// A read error on a transmit buffer stops the ring until the host enables it again
task automatic model_axi_error();
  mg_top_frame frame;
  model_start(0, 0);
  frame = new(1'b1, 0, 100);
  host[0].queue_exp(frame);
  host[0].halt();
  host[0].feed(host[0].exp_ring, host[0].exp_pending);
  memory[0].add_error(host[0].exp_ring.buffers[0] + 8, 8, 1'b0);
  fork
    host[0].run();
  join_none
  while (host[0].exp_ring.stop_cause == 0) @(posedge clk);
  if (host[0].exp_ring.stop_cause != RING_CAUSE_READ) fail("EXP ring stopped with the wrong cause");
  memory[0].clear_errors();
  host[0].halt();
  host[0].restart_ring(host[0].exp_ring);
  fork
    host[0].run();
  join_none
  queue_traffic(10, 4);
  wait_idle(5_000_000);
  finish_test();
endtask

