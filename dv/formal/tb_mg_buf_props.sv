// Frame store ownership properties under random traffic

module tb_mg_buf_props;
  import mg_pkg::*;

  localparam realtime PERIOD = 2.083ns;
  localparam longint unsigned WATCHDOG_CLOCKS = 1_000_000;
  localparam int unsigned PHASE_CLOCKS = 1500;
  localparam int unsigned REPORT_CLOCKS = 20_000;
  localparam int unsigned RESET_CLOCKS = 5;
  localparam int unsigned MIN_HITS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic scrub_enable = 1'b1;

  always #(PERIOD / 2) clk = !clk;

  // Design under test, with the properties bound inside it
  logic                                init_done;
  logic             [ MEM_CLIENTS-1:0] mem_req_valid;
  logic             [ MEM_CLIENTS-1:0] mem_req_ready;
  mg_buf_mem_req_t  [ MEM_CLIENTS-1:0] mem_req;
  logic             [ MEM_CLIENTS-1:0] mem_rsp_valid;
  mg_buf_mem_rsp_t  [ MEM_CLIENTS-1:0] mem_rsp;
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
  // Request generation
  // ---------------------------------------------------------------------------

  longint unsigned cycle = 0;
  bit              filling = 1'b1;
  bit              traffic = 1'b0;

  function automatic mg_owner_e any_owner();
    return mg_owner_e'($urandom_range(7));
  endfunction

  function automatic mg_owner_e held_owner();
    return mg_owner_e'($urandom_range(7, 1));
  endfunction

  // Pick a buffer that is being sent, if there is one
  function automatic mg_buf_id_t sending_buffer();
    int unsigned start = $urandom_range(NUM_BUFS - 1);
    for (int step = 0; step < NUM_BUFS; step++) begin
      int unsigned index = (start + step) % NUM_BUFS;
      if (u_buf.sending_q[index]) return mg_buf_id_t'(index);
    end
    return mg_buf_id_t'(start);
  endfunction

  // Build one request from the present owners, mostly one that can be taken
  function automatic mg_buf_xfer_req_t new_request();
    mg_buf_xfer_req_t request;
    int unsigned      pick = $urandom_range(99);
    int unsigned      alloc_share = filling ? 45 : 10;
    mg_buf_id_t       buf_id = mg_buf_id_t'($urandom_range(NUM_BUFS - 1));
    mg_owner_e        owner = u_buf.owner_q[buf_id];

    request = mg_buf_xfer_req_t'($urandom());
    request.buf_id = buf_id;
    request.set_len = $urandom_range(1);
    request.len = mg_len_t'($urandom());
    if (pick < alloc_share) begin
      request.op = BUF_OP_ALLOC;
      request.bclass = mg_buf_class_e'($urandom_range(99) < 3 ? 3 : $urandom_range(2));
      request.to_owner = $urandom_range(99) < 3 ? OWN_FREE : held_owner();
    end else if (pick < 80) begin
      request.op = BUF_OP_TRANSFER;
      request.from_owner = $urandom_range(99) < 85 ? owner : any_owner();
      if ($urandom_range(99) < (filling ? 25 : 55)) begin
        request.to_owner = OWN_FREE;
        if (owner == OWN_REFETCH && $urandom_range(1)) begin
          request.from_owner = u_buf.home_q[buf_id];
        end
      end else if ($urandom_range(99) < 20) begin
        request.to_owner = OWN_REFETCH;
      end else begin
        request.to_owner = held_owner();
      end
    end else if (pick < 90) begin
      request.op = BUF_OP_SEND_BEGIN;
    end else begin
      request.op = BUF_OP_SEND_END;
      request.buf_id = $urandom_range(99) < 80 ? sending_buffer() : buf_id;
    end
    return request;
  endfunction

  // Drive the ownership and memory ports, holding each request until taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_req_valid <= '0;
      mem_req_valid  <= '0;
    end else begin
      for (int client = 0; client < XFER_CLIENTS; client++) begin
        if (!xfer_req_valid[client] || xfer_req_ready[client]) begin
          xfer_req_valid[client] <= traffic && $urandom_range(99) < 60;
          xfer_req[client]       <= new_request();
        end
      end
      for (int client = 0; client < MEM_CLIENTS; client++) begin
        if (!mem_req_valid[client] || mem_req_ready[client]) begin
          mem_req_valid[client]  <= traffic && $urandom_range(99) < 20;
          mem_req[client]        <= '0;
          mem_req[client].buf_id <= mg_buf_id_t'($urandom_range(NUM_BUFS - 1));
          mem_req[client].addr   <= BUF_ADDR_W'($urandom());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cases the traffic must reach
  // ---------------------------------------------------------------------------

  int unsigned hit_alloc;
  int unsigned hit_quota_refused;
  int unsigned hit_list_empty;
  int unsigned hit_release_now;
  int unsigned hit_release_sending;
  int unsigned hit_release_fetched;
  int unsigned hit_send_end_frees;
  int unsigned hit_fetch_end_frees;
  bit          list_was_empty;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && init_done) begin
      if (u_buf.op_alloc) hit_alloc++;
      if (u_buf.op_valid && u_buf.op.op == BUF_OP_ALLOC && u_buf.free_pop_valid
          && !u_buf.quota_ok) begin
        hit_quota_refused++;
      end
      if (u_buf.free_count == '0 && !list_was_empty) hit_list_empty++;
      list_was_empty <= u_buf.free_count == '0;
      if (u_buf.op_free && u_buf.op.op == BUF_OP_TRANSFER && u_buf.op.to_owner == OWN_FREE) begin
        hit_release_now++;
      end
      if (u_buf.op_defer && u_buf.op_owner == OWN_REFETCH) hit_release_fetched++;
      if (u_buf.op_defer && u_buf.op_owner != OWN_REFETCH) hit_release_sending++;
      if (u_buf.op_free && u_buf.op_send_end) hit_send_end_frees++;
      if (u_buf.op_free && u_buf.op.op == BUF_OP_TRANSFER && u_buf.op.to_owner != OWN_FREE) begin
        hit_fetch_end_frees++;
      end
    end
  end

  task automatic report_hits();
    $display("cycle %0d: alloc %0d, quota refused %0d, list empty %0d, release now %0d", cycle,
             hit_alloc, hit_quota_refused, hit_list_empty, hit_release_now);
    $display(
        "cycle %0d: deferred while sending %0d, while fetched %0d, freed by send end %0d, by fetch end %0d",
        cycle, hit_release_sending, hit_release_fetched, hit_send_end_frees, hit_fetch_end_frees);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic run_traffic(int unsigned clocks);
    for (int unsigned clock = 0; clock < clocks; clock++) begin
      @(negedge clk);
      if (clock % PHASE_CLOCKS == 0) filling = !filling;
      if (clock % REPORT_CLOCKS == 0 && clock != 0) report_hits();
    end
  endtask

  task automatic wait_init();
    while (!init_done) @(negedge clk);
    $display("cycle %0d: initialization done", cycle);
  endtask

  initial begin
    int unsigned scale;
    int unsigned clocks;
    int unsigned missed;

    missed = 0;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    clocks = 60_000 * scale;

    // Reset, then traffic on every port
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    traffic = 1'b1;
    run_traffic(clocks / 2);

    // Reset in the middle of traffic, off the clock edge
    #(PERIOD / 3);
    rst_n = 1'b0;
    $display("cycle %0d: reset with traffic", cycle);
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    run_traffic(clocks / 2);
    traffic = 1'b0;
    repeat (10) @(negedge clk);

    // Require every case to have been reached
    report_hits();
    if (hit_alloc < MIN_HITS) missed++;
    if (hit_quota_refused < MIN_HITS) missed++;
    if (hit_list_empty < MIN_HITS) missed++;
    if (hit_release_now < MIN_HITS) missed++;
    if (hit_release_sending < MIN_HITS) missed++;
    if (hit_release_fetched < MIN_HITS) missed++;
    if (hit_send_end_frees < MIN_HITS) missed++;
    if (hit_fetch_end_frees < MIN_HITS) missed++;
    if (missed != 0) begin
      $fatal(1, "%0d cases were reached fewer than %0d times", missed, MIN_HITS);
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
