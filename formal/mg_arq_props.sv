// Go-back-n properties

`include "mg_assert.svh"

module mg_arq_props
  import mg_pkg::*;
  import mg_arq_pkg::*;
#(
    parameter  int unsigned SEQ_BITS = SEQ_W,
    localparam int unsigned SLOT_W   = $clog2(NUM_BUFS),
    localparam int unsigned TX_SLOTS = (SEQ_SLOTS < (1 << SEQ_BITS)) ? SEQ_SLOTS : (1 << SEQ_BITS)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       session_reset_i,
    // sender
    input logic             [           WINDOW_W-1:0] window,
    input logic                                       tx_flushing,
    input logic                                       tx_reset_pending,
    input logic                                       tx_pending,
    input logic                                       tx_go_back,
    input logic                                       tx_limit_hit,
    input logic             [           SEQ_BITS-1:0] tx_resume,
    input logic                                       txq_valid_i,
    input logic                                       txq_ready_o,
    input mg_txq_t                                    txq_i,
    input logic                                       tx_done_valid_o,
    input mg_tx_done_t                                tx_done_o,
    input logic                                       frame_req_valid_o,
    input logic                                       frame_req_ready_i,
    input mg_frame_req_t                              frame_req_o,
    input logic             [           SEQ_BITS-1:0] vs_o,
    input logic             [           SEQ_BITS-1:0] va_o,
    input logic                                       tx_done_ready_i,
    // sender tables and completions
    input logic             [           SEQ_BITS-1:0] tx_vc,
    input logic             [           SEQ_BITS-1:0] tx_vt,
    input seq_entry_t       [           TX_SLOTS-1:0] tx_seq_table,
    input exp_entry_t       [          EXP_SLOTS-1:0] tx_exp_table,
    input logic             [  $clog2(EXP_SLOTS)-1:0] tx_exp_head,
    input logic             [$clog2(EXP_SLOTS+1)-1:0] tx_exp_count,
    input logic                                       tx_sending,
    input logic                                       tx_exp_sent,
    input mg_tx_done_t                                tx_exp_sent_item,
    // receiver
    input logic                                       rx_accept,
    input logic                                       rx_rewind,
    input logic                                       rx_ending,
    input logic                                       rx_dlv_current,
    input logic                                       rx_xfer_set,
    input logic                                       rx_xfer_accept,
    input mg_buf_id_t                                 rx_xfer_buf,
    input logic                                       rx_frame_valid_i,
    input logic                                       rx_frame_ready_o,
    input mg_rx_frame_t                               rx_frame_i,
    input logic                                       rxq_valid_o,
    input logic                                       rxq_ready_i,
    input mg_rx_deliver_t                             rxq_o,
    input logic             [           SEQ_BITS-1:0] vr_o,
    input logic             [           SEQ_BITS-1:0] nr_o,
    input logic                                       rx_delivered_valid_i,
    input mg_rx_delivered_t                           rx_delivered_i,
    // receiver tables and releases
    input logic             [           RX_SLOTS-1:0] rx_held,
    input rx_entry_t        [           RX_SLOTS-1:0] rx_table,
    input logic             [       RX_EXP_SLOTS-1:0] rx_exp_held,
    input exp_entry_t       [       RX_EXP_SLOTS-1:0] rx_exp_table,
    input logic                                       rx_dlv_busy,
    input logic             [           NUM_BUFS-1:0] rx_release,
    // transfers noted but not yet taken by the frame store
    input logic                                       xfer_tx_set,
    input mg_buf_id_t                                 xfer_tx_buf,
    input logic                                       xfer_exp_set,
    input mg_buf_id_t                                 xfer_exp_buf,
    input logic                                       xfer_rx_set,
    input mg_buf_id_t                                 xfer_rx_buf,
    input xfer_op_e                                   xfer_rx_op,
    input logic             [           NUM_BUFS-1:0] xfer_release,
    input xfer_op_e         [           NUM_BUFS-1:0] xfer_ops,
    // frame store
    input logic                                       xfer_req_valid_o,
    input logic                                       xfer_req_ready_i,
    input mg_buf_xfer_req_t                           xfer_req_o
);

  typedef logic [SEQ_BITS-1:0] seq_t;

  // sequence distance b - a modulo the sequence space
  function automatic seq_t seq_diff(seq_t b, seq_t a);
    return b - a;
  endfunction

  // Sequence numbers of requests, records and deliveries, in the unit's width
  seq_t frame_req_seq;
  seq_t rx_frame_seq;
  seq_t rxq_seq;

  assign frame_req_seq = seq_t'(frame_req_o.seq);
  assign rx_frame_seq = seq_t'(rx_frame_i.seq);
  assign rxq_seq = seq_t'(rxq_o.seq);

  // Handshakes
  logic txq_take;
  logic seq_take;
  logic record_take;
  logic delivery_take;
  logic free_take;

  assign txq_take = txq_valid_i && txq_ready_o;
  assign seq_take = frame_req_valid_o && frame_req_ready_i && frame_req_o.ftype == FRAME_SEQ;
  assign record_take = rx_frame_valid_i && rx_frame_ready_o;
  assign delivery_take = rxq_valid_o && rxq_ready_i;
  assign free_take = xfer_req_valid_o && xfer_req_ready_i && xfer_req_o.to_owner == OWN_FREE;

  // Buffers given to the unit, buffers sent, and accepted frames not yet
  // offered to the host
  logic [NUM_BUFS-1:0] held_q;
  logic [NUM_BUFS-1:0] rx_held_q;
  logic [NUM_BUFS-1:0] sent_q;
  logic [NUM_BUFS-1:0] accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      rx_held_q  <= '0;
      sent_q     <= '0;
      accepted_q <= '0;
    end else begin
      if (free_take) begin
        held_q[xfer_req_o.buf_id[SLOT_W-1:0]]     <= 1'b0;
        rx_held_q[xfer_req_o.buf_id[SLOT_W-1:0]]  <= 1'b0;
        accepted_q[xfer_req_o.buf_id[SLOT_W-1:0]] <= 1'b0;
      end
      if (delivery_take) begin
        accepted_q[rxq_o.buf_id[SLOT_W-1:0]] <= 1'b0;
      end
      if (txq_take) begin
        held_q[txq_i.buf_id[SLOT_W-1:0]] <= 1'b1;
        sent_q[txq_i.buf_id[SLOT_W-1:0]] <= 1'b0;
      end
      if (record_take) begin
        held_q[rx_frame_i.buf_id[SLOT_W-1:0]]    <= 1'b1;
        rx_held_q[rx_frame_i.buf_id[SLOT_W-1:0]] <= 1'b1;
      end
      if (seq_take) begin
        sent_q[frame_req_o.buf_id[SLOT_W-1:0]] <= 1'b1;
      end
      if (rx_xfer_set && rx_xfer_accept) begin
        accepted_q[rx_xfer_buf[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  // Completions taken by the host, and received frames the host holds
  logic                completion_take;
  logic                answer_take;
  logic [NUM_BUFS-1:0] done_q;
  logic [NUM_BUFS-1:0] host_q;

  assign completion_take = tx_done_valid_o && tx_done_ready_i;
  assign answer_take = rx_delivered_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      host_q <= '0;
    end else begin
      if (free_take) begin
        done_q[xfer_req_o.buf_id[SLOT_W-1:0]] <= 1'b0;
        host_q[xfer_req_o.buf_id[SLOT_W-1:0]] <= 1'b0;
      end
      if (answer_take) begin
        host_q[rx_delivered_i.buf_id[SLOT_W-1:0]] <= 1'b0;
      end
      if (txq_take) begin
        done_q[txq_i.buf_id[SLOT_W-1:0]] <= 1'b0;
      end
      if (completion_take) begin
        done_q[tx_done_o.buf_id[SLOT_W-1:0]] <= 1'b1;
      end
      if (delivery_take) begin
        host_q[rxq_o.buf_id[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  // Count the places in the unit that name each buffer. A sender buffer sits
  // in the SEQ table from V(C) to V(T) - 1, in the EXP queue, in an EXP frame
  // being sent, in a completion, or in a free that the transfer unit has
  // noted. A receiver buffer sits in the delivery queue from N(R) to
  // V(R) - 1, in the EXP delivery queue, in a delivery that has left the
  // queue, in a release, or in a drop or free noted by the transfer unit.
  // An accept waiting in the transfer unit is no place of its own, because
  // its buffer is in a delivery queue as well. A place that names no buffer
  // of the store counts as stray.
  localparam int unsigned PLACE_W = 6;
  localparam int unsigned TX_SLOT_W = $clog2(TX_SLOTS);

  logic [ NUM_BUFS-1:0][PLACE_W-1:0] tx_places;
  logic [ NUM_BUFS-1:0][PLACE_W-1:0] rx_places;
  logic [ TX_SLOTS-1:0]              tx_live;
  logic [EXP_SLOTS-1:0]              tx_exp_live;
  logic                              stray;

  function automatic logic names(mg_buf_id_t buf_id, int unsigned index);
    return 32'(buf_id) == index;
  endfunction

  function automatic logic in_store(mg_buf_id_t buf_id);
    return 32'(buf_id) < NUM_BUFS;
  endfunction

  always_comb begin
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      tx_live[slot] = 32'(TX_SLOT_W'(TX_SLOT_W'(slot) - tx_vc[TX_SLOT_W-1:0])) <
          32'(seq_diff(tx_vt, tx_vc));
    end
    for (int entry = 0; entry < EXP_SLOTS; entry++) begin
      tx_exp_live[entry] = ((entry + EXP_SLOTS - 32'(tx_exp_head)) % EXP_SLOTS) < 32'(tx_exp_count);
    end

    stray = 1'b0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (tx_live[slot] && !in_store(tx_seq_table[slot].buf_id)) stray = 1'b1;
    end
    for (int entry = 0; entry < EXP_SLOTS; entry++) begin
      if (tx_exp_live[entry] && !in_store(tx_exp_table[entry].buf_id)) stray = 1'b1;
    end
    if (tx_sending && frame_req_o.ftype == FRAME_EXP && !in_store(frame_req_o.buf_id)) stray = 1'b1;
    if (tx_exp_sent && !in_store(tx_exp_sent_item.buf_id)) stray = 1'b1;
    if (tx_done_valid_o && !in_store(tx_done_o.buf_id)) stray = 1'b1;
    if (xfer_tx_set && !in_store(xfer_tx_buf)) stray = 1'b1;
    if (xfer_exp_set && !in_store(xfer_exp_buf)) stray = 1'b1;
    for (int slot = 0; slot < RX_SLOTS; slot++) begin
      if (rx_held[slot] && !in_store(rx_table[slot].buf_id)) stray = 1'b1;
    end
    for (int entry = 0; entry < RX_EXP_SLOTS; entry++) begin
      if (rx_exp_held[entry] && !in_store(rx_exp_table[entry].buf_id)) stray = 1'b1;
    end
    if (rx_dlv_busy && !in_store(rxq_o.buf_id)) stray = 1'b1;
    if (xfer_rx_set && !in_store(xfer_rx_buf)) stray = 1'b1;

    for (int index = 0; index < NUM_BUFS; index++) begin
      tx_places[index] = '0;
      rx_places[index] = '0;

      // sender
      for (int slot = 0; slot < TX_SLOTS; slot++) begin
        tx_places[index] += PLACE_W'(tx_live[slot] && names(tx_seq_table[slot].buf_id, index));
      end
      for (int entry = 0; entry < EXP_SLOTS; entry++) begin
        tx_places[index] +=
            PLACE_W'(tx_exp_live[entry] && names(tx_exp_table[entry].buf_id, index));
      end
      tx_places[index] += PLACE_W'(tx_sending && frame_req_o.ftype == FRAME_EXP && names(
          frame_req_o.buf_id, index
      ));
      tx_places[index] += PLACE_W'(tx_exp_sent && names(tx_exp_sent_item.buf_id, index));
      tx_places[index] += PLACE_W'(tx_done_valid_o && names(tx_done_o.buf_id, index));
      tx_places[index] += PLACE_W'(xfer_tx_set && names(xfer_tx_buf, index));
      tx_places[index] += PLACE_W'(xfer_exp_set && names(xfer_exp_buf, index));
      tx_places[index] += PLACE_W'(xfer_ops[index] == XOP_SEQ_FREE
                                   || xfer_ops[index] == XOP_EXP_FREE);

      // receiver
      for (int slot = 0; slot < RX_SLOTS; slot++) begin
        rx_places[index] += PLACE_W'(rx_held[slot] && names(rx_table[slot].buf_id, index));
      end
      for (int entry = 0; entry < RX_EXP_SLOTS; entry++) begin
        rx_places[index] +=
            PLACE_W'(rx_exp_held[entry] && names(rx_exp_table[entry].buf_id, index));
      end
      rx_places[index] += PLACE_W'(rx_dlv_busy && names(rxq_o.buf_id, index));
      rx_places[index] += PLACE_W'(rx_release[index]);
      rx_places[index] += PLACE_W'(xfer_rx_set && xfer_rx_op == XOP_DROP && names(
          xfer_rx_buf, index
      ));
      rx_places[index] += PLACE_W'(xfer_release[index]);
      rx_places[index] += PLACE_W'(xfer_ops[index] == XOP_DROP || xfer_ops[index] == XOP_RX_FREE);
    end
  end

  // Every held buffer has a place, and no buffer has two or a place it is
  // not held for
  logic buffers_kept;
  logic buffers_single;

  always_comb begin
    buffers_kept   = 1'b1;
    buffers_single = !stray;
    for (int index = 0; index < NUM_BUFS; index++) begin
      if (held_q[index] && (rx_held_q[index] ? rx_places[index] : tx_places[index]) == '0) begin
        buffers_kept = 1'b0;
      end
      if (tx_places[index] > PLACE_W'(held_q[index] && !rx_held_q[index])
          || rx_places[index] > PLACE_W'(rx_held_q[index])) begin
        buffers_single = 1'b0;
      end
    end
  end

  // Follow the SEQ requests taken, and the point of the go-back that the
  // sender has pending. The request on offer when a go-back happens was
  // chosen before it, so it is let through. A last request that V(A) has
  // passed is moved up to V(A) - 1, which changes no check and keeps the
  // distances small.
  logic frame_take;
  logic last_valid_q;
  seq_t last_seq_q;
  logic back_exempt_q;
  seq_t back_point_q;
  logic stopped;

  // Distances past V(A) of a request, of the frame after the last request
  // and of the go-back point, taken as zero for a frame already acknowledged.
  // A number lies ahead of V(A) when it lies between V(A) and V(S). Nothing
  // followed here lies further behind V(A) than the window, so with a window
  // of half the sequence space a number one window behind V(A) equals V(S)
  // only while the window is full, when V(S) names no request.
  seq_t request_ahead;
  seq_t next_ahead;
  seq_t back_ahead;
  seq_t limit_ahead;
  seq_t sent_ahead;
  logic request_behind;
  logic next_behind;
  logic back_passed;
  logic take_counts;

  assign frame_take = frame_req_valid_o && frame_req_ready_i;
  assign sent_ahead = seq_diff(vs_o, va_o);
  assign request_ahead = seq_diff(frame_req_seq, va_o);
  assign request_behind = !(request_ahead < sent_ahead
                            || request_ahead == sent_ahead && sent_ahead < seq_t'(window));
  assign next_behind = seq_diff(last_seq_q + 1'b1, va_o) > sent_ahead;
  assign next_ahead = next_behind ? '0 : seq_diff(last_seq_q + 1'b1, va_o);
  assign back_passed = seq_diff(back_point_q, va_o) >= sent_ahead;
  assign back_ahead = (tx_pending && !back_passed) ? seq_diff(back_point_q, va_o) : '0;
  assign limit_ahead = (back_ahead > next_ahead) ? back_ahead : next_ahead;
  assign stopped = tx_flushing || tx_reset_pending;

  // An exempt request counts as the last one only when it follows on from it
  assign take_counts = !last_valid_q || !back_exempt_q
                    || request_ahead <= limit_ahead && !request_behind && request_ahead >= next_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= 1'b0;
      last_seq_q    <= '0;
      back_exempt_q <= 1'b0;
      back_point_q  <= '0;
    end else begin
      if (seq_take && take_counts) begin
        last_valid_q <= 1'b1;
        last_seq_q   <= frame_req_seq;
      end else if (next_behind) begin
        last_seq_q <= va_o - 1'b1;
      end
      if (!frame_req_valid_o || frame_take) begin
        back_exempt_q <= 1'b0;
      end
      if (tx_go_back && !tx_limit_hit) begin
        back_exempt_q <= 1'b1;
        back_point_q  <= tx_resume;
      end
      if (stopped) begin
        last_valid_q <= 1'b0;
      end
    end
  end

`ifdef FORMAL

  // Keep the previous clock for the clocked checks
  logic last_accept_q;
  logic last_rewind_q;
  logic last_ending_q;
  logic last_reset_q;
  logic last_new_take_q;
  logic last_stopped_q;
  seq_t last_vs_q;
  seq_t last_vr_q;
  seq_t last_nr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_accept_q   <= 1'b0;
      last_rewind_q   <= 1'b0;
      last_ending_q   <= 1'b0;
      last_reset_q    <= 1'b0;
      last_new_take_q <= 1'b0;
      last_stopped_q  <= 1'b0;
      last_vs_q       <= '0;
      last_vr_q       <= '0;
      last_nr_q       <= '0;
    end else begin
      last_accept_q   <= rx_accept;
      last_rewind_q   <= rx_rewind;
      last_ending_q   <= rx_ending;
      last_reset_q    <= session_reset_i;
      last_new_take_q <= seq_take && frame_req_seq == vs_o;
      last_stopped_q  <= stopped;
      last_vs_q       <= vs_o;
      last_vr_q       <= vr_o;
      last_nr_q       <= nr_o;
    end
  end

  // The sender holds no more than the window unacknowledged
  window_kept :
  assert property (@(posedge clk_i) !rst_ni || seq_diff(vs_o, va_o) <= seq_t'(window));
  new_frame_in_window :
  assert property (@(posedge clk_i)
      !rst_ni || !(frame_req_valid_o && frame_req_o.ftype == FRAME_SEQ && frame_req_seq == vs_o)
      || seq_diff(
      vs_o, va_o
  ) < seq_t'(window));

  // V(S) passes a frame only when the framing unit takes it, and an
  // acknowledgment completes only frames that were sent
  vs_steps_on_send :
  assert property (@(posedge clk_i)
      !rst_ni || vs_o == last_vs_q || last_new_take_q && vs_o == last_vs_q + 1'b1 || last_stopped_q);
  ack_only_sent :
  assert property (@(posedge clk_i)
      !rst_ni || !(tx_done_valid_o && tx_done_o.status == TXD_ACKED)
      || sent_q[tx_done_o.buf_id[SLOT_W-1:0]]);
  free_only_held :
  assert property (@(posedge clk_i)
      !rst_ni || !free_take || xfer_req_o.buf_id < BUF_ID_W'(NUM_BUFS)
      && held_q[xfer_req_o.buf_id[SLOT_W-1:0]]);

  // Every buffer taken is freed once, a sender buffer only after the host
  // has taken its completion, and a received buffer never while the host
  // holds it
  buffer_not_lost :
  assert property (@(posedge clk_i) !rst_ni || buffers_kept);
  buffer_not_doubled :
  assert property (@(posedge clk_i) !rst_ni || buffers_single);
  completion_once :
  assert property (@(posedge clk_i) !rst_ni || !completion_take || in_store(
      tx_done_o.buf_id
  ) && held_q[tx_done_o.buf_id[SLOT_W-1:0]] && !rx_held_q[tx_done_o.buf_id[SLOT_W-1:0]] &&
      !done_q[tx_done_o.buf_id[SLOT_W-1:0]]);
  free_after_completion :
  assert property (@(posedge clk_i)
      !rst_ni || !free_take || rx_held_q[xfer_req_o.buf_id[SLOT_W-1:0]]
      || done_q[xfer_req_o.buf_id[SLOT_W-1:0]]);
  free_after_answer :
  assert property (@(posedge clk_i)
      !rst_ni || !free_take || !host_q[xfer_req_o.buf_id[SLOT_W-1:0]]);

  // SEQ requests skip no unacknowledged frame, and follow every go-back
  request_no_skip :
  assert property (@(posedge clk_i)
      !rst_ni || !(seq_take && last_valid_q && !back_exempt_q && !stopped) || request_ahead <= limit_ahead
      || request_behind);
  request_after_back :
  assert property (@(posedge clk_i)
      !rst_ni || !(seq_take && tx_pending && !back_exempt_q && !stopped) || request_ahead <= back_ahead
      || request_behind);

  // The receiver accepts only V(R) and steps it by one
  accept_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !rx_accept || rx_frame_i.ftype == FRAME_SEQ && rx_frame_seq == vr_o);
  vr_steps :
  assert property (@(posedge clk_i)
      !rst_ni || vr_o == last_vr_q
      || last_accept_q && vr_o == last_vr_q + 1'b1
      || (last_rewind_q || last_ending_q) && seq_diff(
      last_vr_q, vr_o
  ) <= seq_diff(
      last_vr_q, last_nr_q
  ) || last_reset_q && vr_o == '0);
  vr_after_accept :
  assert property (@(posedge clk_i) !rst_ni || !last_accept_q || vr_o == last_vr_q + 1'b1);
  nr_behind_vr :
  assert property (@(posedge clk_i) !rst_ni || seq_diff(vr_o, nr_o) <= seq_t'(BUFS_RX));
  nr_steps :
  assert property (@(posedge clk_i)
      !rst_ni || nr_o == last_nr_q || nr_o == last_nr_q + 1'b1 || last_reset_q && nr_o == '0);

  // A frame is offered to the host once per acceptance, SEQ frames at N(R)
  deliver_once :
  assert property (@(posedge clk_i)
      !rst_ni || !delivery_take || accepted_q[rxq_o.buf_id[SLOT_W-1:0]]);
  deliver_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !(delivery_take && rxq_o.ftype == FRAME_SEQ && rx_dlv_current)
      || rxq_seq == nr_o);

`else

  `MG_ASSERT(window_kept, seq_diff(vs_o, va_o) <= seq_t'(window), clk_i, rst_ni)
  `MG_ASSERT(
      new_frame_in_window,
      frame_req_valid_o && frame_req_o.ftype == FRAME_SEQ && frame_req_seq == vs_o |-> seq_diff(
      vs_o, va_o) < seq_t'(window), clk_i, rst_ni)
  `MG_ASSERT(vs_steps_on_send, vs_o != $past(vs_o) |-> $past(seq_take && frame_req_seq == vs_o)
                               && vs_o == $past(vs_o) + 1'b1 || $past(stopped), clk_i, rst_ni)
  `MG_ASSERT(
      ack_only_sent,
      tx_done_valid_o && tx_done_o.status == TXD_ACKED |-> sent_q[tx_done_o.buf_id[SLOT_W-1:0]],
      clk_i, rst_ni)
  `MG_ASSERT(
      free_only_held,
      free_take |-> xfer_req_o.buf_id < BUF_ID_W'(NUM_BUFS) && held_q[xfer_req_o.buf_id[SLOT_W-1:0]],
      clk_i, rst_ni)
  `MG_ASSERT(buffer_not_lost, buffers_kept, clk_i, rst_ni)
  `MG_ASSERT(buffer_not_doubled, buffers_single, clk_i, rst_ni)
  `MG_ASSERT(
      completion_once,
      completion_take |-> in_store(tx_done_o.buf_id
      ) && held_q[tx_done_o.buf_id[SLOT_W-1:0]] && !rx_held_q[tx_done_o.buf_id[SLOT_W-1:0]] && !done_q[tx_done_o.buf_id[SLOT_W-1:0]],
      clk_i, rst_ni)
  `MG_ASSERT(
      free_after_completion,
      free_take |-> rx_held_q[xfer_req_o.buf_id[SLOT_W-1:0]] || done_q[xfer_req_o.buf_id[SLOT_W-1:0]],
      clk_i, rst_ni)
  `MG_ASSERT(free_after_answer, free_take |-> !host_q[xfer_req_o.buf_id[SLOT_W-1:0]], clk_i, rst_ni)
  `MG_ASSERT(
      request_no_skip,
      seq_take && last_valid_q && !back_exempt_q && !stopped |-> request_ahead <= limit_ahead || request_behind,
      clk_i, rst_ni)
  `MG_ASSERT(
      request_after_back,
      seq_take && tx_pending && !back_exempt_q && !stopped |-> request_ahead <= back_ahead || request_behind,
      clk_i, rst_ni)
  `MG_ASSERT(accept_in_order, rx_accept |-> rx_frame_i.ftype == FRAME_SEQ && rx_frame_seq == vr_o,
             clk_i, rst_ni)
  `MG_ASSERT(vr_steps, vr_o != $past(vr_o) |-> $past(rx_accept) && vr_o == $past(vr_o)
                       + 1'b1 || $past(rx_rewind || rx_ending) && seq_diff($past(vr_o), vr_o
                       ) <= $past(seq_diff(vr_o, nr_o)) || $past(session_reset_i) && vr_o == '0,
             clk_i, rst_ni)
  `MG_ASSERT(vr_after_accept, $past(rx_accept) |-> vr_o == $past(vr_o) + 1'b1, clk_i, rst_ni)
  `MG_ASSERT(nr_behind_vr, seq_diff(vr_o, nr_o) <= seq_t'(BUFS_RX), clk_i, rst_ni)
  `MG_ASSERT(nr_steps, nr_o != $past(nr_o) |-> nr_o == $past(nr_o) + 1'b1 || $past(session_reset_i)
                       && nr_o == '0, clk_i, rst_ni)
  `MG_ASSERT(deliver_once, delivery_take |-> accepted_q[rxq_o.buf_id[SLOT_W-1:0]], clk_i, rst_ni)
  `MG_ASSERT(deliver_in_order,
             delivery_take && rxq_o.ftype == FRAME_SEQ && rx_dlv_current |-> rxq_seq == nr_o,
             clk_i, rst_ni)

`endif

endmodule
