// Go-back-n receiver

`include "mg_assert.svh"

module mg_arq_rx
  import mg_pkg::*;
  import mg_arq_pkg::*;
#(
    parameter int unsigned SEQ_BITS = SEQ_W
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            us_tick_i,
    input  logic             [ TIMER_W-1:0] plcw_timer_us_i,
    input  logic                            active_i,
    input  mg_session_t                     session_i,
    input  logic                            session_reset_i,
    input  logic                            session_end_i,
    input  logic             [  ESN0_W-1:0] esn0_i,
    // framing unit
    input  logic                            rx_frame_valid_i,
    output logic                            rx_frame_ready_o,
    // the framing unit has already checked the link address
    /* verilator lint_off UNUSEDSIGNAL */
    input  mg_rx_frame_t                    rx_frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            plcw_valid_o,
    input  logic                            plcw_ready_i,
    output logic             [    CW_W-1:0] plcw_o,
    // host side
    output logic                            rxq_valid_o,
    input  logic                            rxq_ready_i,
    output mg_rx_deliver_t                  rxq_o,
    input  logic                            rx_delivered_valid_i,
    input  mg_rx_delivered_t                rx_delivered_i,
    // double error reported by the frame store, one clock late
    input  logic                            ded_valid_i,
    input  mg_buf_id_t                      ded_buf_i,
    // buffer transfers
    output logic                            xfer_set_o,
    output mg_buf_id_t                      xfer_buf_o,
    output xfer_op_e                        xfer_op_o,
    output logic             [NUM_BUFS-1:0] release_o,
    input  logic                            moved_valid_i,
    input  mg_buf_id_t                      moved_buf_i,
    // status
    output logic             [SEQ_BITS-1:0] vr_o,
    output logic             [SEQ_BITS-1:0] nr_o,
    output logic                            evt_seq_rx_ok_o,
    output logic                            evt_seq_rx_gap_o,
    output logic                            evt_seq_rx_rep_o,
    output logic                            evt_exp_rx_ok_o,
    output logic                            evt_plcw_tx_o,
    output logic                            upset_o
);

  localparam int unsigned EXP_PTR_W = $clog2(RX_EXP_SLOTS);
  localparam int unsigned EXP_CNT_W = $clog2(RX_EXP_SLOTS + 1);
  localparam int unsigned SLOT_W = $clog2(NUM_BUFS);
  localparam int unsigned HALF = 1 << (SEQ_BITS - 1);

  typedef logic [SEQ_BITS-1:0] seq_t;

  // sequence distance b - a modulo the sequence space
  function automatic seq_t seq_diff(seq_t b, seq_t a);
    return b - a;
  endfunction

  typedef enum logic [1:0] {
    DLV_IDLE    = 2'd0,
    DLV_OFFERED = 2'd1,
    DLV_HANDED  = 2'd2
  } dlv_state_e;

  // protocol state, voted
  typedef struct packed {
    seq_t                 vr;
    seq_t                 nr;
    logic                 gap_open;
    logic                 flag;
    logic                 request;
    logic                 offer;
    logic [CW_W-1:0]      word;
    logic [TIMER_W-1:0]   timer;
    dlv_state_e           dlv;
    logic                 dlv_exp;
    logic                 dlv_current;
    mg_rx_deliver_t       dlv_item;
    logic [EXP_PTR_W-1:0] exp_head;
    logic [EXP_CNT_W-1:0] exp_count;
  } state_t;

  state_t state_q;
  state_t state_d;

  // An upset copy is outvoted and written back by the register itself
  logic state_mismatch;

  // frame tables, voted like the protocol state
  rx_entry_t [RX_SLOTS-1:0] rx_table_q;
  rx_entry_t [RX_SLOTS-1:0] rx_table_d;
  exp_entry_t [RX_EXP_SLOTS-1:0] exp_table_q;
  exp_entry_t [RX_EXP_SLOTS-1:0] exp_table_d;
  logic rx_table_mismatch;
  logic exp_table_mismatch;

  logic record_take;
  logic answer;
  logic rewind;
  seq_t rewind_to;
  seq_t count;
  logic [RX_SLOT_W:0] queued;
  logic [RX_SLOT_W-1:0] bad_offset;
  logic [RX_SLOTS-1:0] held;
  logic [RX_SLOTS-1:0][RX_SLOT_W-1:0] offset;
  logic [RX_SLOTS-1:0] rel_rx;
  logic [RX_EXP_SLOTS-1:0] rel_exp;
  logic rel_dlv;
  logic [RX_SLOT_W-1:0] rewind_offset;
  logic [RX_SLOTS-1:0] match;
  seq_t bad_seq;
  logic [RX_SLOTS-1:0] drop_slot;
  logic head_busy;
  logic accept;
  seq_t ahead;
  logic set_flag;
  logic set_request;
  logic capture;
  logic [EXP_PTR_W-1:0] exp_tail;
  logic [TIMER_W-1:0] plcw_period;
  logic [RX_EXP_SLOTS-1:0] exp_held;
  logic ending;
  logic exp_head_moved;
  logic seq_head_moved;

  // The table uses the low bits of the sequence number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RX_SLOT_W-1:0] rx_slot(seq_t s);
    return s[RX_SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The identifier is wider than the small build needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W-1:0] buf_slot(mg_buf_id_t buf_id);
    return buf_id[SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fold an index below twice the queue size back into the queue
  function automatic logic [EXP_PTR_W-1:0] wrap(int unsigned index);
    return EXP_PTR_W'((index >= RX_EXP_SLOTS) ? index - RX_EXP_SLOTS : index);
  endfunction

  function automatic logic [EXP_PTR_W-1:0] exp_next(logic [EXP_PTR_W-1:0] p);
    return (p == EXP_PTR_W'(RX_EXP_SLOTS - 1)) ? '0 : p + 1'b1;
  endfunction

  assign ending = session_end_i || session_reset_i;
  assign count = seq_diff(state_q.vr, state_q.nr);

  // The queue never holds more than its slots, so the low bits of V(R) and
  // N(R) give its length with a short subtraction
  assign queued = state_q.vr[RX_SLOT_W:0] - state_q.nr[RX_SLOT_W:0];
  assign exp_tail = wrap(32'(state_q.exp_head) + 32'(state_q.exp_count));
  assign plcw_period = (plcw_timer_us_i == '0) ? TIMER_W'(1) : plcw_timer_us_i;

  // The frame offered or handed over is left to its answer
  assign head_busy = state_q.dlv != DLV_IDLE && !state_q.dlv_exp && state_q.dlv_current;

  // Match a double error in every held slot but the head being delivered
  always_comb begin
    bad_seq = '0;
    bad_offset = '0;
    for (int k = 0; k < RX_SLOTS; k++) begin
      offset[k] = RX_SLOT_W'(k) - state_q.nr[RX_SLOT_W-1:0];
      held[k] = {1'b0, offset[k]} < queued;
      match[k] = held[k] && ded_valid_i && rx_table_q[k].buf_id == ded_buf_i
              && !(offset[k] == '0 && head_busy);
      if (match[k]) begin
        bad_seq = bad_seq | slot_seq(RX_SLOT_W'(k));
        bad_offset = bad_offset | offset[k];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < RX_EXP_SLOTS; e++) begin
      exp_held[e] = 32'(wrap(e + RX_EXP_SLOTS - 32'(state_q.exp_head))) < 32'(state_q.exp_count);
    end
  end

  assign answer = rx_delivered_valid_i && state_q.dlv == DLV_HANDED;
  assign record_take = rx_frame_valid_i && rx_frame_ready_o;
  assign ahead = seq_diff(seq_t'(rx_frame_i.seq), state_q.vr);
  assign capture = state_q.request && !state_q.offer && active_i && !ending;
  assign exp_head_moved = exp_table_q[state_q.exp_head].bad || exp_table_q[state_q.exp_head].moved;
  assign seq_head_moved = rx_table_q[rx_slot(state_q.nr)].moved;

  always_comb begin
    state_d = state_q;
    rewind = 1'b0;
    rewind_to = state_q.vr;
    rewind_offset = '0;
    rel_rx = '0;
    rel_exp = '0;
    rel_dlv = 1'b0;
    drop_slot = '0;
    accept = 1'b0;
    set_flag = 1'b0;
    set_request = 1'b0;
    xfer_set_o = 1'b0;
    xfer_buf_o = rx_frame_i.buf_id;
    xfer_op_o = XOP_DROP;
    evt_seq_rx_ok_o = 1'b0;
    evt_seq_rx_gap_o = 1'b0;
    evt_seq_rx_rep_o = 1'b0;
    evt_exp_rx_ok_o = 1'b0;

    // Answer from the host for the frame handed over
    if (answer) begin
      state_d.dlv = DLV_IDLE;
      rel_dlv = 1'b1;
      if (!state_q.dlv_exp && state_q.dlv_current) begin
        if (rx_delivered_i.ok) begin
          state_d.nr  = state_q.nr + 1'b1;
          set_request = 1'b1;
        end else begin
          rewind = 1'b1;
          rewind_to = state_q.nr;
          rewind_offset = '0;
        end
      end
    end

    // Rewind to a queued frame with a double error
    if (match != '0 && !rewind) begin
      rewind = 1'b1;
      rewind_to = bad_seq;
      rewind_offset = bad_offset;
    end

    // Drop the bad frame and every later accepted one, and free them
    if (rewind) begin
      for (int k = 0; k < RX_SLOTS; k++) begin
        if (held[k] && offset[k] >= rewind_offset) drop_slot[k] = 1'b1;
      end
      rel_rx = drop_slot;
      state_d.vr = rewind_to;
      state_d.gap_open = 1'b0;
      set_flag = 1'b1;
      set_request = 1'b1;
    end

    // Sort a frame record against the V(R) of the start of this clock
    if (record_take) begin
      xfer_set_o = 1'b1;
      if (!active_i || ending || rx_frame_i.session != session_i) begin
        xfer_op_o = XOP_DROP;
      end else if (rx_frame_i.ftype == FRAME_EXP) begin
        xfer_op_o = XOP_ACCEPT;
        evt_exp_rx_ok_o = 1'b1;
        state_d.exp_count = state_q.exp_count + 1'b1;
      end else if (ahead == '0) begin
        if (rewind) begin
          xfer_op_o = XOP_DROP;
        end else begin
          accept = 1'b1;
          xfer_op_o = XOP_ACCEPT;
          evt_seq_rx_ok_o = 1'b1;
          state_d.vr = state_q.vr + 1'b1;
          state_d.gap_open = 1'b0;
          set_request = 1'b1;
        end
      end else if (ahead < seq_t'(HALF)) begin
        xfer_op_o = XOP_DROP;
        evt_seq_rx_gap_o = 1'b1;
        if (!state_q.gap_open && !rewind) begin
          state_d.gap_open = 1'b1;
          set_flag = 1'b1;
          set_request = 1'b1;
        end
      end else begin
        xfer_op_o = XOP_DROP;
        evt_seq_rx_rep_o = 1'b1;
        set_request = 1'b1;
      end
    end

    // Offer the next delivery once it has moved, an EXP frame first
    if (state_q.dlv == DLV_IDLE && !ending) begin
      if (state_q.exp_count != '0 && exp_head_moved) begin
        if (exp_table_q[state_q.exp_head].bad) begin
          rel_exp[state_q.exp_head] = 1'b1;
        end else begin
          state_d.dlv = DLV_OFFERED;
          state_d.dlv_exp = 1'b1;
          state_d.dlv_current = 1'b1;
          state_d.dlv_item = '{
              buf_id: exp_table_q[state_q.exp_head].buf_id,
              ftype: FRAME_EXP,
              seq: '0,
              len: exp_table_q[state_q.exp_head].len
          };
        end
        state_d.exp_head  = exp_next(state_q.exp_head);
        state_d.exp_count = state_d.exp_count - 1'b1;
      end else if (state_q.exp_count == '0 && count != '0 && !rewind && !answer
                   && seq_head_moved) begin
        state_d.dlv = DLV_OFFERED;
        state_d.dlv_exp = 1'b0;
        state_d.dlv_current = 1'b1;
        state_d.dlv_item = '{
            buf_id: rx_table_q[rx_slot(state_q.nr)].buf_id,
            ftype: FRAME_SEQ,
            seq: mg_seq_t'(state_q.nr),
            len: rx_table_q[rx_slot(state_q.nr)].len
        };
      end
    end
    if (rxq_valid_o && rxq_ready_i) state_d.dlv = DLV_HANDED;

    // Count the PLCW timer
    if (capture || !active_i) begin
      state_d.timer = '0;
    end else if (us_tick_i) begin
      if (state_q.timer + 1'b1 >= plcw_period) begin
        state_d.timer = '0;
        set_request   = 1'b1;
        if (state_q.gap_open) set_flag = 1'b1;
      end else begin
        state_d.timer = state_q.timer + 1'b1;
      end
    end

    // Capture a PLCW; a request or flag raised in this clock survives
    if (capture) begin
      state_d.offer = 1'b1;
      state_d.word = {
        CW_PLCW,
        session_i,
        mg_seq_t'(state_q.nr),
        mg_seq_t'(state_q.vr),
        state_q.flag,
        esn0_report(esn0_i)
      };
      state_d.request = 1'b0;
      state_d.flag = 1'b0;
    end
    if (plcw_valid_o && plcw_ready_i) state_d.offer = 1'b0;
    if (set_request) state_d.request = 1'b1;
    if (set_flag) state_d.flag = 1'b1;

    // End the session: free what waits, leave the delivery handed over
    if (ending) begin
      for (int k = 0; k < RX_SLOTS; k++) begin
        if (held[k] && !(offset[k] == '0 && head_busy)) rel_rx[k] = 1'b1;
      end
      for (int e = 0; e < RX_EXP_SLOTS; e++) begin
        if (exp_held[e]) rel_exp[e] = 1'b1;
      end
      if (record_take && xfer_op_o == XOP_ACCEPT) xfer_op_o = XOP_DROP;
      state_d.dlv_current = 1'b0;
      state_d.exp_count = '0;
      state_d.vr = state_d.nr;
      state_d.gap_open = 1'b0;
      state_d.request = 1'b0;
      state_d.flag = 1'b0;
      state_d.timer = '0;
      if (session_reset_i) begin
        state_d.vr = '0;
        state_d.nr = '0;
        state_d.exp_head = '0;
      end
    end
  end

  // Sequence number of the frame a slot holds, taken from N(R) without an adder
  function automatic seq_t slot_seq(logic [RX_SLOT_W-1:0] slot);
    if (slot < state_q.nr[RX_SLOT_W-1:0]) return {state_q.nr[SEQ_BITS-1:RX_SLOT_W] + 1'b1, slot};
    return {state_q.nr[SEQ_BITS-1:RX_SLOT_W], slot};
  endfunction

  localparam logic [6:0] ESN0_REPORT_MAX = 7'd127;

  function automatic logic [6:0] esn0_report(logic [ESN0_W-1:0] code);
    return (code > ESN0_W'(ESN0_REPORT_MAX)) ? ESN0_REPORT_MAX : code[6:0];
  endfunction

  mg_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  // Register the buffers to free with their numbers, and decode them into the
  // release mask one clock later, so the rewind search ends at a register
  typedef struct packed {
    logic [RX_SLOTS-1:0]                   rx;
    logic [RX_SLOTS-1:0][BUF_ID_W-1:0]     rx_buf;
    logic [RX_EXP_SLOTS-1:0]               exp;
    logic [RX_EXP_SLOTS-1:0][BUF_ID_W-1:0] exp_buf;
    logic                                  dlv;
    mg_buf_id_t                            dlv_buf;
  } release_t;

  release_t release_q;
  release_t release_d;
  logic release_mismatch;

  logic [RX_SLOTS-1:0] rel_rx_q;
  logic [RX_SLOTS-1:0][BUF_ID_W-1:0] rel_rx_buf_q;
  logic [RX_EXP_SLOTS-1:0] rel_exp_q;
  logic [RX_EXP_SLOTS-1:0][BUF_ID_W-1:0] rel_exp_buf_q;
  logic rel_dlv_q;
  mg_buf_id_t rel_dlv_buf_q;

  always_comb begin
    release_d.rx = rel_rx;
    release_d.exp = rel_exp;
    release_d.dlv = rel_dlv;
    release_d.dlv_buf = state_q.dlv_item.buf_id;
    for (int k = 0; k < RX_SLOTS; k++) release_d.rx_buf[k] = rx_table_q[k].buf_id;
    for (int e = 0; e < RX_EXP_SLOTS; e++) release_d.exp_buf[e] = exp_table_q[e].buf_id;
  end

  mg_tmr_reg #(
      .WIDTH($bits(release_t))
  ) u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (release_d),
      .q_o       (release_q),
      .mismatch_o(release_mismatch)
  );

  assign rel_rx_q = release_q.rx;
  assign rel_rx_buf_q = release_q.rx_buf;
  assign rel_exp_q = release_q.exp;
  assign rel_exp_buf_q = release_q.exp_buf;
  assign rel_dlv_q = release_q.dlv;
  assign rel_dlv_buf_q = release_q.dlv_buf;

  always_comb begin
    release_o = '0;
    for (int k = 0; k < RX_SLOTS; k++) begin
      if (rel_rx_q[k]) release_o[buf_slot(rel_rx_buf_q[k])] = 1'b1;
    end
    for (int e = 0; e < RX_EXP_SLOTS; e++) begin
      if (rel_exp_q[e]) release_o[buf_slot(rel_exp_buf_q[e])] = 1'b1;
    end
    if (rel_dlv_q) release_o[buf_slot(rel_dlv_buf_q)] = 1'b1;
  end

  // Tables of frames waiting for delivery. A frame is marked moved when the
  // frame store answers its move to OWN_RX_DELIVERY. The mark is set in any
  // slot that names the buffer, held or not, to keep N(R) off this path. A
  // slot that is not held is written afresh when it takes a frame.
  always_comb begin
    rx_table_d = rx_table_q;
    for (int k = 0; k < RX_SLOTS; k++) begin
      if (moved_valid_i && rx_table_q[k].buf_id == moved_buf_i) begin
        rx_table_d[k].moved = 1'b1;
      end
    end
    if (accept) begin
      rx_table_d[rx_slot(state_q.vr)] = '{buf_id: rx_frame_i.buf_id, len: rx_frame_i.len,
                                          moved: 1'b0};
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(rx_table_q))
  ) u_rx_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (rx_table_d),
      .q_o       (rx_table_q),
      .mismatch_o(rx_table_mismatch)
  );

  always_comb begin
    exp_table_d = exp_table_q;
    for (int e = 0; e < RX_EXP_SLOTS; e++) begin
      if (ded_valid_i && exp_held[e] && exp_table_q[e].buf_id == ded_buf_i) begin
        exp_table_d[e].bad = 1'b1;
      end
      if (moved_valid_i && exp_held[e] && exp_table_q[e].buf_id == moved_buf_i) begin
        exp_table_d[e].moved = 1'b1;
      end
    end
    if (record_take && xfer_op_o == XOP_ACCEPT && rx_frame_i.ftype == FRAME_EXP) begin
      exp_table_d[exp_tail] = '{
          buf_id: rx_frame_i.buf_id,
          len: rx_frame_i.len,
          moved: 1'b0,
          bad: 1'b0
      };
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(exp_table_q))
  ) u_exp_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (exp_table_d),
      .q_o       (exp_table_q),
      .mismatch_o(exp_table_mismatch)
  );

  assign rx_frame_ready_o = 1'b1;
  assign rxq_valid_o = state_q.dlv == DLV_OFFERED;
  assign rxq_o = state_q.dlv_item;
  assign plcw_valid_o = state_q.offer;
  assign plcw_o = state_q.word;
  assign vr_o = state_q.vr;
  assign nr_o = state_q.nr;
  assign evt_plcw_tx_o = plcw_valid_o && plcw_ready_i;

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(4)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i({state_mismatch, release_mismatch, rx_table_mismatch, exp_table_mismatch}),
      .upset_o   (upset_o)
  );

  `MG_ASSERT(rxq_stable, rxq_valid_o && !rxq_ready_i |=> rxq_valid_o && $stable(rxq_o), clk_i,
             rst_ni)
  `MG_ASSERT(plcw_stable, plcw_valid_o && !plcw_ready_i |=> plcw_valid_o && $stable(plcw_o), clk_i,
             rst_ni)
  `MG_ASSERT_NEVER(answer_unasked, rx_delivered_valid_i && state_q.dlv != DLV_HANDED, clk_i, rst_ni)
  `MG_ASSERT_NEVER(answer_other_buffer, answer && rx_delivered_i.buf_id != state_q.dlv_item.buf_id,
                   clk_i, rst_ni)
  `MG_ASSERT(queue_bound, 32'(count) <= BUFS_RX, clk_i, rst_ni)
  `MG_ASSERT_INIT(slots_in_sequence, RX_SLOT_W < SEQ_BITS && BUFS_RX <= RX_SLOTS)
  `MG_ASSERT(queue_length, 32'(queued) == 32'(count), clk_i, rst_ni)
  `MG_ASSERT_NEVER(accept_full, accept && 32'(count) >= RX_SLOTS, clk_i, rst_ni)
  `MG_ASSERT_NEVER(
      exp_full,
      record_take && rx_frame_i.ftype == FRAME_EXP && 32'(state_q.exp_count) >= RX_EXP_SLOTS && !ending,
      clk_i, rst_ni)
  // A buffer sits in one slot at most, so the matches merge into bad_seq by OR
  `MG_ASSERT(one_bad_slot, $onehot0(match), clk_i, rst_ni)
  `MG_ASSERT(ack_after_delivery, !head_busy || seq_t'(state_q.dlv_item.seq) == state_q.nr, clk_i,
             rst_ni)
  `MG_ASSERT(
      offer_moved,
      state_q.dlv == DLV_OFFERED && state_q.dlv_current |-> state_q.dlv_exp || seq_head_moved,
      clk_i, rst_ni)

endmodule
