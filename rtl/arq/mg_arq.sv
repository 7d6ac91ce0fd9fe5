// Go-back-n link unit

`include "mg_assert.svh"

module mg_arq
  import mg_pkg::*;
  import mg_arq_pkg::*;
#(
    parameter int unsigned SEQ_BITS   = SEQ_W,
    parameter int unsigned MAX_WINDOW = WINDOW_MAX
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          us_tick_i,
    input  mg_arq_cfg_t                   cfg_i,
    input  logic             [      23:0] sender_timeout_us_i,
    input  logic             [      23:0] plcw_floor_us_i,
    input  mg_session_info_t              session_i,
    input  logic                          session_reset_i,
    input  logic                          session_end_i,
    input  logic             [ESN0_W-1:0] esn0_i,
    // host side
    input  logic                          txq_valid_i,
    output logic                          txq_ready_o,
    input  mg_txq_t                       txq_i,
    output logic                          tx_done_valid_o,
    input  logic                          tx_done_ready_i,
    output mg_tx_done_t                   tx_done_o,
    output logic                          rxq_valid_o,
    input  logic                          rxq_ready_i,
    output mg_rx_deliver_t                rxq_o,
    input  logic                          rx_delivered_valid_i,
    input  mg_rx_delivered_t              rx_delivered_i,
    // mg_cs
    output logic                          frame_req_valid_o,
    input  logic                          frame_req_ready_i,
    output mg_frame_req_t                 frame_req_o,
    input  logic                          frame_done_valid_i,
    input  mg_frame_done_t                frame_done_i,
    output logic                          plcw_valid_o,
    input  logic                          plcw_ready_i,
    output logic             [  CW_W-1:0] plcw_o,
    input  logic                          rx_frame_valid_i,
    output logic                          rx_frame_ready_o,
    input  mg_rx_frame_t                  rx_frame_i,
    input  logic                          rx_cw_valid_i,
    input  logic             [  CW_W-1:0] rx_cw_i,
    // mg_buf
    output logic                          xfer_req_valid_o,
    input  logic                          xfer_req_ready_i,
    output mg_buf_xfer_req_t              xfer_req_o,
    input  logic                          xfer_rsp_valid_i,
    input  mg_buf_xfer_rsp_t              xfer_rsp_i,
    input  logic                          ded_valid_i,
    input  mg_buf_id_t                    ded_buf_i,
    // mg_mac
    output logic                          peer_esn0_valid_o,
    output logic             [ESN0_W-1:0] peer_esn0_o,
    output logic                          retx_limit_o,
    // status
    output mg_seq_t                       vs_o,
    output mg_seq_t                       va_o,
    output mg_seq_t                       vr_o,
    output mg_seq_t                       nr_o,
    output mg_arq_evt_t                   evt_o
);

  logic                active;
  logic                send_allowed;
  logic [        24:0] timeout_sum;

  // Sequence numbers inside the unit have SEQ_BITS bits, and the ports carry
  // them zero-extended
  logic [SEQ_BITS-1:0] vs;
  logic [SEQ_BITS-1:0] va;
  logic [SEQ_BITS-1:0] vr;
  logic [SEQ_BITS-1:0] nr;

  // registers at the edges of the unit, voted like its state
  typedef struct packed {
    logic [23:0] allowance;
    logic [23:0] airtime;
    logic [23:0] timeout;
    logic [23:0] plcw_period;
    logic        ready;
    logic        plcw_valid;
    mg_plcw_t    plcw;
    logic        ded_valid;
    mg_buf_id_t  ded_buf;
    logic        retx_limit;
    mg_arq_evt_t evt;
  } edge_t;

  // The three timeout terms lead the struct and reset to all ones
  localparam int unsigned TERMS_W = 72;
  localparam logic [$bits(
edge_t
)-1:0] EDGE_RESET = {
    {TERMS_W{1'b1}}, {($bits(edge_t) - TERMS_W) {1'b0}}
  };

  edge_t                     edge_q;
  edge_t                     edge_d;
  logic                      edge_mismatch;
  logic                      edge_upset;
  logic                      tx_upset;
  logic                      rx_upset;
  logic                      xfer_upset;

  logic       [        23:0] allowance_q;
  logic       [        23:0] airtime_q;
  logic       [        23:0] timeout_q;
  logic                      ready_q;
  logic                      plcw_valid_q;
  // type and session were checked when the word was taken
  /* verilator lint_off UNUSEDSIGNAL */
  mg_plcw_t                  plcw_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      ded_valid_q;
  mg_buf_id_t                ded_buf_q;
  logic                      rx_frame_ready;
  logic                      txq_ready;

  logic                      tx_seq_free;
  logic                      tx_exp_free;
  mg_buf_id_t                tx_free_buf;
  logic                      rx_set;
  mg_buf_id_t                rx_buf;
  xfer_op_e                  rx_op;
  logic       [NUM_BUFS-1:0] rx_release;
  logic                      moved_valid;
  mg_buf_id_t                moved_buf;
  logic                      xfer_busy;
  logic                      retx_limit;
  logic                      tx_idle;

  logic                      evt_seq_tx;
  logic                      evt_seq_retx;
  logic                      evt_exp_tx;
  logic                      evt_go_back;
  logic                      evt_timeout;
  logic                      evt_seq_rx_ok;
  logic                      evt_seq_rx_gap;
  logic                      evt_seq_rx_rep;
  logic                      evt_exp_rx_ok;
  logic                      evt_plcw_tx;

  assign active = session_i.active;
  assign send_allowed = session_i.active && session_i.committed
                     && (session_i.full_duplex || session_i.tx_turn);

  // Add the programmed allowance to the airtimes from mg_mac, saturated. Both
  // terms are registered first, so the adder starts at the voted registers.
  assign timeout_sum = {1'b0, allowance_q} + {1'b0, airtime_q};

  // Take the timeout terms, open the ports one clock after reset, and
  // register PLCWs of this session and double-error reports
  always_comb begin
    edge_d = edge_q;
    edge_d.allowance = cfg_i.sender_timeout_us;
    edge_d.airtime = sender_timeout_us_i;
    edge_d.timeout = timeout_sum[24] ? '1 : timeout_sum[23:0];
    edge_d.plcw_period = (cfg_i.plcw_timer_us > plcw_floor_us_i) ? cfg_i.plcw_timer_us
                                                                 : plcw_floor_us_i;
    edge_d.ready = 1'b1;
    edge_d.plcw_valid = rx_cw_valid_i && rx_cw_i[31:28] == CW_PLCW && active
                     && rx_cw_i[27:24] == session_i.session;
    if (rx_cw_valid_i) edge_d.plcw = rx_cw_i;
    edge_d.ded_valid = ded_valid_i;
    edge_d.ded_buf = ded_buf_i;

    // Register the limit pulse for mg_mac and the events for the counters
    edge_d.retx_limit = retx_limit;
    edge_d.evt.exp_tx = evt_exp_tx;
    edge_d.evt.seq_tx = evt_seq_tx;
    edge_d.evt.seq_retx = evt_seq_retx;
    edge_d.evt.exp_rx_ok = evt_exp_rx_ok;
    edge_d.evt.seq_rx_ok = evt_seq_rx_ok;
    edge_d.evt.seq_rx_gap = evt_seq_rx_gap;
    edge_d.evt.seq_rx_rep = evt_seq_rx_rep;
    edge_d.evt.plcw_tx = evt_plcw_tx;
    edge_d.evt.plcw_rx = edge_q.plcw_valid;
    edge_d.evt.go_back = evt_go_back;
    edge_d.evt.timeout = evt_timeout;
    edge_d.evt.tmr_upset = edge_upset || tx_upset || rx_upset || xfer_upset;
  end

  mg_tmr_reg #(
      .WIDTH      ($bits(edge_t)),
      .RESET_VALUE(EDGE_RESET)
  ) u_edge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (edge_d),
      .q_o       (edge_q),
      .mismatch_o(edge_mismatch)
  );

  // Gather the upsets of the voted registers, voted again in the edge register
  mg_tmr_gather #(
      .REGISTERS(1)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i(edge_mismatch),
      .upset_o   (edge_upset)
  );

  assign allowance_q = edge_q.allowance;
  assign airtime_q = edge_q.airtime;
  assign timeout_q = edge_q.timeout;
  assign ready_q = edge_q.ready;
  assign plcw_valid_q = edge_q.plcw_valid;
  assign plcw_q = edge_q.plcw;
  assign ded_valid_q = edge_q.ded_valid;
  assign ded_buf_q = edge_q.ded_buf;
  assign retx_limit_o = edge_q.retx_limit;
  assign evt_o = edge_q.evt;

  assign peer_esn0_valid_o = plcw_valid_q;
  assign peer_esn0_o = ESN0_W'(plcw_q.esn0);

  mg_arq_tx #(
      .SEQ_BITS  (SEQ_BITS),
      .MAX_WINDOW(MAX_WINDOW)
  ) u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .us_tick_i         (us_tick_i),
      .window_i          (cfg_i.window),
      .retx_limit_i      (cfg_i.retx_limit),
      .timeout_us_i      (timeout_q),
      .active_i          (active),
      .send_allowed_i    (send_allowed),
      .session_i         (session_i.session),
      .session_reset_i   (session_reset_i),
      .session_end_i     (session_end_i),
      .txq_valid_i       (txq_valid_i && ready_q),
      .txq_ready_o       (txq_ready),
      .txq_i             (txq_i),
      .tx_done_valid_o   (tx_done_valid_o),
      .tx_done_ready_i   (tx_done_ready_i),
      .tx_done_o         (tx_done_o),
      .frame_req_valid_o (frame_req_valid_o),
      .frame_req_ready_i (frame_req_ready_i),
      .frame_req_o       (frame_req_o),
      .frame_done_valid_i(frame_done_valid_i),
      .frame_done_i      (frame_done_i),
      .plcw_valid_i      (plcw_valid_q),
      .plcw_nr_i         (SEQ_BITS'(plcw_q.nr)),
      .plcw_vr_i         (SEQ_BITS'(plcw_q.vr)),
      .plcw_flag_i       (plcw_q.retransmit),
      .ded_valid_i       (ded_valid_q),
      .ded_buf_i         (ded_buf_q),
      .seq_free_o        (tx_seq_free),
      .exp_free_o        (tx_exp_free),
      .free_buf_o        (tx_free_buf),
      .retx_limit_o      (retx_limit),
      .idle_o            (tx_idle),
      .vs_o              (vs),
      .va_o              (va),
      .evt_seq_tx_o      (evt_seq_tx),
      .evt_seq_retx_o    (evt_seq_retx),
      .evt_exp_tx_o      (evt_exp_tx),
      .evt_go_back_o     (evt_go_back),
      .evt_timeout_o     (evt_timeout),
      .upset_o           (tx_upset)
  );

  assign txq_ready_o = txq_ready && ready_q;

  mg_arq_rx #(
      .SEQ_BITS(SEQ_BITS)
  ) u_rx (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .us_tick_i           (us_tick_i),
      .plcw_timer_us_i     (edge_q.plcw_period),
      .active_i            (active),
      .session_i           (session_i.session),
      .session_reset_i     (session_reset_i),
      .session_end_i       (session_end_i),
      .esn0_i              (esn0_i),
      .rx_frame_valid_i    (rx_frame_valid_i && ready_q),
      .rx_frame_ready_o    (rx_frame_ready),
      .rx_frame_i          (rx_frame_i),
      .plcw_valid_o        (plcw_valid_o),
      .plcw_ready_i        (plcw_ready_i),
      .plcw_o              (plcw_o),
      .rxq_valid_o         (rxq_valid_o),
      .rxq_ready_i         (rxq_ready_i),
      .rxq_o               (rxq_o),
      .rx_delivered_valid_i(rx_delivered_valid_i),
      .rx_delivered_i      (rx_delivered_i),
      .ded_valid_i         (ded_valid_q),
      .ded_buf_i           (ded_buf_q),
      .xfer_set_o          (rx_set),
      .xfer_buf_o          (rx_buf),
      .xfer_op_o           (rx_op),
      .release_o           (rx_release),
      .moved_valid_i       (moved_valid),
      .moved_buf_i         (moved_buf),
      .vr_o                (vr),
      .nr_o                (nr),
      .evt_seq_rx_ok_o     (evt_seq_rx_ok),
      .evt_seq_rx_gap_o    (evt_seq_rx_gap),
      .evt_seq_rx_rep_o    (evt_seq_rx_rep),
      .evt_exp_rx_ok_o     (evt_exp_rx_ok),
      .evt_plcw_tx_o       (evt_plcw_tx),
      .upset_o             (rx_upset)
  );

  assign rx_frame_ready_o = rx_frame_ready && ready_q;

  mg_arq_xfer u_xfer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tx_set_i        (tx_seq_free),
      .tx_buf_i        (tx_free_buf),
      .tx_op_i         (XOP_SEQ_FREE),
      .rx_set_i        (rx_set),
      .rx_buf_i        (rx_buf),
      .rx_op_i         (rx_op),
      .rx_len_i        (rx_frame_i.len),
      .exp_set_i       (tx_exp_free),
      .exp_buf_i       (tx_free_buf),
      .release_i       (rx_release),
      .busy_o          (xfer_busy),
      .moved_valid_o   (moved_valid),
      .moved_buf_o     (moved_buf),
      .xfer_req_valid_o(xfer_req_valid_o),
      .xfer_req_ready_i(xfer_req_ready_i),
      .xfer_req_o      (xfer_req_o),
      .xfer_rsp_valid_i(xfer_rsp_valid_i),
      .xfer_rsp_i      (xfer_rsp_i),
      .upset_o         (xfer_upset)
  );

  assign vs_o = mg_seq_t'(vs);
  assign va_o = mg_seq_t'(va);
  assign vr_o = mg_seq_t'(vr);
  assign nr_o = mg_seq_t'(nr);

  // The idle flags serve the testbench's end checks through hierarchy. Of the
  // session record only the fields that gate the link are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = xfer_busy ^ tx_idle ^ ^session_i;
  /* verilator lint_on UNUSEDSIGNAL */

  `MG_ASSERT(txq_stable_seen, txq_valid_i && !txq_ready_o |=> txq_valid_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(tx_and_exp_free, tx_seq_free && tx_exp_free, clk_i, rst_ni)
  `MG_ASSERT_NEVER(free_meets_record, tx_seq_free && rx_set && tx_free_buf == rx_buf, clk_i, rst_ni)

endmodule
