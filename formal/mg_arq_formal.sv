// Go-back-n proof harness

module mg_arq_formal
  import mg_pkg::*;
  import mg_arq_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(NUM_BUFS)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          us_tick_i,
    input mg_arq_cfg_t                   cfg_i,
    input logic             [      23:0] sender_timeout_us_i,
    input logic             [      23:0] plcw_floor_us_i,
    input mg_session_info_t              session_i,
    input logic                          session_reset_i,
    input logic                          session_end_i,
    input logic             [ESN0_W-1:0] esn0_i,
    input logic                          txq_valid_i,
    input mg_txq_t                       txq_i,
    input logic                          tx_done_ready_i,
    input logic                          rxq_ready_i,
    input logic                          rx_delivered_valid_i,
    input mg_rx_delivered_t              rx_delivered_i,
    input logic                          frame_req_ready_i,
    input logic                          frame_done_valid_i,
    input mg_frame_done_t                frame_done_i,
    input logic                          plcw_ready_i,
    input logic                          rx_frame_valid_i,
    input mg_rx_frame_t                  rx_frame_i,
    input logic                          rx_cw_valid_i,
    input logic             [  CW_W-1:0] rx_cw_i,
    input logic                          xfer_req_ready_i,
    input mg_buf_xfer_rsp_t              xfer_rsp_i,
    input logic                          ded_valid_i,
    input mg_buf_ded_t                   ded_i
);

  localparam int unsigned COUNT_W = $clog2(NUM_BUFS + 1);

  // Prove the unit with 3-bit sequence numbers and a largest window of 4
  localparam int unsigned PROOF_SEQ_BITS = 3;
  localparam logic [WINDOW_W-1:0] PROOF_WINDOW = WINDOW_W'(4);
  localparam int unsigned PROOF_SLOTS = 1 << PROOF_SEQ_BITS;
  localparam int unsigned PROOF_HELD = (BUFS_SEQ < PROOF_SLOTS) ? BUFS_SEQ : PROOF_SLOTS - 1;

  typedef logic [PROOF_SEQ_BITS-1:0] seq_t;

  // sequence distance b - a modulo the sequence space
  function automatic seq_t seq_diff(seq_t b, seq_t a);
    return b - a;
  endfunction

  logic                          txq_ready;
  logic                          tx_done_valid;
  mg_tx_done_t                   tx_done;
  logic                          rxq_valid;
  mg_rx_deliver_t                rxq;
  logic                          frame_req_valid;
  mg_frame_req_t                 frame_req;
  logic                          plcw_valid;
  logic             [  CW_W-1:0] plcw;
  logic                          rx_frame_ready;
  logic                          xfer_req_valid;
  mg_buf_xfer_req_t              xfer_req;
  logic                          xfer_rsp_valid;
  logic                          peer_esn0_valid;
  logic             [ESN0_W-1:0] peer_esn0;
  logic                          retx_limit;
  mg_seq_t                       vs;
  mg_seq_t                       va;
  mg_seq_t                       vr;
  mg_seq_t                       nr;
  mg_arq_evt_t                   evt;

  // Start in reset, and let reset return at any clock
  logic                          started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Hold the window at four frames
  always_comb begin
    assume (cfg_i.window == PROOF_WINDOW);
  end

  // Track the framing unit and the host, which answer only what they hold
  logic       sending_q;
  mg_buf_id_t sending_buf_q;
  logic       handed_q;
  mg_buf_id_t handed_buf_q;
  logic       xfer_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q     <= 1'b0;
      sending_buf_q <= '0;
      handed_q      <= 1'b0;
      handed_buf_q  <= '0;
      xfer_taken_q  <= 1'b0;
    end else begin
      if (frame_done_valid_i) begin
        sending_q <= 1'b0;
      end
      if (frame_req_valid && frame_req_ready_i) begin
        sending_q     <= 1'b1;
        sending_buf_q <= frame_req.buf_id;
      end
      if (rx_delivered_valid_i) begin
        handed_q <= 1'b0;
      end
      if (rxq_valid && rxq_ready_i) begin
        handed_q     <= 1'b1;
        handed_buf_q <= rxq.buf_id;
      end
      xfer_taken_q <= xfer_req_valid && xfer_req_ready_i;
    end
  end

  always_comb begin
    if (frame_done_valid_i) begin
      assume (sending_q && frame_done_i.buf_id == sending_buf_q);
    end
    if (rx_delivered_valid_i) begin
      assume (handed_q && rx_delivered_i.buf_id == handed_buf_q);
    end
  end

  // Answer every ownership request in the next clock, as the frame store does
  assign xfer_rsp_valid = xfer_taken_q;

  always_comb begin
    assume (xfer_rsp_i.ok);
  end

  // Give the unit only buffers it does not hold, within the receive quota
  logic [NUM_BUFS-1:0] held;
  logic [NUM_BUFS-1:0] rx_held;
  logic [ COUNT_W-1:0] rx_count;

  assign held    = u_dut.u_props.held_q;
  assign rx_held = u_dut.u_props.rx_held_q;

  always_comb begin
    rx_count = '0;
    for (int index = 0; index < NUM_BUFS; index++) begin
      rx_count += COUNT_W'(rx_held[index]);
    end
  end

  always_comb begin
    if (txq_valid_i) begin
      assume (txq_i.buf_id < BUF_ID_W'(NUM_BUFS) && !held[txq_i.buf_id[SLOT_W-1:0]]);
    end
    if (rx_frame_valid_i) begin
      assume (rx_frame_i.buf_id < BUF_ID_W'(NUM_BUFS) && !held[rx_frame_i.buf_id[SLOT_W-1:0]]
              && rx_count < COUNT_W'(BUFS_RX));
    end
    if (txq_valid_i && rx_frame_valid_i) begin
      assume (txq_i.buf_id != rx_frame_i.buf_id);
    end
  end

  // Invariants of the sender that the induction needs
  localparam seq_t HALF = seq_t'(1 << (PROOF_SEQ_BITS - 1));

  seq_t tx_vc;
  seq_t tx_va;
  seq_t tx_ns;
  seq_t tx_vs;
  seq_t tx_vt;
  logic    tx_flushing;
  logic    tx_stopped;
  logic    tx_offered;
  logic    tx_busy;
  mg_frame_req_t tx_frame;
  seq_t    tx_frame_seq;
  seq_t    frame_req_seq;

  assign tx_vc = u_dut.u_tx.state_q.vc;
  assign tx_va = u_dut.u_tx.state_q.va;
  assign tx_ns = u_dut.u_tx.state_q.ns;
  assign tx_vs = u_dut.u_tx.state_q.vs;
  assign tx_vt = u_dut.u_tx.state_q.vt;
  assign tx_flushing = u_dut.u_tx.state_q.flushing;
  assign tx_stopped = u_dut.u_props.stopped;
  assign tx_offered = u_dut.u_tx.state_q.req == 2'd1;
  assign tx_busy = u_dut.u_tx.state_q.req != 2'd0;
  assign tx_frame = u_dut.u_tx.state_q.req_frame;
  assign tx_frame_seq = seq_t'(tx_frame.seq);
  assign frame_req_seq = seq_t'(frame_req.seq);

  lemma_tx_states :
  assert property (@(posedge clk_i)
      !rst_ni || u_dut.u_tx.state_q.req != 2'd3 && u_dut.u_tx.state_q.done != 2'd3);
  lemma_tx_order :
  assert property (@(posedge clk_i) !rst_ni || tx_flushing || seq_diff(
      tx_va, tx_vc
  ) <= seq_diff(
      tx_vt, tx_vc
  ) && seq_diff(
      tx_ns, tx_va
  ) <= seq_diff(
      tx_vs, tx_va
  ) && seq_diff(
      tx_vs, tx_va
  ) <= seq_diff(
      tx_vt, tx_va
  ));
  lemma_tx_held :
  assert property (@(posedge clk_i) !rst_ni || seq_diff(tx_vt, tx_vc) <= seq_t'(PROOF_HELD));
  lemma_tx_request :
  assert property (@(posedge clk_i)
      !rst_ni || !(tx_busy && tx_frame.ftype == FRAME_SEQ && !tx_flushing)
      || seq_diff(
      tx_frame_seq, tx_va
  ) <= seq_diff(
      tx_vs, tx_va
  ) || seq_diff(
      tx_frame_seq, tx_va
  ) >= HALF);
  lemma_tx_new_queued :
  assert property (@(posedge clk_i)
      !rst_ni || tx_flushing || !(tx_offered && tx_frame.ftype == FRAME_SEQ && tx_frame_seq == tx_vs)
      || tx_vs != tx_vt);
  lemma_tx_near :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped
      || (!u_dut.u_props.last_valid_q
          || seq_diff(
      tx_vs, u_dut.u_props.last_seq_q
  ) - 1'b1 < seq_t'(PROOF_WINDOW + 2)) && (!u_dut.u_tx.state_q.pending || 32'(seq_t'(seq_diff(
      tx_vs, u_dut.u_props.back_point_q
  ) - 1'b1)) < 32'(2 * PROOF_WINDOW)) && (!(tx_busy && tx_frame.ftype == FRAME_SEQ) || seq_diff(
      tx_vs, tx_frame_seq
  ) <= seq_t'(PROOF_WINDOW)));
  lemma_tx_offer_ns :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped || !(tx_offered && tx_frame.ftype == FRAME_SEQ)
      || tx_frame_seq == tx_ns || u_dut.u_props.back_exempt_q
      || tx_ns == tx_va && (tx_frame_seq == tx_va || seq_diff(
      tx_frame_seq, tx_va
  ) >= HALF));
  lemma_tx_pending :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped || !u_dut.u_tx.state_q.pending
      || tx_ns != tx_vs && !u_dut.u_props.back_passed);
  lemma_tx_fresh :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped || u_dut.u_props.last_valid_q || tx_ns == tx_va && tx_vs == tx_va);
  lemma_tx_next :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped || !u_dut.u_props.last_valid_q
      || seq_diff(
      tx_ns, tx_va
  ) <= u_dut.u_props.limit_ahead);
  lemma_tx_offer_next :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped || !u_dut.u_props.last_valid_q || u_dut.u_props.back_exempt_q
      || !(tx_offered && tx_frame.ftype == FRAME_SEQ)
      || u_dut.u_props.request_ahead <= u_dut.u_props.limit_ahead
      || u_dut.u_props.request_behind);
  lemma_tx_back :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped || !u_dut.u_tx.state_q.pending || u_dut.u_props.back_passed
      || seq_diff(
      tx_ns, tx_va
  ) <= u_dut.u_props.back_ahead);
  lemma_tx_offer_back :
  assert property (@(posedge clk_i)
      !rst_ni || tx_stopped || !u_dut.u_tx.state_q.pending || u_dut.u_props.back_exempt_q
      || !(tx_offered && tx_frame.ftype == FRAME_SEQ)
      || u_dut.u_props.request_ahead <= u_dut.u_props.back_ahead
      || u_dut.u_props.request_behind);

