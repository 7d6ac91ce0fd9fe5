// Host software model of one modem

// Register values and host behaviour for one modem
class mg_top_setup;
  logic [15:0] local_addr = 16'h0A01;
  logic [15:0] peer_addr = 16'h0B02;
  bit caller = 1'b0;
  bit full_duplex = 1'b1;
  bit auto_rehail = 1'b0;
  bit pin_params = 1'b1;
  bit pin_code_rate = 1'b1;
  int unsigned code_rate = RATE_1_2;
  bit scrub = 1'b1;
  logic [31:0] fwd_freq = '0;
  logic [31:0] rev_freq = '0;
  logic [31:0] hail_freq = '0;
  logic [31:0] fwd_phy = 32'h19;
  logic [31:0] rev_phy = 32'h19;
  logic [31:0] hail_phy = 32'h19;
  int unsigned window = 16;
  int unsigned retx_limit = 8;
  int unsigned sender_timeout_us = 20000;
  int unsigned plcw_timer_us = 2000;
  int unsigned recovery_us = 50000;
  int unsigned watchdog_us = 1000000;
  int unsigned switch_deadline_us = 20000;
  logic [31:0] turn;
  logic [31:0] adapt;
  logic [31:0] dfe;
  logic [31:0] acq0;
  logic [31:0] acq1;
  logic [31:0] trk0;
  logic [31:0] trk1;
  logic [31:0] rx;
  logic [31:0] tx0;
  logic [31:0] tx1;
  logic [31:0] irq_enable = IRQ_ALL;

  // Host behaviour
  int unsigned seq_log2 = 7;
  int unsigned exp_log2 = 4;
  int unsigned rx_log2 = 5;
  int unsigned rx_supply = 0;
  int unsigned poll_min = 200;
  int unsigned poll_max = 2000;
  bit resend_unconfirmed = 1'b1;
  bit rx_spill_allowed = 1'b0;

  // Registers not set by a test keep their reset values
  function new(bit small_build);
    turn = cfg_reset_value(small_build, CFG_TURN);
    adapt = cfg_reset_value(small_build, CFG_ADAPT);
    dfe = cfg_reset_value(small_build, CFG_DFE);
    acq0 = cfg_reset_value(small_build, CFG_ACQ0);
    acq1 = cfg_reset_value(small_build, CFG_ACQ1);
    trk0 = cfg_reset_value(small_build, CFG_TRK0);
    trk1 = cfg_reset_value(small_build, CFG_TRK1);
    rx = cfg_reset_value(small_build, CFG_RX);
    tx0 = cfg_reset_value(small_build, CFG_TX0);
    tx1 = cfg_reset_value(small_build, CFG_TX1);
    hail_phy = cfg_reset_value(small_build, CFG_HAIL_PHY);
  endfunction

  function logic [31:0] mode();
    return (1 << 0) | (caller << 1) | (auto_rehail << 2) | (full_duplex << 3) | (pin_params << 4) |
        (pin_code_rate << 5) | mode_pinned_rate(code_rate) | (scrub << 8);
  endfunction

  function void swap_roles(mg_top_setup other);
    local_addr = other.peer_addr;
    peer_addr = other.local_addr;
    caller = !other.caller;
  endfunction
endclass

// One descriptor ring as the host sees it
class mg_top_ring;
  string name;
  logic [15:0] regs;
  longint unsigned base;
  int unsigned log2;
  int unsigned head = 0;
  int unsigned tail = 0;
  int unsigned handed = 0;
  bit irq_seen = 1'b0;
  int unsigned stop_cause = 0;
  mg_top_frame frames[int unsigned];
  longint unsigned buffers[int unsigned];
  int unsigned salts[int unsigned];

  function new(string name, logic [15:0] regs, longint unsigned base, int unsigned log2);
    this.name = name;
    this.regs = regs;
    this.base = base;
    this.log2 = log2;
  endfunction

  function int unsigned size();
    return 1 << log2;
  endfunction

  function longint unsigned desc(int unsigned index);
    return base + DESC_BYTES * index;
  endfunction

  function int unsigned room();
    return size() - 1 - handed;
  endfunction
