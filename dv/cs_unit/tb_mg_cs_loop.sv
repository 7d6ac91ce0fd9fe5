// Framing loopback testbench

module tb_mg_cs_loop;
  import mg_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam logic [1:0] BLK_CONTINUE = 2'd1;
  localparam logic [1:0] BLK_CONTROL = 2'd2;
  localparam logic [5:0] FLOOD_HDR = 6'h09;
  localparam logic [31:0] PLCW_TAG = 32'h1000_0000;
  localparam logic [31:0] TURN_TAG = {CW_TURN, 28'h0};
  localparam logic [31:0] MAC_TAG = 32'h2000_0000;
  localparam int unsigned TURNS = 12;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Design under test: frame store and framing unit
  // ---------------------------------------------------------------------------

  logic                                buf_init_done;
  logic             [MEM_CLIENTS-1:0]  mem_req_valid;
  logic             [MEM_CLIENTS-1:0]  mem_req_ready;
  mg_buf_mem_req_t  [MEM_CLIENTS-1:0]  mem_req;
  logic             [MEM_CLIENTS-1:0]  mem_rsp_valid;
  mg_buf_mem_rsp_t  [MEM_CLIENTS-1:0]  mem_rsp;
  logic             [XFER_CLIENTS-1:0] xfer_req_valid;
  logic             [XFER_CLIENTS-1:0] xfer_req_ready;
  mg_buf_xfer_req_t [XFER_CLIENTS-1:0] xfer_req;
  logic             [XFER_CLIENTS-1:0] xfer_rsp_valid;
  mg_buf_xfer_rsp_t [XFER_CLIENTS-1:0] xfer_rsp;
  logic                                ded_valid;
  mg_buf_ded_t                         ded;
  mg_buf_evt_t                         buf_evt;

  mg_session_info_t session;
  logic             frame_req_valid;
  logic             frame_req_ready;
  mg_frame_req_t    frame_req;
  logic             frame_done_valid;
  mg_frame_done_t   frame_done;
  logic             plcw_valid;
  logic             plcw_ready;
  logic [CW_W-1:0]  plcw;
  logic             mac_cw_valid;
  logic             mac_cw_ready;
  logic [CW_W-1:0]  mac_cw;
  logic             txb_valid;
  logic             txb_ready;
  mg_tx_beat_t      txb;
  logic             dec_valid;
  logic             dec_ready;
  mg_dec_beat_t     dec;
  logic             rx_frame_valid;
  logic             rx_frame_ready;
  mg_rx_frame_t     rx_frame;
  logic             rx_cw_valid;
  logic [CW_W-1:0]  rx_cw;
  logic             frame_boundary;
  logic             tx_frame_active;
  logic             tx_frame_busy;
  logic             tx_flush;
  mg_cs_evt_t       cs_evt;

  localparam logic [LINK_ADDR_W-1:0] PEER_ADDR = 16'h5A3C;

  mg_buf u_buf (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .scrub_enable_i   (1'b1),
    .init_done_o      (buf_init_done),
    .mem_req_valid_i  (mem_req_valid),
    .mem_req_ready_o  (mem_req_ready),
    .mem_req_i        (mem_req),
    .mem_rsp_valid_o  (mem_rsp_valid),
    .mem_rsp_o        (mem_rsp),
    .xfer_req_valid_i (xfer_req_valid),
    .xfer_req_ready_o (xfer_req_ready),
    .xfer_req_i       (xfer_req),
    .xfer_rsp_valid_o (xfer_rsp_valid),
    .xfer_rsp_o       (xfer_rsp),
    .ded_valid_o      (ded_valid),
    .ded_o            (ded),
    .evt_o            (buf_evt)
  );

  mg_cs u_cs (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .tx_flush_i         (tx_flush),
    .session_i          (session),
    .local_addr_i       (PEER_ADDR),
    .peer_addr_i        (PEER_ADDR),
    .frame_req_valid_i  (frame_req_valid),
    .frame_req_ready_o  (frame_req_ready),
    .frame_req_i        (frame_req),
    .frame_done_valid_o (frame_done_valid),
    .frame_done_o       (frame_done),
    .plcw_valid_i       (plcw_valid),
    .plcw_ready_o       (plcw_ready),
    .plcw_i             (plcw),
    .mac_cw_valid_i     (mac_cw_valid),
    .mac_cw_ready_o     (mac_cw_ready),
    .mac_cw_i           (mac_cw),
    .txb_valid_o        (txb_valid),
    .txb_ready_i        (txb_ready),
    .txb_o              (txb),
    .dec_valid_i        (dec_valid),
    .dec_ready_o        (dec_ready),
    .dec_i              (dec),
    .rx_frame_valid_o   (rx_frame_valid),
    .rx_frame_ready_i   (rx_frame_ready),
    .rx_frame_o         (rx_frame),
    .rx_cw_valid_o      (rx_cw_valid),
    .rx_cw_o            (rx_cw),
    .txm_req_valid_o    (mem_req_valid[MEM_CS_TX]),
    .txm_req_ready_i    (mem_req_ready[MEM_CS_TX]),
    .txm_req_o          (mem_req[MEM_CS_TX]),
    .txm_rsp_valid_i    (mem_rsp_valid[MEM_CS_TX]),
    .txm_rsp_i          (mem_rsp[MEM_CS_TX]),
    .rxm_req_valid_o    (mem_req_valid[MEM_CS_RX]),
    .rxm_req_ready_i    (mem_req_ready[MEM_CS_RX]),
    .rxm_req_o          (mem_req[MEM_CS_RX]),
    .rxm_rsp_valid_i    (mem_rsp_valid[MEM_CS_RX]),
    .rxm_rsp_i          (mem_rsp[MEM_CS_RX]),
    .xfer_req_valid_o   (xfer_req_valid[XFER_CS]),
    .xfer_req_ready_i   (xfer_req_ready[XFER_CS]),
    .xfer_req_o         (xfer_req[XFER_CS]),
    .xfer_rsp_valid_i   (xfer_rsp_valid[XFER_CS]),
    .xfer_rsp_i         (xfer_rsp[XFER_CS]),
    .frame_boundary_o   (frame_boundary),
    .tx_frame_active_o  (tx_frame_active),
    .tx_frame_busy_o    (tx_frame_busy),
    .evt_o              (cs_evt)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned       session;
    int unsigned       ftype;
    int unsigned       seq;
    int unsigned       len;
    logic [63:0]       words[$];
  } frame_t;

  typedef struct {
    logic [5:0]  hdr;
    logic [63:0] beats[$];
  } block_t;

  frame_t          frames[$];
  block_t          blocks[$];
  block_t          ctrl_blocks[$];
  block_t          frame_blocks[$];
  logic [31:0]     mac_words[$];
  int              block_frame[$];
  int              frame_total[$];
  int              errors;

  task automatic load_vectors(string dir);
    int file;
    int count;
    int words;
    int value;
    logic [63:0] word;
    file = $fopen({dir, "/mac_words.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/mac_words.txt", dir);
    void'($fscanf(file, "%d", count));
    for (int index = 0; index < count; index++) begin
      void'($fscanf(file, "%h", value));
      mac_words.push_back(value);
    end
    $fclose(file);
    file = $fopen({dir, "/frames.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/frames.txt", dir);
    void'($fscanf(file, "%d", count));
    for (int index = 0; index < count; index++) begin
      frame_t frame;
      void'($fscanf(file, "%d %d %d %d %d", frame.session, frame.ftype, frame.seq, frame.len, words));
      for (int word_index = 0; word_index < words; word_index++) begin
        void'($fscanf(file, "%h", word));
        frame.words.push_back(word);
      end
      frames.push_back(frame);
    end
    $fclose(file);
    file = $fopen({dir, "/blocks.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/blocks.txt", dir);
    void'($fscanf(file, "%d", count));
    for (int index = 0; index < count; index++) begin
      block_t block;
      int hdr;
      void'($fscanf(file, "%d %d", hdr, words));
      block.hdr = 6'(hdr);
      for (int word_index = 0; word_index < words; word_index++) begin
        void'($fscanf(file, "%h", word));
        block.beats.push_back(word);
      end
      blocks.push_back(block);
      if (block.hdr[3:2] == BLK_CONTROL) ctrl_blocks.push_back(block);
      else frame_blocks.push_back(block);
    end
    $fclose(file);
    foreach (frame_blocks[index]) begin
      if (frame_blocks[index].hdr[3:2] != BLK_CONTINUE) frame_total.push_back(0);
      frame_total[frame_total.size()-1]++;
      block_frame.push_back(frame_total.size() - 1);
    end
    $display("tb_mg_cs_loop: %0d frames, %0d blocks, %0d control words", frames.size(),
             blocks.size(), mac_words.size());
  endtask

  // ---------------------------------------------------------------------------
  // Port helpers
  // ---------------------------------------------------------------------------

  semaphore host_mem_lock = new(1);

  // The sender and the receiver both release buffers on the link-layer port.
  // A port carries one request at a time, so each caller takes the port's lock
  // first. Without it a second caller overwrites the first request in the same
  // clock, both see ready and one release is lost.
  semaphore xfer_lock[XFER_CLIENTS];
  int unsigned xfer_users[XFER_CLIENTS];

  initial begin
    for (int client = 0; client < XFER_CLIENTS; client++) begin
      xfer_lock[client] = new(1);
      xfer_users[client] = 0;
    end
  end

  task automatic xfer(input int client, input mg_buf_xfer_req_t request,
                      output mg_buf_xfer_rsp_t response, input bit this_clock = 1'b0);
    xfer_lock[client].get(1);
    xfer_users[client]++;
    if (!this_clock) @(negedge clk);
    xfer_req_valid[client] = 1'b1;
    xfer_req[client] = request;
    #0.1;
    while (!xfer_req_ready[client]) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    xfer_req_valid[client] = 1'b0;
    response = xfer_rsp[client];
    xfer_users[client]--;
    xfer_lock[client].put(1);
    if (!xfer_rsp_valid[client]) begin
      $error("no ownership answer on port %0d", client);
      errors++;
    end
    if (request.op != BUF_OP_ALLOC && response.buf_id != request.buf_id) begin
      $error("port %0d: request on buffer %0d answered for buffer %0d", client, request.buf_id,
             response.buf_id);
      errors++;
    end
  endtask

  // Check that no two callers share a port in one clock
  for (genvar client = 0; client < XFER_CLIENTS; client++) begin : g_port_use
    if (client != XFER_CS) begin : g_tb_port
      port_one_caller :
      assert property (@(posedge clk) disable iff (!rst_n) xfer_users[client] <= 1)
      else begin
        $error("port %0d: %0d callers at once", client, xfer_users[client]);
        errors++;
      end
    end
  end

  task automatic host_access(input mg_buf_mem_req_t request, output logic [63:0] rdata);
    host_mem_lock.get(1);
    @(negedge clk);
    mem_req_valid[MEM_HOST] = 1'b1;
    mem_req[MEM_HOST] = request;
    #0.1;
    while (!mem_req_ready[MEM_HOST]) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    mem_req_valid[MEM_HOST] = 1'b0;
    rdata = '0;
    if (!request.write) begin
      repeat (3) @(negedge clk);
      if (!mem_rsp_valid[MEM_HOST]) begin
        $error("read answer missing four clocks after the request");
        errors++;
      end
      rdata = mem_rsp[MEM_HOST].rdata;
    end
    host_mem_lock.put(1);
  endtask

  // ---------------------------------------------------------------------------
  // Host side: fill buffers and request frames
  // ---------------------------------------------------------------------------

  mg_frame_req_t pending[$];

  task automatic host_fill();
    foreach (frames[index]) begin
      mg_buf_xfer_req_t request;
      mg_buf_xfer_rsp_t response;
      logic [63:0] unused;
      request = '0;
      request.op = BUF_OP_ALLOC;
      request.bclass = frames[index].ftype ? CLASS_EXP : CLASS_SEQ;
      request.to_owner = OWN_HOST_FILL;
      request.set_len = 1'b1;
      request.len = LEN_W'(frames[index].len);
      do begin
        xfer(XFER_HOST, request, response);
        if (!response.ok) repeat (50) @(negedge clk);
      end while (!response.ok);
      foreach (frames[index].words[word]) begin
        mg_buf_mem_req_t write;
        write = '{buf_id: response.buf_id, addr: BUF_ADDR_W'(word + 1), write: 1'b1,
                  wdata: frames[index].words[word]};
        host_access(write, unused);
      end
      request = '0;
      request.op = BUF_OP_TRANSFER;
      request.buf_id = response.buf_id;
      request.from_owner = OWN_HOST_FILL;
      request.to_owner = frames[index].ftype ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE;
      xfer(XFER_HOST, request, response);
      if (!response.ok) begin
        $error("queue transfer refused for frame %0d", index);
        errors++;
      end
      pending.push_back('{buf_id: request.buf_id, ftype: mg_frame_type_e'(frames[index].ftype),
                          seq: SEQ_W'(frames[index].seq), session: SESSION_W'(frames[index].session),
                          len: LEN_W'(frames[index].len)});
    end
  endtask

  int frames_done;
  mg_frame_done_t done_queue[$];

  // Keep every frame completion, the sender may be busy when it pulses
  always @(posedge clk) begin
    if (rst_n && frame_done_valid) done_queue.push_back(frame_done);
  end

  // Clock of each taken end of send and each taken release, per buffer
  longint unsigned cycle;
  longint unsigned send_end_cycle[NUM_BUFS];
  longint unsigned release_cycle[NUM_BUFS];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (xfer_req_valid[XFER_CS] && xfer_req_ready[XFER_CS]
          && xfer_req[XFER_CS].op == BUF_OP_SEND_END) begin
        send_end_cycle[xfer_req[XFER_CS].buf_id] = cycle;
      end
      if (xfer_req_valid[XFER_ARQ] && xfer_req_ready[XFER_ARQ]
          && xfer_req[XFER_ARQ].op == BUF_OP_TRANSFER && xfer_req[XFER_ARQ].to_owner == OWN_FREE) begin
        release_cycle[xfer_req[XFER_ARQ].buf_id] = cycle;
      end
    end
  end

  // With +collide, every other frame is released while it is being sent, in
  // the clock mg_cs asks to end the send or one clock later
  bit collide;
  int releases_first;
  int send_ends_first;

  // With +flushes, the frame outstanding at a flush may end aborted
  bit flushes;
  int sending_frame;
  bit sender_busy;
  int flush_edges;
  bit frame_aborted[$];

  task automatic sender();
    while (frames_done < frames.size()) begin
      mg_frame_req_t    request;
      mg_buf_xfer_req_t release_request;
      mg_buf_xfer_rsp_t response;
      mg_frame_done_t   done;
      bit               early;
      int               flushes_before;
      wait (pending.size() > 0);
      request = pending.pop_front();
      early = collide && frames_done % 2 == 0;
      release_request = '0;
      release_request.op = BUF_OP_TRANSFER;
      release_request.buf_id = request.buf_id;
      release_request.from_owner = request.ftype == FRAME_EXP ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE;
      release_request.to_owner = OWN_FREE;

      // Offer the frame
      @(negedge clk);
      frame_req_valid = 1'b1;
      frame_req = request;
      sending_frame = frames_done;
      sender_busy = 1'b1;
      flushes_before = flush_edges;
      #0.1;
      while (!frame_req_ready) begin
        @(negedge clk);
        #0.1;
      end
      @(negedge clk);
      frame_req_valid = 1'b0;

      // Release it against the end of its send
      if (early) begin
        while (!(xfer_req_valid[XFER_CS] && xfer_req[XFER_CS].op == BUF_OP_SEND_END
                 && xfer_req[XFER_CS].buf_id == request.buf_id)) begin
          @(negedge clk);
        end
        repeat ((frames_done / 2) % 2) @(negedge clk);
        xfer(XFER_ARQ, release_request, response, 1'b1);
        if (!response.ok) begin
          $error("release during the send refused for buffer %0d", request.buf_id);
          errors++;
        end
      end

      // Wait for the completion
      wait (done_queue.size() > 0);
      done = done_queue.pop_front();
      sender_busy = 1'b0;
      if (done.aborted && flushes && flush_edges != flushes_before && done.buf_id == request.buf_id) begin
        frame_aborted[frames_done] = 1'b1;
      end else if (done.aborted || done.buf_id != request.buf_id) begin
        $error("frame %0d done with aborted %0b on buffer %0d", frames_done, done.aborted,
               done.buf_id);
        errors++;
      end

      if (early) begin
        if (release_cycle[request.buf_id] < send_end_cycle[request.buf_id]) releases_first++;
        else send_ends_first++;
      end else begin
        xfer(XFER_ARQ, release_request, response);
        if (!response.ok) begin
          $error("release refused for buffer %0d", request.buf_id);
          errors++;
        end
      end
      frames_done++;
    end
  endtask

  // Release a queued and a receive buffer on one port from the same clock
  task automatic same_clock_releases();
    mg_buf_xfer_req_t request;
    mg_buf_xfer_rsp_t response;
    mg_buf_xfer_rsp_t first;
    mg_buf_xfer_rsp_t second;
    mg_buf_id_t       queued;
    mg_buf_id_t       received;

    // Take a queued buffer and a receive buffer
    request = '0;
    request.op = BUF_OP_ALLOC;
    request.bclass = CLASS_SEQ;
    request.to_owner = OWN_HOST_FILL;
    xfer(XFER_HOST, request, response);
    queued = response.buf_id;
    if (!response.ok) begin
      $error("allocation of a send buffer refused");
      errors++;
    end
    request = '0;
    request.op = BUF_OP_TRANSFER;
    request.buf_id = queued;
    request.from_owner = OWN_HOST_FILL;
    request.to_owner = OWN_SEQ_QUEUE;
    xfer(XFER_HOST, request, response);
    request = '0;
    request.op = BUF_OP_ALLOC;
    request.bclass = CLASS_RX;
    request.to_owner = OWN_RX_ASSEMBLY;
    xfer(XFER_HOST, request, response);
    received = response.buf_id;
    if (!response.ok) begin
      $error("allocation of a receive buffer refused");
      errors++;
    end

    // Release both from one clock
    @(negedge clk);
    fork
      begin
        mg_buf_xfer_req_t release_request;
        release_request = '0;
        release_request.op = BUF_OP_TRANSFER;
        release_request.buf_id = queued;
        release_request.from_owner = OWN_SEQ_QUEUE;
        release_request.to_owner = OWN_FREE;
        xfer(XFER_ARQ, release_request, first, 1'b1);
      end
      begin
        mg_buf_xfer_req_t release_request;
        release_request = '0;
        release_request.op = BUF_OP_TRANSFER;
        release_request.buf_id = received;
        release_request.from_owner = OWN_RX_ASSEMBLY;
        release_request.to_owner = OWN_FREE;
        xfer(XFER_ARQ, release_request, second, 1'b1);
      end
    join
    if (!first.ok || !second.ok) begin
      $error("releases from one clock answered %0b and %0b", first.ok, second.ok);
      errors++;
    end
    $display("tb_mg_cs_loop: buffers %0d and %0d released from one clock", queued, received);
  endtask

  // ---------------------------------------------------------------------------
  // Control words from the link controller
  // ---------------------------------------------------------------------------

  int mac_sent = 0;

  always @(posedge clk) begin
    if (rst_n && mac_cw_valid && mac_cw_ready) mac_sent <= mac_sent + 1;
  end

  // With +plcw_flood, a PLCW is offered again as soon as one is taken, as
  // from a PLCW timer shorter than a block on air. The words are numbered so
  // the receive side can check their order.
  bit flood;
  int plcw_sent = 0;
  int plcw_limit = 0;

  always @(posedge clk) begin
    if (rst_n && plcw_valid && plcw_ready) plcw_sent <= plcw_sent + 1;
  end

  always @(negedge clk) begin
    plcw_valid <= rst_n && buf_init_done && plcw_sent < plcw_limit;
    plcw <= PLCW_TAG | 32'(plcw_sent);
  end

  always @(negedge clk) begin
    mac_cw_valid <= rst_n && buf_init_done && mac_sent < mac_words.size();
    mac_cw <= (mac_sent < mac_words.size()) ? mac_words[mac_sent] : '0;
  end

  // ---------------------------------------------------------------------------
  // Blocks on air: check and loop back
  // ---------------------------------------------------------------------------

  // Control blocks and frame blocks are checked in order, each against its own
  // list, because a frame block may now come between two control blocks
  mg_dec_beat_t loop[$];
  int           blocks_on_air;
  int           ctrl_index;
  int           frame_index;
  int           beat_index;
  bit           in_control;
  bit           last_control;
  int           control_in_frame;
  int           plcw_run;

  // ---------------------------------------------------------------------------
  // Turns and flushes: words taken, words on air and the turn
  // ---------------------------------------------------------------------------

  // With +turns the session is committed and half duplex, and the testbench
  // passes the turn as mg_mac does. With +flushes it flushes the transmit half
  // now and then. Both offer numbered PLCWs and their own control words.
  bit          turns;
  logic [31:0] taken_words[$];
  logic [31:0] air_words[$];
  logic [63:0] ctrl_beats[8];
  int          unoffered;
  int          words_dropped;
  int          blocks_begun[$];
  int          flush_limit[$];
  bit          turn_low_q;
  bit          turn_word_out;
  logic [31:0] waiting_plcw;
  bit          first_control_due;
  bit          began_after_turn_word;
  bit          began_first_of_turn;
  int          turn_words_out;
  int          waits_checked;
  int          frame_held_clocks;
  bit          busy_q;

  // Drop the words of a block not yet offered at a flush, and follow the turn
  function automatic void note_words_and_turn();
    if (txb_valid && txb.hdr[3:2] == BLK_CONTROL) unoffered = 0;
    if (plcw_valid && plcw_ready) begin
      if (tx_flush) begin
        words_dropped++;
      end else begin
        taken_words.push_back(plcw);
        unoffered++;
      end
      if (turns && turn_low_q && !session.tx_turn) begin
        $error("PLCW %08h taken while the turn is being passed", plcw);
        errors++;
      end
    end
    if (mac_cw_valid && mac_cw_ready) begin
      if (tx_flush) begin
        $error("control word %08h taken during a flush", mac_cw);
        errors++;
      end
      taken_words.push_back(mac_cw);
      unoffered++;
    end

    if (tx_flush) begin
      flush_edges++;
      words_dropped += unoffered;
      repeat (unoffered) void'(taken_words.pop_back());
      unoffered = 0;
      if (sender_busy) begin
        automatic int limit = (frame_req_valid && !frame_req_ready) ? 0 : blocks_begun[sending_frame] + 1;
        if (limit < flush_limit[sending_frame]) flush_limit[sending_frame] = limit;
      end
    end

    if (turns) begin
      // A new frame starts only while this side may send frames
      if (tx_frame_busy && !busy_q && turn_low_q && !session.tx_turn) begin
        $error("frame started while the turn is being passed");
        errors++;
      end
      if (frame_req_valid && !session.tx_turn && !tx_frame_busy) frame_held_clocks++;
      busy_q = tx_frame_busy;

      // Note the PLCW that waited through the pass at the new turn
      if (session.tx_turn && turn_low_q) begin
        waiting_plcw = (plcw_valid && !plcw_ready) ? plcw : '0;
        first_control_due = plcw_valid && !plcw_ready;
        turn_word_out = 1'b0;
      end
      turn_low_q = !session.tx_turn;
    end
  endfunction

  function automatic void control_begins();
    began_after_turn_word = turn_word_out && !session.tx_turn;
    began_first_of_turn = first_control_due && session.tx_turn;
    if (session.tx_turn) first_control_due = 1'b0;
  endfunction

  // Check the words of a control block against those taken
  function automatic void control_ends();
    bit carries_turn_word = 1'b0;
    for (int word = 0; word < 15; word++) begin
      logic [31:0] value = ctrl_beats[word/2][32*(word%2)+:32];
      if (value == '0) continue;
      if (taken_words.size() == 0 || taken_words[0] != value) begin
        $error("control word %08h on air, expected %08h", value,
               taken_words.size() ? taken_words[0] : '0);
        errors++;
      end
      if (taken_words.size()) void'(taken_words.pop_front());
      air_words.push_back(value);
      if (value[31:28] == CW_TURN) carries_turn_word = 1'b1;
      if (turns && value[31:28] == CW_PLCW && began_after_turn_word) begin
        $error("PLCW %08h in a block after the block that carries the turn word", value);
        errors++;
      end
    end
    if (began_first_of_turn) begin
      if (ctrl_beats[0][31:0] != waiting_plcw) begin
        $error("first control block of the turn starts with %08h, expected the PLCW %08h that waited",
               ctrl_beats[0][31:0], waiting_plcw);
        errors++;
      end
      waits_checked++;
    end
    if (carries_turn_word) begin
      turn_word_out = 1'b1;
      turn_words_out++;
    end
  endfunction

  // Find the start of the next frame that went on air after a flush
  function automatic void skip_cut_frames();
    if (txb.hdr[3:2] == BLK_CONTINUE) return;
    if (frame_blocks[frame_index].hdr[3:2] != BLK_CONTINUE && frame_blocks[frame_index].beats[0] == txb.data)
      return;
    for (int index = frame_index + 1; index < frame_blocks.size(); index++) begin
      if (frame_blocks[index].hdr[3:2] != BLK_CONTINUE && frame_blocks[index].beats[0] == txb.data) begin
        frame_index = index;
        return;
      end
    end
  endfunction

  function automatic void frame_block_begins();
    int number = block_frame[frame_index];
    blocks_begun[number]++;
    if (blocks_begun[number] > flush_limit[number]) begin
      $error("frame %0d block %0d went on air after the flush", number, blocks_begun[number] - 1);
      errors++;
    end
    if (turns && turn_word_out && !session.tx_turn) begin
      $error("frame %0d block after the block that carries the turn word", number);
      errors++;
    end
  endfunction

  always @(negedge clk) begin
    txb_ready <= rst_n && ($urandom_range(3) != 0);
  end

  function automatic bit frame_open();
    return frame_index < frame_blocks.size() && frame_blocks[frame_index].hdr[3:2] == BLK_CONTINUE;
  endfunction

  always @(posedge clk) begin
    if (rst_n && (turns || flushes)) note_words_and_turn();
    if (rst_n && txb_valid && txb_ready) begin
      mg_dec_beat_t beat;
      if (beat_index == 0) in_control = txb.hdr[3:2] == BLK_CONTROL;
      if (in_control && ctrl_index < ctrl_blocks.size()) begin
        check_beat(ctrl_blocks[ctrl_index], "control");
      end else if (in_control && (flood || turns || flushes)) begin
        if (txb.hdr != FLOOD_HDR || txb.last != (beat_index == 7)) begin
          $error("PLCW block beat %0d: got hdr %02h last %0b", beat_index, txb.hdr, txb.last);
          errors++;
        end
        if (beat_index == 0) control_begins();
        ctrl_beats[beat_index%8] = txb.data;
        if (txb.last && (turns || flushes)) control_ends();
      end else if (!in_control && frame_index < frame_blocks.size()) begin
        if (flushes && beat_index == 0) skip_cut_frames();
        if (beat_index == 0) frame_block_begins();
        check_beat(frame_blocks[frame_index], "frame");
      end else begin
        $error("more %s blocks on air than expected", in_control ? "control" : "frame");
        errors++;
      end
      beat = '0;
      beat.info.hdr = txb.hdr;
      beat.data = txb.data;
      beat.last = txb.last;
      loop.push_back(beat);
      beat_index++;

      // Inside a frame, a frame block must follow every control block
      if (txb.last) begin
        if (in_control) begin
          if (!flushes && last_control && frame_open()) begin
            $error("two control blocks in a row inside frame block %0d", frame_index);
            errors++;
          end
          if (frame_open()) control_in_frame++;
          if (frame_open()) plcw_run++;
          if (ctrl_index < ctrl_blocks.size()) ctrl_index++;
        end else begin
          if (!last_control) plcw_run = 0;
          frame_index++;
        end
        last_control = in_control;
        blocks_on_air++;
        beat_index = 0;
        if (blocks_on_air % 20 == 0) $display("tb_mg_cs_loop: %0d blocks checked", blocks_on_air);
      end
    end
  end

  // A control block at each of several block boundaries in a row inside one frame
  plcw_every_boundary :
  cover property (@(posedge clk) plcw_run >= 4);

  function automatic void check_beat(block_t want, string kind);
    if (txb.hdr != want.hdr || txb.data != want.beats[beat_index]
        || txb.last != (beat_index == want.beats.size() - 1)) begin
      $error("%s block %0d beat %0d: got hdr %02h data %016h last %0b, expected hdr %02h data %016h",
             kind, kind == "control" ? ctrl_index : frame_index, beat_index, txb.hdr, txb.data, txb.last,
             want.hdr, want.beats[beat_index]);
      errors++;
    end
  endfunction

  // Feed the loop to the receive side with gaps
  always @(posedge clk) begin
    if (rst_n && dec_valid && dec_ready) void'(loop.pop_front());
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else if (!dec_valid) begin
      if (loop.size() > 0 && $urandom_range(4) != 0) begin
        dec_valid <= 1'b1;
        dec <= loop[0];
      end
    end else if (loop.size() > 0) begin
      dec <= loop[0];
    end else begin
      dec_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Received frames and control words
  // ---------------------------------------------------------------------------

  int frames_received;
  int words_received;

  always @(posedge clk) begin
    if (rst_n && rx_cw_valid && (turns || flushes)) begin
      if (air_words.size() == 0 || rx_cw != air_words[0]) begin
        $error("control word %0d: got %08h, expected %08h", words_received, rx_cw,
               air_words.size() ? air_words[0] : '0);
        errors++;
      end
      if (air_words.size()) void'(air_words.pop_front());
      words_received++;
    end else if (rst_n && rx_cw_valid) begin
      if (flood ? rx_cw != (PLCW_TAG | 32'(words_received))
                : words_received >= mac_words.size() || rx_cw != mac_words[words_received]) begin
        $error("control word %0d: got %08h", words_received, rx_cw);
        errors++;
      end
      words_received++;
    end
  end

  bit delivered[$];
  bit receiving;

  // Take the frame offered, check it against the vectors and free its buffer
  task automatic receive_one(input bit by_seq);
    mg_rx_frame_t got;
    frame_t want;
    int number;
    wait (rx_frame_valid);
    receiving = 1'b1;
    repeat ($urandom_range(5)) @(negedge clk);
    @(negedge clk);
    rx_frame_ready = 1'b1;
    got = rx_frame;
    @(negedge clk);
    rx_frame_ready = 1'b0;
    number = by_seq ? int'(got.seq) : frames_received;
    if (number >= frames.size() || delivered[number]) begin
      $error("frame with seq %0d delivered, not expected", got.seq);
      errors++;
      number = -1;
    end
    if (number >= 0) begin
      want = frames[number];
      delivered[number] = 1'b1;
      if (got.ftype != mg_frame_type_e'(want.ftype) || got.seq != SEQ_W'(want.seq)
          || got.session != SESSION_W'(want.session) || got.len != LEN_W'(want.len)
          || got.link_addr != PEER_ADDR) begin
        $error("frame %0d: fields differ (len %0d want %0d)", number, got.len, want.len);
        errors++;
      end
      foreach (want.words[word]) begin
        logic [63:0] data;
        host_access('{buf_id: got.buf_id, addr: BUF_ADDR_W'(word + 1), write: 1'b0, wdata: '0},
                    data);
        if (data != want.words[word]) begin
          $error("frame %0d word %0d: got %016h want %016h", number, word + 1, data,
                 want.words[word]);
          errors++;
        end
      end
    end
    begin
      mg_buf_xfer_req_t release_request;
      mg_buf_xfer_rsp_t response;
      release_request = '0;
      release_request.op = BUF_OP_TRANSFER;
      release_request.buf_id = got.buf_id;
      release_request.from_owner = OWN_RX_ASSEMBLY;
      release_request.to_owner = OWN_FREE;
      xfer(XFER_ARQ, release_request, response);
      if (!response.ok) begin
        $error("receive buffer %0d release refused", got.buf_id);
        errors++;
      end
    end
    frames_received++;
    receiving = 1'b0;
  endtask

  task automatic receiver();
    while (frames_received < frames.size()) receive_one(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Turns and flushes: stimulus
  // ---------------------------------------------------------------------------

  int late_after_turn_word;

  // Pass the turn as mg_mac does: the turn word falls due, goes into the word
  // queue once no frame is busy, and the turn comes back after the peer's burst
  task automatic turn_keeper();
    for (int turn = 0; turn < TURNS; turn++) begin
      repeat ($urandom_range(150, 1200)) @(negedge clk);

      // Offer a PLCW just before the turn word falls due, now and then
      if ($urandom_range(1)) begin
        @(posedge clk);
        plcw_limit++;
        repeat ($urandom_range(20)) @(negedge clk);
      end

      @(negedge clk);
      session.tx_turn = 1'b0;
      fork
        begin
          repeat ($urandom_range(1, 300)) @(posedge clk);
          if (turn_word_out) late_after_turn_word++;
          plcw_limit++;
        end
        begin
          @(posedge clk);
          while (tx_frame_busy) @(posedge clk);
          mac_words.push_back(TURN_TAG | 32'(turn));
        end
      join
      while (!turn_word_out) @(negedge clk);

      repeat ($urandom_range(150, 1500)) @(negedge clk);
      session.tx_turn = 1'b1;
    end
  endtask

  // Aim a flush at a state of the transmit half
  localparam int unsigned AIMS = 6;
  int unsigned aim_hits[AIMS];
  int unsigned flushes_sent;

  function automatic bit aimed(int unsigned aim);
    case (aim)
      1: return u_cs.u_tx.state_q == 3;
      2: return u_cs.u_tx.state_q == 4;
      3: return u_cs.u_tx.state_q == 6;
      4: return u_cs.u_tx.state_q inside {1, 2};
      5: return frame_req_valid && !frame_req_ready;
      default: return 1'b1;
    endcase
  endfunction

  task automatic flusher();
    while (frames_done + 1 < frames.size()) begin
      int unsigned aim = $urandom_range(AIMS - 1);
      int unsigned waited = 0;
      repeat ($urandom_range(20, 400)) @(negedge clk);
      while (waited < 3000 && !aimed(aim)) begin
        @(negedge clk);
        waited++;
      end
      if (frames_done + 1 >= frames.size()) break;
      if (aimed(aim)) aim_hits[aim]++;

      // Pulse, or hold for a few clocks well before the last frame
      tx_flush = 1'b1;
      repeat ((frames_done + 4 < frames.size() && $urandom_range(3) == 0) ? $urandom_range(2, 6) : 1)
        @(negedge clk);
      tx_flush = 1'b0;
      flushes_sent++;
    end
  endtask

  // Numbered PLCWs and control words now and then while frames flow
  task automatic word_source();
    int unsigned mac_count = 0;
    while (frames_done < frames.size()) begin
      repeat ($urandom_range(40)) @(posedge clk);
      if (plcw_sent == plcw_limit) plcw_limit++;
      if ($urandom_range(3) == 0) mac_words.push_back(MAC_TAG | 32'(mac_count++));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=DIR");
    load_vectors(dir);
    errors = 0;
    rst_n = 1'b0;
    mem_req_valid = '0;
    mem_req = '0;
    xfer_req_valid = '0;
    xfer_req = '0;
    frame_req_valid = 1'b0;
    frame_req = '0;
    plcw_valid = 1'b0;
    plcw = '0;
    rx_frame_ready = 1'b0;
    tx_flush = 1'b0;
    session = '0;
    session.tx_turn = 1'b1;
    session.tx_code_rate = RATE_1_2;
    collide = $test$plusargs("collide");
    flood = $test$plusargs("plcw_flood");
    turns = $test$plusargs("turns");
    flushes = $test$plusargs("flushes");
    session.committed = turns;
    if (flood || turns || flushes) begin
      mac_words.delete();
      ctrl_blocks.delete();
    end
    if (flood) plcw_limit = frame_blocks.size();
    foreach (frames[index]) begin
      blocks_begun.push_back(0);
      flush_limit.push_back(1 << 30);
      frame_aborted.push_back(1'b0);
      delivered.push_back(1'b0);
    end
    releases_first = 0;
    send_ends_first = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (buf_init_done);
    $display("tb_mg_cs_loop: frame store ready at %0t", $time);
    if (flushes) begin
      fork
        forever receive_one(1'b1);
      join_none
    end
    fork
      host_fill();
      sender();
      if (!flushes) receiver();
      if (turns) turn_keeper();
      if (flushes) flusher();
      if (flushes) word_source();
    join
    if (turns || flushes) begin
      while (plcw_sent != plcw_limit || mac_sent != mac_words.size() || taken_words.size() != 0
             || air_words.size() != 0 || loop.size() != 0 || rx_frame_valid || receiving) begin
        @(negedge clk);
      end
    end else begin
      wait (words_received == (flood ? plcw_limit : mac_words.size()));
    end
    if (turns) begin
      $display("tb_mg_cs_loop: %0d turns passed, %0d turn words on air, %0d PLCWs waited for the next turn",
               TURNS, turn_words_out, waits_checked);
      $display("tb_mg_cs_loop: %0d PLCWs offered after the turn word left, %0d clocks with a frame held back",
               late_after_turn_word, frame_held_clocks);
      if (turn_words_out != TURNS || waits_checked != TURNS) begin
        $error("every pass must send its turn word and hold a PLCW for the next turn");
        errors++;
      end
      if (late_after_turn_word == 0 || frame_held_clocks == 0) begin
        $error("no PLCW was offered after the turn word left, or no frame waited for the turn");
        errors++;
      end
    end
    if (flushes) begin
      automatic int aborted = 0;
      foreach (frames[index]) begin
        aborted += frame_aborted[index];
        if (!frame_aborted[index] && (!delivered[index] || blocks_begun[index] != frame_total[index])) begin
          $error("frame %0d not aborted, %0d of %0d blocks on air, delivered %0b", index,
                 blocks_begun[index], frame_total[index], delivered[index]);
          errors++;
        end
        if (delivered[index] && blocks_begun[index] != frame_total[index]) begin
          $error("frame %0d delivered with %0d of %0d blocks on air", index, blocks_begun[index],
                 frame_total[index]);
          errors++;
        end
      end
      $display("tb_mg_cs_loop: %0d flushes, %0d frames aborted, %0d delivered, %0d words dropped",
               flushes_sent, aborted, frames_received, words_dropped);
      $display("tb_mg_cs_loop: flushes met any state %0d, word collection %0d, control CRC %0d, frame block %0d, frame start %0d, waiting request %0d",
               aim_hits[0], aim_hits[1], aim_hits[2], aim_hits[3], aim_hits[4], aim_hits[5]);
      for (int aim = 1; aim < AIMS; aim++) begin
        if (aim_hits[aim] == 0) begin
          $error("no flush met aim %0d", aim);
          errors++;
        end
      end
      if (aborted == 0 || words_dropped == 0) begin
        $error("no frame was aborted or no word dropped by a flush");
        errors++;
      end
    end
    if (flood) begin
      $display("tb_mg_cs_loop: %0d PLCWs sent, %0d control blocks inside frames", plcw_sent, control_in_frame);
      if (control_in_frame == 0) begin
        $error("no PLCW block came between the blocks of a frame");
        errors++;
      end
    end
    if (collide) begin
      $display("tb_mg_cs_loop: %0d releases taken before the end of the send, %0d after",
               releases_first, send_ends_first);
      if (releases_first == 0 || send_ends_first == 0) begin
        $error("releases during a send did not meet the end of the send in both orders");
        errors++;
      end
      same_clock_releases();
    end
    repeat (20) @(negedge clk);
    if (ctrl_index != ctrl_blocks.size() || frame_index != frame_blocks.size()) begin
      $error("%0d control and %0d frame blocks on air, expected %0d and %0d", ctrl_index, frame_index,
             ctrl_blocks.size(), frame_blocks.size());
      errors++;
    end
    if (u_buf.free_count != NUM_BUFS) begin
      $error("%0d buffers free at the end, expected %0d", u_buf.free_count, NUM_BUFS);
      errors++;
      for (int index = 0; index < NUM_BUFS; index++) begin
        if (u_buf.owner_q[index] != OWN_FREE) begin
          $display("tb_mg_cs_loop: buffer %0d left with owner %s, sending %0b, release pending %0b",
                   index, u_buf.owner_q[index].name(), u_buf.sending_q[index],
                   u_buf.release_q[index]);
        end
      end
    end
    if (cs_evt.rx_crc_error) errors++;
    if (errors == 0) begin
      $display("tb_mg_cs_loop: %0d frames and %0d control words looped back", frames_received,
               words_received);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Count receive errors the loop must never see
  always @(posedge clk) begin
    if (rst_n && (cs_evt.rx_crc_error || cs_evt.rx_len_error || cs_evt.rx_ctrl_bad
                  || !flushes && (cs_evt.rx_partial_drop || cs_evt.tx_frame_abort))) begin
      $error("unexpected framing error event %p", cs_evt);
      errors++;
    end
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no progress after %0d clocks (%0d blocks, %0d frames received)",
           WATCHDOG_CLOCKS, blocks_on_air, frames_received);
  end

endmodule
