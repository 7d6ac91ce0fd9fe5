// Link model self-test

module tb_link_model;
  import mg_pkg::*;
  import mg_link_model_pkg::*;

  int unsigned errors = 0;

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Framing round trip
  // ---------------------------------------------------------------------------

  task automatic framing_round_trip();
    cs_rx_model receiver = new();
    link_frame sent[$];
    receiver.local_addr = 16'h0042;
    for (int unsigned index = 0; index < 200; index++) begin
      link_frame frame = new();
      link_block blocks[$];
      frame.session = 4'($urandom);
      frame.ftype = mg_frame_type_e'($urandom_range(1));
      frame.seq = 8'(index);
      frame.addr = 16'h0042;
      frame.fill_random(index < 2 ? index * PAYLOAD_BYTES_MAX : $urandom_range(PAYLOAD_BYTES_MAX));
      frame.to_blocks(RATE_1_2, blocks);
      if (blocks[0].hdr.size != first_size(frame.len)) fail("first block size");
      if (frame.len == PAYLOAD_BYTES_MAX && (blocks.size() != 17 || blocks[16].hdr.size != SIZE_512)) begin
        fail("a maximum frame must end in a K'=512 block");
      end
      foreach (blocks[block]) receiver.take(blocks[block], 1'b1);
      sent.push_back(frame);
      if ($urandom_range(3) == 0) begin
        cw_q_t words;
        repeat ($urandom_range(1, 15)) words.push_back($urandom | 32'h1000_0000);
        receiver.take(control_block(words, RATE_4_5), 1'b1);
        foreach (words[word]) begin
          if (receiver.words.size() == 0 || receiver.words.pop_front() != words[word]) begin
            fail("control word round trip");
          end
        end
      end
    end
    if (receiver.frames.size() != sent.size()) fail("frames lost in the round trip");
    foreach (sent[index]) begin
      if (index < receiver.frames.size() && !receiver.frames[index].same(sent[index])) begin
        fail($sformatf("frame %0d changed in the round trip", index));
      end
    end
    $display("tb_link_model: %0d frames and their control words made the round trip",
             receiver.frames.size());
  endtask

  // ---------------------------------------------------------------------------
  // Two model ends over a lossy channel
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned frames;
    int unsigned window;
    int unsigned lose_percent;
    int unsigned lose_plcw_percent;
    int unsigned rewind_percent;
    int unsigned lose_one;
    int unsigned exp_percent;
    int unsigned first_seq;
  } arq_case_t;

  task automatic arq_run(string name, arq_case_t setup, output int unsigned go_backs,
                         output bit limit_reached);
    localparam int unsigned DELAY = 6;
    localparam int unsigned TIMEOUT = 400;
    localparam int unsigned PLCW_TIMER = 20;
    arq_sender_model   sender = new(setup.window, 8);
    arq_receiver_model receiver = new();
    link_scoreboard    board = new(name);
    air_item_t         frames_on_air                 [$];
    air_item_t         words_on_air                  [$];
    int unsigned       now = 0;
    int unsigned       timer = 0;
    int unsigned       last_plcw = 0;
    int unsigned       sent_count = 0;
    int unsigned       next_buf = 0;
    int unsigned       offered_buf;
    link_frame         offered = null;

    sender.next_seq = 8'(setup.first_seq);
    sender.va = 8'(setup.first_seq);
    sender.ns = 8'(setup.first_seq);
    sender.vs = 8'(setup.first_seq);
    receiver.vr = 8'(setup.first_seq);
    receiver.nr = 8'(setup.first_seq);
    for (int unsigned index = 0; index < setup.frames; index++) begin
      link_frame frame = new();
      frame.fill_random($urandom_range(64));
      frame.ftype = $urandom_range(99) < setup.exp_percent ? FRAME_EXP : FRAME_SEQ;
      sender.queue(frame);
      board.handed_over(frame);
    end

    while (board.seq_delivered < board.seq_sent.size() && !sender.limit_reached) begin
      now++;
      if (now > 200_000) begin
        fail($sformatf("%s: no end after %0d steps", name, now));
        break;
      end

      // Sender: EXP first, one frame per step
      if (frames_on_air.size() < 4) begin
        link_frame frame = sender.exp_queued.size() > 0 ? sender.exp_queued[0] : sender.expected_seq();
        if (frame != null) begin
          link_frame copy = frame.copy();
          if (sender.sent(copy) == SEND_WRONG)
            fail($sformatf("%s: model refused its own frame", name));
          if (frame.ftype == FRAME_SEQ) timer = 0;
          sent_count++;
          if (!(setup.lose_one != 0 && sent_count == setup.lose_one) && $urandom_range(
                  99
              ) >= setup.lose_percent) begin
            frames_on_air.push_back('{due: now + DELAY, frame: copy, word: '0});
          end
        end
      end

      // Receiver: records, double errors behind the head, answers of the host
      if (frames_on_air.size() > 0 && frames_on_air[0].due <= now) begin
        air_item_t item = frames_on_air.pop_front();
        void'(receiver.take(item.frame, next_buf++));
      end
      if (receiver.seq_queue.size() > 1 && $urandom_range(999) < 2 * setup.rewind_percent) begin
        receiver.double_error(receiver.seq_buffers[1+$urandom_range(receiver.seq_queue.size()-2)]);
      end
      if (offered == null) begin
        offered = receiver.next_offer(offered_buf);
        if (offered != null) receiver.offered_buf = offered_buf;
      end else if ($urandom_range(2) == 0) begin
        bit ok = $urandom_range(999) >= 5 * setup.rewind_percent;
        link_frame frame = receiver.answer(offered_buf, ok);
        if (frame != offered) fail($sformatf("%s: answer for a frame not offered", name));
        if (ok) board.delivered(frame);
        offered = null;
      end
      if (now - last_plcw > PLCW_TIMER) receiver.plcw_timer();
      if (receiver.plcw_requested && $urandom_range(1) == 0) begin
        logic [CW_W-1:0] word = receiver.capture(8'd40);
        last_plcw = now;
        if ($urandom_range(99) >= setup.lose_plcw_percent) begin
          words_on_air.push_back('{due: now + DELAY, frame: null, word: word});
        end
      end

      // Sender: acknowledgments, go-backs and the timeout
      if (words_on_air.size() > 0 && words_on_air[0].due <= now) begin
        mg_plcw_t plcw = words_on_air.pop_front().word;
        mg_seq_t  old_va = sender.va;
        bit       flag_due;
        void'(sender.plcw(plcw.nr, plcw.vr, plcw.retransmit, 1'b1, flag_due));
        if (sender.va != old_va) timer = 0;
        while (sender.released.size() > 0) board.acknowledged(sender.released.pop_front());
      end
      if (sender.timer_runs()) timer++;
      if (timer > TIMEOUT) begin
        sender.timeout();
        timer = 0;
      end
    end

    board.check_complete(sender.limit_reached);
    errors += board.errors;
    go_backs = sender.go_backs;
    limit_reached = sender.limit_reached;
    $display(
        "tb_link_model: %s: %0d SEQ delivered in %0d steps, %0d go-backs, %0d timeouts, %0d resent, %0d rewinds%s",
        name, board.seq_delivered, now, sender.go_backs, sender.timeouts, sender.resent,
        receiver.rewinds, sender.limit_reached ? ", retransmission limit" : "");
  endtask

  initial begin
    string       vectors;
    int unsigned go_backs;
    bit          limit_reached;

    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "missing +vectors=DIR");
    if (check_crc_vectors({vectors, "/crc_vectors.txt"}) != 0)
      fail("model CRC disagrees with zlib");
    else $display("tb_link_model: model CRC-32 matches zlib");

    framing_round_trip();

    arq_run("clean, full window across the wrap",
            '{
                frames: 600,
                window: WINDOW_MAX,
                lose_percent: 0,
                lose_plcw_percent: 0,
                rewind_percent: 0,
                lose_one: 0,
                exp_percent: 10,
                first_seq: 200
            },
            go_backs, limit_reached);
    if (go_backs != 0) fail("go-back on a clean channel");

    arq_run("one lost frame with many in flight",
            '{
                frames: 200,
                window: WINDOW_MAX,
                lose_percent: 0,
                lose_plcw_percent: 0,
                rewind_percent: 0,
                lose_one: 30,
                exp_percent: 0,
                first_seq: 0
            },
            go_backs, limit_reached);
    if (go_backs != 1 || limit_reached) fail($sformatf("one loss gave %0d go-backs", go_backs));

    arq_run("window 1 with losses both ways",
            '{
                frames: 200,
                window: 1,
                lose_percent: 10,
                lose_plcw_percent: 10,
                rewind_percent: 0,
                lose_one: 0,
                exp_percent: 10,
                first_seq: 250
            },
            go_backs, limit_reached);
    if (limit_reached) fail("retransmission limit on a window of 1");

    arq_run("losses, lost PLCWs and rewinds",
            '{
                frames: 800,
                window: WINDOW_MAX,
                lose_percent: 5,
                lose_plcw_percent: 20,
                rewind_percent: 5,
                lose_one: 0,
                exp_percent: 20,
                first_seq: 100
            },
            go_backs, limit_reached);
    if (limit_reached) fail("retransmission limit under moderate loss");

    if (errors == 0) $display("TEST PASSED");
    else $display("FATAL: tb_link_model: %0d errors", errors);
    $finish;
  end

endmodule
