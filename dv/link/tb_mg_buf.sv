// Frame store testbench

module tb_mg_buf;
  import mg_pkg::*;
  import mg_buf_model_pkg::*;
  import mg_macro_backdoor_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam longint unsigned WATCHDOG_CLOCKS = 3_000_000;
  localparam int unsigned STALL_CLOCKS = 64;
  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned INIT_CLOCKS = 2048;
  localparam int unsigned INIT_SLACK = 8;
  localparam int unsigned SCRUB_STEP = 64;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned HALF_W = 39;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic scrub_enable = 1'b1;

  always #(PERIOD / 2) clk = !clk;

  // Design under test
  logic                                init_done;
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
  mg_buf_evt_t                         evt;

  mg_buf u_buf (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .scrub_enable_i  (scrub_enable),
      .init_done_o     (init_done),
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
      .evt_o           (evt)
  );

  // ---------------------------------------------------------------------------
  // Requests in flight
  // ---------------------------------------------------------------------------

  class xfer_op;
    int unsigned      port;
    mg_buf_xfer_req_t request;
    mg_buf_xfer_rsp_t expected;
    bit               taken;
    bit               done;
    longint unsigned  presented;
    longint unsigned  taken_cycle;
  endclass

  class mem_op;
    int unsigned     port;
    mg_buf_mem_req_t request;
    logic [63:0]     expected;
    bit              expect_ded;
    bit              may_sec;
    bit              taken;
    bit              done;
    longint unsigned presented;
    longint unsigned taken_cycle;
    mg_buf_mem_rsp_t response;
  endclass

  typedef struct {
    longint unsigned cycle;
    mg_buf_ded_t     report;
  } ded_event_t;

  buf_model        model = new();
  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  xfer_op          xfer_queue[XFER_CLIENTS][$];
  xfer_op          xfer_wait[XFER_CLIENTS][$];
  mem_op           mem_queue[MEM_CLIENTS][$];
  mem_op           mem_wait[MEM_CLIENTS][$];
  ded_event_t      ded_expected[$];
  ded_event_t      scrub_reports[$];
  bit              flipped[NUM_BUFS][BUF_WORDS];
  longint unsigned written_cycle[NUM_BUFS][BUF_WORDS];
  int unsigned     count_sec;
  int unsigned     count_ded;
  int unsigned     count_alloc_refused;
  int unsigned     count_xfer_refused;
  int unsigned     reads_with_sec;
  int unsigned     reads_with_ded;
  int unsigned     broadcasts;
  bit              in_init;

  // Coverage of the cases the random traffic must reach
  int unsigned     hit_pending_send;
  int unsigned     hit_pending_fetch;
  int unsigned     hit_fetch_refused;
  int unsigned     hit_send_refused;
  int unsigned     hit_quota[3];
  int unsigned     hit_same_clock;
  int unsigned     hit_flip_in_read;

  localparam int unsigned PRINTED_ERRORS = 40;

  function automatic void fail(string message);
    if (errors < PRINTED_ERRORS) $display("ERROR: cycle %0d: %s", cycle, message);
    else if (errors == PRINTED_ERRORS) $display("ERROR: further errors are counted only");
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Port driver and checker, one step per clock
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < XFER_CLIENTS; port++) xfer_req_valid[port] <= 1'b0;
      for (int port = 0; port < MEM_CLIENTS; port++) mem_req_valid[port] <= 1'b0;
    end else begin
      step();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (|xfer_req_ready || |mem_req_ready || init_done) begin
        fail("a ready output or init_done is high in reset");
      end
    end
  end

  task automatic step();
    int unsigned xfer_taken = 0;
    int unsigned mem_taken = 0;
    int unsigned requesting = 0;

    if (!init_done && (|xfer_req_ready || |mem_req_ready)) begin
      fail("a request is taken before initialization ends");
    end
    in_init = !init_done;

    // Check ownership answers due this clock
    for (int port = 0; port < XFER_CLIENTS; port++) begin
      if (xfer_wait[port].size() > 0 && xfer_wait[port][0].taken_cycle + 1 == cycle) begin
        xfer_op op = xfer_wait[port].pop_front();
        if (!xfer_rsp_valid[port]) begin
          fail($sformatf("port %0d: no answer to %s", port, describe_request(op.request)));
        end else if (xfer_rsp[port].ok != op.expected.ok
                     || (op.expected.ok && (xfer_rsp[port].buf_id != op.expected.buf_id
                                            || xfer_rsp[port].len != op.expected.len))) begin
          fail($sformatf("port %0d: %s answered ok %0b buf %0d len %0d, expected ok %0b buf %0d len %0d",
                         port, describe_request(op.request), xfer_rsp[port].ok,
                         xfer_rsp[port].buf_id, xfer_rsp[port].len, op.expected.ok,
                         op.expected.buf_id, op.expected.len));
        end
        op.done = 1'b1;
      end else if (xfer_rsp_valid[port]) begin
        fail($sformatf("port %0d: ownership answer without a request", port));
      end
    end

    // Check read answers due this clock
    for (int port = 0; port < MEM_CLIENTS; port++) begin
      if (mem_wait[port].size() > 0 && mem_wait[port][0].taken_cycle + READ_LATENCY == cycle) begin
        mem_op op = mem_wait[port].pop_front();
        op.response = mem_rsp[port];
        if (!mem_rsp_valid[port]) begin
          fail($sformatf("port %0d: no read answer %0d clocks after buf %0d word %0d", port,
                         READ_LATENCY, op.request.buf_id, op.request.addr));
        end else if (op.expect_ded) begin
          reads_with_ded++;
          if (!mem_rsp[port].ded) begin
            fail($sformatf("port %0d: buf %0d word %0d holds a double error, read without ded",
                           port, op.request.buf_id, op.request.addr));
          end
          ded_expected.push_back('{cycle: cycle + 1,
                                   report: '{buf_id: op.request.buf_id,
                                             owner: model.bufs[op.request.buf_id].owner}});
        end else begin
          if (mem_rsp[port].ded || mem_rsp[port].rdata != op.expected
              || (mem_rsp[port].sec && !op.may_sec)) begin
            fail($sformatf("port %0d: buf %0d word %0d read %016h sec %0b ded %0b, expected %016h%s",
                           port, op.request.buf_id, op.request.addr, mem_rsp[port].rdata,
                           mem_rsp[port].sec, mem_rsp[port].ded, op.expected,
                           op.may_sec ? "" : " without sec"));
          end
          if (mem_rsp[port].sec) reads_with_sec++;
        end
        op.done = 1'b1;
      end else if (mem_rsp_valid[port]) begin
        fail($sformatf("port %0d: read answer without a read", port));
      end
    end

    // Match double-error broadcasts
    if (ded_valid) begin
      broadcasts++;
      if (model.bufs[ded.buf_id].owner == ded.owner) model.bufs[ded.buf_id].ded_reported = 1'b1;
      if (ded_expected.size() > 0 && ded_expected[0].cycle == cycle) begin
        ded_event_t want = ded_expected.pop_front();
        if (ded != want.report) begin
          fail($sformatf("double error broadcast buf %0d owner %s, expected buf %0d owner %s",
                         ded.buf_id, owner_name(ded.owner), want.report.buf_id,
                         owner_name(want.report.owner)));
        end
      end else begin
        scrub_reports.push_back('{cycle: cycle, report: ded});
      end
    end
    if (ded_expected.size() > 0 && ded_expected[0].cycle <= cycle) begin
      fail($sformatf("no double error broadcast for buf %0d one clock after its read",
                     ded_expected[0].report.buf_id));
      void'(ded_expected.pop_front());
    end

    // Count events
    if (evt.sec_corrected) count_sec++;
    if (evt.ded_detected) count_ded++;
    if (evt.alloc_refused) count_alloc_refused++;
    if (evt.xfer_refused) count_xfer_refused++;

    // Take ownership requests
    for (int port = 0; port < XFER_CLIENTS; port++) begin
      if (xfer_req_valid[port]) requesting++;
      if (xfer_req_valid[port] && xfer_req_ready[port]) begin
        xfer_op op = xfer_queue[port].pop_front();
        xfer_taken++;
        if (!model.defined(op.request)) begin
          fail($sformatf("testbench issued %s, whose outcome is not defined",
                         describe_request(op.request)));
        end
        op.expected = model.apply(op.request);
        op.taken = 1'b1;
        op.taken_cycle = cycle;
        xfer_wait[port].push_back(op);
      end
    end
    if (xfer_taken > 1) fail($sformatf("%0d ownership requests taken in one clock", xfer_taken));
    if (requesting > 1) hit_same_clock++;

    // Take memory requests
    for (int port = 0; port < MEM_CLIENTS; port++) begin
      if (mem_req_valid[port] && mem_req_ready[port]) begin
        mem_op       op = mem_queue[port].pop_front();
        int unsigned buf_id = op.request.buf_id;
        int unsigned word = op.request.addr;
        mem_taken++;
        op.taken = 1'b1;
        op.taken_cycle = cycle;
        if (op.request.write) begin
          if (!model.may_write(port, buf_id)) begin
            fail($sformatf("testbench wrote buf %0d owned by %s from port %0d", buf_id,
                           owner_name(model.bufs[buf_id].owner), port));
          end
          model.write(buf_id, word, op.request.wdata);
          flipped[buf_id][word] = 1'b0;
          written_cycle[buf_id][word] = cycle;
          op.done = 1'b1;
        end else begin
          op.expected = model.words[buf_id][word];
          op.expect_ded = model.corrupt[buf_id][word];
          op.may_sec = flipped[buf_id][word];
          mem_wait[port].push_back(op);
        end
      end
    end
    if (mem_taken > 1) fail($sformatf("%0d memory requests taken in one clock", mem_taken));

    // Present the next requests and watch for stalls
    for (int port = 0; port < XFER_CLIENTS; port++) begin
      if (xfer_queue[port].size() > 0) begin
        if (!xfer_req_valid[port] || xfer_req_ready[port] || in_init) begin
          xfer_queue[port][0].presented = cycle;
        end
        if (cycle - xfer_queue[port][0].presented > STALL_CLOCKS) begin
          fail($sformatf("port %0d: ownership request waits %0d clocks", port, STALL_CLOCKS));
          $fatal(1, "stall");
        end
        xfer_req_valid[port] <= 1'b1;
        xfer_req[port] <= xfer_queue[port][0].request;
      end else begin
        xfer_req_valid[port] <= 1'b0;
        xfer_req[port] <= '0;
      end
    end
    for (int port = 0; port < MEM_CLIENTS; port++) begin
      if (mem_queue[port].size() > 0) begin
        if (!mem_req_valid[port] || mem_req_ready[port] || in_init) begin
          mem_queue[port][0].presented = cycle;
        end
        if (cycle - mem_queue[port][0].presented > STALL_CLOCKS) begin
          fail($sformatf("port %0d: memory request waits %0d clocks", port, STALL_CLOCKS));
          $fatal(1, "stall");
        end
        mem_req_valid[port] <= 1'b1;
        mem_req[port] <= mem_queue[port][0].request;
      end else begin
        mem_req_valid[port] <= 1'b0;
        mem_req[port] <= '0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Request helpers
  // ---------------------------------------------------------------------------

  task automatic request(input int unsigned port, input mg_buf_xfer_req_t req,
                         output mg_buf_xfer_rsp_t answer);
    xfer_op op = new();
    op.port = port;
    op.request = req;
    xfer_queue[port].push_back(op);
    while (!op.done) @(posedge clk);
    answer = op.expected;
  endtask

  function automatic mg_buf_xfer_req_t transfer_req(int unsigned buf_id, mg_owner_e from_owner,
                                                    mg_owner_e to_owner);
    mg_buf_xfer_req_t req = '0;
    req.op = BUF_OP_TRANSFER;
    req.buf_id = mg_buf_id_t'(buf_id);
    req.from_owner = from_owner;
    req.to_owner = to_owner;
    return req;
  endfunction

  function automatic mg_buf_xfer_req_t alloc_req(mg_buf_class_e bclass, mg_owner_e to_owner,
                                                 int unsigned len);
    mg_buf_xfer_req_t req = '0;
    req.op = BUF_OP_ALLOC;
    req.bclass = bclass;
    req.to_owner = to_owner;
    req.set_len = 1'b1;
    req.len = mg_len_t'(len);
    return req;
  endfunction

  function automatic mg_buf_xfer_req_t send_req(mg_buf_op_e op, int unsigned buf_id);
    mg_buf_xfer_req_t req = '0;
    req.op = op;
    req.buf_id = mg_buf_id_t'(buf_id);
    return req;
  endfunction

  // Issue a request the model refuses, and stop if the testbench got it wrong
  task automatic refused(input int unsigned port, input mg_buf_xfer_req_t req);
    mg_buf_xfer_rsp_t answer;
    request(port, req, answer);
    if (answer.ok) $fatal(1, "testbench expected %s to be refused", describe_request(req));
  endtask

  task automatic accepted(input int unsigned port, input mg_buf_xfer_req_t req,
                          output mg_buf_xfer_rsp_t answer);
    request(port, req, answer);
    if (!answer.ok) $fatal(1, "testbench expected %s to be accepted", describe_request(req));
  endtask

  task automatic write_word(input int unsigned port, input int unsigned buf_id,
                            input int unsigned word, input logic [63:0] data);
    mem_op op = new();
    op.port = port;
    op.request = '{buf_id: mg_buf_id_t'(buf_id), addr: BUF_ADDR_W'(word), write: 1'b1,
                   wdata: data};
    mem_queue[port].push_back(op);
    while (!op.taken) @(posedge clk);
  endtask

  task automatic read_word(input int unsigned port, input int unsigned buf_id,
                           input int unsigned word, output mg_buf_mem_rsp_t response);
    mem_op op = new();
    op.port = port;
    op.request = '{buf_id: mg_buf_id_t'(buf_id), addr: BUF_ADDR_W'(word), write: 1'b0,
                   wdata: '0};
    mem_queue[port].push_back(op);
    while (!op.done) @(posedge clk);
    response = op.response;
  endtask

  // Issue reads back to back and wait for the last answer
  task automatic read_burst(input int unsigned port, input int unsigned buf_id,
                            input int unsigned first, input int unsigned last);
    mem_op ops[$];
    for (int unsigned word = first; word <= last; word++) begin
      mem_op op = new();
      op.port = port;
      op.request = '{buf_id: mg_buf_id_t'(buf_id), addr: BUF_ADDR_W'(word), write: 1'b0,
                     wdata: '0};
      mem_queue[port].push_back(op);
      ops.push_back(op);
      if ($urandom_range(7) == 0) repeat ($urandom_range(3)) @(posedge clk);
    end
    foreach (ops[index]) while (!ops[index].done) @(posedge clk);
  endtask

  task automatic fill(input int unsigned port, input int unsigned buf_id, input int unsigned len);
    for (int unsigned word = 0; word <= last_word(len); word++) begin
      write_word(port, buf_id, word, {$urandom, $urandom});
      if ($urandom_range(5) == 0) repeat ($urandom_range(4)) @(posedge clk);
    end
  endtask

  task automatic clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int unsigned random_len();
    case ($urandom_range(5))
      0: return $urandom_range(16);
      1: return PAYLOAD_BYTES_MAX;
      2: return $urandom_range(PAYLOAD_BYTES_MAX);
      default: return $urandom_range(300);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Macro pairs through the backdoor
  // ---------------------------------------------------------------------------

  macro_handle pair_low[BUF_PAIRS];
  macro_handle pair_high[BUF_PAIRS];

  function automatic int unsigned macro_addr(int unsigned buf_id, int unsigned word);
    return BUF_WORDS * (buf_id % BUFS_PER_PAIR) + word;
  endfunction

  function automatic macro_handle half_of(int unsigned buf_id, bit high);
    return high ? pair_high[buf_id / BUFS_PER_PAIR] : pair_low[buf_id / BUFS_PER_PAIR];
  endfunction

  // Find which macro holds a given half by writing one half at a time
  task automatic map_macros();
    macro_handle       found[$];
    logic        [63:0] previous[$];
    mg_buf_xfer_rsp_t  answer;
    int unsigned       held[$];

    find_macros(MACRO_DEPTH, MACRO_WIDTH, found);
    if (found.size() != 2 * BUF_PAIRS) begin
      $fatal(1, "found %0d frame store macros, expected %0d", found.size(), 2 * BUF_PAIRS);
    end

    // Take every buffer, so each pair has one to write
    for (int unsigned index = 0; index < BUFS_SEQ + BUFS_EXP; index++) begin
      accepted(XFER_HOST, alloc_req(index < BUFS_SEQ ? CLASS_SEQ : CLASS_EXP, OWN_HOST_FILL, 8),
               answer);
      held.push_back(answer.buf_id);
    end
    for (int unsigned index = 0; index < BUFS_RX; index++) begin
      accepted(XFER_CS, alloc_req(CLASS_RX, OWN_RX_ASSEMBLY, 8), answer);
      held.push_back(answer.buf_id);
    end
    refused(XFER_HOST, alloc_req(CLASS_SEQ, OWN_HOST_FILL, 8));
    refused(XFER_ARQ, alloc_req(CLASS_EXP, OWN_HOST_FILL, 8));
    refused(XFER_CS, alloc_req(CLASS_RX, OWN_RX_ASSEMBLY, 8));

    for (int unsigned pair = 0; pair < BUF_PAIRS; pair++) begin
      int unsigned buf_id = pair * BUFS_PER_PAIR;
      int unsigned port = model.bufs[buf_id].owner == OWN_RX_ASSEMBLY ? MEM_CS_RX : MEM_HOST;
      int unsigned addr = macro_addr(buf_id, 5);
      for (int half = 0; half < 2; half++) begin
        int changed = -1;
        previous.delete();
        foreach (found[index]) previous.push_back(found[index].peek(addr));
        write_word(port, buf_id, 5, {half ? 32'hC3A5_0000 | pair : 32'h0, 32'h5A3C_0000 | pair});
        clocks(12);
        foreach (found[index]) begin
          if (found[index].peek(addr) != previous[index]) begin
            if (changed >= 0) $fatal(1, "one half-word write changed two macros");
            changed = index;
          end
        end
        if (changed < 0) $fatal(1, "buffer %0d word 5 reached no macro", buf_id);
        if (half) pair_high[pair] = found[changed];
        else pair_low[pair] = found[changed];
      end
    end

    foreach (held[index]) begin
      int unsigned buf_id = held[index];
      int unsigned port = model.bufs[buf_id].owner == OWN_RX_ASSEMBLY ? XFER_CS : XFER_HOST;
      accepted(port, transfer_req(buf_id, model.bufs[buf_id].owner, OWN_FREE), answer);
    end
    $display("tb_mg_buf: %0d macros mapped to %0d pairs", found.size(), BUF_PAIRS);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------

  task automatic flush_ports();
    for (int port = 0; port < XFER_CLIENTS; port++) begin
      xfer_queue[port].delete();
      xfer_wait[port].delete();
    end
    for (int port = 0; port < MEM_CLIENTS; port++) begin
      mem_queue[port].delete();
      mem_wait[port].delete();
    end
    ded_expected.delete();
    scrub_reports.delete();
  endtask

  // Reset from random memory contents, with requests already waiting
  task automatic reset_and_init(input bit in_traffic);
    macro_handle      found[$];
    xfer_op           first_alloc = new();
    mem_op            first_read = new();
    longint unsigned  release_cycle;
    longint unsigned  done_cycle;
    mg_buf_xfer_rsp_t answer;

    if (in_traffic) #($urandom_range(1900) * 1ps);
    else #10ps;
    rst_n = 1'b0;
    flush_ports();
    model.reset();
    count_sec = 0;
    count_ded = 0;
    count_alloc_refused = 0;
    count_xfer_refused = 0;
    reads_with_sec = 0;
    broadcasts = 0;
    foreach (flipped[buf_id, word]) flipped[buf_id][word] = 1'b0;
    find_macros(MACRO_DEPTH, MACRO_WIDTH, found);
    foreach (found[index]) found[index].randomize_contents();
    repeat (3 + $urandom_range(4)) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;

    first_alloc.port = XFER_HOST;
    first_alloc.request = alloc_req(CLASS_SEQ, OWN_HOST_FILL, 24);
    xfer_queue[XFER_HOST].push_back(first_alloc);
    first_read.port = MEM_HOST;
    first_read.request = '{buf_id: mg_buf_id_t'(NUM_BUFS - 1), addr: BUF_ADDR_W'(BUF_WORDS - 1),
                           write: 1'b0, wdata: '0};
    mem_queue[MEM_HOST].push_back(first_read);

    // Keep both requests waiting through initialization
    while (!init_done) begin
      @(posedge clk);
      if (cycle - release_cycle > INIT_CLOCKS + INIT_SLACK + 4) begin
        $fatal(1, "init_done did not rise within %0d clocks of reset", INIT_CLOCKS + INIT_SLACK);
      end
    end
    done_cycle = cycle;
    if (done_cycle - release_cycle < INIT_CLOCKS) begin
      fail($sformatf("init_done rose %0d clocks after reset, before all %0d words were written",
                     done_cycle - release_cycle, INIT_CLOCKS));
    end
    while (!(first_alloc.done && first_read.done)) @(posedge clk);
    if (first_alloc.taken_cycle > done_cycle + 1 || first_read.taken_cycle > done_cycle + 1) begin
      fail($sformatf("waiting requests taken %0d and %0d clocks after init_done",
                     first_alloc.taken_cycle - done_cycle, first_read.taken_cycle - done_cycle));
    end
    $display("tb_mg_buf: initialized %0d clocks after reset, first requests taken %0d/%0d clocks later",
             done_cycle - release_cycle, first_alloc.taken_cycle - done_cycle,
             first_read.taken_cycle - done_cycle);

    // Every word must hold the zero codeword now
    begin
      int unsigned nonzero = 0;
      foreach (found[index]) begin
        for (int unsigned addr = 0; addr < MACRO_DEPTH; addr++) begin
          if (found[index].peek(addr) != 0) nonzero++;
        end
      end
      if (nonzero != 0) fail($sformatf("%0d macro words are not zero after initialization", nonzero));
    end

    accepted(XFER_HOST, transfer_req(first_alloc.expected.buf_id, OWN_HOST_FILL, OWN_FREE), answer);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic: transmit frames, received frames and bit flips
  // ---------------------------------------------------------------------------

  int unsigned lives_active;
  int unsigned lives_done;
  bit          spawning;

  // Read a frame for sending, and release it meanwhile if asked
  task automatic send_frame(input int unsigned buf_id, input int unsigned len,
                            input bit release_during, input mg_owner_e release_from,
                            output bit sent, output bit released);
    mg_buf_xfer_rsp_t answer;
    sent = 1'b0;
    released = 1'b0;
    request(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id), answer);
    if (!answer.ok) begin
      hit_send_refused++;
      return;
    end
    sent = 1'b1;
    fork
      read_burst(MEM_CS_TX, buf_id, 1, last_word(len));
      if (release_during) begin
        clocks($urandom_range(2 * last_word(len) + 4));
        accepted(XFER_ARQ, transfer_req(buf_id, release_from, OWN_FREE), answer);
        released = 1'b1;
        if (model.bufs[buf_id].release_pending) hit_pending_send++;
      end
    join
    accepted(XFER_CS, send_req(BUF_OP_SEND_END, buf_id), answer);
  endtask

  // A transmit frame from host fill to its release
  task automatic tx_life(input mg_buf_class_e bclass);
    mg_buf_xfer_rsp_t answer;
    int unsigned      buf_id;
    int unsigned      len = random_len();
    bit               sent;
    bit               released;
    mg_owner_e        queue = bclass == CLASS_EXP ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE;

    // Allocate, waiting while the class is at its quota
    for (int attempt = 0; ; attempt++) begin
      request(XFER_HOST, alloc_req(bclass, OWN_HOST_FILL, len), answer);
      if (answer.ok) break;
      hit_quota[bclass]++;
      if (attempt > 20 || !spawning) return;
      clocks($urandom_range(50, 400));
    end
    buf_id = answer.buf_id;

    // Requests the current owner makes wrong
    if ($urandom_range(3) == 0) begin
      case ($urandom_range(3))
        0: refused(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id));
        1: refused(XFER_CS, send_req(BUF_OP_SEND_END, buf_id));
        2: refused(XFER_ARQ, transfer_req(buf_id, OWN_SEQ_QUEUE, OWN_HELD));
        default: refused(XFER_HOST, transfer_req(buf_id, OWN_FREE, OWN_HOST_FILL));
      endcase
    end

    fill(MEM_HOST, buf_id, len);
    accepted(XFER_HOST, transfer_req(buf_id, OWN_HOST_FILL, queue), answer);
    clocks($urandom_range(30));

    // EXP frames go once and are released
    if (bclass == CLASS_EXP) begin
      send_frame(buf_id, len, $urandom_range(1), queue, sent, released);
      if (!released) accepted(XFER_ARQ, transfer_req(buf_id, queue, OWN_FREE), answer);
      return;
    end

    // First send, moving to held while it is read
    request(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id), answer);
    if (!answer.ok) $fatal(1, "first send of buf %0d refused", buf_id);
    fork
      read_burst(MEM_CS_TX, buf_id, 1, last_word(len));
      begin
        clocks($urandom_range(last_word(len) + 2));
        accepted(XFER_ARQ, transfer_req(buf_id, OWN_SEQ_QUEUE, OWN_HELD), answer);
      end
    join
    if ($urandom_range(1)) refused(XFER_HOST, transfer_req(buf_id, OWN_HELD, OWN_REFETCH));
    accepted(XFER_CS, send_req(BUF_OP_SEND_END, buf_id), answer);

    // Resends and fetches again
    repeat ($urandom_range(3)) begin
      clocks($urandom_range(100));
      case ($urandom_range(3))
        0, 1: begin
          send_frame(buf_id, len, 1'b0, OWN_HELD, sent, released);
        end
        2: begin
          // Race a fetch again against a resend
          fork
            send_frame(buf_id, len, 1'b0, OWN_HELD, sent, released);
            begin
              clocks($urandom_range(6));
              request(XFER_HOST, transfer_req(buf_id, OWN_HELD, OWN_REFETCH), answer);
              if (!answer.ok) hit_fetch_refused++;
            end
          join
          if (model.bufs[buf_id].owner == OWN_REFETCH) begin
            fill(MEM_HOST, buf_id, len);
            accepted(XFER_HOST, transfer_req(buf_id, OWN_REFETCH, OWN_HELD), answer);
          end
        end
        default: begin
          // Fetch again, maybe acknowledged meanwhile
          bit acked = 1'b0;
          accepted(XFER_HOST, transfer_req(buf_id, OWN_HELD, OWN_REFETCH), answer);
          if ($urandom_range(2) == 0) refused(XFER_ARQ, transfer_req(buf_id, OWN_SEQ_QUEUE, OWN_FREE));
          fork
            fill(MEM_HOST, buf_id, len);
            if ($urandom_range(1)) begin
              clocks($urandom_range(2 * last_word(len)));
              accepted(XFER_ARQ, transfer_req(buf_id, OWN_HELD, OWN_FREE), answer);
              acked = 1'b1;
              hit_pending_fetch++;
            end
          join
          if (acked) begin
            refused(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id));
            if (!model.bufs[buf_id].release_pending) $fatal(1, "no release pending on buf %0d", buf_id);
          end
          accepted(XFER_HOST, transfer_req(buf_id, OWN_REFETCH, OWN_HELD), answer);
          if (acked) return;
        end
      endcase
    end

    // Acknowledge, possibly during a resend
    if ($urandom_range(1)) begin
      send_frame(buf_id, len, 1'b1, OWN_HELD, sent, released);
      if (released) return;
    end
    accepted(XFER_ARQ, transfer_req(buf_id, OWN_HELD, OWN_FREE), answer);
  endtask

  // A received frame from assembly to delivery
  task automatic rx_life();
    mg_buf_xfer_rsp_t answer;
    int unsigned      buf_id;
    int unsigned      len = random_len();

    for (int attempt = 0; ; attempt++) begin
      request(XFER_CS, alloc_req(CLASS_RX, OWN_RX_ASSEMBLY, 0), answer);
      if (answer.ok) break;
      hit_quota[CLASS_RX]++;
      if (attempt > 20 || !spawning) return;
      clocks($urandom_range(50, 400));
    end
    buf_id = answer.buf_id;
    fill(MEM_CS_RX, buf_id, len);
    if ($urandom_range(3) == 0) read_burst(MEM_CS_RX, buf_id, 0, last_word(len));

    // A bad frame is freed by the framing unit
    if ($urandom_range(4) == 0) begin
      accepted(XFER_CS, transfer_req(buf_id, OWN_RX_ASSEMBLY, OWN_FREE), answer);
      return;
    end

    clocks($urandom_range(40));
    begin
      mg_buf_xfer_req_t req = transfer_req(buf_id, OWN_RX_ASSEMBLY, OWN_RX_DELIVERY);
      req.set_len = 1'b1;
      req.len = mg_len_t'(len);
      accepted(XFER_ARQ, req, answer);
    end
    if ($urandom_range(3) == 0) refused(XFER_HOST, transfer_req(buf_id, OWN_RX_ASSEMBLY, OWN_FREE));
    clocks($urandom_range(200));
    read_burst(MEM_HOST, buf_id, 0, last_word(len));
    accepted(XFER_HOST, transfer_req(buf_id, OWN_RX_DELIVERY, OWN_FREE), answer);
  endtask

  task automatic spawn_lives(int unsigned max_lives);
    while (spawning) begin
      if (lives_active < max_lives) begin
        int unsigned kind = $urandom_range(9);
        lives_active++;
        fork
          begin
            if (kind < 6) tx_life(CLASS_SEQ);
            else if (kind < 7) tx_life(CLASS_EXP);
            else rx_life();
            lives_active--;
            lives_done++;
          end
        join_none
      end
      clocks($urandom_range(1, 40));
    end
  endtask

  // Flip single bits at random, at most one per word until it is written again
  task automatic flip_bits();
    forever begin
      int unsigned buf_id;
      int unsigned word;
      clocks($urandom_range(100, 600));
      buf_id = $urandom_range(NUM_BUFS - 1);
      word = $urandom_range(last_word(model.bufs[buf_id].len));
      if (!flipped[buf_id][word] && cycle - written_cycle[buf_id][word] > 16) begin
        @(negedge clk);
        half_of(buf_id, $urandom_range(1)).flip(macro_addr(buf_id, word), $urandom_range(HALF_W - 1));
        flipped[buf_id][word] = 1'b1;

        // Let a read taken in the clock just ended see the flip, because it
        // reaches the macros only at the next edge
        for (int port = 0; port < MEM_CLIENTS; port++) begin
          foreach (mem_wait[port][index]) begin
            mem_op op = mem_wait[port][index];
            if (op.request.buf_id == buf_id && op.request.addr == word && op.taken_cycle + 1 == cycle) begin
              op.may_sec = 1'b1;
              hit_flip_in_read++;
            end
          end
        end
      end
    end
  endtask

  task automatic random_traffic(input int unsigned run_clocks, input int unsigned max_lives,
                                input bit reset_at_end);
    int unsigned started = lives_done;
    spawning = 1'b1;
    lives_active = 0;
    fork
      begin
        fork
          spawn_lives(max_lives);
          flip_bits();
        join_none
        clocks(run_clocks);
        spawning = 1'b0;
        if (!reset_at_end) begin
          longint unsigned drain_start = cycle;
          while (lives_active > 0) begin
            clocks(1);
            if (cycle - drain_start > 400_000) $fatal(1, "%0d frames never finished", lives_active);
          end
        end
        disable fork;
      end
    join
    $display("tb_mg_buf: %0d frame lives in %0d clocks, %0d ownership requests%s",
             lives_done - started, run_clocks, model.requests,
             reset_at_end ? ", reset in mid-traffic" : "");
  endtask

  // All buffers must come back: take each class to its quota, then free them all
  task automatic check_no_leak();
    mg_buf_xfer_rsp_t answer;
    int unsigned      held[$];
    if (model.free_count() != NUM_BUFS) begin
      fail($sformatf("model holds %0d free buffers, expected %0d", model.free_count(), NUM_BUFS));
    end
    for (int unsigned index = 0; index < NUM_BUFS; index++) begin
      mg_buf_class_e bclass = index < BUFS_SEQ ? CLASS_SEQ
                            : index < BUFS_SEQ + BUFS_EXP ? CLASS_EXP : CLASS_RX;
      request(XFER_HOST, alloc_req(bclass, OWN_HOST_FILL, 0), answer);
      if (!answer.ok) fail($sformatf("only %0d buffers could be allocated", index));
      else held.push_back(answer.buf_id);
    end
    refused(XFER_HOST, alloc_req(CLASS_RX, OWN_HOST_FILL, 0));
    foreach (held[index]) accepted(XFER_ARQ, transfer_req(held[index], OWN_HOST_FILL, OWN_FREE), answer);
    $display("tb_mg_buf: all %0d buffers free", held.size());
  endtask

  task automatic check_counts(string phase);
    if (scrub_reports.size() != 0) begin
      fail($sformatf("%s: %0d double errors reported, first buf %0d owner %s", phase,
                     scrub_reports.size(), scrub_reports[0].report.buf_id,
                     owner_name(scrub_reports[0].report.owner)));
      scrub_reports.delete();
    end
    if (count_alloc_refused != model.allocs_refused || count_xfer_refused != model.transfers_refused) begin
      fail($sformatf("%s: %0d allocations and %0d transfers counted as refused, expected %0d and %0d",
                     phase, count_alloc_refused, count_xfer_refused, model.allocs_refused,
                     model.transfers_refused));
    end
    if (count_ded != broadcasts) begin
      fail($sformatf("%s: %0d double errors counted, %0d broadcast", phase, count_ded, broadcasts));
    end
    if (count_sec < reads_with_sec) begin
      fail($sformatf("%s: %0d single errors counted, %0d reads saw one", phase, count_sec,
                     reads_with_sec));
    end
    count_alloc_refused = 0;
    count_xfer_refused = 0;
    model.allocs_refused = 0;
    model.transfers_refused = 0;
    count_sec = 0;
    reads_with_sec = 0;
    count_ded = 0;
    broadcasts = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Single and double errors in every owner state
  // ---------------------------------------------------------------------------

  localparam int unsigned ERROR_LEN = 100;

  function automatic int unsigned scrub_bound(int unsigned words);
    return 2 * (NUM_BUFS + words + 2) * SCRUB_STEP;
  endfunction

  // Bring a buffer into an owner with a written frame of ERROR_LEN bytes
  task automatic make_owned(input mg_owner_e owner, output int unsigned buf_id);
    mg_buf_xfer_rsp_t answer;
    if (owner == OWN_FREE) begin
      buf_id = model.free_list[model.free_list.size() - 1];
      return;
    end
    if (owner inside {OWN_RX_ASSEMBLY, OWN_RX_DELIVERY}) begin
      mg_buf_xfer_req_t req;
      accepted(XFER_CS, alloc_req(CLASS_RX, OWN_RX_ASSEMBLY, ERROR_LEN), answer);
      buf_id = answer.buf_id;
      fill(MEM_CS_RX, buf_id, ERROR_LEN);
      if (owner == OWN_RX_DELIVERY) begin
        accepted(XFER_ARQ, transfer_req(buf_id, OWN_RX_ASSEMBLY, OWN_RX_DELIVERY), answer);
      end
      return;
    end
    accepted(XFER_HOST, alloc_req(owner == OWN_EXP_QUEUE ? CLASS_EXP : CLASS_SEQ, OWN_HOST_FILL,
                                  ERROR_LEN), answer);
    buf_id = answer.buf_id;
    fill(MEM_HOST, buf_id, ERROR_LEN);
    if (owner == OWN_HOST_FILL) return;
    accepted(XFER_HOST, transfer_req(buf_id, OWN_HOST_FILL,
                                     owner == OWN_EXP_QUEUE ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE), answer);
    if (owner inside {OWN_SEQ_QUEUE, OWN_EXP_QUEUE}) return;
    accepted(XFER_ARQ, transfer_req(buf_id, OWN_SEQ_QUEUE, OWN_HELD), answer);
    if (owner == OWN_REFETCH) accepted(XFER_HOST, transfer_req(buf_id, OWN_HELD, OWN_REFETCH), answer);
  endtask

  task automatic release_owned(input int unsigned buf_id);
    mg_buf_xfer_rsp_t answer;
    mg_owner_e        owner = model.bufs[buf_id].owner;
    if (owner == OWN_FREE) return;
    accepted(owner inside {OWN_RX_ASSEMBLY} ? XFER_CS : XFER_ARQ,
             transfer_req(buf_id, owner, OWN_FREE), answer);
  endtask

  // Wait for scrub reports of one buffer and return how many came
  task automatic collect_reports(input int unsigned buf_id, input mg_owner_e owner,
                                 input int unsigned window, output int unsigned reports);
    reports = 0;
    clocks(window);
    while (scrub_reports.size() > 0) begin
      ded_event_t seen = scrub_reports.pop_front();
      if (seen.report.buf_id != buf_id || seen.report.owner != owner) begin
        fail($sformatf("double error reported for buf %0d owner %s, expected buf %0d owner %s",
                       seen.report.buf_id, owner_name(seen.report.owner), buf_id,
                       owner_name(owner)));
      end
      reports++;
    end
  endtask

  task automatic error_case(input mg_owner_e owner, input bit double, input bit beyond_len);
    int unsigned     buf_id;
    int unsigned     word;
    bit              high = $urandom_range(1);
    int unsigned     first_bit = $urandom_range(HALF_W - 1);
    int unsigned     second_bit = (first_bit + 1 + $urandom_range(HALF_W - 2)) % HALF_W;
    logic [63:0]     original;
    macro_handle     macro;
    int unsigned     reports;
    int unsigned     window;
    bit              scrubbed;
    mg_buf_mem_rsp_t response;
    int unsigned     ded_before = count_ded;

    make_owned(owner, buf_id);
    clocks(8);
    word = beyond_len ? last_word(ERROR_LEN) + 1 + $urandom_range(5)
                      : $urandom_range(last_word(ERROR_LEN));
    scrubbed = model.scrubbed(buf_id) && !beyond_len;
    window = scrub_bound(last_word(ERROR_LEN) + 1);
    macro = half_of(buf_id, high);
    original = macro.peek(macro_addr(buf_id, word));

    @(negedge clk);
    macro.flip(macro_addr(buf_id, word), first_bit);
    if (double) begin
      macro.flip(macro_addr(buf_id, word), second_bit);
      model.corrupt[buf_id][word] = 1'b1;
    end else begin
      flipped[buf_id][word] = 1'b1;
    end

    // Scrub first: it reports or corrects within one pass, or never touches the word
    if (double) begin
      collect_reports(buf_id, owner, window, reports);
      if (reports != (scrubbed ? 1 : 0)) begin
        fail($sformatf("double error in buf %0d word %0d owned by %s: %0d scrub reports, expected %0d",
                       buf_id, word, owner_name(owner), reports, scrubbed ? 1 : 0));
      end
    end else begin
      clocks(window);
      if ((macro.peek(macro_addr(buf_id, word)) == original) != scrubbed) begin
        fail($sformatf("single error in buf %0d word %0d owned by %s was %s by the scrub",
                       buf_id, word, owner_name(owner), scrubbed ? "not corrected" : "touched"));
      end
    end

    // Then a client read sees it, with a broadcast one clock later
    read_word(MEM_HOST, buf_id, word, response);
    clocks(2);
    if (!double && response.sec == scrubbed) begin
      fail($sformatf("single error in buf %0d word %0d owned by %s read with sec %0b",
                     buf_id, word, owner_name(owner), response.sec));
    end
    if (double && count_ded - ded_before != reports + 1) begin
      fail($sformatf("%0d double errors counted, expected %0d", count_ded - ded_before, reports + 1));
    end

    // A new owner is scrubbed again
    if (double && scrubbed && owner == OWN_HELD) begin
      mg_buf_xfer_rsp_t answer;
      accepted(XFER_ARQ, transfer_req(buf_id, OWN_HELD, OWN_SEQ_QUEUE), answer);
      collect_reports(buf_id, OWN_SEQ_QUEUE, window, reports);
      if (reports != 1) begin
        fail($sformatf("double error in buf %0d after a new owner: %0d scrub reports, expected 1",
                       buf_id, reports));
      end
    end

    // Repair the word through the backdoor and free the buffer
    @(negedge clk);
    macro.poke(macro_addr(buf_id, word), original);
    model.corrupt[buf_id][word] = 1'b0;
    flipped[buf_id][word] = 1'b0;
    release_owned(buf_id);
    $display("tb_mg_buf: %s error in %s buf %0d word %0d%s: scrub %s", double ? "double" : "single",
             owner_name(owner), buf_id, word, beyond_len ? " past the frame" : "",
             scrubbed ? "acted" : "stayed away");
  endtask

  // A buffer with a release pending is left alone by the scrub
  task automatic pending_release_case();
    int unsigned      buf_id;
    int unsigned      reports;
    mg_buf_xfer_rsp_t answer;
    logic [63:0]      original;
    macro_handle      macro;

    make_owned(OWN_HELD, buf_id);
    accepted(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id), answer);
    accepted(XFER_ARQ, transfer_req(buf_id, OWN_HELD, OWN_FREE), answer);
    refused(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id));
    macro = half_of(buf_id, 1'b0);
    original = macro.peek(macro_addr(buf_id, 3));
    @(negedge clk);
    macro.flip(macro_addr(buf_id, 3), 2);
    macro.flip(macro_addr(buf_id, 3), 17);
    collect_reports(buf_id, OWN_HELD, scrub_bound(last_word(ERROR_LEN) + 1), reports);
    if (reports != 0) fail($sformatf("scrub reported buf %0d with a release pending", buf_id));
    accepted(XFER_CS, send_req(BUF_OP_SEND_END, buf_id), answer);
    if (model.bufs[buf_id].owner != OWN_FREE) fail("send end did not free a released buffer");
    @(negedge clk);
    macro.poke(macro_addr(buf_id, 3), original);
    $display("tb_mg_buf: release pending while sending: scrub stayed away, send end freed buf %0d",
             buf_id);
  endtask

  // A frame read with a double error is not sent again before it is fetched again
  int unsigned cover_send_held;

  task automatic refetch_send_case(input mg_owner_e owner);
    int unsigned      buf_id;
    int unsigned      word;
    mg_buf_xfer_rsp_t answer;
    mg_buf_mem_rsp_t  response;
    logic [63:0]      original;
    macro_handle      macro;

    make_owned(owner, buf_id);
    word = 1 + $urandom_range(last_word(ERROR_LEN) - 1);
    macro = half_of(buf_id, 1'b1);
    original = macro.peek(macro_addr(buf_id, word));

    // Send the frame and hit the double error on the way
    accepted(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id), answer);
    @(negedge clk);
    macro.flip(macro_addr(buf_id, word), 4);
    macro.flip(macro_addr(buf_id, word), 21);
    model.corrupt[buf_id][word] = 1'b1;
    read_word(MEM_CS_TX, buf_id, word, response);
    if (!response.ded) fail($sformatf("buf %0d word %0d read without ded", buf_id, word));
    clocks(2);
    accepted(XFER_CS, send_req(BUF_OP_SEND_END, buf_id), answer);

    // Refuse the next send until the frame is fetched again
    refused(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id));
    cover_send_held++;
    accepted(XFER_HOST, transfer_req(buf_id, owner, OWN_REFETCH), answer);
    write_word(MEM_HOST, buf_id, word, original);
    model.corrupt[buf_id][word] = 1'b0;
    clocks(4);
    accepted(XFER_HOST, transfer_req(buf_id, OWN_REFETCH, owner), answer);

    // Send the fetched frame in full
    accepted(XFER_CS, send_req(BUF_OP_SEND_BEGIN, buf_id), answer);
    read_word(MEM_CS_TX, buf_id, word, response);
    if (response.ded || response.rdata != original) begin
      fail($sformatf("buf %0d word %0d read %016h ded %0b after the fetch, expected %016h", buf_id,
                     word, response.rdata, response.ded, original));
    end
    accepted(XFER_CS, send_req(BUF_OP_SEND_END, buf_id), answer);
    release_owned(buf_id);
    $display("tb_mg_buf: double error in %s buf %0d word %0d: send refused until fetched again",
             owner_name(owner), buf_id, word);
  endtask

  // Fill lengths given and left out, on each side that allocates
  task automatic length_case();
    mg_buf_xfer_rsp_t answer;
    mg_buf_xfer_req_t req;
    int unsigned      buf_id;

    // Allocate without a length, with a stale value in the field
    req = alloc_req(CLASS_SEQ, OWN_HOST_FILL, ERROR_LEN);
    req.set_len = 1'b0;
    accepted(XFER_HOST, req, answer);
    if (answer.len != 0) $fatal(1, "testbench expected length 0 for an allocation without one");
    buf_id = answer.buf_id;

    // Keep the length through a transfer without one, then set it
    accepted(XFER_HOST, transfer_req(buf_id, OWN_HOST_FILL, OWN_SEQ_QUEUE), answer);
    req = transfer_req(buf_id, OWN_SEQ_QUEUE, OWN_HELD);
    req.set_len = 1'b1;
    req.len = mg_len_t'(ERROR_LEN);
    accepted(XFER_ARQ, req, answer);
    accepted(XFER_ARQ, transfer_req(buf_id, OWN_HELD, OWN_FREE), answer);

    // Same on the receive side
    req = alloc_req(CLASS_RX, OWN_RX_ASSEMBLY, 1);
    req.set_len = 1'b0;
    accepted(XFER_CS, req, answer);
    buf_id = answer.buf_id;
    accepted(XFER_CS, transfer_req(buf_id, OWN_RX_ASSEMBLY, OWN_FREE), answer);
    $display("tb_mg_buf: allocations without a length answered length 0");
  endtask

  // ---------------------------------------------------------------------------
  // Scrub against a write on the same word
  // ---------------------------------------------------------------------------

  int unsigned collisions;

  task automatic collision_case(input bit receive_side, input int unsigned delay);
    int unsigned      buf_id;
    int unsigned      word = 1;
    int unsigned      addr;
    macro_handle      macro;
    mg_buf_xfer_rsp_t answer;
    mg_buf_mem_rsp_t  response;
    logic [63:0]      fresh = {$urandom, $urandom};
    longint unsigned  start = cycle;
    longint unsigned  scrub_read = 0;
    longint unsigned  write_back = 0;
    mem_op            write = new();
    mg_owner_e        owner = receive_side ? OWN_RX_DELIVERY : OWN_HELD;
    mg_owner_e        writer = receive_side ? OWN_RX_ASSEMBLY : OWN_REFETCH;

    make_owned(owner, buf_id);
    addr = macro_addr(buf_id, word);
    macro = half_of(buf_id, 1'b0);
    @(negedge clk);
    macro.flip(addr, $urandom_range(HALF_W - 1));
    flipped[buf_id][word] = 1'b1;
    macro.accesses.delete();
    macro.record_accesses = 1'b1;

    // Wait for the scrub to read the word
    while (scrub_read == 0) begin
      @(posedge clk);
      #0.1;
      foreach (macro.accesses[index]) begin
        if (macro.accesses[index].addr == addr && !macro.accesses[index].write) begin
          scrub_read = macro.accesses[index].cycle;
        end
      end
      if (scrub_read == 0) macro.accesses.delete();
      if (cycle - start > scrub_bound(last_word(ERROR_LEN) + 1)) begin
        $fatal(1, "the scrub never read buf %0d word %0d", buf_id, word);
      end
    end

    // Take the buffer over and write the word at once
    clocks(delay);
    accepted(receive_side ? XFER_ARQ : XFER_HOST, transfer_req(buf_id, owner, writer), answer);
    write.port = receive_side ? MEM_CS_RX : MEM_HOST;
    write.request = '{buf_id: mg_buf_id_t'(buf_id), addr: BUF_ADDR_W'(word), write: 1'b1,
                      wdata: fresh};
    mem_queue[write.port].push_back(write);
    while (!write.taken) @(posedge clk);
    clocks(24);
    macro.record_accesses = 1'b0;

    // The write collided when it waited for the scrub write-back
    foreach (macro.accesses[index]) begin
      if (macro.accesses[index].addr == addr && macro.accesses[index].write && write_back == 0) begin
        write_back = macro.accesses[index].cycle;
      end
    end
    macro.accesses.delete();
    if (write_back != 0 && write.presented <= write_back) collisions++;
    read_word(MEM_HOST, buf_id, word, response);
    if (response.rdata != fresh) begin
      fail($sformatf("write %0d clocks after the scrub read of buf %0d word %0d was lost",
                     cycle - scrub_read, buf_id, word));
    end
    if (receive_side) begin
      accepted(XFER_CS, transfer_req(buf_id, OWN_RX_ASSEMBLY, OWN_FREE), answer);
    end else begin
      accepted(XFER_HOST, transfer_req(buf_id, OWN_REFETCH, OWN_HELD), answer);
      accepted(XFER_ARQ, transfer_req(buf_id, OWN_HELD, OWN_FREE), answer);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  int unsigned scale = 1;

  initial begin
    mg_buf_xfer_rsp_t answer;
    void'($value$plusargs("scale=%d", scale));
    xfer_req_valid = '0;
    xfer_req = '0;
    mem_req_valid = '0;
    mem_req = '0;
    $display("tb_mg_buf: %0d buffers in %0d pairs, quotas %0d/%0d/%0d", NUM_BUFS, BUF_PAIRS,
             BUFS_SEQ, BUFS_EXP, BUFS_RX);

    reset_and_init(1'b0);
    map_macros();
    check_counts("initialization");

    // Random traffic, then everything back
    random_traffic(150_000 * scale, 40, 1'b0);
    check_no_leak();
    check_counts("random traffic");
    if (ded_expected.size() != 0) fail("double error broadcasts still expected");

    // Reset in mid-traffic, from random memory, then traffic again
    random_traffic(20_000 + $urandom_range(20_000), 40, 1'b1);
    reset_and_init(1'b1);
    check_counts("reset");
    random_traffic(60_000 * scale, 90, 1'b0);
    check_no_leak();
    check_counts("traffic after reset");

    // Single and double errors in every owner state
    for (int owner = 0; owner < 8; owner++) begin
      error_case(mg_owner_e'(owner), 1'b0, 1'b0);
      error_case(mg_owner_e'(owner), 1'b1, 1'b0);
    end
    error_case(OWN_HELD, 1'b1, 1'b1);
    error_case(OWN_RX_DELIVERY, 1'b1, 1'b1);
    pending_release_case();
    refetch_send_case(OWN_SEQ_QUEUE);
    refetch_send_case(OWN_HELD);
    length_case();
    check_no_leak();
    check_counts("error cases");

    // Scrub against writes on one word, over a range of delays
    for (int unsigned delay = 0; delay < 8; delay++) begin
      collision_case(1'b0, delay);
      collision_case(1'b1, delay);
    end
    $display("tb_mg_buf: %0d of 16 writes waited for a scrub write-back of the same word",
             collisions);
    if (collisions == 0) fail("no write met the scrub on its word");
    check_no_leak();
    check_counts("scrub collisions");

    // The random traffic must have reached each special case
    $display("tb_mg_buf: releases pending on send %0d, on fetch %0d; fetch refused %0d, send refused %0d; quota %0d/%0d/%0d; ports together %0d; flips under a read %0d",
             hit_pending_send, hit_pending_fetch, hit_fetch_refused, hit_send_refused,
             hit_quota[0], hit_quota[1], hit_quota[2], hit_same_clock, hit_flip_in_read);
    if (hit_pending_send == 0 || hit_pending_fetch == 0 || hit_fetch_refused == 0
        || hit_quota[CLASS_SEQ] == 0 || hit_quota[CLASS_EXP] == 0 || hit_quota[CLASS_RX] == 0
        || hit_same_clock == 0) begin
      fail("random traffic missed a case it must reach");
    end

    if (errors == 0) begin
      $display("tb_mg_buf: %0d ownership requests checked against the model", model.requests);
      $display("TEST PASSED");
    end else begin
      $display("FATAL: tb_mg_buf: %0d errors", errors);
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
  int unsigned cover_corrected;
  int unsigned cover_double;
  int unsigned cover_refused;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt.sec_corrected) cover_corrected++;
      if (evt.ded_detected) cover_double++;
      if (evt.alloc_refused) cover_refused++;
    end
  end

  final begin
    $display("cover point tb_mg_buf.single_error_corrected %0.1f", cover_corrected != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_buf.double_error_reported %0.1f", cover_double != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_buf.allocation_refused %0.1f", cover_refused != 0 ? 100.0 : 0.0);
    $display("cover point tb_mg_buf.send_held_for_fetch %0.1f", cover_send_held != 0 ? 100.0 : 0.0);
  end

endmodule