endclass

class mg_top_host;
  string name;
  int unsigned index;
  mg_top_setup setup;
  mg_top_axil regs;
  mg_top_memory mem;
  mg_top_scoreboard board;
  virtual mg_top_port_if port;

  mg_top_ring seq_ring;
  mg_top_ring exp_ring;
  mg_top_ring rx_ring;
  longint unsigned layout;
  longint unsigned tx_slots[$];
  int unsigned rx_slot = 0;

  mg_top_frame seq_pending[$];
  mg_top_frame exp_pending[$];

  // Session state seen through the registers
  logic [31:0] status = '0;
  int unsigned session_ups = 0;
  int unsigned session_ends = 0;
  int unsigned end_cause = 0;
  int unsigned dma_errors = 0;
  int unsigned double_errors = 0;
  int unsigned irq_counts[11];
  longint unsigned state_seen[16];
  int unsigned polls = 0;

  // A commit that keeps the session number and follows no session end is a
  // renegotiation, which leaves the sequence numbers running
  bit follow_commits = 1'b0;
  int unsigned up_session = 0;
  int unsigned up_ends = 0;

  bit stop = 1'b0;
  bit running = 1'b0;
  bit kick = 1'b0;

  function new(string name, int unsigned index, mg_top_setup setup, mg_top_axil regs,
               mg_top_memory mem, mg_top_scoreboard board, virtual mg_top_port_if port);
    this.name = name;
    this.index = index;
    this.setup = setup;
    this.regs = regs;
    this.mem = mem;
    this.board = board;
    this.port = port;
    place();
  endfunction

  // Rings and buffers sit above 4 GiB so both halves of every address matter
  function void place();
    layout = (longint'($urandom_range(16'h7FFF, 1)) << 32) + (longint'(index) << 28);
    seq_ring = new({name, " SEQ ring"}, SEQ_RING, layout + 16 * $urandom_range(63), setup.seq_log2);
    exp_ring = new({name, " EXP ring"}, EXP_RING, layout + 32'h4000 + 16 * $urandom_range(63),
                   setup.exp_log2);
    rx_ring = new({name, " RX ring"}, RX_RING, layout + 32'h8000 + 16 * $urandom_range(63),
                  setup.rx_log2);
    place_slots();
  endfunction

  // Registers
  task automatic configure();
    regs.wr(CFG_ADDR, {setup.peer_addr, setup.local_addr});
    regs.wr(CFG_FWD_FREQ, setup.fwd_freq);
    regs.wr(CFG_FWD_PHY, setup.fwd_phy);
    regs.wr(CFG_REV_FREQ, setup.rev_freq);
    regs.wr(CFG_REV_PHY, setup.rev_phy);
    regs.wr(CFG_HAIL_FREQ, setup.hail_freq);
    regs.wr(CFG_HAIL_PHY, setup.hail_phy);
    regs.wr(CFG_ARQ, 32'(setup.window) | (32'(setup.retx_limit) << 8));
    regs.wr(CFG_SENDER_TIMEOUT, setup.sender_timeout_us);
    regs.wr(CFG_PLCW_TIMER, setup.plcw_timer_us);
    regs.wr(CFG_RECOVERY, setup.recovery_us);
    regs.wr(CFG_WATCHDOG, setup.watchdog_us);
    regs.wr(CFG_SWITCH_DEADLINE, setup.switch_deadline_us);
    regs.wr(CFG_TURN, setup.turn);
    regs.wr(CFG_ADAPT, setup.adapt);
    regs.wr(CFG_DFE, setup.dfe);
    regs.wr(CFG_ACQ0, setup.acq0);
    regs.wr(CFG_ACQ1, setup.acq1);
    regs.wr(CFG_TRK0, setup.trk0);
    regs.wr(CFG_TRK1, setup.trk1);
    regs.wr(CFG_RX, setup.rx);
    regs.wr(CFG_TX0, setup.tx0);
    regs.wr(CFG_TX1, setup.tx1);
    regs.wr(IRQ_ENABLE, setup.irq_enable);
    regs.wr(CFG_MODE, setup.mode());
  endtask

  task automatic setup_ring(mg_top_ring ring);
    logic [31:0] value;
    ring.head = 0;
    ring.tail = 0;
    ring.handed = 0;
    ring.irq_seen = 1'b0;
    ring.stop_cause = 0;
    ring.frames.delete();
    ring.buffers.delete();
    regs.wr(ring.regs + RING_CTRL, 0);
    regs.wr(ring.regs + RING_BASE_LO, ring.base[31:0]);
    regs.wr(ring.regs + RING_BASE_HI, 32'(ring.base[47:32]));
    regs.wr(ring.regs + RING_SIZE, ring.log2);
    regs.wr(ring.regs + RING_HEAD, 0);
    regs.rd(ring.regs + RING_TAIL, value);
    if (value != 0) fail($sformatf("%s TAIL reads %0d before use", ring.name, value));
    mem.allow_read(ring.base, ring.size() * DESC_BYTES);
    regs.wr(ring.regs + RING_CTRL, RING_ENABLE);
  endtask

  task automatic setup_rings();
    setup_ring(seq_ring);
    setup_ring(exp_ring);
    setup_ring(rx_ring);
    supply_rx();
  endtask

  task automatic connect();
    regs.wr(CMD, CMD_CONNECT);
  endtask

  task automatic start();
    configure();
    setup_rings();
    connect();
  endtask

  // Transmit queues
  function void queue_seq(mg_top_frame frame);
    seq_pending.push_back(frame);
  endfunction

  function void queue_exp(mg_top_frame frame);
    exp_pending.push_back(frame);
  endfunction

  function void write_desc(mg_top_ring ring, int unsigned slot, longint unsigned buffer,
                           logic [31:0] ctrl);
    longint unsigned desc = ring.desc(slot);
    mem.write_word(desc, {16'h0, buffer[47:0]}, 8'hFF);
    mem.write_word(desc + 8, {32'h0, ctrl}, 8'hFF);
    mem.allow_write(desc + DESC_CTRL_OFFSET, 4);
  endfunction

  // Hand queued frames over while the ring has room
  task automatic feed(mg_top_ring ring, ref mg_top_frame pending[$]);
    int unsigned count = 0;
    int unsigned batch = $urandom_range(4, 1);
    while (pending.size() > 0 && ring.room() > 0 && tx_slots.size() > 0) begin
      mg_top_frame frame = pending.pop_front();
      longint unsigned buffer = tx_slots.pop_front() + 8 * $urandom_range(768);
      mem.write_bytes(buffer, frame.payload);
      mem.allow_read(buffer, frame.length());
      write_desc(ring, ring.head, buffer, DESC_OWN | frame.length());
      ring.frames[ring.head] = frame;
      ring.buffers[ring.head] = buffer;
      board.submit(frame);
      ring.head = (ring.head + 1) % ring.size();
      ring.handed++;
      if (++count == batch) begin
        regs.wr(ring.regs + RING_HEAD, ring.head);
        count = 0;
        batch = $urandom_range(4, 1);
      end
    end
    if (count > 0) regs.wr(ring.regs + RING_HEAD, ring.head);
  endtask

  // Receive buffers are filled with noise so stray writes show
  function byte unsigned noise(longint unsigned addr, int unsigned salt);
    logic [63:0] mixed = (addr ^ 64'(salt)) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[47:40];
  endfunction

  task automatic supply_rx();
    int unsigned limit = setup.rx_supply == 0 ? rx_ring.size() - 1 : setup.rx_supply;
    int unsigned count = 0;
    while (rx_ring.handed < limit) begin
      longint unsigned buffer = layout + 32'h0200_0000 + 8192 * (rx_slot++ % 4096) +
          8 * $urandom_range(768);
      int unsigned salt = $urandom;
      for (int i = 0; i < PAYLOAD_BYTES_MAX; i++) mem.write_byte(buffer + i, noise(buffer + i, salt));
      rx_ring.salts[rx_ring.head] = salt;
      mem.allow_write(buffer, PAYLOAD_BYTES_MAX);
      write_desc(rx_ring, rx_ring.head, buffer, DESC_OWN);
      rx_ring.buffers[rx_ring.head] = buffer;
      rx_ring.head = (rx_ring.head + 1) % rx_ring.size();
      rx_ring.handed++;
      count++;
    end
    if (count > 0) regs.wr(RX_RING + RING_HEAD, rx_ring.head);
  endtask

  // Completions between the host's tail and TAIL
  function int unsigned advance(mg_top_ring ring, logic [31:0] tail);
    int unsigned done = (tail - ring.tail) % ring.size();
    if (tail >= ring.size()) begin
      fail($sformatf("%s TAIL %0d outside a ring of %0d", ring.name, tail, ring.size()));
      return 0;
    end
    if (done > ring.handed) begin
      fail($sformatf("%s TAIL moved %0d past the %0d descriptors handed over", ring.name, done,
                     ring.handed));
      return 0;
    end
    return done;
  endfunction

  function logic [31:0] take_ctrl(mg_top_ring ring, int unsigned slot);
    longint unsigned desc = ring.desc(slot);
    logic [31:0] ctrl = mem.read32(desc + DESC_CTRL_OFFSET);
    mem.revoke_write(desc + DESC_CTRL_OFFSET, 4);
    if (ctrl & DESC_OWN) fail($sformatf("%s descriptor %0d below TAIL still owned by the modem", ring.name, slot));
    if (mem.read32(desc + 12) != 0) fail($sformatf("%s descriptor %0d reserved word written", ring.name, slot));
    return ctrl;
  endfunction

  function void complete_tx(mg_top_ring ring, int unsigned done);
    mg_top_frame resends[$];
    repeat (done) begin
      int unsigned slot = ring.tail;
      logic [31:0] ctrl = take_ctrl(ring, slot);
      mg_top_frame frame = ring.frames[slot];
      longint unsigned buffer = ring.buffers[slot];
      int status = int'(desc_status(ctrl));
      if (desc_len(ctrl) != frame.length()) begin
        fail($sformatf("%s descriptor %0d length %0d written back, %0d given", ring.name, slot,
                       desc_len(ctrl), frame.length()));
      end
      if ((ctrl & 32'h1FFF_0000) != 0) begin
        fail($sformatf("%s descriptor %0d written back with sequence, session or type 0x%08h",
                       ring.name, slot, ctrl));
      end
      board.complete(frame, status);
      mem.revoke_read(buffer, frame.length());
      tx_slots.push_back(buffer & ~64'h1FFF);
      ring.frames.delete(slot);
      ring.buffers.delete(slot);
      ring.tail = (ring.tail + 1) % ring.size();
      ring.handed--;
      if (!frame.exp && status == TXS_UNCONFIRMED && setup.resend_unconfirmed) begin
        mg_top_frame again = new(1'b0, index, 0);
        again.payload = frame.payload;
        resends.push_back(again);
      end
    end

    // Resends go ahead of newer frames, in ring order
    for (int i = resends.size() - 1; i >= 0; i--) seq_pending.push_front(resends[i]);
  endfunction

  function void complete_rx(int unsigned done);
    repeat (done) begin
      int unsigned slot = rx_ring.tail;
      logic [31:0] ctrl = take_ctrl(rx_ring, slot);
      longint unsigned buffer = rx_ring.buffers[slot];
      int unsigned length = desc_len(ctrl);
      byte unsigned data[];
      mem.revoke_write(buffer, PAYLOAD_BYTES_MAX);
      if (length > PAYLOAD_BYTES_MAX) begin
        fail($sformatf("%s receive descriptor %0d length %0d", name, slot, length));
        length = PAYLOAD_BYTES_MAX;
      end
      mem.read_bytes(buffer, length, data);
      if (!setup.rx_spill_allowed) begin
        for (int i = length; i < PAYLOAD_BYTES_MAX; i++) begin
          if (mem.read_byte(buffer + i) != noise(buffer + i, rx_ring.salts[slot])) begin
            fail($sformatf("%s receive buffer %0d written at byte %0d beyond its %0d-byte frame",
                           name, slot, i, length));
            break;
          end
        end
      end
      if ((ctrl & 32'h6000_F800) != 0) begin
        fail($sformatf("%s receive descriptor %0d written back as 0x%08h", name, slot, ctrl));
      end
      board.deliver(index, (ctrl & DESC_EXP) != 0, data, int'(desc_session(ctrl)),
                    int'(desc_seq(ctrl)));
      rx_ring.buffers.delete(slot);
      rx_ring.tail = (rx_ring.tail + 1) % rx_ring.size();
      rx_ring.handed--;
    end
  endfunction

  // A TAIL that moved needs its interrupt bit in this poll or the one before
  function void check_irq(mg_top_ring ring, int unsigned done, bit bit_now);
    if (done > 0 && !bit_now && !ring.irq_seen) begin
      fail($sformatf("%s: %0d completions with no interrupt status bit", ring.name, done));
    end
    ring.irq_seen = bit_now;
  endfunction

  task automatic service();
    logic [31:0] seq_tail, exp_tail, rx_tail, pending, value;
    int unsigned seq_done, exp_done, rx_done;

    polls++;
    regs.rd(SEQ_RING + RING_TAIL, seq_tail);
    regs.rd(EXP_RING + RING_TAIL, exp_tail);
    regs.rd(RX_RING + RING_TAIL, rx_tail);
    regs.rd(IRQ_STATUS, pending);
    if (pending != 0) regs.wr(IRQ_STATUS, pending);
    regs.rd(STATUS, value);
    if (regs.in_reset()) return;
    if (state_seen[status_state(value)] == 0) state_seen[status_state(value)] = cycle;
    if ({value[22], value[16:0]} != {status[22], status[16:0]}) begin
      note($sformatf("%s STATUS 0x%08h: state %0d, acquisition %0d, session %0d%s%s%s%s%s", name,
                     value, status_state(value), status_acq(value), status_session(value),
                     value[0] ? ", active" : "", value[1] ? ", committed" : "",
                     value[22] ? ", burst detected" : "", value[15] ? ", locked" : "",
                     value[16] ? ", marker lock" : ""));
    end
    status = value;

    for (int b = 0; b < 11; b++) if (pending[b]) irq_counts[b]++;
    seq_done = advance(seq_ring, seq_tail);
    exp_done = advance(exp_ring, exp_tail);
    rx_done = advance(rx_ring, rx_tail);

    // Close the peer's unconfirmed frames before this pass matches deliveries
    if (pending & IRQ_SESSION_UP) board.receiver_session_up(index);

    check_irq(seq_ring, seq_done, (pending & IRQ_SEQ_DONE) != 0);
    check_irq(exp_ring, exp_done, (pending & IRQ_EXP_DONE) != 0);
    check_irq(rx_ring, rx_done, (pending & IRQ_RX_DONE) != 0);

    complete_tx(seq_ring, seq_done);
    complete_tx(exp_ring, exp_done);
    complete_rx(rx_done);

    if (pending & IRQ_SESSION_UP) begin
      session_ups++;
      if (!(follow_commits && session_ups > 1 && status_session(status) == up_session && session_ends == up_ends)) begin
        board.new_epoch();
      end
      up_session = status_session(status);
      up_ends = session_ends;
      note($sformatf("%s session up, STATUS 0x%08h", name, status));
    end
    if (pending & IRQ_SESSION_END) begin
      regs.rd(END_CAUSE, value);
      end_cause = value & 32'h7;
      session_ends++;
      board.new_epoch();
      note($sformatf("%s session ended, cause %0d", name, end_cause));
    end
    if (pending & IRQ_DMA_ERROR) begin
      dma_errors++;
      read_stop(seq_ring);
      read_stop(exp_ring);
      read_stop(rx_ring);
    end
    if (pending & IRQ_DOUBLE_ERROR) double_errors++;

    feed(seq_ring, seq_pending);
    feed(exp_ring, exp_pending);
    supply_rx();
  endtask

  task automatic read_stop(mg_top_ring ring);
    logic [31:0] value;
    regs.rd(ring.regs + RING_CTRL, value);
    if (value & RING_STOPPED) begin
      ring.stop_cause = ring_cause(value);
      note($sformatf("%s stopped, cause %0d", ring.name, ring.stop_cause));
    end
  endtask

  // Clear the stop by enabling the ring again
  task automatic restart_ring(mg_top_ring ring);
    regs.wr(ring.regs + RING_CTRL, 0);
    regs.wr(ring.regs + RING_CTRL, RING_ENABLE);
    ring.stop_cause = 0;
  endtask

  // Poll on the interrupt or a random interval
  task automatic run();
    running = 1'b1;
    while (!stop) begin
      int unsigned wait_clocks = $urandom_range(setup.poll_max, setup.poll_min);
      while (!stop && !kick && wait_clocks > 0 && !(port.irq === 1'b1 && wait_clocks % 16 == 0)) begin
        @(posedge port.clk);
        wait_clocks--;
      end
      kick = 1'b0;
      if (stop) break;
      service();
    end
    running = 1'b0;
  endtask

  task automatic halt();
    stop = 1'b1;
    while (running) @(posedge port.clk);
    stop = 1'b0;
  endtask

  // After a reset of this modem: open descriptors are lost and rights withdrawn
  function void forget();
    mg_top_frame resends[$];
    for (int i = 0; i < seq_ring.handed; i++) begin
      int unsigned slot = (seq_ring.tail + i) % seq_ring.size();
      if (setup.resend_unconfirmed) begin
        mg_top_frame again = new(1'b0, index, 0);
        again.payload = seq_ring.frames[slot].payload;
        resends.push_back(again);
      end
    end
    for (int i = resends.size() - 1; i >= 0; i--) seq_pending.push_front(resends[i]);
    board.sender_reset(index);
    foreach (state_seen[s]) state_seen[s] = 0;
    mem.revoke_all();
    place_slots();
    status = '0;
  endfunction

  // Transmit slots of 8 KiB, so a buffer often crosses a 4 KiB page
  function void place_slots();
    longint unsigned slot_base = layout + 32'h0010_0000;
    tx_slots.delete();
    for (int i = 0; i < seq_ring.size() + exp_ring.size(); i++) tx_slots.push_back(slot_base + 8192 * i);
    tx_slots.shuffle();
  endfunction

  function bit idle();
    return seq_pending.size() == 0 && exp_pending.size() == 0 && seq_ring.handed == 0 &&
        exp_ring.handed == 0;
  endfunction

  function int unsigned open_frames();
    return seq_pending.size() + exp_pending.size() + seq_ring.handed + exp_ring.handed;
  endfunction

  // Counters
  task automatic read_counters(output int unsigned values[NUM_COUNTERS]);
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      logic [31:0] value;
      regs.rd(counter_addr(k), value);
      values[k] = value;
    end
  endtask
endclass

// Counter rows of both modems side by side
task automatic print_counters(mg_top_host a, mg_top_host b, int unsigned rows = NUM_COUNTERS);
  int unsigned values_a[NUM_COUNTERS];
  int unsigned values_b[NUM_COUNTERS];
  a.read_counters(values_a);
  b.read_counters(values_b);
  $display("%s %s %s", pad("Counter", 22), pad(a.name, 12), b.name);
  for (int k = 0; k < rows; k++) begin
    $display("%s %s %0d", pad(COUNTER_NAMES[k], 22), pad($sformatf("%0d", values_a[k]), 12),
             values_b[k]);
  end
endtask
