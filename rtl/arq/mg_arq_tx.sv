// Go-back-n sender

`include "mg_assert.svh"

module mg_arq_tx
  import mg_pkg::*;
  import mg_arq_pkg::*;
#(
    parameter int unsigned SEQ_BITS   = SEQ_W,
    parameter int unsigned MAX_WINDOW = WINDOW_MAX
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          us_tick_i,
    input  logic           [WINDOW_W-1:0] window_i,
    input  logic           [         7:0] retx_limit_i,
    input  logic           [ TIMER_W-1:0] timeout_us_i,
    input  logic                          active_i,
    input  logic                          send_allowed_i,
    input  mg_session_t                   session_i,
    input  logic                          session_reset_i,
    input  logic                          session_end_i,
    // host side
    input  logic                          txq_valid_i,
    output logic                          txq_ready_o,
    input  mg_txq_t                       txq_i,
    output logic                          tx_done_valid_o,
    input  logic                          tx_done_ready_i,
    output mg_tx_done_t                   tx_done_o,
    // framing unit
    output logic                          frame_req_valid_o,
    input  logic                          frame_req_ready_i,
    output mg_frame_req_t                 frame_req_o,
    input  logic                          frame_done_valid_i,
    input  mg_frame_done_t                frame_done_i,
    // PLCW of this session, already checked for type and session
    input  logic                          plcw_valid_i,
    input  logic           [SEQ_BITS-1:0] plcw_nr_i,
    input  logic           [SEQ_BITS-1:0] plcw_vr_i,
    input  logic                          plcw_flag_i,
    // double error reported by the frame store, one clock late
    input  logic                          ded_valid_i,
    input  mg_buf_id_t                    ded_buf_i,
    // buffer transfers
    output logic                          seq_free_o,
    output logic                          exp_free_o,
    output mg_buf_id_t                    free_buf_o,
    // status
    output logic                          retx_limit_o,
    output logic                          idle_o,
    output logic           [SEQ_BITS-1:0] vs_o,
    output logic           [SEQ_BITS-1:0] va_o,
    output logic                          evt_seq_tx_o,
    output logic                          evt_seq_retx_o,
    output logic                          evt_exp_tx_o,
    output logic                          evt_go_back_o,
    output logic                          evt_timeout_o,
    output logic                          upset_o
);

  localparam int unsigned EXP_PTR_W = $clog2(EXP_SLOTS);
  localparam int unsigned EXP_CNT_W = $clog2(EXP_SLOTS + 1);

  // The table holds a slot per sequence number at most, and one slot stays
  // free so that a full table differs from an empty one
  localparam int unsigned SLOTS = (SEQ_SLOTS < (1 << SEQ_BITS)) ? SEQ_SLOTS : (1 << SEQ_BITS);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned HELD_MAX = (BUFS_SEQ < SLOTS) ? BUFS_SEQ : SLOTS - 1;

  typedef logic [SEQ_BITS-1:0] seq_t;

  // sequence distance b - a modulo the sequence space
  function automatic seq_t seq_diff(seq_t b, seq_t a);
    return b - a;
  endfunction

  // Sequence number carried in a request. A narrow sequence space leaves
  // the upper bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_t frame_seq(mg_seq_t s);
    return seq_t'(s);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [1:0] {
    REQ_IDLE    = 2'd0,
    REQ_OFFERED = 2'd1,
    REQ_SENDING = 2'd2
  } req_state_e;

  typedef enum logic [1:0] {
    DONE_IDLE = 2'd0,
    DONE_SEQ  = 2'd1,
    DONE_EXP  = 2'd2
  } done_kind_e;

  // protocol state, voted
  typedef struct packed {
    seq_t                 vc;
    seq_t                 va;
    seq_t                 ns;
    seq_t                 vs;
    seq_t                 vt;
    logic [7:0]           rc;
    logic                 pending;
    logic                 hold;
    seq_t                 hold_vr;
    logic [TIMER_W-1:0]   timer;
    req_state_e           req;
    mg_frame_req_t        req_frame;
    logic                 flushing;
    logic                 reset_pending;
    logic [EXP_PTR_W-1:0] exp_head;
    logic [EXP_CNT_W-1:0] exp_count;
    done_kind_e           done;
    mg_tx_done_t          done_item;
    logic                 exp_sent;
    mg_tx_done_t          exp_sent_item;
  } state_t;

  state_t state_q;
  state_t state_d;

  // An upset copy is outvoted and written back by the register itself
  logic state_mismatch;

  // frame tables, voted like the protocol state
  seq_entry_t [SLOTS-1:0] seq_table_q;
  seq_entry_t [SLOTS-1:0] seq_table_d;
  exp_entry_t [EXP_SLOTS-1:0] exp_table_q;
  exp_entry_t [EXP_SLOTS-1:0] exp_table_d;
  logic seq_table_mismatch;
  logic exp_table_mismatch;

  logic txq_take;
  logic req_take;
  logic go_back;
  logic limit_hit;
  seq_t resume;
  logic [EXP_PTR_W-1:0] exp_tail;
  logic plcw_ok;
  seq_t d_nr;
  seq_t d_vr;
  seq_t d_vs;
  logic acked_move;
  logic hold_passed;
  logic seq_take;
  logic vc_acked;
  logic flag_back;
  logic expired;
  logic [TIMER_W-1:0] timeout;
  // A narrow sequence space reads only the low bits of the window
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WINDOW_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flush_done;

  // The small build's table uses the low four bits of the sequence number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W-1:0] seq_slot(seq_t s);
    return s[SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [EXP_PTR_W-1:0] exp_next(logic [EXP_PTR_W-1:0] p);
    return (p == EXP_PTR_W'(EXP_SLOTS - 1)) ? '0 : p + 1'b1;
  endfunction

  assign window = (window_i == '0) ? WINDOW_W'(1)
                : (window_i > WINDOW_W'(MAX_WINDOW)) ? WINDOW_W'(MAX_WINDOW) : window_i;
  assign timeout = (timeout_us_i == '0) ? TIMER_W'(1) : timeout_us_i;

  assign exp_tail = (32'(state_q.exp_head) + 32'(state_q.exp_count) >= EXP_SLOTS)
                  ? EXP_PTR_W'(32'(state_q.exp_head) + 32'(state_q.exp_count) - EXP_SLOTS)
                  : EXP_PTR_W'(32'(state_q.exp_head) + 32'(state_q.exp_count));

  // Take frames from the host while a session runs
  always_comb begin
    txq_ready_o = 1'b0;
    if (active_i && !state_q.flushing && !state_q.reset_pending && !session_end_i
        && !session_reset_i) begin
      if (txq_i.ftype == FRAME_SEQ) begin
        txq_ready_o = 32'(seq_diff(state_q.vt, state_q.vc)) < HELD_MAX;
      end else begin
        txq_ready_o = 32'(state_q.exp_count) < EXP_SLOTS;
      end
    end
  end
  assign txq_take = txq_valid_i && txq_ready_o;

  // Note a SEQ frame at its number
  always_comb begin
    seq_table_d = seq_table_q;
    if (txq_take && txq_i.ftype == FRAME_SEQ) begin
      seq_table_d[seq_slot(state_q.vt)] = '{buf_id: txq_i.buf_id, len: txq_i.len};
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(seq_table_q))
  ) u_seq_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (seq_table_d),
      .q_o       (seq_table_q),
      .mismatch_o(seq_table_mismatch)
  );

  // Keep the EXP queue and mark frames that meet a double error
  always_comb begin
    exp_table_d = exp_table_q;
    for (int e = 0; e < EXP_SLOTS; e++) begin
      if (ded_valid_i && exp_table_q[e].buf_id == ded_buf_i) exp_table_d[e].bad = 1'b1;
    end
    if (txq_take && txq_i.ftype == FRAME_EXP) begin
      exp_table_d[exp_tail] = '{buf_id: txq_i.buf_id, len: txq_i.len, moved: 1'b0, bad: 1'b0};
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

  // Check a PLCW against the frames sent
  assign d_nr = seq_diff(plcw_nr_i, state_q.va);
  assign d_vr = seq_diff(plcw_vr_i, state_q.va);
  assign d_vs = seq_diff(state_q.vs, state_q.va);
  assign plcw_ok = plcw_valid_i && active_i && !state_q.flushing
                && d_nr <= d_vs && d_vr <= d_vs && d_nr <= d_vr;
  assign acked_move = plcw_ok && d_nr != '0;
  assign hold_passed = state_q.hold && acked_move && seq_diff(state_q.hold_vr, state_q.va) < d_nr;
  assign flag_back = plcw_ok && plcw_flag_i && d_vr != d_vs
                  && !(state_q.hold && state_q.hold_vr == plcw_vr_i && !hold_passed);

  assign expired = active_i && !state_q.flushing && state_q.va != state_q.vs
                && !state_q.pending && us_tick_i && state_q.timer + 1'b1 >= timeout
                && !acked_move && !flag_back;

  assign req_take = frame_req_valid_o && frame_req_ready_i;
  assign seq_take = req_take && state_q.req_frame.ftype == FRAME_SEQ;

  // Work out N(S) and the retransmission count after the hand-over from the
  // registers, for both outcomes of the handshake, so that frame_req_ready_i
  // only selects at the end. A hand-over and a frame done never meet in one
  // clock.
  logic       resend_due;
  logic       take_ns;
  logic       abort_back;
  seq_t       d_ns;
  seq_t       d_req;
  logic       ns_behind;
  logic       at_limit;
  logic [8:0] rc_next;

  assign d_ns = seq_diff(state_q.ns, state_q.va);
  assign d_req = seq_diff(frame_seq(state_q.req_frame.seq), state_q.va);
  assign resend_due = state_q.req_frame.ftype == FRAME_SEQ && frame_seq(
      state_q.req_frame.seq
  ) == state_q.ns;
  assign take_ns = req_take && resend_due;
  assign abort_back = frame_done_valid_i && state_q.req == REQ_SENDING
                   && state_q.req_frame.ftype == FRAME_SEQ && frame_done_i.aborted && d_req < d_ns;
  assign rc_next = {1'b0, state_q.rc} + 9'd1;

  always_comb begin
    if (take_ns) ns_behind = d_ns + 1'b1 < d_nr;
    else if (abort_back) ns_behind = d_req < d_nr;
    else ns_behind = d_ns < d_nr;

    if (acked_move) at_limit = retx_limit_i == '0;
    else if (take_ns && state_q.pending) at_limit = rc_next >= {1'b0, retx_limit_i};
    else at_limit = state_q.rc >= retx_limit_i;
  end

  assign vc_acked = seq_diff(
      state_q.va, state_q.vc
  ) != '0 && seq_diff(
      state_q.va, state_q.vc
  ) <= seq_diff(
      state_q.vt, state_q.vc
  );

  assign flush_done = state_q.flushing && state_q.req == REQ_IDLE && state_q.done == DONE_IDLE
                   && !state_q.exp_sent && state_q.vc == state_q.vt && state_q.exp_count == '0;

  // Candidates for the next offer
  logic offer_exp;
  logic offer_resend;
  logic offer_new;

  // Hold the next EXP frame while the last one's completion waits, because
  // the completion slot holds one frame
  assign offer_exp = state_q.exp_count != '0 && !exp_table_q[state_q.exp_head].bad
                  && !state_q.exp_sent;
  assign offer_resend = state_q.exp_count == '0 && state_q.ns != state_q.vs;
  assign offer_new = state_q.exp_count == '0 && state_q.vs != state_q.vt && seq_diff(
      state_q.vs, state_q.va
  ) < seq_t'(window);

  always_comb begin
    state_d = state_q;
    go_back = 1'b0;
    limit_hit = 1'b0;
    resume = state_q.va;
    seq_free_o = 1'b0;
    exp_free_o = 1'b0;
    free_buf_o = state_q.done_item.buf_id;
    evt_seq_tx_o = 1'b0;
    evt_seq_retx_o = 1'b0;
    evt_exp_tx_o = 1'b0;

    // Number a new SEQ frame, or queue an EXP frame
    if (txq_take) begin
      if (txq_i.ftype == FRAME_SEQ) begin
        state_d.vt = state_q.vt + 1'b1;
      end else begin
        state_d.exp_count = state_q.exp_count + 1'b1;
      end
    end

    // Hand the offered frame to the framing unit
    if (req_take) begin
      state_d.req = REQ_SENDING;
      if (state_q.req_frame.ftype == FRAME_EXP) begin
        evt_exp_tx_o = 1'b1;
        state_d.exp_head = exp_next(state_q.exp_head);
        state_d.exp_count = state_d.exp_count - 1'b1;
      end else begin
        state_d.timer = '0;
        if (frame_seq(state_q.req_frame.seq) == state_q.vs) begin
          evt_seq_tx_o = 1'b1;
          state_d.vs   = state_q.vs + 1'b1;
        end else begin
          evt_seq_retx_o = 1'b1;
        end
        if (resend_due) begin
          state_d.ns = state_q.ns + 1'b1;
          if (state_q.pending) begin
            state_d.pending = 1'b0;
            state_d.rc = rc_next[7:0];
          end
        end
      end
    end

    // Close the frame the framing unit has finished
    if (frame_done_valid_i && state_q.req == REQ_SENDING) begin
      state_d.req = REQ_IDLE;
      if (state_q.req_frame.ftype == FRAME_EXP) begin
        state_d.exp_sent = 1'b1;
        state_d.exp_sent_item = '{
            buf_id: state_q.req_frame.buf_id,
            status: frame_done_i.aborted ? TXD_DROPPED : TXD_SENT
        };
      end else if (abort_back) begin
        // the frame never left complete, so send it again uncounted
        state_d.ns = frame_seq(state_q.req_frame.seq);
      end
    end

    // Apply the acknowledgment of a PLCW
    if (acked_move) begin
      state_d.va = plcw_nr_i;
      state_d.rc = '0;
      state_d.timer = '0;
      if (hold_passed) state_d.hold = 1'b0;
      if (ns_behind) begin
        state_d.ns = plcw_nr_i;
        state_d.pending = 1'b0;
      end
    end

    // Go back on a retransmit flag, once per resume point
    if (flag_back) begin
      go_back = 1'b1;
      resume = plcw_vr_i;
      state_d.hold = 1'b1;
      state_d.hold_vr = plcw_vr_i;
    end

    // Count the sender timer, and go back to V(A) when it expires
    if (expired) begin
      go_back = 1'b1;
      resume = state_q.va;
      state_d.hold = 1'b0;
      state_d.timer = '0;
    end else if (us_tick_i && state_q.va != state_q.vs && !state_q.pending && !seq_take
                 && !acked_move) begin
      state_d.timer = state_q.timer + 1'b1;
    end

    if (go_back) begin
      if (at_limit) begin
        limit_hit = 1'b1;
      end else begin
        state_d.ns = resume;
        state_d.pending = 1'b1;
      end
    end

    // Offer the next frame: EXP first, then a resend, then a new SEQ frame.
    // The choice reads the registered pointers, so a go-back of this clock
    // shows in the offer after this one. The frame is loaded in every clock
    // without a request and only the offer waits for the late conditions,
    // which keeps the table read off the go-back path.
    if (state_q.req == REQ_IDLE) begin
      if (offer_exp) begin
        state_d.req_frame = '{
            buf_id: exp_table_q[state_q.exp_head].buf_id,
            ftype: FRAME_EXP,
            seq: '0,
            session: session_i,
            len: exp_table_q[state_q.exp_head].len
        };
      end else if (offer_resend) begin
        state_d.req_frame = '{
            buf_id: seq_table_q[seq_slot(state_q.ns)].buf_id,
            ftype: FRAME_SEQ,
            seq: mg_seq_t'(state_q.ns),
            session: session_i,
            len: seq_table_q[seq_slot(state_q.ns)].len
        };
      end else if (offer_new) begin
        state_d.req_frame = '{
            buf_id: seq_table_q[seq_slot(state_q.vs)].buf_id,
            ftype: FRAME_SEQ,
            seq: mg_seq_t'(state_q.vs),
            session: session_i,
            len: seq_table_q[seq_slot(state_q.vs)].len
        };
      end
      if ((offer_exp || offer_resend || offer_new) && !state_q.flushing && !state_q.reset_pending
          && send_allowed_i && !limit_hit && !session_end_i && !session_reset_i) begin
        state_d.req = REQ_OFFERED;
      end
    end

    // Finish a completion the host has taken, then free its buffer
    if (tx_done_valid_o && tx_done_ready_i) begin
      if (state_q.done == DONE_SEQ) begin
        seq_free_o = 1'b1;
      end else begin
        exp_free_o = 1'b1;
      end
      state_d.done = DONE_IDLE;
    end

    // Pick the next completion: a sent EXP frame, a dropped EXP frame, then
    // SEQ frames in order
    if (state_q.done == DONE_IDLE) begin
      if (state_q.exp_sent) begin
        state_d.done = DONE_EXP;
        state_d.done_item = state_q.exp_sent_item;
        state_d.exp_sent = 1'b0;
      end else if (state_q.exp_count != '0 && state_q.req == REQ_IDLE
                   && (exp_table_q[state_q.exp_head].bad || state_q.flushing)) begin
        state_d.done = DONE_EXP;
        state_d.done_item = '{buf_id: exp_table_q[state_q.exp_head].buf_id, status: TXD_DROPPED};
        state_d.exp_head = exp_next(state_q.exp_head);
        state_d.exp_count = state_d.exp_count - 1'b1;
      end else if (vc_acked
                   || state_q.flushing && state_q.req == REQ_IDLE && state_q.vc != state_q.vt) begin
        state_d.done = DONE_SEQ;
        state_d.done_item = '{
            buf_id: seq_table_q[seq_slot(state_q.vc)].buf_id,
            status: vc_acked ? TXD_ACKED : TXD_UNCONFIRMED
        };
        state_d.vc = state_q.vc + 1'b1;
      end
    end

    // End the session: complete everything held, then clear
    if (session_end_i || session_reset_i) begin
      state_d.flushing = 1'b1;
      if (session_reset_i) state_d.reset_pending = 1'b1;
    end
    if (flush_done && !session_end_i && !session_reset_i) begin
      state_d.flushing = 1'b0;
      state_d.va = state_q.vt;
      state_d.ns = state_q.vt;
      state_d.vs = state_q.vt;
      state_d.pending = 1'b0;
      state_d.hold = 1'b0;
      state_d.rc = '0;
      state_d.timer = '0;
    end
    if (state_q.reset_pending && !state_q.flushing) begin
      state_d = '0;
    end
  end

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

  assign frame_req_valid_o = state_q.req == REQ_OFFERED;
  assign frame_req_o = state_q.req_frame;
  assign tx_done_valid_o = state_q.done != DONE_IDLE;
  assign tx_done_o = state_q.done_item;
  assign retx_limit_o = limit_hit;
  assign idle_o = !state_q.flushing && !state_q.reset_pending;
  assign vs_o = state_q.vs;
  assign va_o = state_q.va;
  assign evt_go_back_o = go_back && !limit_hit;
  assign evt_timeout_o = expired;

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(3)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i({state_mismatch, seq_table_mismatch, exp_table_mismatch}),
      .upset_o   (upset_o)
  );

  `MG_ASSERT(req_stable, frame_req_valid_o && !frame_req_ready_i |=> frame_req_valid_o && $stable
                         (frame_req_o), clk_i, rst_ni)
  `MG_ASSERT(done_stable, tx_done_valid_o && !tx_done_ready_i |=> tx_done_valid_o && $stable
                          (tx_done_o), clk_i, rst_ni)
  `MG_ASSERT_NEVER(done_unasked, frame_done_valid_i && state_q.req != REQ_SENDING, clk_i, rst_ni)
  `MG_ASSERT_NEVER(done_other_buffer,
                   frame_done_valid_i && frame_done_i.buf_id != state_q.req_frame.buf_id, clk_i,
                   rst_ni)
  `MG_ASSERT(window_bound, seq_diff(state_q.vs, state_q.va) <= seq_t'(MAX_WINDOW), clk_i, rst_ni)
  `MG_ASSERT(pointer_order, state_q.flushing || seq_diff(state_q.va, state_q.vc) <= seq_diff(
             state_q.vt, state_q.vc) && seq_diff(state_q.ns, state_q.va) <= seq_diff(
             state_q.vs, state_q.va) && seq_diff(state_q.vs, state_q.va) <= seq_diff(
             state_q.vt, state_q.va), clk_i, rst_ni)
  `MG_ASSERT_NEVER(ack_beyond_vs, plcw_ok && d_nr > d_vs, clk_i, rst_ni)
  `MG_ASSERT(held_bound, 32'(seq_diff(state_q.vt, state_q.vc)) <= HELD_MAX, clk_i, rst_ni)
  `MG_ASSERT_INIT(window_in_half, MAX_WINDOW >= 1 && MAX_WINDOW <= (1 << (SEQ_BITS - 1)))

endmodule
