// Go-back-n unit with its host, framing and frame store models

module tb_mg_arq_side #(
    parameter string NAME = "A"
) (
    input logic clk_i,
    input logic rst_ni,
    input logic us_tick_i
);
  import mg_pkg::*;
  import mg_link_model_pkg::*;
  import mg_buf_model_pkg::*;

  localparam int unsigned STALL_CLOCKS = 200_000;
  localparam int unsigned PRINTED_ERRORS = 30;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  mg_arq_cfg_t                   cfg;
  logic             [      23:0] sender_timeout_us;
  logic             [      23:0] plcw_floor_us = '0;
  mg_session_info_t              session;
  logic                          session_reset;
  logic                          session_end;
  logic             [ESN0_W-1:0] esn0;
  logic                          txq_valid;
  logic                          txq_ready;
  mg_txq_t                       txq;
  logic                          tx_done_valid;
  logic                          tx_done_ready;
  mg_tx_done_t                   tx_done;
  logic                          rxq_valid;
  logic                          rxq_ready;
  mg_rx_deliver_t                rxq;
  logic                          rx_delivered_valid;
  mg_rx_delivered_t              rx_delivered;
  logic                          frame_req_valid;
  logic                          frame_req_ready;
  mg_frame_req_t                 frame_req;
  logic                          frame_done_valid;
  mg_frame_done_t                frame_done;
  logic                          plcw_valid;
  logic                          plcw_ready;
  logic             [  CW_W-1:0] plcw;
  logic                          rx_frame_valid;
  logic                          rx_frame_ready;
  mg_rx_frame_t                  rx_frame;
  logic                          rx_cw_valid;
  logic             [  CW_W-1:0] rx_cw;
  logic                          xfer_req_valid;
  logic                          xfer_req_ready;
  mg_buf_xfer_req_t              xfer_req;
  logic                          xfer_rsp_valid;
  mg_buf_xfer_rsp_t              xfer_rsp;
  logic                          ded_valid;
  mg_buf_ded_t                   ded;
  logic                          peer_esn0_valid;
  logic             [ESN0_W-1:0] peer_esn0;
  logic                          retx_limit;
  mg_seq_t                       vs;
  mg_seq_t                       va;
  mg_seq_t                       vr;
  mg_seq_t                       nr;
  mg_arq_evt_t                   evt;

  mg_arq u_arq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .us_tick_i           (us_tick_i),
      .cfg_i               (cfg),
      .sender_timeout_us_i (sender_timeout_us),
      .plcw_floor_us_i     (plcw_floor_us),
      .session_i           (session),
      .session_reset_i     (session_reset),
      .session_end_i       (session_end),
      .esn0_i              (esn0),
      .txq_valid_i         (txq_valid),
      .txq_ready_o         (txq_ready),
      .txq_i               (txq),
      .tx_done_valid_o     (tx_done_valid),
      .tx_done_ready_i     (tx_done_ready),
      .tx_done_o           (tx_done),
      .rxq_valid_o         (rxq_valid),
      .rxq_ready_i         (rxq_ready),
      .rxq_o               (rxq),
      .rx_delivered_valid_i(rx_delivered_valid),
      .rx_delivered_i      (rx_delivered),
      .frame_req_valid_o   (frame_req_valid),
      .frame_req_ready_i   (frame_req_ready),
      .frame_req_o         (frame_req),
      .frame_done_valid_i  (frame_done_valid),
      .frame_done_i        (frame_done),
      .plcw_valid_o        (plcw_valid),
      .plcw_ready_i        (plcw_ready),
      .plcw_o              (plcw),
      .rx_frame_valid_i    (rx_frame_valid),
      .rx_frame_ready_o    (rx_frame_ready),
      .rx_frame_i          (rx_frame),
      .rx_cw_valid_i       (rx_cw_valid),
      .rx_cw_i             (rx_cw),
      .xfer_req_valid_o    (xfer_req_valid),
      .xfer_req_ready_i    (xfer_req_ready),
      .xfer_req_o          (xfer_req),
      .xfer_rsp_valid_i    (xfer_rsp_valid),
      .xfer_rsp_i          (xfer_rsp),
      .ded_valid_i         (ded_valid),
      .ded_buf_i           (ded.buf_id),
      .peer_esn0_valid_o   (peer_esn0_valid),
      .peer_esn0_o         (peer_esn0),
      .retx_limit_o        (retx_limit),
      .vs_o                (vs),
      .va_o                (va),
      .vr_o                (vr),
      .nr_o                (nr),
      .evt_o               (evt)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  longint unsigned us_count = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (us_tick_i) us_count <= us_count + 1;
  end

  // The sender timeout in force: the allowance plus the airtime terms
  function automatic longint unsigned timeout_in_force();
    return longint'(cfg.sender_timeout_us) + longint'(sender_timeout_us);
  endfunction

  function automatic void fail(string message);
    if (errors < PRINTED_ERRORS) $display("ERROR: %s cycle %0d: %s", NAME, cycle, message);
    errors++;
  endfunction

  // Frame store: ownership model and the frame held by each buffer
  buf_model          store = new();
  link_frame         contents                [NUM_BUFS];
  bit                corrupt                 [NUM_BUFS];
  bit                sent_before             [NUM_BUFS];
  mg_buf_ded_t       ded_pending             [       $];

  // Models of this end and the scoreboard of the direction it receives
  arq_sender_model   sender;
  arq_receiver_model receiver = new();
  link_scoreboard    incoming;
  link_scoreboard    outgoing;

  // Channel to the peer, filled by this side and emptied by the peer
  air_item_t         to_peer                 [       $];
  air_item_t         from_peer               [       $];
  int unsigned       lose_frame_percent;
  int unsigned       lose_word_percent;
  int unsigned       air_delay = 300;
  bit                link_down;
  int unsigned       drop_next_seq = 0;
  mg_seq_t           drop_seq;
  longint unsigned   drop_seq_until;
  int unsigned       dropped_copies;
  int unsigned       drop_seq_copies;

  // Knobs of the testbench
  int unsigned       tx_ready_percent = 70;
  int unsigned       xfer_ready_percent = 80;
  int unsigned       deliver_delay_max = 200;
  int unsigned       plcw_ready_percent = 80;

  // Counts for the phases
  int unsigned       frames_sent;
  int unsigned       seq_resent;
  int unsigned       plcws_sent;
  int unsigned       go_backs;
  int unsigned       timeouts;
  int unsigned       limits;
  int unsigned       aborts;
  int unsigned       no_buffer_drops;
  int unsigned       corrupt_exp_percent;
  int unsigned       fetch_clocks;
  int unsigned       send_clocks;
  int unsigned       send_fixed;
  int unsigned       acks_during_fetch;
  int unsigned       acks_during_send;
  bit                request_open;
  bit                plcw_offered;
  longint unsigned   plcw_cycles             [       $];
  mg_seq_t           history_nr              [       3];
  mg_seq_t           history_vr              [       3];
  bit                history_flag            [       3];

  bit                gap_since_capture;
  int unsigned       unconfirmed;
  int unsigned       dropped_exp;
  bit                session_ended;

  // ---------------------------------------------------------------------------
  // Frame store port of the unit
  // ---------------------------------------------------------------------------

  mg_buf_xfer_rsp_t  xfer_answer;
  bit                xfer_answer_due;
  bit                xfer_waiting;
  mg_buf_xfer_req_t  xfer_held;

  // Double errors found by reads, with the owner at that time
  function automatic void read_found(int unsigned buf_id);
    ded_pending.push_back('{buf_id: mg_buf_id_t'(buf_id), owner: store.bufs[buf_id].owner});
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      xfer_req_ready <= 1'b0;
      xfer_rsp_valid <= 1'b0;
      ded_valid <= 1'b0;
      xfer_waiting = 1'b0;
    end else begin
      if (xfer_waiting && (!xfer_req_valid || xfer_req != xfer_held)) begin
        fail("ownership request changed before it was taken");
      end
      xfer_waiting = xfer_req_valid && !xfer_req_ready;
      xfer_held = xfer_req;

      xfer_rsp_valid <= 1'b0;
      if (xfer_req_valid && xfer_req_ready) begin
        if (!store.defined(xfer_req))
          fail($sformatf("request with no defined outcome: %s", describe_request(xfer_req)));
        if (xfer_req.op == BUF_OP_TRANSFER && xfer_req.to_owner == OWN_FREE) begin
          if (store.bufs[xfer_req.buf_id].owner == OWN_REFETCH) acks_during_fetch++;
          if (store.bufs[xfer_req.buf_id].sending) acks_during_send++;
        end
        xfer_rsp <= store.apply(xfer_req);
        xfer_rsp_valid <= 1'b1;
        note_request(xfer_req);
      end
      xfer_req_ready <= $urandom_range(99) < xfer_ready_percent;

      ded_valid <= ded_pending.size() > 0;
      if (ded_pending.size() > 0) ded <= ded_pending.pop_front();
    end
  end

  // Buffers the unit frees or hands on, checked against what the models allow
  int unsigned rx_verdicts[$];
  int unsigned rx_buffers [$];

  function automatic bit model_holds(int unsigned buf_id);
    foreach (receiver.seq_buffers[index]) if (receiver.seq_buffers[index] == buf_id) return 1'b1;
    foreach (receiver.exp_buffers[index]) if (receiver.exp_buffers[index] == buf_id) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned skipped_delivery_owner;

  function automatic void note_request(mg_buf_xfer_req_t request);
    if (request.op == BUF_OP_TRANSFER && request.to_owner == OWN_FREE && model_holds(
            request.buf_id
        )) begin
      fail($sformatf("%s freed before the host answered for it", contents[request.buf_id].describe()
           ));
    end
    if (request.op == BUF_OP_TRANSFER && request.from_owner == OWN_RX_ASSEMBLY) begin
      foreach (rx_buffers[index]) begin
        if (rx_buffers[index] == request.buf_id) begin
          bit accept = rx_verdicts[index] == RX_ACCEPT;
          if (!accept && request.to_owner != OWN_FREE) begin
            fail($sformatf("dropped record %s kept", contents[request.buf_id].describe()));
          end
          if (accept && request.to_owner == OWN_FREE) skipped_delivery_owner++;
          rx_verdicts.delete(index);
          rx_buffers.delete(index);
          break;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Host: transmit queue, completions and fetching again
  // ---------------------------------------------------------------------------

  link_frame       host_queue        [$];
  int unsigned     handed_over       [$];
  int unsigned     txq_buffers       [$];
  int unsigned     fetches_again;
  int unsigned     exp_completed;
  longint unsigned exp_waiting_since;

  task automatic host_send(input link_frame frame);
    mg_buf_xfer_req_t request = '0;
    mg_buf_xfer_rsp_t answer;
    longint unsigned  start = cycle;
    longint unsigned  start_us = us_count;
    request.op = BUF_OP_ALLOC;
    request.bclass = frame.ftype == FRAME_EXP ? CLASS_EXP : CLASS_SEQ;
    request.to_owner = OWN_HOST_FILL;
    request.set_len = 1'b1;
    request.len = mg_len_t'(frame.len);
    forever begin
      @(negedge clk_i);
      answer = store.apply(request);
      if (answer.ok) break;
      repeat (16) @(posedge clk_i);
      // A full window may wait one sender timeout in force before the stall bound starts
      if (us_count - start_us <= timeout_in_force()) start = cycle;
      if (cycle - start > STALL_CLOCKS) begin
        $fatal(
            1,
            "%s: no transmit buffer %0d clocks past a sender timeout, V(S) %0d V(A) %0d, %0d timeouts",
            NAME, STALL_CLOCKS, vs, va, timeouts);
      end
    end
    contents[answer.buf_id] = frame;
    corrupt[answer.buf_id] = 1'b0;
    sent_before[answer.buf_id] = 1'b0;
    @(negedge clk_i);
    void'(store.apply(
        transfer_request(
            answer.buf_id, OWN_HOST_FILL, frame.ftype == FRAME_EXP ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE)
    ));
    outgoing.handed_over(frame);
    handed_over.push_back(answer.buf_id);
    if (frame.ftype == FRAME_EXP && corrupt_exp_percent != 0 && $urandom_range(
            99
        ) < corrupt_exp_percent) begin
      corrupt[answer.buf_id] = 1'b1;
      ded_pending.push_back('{buf_id: answer.buf_id, owner: OWN_EXP_QUEUE});
    end
    host_queue.push_back(frame);
    txq_buffers.push_back(answer.buf_id);
  endtask

  function automatic mg_buf_xfer_req_t transfer_request(int unsigned buf_id, mg_owner_e from_owner,
                                                        mg_owner_e to_owner);
    mg_buf_xfer_req_t request = '0;
    request.op = BUF_OP_TRANSFER;
    request.buf_id = mg_buf_id_t'(buf_id);
    request.from_owner = from_owner;
    request.to_owner = to_owner;
    return request;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      txq_valid <= 1'b0;
      tx_done_ready <= 1'b0;
    end else begin
      if (txq_valid && txq_ready) void'(txq_buffers.pop_front());
      txq_valid <= txq_buffers.size() > 0;
      if (txq_buffers.size() > 0) begin
        txq <= '{
            buf_id: mg_buf_id_t'(txq_buffers[0]),
            ftype: contents[txq_buffers[0]].ftype,
            len: mg_len_t'(contents[txq_buffers[0]].len)
        };
      end

      // Completions name a buffer handed over, in ring order for SEQ
      if (tx_done_valid && tx_done_ready) completion(tx_done);
      tx_done_ready <= $urandom_range(3) != 0;
    end
  end

  function automatic void completion(mg_tx_done_t done);
    int        found = -1;
    link_frame frame;
    foreach (handed_over[index]) if (found < 0 && handed_over[index] == done.buf_id) found = index;
    if (found < 0) begin
      fail($sformatf("completion for buf %0d, which was not handed over", done.buf_id));
      return;
    end
    frame = contents[done.buf_id];
    handed_over.delete(found);
    case (done.status)
      TXD_ACKED: begin
        if (frame.ftype != FRAME_SEQ) fail("EXP frame completed as acknowledged");
        outgoing.acknowledged(frame);
      end
      TXD_SENT: begin
        if (frame.ftype != FRAME_EXP) fail($sformatf("%s completed as sent", frame.describe()));
        exp_completed++;
      end
      TXD_UNCONFIRMED: begin
        if (frame.ftype != FRAME_SEQ || !session_ended) begin
          fail($sformatf("%s completed as unconfirmed in a live session", frame.describe()));
        end
        unconfirmed++;
      end
      default: begin
        if (frame.ftype != FRAME_EXP) fail($sformatf("%s completed as dropped", frame.describe()));
        dropped_exp++;
      end
    endcase
  endfunction

  // Fetch a queued or held SEQ frame again after a double error
  task automatic fetch_again(input int unsigned buf_id, input mg_owner_e owner);
    longint unsigned start = cycle;
    mg_owner_e       from_owner = owner;
    forever begin
      bit in_table = 1'b0;
      foreach (handed_over[index]) if (handed_over[index] == buf_id) in_table = 1'b1;
      if (!in_table) return;
      @(negedge clk_i);
      if (store.apply(transfer_request(buf_id, from_owner, OWN_REFETCH)).ok) break;
      repeat (16) @(posedge clk_i);
      from_owner = from_owner == OWN_HELD ? OWN_SEQ_QUEUE : OWN_HELD;
      if (cycle - start > STALL_CLOCKS) $fatal(1, "%s: fetch again never started", NAME);
    end
    repeat (20 + contents[buf_id].len / 8 + $urandom_range(fetch_clocks)) @(posedge clk_i);
    corrupt[buf_id] = 1'b0;
    @(negedge clk_i);
    void'(store.apply(transfer_request(buf_id, OWN_REFETCH, from_owner)));
    fetches_again++;
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && ded_valid && ded.owner inside {OWN_SEQ_QUEUE, OWN_HELD}) begin
      automatic int unsigned buf_id = ded.buf_id;
      automatic mg_owner_e   owner = ded.owner;
      fork
        fetch_again(buf_id, owner);
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // Host: delivery to host memory
  // ---------------------------------------------------------------------------

  mg_rx_deliver_t rx_taken         [$];
  int unsigned    delivered_ok;
  int             handing_buf = -1;
  int unsigned    delivered_bad;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rxq_ready <= 1'b0;
    end else begin
      if (rxq_valid && rxq_ready) rx_taken.push_back(rxq);
      rxq_ready <= $urandom_range(1);
    end
  end

  task automatic deliver_worker();
    forever begin
      mg_rx_deliver_t item;
      link_frame      frame;
      bit             good;
      while (rx_taken.size() == 0) @(posedge clk_i);
      item = rx_taken.pop_front();
      frame = contents[item.buf_id];
      handing_buf = item.buf_id;
      repeat ($urandom_range(4, deliver_delay_max)) @(posedge clk_i);
      handing_buf = -1;
      good = !corrupt[item.buf_id];
      if (good) begin
        incoming.delivered(frame);
        delivered_ok++;
      end else begin
        read_found(item.buf_id);
        delivered_bad++;
      end
      @(negedge clk_i);
      rx_delivered_valid <= 1'b1;
      rx_delivered <= '{buf_id: item.buf_id, ok: good};
      @(negedge clk_i);
      rx_delivered_valid <= 1'b0;
    end
  endtask

  // The receiver model, in the order of one clock: answer, rewind, record
  bit              offer_seen;
  int unsigned     offered_from_assembly;
  longint unsigned exp_record_at;

  always @(posedge clk_i) begin
    if (rst_ni && session.active) begin
      if (rx_delivered_valid) begin
        if (receiver.answer(rx_delivered.buf_id, rx_delivered.ok) == null) begin
          fail($sformatf(
               "answer for buf %0d, which the model did not hand over", rx_delivered.buf_id));
        end
      end
      if (ded_valid) receiver.double_error(ded.buf_id);
      if (rx_frame_valid && rx_frame_ready) begin
        automatic link_frame frame = contents[rx_frame.buf_id];
        rx_buffers.push_back(rx_frame.buf_id);
        rx_verdicts.push_back(receiver.take(frame, rx_frame.buf_id));
        if (frame.ftype == FRAME_EXP) exp_record_at = cycle;
      end

      // An offer names the frame the model delivers next
      if (rxq_valid && !offer_seen) begin
        automatic int unsigned want_buf;
        automatic link_frame   want = receiver.next_offer(want_buf);
        if (want != null && want.ftype == FRAME_EXP && rxq.ftype == FRAME_SEQ
            && cycle - exp_record_at < 3) begin
          want = receiver.seq_queue.size() > 0 ? receiver.seq_queue[0] : null;
          want_buf = receiver.seq_buffers.size() > 0 ? receiver.seq_buffers[0] : 0;
        end
        if (want == null || rxq.buf_id != want_buf || rxq.ftype != want.ftype
            || rxq.len != want.len || (want.ftype == FRAME_SEQ && rxq.seq != want.seq)) begin
          fail($sformatf(
               "delivery offers buf %0d seq %0d, the model expects %s in buf %0d",
               rxq.buf_id,
               rxq.seq,
               want == null ? "nothing" : want.describe(),
               want_buf
               ));
        end
        receiver.offered_buf = rxq.buf_id;
        if (store.bufs[rxq.buf_id].owner != OWN_RX_DELIVERY) offered_from_assembly++;
      end
      offer_seen = rxq_valid && !rxq_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing: frames to air and back
  // ---------------------------------------------------------------------------

  task automatic framing_tx();
    forever begin
      mg_frame_req_t    request;
      mg_buf_xfer_req_t begin_request = '0;
      link_frame        frame;
      link_frame        on_air;
      bit               aborted;
      @(posedge clk_i);
      frame_req_ready <= 1'b0;
      request_open = 1'b0;
      if (!frame_req_valid || $urandom_range(99) >= tx_ready_percent) continue;
      if (!session.committed) fail("frame requested while the session is not committed");
      frame_req_ready <= 1'b1;
      @(posedge clk_i);
      frame_req_ready <= 1'b0;
      request = frame_req;
      request_open = 1'b1;
      frame = contents[request.buf_id];

      // The request must name the stored frame and the sender's next choice
      if (frame == null || request.len != frame.len || request.ftype != frame.ftype) begin
        fail($sformatf("frame request for buf %0d does not match its frame", request.buf_id));
        continue;
      end
      on_air = frame.copy();
      on_air.seq = request.seq;
      on_air.session = request.session;

      // Send begin, the read, and the frame on air unless it is aborted
      begin_request.op = BUF_OP_SEND_BEGIN;
      begin_request.buf_id = request.buf_id;
      @(negedge clk_i);
      aborted = !store.apply(begin_request).ok;
      if (!aborted) begin
        repeat (20 + frame.len / 16 + (send_fixed != 0 ? send_fixed : $urandom_range(
            send_clocks
        )))
        @(posedge clk_i);
        if (corrupt[request.buf_id]) begin
          aborted = 1'b1;
          read_found(request.buf_id);
        end
        @(negedge clk_i);
        begin_request.op = BUF_OP_SEND_END;
        void'(store.apply(begin_request));
      end
      if (!aborted) begin
        frames_sent++;
        if (request.ftype == FRAME_SEQ && drop_next_seq != 0) begin
          drop_next_seq--;
        end else if (request.ftype == FRAME_SEQ && request.seq == drop_seq
                     && (cycle < drop_seq_until || drop_seq_copies != 0)) begin
          if (drop_seq_copies != 0) drop_seq_copies--;
          dropped_copies++;
        end else if (!link_down && $urandom_range(99) >= lose_frame_percent) begin
          to_peer.push_back('{due: cycle + air_delay, frame: on_air, word: '0});
        end
      end
      if (aborted) aborts++;
      @(negedge clk_i);
      frame_done_valid <= 1'b1;
      frame_done <= '{buf_id: request.buf_id, aborted: aborted};
      @(negedge clk_i);
      frame_done_valid <= 1'b0;
    end
  endtask

  always @(posedge clk_i) begin
    if (sender != null && sender.exp_queued.size() == 0) exp_waiting_since = cycle;
  end

  // ---------------------------------------------------------------------------
  // Sender model, stepped in the clock order of the link chapter
  // ---------------------------------------------------------------------------

  // The unit registers a received control word and applies it one clock
  // later. In one clock it applies the hand-over of the offered request,
  // frame_done, the PLCW and then the sender timer, and evt_o shows the timer
  // one clock after that. The model therefore takes the timeout of the
  // previous clock first, then the hand-over, frame_done and the PLCW of this
  // clock. A request first offered in this clock was chosen in the previous
  // one, from the pointers after every event before it.
  bit                    offer_open;
  link_frame             last_choice;
  bit                    last_timer_runs;
  bit                    plcw_due;
  logic       [CW_W-1:0] plcw_word;
  link_frame             model_sending;
  bit                    flag_back_due;
  bit                    exp_drop_due;
  mg_buf_id_t            exp_drop_buf;

  mg_seq_t               newest_seq;
  logic                  resent_across_wrap = 1'b0;

  function automatic bit offer_agrees(link_frame want);
    return want != null && frame_req.ftype == want.ftype && frame_req.len == want.len
        && (want.ftype == FRAME_EXP || frame_req.seq == want.seq);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni || sender == null) begin
      offer_open = 1'b0;
      last_choice = null;
      last_timer_runs = 1'b0;
      plcw_due = 1'b0;
      model_sending = null;
      flag_back_due = 1'b0;
      exp_drop_due = 1'b0;
    end else begin
      resent_across_wrap <= 1'b0;

      // Timer expiry of the previous clock
      if (evt.timeout) begin
        timeouts++;
        if (!last_timer_runs)
          fail("sender timeout while no frame was unacknowledged or a go-back was pending");
        sender.timeout();
      end

      // Every go-back event follows a flagged go-back or an expiry of the previous clock
      if (evt.go_back && !evt.timeout && !flag_back_due)
        fail("go-back with no timeout or flagged PLCW behind it");
      if (flag_back_due && !evt.go_back) fail("flagged PLCW not acted on");
      flag_back_due = 1'b0;
      if (retx_limit && !sender.limit_reached)
        fail("retransmission limit while the model is below it");
      if (retx_limit) limits++;

      // A request first offered now names the choice of the previous clock
      if (frame_req_valid && !offer_open && !offer_agrees(last_choice)) begin
        fail($sformatf(
             "sender offers %s seq %0d len %0d, the model chooses %s",
             frame_req.ftype == FRAME_EXP ? "EXP" : "SEQ",
             frame_req.seq,
             frame_req.len,
             last_choice == null ? "nothing" : last_choice.describe()
             ));
      end
      offer_open = frame_req_valid && !frame_req_ready;

      // The choice and the timer condition of this clock
      last_choice = sender.choice();
      last_timer_runs = sender.timer_runs();

      // Hand-over of the offered request
      if (frame_req_valid && frame_req_ready) begin
        automatic link_frame  frame = contents[frame_req.buf_id];
        automatic send_kind_e kind;
        model_sending = null;
        if (frame != null) begin
          model_sending = frame.copy();
          model_sending.seq = frame_req.seq;
          model_sending.session = frame_req.session;
          kind = sender.sent(model_sending);
          if (kind == SEND_WRONG)
            fail($sformatf("request for %s taken out of turn", model_sending.describe()));
          if (kind == SEND_AGAIN) seq_resent++;
          if (frame_req.ftype == FRAME_SEQ) sent_before[frame_req.buf_id] = 1'b1;
          resent_across_wrap <= kind == SEND_AGAIN && frame_req.seq > newest_seq;
          if (kind == SEND_NEW) newest_seq = frame_req.seq;
        end
      end

      // frame_done of the frame being sent
      if (frame_done_valid && frame_done.aborted && model_sending != null) begin
        sender.aborted(model_sending);
      end

      // PLCW received in the previous clock
      if (plcw_due) begin
        automatic mg_plcw_t received = plcw_word;
        automatic int unsigned backs = sender.go_backs;
        automatic bit flag_due;
        if (received.session == session.session) begin
          void'(sender.plcw(received.nr, received.vr, received.retransmit, 1'b1, flag_due));
          flag_back_due = sender.go_backs != backs;
        end
      end
      plcw_due  = rx_cw_valid;
      plcw_word = rx_cw;

      // Frames taken from the host in this clock count from the next
      if (txq_valid && txq_ready) sender.queue(contents[txq.buf_id]);

      // The unit registers a double-error report, so a queued EXP frame is
      // passed over from the second clock after it
      if (exp_drop_due) sender.drop_exp(contents[exp_drop_buf]);
      exp_drop_due = ded_valid && ded.owner == OWN_EXP_QUEUE;
      exp_drop_buf = ded.buf_id;
    end
  end

  // PLCWs go out as control words
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      plcw_ready <= 1'b0;
    end else begin
      if (plcw_valid && plcw_ready) begin
        automatic mg_plcw_t word = plcw;
        plcws_sent++;
        if (word.cw_type != CW_PLCW || word.session != session.session) begin
          fail($sformatf("control word %08h is not a PLCW of session %0d", plcw, session.session));
        end
        if (!link_down && $urandom_range(99) >= lose_word_percent) begin
          to_peer.push_back('{due: cycle + air_delay / 2, frame: null, word: plcw});
        end
      end
      plcw_ready <= $urandom_range(99) < plcw_ready_percent;
    end
  end

  // Frames and words from the peer
  task automatic framing_rx();
    forever begin
      air_item_t item;
      while (from_peer.size() == 0 || from_peer[0].due > cycle) @(posedge clk_i);
      item = from_peer.pop_front();
      if (item.frame == null) begin
        @(negedge clk_i);
        rx_cw_valid <= 1'b1;
        rx_cw <= item.word;
        @(negedge clk_i);
        rx_cw_valid <= 1'b0;
      end else begin
        mg_buf_xfer_req_t request = '0;
        mg_buf_xfer_rsp_t answer;
        request.op = BUF_OP_ALLOC;
        request.bclass = CLASS_RX;
        request.to_owner = OWN_RX_ASSEMBLY;
        request.set_len = 1'b1;
        request.len = mg_len_t'(item.frame.len);
        @(negedge clk_i);
        answer = store.apply(request);
        if (!answer.ok) begin
          no_buffer_drops++;
          continue;
        end
        contents[answer.buf_id] = item.frame;
        corrupt[answer.buf_id]  = 1'b0;
        rx_frame_valid <= 1'b1;
        rx_frame <= '{
            buf_id: answer.buf_id,
            ftype: item.frame.ftype,
            seq: item.frame.seq,
            session: item.frame.session,
            len: mg_len_t'(item.frame.len),
            link_addr: 16'h0001
        };
        do @(posedge clk_i); while (!rx_frame_ready);
        @(negedge clk_i);
        rx_frame_valid <= 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Double errors injected by the test
  // ---------------------------------------------------------------------------

  // An accepted frame behind the head of the delivery queue, found by the scrub
  function automatic bit corrupt_waiting_frame();
    if (receiver.seq_queue.size() < 3) return 1'b0;
    begin
      int unsigned index = 1 + $urandom_range(receiver.seq_queue.size() - 2);
      int unsigned buf_id = receiver.seq_buffers[index];
      if (buf_id == receiver.offered_buf) return 1'b0;
      corrupt[buf_id] = 1'b1;
      ded_pending.push_back('{buf_id: mg_buf_id_t'(buf_id), owner: store.bufs[buf_id].owner});
    end
    return 1'b1;
  endfunction

  // A given accepted SEQ frame while it waits for delivery
  function automatic bit corrupt_waiting_seq(mg_seq_t seq);
    foreach (receiver.seq_queue[index]) begin
      if (receiver.seq_queue[index].seq == seq && receiver.seq_buffers[index] != receiver.offered_buf) begin
        int unsigned buf_id = receiver.seq_buffers[index];
        corrupt[buf_id] = 1'b1;
        ded_pending.push_back('{buf_id: mg_buf_id_t'(buf_id), owner: store.bufs[buf_id].owner});
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The frame the host is reading into host memory
  function automatic bit corrupt_handed_frame();
    if (handing_buf < 0) return 1'b0;
    corrupt[handing_buf] = 1'b1;
    return 1'b1;
  endfunction

  // A SEQ frame sent and held for retransmission, found by the scrub between
  // sends. It stays in OWN_SEQ_QUEUE until it is acknowledged.
  function automatic bit corrupt_held_frame();
    foreach (handed_over[index]) begin
      int unsigned buf_id = handed_over[index];
      if (contents[buf_id].ftype == FRAME_SEQ && sent_before[buf_id] && !corrupt[buf_id]
          && store.bufs[buf_id].owner == OWN_SEQ_QUEUE && !store.bufs[buf_id].sending
          && !store.bufs[buf_id].release_pending) begin
        corrupt[buf_id] = 1'b1;
        ded_pending.push_back('{buf_id: mg_buf_id_t'(buf_id), owner: OWN_SEQ_QUEUE});
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A queued transmit frame, found by the scrub
  function automatic bit corrupt_queued_frame(mg_frame_type_e ftype);
    foreach (handed_over[index]) begin
      int unsigned buf_id = handed_over[index];
      mg_owner_e   owner = store.bufs[buf_id].owner;
      if (contents[buf_id].ftype == ftype && !corrupt[buf_id]
          && owner == (ftype == FRAME_EXP ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE)
          && !store.bufs[buf_id].sending && !store.bufs[buf_id].release_pending) begin
        corrupt[buf_id] = 1'b1;
        ded_pending.push_back('{buf_id: mg_buf_id_t'(buf_id), owner: owner});
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // After N(R) steps a PLCW with the new value must follow
  int unsigned     nr_follow_bound;
  longint unsigned nr_stepped_at;
  bit              nr_waiting;

  always @(posedge clk_i) begin
    if (rst_ni && nr_follow_bound != 0) begin
      if (rx_delivered_valid && rx_delivered.ok && !nr_waiting) begin
        nr_waiting = 1'b1;
        nr_stepped_at = cycle;
      end
      if (plcw_valid && plcw_ready) nr_waiting = 1'b0;
      if (nr_waiting && cycle - nr_stepped_at > nr_follow_bound) begin
        fail($sformatf("no PLCW within %0d clocks of an N(R) step", nr_follow_bound));
        nr_waiting = 1'b0;
      end
    end
  end

  // Everything back in the frame store
  function automatic void check_no_leak();
    if (store.free_count() != NUM_BUFS) begin
      fail($sformatf("%0d buffers free at the end, expected %0d", store.free_count(), NUM_BUFS));
      foreach (store.bufs[buf_id]) begin
        if (store.bufs[buf_id].owner != OWN_FREE) begin
          fail($sformatf("buf %0d left with %s", buf_id, owner_name(store.bufs[buf_id].owner)));
          break;
        end
      end
    end
  endfunction

  // Start over after a reset of the whole block
  function automatic void reset_models();
    frame_req_ready = 1'b0;
    frame_done_valid = 1'b0;
    rx_frame_valid = 1'b0;
    rx_cw_valid = 1'b0;
    rx_delivered_valid = 1'b0;
    store.reset();
    foreach (corrupt[index]) corrupt[index] = 1'b0;
    foreach (sent_before[index]) sent_before[index] = 1'b0;
    ded_pending.delete();
    to_peer.delete();
    from_peer.delete();
    handed_over.delete();
    txq_buffers.delete();
    rx_taken.delete();
    rx_buffers.delete();
    rx_verdicts.delete();
    receiver.reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on every clock
  // ---------------------------------------------------------------------------

  // Every control output is known from the first clock out of reset, also
  // in a netlist started from X
  always @(posedge clk_i) begin
    if (rst_ni && $isunknown(
            {
              txq_ready,
              tx_done_valid,
              rxq_valid,
              frame_req_valid,
              plcw_valid,
              rx_frame_ready,
              xfer_req_valid,
              peer_esn0_valid,
              retx_limit,
              evt
            }
        )) begin
      fail("a control output is unknown out of reset");
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (evt.go_back) go_backs++;
      if (request_open && frame_req_valid && !frame_req_ready && !frame_done_valid) begin
        fail("a frame request is offered before the previous frame is done");
        request_open = 1'b0;
      end

      // A captured PLCW carries the receiver state of its capture clock
      // The word on plcw_o was captured one or two clocks before it shows
      if (plcw_valid && !plcw_offered) begin
        automatic mg_plcw_t word = plcw;
        plcw_cycles.push_back(cycle);
        if (!(word.nr == history_nr[0] || word.nr == history_nr[1] || word.nr == history_nr[2])
            || !(word.vr == history_vr[0] || word.vr == history_vr[1] || word.vr == history_vr[2]))
        begin
          fail($sformatf(
               "PLCW N(R) %0d V(R) %0d, the model held N(R) %0d/%0d/%0d V(R) %0d/%0d/%0d",
               word.nr,
               word.vr,
               history_nr[2],
               history_nr[1],
               history_nr[0],
               history_vr[2],
               history_vr[1],
               history_vr[0]
               ));
        end
        if (word.retransmit && !(history_flag[0] || history_flag[1] || history_flag[2] || gap_since_capture)) begin
          fail("PLCW with the retransmit flag and no gap or rewind behind it");
        end
        gap_since_capture = receiver.gap_open;
        if (!word.retransmit && history_flag[2] && history_flag[1] && history_flag[0] && receiver.flag_pending) begin
          fail("retransmit flag lost at a PLCW capture");
        end

        // A flag raised in the capture clock survives it, so the next PLCW carries it
        if (word.retransmit) receiver.flag_pending = receiver.flag_pending && !history_flag[1];
        receiver.plcw_requested = 1'b0;
      end
      plcw_offered = plcw_valid && !plcw_ready;
      history_nr[2] = history_nr[1];
      history_vr[2] = history_vr[1];
      history_flag[2] = history_flag[1];
      history_nr[1] = history_nr[0];
      history_vr[1] = history_vr[0];
      history_flag[1] = history_flag[0];
      history_nr[0] = receiver.nr;
      history_vr[0] = receiver.vr;
      history_flag[0] = receiver.flag_pending;
      if (receiver.gap_open) gap_since_capture = 1'b1;
    end
  end

  // Cover points
  resend_across_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resent_across_wrap);
  double_error_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ded_valid && ded.owner == OWN_SEQ_QUEUE && sent_before[ded.buf_id]);
  double_error_exp_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ded_valid && ded.owner == OWN_EXP_QUEUE);
  sender_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt.timeout);
  exp_ahead_of_held_seq :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frame_req_valid && frame_req_ready && frame_req.ftype == FRAME_EXP && vs != va);
  retransmission_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retx_limit);

  initial begin
    frame_req_ready = 1'b0;
    frame_done_valid = 1'b0;
    frame_done = '0;
    rx_frame_valid = 1'b0;
    rx_frame = '0;
    rx_cw_valid = 1'b0;
    rx_cw = '0;
    ded = '0;
    rx_delivered_valid = 1'b0;
    rx_delivered = '0;
    session_reset = 1'b0;
    session_end = 1'b0;
    esn0 = 8'd60;
    incoming = new({"to ", NAME});
    outgoing = new({"from ", NAME});
  end

  // ---------------------------------------------------------------------------
  // Single upsets in the voted registers
  // ---------------------------------------------------------------------------

  // The unit reports each clock with an upset in its event, two clocks after
  // the edge that samples the disagreement. The testbench keeps that edge of
  // every upset it makes, and a reset drops the upsets still in flight.
  localparam int unsigned UPSET_LATENCY = 2;

  longint unsigned upset_edges[$];
  int unsigned     upset_events = 0;
  int unsigned     upsets_cut = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      upsets_cut += upset_edges.size();
      upset_edges.delete();
    end else begin
      if (evt.tmr_upset) begin
        if (upset_edges.size() == 0 || cycle != upset_edges[0] + UPSET_LATENCY) begin
          fail($sformatf("upset event with no upset made %0d clocks before", UPSET_LATENCY));
        end else begin
          void'(upset_edges.pop_front());
          upset_events++;
        end
      end
      while (upset_edges.size() != 0 && upset_edges[0] + UPSET_LATENCY < cycle) begin
        fail($sformatf("no upset event for the upset sampled in cycle %0d", upset_edges[0]));
        void'(upset_edges.pop_front());
      end
    end
  end

  function automatic void upset_events_summary(int unsigned made);
    $display("tb_mg_arq: %s: %0d upset events for %0d upsets, %0d cut by a reset, %0d in flight",
             NAME, upset_events, made, upsets_cut, upset_edges.size());
    if (upset_events + upsets_cut + upset_edges.size() != made) begin
      fail($sformatf("%0d upsets made, %0d recorded", made,
                     upset_events + upsets_cut + upset_edges.size()));
    end
    if (made != 0 && upset_events == 0) fail("no upset event was seen");
  endfunction

