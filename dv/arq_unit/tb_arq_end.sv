// One end of the go-back-n unit test: the unit and models of its neighbours

module tb_arq_end
  import mg_pkg::*;
  import tb_arq_pkg::*;
#(
    parameter string NAME = "A",
    parameter int    SIDE = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic us_tick_i
);

  // ---------------------------------------------------------------------------
  // Settings and state seen by the top
  // ---------------------------------------------------------------------------

  int unsigned                   loss_percent = 0;
  int unsigned                   ded_per_mille = 0;
  int unsigned                   ready_percent = 70;
  int unsigned                   air_delay = 100;
  int unsigned                   air_clocks = 60;
  int unsigned                   rx_ready_percent = 70;
  bit                            drop_next_frame = 1'b0;
  int unsigned                   frames_dropped = 0;
  air_t                          to_peer                [$];
  air_t                          from_peer              [$];
  submit_t                       submit                 [$];
  board_t                        board;
  int                            delivered_count        [int];
  int unsigned                   errors = 0;
  int unsigned                   completions = 0;
  int unsigned                   unconfirmed = 0;
  int unsigned                   exp_delivered = 0;
  int unsigned                   dropped_rx = 0;
  int unsigned                   ded_injected = 0;
  int unsigned                   limit_pulses = 0;
  int                            session_number = 0;
  longint                        cycle = 0;


  mg_arq_cfg_t                   cfg;
  logic             [      23:0] sender_timeout_us;
  mg_session_info_t              session;
  logic                          session_reset = 1'b0;
  logic                          session_end = 1'b0;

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

  mg_arq dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .us_tick_i           (us_tick_i),
      .cfg_i               (cfg),
      .sender_timeout_us_i (sender_timeout_us),
      .plcw_floor_us_i     (24'd0),
      .session_i           (session),
      .session_reset_i     (session_reset),
      .session_end_i       (session_end),
      .esn0_i              (8'd60),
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
  // Frame store: owners, pools and contents
  // ---------------------------------------------------------------------------

  mg_owner_e owner       [NUM_BUFS];
  int        tag_of      [NUM_BUFS];
  int        session_of  [NUM_BUFS];
  bit        bad         [NUM_BUFS];
  int        seq_order_of[NUM_BUFS];
  mg_len_t   len_of      [NUM_BUFS];

  function automatic void fail(string message);
    $display("ERROR: %s cycle %0d: %s", NAME, cycle, message);
    errors++;
  endfunction

  function automatic mg_buf_class_e class_of(int b);
    if (b < BUFS_SEQ) return CLASS_SEQ;
    if (b < BUFS_SEQ + BUFS_EXP) return CLASS_EXP;
    return CLASS_RX;
  endfunction

  function automatic int take_free(mg_buf_class_e cls);
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (class_of(b) == cls && owner[b] == OWN_FREE && b < BUFS_SEQ + BUFS_EXP + BUFS_RX) begin
        return b;
      end
    end
    return -1;
  endfunction

  function automatic int held_buffers();
    int count = 0;
    for (int b = 0; b < NUM_BUFS; b++) if (owner[b] != OWN_FREE) count++;
    return count;
  endfunction

  function automatic void clear_store();
    for (int b = 0; b < NUM_BUFS; b++) begin
      owner[b] = OWN_FREE;
      bad[b] = 1'b0;
      tag_of[b] = -1;
    end
  endfunction

  initial clear_store();

  // Serve ownership transfers and check the owner they name
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_req_ready <= 1'b0;
      xfer_rsp_valid <= 1'b0;
      xfer_rsp <= '0;
    end else begin
      xfer_rsp_valid <= 1'b0;
      if (xfer_req_valid && xfer_req_ready) begin
        automatic int b = int'(xfer_req.buf_id);
        if (xfer_req.op != BUF_OP_TRANSFER) fail("unit asked for other than a transfer");
        if (owner[b] != xfer_req.from_owner) begin
          fail($sformatf(
               "transfer of buffer %0d from %s, but it is owned by %s",
               b,
               xfer_req.from_owner.name(),
               owner[b].name()
               ));
        end
        // A move to delivery sets the fill length the scrub reads
        if (xfer_req.to_owner == OWN_RX_DELIVERY
            && (!xfer_req.set_len || xfer_req.len != len_of[b])) begin
          fail($sformatf(
               "buffer %0d moved to delivery with length %0d (set %0d), the record has %0d",
               b,
               xfer_req.len,
               xfer_req.set_len,
               len_of[b]
               ));
        end
        owner[b] = xfer_req.to_owner;
        if (xfer_req.to_owner == OWN_FREE) bad[b] = 1'b0;
        xfer_rsp_valid <= 1'b1;
        xfer_rsp <= '{ok: 1'b1, buf_id: xfer_req.buf_id, len: '0};
      end
      xfer_req_ready <= $urandom_range(99) < ready_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Host: frames to send and their completions
  // ---------------------------------------------------------------------------

  int seq_expect_done[$];
  int next_tag = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txq_valid <= 1'b0;
      txq <= '0;
      tx_done_ready <= 1'b0;
    end else begin
      if (txq_valid && txq_ready) txq_valid <= 1'b0;
      if ((!txq_valid || txq_ready) && submit.size() > 0 && session.active) begin
        automatic int b = take_free(submit[0].exp ? CLASS_EXP : CLASS_SEQ);
        if (b >= 0) begin
          automatic submit_t item = submit.pop_front();
          owner[b] = item.exp ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE;
          tag_of[b] = item.tag;
          session_of[b] = session_number;
          txq_valid <= 1'b1;
          txq <= '{
              buf_id: mg_buf_id_t'(b),
              ftype: item.exp ? FRAME_EXP : FRAME_SEQ,
              len: mg_len_t'(8 + item.tag % 2000)
          };
          if (!item.exp) begin
            board.add_sent(SIDE, session_number, item.tag);
            seq_expect_done.push_back(item.tag);
          end
        end
      end

      if (tx_done_valid && tx_done_ready) begin
        automatic int b = int'(tx_done.buf_id);
        completions++;
        if (owner[b] == OWN_SEQ_QUEUE) begin
          if (seq_expect_done.size() == 0 || seq_expect_done[0] != tag_of[b]) begin
            fail($sformatf("SEQ completion of frame %0d out of order", tag_of[b]));
          end else begin
            void'(seq_expect_done.pop_front());
          end
          if (tx_done.status == TXD_ACKED) begin
            if (!board.got.exists(board.got_key(SIDE, tag_of[b]))) begin
              fail($sformatf("frame %0d acknowledged before it reached the peer's host", tag_of[b]
                   ));
            end
          end else if (tx_done.status == TXD_UNCONFIRMED) begin
            unconfirmed++;
          end else begin
            fail($sformatf("SEQ completion with status %s", tx_done.status.name()));
          end
        end else if (owner[b] == OWN_EXP_QUEUE) begin
          if (tx_done.status != TXD_SENT && tx_done.status != TXD_DROPPED) begin
            fail($sformatf("EXP completion with status %s", tx_done.status.name()));
          end
        end else begin
          fail($sformatf("completion of buffer %0d owned by %s", b, owner[b].name()));
        end
      end
      tx_done_ready <= $urandom_range(99) < ready_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing: frames and PLCWs onto the air, and back off it
  // ---------------------------------------------------------------------------

  int unsigned   sending_left = 0;
  mg_frame_req_t sending;

  function automatic bit lost();
    return $urandom_range(99) < loss_percent;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_req_ready <= 1'b0;
      frame_done_valid <= 1'b0;
      frame_done <= '0;
      plcw_ready <= 1'b0;
      sending_left = 0;
    end else begin
      frame_done_valid <= 1'b0;
      if (frame_req_valid && frame_req_ready) begin
        automatic int b = int'(frame_req.buf_id);
        if (owner[b] != OWN_SEQ_QUEUE && owner[b] != OWN_EXP_QUEUE) begin
          fail($sformatf("frame request for buffer %0d owned by %s", b, owner[b].name()));
        end
        sending = frame_req;
        sending_left = air_clocks;
      end
      if (sending_left > 0) begin
        sending_left--;
        if (sending_left == 0) begin
          automatic int b = int'(sending.buf_id);
          frame_done_valid <= 1'b1;
          frame_done <= '{buf_id: sending.buf_id, aborted: 1'b0};
          if (drop_next_frame) begin
            drop_next_frame = 1'b0;
            frames_dropped++;
          end else if (!lost()) begin
            to_peer.push_back('{is_frame: 1'b1, exp: sending.ftype == FRAME_EXP,
                              seq: sending.seq, session: int'(sending.session), tag: tag_of[b],
                              word: '0, due: cycle + air_delay});
          end
        end
      end
      frame_req_ready <= sending_left == 0 && !frame_req_ready && $urandom_range(
          99
      ) < ready_percent;

      if (plcw_valid && plcw_ready && !lost()) begin
        to_peer.push_back('{is_frame: 1'b0, exp: 1'b0, seq: '0, session: 0, tag: 0,
                          word: plcw, due: cycle + air_delay});
      end
      plcw_ready <= !(plcw_valid && plcw_ready) && $urandom_range(99) < 30;
    end
  end

  // Hand arriving frames and words to the unit
  air_t arrived[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_frame_valid <= 1'b0;
      rx_frame <= '0;
      rx_cw_valid <= 1'b0;
      rx_cw <= '0;
    end else begin
      rx_cw_valid <= 1'b0;
      if (rx_frame_valid && rx_frame_ready) rx_frame_valid <= 1'b0;

      if (from_peer.size() > 0 && from_peer[0].due <= cycle) begin
        automatic air_t item = from_peer[0];
        if (!item.is_frame) begin
          void'(from_peer.pop_front());
          rx_cw_valid <= 1'b1;
          rx_cw <= item.word;
        end else if (!rx_frame_valid || rx_frame_ready) begin
          automatic int b = take_free(CLASS_RX);
          void'(from_peer.pop_front());
          if (b < 0) begin
            dropped_rx++;
          end else begin
            owner[b] = OWN_RX_ASSEMBLY;
            len_of[b] = mg_len_t'(8 + item.tag % 2000);
            tag_of[b] = item.tag;
            session_of[b] = item.session;
            rx_frame_valid <= 1'b1;
            rx_frame <= '{
                buf_id: mg_buf_id_t'(b),
                ftype: item.exp ? FRAME_EXP : FRAME_SEQ,
                seq: item.seq,
                session: mg_session_t'(item.session),
                len: mg_len_t'(8 + item.tag % 2000),
                link_addr: '0
            };
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host: deliveries into memory, and the scrub's double errors
  // ---------------------------------------------------------------------------

  int unsigned    answer_left = 0;
  mg_rx_deliver_t taken;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rxq_ready <= 1'b0;
      rx_delivered_valid <= 1'b0;
      rx_delivered <= '0;
      ded_valid <= 1'b0;
      ded <= '0;
      answer_left = 0;
    end else begin
      rx_delivered_valid <= 1'b0;
      ded_valid <= 1'b0;
      if (rxq_valid && rxq_ready) begin
        automatic int b = int'(rxq.buf_id);
        if (owner[b] != OWN_RX_DELIVERY) begin
          fail($sformatf("delivery of buffer %0d owned by %s", b, owner[b].name()));
        end
        taken = rxq;
        answer_left = 5 + $urandom_range(20);
      end
      if (answer_left > 0) begin
        answer_left--;
        if (answer_left == 0) begin
          automatic int b = int'(taken.buf_id);
          automatic bit good = !bad[b];
          rx_delivered_valid <= 1'b1;
          rx_delivered <= '{buf_id: taken.buf_id, ok: good};
          if (good && taken.ftype == FRAME_SEQ) begin
            automatic int s = session_of[b];
            automatic int key = board.sent_key(1 - SIDE, s);
            automatic int index = delivered_count.exists(s) ? delivered_count[s] : 0;
            if (!board.sent.exists(
                    key
                ) || index >= board.sent[key].size() || board.sent[key][index] != tag_of[b]) begin
              fail($sformatf(
                   "SEQ frame %0d of session %0d delivered as number %0d", tag_of[b], s, index));
            end
            delivered_count[s] = index + 1;
            board.got[board.got_key(1-SIDE, tag_of[b])] = 1'b1;
          end else if (good) begin
            exp_delivered++;
          end
        end
      end
      rxq_ready <= answer_left == 0 && !(rxq_valid && rxq_ready) && $urandom_range(
          99
      ) < rx_ready_percent;

      // Scrub: a double error in a frame waiting for delivery
      if ($urandom_range(999) < ded_per_mille) begin
        automatic int b = BUFS_SEQ + BUFS_EXP + $urandom_range(BUFS_RX - 1);
        if (owner[b] == OWN_RX_DELIVERY && !bad[b]) begin
          bad[b] = 1'b1;
          ded_injected++;
          ded_valid <= 1'b1;
          ded <= '{buf_id: mg_buf_id_t'(b), owner: OWN_RX_DELIVERY};
        end
      end
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    // Count only out of reset, because a unit started from random values shows
    // them on its outputs until the first clock edge applies the reset
    if (rst_ni && retx_limit) begin
      limit_pulses++;
      $display("side %0d: retransmission limit at cycle %0d, V(S) %0d V(A) %0d", SIDE, cycle,
               dut.vs_o, dut.va_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Tasks for the top
  // ---------------------------------------------------------------------------

  function automatic void queue_frames(int count, int exp_percent);
    for (int i = 0; i < count; i++) begin
      submit.push_back('{tag: next_tag, exp: $urandom_range(99) < exp_percent});
      next_tag++;
    end
  endfunction

  function automatic bit frames_in_flight();
    foreach (from_peer[i]) if (from_peer[i].is_frame) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit quiet();
    return submit.size() == 0 && !txq_valid && seq_expect_done.size() == 0
        && !frames_in_flight() && !rx_frame_valid && answer_left == 0 && !rxq_valid
        && !frame_req_valid && sending_left == 0 && !tx_done_valid;
  endfunction

  function automatic void reset_models();
    clear_store();
    submit.delete();
    seq_expect_done.delete();
    to_peer.delete();
    from_peer.delete();
  endfunction

endmodule