`ifdef MG_ARQ_LEAD
  // Run a lossless committed session for the first LEAD_CLOCKS clocks, so
  // that the free clocks after it start close to sequence wrap. The lead
  // offers a frame on both queues whenever it can, answers everything in the
  // next clock and takes the lowest free buffer for the sender and the
  // highest for the receiver. It only narrows the inputs, so every trace it
  // allows is a trace of the free harness. With MG_ARQ_LEAD_RX the lead
  // sends nothing, because the sender's transfers would hold up the
  // receiver's on the one frame-store port.
  localparam int unsigned LEAD_CLOCKS = `MG_ARQ_LEAD;

  logic [5:0]  lead_clock_q = '0;
  logic        leading;
  mg_session_t lead_session;
  seq_t        lead_peer_vr_q;
  logic [NUM_BUFS-1:0] lead_free;
  logic [COUNT_W-1:0]  lead_free_count;
  mg_buf_id_t  lead_low;
  mg_buf_id_t  lead_high;

  always_ff @(posedge clk_i) begin
    if (lead_clock_q != '1) lead_clock_q <= lead_clock_q + 1'b1;
    lead_session <= lead_session;
  end

  assign leading = 32'(lead_clock_q) < LEAD_CLOCKS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_peer_vr_q <= '0;
    end else if (frame_done_valid_i && frame_req_seq == lead_peer_vr_q) begin
      lead_peer_vr_q <= lead_peer_vr_q + 1'b1;
    end
  end

  // Find the lowest and highest free buffer
  always_comb begin
    lead_free = ~held;
    lead_free_count = '0;
    lead_low = '0;
    lead_high = '0;
    for (int index = NUM_BUFS - 1; index >= 0; index--) begin
      if (lead_free[index]) lead_low = BUF_ID_W'(index);
    end
    for (int index = 0; index < NUM_BUFS; index++) begin
      if (lead_free[index]) lead_high = BUF_ID_W'(index);
      lead_free_count += COUNT_W'(lead_free[index]);
    end
  end

  always_comb begin
    if (leading) begin
      if (started_q) assume (rst_ni);
      assume (session_i.active && session_i.committed && session_i.full_duplex
              && session_i.session == lead_session);
      assume (!session_end_i && !session_reset_i && !us_tick_i && !ded_valid_i);
      assume (tx_done_ready_i && rxq_ready_i && xfer_req_ready_i && frame_req_ready_i);
      assume (frame_done_valid_i == sending_q && rx_delivered_valid_i == handed_q);
      assume (rx_cw_valid_i == (lead_peer_vr_q != seq_t'(va)));
`ifdef MG_ARQ_LEAD_RX
      assume (!txq_valid_i);
`else
      assume (txq_valid_i == (lead_free_count != '0));
`endif
      assume (rx_frame_valid_i == (lead_free_count >= COUNT_W'(2) && rx_count < COUNT_W'(BUFS_RX)));
      if (txq_valid_i) begin
        assume (txq_i.ftype == FRAME_SEQ && txq_i.buf_id == lead_low);
      end
      if (frame_done_valid_i) begin
        assume (!frame_done_i.aborted);
      end
      if (rx_delivered_valid_i) begin
        assume (rx_delivered_i.ok);
      end
      if (rx_cw_valid_i) begin
        assume (rx_cw_i == {
          CW_PLCW, lead_session, mg_seq_t'(lead_peer_vr_q), mg_seq_t'(lead_peer_vr_q), 1'b0, 7'd0
        });
      end
      if (rx_frame_valid_i) begin
        assume (rx_frame_i.ftype == FRAME_SEQ && rx_frame_i.buf_id == lead_high
                && rx_frame_i.session == lead_session && seq_t'(rx_frame_i.seq) == seq_t'(vr));
      end
    end
  end
`endif

`ifdef MG_ARQ_WRAP
  // Find the first clocks at which V(S), V(A), V(C), V(R) and N(R) pass the
  // top of the sequence space
  logic [4:0] wrapped_q;
  seq_t [4:0] last_q;
  seq_t [4:0] pointer;

  assign pointer = {tx_vc, seq_t'(nr), seq_t'(vr), seq_t'(va), seq_t'(vs)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q <= '0;
      last_q    <= '0;
    end else begin
      last_q <= pointer;
      for (int index = 0; index < 5; index++) begin
        if (last_q[index] == '1 && pointer[index] == '0) wrapped_q[index] <= 1'b1;
      end
    end
  end

  // Cover only the wraps that each harness reaches within its depth
`ifdef MG_ARQ_LEAD_RX
  wrap_vr :
  cover property (@(posedge clk_i) rst_ni && wrapped_q[2]);
  wrap_nr :
  cover property (@(posedge clk_i) rst_ni && wrapped_q[3]);
`else
  wrap_vs :
  cover property (@(posedge clk_i) rst_ni && wrapped_q[0]);
`ifdef MG_ARQ_LEAD
  wrap_va :
  cover property (@(posedge clk_i) rst_ni && wrapped_q[1]);
  wrap_vc :
  cover property (@(posedge clk_i) rst_ni && wrapped_q[4]);
`endif
`endif
`endif

`ifdef MG_ARQ_RECEIVER_ENV
  // Give the receiver a record only in a buffer it does not hold, and only
  // while it holds fewer frames than the receive quota. The frame store's
  // quota and free list guarantee both as long as the unit frees nothing it
  // still holds, which the buffer checks cover. Stating them on the
  // receiver's own tables keeps the buffer transfers out of this proof.
  logic rx_record_fresh;
  logic [31:0] rx_frames_held;

  always_comb begin
    rx_record_fresh = 1'b1;
    for (int slot = 0; slot < RX_SLOTS; slot++) begin
      if (u_dut.u_rx.held[slot] && u_dut.u_rx.rx_table_q[slot].buf_id == rx_frame_i.buf_id) begin
        rx_record_fresh = 1'b0;
      end
    end
    for (int slot = 0; slot < RX_EXP_SLOTS; slot++) begin
      if (u_dut.u_rx.exp_held[slot] && u_dut.u_rx.exp_table_q[slot].buf_id == rx_frame_i.buf_id) begin
        rx_record_fresh = 1'b0;
      end
    end
    if (u_dut.u_rx.state_q.dlv != 2'd0 && u_dut.u_rx.state_q.dlv_item.buf_id == rx_frame_i.buf_id) begin
      rx_record_fresh = 1'b0;
    end
    rx_frames_held = 32'(u_dut.u_rx.count) + 32'(u_dut.u_rx.state_q.exp_count);
  end

  always_comb begin
    if (rx_frame_valid_i) begin
      assume (rx_record_fresh && rx_frames_held < BUFS_RX);
    end
  end
`endif

  // Invariants of the receiver that the induction needs
  lemma_rx_head_seq :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_rx.head_busy
      || u_dut.u_rx.state_q.dlv_item.seq == u_dut.u_rx.state_q.nr);
  lemma_rx_head_held :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_rx.head_busy || u_dut.u_rx.count != '0);
  lemma_rx_item_type :
  assert property (@(posedge clk_i)
      !rst_ni || u_dut.u_rx.state_q.dlv == 2'd0
      || (u_dut.u_rx.state_q.dlv_item.ftype == FRAME_EXP) == u_dut.u_rx.state_q.dlv_exp);
  lemma_rx_states :
  assert property (@(posedge clk_i)
      !rst_ni || u_dut.u_rx.state_q.dlv != 2'd3
      && 32'(u_dut.u_rx.state_q.exp_count) <= RX_EXP_SLOTS);

  for (genvar slot = 0; slot < RX_SLOTS; slot++) begin : g_rx_slot
    for (genvar other = slot + 1; other < RX_SLOTS; other++) begin : g_other
      lemma_rx_distinct :
      assert property (@(posedge clk_i)
          !rst_ni || !(u_dut.u_rx.held[slot] && u_dut.u_rx.held[other])
          || u_dut.u_rx.rx_table_q[slot].buf_id != u_dut.u_rx.rx_table_q[other].buf_id);
    end
  end

  // Invariants of the buffer transfers that the induction needs
  localparam int unsigned TX_SLOTS = 1 << PROOF_SEQ_BITS;

  logic [NUM_BUFS-1:0] free_noted;
  logic [NUM_BUFS-1:0] host_holds;
  logic                xfer_consistent;
  logic                sent_consistent;
  logic                accepted_consistent;
  logic                issue_consistent;
  mg_buf_id_t          issue_buf;
  xfer_op_e            issue_op;
  xfer_op_e            issue_table_op;
  seq_t                rx_head_offset;

  assign issue_buf = u_dut.u_xfer.issue_q.buf_id;
  assign issue_op = u_dut.u_xfer.issue_q.op;
  assign issue_table_op = u_dut.u_xfer.op_q[issue_buf[SLOT_W-1:0]];

  always_comb begin
    xfer_consistent = 1'b1;
    for (int index = 0; index < NUM_BUFS; index++) begin
      free_noted[index] = u_dut.u_xfer.op_q[index] == XOP_SEQ_FREE
                       || u_dut.u_xfer.op_q[index] == XOP_EXP_FREE
                       || u_dut.u_xfer.tx_set_q && 32'(u_dut.u_xfer.tx_buf_q) == index
                       || u_dut.u_xfer.exp_set_q && 32'(u_dut.u_xfer.exp_buf_q) == index;
      host_holds[index] = u_dut.u_rx.state_q.dlv == 2'd2
                       && 32'(u_dut.u_rx.state_q.dlv_item.buf_id) == index;
      if (32'(u_dut.u_xfer.op_q[index]) > 32'(XOP_EXP_FREE)) xfer_consistent = 1'b0;
      if (u_dut.u_xfer.op_q[index] == XOP_ACCEPT && !rx_held[index]) xfer_consistent = 1'b0;
    end
    if (u_dut.u_xfer.tx_set_q && u_dut.u_xfer.tx_op_q != XOP_SEQ_FREE) xfer_consistent = 1'b0;
    if (u_dut.u_xfer.rx_set_q) begin
      if (u_dut.u_xfer.rx_op_q != XOP_ACCEPT && u_dut.u_xfer.rx_op_q != XOP_DROP) begin
        xfer_consistent = 1'b0;
      end
      if (u_dut.u_xfer.rx_op_q == XOP_ACCEPT
          && (u_dut.u_xfer.rx_buf_q >= BUF_ID_W'(NUM_BUFS)
              || !rx_held[u_dut.u_xfer.rx_buf_q[SLOT_W-1:0]]
              || u_dut.u_xfer.op_q[u_dut.u_xfer.rx_buf_q[SLOT_W-1:0]] != XOP_NONE
              || u_dut.u_xfer.release_q[u_dut.u_xfer.rx_buf_q[SLOT_W-1:0]]
              || u_dut.rx_release[u_dut.u_xfer.rx_buf_q[SLOT_W-1:0]])) begin
        xfer_consistent = 1'b0;
      end
    end

    issue_consistent = !(u_dut.u_xfer.issue_q.issue && u_dut.u_xfer.issue_q.waiting)
                    && u_dut.u_xfer.issue_q.waiting == xfer_taken_q;
    if (u_dut.u_xfer.issue_q.issue
        && (issue_buf >= BUF_ID_W'(NUM_BUFS) || issue_op == XOP_NONE
            || !(issue_table_op == issue_op
                 || issue_op == XOP_ACCEPT && issue_table_op == XOP_DROP))) begin
      issue_consistent = 1'b0;
    end

    // Frames the sender has sent have their buffers marked sent
    sent_consistent = tx_flushing || seq_diff(tx_va, tx_vc) <= seq_diff(tx_vs, tx_vc)
                   && seq_diff(tx_vs, tx_vc) <= seq_diff(tx_vt, tx_vc);
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if ((!tx_flushing && seq_diff(seq_t'(slot), tx_vc) < seq_diff(tx_vs, tx_vc)
           || seq_diff(seq_t'(slot), tx_vc) < seq_diff(tx_va, tx_vc)
           && seq_diff(tx_va, tx_vc) <= seq_diff(tx_vt, tx_vc))
          && !u_dut.u_props.sent_q[u_dut.u_tx.seq_table_q[slot].buf_id[SLOT_W-1:0]]) begin
        sent_consistent = 1'b0;
      end
    end
    if (tx_offered && tx_frame.ftype == FRAME_SEQ && tx_frame_seq == tx_vs
        && (tx_vs == tx_vt || tx_frame.buf_id != u_dut.u_tx.seq_table_q[tx_vs].buf_id)) begin
      sent_consistent = 1'b0;
    end

    // Frames waiting for delivery are marked accepted
    accepted_consistent = 1'b1;
    for (int slot = 0; slot < RX_SLOTS; slot++) begin
      rx_head_offset = seq_t'(slot) - seq_t'(u_dut.u_rx.state_q.nr[1:0]);
      if (u_dut.u_rx.held[slot]
          && !(rx_head_offset[1:0] == '0 && u_dut.u_rx.head_busy && u_dut.u_rx.state_q.dlv == 2'd2)
          && !u_dut.u_props.accepted_q[u_dut.u_rx.rx_table_q[slot].buf_id[SLOT_W-1:0]]) begin
        accepted_consistent = 1'b0;
      end
    end
    for (int entry = 0; entry < RX_EXP_SLOTS; entry++) begin
      if (u_dut.u_rx.exp_held[entry]
          && !u_dut.u_props.accepted_q[u_dut.u_rx.exp_table_q[entry].buf_id[SLOT_W-1:0]]) begin
        accepted_consistent = 1'b0;
      end
    end
    if (u_dut.u_rx.state_q.dlv == 2'd1
        && !u_dut.u_props.accepted_q[u_dut.u_rx.state_q.dlv_item.buf_id[SLOT_W-1:0]]) begin
      accepted_consistent = 1'b0;
    end
  end

  lemma_buf_xfer :
  assert property (@(posedge clk_i) !rst_ni || xfer_consistent && issue_consistent);
  lemma_buf_sent :
  assert property (@(posedge clk_i) !rst_ni || sent_consistent);
  lemma_buf_done :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_props.done_q == free_noted);
  lemma_buf_host :
  assert property (@(posedge clk_i)
      !rst_ni || u_dut.u_props.host_q == host_holds
      && handed_q == (u_dut.u_rx.state_q.dlv == 2'd2)
      && (!handed_q || handed_buf_q == u_dut.u_rx.state_q.dlv_item.buf_id)
      && sending_q == (u_dut.u_tx.state_q.req == 2'd2)
      && (!sending_q || sending_buf_q == tx_frame.buf_id));
  lemma_buf_accepted :
  assert property (@(posedge clk_i) !rst_ni || accepted_consistent);
  lemma_buf_head :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_rx.head_busy
      || u_dut.u_rx.rx_table_q[u_dut.u_rx.state_q.nr[1:0]].buf_id
      == u_dut.u_rx.state_q.dlv_item.buf_id);
  lemma_buf_held :
  assert property (@(posedge clk_i)
      !rst_ni || (rx_held & ~held) == '0
      && (u_dut.u_props.accepted_q & ~rx_held) == '0
      && (u_dut.u_props.done_q & ~(held & ~rx_held)) == '0);
  lemma_buf_status :
  assert property (@(posedge clk_i)
      !rst_ni || (!u_dut.u_tx.state_q.exp_sent
                  || u_dut.u_tx.state_q.exp_sent_item.status inside {TXD_SENT, TXD_DROPPED})
      && (u_dut.u_tx.state_q.done != 2'd2
          || u_dut.u_tx.state_q.done_item.status inside {TXD_SENT, TXD_DROPPED})
      && (u_dut.u_tx.state_q.done != 2'd1
          || u_dut.u_tx.state_q.done_item.status inside {TXD_ACKED, TXD_UNCONFIRMED}));
  lemma_buf_flushed :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_tx.state_q.reset_pending || tx_flushing
      || tx_vc == tx_vt && u_dut.u_tx.state_q.exp_count == '0 && !u_dut.u_tx.state_q.exp_sent
      && u_dut.u_tx.state_q.done == 2'd0 && u_dut.u_tx.state_q.req == 2'd0);
  lemma_buf_queues :
  assert property (@(posedge clk_i)
      !rst_ni || 32'(u_dut.u_tx.state_q.exp_count) <= EXP_SLOTS
      && (!(tx_offered && tx_frame.ftype == FRAME_EXP) || u_dut.u_tx.state_q.exp_count != '0
          && tx_frame.buf_id == u_dut.u_tx.exp_table_q[u_dut.u_tx.state_q.exp_head].buf_id));

  // The completion slot of a sent EXP frame holds one frame, so no other EXP
  // frame is offered or sent while it is full
  lemma_buf_exp_one :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_tx.state_q.exp_sent || u_dut.u_tx.state_q.req == 2'd0
      || tx_frame.ftype != FRAME_EXP);

`ifdef MG_ARQ_EXP_ONLY
  // Send EXP frames alone in one committed session, reset once at the start
  logic exp_only_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    exp_only_started_q <= started_q;
  end

  always_comb begin
    if (exp_only_started_q) assume (rst_ni);
    assume (session_i.active && session_i.committed && session_i.full_duplex);
    assume (!session_end_i && !session_reset_i);
    assume (!rx_frame_valid_i && !rx_cw_valid_i && !ded_valid_i);
    if (txq_valid_i) assume (txq_i.ftype == FRAME_EXP);
  end
`endif

`ifdef MG_ARQ_PROGRESS
  // Run a committed full-duplex session with a lossless peer and bounded
  // answers: the framing unit takes a request within REQ_WAIT clocks and
  // finishes it within DONE_WAIT, the peer acknowledges every frame it has
  // within ACK_WAIT, and no timer ticks. SEQ frames only.
  localparam int unsigned REQ_WAIT = 2;
  localparam int unsigned DONE_WAIT = 2;
  localparam int unsigned ACK_WAIT = 2;
  localparam int unsigned SEND_BOUND = 6;

  // Pick any session number and keep it
  mg_session_t session_number;

  always_ff @(posedge clk_i) begin
    session_number <= session_number;
  end

  seq_t    peer_vr_q;
  logic [3:0] req_age_q;
  logic [3:0] done_age_q;
  logic [3:0] ack_age_q;
  logic [7:0] queued_age_q;
  seq_t    last_vs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_vr_q    <= '0;
      req_age_q    <= '0;
      done_age_q   <= '0;
      ack_age_q    <= '0;
      queued_age_q <= '0;
      last_vs_q    <= '0;
    end else begin
      if (frame_done_valid_i && frame_req_seq == peer_vr_q) begin
        peer_vr_q <= peer_vr_q + 1'b1;
      end
      req_age_q    <= (frame_req_valid && !frame_req_ready_i) ? req_age_q + 1'b1 : '0;
      done_age_q   <= (sending_q && !frame_done_valid_i) ? done_age_q + 1'b1 : '0;
      ack_age_q    <= (peer_vr_q != va && !rx_cw_valid_i) ? ack_age_q + 1'b1 : '0;
      queued_age_q <= (vs != u_dut.u_tx.state_q.vt && vs == last_vs_q) ? queued_age_q + 1'b1 : '0;
      last_vs_q    <= vs;
    end
  end

  always_comb begin
    assume (session_i.active && session_i.committed && session_i.full_duplex
            && session_i.session == session_number);
    assume (!session_end_i && !session_reset_i && !us_tick_i);
    assume (!rx_frame_valid_i && !rx_delivered_valid_i && !ded_valid_i);
    assume (tx_done_ready_i);
    if (txq_valid_i) begin
      assume (txq_i.ftype == FRAME_SEQ);
    end
    if (frame_done_valid_i) begin
      assume (!frame_done_i.aborted);
    end
    if (rx_cw_valid_i) begin
      assume (rx_cw_i == {
        CW_PLCW, session_number, mg_seq_t'(peer_vr_q), mg_seq_t'(peer_vr_q), 1'b0, 7'd0
      });
    end
    if (frame_req_valid && req_age_q >= 4'(REQ_WAIT)) begin
      assume (frame_req_ready_i);
    end
    if (sending_q && done_age_q >= 4'(DONE_WAIT)) begin
      assume (frame_done_valid_i);
    end
    if (peer_vr_q != va && ack_age_q >= 4'(ACK_WAIT)) begin
      assume (rx_cw_valid_i);
    end
  end

  // Tie the sender to the lossless peer
  lemma_progress_env :
  assert property (@(posedge clk_i)
      !rst_ni || req_age_q <= 4'(REQ_WAIT) && done_age_q <= 4'(DONE_WAIT)
      && ack_age_q <= 4'(ACK_WAIT)
      && sending_q == (u_dut.u_tx.state_q.req == 2'd2)
      && (!sending_q || sending_buf_q == frame_req.buf_id));
  lemma_progress_peer :
  assert property (@(posedge clk_i)
      !rst_ni || tx_ns == tx_vs && !u_dut.u_tx.state_q.pending && !u_dut.u_tx.state_q.flushing
      && !u_dut.u_tx.state_q.reset_pending && u_dut.u_tx.state_q.exp_count == '0
      && peer_vr_q == (sending_q ? tx_vs - 1'b1 : tx_vs)
      && (!tx_busy || frame_req.ftype == FRAME_SEQ && frame_req_seq == tx_vs - (sending_q ? 1'b1 : 1'b0))
      && (!u_dut.plcw_valid_q || u_dut.plcw_q.nr == u_dut.plcw_q.vr && !u_dut.plcw_q.retransmit
          && seq_diff(
      seq_t'(u_dut.plcw_q.nr), tx_va
  ) <= seq_diff(
      peer_vr_q, tx_va
  )));

  // A queued frame waits no longer than the bound for its first request
  progress_first_send :
  assert property (@(posedge clk_i) !rst_ni || queued_age_q <= 8'(SEND_BOUND));
`endif

  mg_arq #(
      .SEQ_BITS  (PROOF_SEQ_BITS),
      .MAX_WINDOW(32'(PROOF_WINDOW))
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .us_tick_i           (us_tick_i),
      .cfg_i               (cfg_i),
      .sender_timeout_us_i (sender_timeout_us_i),
      .plcw_floor_us_i     (plcw_floor_us_i),
      .session_i           (session_i),
      .session_reset_i     (session_reset_i),
      .session_end_i       (session_end_i),
      .esn0_i              (esn0_i),
      .txq_valid_i         (txq_valid_i),
      .txq_ready_o         (txq_ready),
      .txq_i               (txq_i),
      .tx_done_valid_o     (tx_done_valid),
      .tx_done_ready_i     (tx_done_ready_i),
      .tx_done_o           (tx_done),
      .rxq_valid_o         (rxq_valid),
      .rxq_ready_i         (rxq_ready_i),
      .rxq_o               (rxq),
      .rx_delivered_valid_i(rx_delivered_valid_i),
      .rx_delivered_i      (rx_delivered_i),
      .frame_req_valid_o   (frame_req_valid),
      .frame_req_ready_i   (frame_req_ready_i),
      .frame_req_o         (frame_req),
      .frame_done_valid_i  (frame_done_valid_i),
      .frame_done_i        (frame_done_i),
      .plcw_valid_o        (plcw_valid),
      .plcw_ready_i        (plcw_ready_i),
      .plcw_o              (plcw),
      .rx_frame_valid_i    (rx_frame_valid_i),
      .rx_frame_ready_o    (rx_frame_ready),
      .rx_frame_i          (rx_frame_i),
      .rx_cw_valid_i       (rx_cw_valid_i),
      .rx_cw_i             (rx_cw_i),
      .xfer_req_valid_o    (xfer_req_valid),
      .xfer_req_ready_i    (xfer_req_ready_i),
      .xfer_req_o          (xfer_req),
      .xfer_rsp_valid_i    (xfer_rsp_valid),
      .xfer_rsp_i          (xfer_rsp_i),
      .ded_valid_i         (ded_valid_i),
      .ded_buf_i           (ded_i.buf_id),
      .peer_esn0_valid_o   (peer_esn0_valid),
      .peer_esn0_o         (peer_esn0),
      .retx_limit_o        (retx_limit),
      .vs_o                (vs),
      .va_o                (va),
      .vr_o                (vr),
      .nr_o                (nr),
      .evt_o               (evt)
  );

endmodule