`ifdef MG_ARQ_NETLIST

  // The unit is a synthesized netlist. The generated task forces the output
  // of one flip-flop of a voted copy up to the next clock edge, which samples
  // the disagreement.
  `include "tb_arq_netlist_upsets.svh"

  int unsigned upsets;

  task automatic upset_one();
    int unsigned     index = $urandom_range(NETLIST_UPSETS - 1);
    bit              taken;
    longint unsigned sampled;
    @(negedge clk_i);
    #0.8ns;
    if (!rst_ni) return;
    sampled = cycle;
    netlist_upset(index, taken);
    if (!rst_ni) return;
    if (!taken)
      fail($sformatf("flip-flop of %s did not take its upset", netlist_upset_name(index)));
    upset_edges.push_back(sampled);
    upsets++;
  endtask

  function automatic void upset_summary();
    $display("tb_mg_arq: %s: %0d upsets in the netlist", NAME, upsets);
    upset_events_summary(upsets);
  endfunction

`else

  `define TB_ARQ_UPSET(path) \
  case (copy) \
    0: path.g_copy[0].u_copy.u_upset.arm_bit(bit_index); \
    1: path.g_copy[1].u_copy.u_upset.arm_bit(bit_index); \
    default: path.g_copy[2].u_copy.u_upset.arm_bit(bit_index); \
  endcase

  `define TB_ARQ_VOTE(path) \
  begin \
    upset_bit = path.copy_value[copy][bit_index]; \
    kept_bits = {path.copy_value[(copy+1)%3][bit_index], path.copy_value[(copy+2)%3][bit_index]}; \
    voted_bit = path.q_o[bit_index]; \
    mismatch = path.mismatch_o; \
  end

  localparam int unsigned VOTED_REGISTERS = 12;
  localparam string VOTED_NAMES[VOTED_REGISTERS] = '{
      "SEQ table",
      "transmit EXP queue",
      "delivery table",
      "receive EXP queue",
      "transfer table",
      "transfer lengths",
      "transfer issue state",
      "sender state",
      "receiver state",
      "edge registers",
      "release registers",
      "transfer requests"
  };

  int unsigned upsets;
  int unsigned made;
  int unsigned upsets_in_use;
  int unsigned upsets_by_register[VOTED_REGISTERS];
  int unsigned upsets_in_use_by_register[VOTED_REGISTERS];

  function automatic void set_upset(int unsigned target, int unsigned copy, int unsigned bit_index);
    case (target)
      0: `TB_ARQ_UPSET(u_arq.u_tx.u_seq_table)
      1: `TB_ARQ_UPSET(u_arq.u_tx.u_exp_table)
      2: `TB_ARQ_UPSET(u_arq.u_rx.u_rx_table)
      3: `TB_ARQ_UPSET(u_arq.u_rx.u_exp_table)
      4: `TB_ARQ_UPSET(u_arq.u_xfer.u_ops)
      5: `TB_ARQ_UPSET(u_arq.u_xfer.u_lengths)
      6: `TB_ARQ_UPSET(u_arq.u_xfer.u_issue)
      7: `TB_ARQ_UPSET(u_arq.u_tx.u_state)
      8: `TB_ARQ_UPSET(u_arq.u_rx.u_state)
      9: `TB_ARQ_UPSET(u_arq.u_edge)
      10: `TB_ARQ_UPSET(u_arq.u_rx.u_release)
      default: `TB_ARQ_UPSET(u_arq.u_xfer.u_request)
    endcase
  endfunction

  // The upset copy's bit, the two others, the vote and the mismatch flag
  function automatic void read_vote(int unsigned target, int unsigned copy, int unsigned bit_index,
                                    output logic upset_bit, output logic [1:0] kept_bits,
                                    output logic voted_bit, output logic mismatch);
    case (target)
      0: `TB_ARQ_VOTE(u_arq.u_tx.u_seq_table)
      1: `TB_ARQ_VOTE(u_arq.u_tx.u_exp_table)
      2: `TB_ARQ_VOTE(u_arq.u_rx.u_rx_table)
      3: `TB_ARQ_VOTE(u_arq.u_rx.u_exp_table)
      4: `TB_ARQ_VOTE(u_arq.u_xfer.u_ops)
      5: `TB_ARQ_VOTE(u_arq.u_xfer.u_lengths)
      6: `TB_ARQ_VOTE(u_arq.u_xfer.u_issue)
      7: `TB_ARQ_VOTE(u_arq.u_tx.u_state)
      8: `TB_ARQ_VOTE(u_arq.u_rx.u_state)
      9: `TB_ARQ_VOTE(u_arq.u_edge)
      10: `TB_ARQ_VOTE(u_arq.u_rx.u_release)
      default: `TB_ARQ_VOTE(u_arq.u_xfer.u_request)
    endcase
  endfunction

  // Pick a register (the one asked for, if any), an entry that holds a frame
  // where there is one, a bit of it and a copy. Returns whether the entry was
  // in use.
  function automatic bit pick_upset(output int unsigned target, output int unsigned copy,
                                    output int unsigned bit_index, input int want);
    int unsigned entry_bits;
    int unsigned entries;
    int unsigned entry;
    int unsigned used;
    bit          in_use = 1'b0;
    target = want >= 0 ? int'(want) : $urandom_range(VOTED_REGISTERS - 1);
    copy   = $urandom_range(2);
    case (target)
      0: begin
        entry_bits = $bits(mg_arq_pkg::seq_entry_t);
        entries = $bits(u_arq.u_tx.seq_table_q) / entry_bits;
        used = seq_ahead(u_arq.u_tx.state_q.vt, u_arq.u_tx.state_q.vc);
        entry = (u_arq.u_tx.state_q.vc + $urandom_range(used == 0 ? 0 : used - 1)) % entries;
        in_use = used != 0;
      end
      1: begin
        entry_bits = $bits(mg_arq_pkg::exp_entry_t);
        entries = $bits(u_arq.u_tx.exp_table_q) / entry_bits;
        used = u_arq.u_tx.state_q.exp_count;
        entry = (u_arq.u_tx.state_q.exp_head + $urandom_range(used == 0 ? 0 : used - 1)) % entries;
        in_use = used != 0;
      end
      2: begin
        entry_bits = $bits(mg_arq_pkg::rx_entry_t);
        entries = $bits(u_arq.u_rx.rx_table_q) / entry_bits;
        used = seq_ahead(u_arq.u_rx.state_q.vr, u_arq.u_rx.state_q.nr);
        entry = (u_arq.u_rx.state_q.nr + $urandom_range(used == 0 ? 0 : used - 1)) % entries;
        in_use = used != 0;
      end
      3: begin
        entry_bits = $bits(mg_arq_pkg::exp_entry_t);
        entries = $bits(u_arq.u_rx.exp_table_q) / entry_bits;
        used = u_arq.u_rx.state_q.exp_count;
        entry = (u_arq.u_rx.state_q.exp_head + $urandom_range(used == 0 ? 0 : used - 1)) % entries;
        in_use = used != 0;
      end
      4, 5: begin
        entry_bits = target == 4 ? $bits(mg_arq_pkg::xfer_op_e) : $bits(mg_len_t);
        entries = NUM_BUFS;
        entry = $urandom_range(NUM_BUFS - 1);
        for (int index = 0; index < NUM_BUFS; index++) begin
          if (u_arq.u_xfer.op_q[index] != mg_arq_pkg::XOP_NONE && $urandom_range(1)) begin
            entry  = index;
            in_use = 1'b1;
          end
        end
      end
      6: begin
        entry_bits = $bits(u_arq.u_xfer.issue_q);
        entry = 0;
        in_use = u_arq.u_xfer.issue_q.issue || u_arq.u_xfer.issue_q.waiting;
      end
      7: begin
        entry_bits = $bits(u_arq.u_tx.state_q);
        entry = 0;
        in_use = u_arq.u_tx.state_q.va != u_arq.u_tx.state_q.vt;
      end
      8: begin
        entry_bits = $bits(u_arq.u_rx.state_q);
        entry = 0;
        in_use = u_arq.u_rx.state_q.vr != u_arq.u_rx.state_q.nr;
      end
      9: begin
        entry_bits = $bits(u_arq.edge_q);
        entry = 0;
        in_use = 1'b1;
      end
      10: begin
        entry_bits = $bits(u_arq.u_rx.release_q);
        entry = 0;
        in_use = u_arq.u_rx.release_q.rx != '0 || u_arq.u_rx.release_q.exp != '0
              || u_arq.u_rx.release_q.dlv;
      end
      default: begin
        entry_bits = $bits(u_arq.u_xfer.request_q);
        entry = 0;
        in_use = u_arq.u_xfer.request_q.tx_set || u_arq.u_xfer.request_q.rx_set
              || u_arq.u_xfer.request_q.exp_set || u_arq.u_xfer.request_q.release_mask != '0;
      end
    endcase
    bit_index = entry * entry_bits + $urandom_range(entry_bits - 1);
    return in_use;
  endfunction

  // Flip one bit of one copy for the clock after the next edge, check that
  // the vote hides it, and that the copy is written back on the edge after
  task automatic upset_one();
    int unsigned       target;
    int unsigned       copy;
    int unsigned       bit_index;
    bit                in_use;
    logic              upset_bit;
    logic        [1:0] kept_bits;
    logic              voted_bit;
    logic              mismatch;
    @(negedge clk_i);
    if (!rst_ni) return;
    in_use = pick_upset(target, copy, bit_index, -1);

    // Wait a little for the register to hold work, because some hold it for
    // a clock or two only
    for (int waited = 0; waited < 64 && !in_use; waited++) begin
      @(negedge clk_i);
      if (!rst_ni) return;
      in_use = pick_upset(target, copy, bit_index, int'(target));
    end
    set_upset(target, copy, bit_index);
    upset_edges.push_back(cycle + 1);
    made++;
    @(negedge clk_i);
    if (!rst_ni) return;
    read_vote(target, copy, bit_index, upset_bit, kept_bits, voted_bit, mismatch);
    if (upset_bit === kept_bits[0] || kept_bits[0] !== kept_bits[1] || voted_bit !== kept_bits[0]
        || !mismatch) begin
      fail($sformatf(
           "upset of %s bit %0d copy %0d: copy %b, others %b, vote %b, mismatch %b",
           VOTED_NAMES[target],
           bit_index,
           copy,
           upset_bit,
           kept_bits,
           voted_bit,
           mismatch
           ));
    end
    @(negedge clk_i);
    if (!rst_ni) return;
    read_vote(target, copy, bit_index, upset_bit, kept_bits, voted_bit, mismatch);
    if (mismatch)
      fail($sformatf("%s copy %0d not written back after its upset", VOTED_NAMES[target], copy));
    upsets++;
    upsets_by_register[target]++;
    if (in_use) begin
      upsets_in_use++;
      upsets_in_use_by_register[target]++;
    end
  endtask

  function automatic void upset_summary();
    string line = "";
    foreach (upsets_by_register[index]) begin
      line = {
        line,
        $sformatf(
            " %s %0d (%0d in use)",
            VOTED_NAMES[index],
            upsets_by_register[index],
            upsets_in_use_by_register[index]
        )
      };
    end
    $display("tb_mg_arq: %s: %0d upsets, %0d in entries in use:%s", NAME, upsets, upsets_in_use,
             line);
    upset_events_summary(made);
  endfunction

  `undef TB_ARQ_UPSET
  `undef TB_ARQ_VOTE

`endif

endmodule
