// Go-back-n hold and sender timeout test

module tb_mg_arq_hold;
  import mg_pkg::*;

  localparam int unsigned TICK_CLOCKS = 4;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned ALLOWANCE_US = 150;
  localparam int unsigned AIRTIME_US = 100;
  localparam int unsigned TIMEOUT_US = ALLOWANCE_US + AIRTIME_US;
  localparam int unsigned SEND_CLOCKS = 20;
  localparam int unsigned FRAMES = 8;
  localparam mg_session_t SESSION = 4'd3;
  localparam longint unsigned WATCHDOG_CLOCKS = 200_000;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          us_tick = 1'b0;
  int unsigned                   tick_count = 0;
  longint unsigned               cycle = 0;
  int unsigned                   errors = 0;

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

  always #1 clk = !clk;

  // Microsecond tick every few clocks, and the ticks the unit has sampled
  longint unsigned ticks = 0;

  always @(posedge clk) begin
    tick_count <= (tick_count == TICK_CLOCKS - 1) ? 0 : tick_count + 1;
    us_tick <= tick_count == TICK_CLOCKS - 1;
    if (us_tick) ticks <= ticks + 1;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", cycle);
  end

  mg_arq dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .us_tick_i           (us_tick),
      .cfg_i               (cfg),
      .sender_timeout_us_i (24'(AIRTIME_US)),
      .plcw_floor_us_i     (24'd0),
      .session_i           (session),
      .session_reset_i     (1'b0),
      .session_end_i       (1'b0),
      .esn0_i              (8'd60),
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

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  task automatic clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Frame store: answers every transfer, frees only what the host queued
  // ---------------------------------------------------------------------------

  mg_owner_e owner[NUM_BUFS];

  always @(posedge clk) begin
    xfer_rsp_valid <= 1'b0;
    if (rst_n && xfer_req_valid && xfer_req_ready) begin
      if (xfer_req.op != BUF_OP_TRANSFER || xfer_req.from_owner != owner[xfer_req.buf_id]) begin
        fail($sformatf(
             "transfer of buffer %0d from %s, which %s owns",
             xfer_req.buf_id,
             xfer_req.from_owner.name(),
             owner[xfer_req.buf_id].name()
             ));
      end
      owner[xfer_req.buf_id] = xfer_req.to_owner;
      xfer_rsp_valid <= 1'b1;
      xfer_rsp <= '{ok: 1'b1, buf_id: xfer_req.buf_id, len: '0};
    end
  end
  assign xfer_req_ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Framing: take each request after a clock, finish it a little later
  // ---------------------------------------------------------------------------

  mg_seq_t         taken           [$];
  longint unsigned last_take_ticks;
  longint unsigned timeout_ticks   [$];
  int unsigned     go_backs = 0;
  int unsigned     limits = 0;

  initial begin
    frame_req_ready = 1'b0;
    frame_done_valid = 1'b0;
    frame_done = '0;
    forever begin
      @(negedge clk);
      if (!rst_n || !frame_req_valid) continue;
      frame_req_ready = 1'b1;
      @(posedge clk);
      // The timer restarts in the clock of the hand-over, and a tick of that clock is not counted
      taken.push_back(frame_req.seq);
      last_take_ticks = us_tick ? ticks + 1 : ticks;
      @(negedge clk);
      frame_req_ready = 1'b0;
      repeat (SEND_CLOCKS) @(negedge clk);
      frame_done_valid = 1'b1;
      frame_done = '{buf_id: frame_req.buf_id, aborted: 1'b0};
      @(negedge clk);
      frame_done_valid = 1'b0;
    end
  end

  // Events are registered, so each one belongs to the clock before it shows
  always @(posedge clk) begin
    if (rst_n && evt.timeout) timeout_ticks.push_back(ticks);
    if (rst_n && evt.go_back) go_backs++;
    if (rst_n && retx_limit) limits++;
  end

  // ---------------------------------------------------------------------------
  // Host: queue frames and collect completions
  // ---------------------------------------------------------------------------

  int unsigned completed[$];

  task automatic queue_frame(int unsigned buf_id);
    @(negedge clk);
    owner[buf_id] = OWN_SEQ_QUEUE;
    txq_valid = 1'b1;
    txq = '{buf_id: mg_buf_id_t'(buf_id), ftype: FRAME_SEQ, len: mg_len_t'(100 + buf_id)};
    do @(posedge clk); while (!txq_ready);
    @(negedge clk);
    txq_valid = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && tx_done_valid) begin
      if (tx_done.status != TXD_ACKED)
        fail($sformatf("completion status %s", tx_done.status.name()));
      completed.push_back(tx_done.buf_id);
    end
  end

  // ---------------------------------------------------------------------------
  // Peer: PLCWs
  // ---------------------------------------------------------------------------

  function automatic logic [CW_W-1:0] plcw_word(mg_seq_t nr_value, mg_seq_t vr_value, bit flag);
    mg_plcw_t word;
    word = '{
        cw_type: CW_PLCW,
        session: SESSION,
        nr: nr_value,
        vr: vr_value,
        retransmit: flag,
        esn0: 7'd50
    };
    return word;
  endfunction

  task automatic send_plcw(mg_seq_t nr_value, mg_seq_t vr_value, bit flag);
    @(negedge clk);
    rx_cw_valid = 1'b1;
    rx_cw = plcw_word(nr_value, vr_value, flag);
    @(negedge clk);
    rx_cw_valid = 1'b0;
  endtask

  // A PLCW is applied in the clock after it is taken, so it is offered in the
  // clock before the tick on which the sender timer would expire
  task automatic plcw_at_expiry(mg_seq_t nr_value, mg_seq_t vr_value, bit flag);
    wait (ticks == last_take_ticks + TIMEOUT_US - 1);
    repeat (TICK_CLOCKS - 2) @(posedge clk);
    send_plcw(nr_value, vr_value, flag);
  endtask

  // Wait for a number of hand-overs and compare their sequence numbers
  task automatic expect_taken(string name, mg_seq_t want[$]);
    longint unsigned start = cycle;
    while (taken.size() < want.size()) begin
      clocks(1);
      if (cycle - start > 20_000) begin
        fail($sformatf("%s: %0d of %0d requests seen", name, taken.size(), want.size()));
        taken.delete();
        return;
      end
    end
    foreach (want[index]) begin
      if (taken[index] != want[index]) begin
        fail($sformatf(
             "%s: request %0d is seq %0d, expected %0d", name, index, taken[index], want[index]));
      end
    end
    taken.delete();
    // let the last frame finish
    clocks(SEND_CLOCKS + 4);
  endtask

  task automatic expect_timeout(string name);
    longint unsigned want = last_take_ticks + TIMEOUT_US;
    while (timeout_ticks.size() == 0 && ticks < want + 2) clocks(1);
    if (timeout_ticks.size() != 1) begin
      fail($sformatf("%s: %0d timeouts, expected one at tick %0d", name, timeout_ticks.size(), want
           ));
    end else if (timeout_ticks[0] != want) begin
      fail($sformatf(
           "%s: timeout at tick %0d, expected %0d (%0d us after the last request)",
           name,
           timeout_ticks[0],
           want,
           TIMEOUT_US
           ));
    end else begin
      $display("%s: sender timeout %0d us after the last request", name, TIMEOUT_US);
    end
    timeout_ticks.delete();
  endtask

  task automatic expect_quiet(string name, int unsigned clocks_count);
    int unsigned go_backs_before = go_backs;
    clocks(clocks_count);
    if (taken.size() != 0)
      fail($sformatf("%s: %0d requests while nothing was due", name, taken.size()));
    if (go_backs != go_backs_before) fail($sformatf("%s: go-back on a held flag", name));
    if (timeout_ticks.size() != 0) fail($sformatf("%s: timeout before its time", name));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  longint unsigned expiry;

  initial begin
    foreach (owner[index]) owner[index] = OWN_FREE;
    txq_valid = 1'b0;
    txq = '0;
    rx_cw_valid = 1'b0;
    rx_cw = '0;
    cfg = '{
        window: 7'(WINDOW),
        sender_timeout_us: 24'(ALLOWANCE_US),
        plcw_timer_us: 24'd100_000,
        retx_limit: 8'd8
    };
    session = '{
        active: 1'b1,
        committed: 1'b1,
        hailing: 1'b0,
        caller: 1'b1,
        session: SESSION,
        full_duplex: 1'b1,
        tx_turn: 1'b1,
        tx_code_rate: RATE_1_2
    };
    clocks(5);
    rst_n = 1'b1;
    clocks(5);

    $display("case 1: fill the window of %0d", WINDOW);
    for (int b = 0; b < 6; b++) queue_frame(b);
    expect_taken("case 1", '{0, 1, 2, 3});

    $display("case 2: a flag goes back to V(R) 2 and holds it, V(A) moves to 1");
    send_plcw(8'd1, 8'd2, 1'b1);
    expect_taken("case 2", '{2, 3, 4});

    $display("case 3: the resent frame 2 is lost again, N(R) reaches the held V(R)");
    send_plcw(8'd2, 8'd2, 1'b1);
    expect_taken("case 3", '{5});

    $display("case 4: flagged PLCWs for the held V(R) keep coming, only the timeout ends the hold");
    // The peer's PLCW timer repeats the flag until shortly before the expiry
    expiry = last_take_ticks + TIMEOUT_US;
    fork
      while (ticks + 10 < expiry) begin
        send_plcw(8'd2, 8'd2, 1'b1);
        clocks(150);
      end
      begin
        expect_quiet("case 4", (TIMEOUT_US - 20) * TICK_CLOCKS);
        expect_timeout("case 4");
      end
    join
    expect_taken("case 4 after the timeout", '{2, 3, 4, 5});

    $display("case 5: a held flag in the clock of the expiry does not stop the timeout");
    send_plcw(8'd3, 8'd3, 1'b1);
    expect_taken("case 5 go-back", '{3, 4, 5});
    plcw_at_expiry(8'd3, 8'd3, 1'b1);
    expect_timeout("case 5");
    expect_taken("case 5 after the timeout", '{3, 4, 5});

    $display("case 6: a flag that goes back in the clock of the expiry drops the timeout");
    begin
      int unsigned go_backs_before;
      go_backs_before = go_backs;
      plcw_at_expiry(8'd3, 8'd4, 1'b1);
      clocks(3 * TICK_CLOCKS);
      if (timeout_ticks.size() != 0) fail("case 6: the timeout fired with a go-back in its clock");
      if (go_backs != go_backs_before + 1) fail("case 6: no go-back to V(R) 4");
      timeout_ticks.delete();
    end
    expect_taken("case 6", '{4, 5});

    $display("case 7: everything acknowledged, the rest of the frames go");
    send_plcw(8'd6, 8'd6, 1'b0);
    queue_frame(6);
    queue_frame(7);
    expect_taken("case 7", '{6, 7});
    send_plcw(8'd8, 8'd8, 1'b0);
    clocks(200);
    if (completed.size() != FRAMES)
      fail($sformatf("%0d of %0d completions", completed.size(), FRAMES));
    foreach (completed[index]) begin
      if (completed[index] != index)
        fail($sformatf("completion %0d names buffer %0d", index, completed[index]));
    end
    if (limits != 0) fail("retransmission limit reached");
    if (va != 8'd8 || vs != 8'd8) fail($sformatf("V(A) %0d V(S) %0d at the end", va, vs));

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
