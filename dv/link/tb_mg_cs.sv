// Framing unit testbench

module tb_mg_cs;
  import mg_pkg::*;
  import mg_link_model_pkg::*;
  import mg_macro_backdoor_pkg::*;
  import mg_buf_model_pkg::describe_request;

  localparam realtime PERIOD = 2.083ns;
  localparam longint unsigned WATCHDOG_CLOCKS = 6_000_000;
  localparam int unsigned STALL_CLOCKS = 50_000;
  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned PRINTED_ERRORS = 40;
  localparam logic [LINK_ADDR_W-1:0] LOCAL_ADDR = 16'h3C5A;
  localparam logic [LINK_ADDR_W-1:0] OTHER_ADDR = 16'h3C5B;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(PERIOD / 2) clk = !clk;

  // ---------------------------------------------------------------------------
  // Frame store and framing unit
  // ---------------------------------------------------------------------------

  logic                                     buf_init_done;
  wire                   [ MEM_CLIENTS-1:0] mem_req_valid;
  logic                  [ MEM_CLIENTS-1:0] mem_req_ready;
  wire mg_buf_mem_req_t  [ MEM_CLIENTS-1:0] mem_req;
  logic                  [ MEM_CLIENTS-1:0] mem_rsp_valid;
  mg_buf_mem_rsp_t       [ MEM_CLIENTS-1:0] mem_rsp;
  wire                   [XFER_CLIENTS-1:0] xfer_req_valid;
  logic                  [XFER_CLIENTS-1:0] xfer_req_ready;
  wire mg_buf_xfer_req_t [XFER_CLIENTS-1:0] xfer_req;
  logic                  [XFER_CLIENTS-1:0] xfer_rsp_valid;
  mg_buf_xfer_rsp_t      [XFER_CLIENTS-1:0] xfer_rsp;
  logic                                     ded_valid;
  mg_buf_ded_t                              ded;
  mg_buf_evt_t                              buf_evt;

  mg_session_info_t                         session;
  logic                  [ LINK_ADDR_W-1:0] peer_addr;
  logic                                     frame_req_valid;
  logic                                     frame_req_ready;
  mg_frame_req_t                            frame_req;
  logic                                     frame_done_valid;
  mg_frame_done_t                           frame_done;
  logic                                     plcw_valid;
  logic                                     plcw_ready;
  logic                  [        CW_W-1:0] plcw;
  logic                                     mac_cw_valid;
  logic                                     mac_cw_ready;
  logic                  [        CW_W-1:0] mac_cw;
  logic                                     txb_valid;
  logic                                     txb_ready;
  mg_tx_beat_t                              txb;
  logic                                     dec_valid;
  logic                                     dec_ready;
  mg_dec_beat_t                             dec;
  logic                                     rx_frame_valid;
  logic                                     rx_frame_ready;
  mg_rx_frame_t                             rx_frame;
  logic                                     rx_cw_valid;
  logic                  [        CW_W-1:0] rx_cw;
  logic                                     frame_boundary;
  logic                                     tx_frame_active;
  mg_cs_evt_t                               cs_evt;

  // Testbench sides of the frame store ports
  logic                                     tb_xfer_valid    [XFER_CLIENTS];
  mg_buf_xfer_req_t                         tb_xfer_req      [XFER_CLIENTS];
  logic                                     host_mem_valid;
  mg_buf_mem_req_t                          host_mem_req;

  assign xfer_req_valid[XFER_HOST] = tb_xfer_valid[XFER_HOST];
  assign xfer_req[XFER_HOST] = tb_xfer_req[XFER_HOST];
  assign xfer_req_valid[XFER_ARQ] = tb_xfer_valid[XFER_ARQ];
  assign xfer_req[XFER_ARQ] = tb_xfer_req[XFER_ARQ];
  assign mem_req_valid[MEM_HOST] = host_mem_valid;
  assign mem_req[MEM_HOST] = host_mem_req;

  mg_buf u_buf (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .scrub_enable_i  (1'b1),
      .init_done_o     (buf_init_done),
      .mem_req_valid_i (mem_req_valid),
      .mem_req_ready_o (mem_req_ready),
      .mem_req_i       (mem_req),
      .mem_rsp_valid_o (mem_rsp_valid),
      .mem_rsp_o       (mem_rsp),
      .xfer_req_valid_i(xfer_req_valid),
      .xfer_req_ready_o(xfer_req_ready),
      .xfer_req_i      (xfer_req),
      .xfer_rsp_valid_o(xfer_rsp_valid),
      .xfer_rsp_o      (xfer_rsp),
      .ded_valid_o     (ded_valid),
      .ded_o           (ded),
      .evt_o           (buf_evt)
  );

  mg_cs u_cs (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tx_flush_i        (1'b0),
      .session_i         (session),
      .local_addr_i      (LOCAL_ADDR),
      .peer_addr_i       (peer_addr),
      .frame_req_valid_i (frame_req_valid),
      .frame_req_ready_o (frame_req_ready),
      .frame_req_i       (frame_req),
      .frame_done_valid_o(frame_done_valid),
      .frame_done_o      (frame_done),
      .plcw_valid_i      (plcw_valid),
      .plcw_ready_o      (plcw_ready),
      .plcw_i            (plcw),
      .mac_cw_valid_i    (mac_cw_valid),
      .mac_cw_ready_o    (mac_cw_ready),
      .mac_cw_i          (mac_cw),
      .txb_valid_o       (txb_valid),
      .txb_ready_i       (txb_ready),
      .txb_o             (txb),
      .dec_valid_i       (dec_valid),
      .dec_ready_o       (dec_ready),
      .dec_i             (dec),
      .rx_frame_valid_o  (rx_frame_valid),
      .rx_frame_ready_i  (rx_frame_ready),
      .rx_frame_o        (rx_frame),
      .rx_cw_valid_o     (rx_cw_valid),
      .rx_cw_o           (rx_cw),
      .txm_req_valid_o   (mem_req_valid[MEM_CS_TX]),
      .txm_req_ready_i   (mem_req_ready[MEM_CS_TX]),
      .txm_req_o         (mem_req[MEM_CS_TX]),
      .txm_rsp_valid_i   (mem_rsp_valid[MEM_CS_TX]),
      .txm_rsp_i         (mem_rsp[MEM_CS_TX]),
      .rxm_req_valid_o   (mem_req_valid[MEM_CS_RX]),
      .rxm_req_ready_i   (mem_req_ready[MEM_CS_RX]),
      .rxm_req_o         (mem_req[MEM_CS_RX]),
      .rxm_rsp_valid_i   (mem_rsp_valid[MEM_CS_RX]),
      .rxm_rsp_i         (mem_rsp[MEM_CS_RX]),
      .xfer_req_valid_o  (xfer_req_valid[XFER_CS]),
      .xfer_req_ready_i  (xfer_req_ready[XFER_CS]),
      .xfer_req_o        (xfer_req[XFER_CS]),
      .xfer_rsp_valid_i  (xfer_rsp_valid[XFER_CS]),
      .xfer_rsp_i        (xfer_rsp[XFER_CS]),
      .frame_boundary_o  (frame_boundary),
      .tx_frame_active_o (tx_frame_active),
      .evt_o             (cs_evt)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    if (errors < PRINTED_ERRORS) $display("ERROR: cycle %0d: %s", cycle, message);
    else if (errors == PRINTED_ERRORS) $display("ERROR: further errors are counted only");
    errors++;
  endfunction

  task automatic clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Testbench ports of the frame store (host and go-back-n side)
  // ---------------------------------------------------------------------------

  semaphore xfer_lock[XFER_CLIENTS];
  semaphore host_lock = new(1);

  initial foreach (xfer_lock[port]) xfer_lock[port] = new(1);

  task automatic xfer(input int unsigned port, input mg_buf_xfer_req_t request,
                      output mg_buf_xfer_rsp_t response);
    longint unsigned start = cycle;
    xfer_lock[port].get(1);
    tb_xfer_valid[port] <= 1'b1;
    tb_xfer_req[port]   <= request;
    do begin
      @(posedge clk);
      if (cycle - start > STALL_CLOCKS) $fatal(1, "ownership port %0d stalled", port);
    end while (!xfer_req_ready[port]);
    tb_xfer_valid[port] <= 1'b0;
    @(posedge clk);
    if (!xfer_rsp_valid[port]) fail($sformatf("no ownership answer on port %0d", port));
    response = xfer_rsp[port];
    xfer_lock[port].put(1);
  endtask

  function automatic mg_buf_xfer_req_t transfer_req(int unsigned buf_id, mg_owner_e from_owner,
                                                    mg_owner_e to_owner);
    mg_buf_xfer_req_t request = '0;
    request.op = BUF_OP_TRANSFER;
    request.buf_id = mg_buf_id_t'(buf_id);
    request.from_owner = from_owner;
    request.to_owner = to_owner;
    return request;
  endfunction

  task automatic must_transfer(input int unsigned port, input int unsigned buf_id,
                               input mg_owner_e from_owner, input mg_owner_e to_owner);
    mg_buf_xfer_rsp_t response;
    xfer(port, transfer_req(buf_id, from_owner, to_owner), response);
    if (!response.ok)
      fail($sformatf("buf %0d transfer %0d -> %0d refused", buf_id, from_owner, to_owner));
  endtask

  task automatic host_access(input mg_buf_mem_req_t request, output mg_buf_mem_rsp_t response);
    longint unsigned start = cycle;
    host_lock.get(1);
    host_mem_valid <= 1'b1;
    host_mem_req   <= request;
    do begin
      @(posedge clk);
      if (cycle - start > STALL_CLOCKS) $fatal(1, "host memory port stalled");
    end while (!mem_req_ready[MEM_HOST]);
    host_mem_valid <= 1'b0;
    response = '0;
    if (!request.write) begin
      repeat (READ_LATENCY) @(posedge clk);
      if (!mem_rsp_valid[MEM_HOST]) fail("host read answer missing");
      response = mem_rsp[MEM_HOST];
    end
    host_lock.put(1);
  endtask

  // Read words back to back, answers four clocks after each is taken
  task automatic host_read_burst(input int unsigned buf_id, input int unsigned count,
                                 output word_q_t words, output int unsigned errors_seen);
    longint unsigned start = cycle;
    int unsigned     issued = 0;
    int unsigned     pending       [$];
    words.delete();
    errors_seen = 0;
    host_lock.get(1);
    while (words.size() < count) begin
      host_mem_valid <= issued < count;
      host_mem_req <= '{
          buf_id: mg_buf_id_t'(buf_id),
          addr: BUF_ADDR_W'(issued),
          write: 1'b0,
          wdata: '0
      };
      @(posedge clk);
      if (mem_rsp_valid[MEM_HOST]) begin
        words.push_back(mem_rsp[MEM_HOST].rdata);
        if (mem_rsp[MEM_HOST].ded) errors_seen++;
        if (pending.size() == 0 || pending.pop_front() + READ_LATENCY != cycle) begin
          fail("host read answer out of time");
        end
      end
      if (mem_req_valid[MEM_HOST] && mem_req_ready[MEM_HOST]) begin
        pending.push_back(cycle);
        issued++;
      end
      if (cycle - start > STALL_CLOCKS) $fatal(1, "host read burst stalled");
    end
    host_mem_valid <= 1'b0;
    host_lock.put(1);
  endtask

  task automatic host_write(input int unsigned buf_id, input int unsigned word,
                            input logic [63:0] data);
    mg_buf_mem_rsp_t response;
    host_access(
        '{buf_id: mg_buf_id_t'(buf_id), addr: BUF_ADDR_W'(word), write: 1'b1, wdata: data},
        response);
  endtask

  task automatic host_read(input int unsigned buf_id, input int unsigned word,
                           output mg_buf_mem_rsp_t response);
    host_access(
        '{buf_id: mg_buf_id_t'(buf_id), addr: BUF_ADDR_W'(word), write: 1'b0, wdata: '0},
        response);
  endtask

  // ---------------------------------------------------------------------------
  // Macros of each pair, found by writing through the host port
  // ---------------------------------------------------------------------------

  macro_handle pair_macro[BUF_PAIRS];

  task automatic map_macros();
    macro_handle      found    [$];
    mg_buf_xfer_rsp_t response;
    int unsigned      held     [$];
    find_macros(2048, 39, found);
    if (found.size() != 2 * BUF_PAIRS) $fatal(1, "found %0d frame store macros", found.size());
    for (int unsigned index = 0; index < NUM_BUFS; index++) begin
      mg_buf_xfer_req_t request = '0;
      request.op = BUF_OP_ALLOC;
      request.bclass = index < BUFS_SEQ ? CLASS_SEQ : index < BUFS_SEQ + BUFS_EXP ? CLASS_EXP : CLASS_RX;
      request.to_owner = OWN_HOST_FILL;
      xfer(XFER_HOST, request, response);
      if (!response.ok) $fatal(1, "allocation %0d refused while mapping macros", index);
      held.push_back(response.buf_id);
    end
    for (int unsigned pair = 0; pair < BUF_PAIRS; pair++) begin
      int unsigned addr = BUF_WORDS * (held[pair*BUFS_PER_PAIR] % BUFS_PER_PAIR) + 7;
      logic [63:0] previous[$];
      foreach (found[index]) previous.push_back(found[index].peek(addr));
      host_write(held[pair*BUFS_PER_PAIR], 7, {32'h0, 32'h1234_5600 | pair});
      clocks(12);
      foreach (found[index])
      if (found[index].peek(addr) != previous[index]) pair_macro[pair] = found[index];
      if (pair_macro[pair] == null) $fatal(1, "pair %0d not found", pair);
      host_write(held[pair*BUFS_PER_PAIR], 7, '0);
    end
    foreach (held[index]) must_transfer(XFER_HOST, held[index], OWN_HOST_FILL, OWN_FREE);
  endtask

  // ---------------------------------------------------------------------------
  // Code rate, control words and transmit backpressure
  // ---------------------------------------------------------------------------

  int unsigned     txb_stall_percent = 30;
  int unsigned     rate_change_clocks = 3000;
  int unsigned     control_gap = 400;
  bit              controls_on;
  cw_q_t           taken_words;
  int unsigned     plcw_taken;
  int unsigned     mac_taken;
  longint unsigned control_waiting_since;
  bit              control_waiting;
  int unsigned     control_priority_seen;

  function automatic logic [CW_W-1:0] random_mac_word();
    logic [CW_W-1:0] word = $urandom;
    word[31:28] = 4'($urandom_range(2, 8));
    return word;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      plcw_valid <= 1'b0;
      mac_cw_valid <= 1'b0;
      txb_ready <= 1'b0;
    end else begin
      // Record the words the transmit half takes
      if (plcw_valid && plcw_ready) begin
        taken_words.push_back(plcw);
        plcw_taken++;
      end
      if (mac_cw_valid && mac_cw_ready) begin
        taken_words.push_back(mac_cw);
        mac_taken++;
      end
      if ((plcw_valid && !plcw_ready) || (mac_cw_valid && !mac_cw_ready)) begin
        if (!control_waiting) control_waiting_since = cycle;
        control_waiting = 1'b1;
      end else begin
        control_waiting = 1'b0;
      end

      // Offer new words now and then, in bursts
      if (!plcw_valid || plcw_ready) begin
        plcw_valid <= controls_on && $urandom_range(control_gap) == 0;
        plcw <= plcw_word(4'($urandom), 8'($urandom), 8'($urandom), 1'($urandom), 8'($urandom));
      end
      if (!mac_cw_valid || mac_cw_ready) begin
        mac_cw_valid <= controls_on && (mac_cw_valid ? $urandom_range(
            3
        ) != 0 : $urandom_range(
            control_gap
        ) == 0);
        mac_cw <= random_mac_word();
      end

      txb_ready <= $urandom_range(99) >= txb_stall_percent;
      if ($urandom_range(rate_change_clocks) == 0) session.tx_code_rate <= mg_rate_e'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit: frames to send and their expected blocks
  // ---------------------------------------------------------------------------

  typedef enum int {
    TX_NORMAL,
    TX_DOUBLE_ERROR,
    TX_REFUSED
  } tx_kind_e;

  class tx_item;
    link_frame            frame;
    tx_kind_e             kind;
    int unsigned          buf_id;
    int unsigned          bad_word;
    logic          [63:0] repair;
    macro_handle          macro;
    mg_frame_req_t        request;
    link_block            expected      [$];
    int unsigned          blocks_seen;
    bit                   send_end_seen;
    bit                   done;
  endclass

  link_frame aborted_frames[$];
  tx_item tx_ready_queue[$];
  tx_item tx_in_flight[$];
  tx_item tx_finished[$];
  int unsigned tx_done_count;
  int unsigned tx_abort_count;
  int unsigned tx_refused_count;
  int unsigned tx_blocks;
  int unsigned tx_control_blocks;
  int unsigned boundaries;
  int unsigned queued_buffers;

  // Fill a buffer and queue the frame request
  task automatic prepare_tx(input link_frame frame, input tx_kind_e kind);
    tx_item           item = new();
    mg_buf_xfer_req_t request = '0;
    mg_buf_xfer_rsp_t response;
    word_q_t          words = frame.payload_words();
    longint unsigned  start = cycle;
    item.frame = frame;
    item.kind = kind;

    request.op = BUF_OP_ALLOC;
    request.bclass = frame.ftype == FRAME_EXP ? CLASS_EXP : CLASS_SEQ;
    request.to_owner = OWN_HOST_FILL;
    request.set_len = 1'b1;
    request.len = mg_len_t'(frame.len);
    forever begin
      xfer(XFER_HOST, request, response);
      if (response.ok) break;
      clocks(200);
      if (cycle - start > STALL_CLOCKS) $fatal(1, "no transmit buffer for %s", frame.describe());
    end
    item.buf_id = response.buf_id;
    queued_buffers++;

    // Word 0 and the bytes after the payload hold junk that must never be sent
    host_write(item.buf_id, 0, {$urandom, $urandom});
    foreach (words[index]) begin
      logic [63:0] word = words[index];
      if (index == words.size() - 1 && frame.len % 8 != 0) begin
        for (int unsigned lane = frame.len % 8; lane < 8; lane++) word[8*lane+:8] = 8'($urandom);
      end
      host_write(item.buf_id, index + 1, word);
    end
    must_transfer(XFER_HOST, item.buf_id, OWN_HOST_FILL,
                  frame.ftype == FRAME_EXP ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE);

    // A double error in one payload word, or a buffer being fetched again
    if (kind == TX_DOUBLE_ERROR) begin
      int unsigned addr;
      item.bad_word = 1 + $urandom_range(words.size() - 1);
      item.macro = pair_macro[item.buf_id/BUFS_PER_PAIR];
      addr = BUF_WORDS * (item.buf_id % BUFS_PER_PAIR) + item.bad_word;
      clocks(12);
      item.repair = item.macro.peek(addr);
      item.macro.flip(addr, 3);
      item.macro.flip(addr, 29);
    end else if (kind == TX_REFUSED) begin
      must_transfer(XFER_ARQ, item.buf_id, OWN_SEQ_QUEUE, OWN_HELD);
      must_transfer(XFER_HOST, item.buf_id, OWN_HELD, OWN_REFETCH);
    end

    item.request = '{
        buf_id: mg_buf_id_t'(item.buf_id),
        ftype: frame.ftype,
        seq: frame.seq,
        session: frame.session,
        len: mg_len_t'(frame.len)
    };
    frame.to_blocks(RATE_UNCODED, item.expected);
    tx_ready_queue.push_back(item);
  endtask

  // Release a buffer once its frame is done
  task automatic release_tx(input tx_item item);
    if (item.kind == TX_DOUBLE_ERROR) begin
      item.macro.poke(BUF_WORDS * (item.buf_id % BUFS_PER_PAIR) + item.bad_word, item.repair);
    end
    if (item.kind == TX_REFUSED) begin
      must_transfer(XFER_HOST, item.buf_id, OWN_REFETCH, OWN_HELD);
      must_transfer(XFER_ARQ, item.buf_id, OWN_HELD, OWN_FREE);
    end else begin
      must_transfer(XFER_ARQ, item.buf_id,
                    item.frame.ftype == FRAME_EXP ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE, OWN_FREE);
    end
    queued_buffers--;
  endtask

  // Frame requests, one at a time as the unit takes them
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_req_valid <= 1'b0;
    end else begin
      if (frame_req_valid && frame_req_ready) begin
        automatic tx_item item = tx_ready_queue.pop_front();
        tx_in_flight.push_back(item);
      end
      frame_req_valid <= tx_ready_queue.size() > 0;
      if (tx_ready_queue.size() > 0) frame_req <= tx_ready_queue[0].request;
    end
  end

  // Ownership requests of the unit, to order send begin, send end and done
  always @(posedge clk) begin
    if (rst_n && xfer_req_valid[XFER_CS] && xfer_req_ready[XFER_CS]
        && xfer_req[XFER_CS].op == BUF_OP_SEND_END) begin
      automatic bit matched = 1'b0;
      foreach (tx_in_flight[index]) begin
        if (tx_in_flight[index].buf_id == xfer_req[XFER_CS].buf_id) begin
          tx_in_flight[index].send_end_seen = 1'b1;
          matched = 1'b1;
        end
      end
      if (!matched)
        fail($sformatf("send end for buf %0d, which no frame uses", xfer_req[XFER_CS].buf_id));
    end
  end

  // Frame done answers
  always @(posedge clk) begin
    if (rst_n && frame_done_valid) begin
      if (tx_in_flight.size() == 0) begin
        fail("frame done with no frame requested");
      end else begin
        automatic tx_item item = tx_in_flight.pop_front();
        automatic bit     want_abort = item.kind != TX_NORMAL;
        if (frame_done.buf_id != item.buf_id || frame_done.aborted != want_abort) begin
          fail($sformatf(
               "%s done on buf %0d aborted %0b, expected buf %0d aborted %0b",
               item.frame.describe(),
               frame_done.buf_id,
               frame_done.aborted,
               item.buf_id,
               want_abort
               ));
        end
        if (item.kind == TX_REFUSED) begin
          tx_refused_count++;
          if (item.blocks_seen != 0)
            fail($sformatf("refused %s put blocks on air", item.frame.describe()));
        end else if (!item.send_end_seen) begin
          fail($sformatf("%s done before its send end", item.frame.describe()));
        end
        if (item.kind == TX_NORMAL && item.blocks_seen != item.expected.size()) begin
          fail($sformatf(
               "%s done after %0d of %0d blocks",
               item.frame.describe(),
               item.blocks_seen,
               item.expected.size()
               ));
        end
        if (frame_done.aborted) begin
          tx_abort_count++;
          aborted_frames.push_back(item.frame);
        end else tx_done_count++;
        item.done = 1'b1;
        tx_finished.push_back(item);
      end
    end
    if (rst_n && frame_boundary) boundaries++;
  end

  // Requests of the framing unit hold until taken
  logic             xfer_waiting;
  mg_buf_xfer_req_t xfer_held;
  logic             txm_waiting;
  mg_buf_mem_req_t  txm_held;
  logic             rxm_waiting;
  mg_buf_mem_req_t  rxm_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_waiting = 1'b0;
      txm_waiting  = 1'b0;
      rxm_waiting  = 1'b0;
    end else begin
      if (xfer_waiting && (!xfer_req_valid[XFER_CS] || xfer_req[XFER_CS] != xfer_held)) begin
        fail($sformatf(
             "ownership request changed before it was taken: %s, now valid %0b %s",
             describe_request(
                 xfer_held
             ),
             xfer_req_valid[XFER_CS],
             describe_request(
                 xfer_req[XFER_CS]
             )
             ));
      end
      if (txm_waiting && (!mem_req_valid[MEM_CS_TX] || mem_req[MEM_CS_TX] != txm_held)) begin
        fail("transmit read request changed before it was taken");
      end
      if (rxm_waiting && (!mem_req_valid[MEM_CS_RX] || mem_req[MEM_CS_RX] != rxm_held)) begin
        fail("receive write request changed before it was taken");
      end
      xfer_waiting = xfer_req_valid[XFER_CS] && !xfer_req_ready[XFER_CS];
      xfer_held = xfer_req[XFER_CS];
      txm_waiting = mem_req_valid[MEM_CS_TX] && !mem_req_ready[MEM_CS_TX];
      txm_held = mem_req[MEM_CS_TX];
      rxm_waiting = mem_req_valid[MEM_CS_RX] && !mem_req_ready[MEM_CS_RX];
      rxm_held = mem_req[MEM_CS_RX];
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit: blocks on air
  // ---------------------------------------------------------------------------

  link_block       air_block;
  mg_rate_e        air_rate;
  longint unsigned last_block_end;
  bit              last_block_control;
  longint unsigned last_request_taken;
  bit              txb_waiting;
  mg_tx_beat_t     txb_held;
  bit              loopback;
  int unsigned     channel_errors_percent;
  tx_item          air_frame;
  int unsigned     zero_tail_blocks;

  // Blocks looped back to the receiver, with the channel's damage
  link_block       rx_source              [$];
  cs_rx_model      rx_model = new();
  bit              rx_buffer_free = 1'b1;

  function automatic void to_receiver(link_block block);
    link_block sent = block.copy();
    if ($urandom_range(99) < channel_errors_percent) begin
      case ($urandom_range(
          3
      ))
        0: return;
        1: sent.uncorrectable = 1'b1;
        2: sent.beats[$urandom_range(sent.beats.size()-1)] ^= 64'd1 << $urandom_range(63);
        default: sent.mem_error = 1'b1;
      endcase
    end
    rx_model.take(sent, rx_buffer_free);
    rx_source.push_back(sent);
  endfunction

  // Compare a frame block with the one the model expects
  function automatic void check_frame_block(link_block block);
    link_block want;
    if (air_frame == null || air_frame.done || air_frame.blocks_seen >= air_frame.expected.size()) begin
      air_frame = null;
      foreach (tx_in_flight[index]) begin
        if (air_frame == null && tx_in_flight[index].blocks_seen == 0
            && tx_in_flight[index].kind != TX_REFUSED) begin
          air_frame = tx_in_flight[index];
        end
      end
      if (block.hdr.btype != BLK_FRAME_START || air_frame == null) begin
        fail($sformatf("%s block with no frame to send", block.describe()));
        return;
      end
    end else if (block.hdr.btype == BLK_FRAME_START) begin
      fail($sformatf(
           "frame start while %s has %0d of %0d blocks on air",
           air_frame.frame.describe(),
           air_frame.blocks_seen,
           air_frame.expected.size()
           ));
      return;
    end
    want = air_frame.expected[air_frame.blocks_seen];
    if (air_frame.kind == TX_REFUSED) begin
      fail($sformatf("refused %s sent a block", air_frame.frame.describe()));
    end else if (air_frame.kind == TX_DOUBLE_ERROR) begin
      // Before the bad word the block is exact, then it may turn to zeros, never back
      int unsigned first_word = 16 * air_frame.blocks_seen;
      bit          zeros = 1'b0;
      if (block.hdr.btype != want.hdr.btype || block.hdr.size != want.hdr.size) begin
        fail($sformatf(
             "%s block %0d is %s, expected %s",
             air_frame.frame.describe(),
             air_frame.blocks_seen,
             block.describe(),
             want.describe()
             ));
      end
      foreach (block.beats[index]) begin
        if (!zeros && block.beats[index] != want.beats[index]) zeros = 1'b1;
        if (zeros && block.beats[index] != '0) begin
          fail($sformatf(
               "%s block %0d word %0d neither sent nor zero after the abort",
               air_frame.frame.describe(),
               air_frame.blocks_seen,
               index
               ));
          break;
        end
        if (!zeros && first_word + index >= air_frame.bad_word) begin
          fail($sformatf("%s sent the word with a double error", air_frame.frame.describe()));
          break;
        end
      end
      if (zeros) zero_tail_blocks++;
      if (first_word > air_frame.bad_word) begin
        fail($sformatf("%s sent a block after its double error", air_frame.frame.describe()));
      end
    end else if (block.hdr.btype != want.hdr.btype || block.hdr.size != want.hdr.size
                 || block.beats != want.beats) begin
      fail($sformatf(
           "%s block %0d is %s, expected %s",
           air_frame.frame.describe(),
           air_frame.blocks_seen,
           block.describe(),
           want.describe()
           ));
    end
    air_frame.blocks_seen++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      air_block   = null;
      txb_waiting = 1'b0;
    end else begin
      // Valid and data hold until taken
      if (txb_waiting && (!txb_valid || txb != txb_held))
        fail("transmit beat changed before it was taken");
      txb_waiting = txb_valid && !txb_ready;
      txb_held = txb;

      // The rate of a block is the rate when its first beat is offered
      if (txb_valid && air_block == null) begin
        air_block = new(txb.hdr.btype, txb.hdr.size, txb.hdr.rate);
        air_rate  = session.tx_code_rate;
        if (txb.hdr.btype == BLK_CONTROL && air_frame != null && !air_frame.done
            && air_frame.blocks_seen > 0 && air_frame.blocks_seen < air_frame.expected.size()) begin
          control_priority_seen++;
        end
        // A frame block goes ahead of waiting words only right after a control block
        if (txb.hdr.btype inside {BLK_FRAME_START, BLK_FRAME_CONT} && control_waiting
            && !last_block_control) begin
          automatic longint unsigned boundary = last_block_end;
          if (txb.hdr.btype == BLK_FRAME_START && last_request_taken > boundary) begin
            boundary = last_request_taken;
          end
          if (control_waiting_since + 2 <= boundary) begin
            fail("a frame block went ahead of a control word waiting at the block boundary");
          end
        end
      end
      if (frame_req_valid && frame_req_ready) last_request_taken = cycle;

      if (txb_valid && txb_ready) begin
        if (txb.hdr != air_block.hdr) begin
          fail($sformatf(
               "block header changed from %02h to %02h at beat %0d of a %s block",
               air_block.hdr,
               txb.hdr,
               air_block.beats.size(),
               type_name(
                   air_block.hdr.btype
               )
               ));
        end
        air_block.beats.push_back(txb.data);
        if (air_block.beats.size() > size_words(air_block.hdr.size)) begin
          fail($sformatf("%s block longer than its size", air_block.describe()));
        end
        if (txb.last) begin
          automatic link_block block = air_block;
          air_block = null;
          last_block_end = cycle;
          last_block_control = block.hdr.btype == BLK_CONTROL;
          tx_blocks++;
          if (block.beats.size() != size_words(block.hdr.size)) begin
            fail($sformatf("%s block has %0d beats", block.describe(), block.beats.size()));
          end
          if (block.hdr.rate != air_rate) begin
            fail($sformatf(
                 "%s block sent at rate %0d, the rate was %0d when it was offered",
                 type_name(
                     block.hdr.btype
                 ),
                 block.hdr.rate,
                 air_rate
                 ));
          end
          case (block.hdr.btype)
            BLK_CONTROL: begin
              cw_q_t words;
              tx_control_blocks++;
              if (!parse_control(block, words)) fail("control block with a bad CRC");
              if (words.size() == 0) fail("control block without a word");
              foreach (words[index]) begin
                if (taken_words.size() == 0 || words[index] != taken_words[0]) begin
                  fail($sformatf(
                       "control word %08h, expected %08h",
                       words[index],
                       taken_words.size() ? taken_words[0] : 0
                       ));
                end
                if (index > 0 && is_plcw(words[index]))
                  fail($sformatf("PLCW at word %0d of a control block", index));
                if (taken_words.size()) void'(taken_words.pop_front());
              end
            end
            BLK_IDLE: fail("the transmit half sent an idle block");
            default:  check_frame_block(block);
          endcase
          if (loopback) to_receiver(block);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receive: decoded blocks in
  // ---------------------------------------------------------------------------

  int unsigned  rx_ready_percent = 50;
  mg_rx_frame_t rx_taken              [        $];
  int unsigned  rx_frames;
  int unsigned  rx_words;
  int unsigned  rx_in_work;
  bit           rx_waiting;
  mg_rx_frame_t rx_held;
  int unsigned  rx_events             [RX_EVENTS];
  int unsigned  blocks_while_waiting;

  int unsigned  dec_gap_percent = 20;
  int unsigned  dec_beat;
  int unsigned  rx_blocks_fed;
  mg_dec_info_t dec_info;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
      dec_beat = 0;
    end else begin
      if (dec_valid && dec_ready) begin
        dec_beat++;
        if (dec_beat == rx_source[0].beats.size()) begin
          void'(rx_source.pop_front());
          dec_beat = 0;
          rx_blocks_fed++;
        end
      end
      if (rx_source.size() > 0 && (dec_valid && !dec_ready || ($urandom_range(
              99
          ) >= dec_gap_percent && !(dec_beat == 0 && rx_source[0].hdr.btype == BLK_FRAME_START &&
                                    rx_taken.size() + rx_in_work + 3 > BUFS_RX)))) begin
        automatic link_block    block = rx_source[0];
        automatic mg_dec_beat_t beat = '0;
        if (dec_beat == 0 && !(dec_valid && !dec_ready)) begin
          dec_info.hdr = block.hdr;
          dec_info.esn0 = 8'($urandom);
          dec_info.uncorrectable = block.uncorrectable;
          dec_info.mem_error = block.mem_error;
          dec_info.iterations = 5'($urandom_range(30));
        end
        beat.info = dec_info;
        beat.data = block.beats[dec_beat];
        beat.last = dec_beat == block.beats.size() - 1;
        dec_valid <= 1'b1;
        dec <= beat;
      end else begin
        dec_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receive: frames and control words out
  // ---------------------------------------------------------------------------


  always @(posedge clk) begin
    if (!rst_n) begin
      rx_frame_ready <= 1'b0;
      rx_waiting = 1'b0;
    end else begin
      if (rx_waiting && (!rx_frame_valid || rx_frame != rx_held)) begin
        fail("received frame changed before it was taken");
      end
      rx_waiting = rx_frame_valid && !rx_frame_ready;
      rx_held = rx_frame;
      if (rx_frame_valid && dec_valid && dec_ready && dec_beat == 0) blocks_while_waiting++;
      if (rx_frame_valid && rx_frame_ready) begin
        rx_taken.push_back(rx_frame);
        rx_in_work++;
      end
      rx_frame_ready <= $urandom_range(99) < rx_ready_percent;

      if (rx_cw_valid) begin
        if (rx_model.words.size() == 0) begin
          fail($sformatf("control word %08h out, none expected", rx_cw));
        end else begin
          automatic logic [CW_W-1:0] want = rx_model.words.pop_front();
          if (rx_cw != want) fail($sformatf("control word %08h out, expected %08h", rx_cw, want));
        end
        rx_words++;
      end

      if (cs_evt.rx_frame_ok) rx_events[RX_FRAME_OK]++;
      if (cs_evt.rx_crc_error) rx_events[RX_CRC_ERROR]++;
      if (cs_evt.rx_len_error) rx_events[RX_LEN_ERROR]++;
      if (cs_evt.rx_partial_drop) rx_events[RX_PARTIAL_DROP]++;
      if (cs_evt.rx_addr_mismatch) rx_events[RX_ADDR_MISMATCH]++;
      if (cs_evt.rx_no_buffer) rx_events[RX_NO_BUFFER]++;
      if (cs_evt.rx_ctrl_ok) rx_events[RX_CTRL_OK]++;
      if (cs_evt.rx_ctrl_bad) rx_events[RX_CTRL_BAD]++;
    end
  end

  // Check each taken frame against the model, read it back and free it
  task automatic rx_worker();
    forever begin
      mg_rx_frame_t got;
      link_frame    want;
      word_q_t      words;
      wait (rx_taken.size() > 0);
      got = rx_taken.pop_front();
      rx_frames++;
      if (rx_model.frames.size() == 0) begin
        fail($sformatf("frame seq %0d len %0d delivered, none expected", got.seq, got.len));
      end else begin
        want = rx_model.frames.pop_front();
        if (got.ftype != want.ftype || got.seq != want.seq || got.session != want.session
            || got.len != want.len || got.link_addr != want.addr) begin
          fail($sformatf(
               "delivered seq %0d session %0d len %0d addr %04h, expected %s",
               got.seq,
               got.session,
               got.len,
               got.link_addr,
               want.describe()
               ));
        end
        foreach (aborted_frames[index]) begin
          if (want.same(aborted_frames[index]))
            fail($sformatf("aborted %s was delivered", want.describe()));
        end
        words = want.stored_words();
        begin
          word_q_t     stored;
          int unsigned double_errors;
          host_read_burst(got.buf_id, words.size(), stored, double_errors);
          if (double_errors != 0) fail($sformatf("buf %0d read with a double error", got.buf_id));
          foreach (words[index]) begin
            if (stored[index] != words[index]) begin
              fail($sformatf(
                   "%s word %0d in buf %0d is %016h, expected %016h",
                   want.describe(),
                   index,
                   got.buf_id,
                   stored[index],
                   words[index]
                   ));
              break;
            end
          end
        end
      end
      if ($urandom_range(1)) begin
        must_transfer(XFER_ARQ, got.buf_id, OWN_RX_ASSEMBLY, OWN_RX_DELIVERY);
        clocks($urandom_range(50));
        must_transfer(XFER_HOST, got.buf_id, OWN_RX_DELIVERY, OWN_FREE);
      end else begin
        must_transfer(XFER_ARQ, got.buf_id, OWN_RX_ASSEMBLY, OWN_FREE);
      end
      rx_in_work--;
    end
  endtask

  // Wait until no port of the unit has moved for a while
  longint unsigned last_activity;

  always @(posedge clk) begin
    if ((dec_valid && dec_ready) || (txb_valid && txb_ready) || rx_cw_valid || rx_frame_valid
        || frame_req_valid || cs_evt != '0) begin
      last_activity = cycle;
    end
  end

  task automatic rx_drain(string phase);
    longint unsigned start = cycle;
    while (rx_source.size() != 0 || rx_taken.size() != 0 || rx_in_work != 0
           || cycle - last_activity < 200) begin
      @(posedge clk);
      if (cycle - start > STALL_CLOCKS) $fatal(1, "%s: receive side never drained", phase);
    end
    if (rx_model.frames.size() != 0 || rx_model.words.size() != 0) begin
      fail($sformatf(
           "%s: %0d frames and %0d control words never came out, first %s",
           phase,
           rx_model.frames.size(),
           rx_model.words.size(),
           rx_model.frames.size() ? rx_model.frames[0].describe() : "-"
           ));
      rx_model.frames.delete();
      rx_model.words.delete();
    end
    for (int index = 0; index < RX_EVENTS; index++) begin
      if (rx_events[index] != rx_model.counts[index]) begin
        fail($sformatf(
             "%s: %0d %s events, expected %0d",
             phase,
             rx_events[index],
             rx_event_name(
                 rx_event_e'(index)
             ),
             rx_model.counts[index]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frame traffic
  // ---------------------------------------------------------------------------

  int unsigned next_seq;

  function automatic link_frame new_frame(int unsigned len);
    link_frame frame = new();
    frame.session = 4'($urandom);
    frame.ftype = $urandom_range(3) == 0 ? FRAME_EXP : FRAME_SEQ;
    frame.seq = 8'(next_seq++);
    frame.addr = peer_addr;
    frame.fill_random(len);
    return frame;
  endfunction

  function automatic int unsigned random_len();
    int unsigned edges[] = '{0, 1, 7, 8, 52, 53, 84, 85, 116, 117, 244, 245, 2036, 2039, 2040};
    case ($urandom_range(
        4
    ))
      0: return edges[$urandom_range(edges.size()-1)];
      1: return $urandom_range(PAYLOAD_BYTES_MAX);
      default: return $urandom_range(400);
    endcase
  endfunction

  // Send frames, a few buffers ahead, and release each one when it is done
  task automatic send_frames(input int unsigned count, input int unsigned double_percent,
                             input int unsigned refused_percent);
    int unsigned     prepared = 0;
    longint unsigned start = cycle;
    fork
      while (prepared < count) begin
        tx_kind_e kind = TX_NORMAL;
        int unsigned draw = $urandom_range(99);
        if (draw < double_percent) kind = TX_DOUBLE_ERROR;
        else if (draw < double_percent + refused_percent) kind = TX_REFUSED;
        while (queued_buffers >= 6) clocks(10);
        begin
          link_frame frame = new_frame(random_len());
          if (kind != TX_NORMAL) frame.ftype = FRAME_SEQ;
          if (kind == TX_DOUBLE_ERROR && frame.len < 8) frame.fill_random(8 + $urandom_range(600));
          prepare_tx(frame, kind);
        end
        prepared++;
      end
      while (prepared < count || tx_ready_queue.size() > 0 || tx_in_flight.size() > 0
             || tx_finished.size() > 0) begin
        if (tx_finished.size() > 0) release_tx(tx_finished.pop_front());
        else clocks(1);
        if (cycle - start > 40 * STALL_CLOCKS) $fatal(1, "transmit frames never finished");
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Receive streams built from the model
  // ---------------------------------------------------------------------------

  task automatic feed(link_block block);
    rx_model.take(block, rx_buffer_free);
    rx_source.push_back(block);
  endtask

  task automatic feed_frame(link_frame frame, input mg_rate_e rate);
    link_block blocks[$];
    frame.to_blocks(rate, blocks);
    foreach (blocks[index]) feed(blocks[index]);
  endtask

  task automatic feed_control(int unsigned count, bit bad_crc, bit uncorrectable);
    cw_q_t     words;
    link_block block;
    repeat (count)
      words.push_back($urandom_range(3) == 0 ? plcw_word(
                      4'($urandom), 8'($urandom), 8'($urandom), 1'($urandom), 8'($urandom)
                      ) : random_mac_word());
    block = control_block(words, mg_rate_e'($urandom));
    if (bad_crc) block.beats[$urandom_range(7)] ^= 64'd1 << $urandom_range(63);
    block.uncorrectable = uncorrectable;
    feed(block);
  endtask

  // Frames damaged in every way the receive rules name
  task automatic feed_damaged(int unsigned case_index);
    link_frame frame = new_frame(random_len());
    link_block blocks[$];
    frame.addr = LOCAL_ADDR;
    case (case_index)
      // Uncorrectable or memory error in one block of a frame
      0, 1: begin
        frame.fill_random(200 + $urandom_range(1500));
        frame.to_blocks(RATE_1_2, blocks);
        if (case_index == 0) blocks[$urandom_range(blocks.size()-1)].uncorrectable = 1'b1;
        else blocks[$urandom_range(blocks.size()-1)].mem_error = 1'b1;
      end
      // A lost block
      2: begin
        frame.fill_random(200 + $urandom_range(1800));
        frame.to_blocks(RATE_2_3, blocks);
        blocks.delete(1 + $urandom_range(blocks.size() - 2));
      end
      // A continuation of the wrong size
      3: begin
        frame.fill_random(130 + $urandom_range(1800));
        frame.to_blocks(RATE_4_5, blocks);
        begin
          int unsigned  index = 1 + $urandom_range(blocks.size() - 2);
          mg_blk_size_e size = blocks[index].hdr.size;
          mg_blk_size_e other = mg_blk_size_e'((size + 1 + $urandom_range(1)) % 3);
          blocks[index].hdr.size = other;
          while (blocks[index].beats.size() < size_words(
              other
          ))
          blocks[index].beats.push_back($urandom);
          while (blocks[index].beats.size() > size_words(
              other
          ))
          void'(blocks[index].beats.pop_back());
        end
      end
      // A bit error the decoder missed
      4: begin
        frame.to_blocks(RATE_1_2, blocks);
        begin
          int unsigned index = $urandom_range(blocks.size() - 1);
          int unsigned word = index == 0 ? 1 + $urandom_range(
              blocks[0].beats.size() - 2
          ) : $urandom_range(
              blocks[index].beats.size() - 1
          );
          blocks[index].beats[word] ^= 64'd1 << $urandom_range(63);
        end
      end
      // Another modem's frame
      5: begin
        frame.addr = OTHER_ADDR;
        frame.to_blocks(RATE_1_2, blocks);
      end
      // A length over the maximum, or a first block of the wrong size
      6: begin
        frame.fill_random($urandom_range(40));
        frame.to_blocks(RATE_1_2, blocks);
        if ($urandom_range(1)) begin
          blocks[0].beats[0][26:16] = 11'(PAYLOAD_BYTES_MAX + 1 + $urandom_range(6));
        end else begin
          blocks[0].hdr.size = SIZE_1024;
          while (blocks[0].beats.size() < 16) blocks[0].beats.push_back('0);
        end
      end
      // Cut short by the next frame's start
      7: begin
        frame.fill_random(300 + $urandom_range(1500));
        frame.to_blocks(RATE_1_2, blocks);
        while (blocks.size() > 1 && $urandom_range(2) != 0) void'(blocks.pop_back());
        if (blocks.size() == frame.len / 128 + 1) void'(blocks.pop_back());
      end
      // Stray continuation blocks
      default: begin
        frame.fill_random(300 + $urandom_range(1500));
        frame.to_blocks(RATE_1_2, blocks);
        void'(blocks.pop_front());
      end
    endcase
    foreach (blocks[index]) begin
      feed(blocks[index]);
      if ($urandom_range(5) == 0)
        feed_control(1 + $urandom_range(14), $urandom_range(4) == 0, 1'b0);
      if ($urandom_range(9) == 0) begin
        link_block idle = new(BLK_IDLE, SIZE_512, RATE_UNCODED);
        repeat (8) idle.beats.push_back($urandom);
        feed(idle);
      end
    end
  endtask

  task automatic receive_stream(int unsigned count);
    for (int unsigned item = 0; item < count; item++) begin
      case ($urandom_range(
          11
      ))
        0, 1, 2: feed_frame(new_frame(random_len()), mg_rate_e'($urandom));
        3: feed_control(1 + $urandom_range(14), $urandom_range(2) == 0, $urandom_range(3) == 0);
        default: feed_damaged($urandom_range(8));
      endcase
      while (rx_source.size() > 40) clocks(50);
    end
    // A last good frame closes anything left open
    feed_frame(new_frame(16), RATE_1_2);
  endtask

  // Hold every receive buffer, so frame starts find none
  task automatic no_buffer_phase();
    int unsigned      held         [$];
    mg_buf_xfer_rsp_t response;
    mg_buf_xfer_req_t request = '0;
    request.op = BUF_OP_ALLOC;
    request.bclass = CLASS_RX;
    request.to_owner = OWN_RX_DELIVERY;
    forever begin
      xfer(XFER_ARQ, request, response);
      if (!response.ok) break;
      held.push_back(response.buf_id);
    end
    if (held.size() != BUFS_RX)
      fail($sformatf("%0d receive buffers free at rest, expected %0d", held.size(), BUFS_RX));
    rx_buffer_free = 1'b0;
    repeat (6) begin
      feed_frame(new_frame(random_len()), RATE_1_2);
      feed_control(3, 1'b0, 1'b0);
    end
    rx_drain("no receive buffer");
    rx_buffer_free = 1'b1;
    foreach (held[index]) must_transfer(XFER_ARQ, held[index], OWN_RX_DELIVERY, OWN_FREE);
    feed_frame(new_frame(100), RATE_1_2);
    rx_drain("receive buffers back");
    $display("tb_mg_cs: %0d frame starts found no receive buffer", rx_model.counts[RX_NO_BUFFER]);
  endtask

  // All buffers must be free at the end
  task automatic check_no_leak();
    mg_buf_xfer_rsp_t response;
    int unsigned      held     [$];
    for (int unsigned index = 0; index < NUM_BUFS; index++) begin
      mg_buf_xfer_req_t request = '0;
      request.op = BUF_OP_ALLOC;
      request.bclass = index < BUFS_SEQ ? CLASS_SEQ : index < BUFS_SEQ + BUFS_EXP ? CLASS_EXP : CLASS_RX;
      request.to_owner = OWN_HOST_FILL;
      xfer(XFER_HOST, request, response);
      if (!response.ok) begin
        fail($sformatf("only %0d buffers free at the end", index));
        break;
      end
      held.push_back(response.buf_id);
    end
    foreach (held[index]) must_transfer(XFER_HOST, held[index], OWN_HOST_FILL, OWN_FREE);
  endtask

  // Count events of the transmit half
  int unsigned evt_tx_done;
  int unsigned evt_tx_abort;
  int unsigned evt_tx_ctrl;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cs_evt.tx_frame_done) evt_tx_done++;
      if (cs_evt.tx_frame_abort) evt_tx_abort++;
      if (cs_evt.tx_ctrl_blk) evt_tx_ctrl++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  int unsigned scale = 1;

  initial begin
    string vectors;
    int unsigned crc_mismatches;
    void'($value$plusargs("scale=%d", scale));

    foreach (tb_xfer_valid[port]) begin
      tb_xfer_valid[port] = 1'b0;
      tb_xfer_req[port]   = '0;
    end
    host_mem_valid = 1'b0;
    host_mem_req = '0;
    session = '0;
    session.active = 1'b1;
    session.tx_turn = 1'b1;
    session.tx_code_rate = RATE_1_2;
    peer_addr = LOCAL_ADDR;

    // Check the CRC against zlib first
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "missing +vectors=DIR");
    crc_mismatches = check_crc_vectors({vectors, "/crc_vectors.txt"});
    if (crc_mismatches != 0)
      $fatal(1, "model CRC disagrees with zlib on %0d vectors", crc_mismatches);
    $display("tb_mg_cs: model CRC-32 matches zlib");

    rx_model.local_addr = LOCAL_ADDR;
    #10ps rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (buf_init_done);
    @(posedge clk);
    map_macros();
    fork
      rx_worker();
    join_none

    // Clean loopback with control words and backpressure everywhere
    loopback = 1'b1;
    controls_on = 1'b1;
    send_frames(60 * scale, 0, 0);
    rx_drain("clean loopback");
    $display(
        "tb_mg_cs: clean loopback: %0d frames sent, %0d received, %0d control blocks, %0d words taken",
        tx_done_count, rx_frames, tx_control_blocks, plcw_taken + mac_taken);

    // Loopback through a channel that loses and damages blocks
    control_gap = 2000;
    channel_errors_percent = 12;
    txb_stall_percent = 60;
    dec_gap_percent = 50;
    rx_ready_percent = 10;
    send_frames(80 * scale, 0, 0);
    rx_drain("damaging channel");
    channel_errors_percent = 0;
    $display(
        "tb_mg_cs: damaging channel: %0d frames received, %0d CRC errors, %0d partial drops, %0d length errors",
        rx_frames, rx_events[RX_CRC_ERROR], rx_events[RX_PARTIAL_DROP], rx_events[RX_LEN_ERROR]);

    // Double errors in frames being sent, and buffers being fetched again
    txb_stall_percent = 30;
    rx_ready_percent  = 50;
    send_frames(40 * scale, 30, 15);
    rx_drain("transmit aborts");
    $display(
        "tb_mg_cs: transmit aborts: %0d aborted (%0d refused at send begin, %0d cut to zeros), none delivered",
        tx_abort_count, tx_refused_count, zero_tail_blocks);
    if (tx_abort_count == tx_refused_count) fail("no frame was aborted by a double error");
    $display("tb_mg_cs: %0d control blocks went between two blocks of a frame",
             control_priority_seen);
    if (control_priority_seen == 0) fail("no control word waited at a boundary inside a frame");
    loopback = 1'b0;

    // Receive streams with every kind of damage
    controls_on = 1'b0;
    dec_gap_percent = 30;
    receive_stream(250 * scale);
    rx_drain("damaged receive stream");
    no_buffer_phase();
    $display(
        "tb_mg_cs: receive events: ok %0d, CRC %0d, length %0d, partial %0d, address %0d, no buffer %0d, control ok %0d, control bad %0d",
        rx_events[RX_FRAME_OK], rx_events[RX_CRC_ERROR], rx_events[RX_LEN_ERROR],
        rx_events[RX_PARTIAL_DROP], rx_events[RX_ADDR_MISMATCH], rx_events[RX_NO_BUFFER],
        rx_events[RX_CTRL_OK], rx_events[RX_CTRL_BAD]);
    for (int index = 0; index < RX_EVENTS; index++) begin
      if (rx_events[index] == 0)
        fail($sformatf("no %s event was reached", rx_event_name(rx_event_e'(index))));
    end

    // Totals of the transmit half
    clocks(200);
    if (taken_words.size() != 0)
      fail($sformatf("%0d control words taken but never sent", taken_words.size()));
    if (boundaries != tx_done_count + tx_abort_count) begin
      fail($sformatf(
           "%0d frame boundaries for %0d frames", boundaries, tx_done_count + tx_abort_count));
    end
    if (blocks_while_waiting != 0) begin
      fail($sformatf("%0d blocks taken while a frame waited to be taken", blocks_while_waiting));
    end
    if (evt_tx_done != tx_done_count || evt_tx_ctrl != tx_control_blocks
        || evt_tx_abort < tx_abort_count - tx_refused_count || evt_tx_abort > tx_abort_count) begin
      fail($sformatf(
           "transmit events done %0d abort %0d control %0d, expected %0d, %0d to %0d, %0d",
           evt_tx_done,
           evt_tx_abort,
           evt_tx_ctrl,
           tx_done_count,
           tx_abort_count - tx_refused_count,
           tx_abort_count,
           tx_control_blocks
           ));
    end
    check_no_leak();

    if (errors == 0) begin
      $display("tb_mg_cs: %0d blocks sent, %0d frames and %0d control words received", tx_blocks,
               rx_frames, rx_words);
      $display("TEST PASSED");
    end else begin
      $display("FATAL: tb_mg_cs: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #1ps;
    wait (cycle > WATCHDOG_CLOCKS * scale);
    $fatal(1, "watchdog: %0d clocks", WATCHDOG_CLOCKS * scale);
  end

  // Cover points, counted and printed at the end for the coverage report,
  // because this test runs only under the main simulator, which writes no
  // coverage file
  int unsigned cover_max_received;
  int unsigned cover_max_sent;
  int unsigned cover_crc_error;
  int unsigned cover_control_bad;
  int unsigned cover_no_buffer;
  int unsigned cover_aborted;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_frame_valid && rx_frame_ready && rx_frame.len == PAYLOAD_BYTES_MAX) cover_max_received++;
      if (frame_req_valid && frame_req_ready && frame_req.len == PAYLOAD_BYTES_MAX) cover_max_sent++;
      if (cs_evt.rx_crc_error) cover_crc_error++;
      if (cs_evt.rx_ctrl_bad) cover_control_bad++;
      if (cs_evt.rx_no_buffer) cover_no_buffer++;
      if (cs_evt.tx_frame_abort) cover_aborted++;
    end
  end

  final begin
    $display("cover point tb_mg_cs.max_frame_received %0.1f", cover_max_received != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_cs.max_frame_sent %0.1f", cover_max_sent != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_cs.crc_error_dropped %0.1f", cover_crc_error != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_cs.control_block_bad %0.1f", cover_control_bad != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_cs.no_receive_buffer %0.1f", cover_no_buffer != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_cs.frame_aborted_on_send %0.1f", cover_aborted != 0 ? 100.0 : 0.0);
  end

endmodule
