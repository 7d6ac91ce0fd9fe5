// Go-back-n progress with a lossless peer and bounded answers

module tb_mg_arq_progress;
  import mg_pkg::*;

  localparam longint unsigned WATCHDOG_CLOCKS = 200_000;
  localparam int unsigned REQ_WAIT = 2;
  localparam int unsigned DONE_WAIT = 2;
  localparam int unsigned ACK_WAIT = 2;
  localparam int unsigned SEND_BOUND = 6;
  localparam mg_session_t SESSION = 4'd3;
  localparam int unsigned LONG_WAIT = 4;
  localparam int unsigned MIN_LONG = 100;

  // Run at the size of the proofs
  localparam int unsigned SEQ_BITS = 3;
  localparam int unsigned MAX_WINDOW = 4;

  typedef logic [SEQ_BITS-1:0] seq_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Unit under test in a committed full-duplex session
  mg_arq_cfg_t                   cfg;
  mg_session_info_t              session;
  logic                          txq_valid;
  logic                          txq_ready;
  mg_txq_t                       txq;
  logic                          tx_done_valid;
  mg_tx_done_t                   tx_done;
  logic                          rxq_valid;
  mg_rx_deliver_t                rxq;
  logic                          frame_req_valid;
  logic                          frame_req_ready;
  mg_frame_req_t                 frame_req;
  logic                          frame_done_valid;
  mg_frame_done_t                frame_done;
  logic                          plcw_valid;
  logic             [  CW_W-1:0] plcw;
  logic                          rx_frame_ready;
  logic                          rx_cw_valid;
  logic             [  CW_W-1:0] rx_cw;
  logic                          xfer_req_valid;
  logic                          xfer_req_ready;
  mg_buf_xfer_req_t              xfer_req;
  logic                          xfer_rsp_valid;
  mg_buf_xfer_rsp_t              xfer_rsp;
  logic                          peer_esn0_valid;
  logic             [ESN0_W-1:0] peer_esn0;
  logic                          retx_limit;
  mg_seq_t                       vs;
  mg_seq_t                       va;
  mg_seq_t                       vr;
  mg_seq_t                       nr;
  mg_arq_evt_t                   evt;

  always_comb begin
    cfg = '0;
    cfg.window = WINDOW_W'(4);
    cfg.sender_timeout_us = 24'hFFFFFF;
    cfg.plcw_timer_us = 24'hFFFFFF;
    cfg.retx_limit = 8'd8;
    session = '0;
    session.active = 1'b1;
    session.committed = 1'b1;
    session.full_duplex = 1'b1;
    session.tx_turn = 1'b1;
    session.session = SESSION;
  end

  mg_arq #(
      .SEQ_BITS  (SEQ_BITS),
      .MAX_WINDOW(MAX_WINDOW)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .us_tick_i           (1'b0),
      .cfg_i               (cfg),
      .sender_timeout_us_i (24'd0),
      .plcw_floor_us_i     (24'd0),
      .session_i           (session),
      .session_reset_i     (1'b0),
      .session_end_i       (1'b0),
      .esn0_i              ('0),
      .txq_valid_i         (txq_valid),
      .txq_ready_o         (txq_ready),
      .txq_i               (txq),
      .tx_done_valid_o     (tx_done_valid),
      .tx_done_ready_i     (1'b1),
      .tx_done_o           (tx_done),
      .rxq_valid_o         (rxq_valid),
      .rxq_ready_i         (1'b1),
      .rxq_o               (rxq),
      .rx_delivered_valid_i(1'b0),
      .rx_delivered_i      ('0),
      .frame_req_valid_o   (frame_req_valid),
      .frame_req_ready_i   (frame_req_ready),
      .frame_req_o         (frame_req),
      .frame_done_valid_i  (frame_done_valid),
      .frame_done_i        (frame_done),
      .plcw_valid_o        (plcw_valid),
      .plcw_ready_i        (1'b1),
      .plcw_o              (plcw),
      .rx_frame_valid_i    (1'b0),
      .rx_frame_ready_o    (rx_frame_ready),
      .rx_frame_i          ('0),
      .rx_cw_valid_i       (rx_cw_valid),
      .rx_cw_i             (rx_cw),
      .xfer_req_valid_o    (xfer_req_valid),
      .xfer_req_ready_i    (xfer_req_ready),
      .xfer_req_o          (xfer_req),
      .xfer_rsp_valid_i    (xfer_rsp_valid),
      .xfer_rsp_i          (xfer_rsp),
      .ded_valid_i         (1'b0),
      .ded_buf_i           ('0),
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
  // Host, framing unit, frame store and peer, each answering within its bound
  // ---------------------------------------------------------------------------

  bit              buffer_free   [BUFS_SEQ];
  bit              sending;
  mg_buf_id_t      sending_buf;
  seq_t            peer_vr;
  int unsigned     req_age;
  int unsigned     done_age;
  int unsigned     ack_age;
  longint unsigned cycle;
  int unsigned     frames_queued;
  int unsigned     long_waits;
  int unsigned     longest;

  function automatic int free_buffer();
    int unsigned start = $urandom_range(BUFS_SEQ - 1);
    for (int step = 0; step < BUFS_SEQ; step++) begin
      int unsigned index = (start + step) % BUFS_SEQ;
      if (buffer_free[index]) return index;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (buffer_free[index]) buffer_free[index] = 1'b1;
      txq_valid        <= 1'b0;
      txq              <= '0;
      frame_req_ready  <= 1'b0;
      frame_done_valid <= 1'b0;
      frame_done       <= '0;
      rx_cw_valid      <= 1'b0;
      rx_cw            <= '0;
      xfer_req_ready   <= 1'b0;
      xfer_rsp_valid   <= 1'b0;
      xfer_rsp         <= '0;
      sending          <= 1'b0;
      peer_vr          <= '0;
      req_age          <= 0;
      done_age         <= 0;
      ack_age          <= 0;
    end else begin
      int index;

      // Queue SEQ frames in free buffers
      if (txq_valid && txq_ready) begin
        buffer_free[txq.buf_id] = 1'b0;
        frames_queued++;
      end
      if (!txq_valid || txq_ready) begin
        index = free_buffer();
        txq_valid <= index >= 0 && $urandom_range(3) != 0;
        txq <= '{
            buf_id: mg_buf_id_t'(index < 0 ? 0 : index),
            ftype: FRAME_SEQ,
            len: mg_len_t'($urandom_range(2040))
        };
      end

      // Take a request within REQ_WAIT clocks and finish it within DONE_WAIT
      frame_done_valid <= 1'b0;
      if (frame_req_valid && frame_req_ready) begin
        sending     <= 1'b1;
        sending_buf <= frame_req.buf_id;
        done_age    <= 0;
      end else if (sending) begin
        if (done_age >= DONE_WAIT - 1 || $urandom_range(1)) begin
          frame_done_valid <= 1'b1;
          frame_done       <= '{buf_id: sending_buf, aborted: 1'b0};
          sending          <= 1'b0;
          if (seq_t'(frame_req.seq) == peer_vr) peer_vr <= peer_vr + 1'b1;
        end else begin
          done_age <= done_age + 1;
        end
      end
      req_age <= (frame_req_valid && !frame_req_ready) ? req_age + 1 : 0;
      frame_req_ready <= frame_req_valid && !frame_req_ready
          && (req_age + 1 >= REQ_WAIT || $urandom_range(
          1
      ));

      // Acknowledge every frame the peer holds within ACK_WAIT clocks
      rx_cw_valid <= 1'b0;
      if (mg_seq_t'(peer_vr) != va && (ack_age + 1 >= ACK_WAIT || $urandom_range(1))) begin
        rx_cw_valid <= 1'b1;
        rx_cw       <= {CW_PLCW, SESSION, mg_seq_t'(peer_vr), mg_seq_t'(peer_vr), 1'b0, 7'd0};
        ack_age     <= 0;
      end else begin
        ack_age <= (mg_seq_t'(peer_vr) != va) ? ack_age + 1 : 0;
      end

      // Answer ownership requests one clock later and take freed buffers back
      xfer_req_ready <= $urandom_range(1);
      xfer_rsp_valid <= xfer_req_valid && xfer_req_ready;
      xfer_rsp       <= '{ok: 1'b1, buf_id: xfer_req.buf_id, len: '0};
      if (xfer_req_valid && xfer_req_ready && xfer_req.to_owner == OWN_FREE
          && xfer_req.buf_id < BUF_ID_W'(BUFS_SEQ)) begin
        buffer_free[xfer_req.buf_id] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Progress check
  // ---------------------------------------------------------------------------

  logic [7:0] queued_age_q;
  mg_seq_t    last_vs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_age_q <= '0;
      last_vs_q    <= '0;
      cycle        <= 0;
      long_waits   <= 0;
      longest      <= 0;
    end else begin
      queued_age_q <= (vs != dut.u_tx.state_q.vt && vs == last_vs_q) ? queued_age_q + 1'b1 : '0;
      last_vs_q    <= vs;
      cycle        <= cycle + 1;
      if (queued_age_q == 8'(LONG_WAIT)) long_waits <= long_waits + 1;
      if (int'(queued_age_q) > longest) longest <= int'(queued_age_q);
    end
  end

  // A queued frame waits no longer than the bound for its first request
  progress_first_send :
  assert property (@(posedge clk) disable iff (!rst_n) queued_age_q <= 8'(SEND_BOUND))
  else $error("assertion %m failed: V(S) %0d stood %0d clocks", vs, queued_age_q);

  initial begin
    int unsigned clocks;

    if (!$value$plusargs("clocks=%d", clocks)) clocks = 40_000;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned clock = 0; clock < clocks; clock++) begin
      @(negedge clk);
      if (clock % 10_000 == 0) begin
        $display("cycle %0d: %0d frames queued, V(S) %0d, V(A) %0d, longest wait %0d clocks",
                 cycle, frames_queued, vs, va, longest);
      end
    end
    $display("cycle %0d: %0d frames queued, %0d waits of %0d clocks, longest wait %0d clocks",
             cycle, frames_queued, long_waits, LONG_WAIT, longest);
    if (frames_queued < clocks / 16 || long_waits < MIN_LONG) begin
      $fatal(1, "too little traffic: %0d frames, %0d long waits", frames_queued, long_waits);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

endmodule
