// Framing unit

`include "mg_assert.svh"

module mg_cs
  import mg_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // the code rate and the turn apply to framing
  /* verilator lint_off UNUSEDSIGNAL */
  input  mg_session_info_t       session_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [LINK_ADDR_W-1:0] local_addr_i,
  input  logic [LINK_ADDR_W-1:0] peer_addr_i,
  input  logic                   frame_req_valid_i,
  output logic                   frame_req_ready_o,
  input  mg_frame_req_t          frame_req_i,
  output logic                   frame_done_valid_o,
  output mg_frame_done_t         frame_done_o,
  input  logic                   plcw_valid_i,
  output logic                   plcw_ready_o,
  input  logic [CW_W-1:0]        plcw_i,
  input  logic                   mac_cw_valid_i,
  output logic                   mac_cw_ready_o,
  input  logic [CW_W-1:0]        mac_cw_i,
  input  logic                   tx_flush_i,
  output logic                   txb_valid_o,
  input  logic                   txb_ready_i,
  output mg_tx_beat_t            txb_o,
  input  logic                   dec_valid_i,
  output logic                   dec_ready_o,
  input  mg_dec_beat_t           dec_i,
  output logic                   rx_frame_valid_o,
  input  logic                   rx_frame_ready_i,
  output mg_rx_frame_t           rx_frame_o,
  output logic                   rx_cw_valid_o,
  output logic [CW_W-1:0]        rx_cw_o,
  output logic                   txm_req_valid_o,
  input  logic                   txm_req_ready_i,
  output mg_buf_mem_req_t        txm_req_o,
  input  logic                   txm_rsp_valid_i,
  input  mg_buf_mem_rsp_t        txm_rsp_i,
  output logic                   rxm_req_valid_o,
  input  logic                   rxm_req_ready_i,
  output mg_buf_mem_req_t        rxm_req_o,
  // receive writes get no answer
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                   rxm_rsp_valid_i,
  input  mg_buf_mem_rsp_t        rxm_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   xfer_req_valid_o,
  input  logic                   xfer_req_ready_i,
  output mg_buf_xfer_req_t       xfer_req_o,
  input  logic                   xfer_rsp_valid_i,
  input  mg_buf_xfer_rsp_t       xfer_rsp_i,
  output logic                   frame_boundary_o,
  output logic                   tx_frame_active_o,
  output logic                   tx_frame_busy_o,
  output mg_cs_evt_t             evt_o
);

  logic             tx_xfer_valid;
  logic             tx_xfer_ready;
  mg_buf_xfer_req_t tx_xfer_req;
  logic             rx_xfer_valid;
  logic             rx_xfer_ready;
  mg_buf_xfer_req_t rx_xfer_req;
  logic             rsp_to_rx_q;
  logic             frame_start;
  logic             plcw_start;

  // In a committed half-duplex session a new frame starts only while this
  // side may send frames in its turn
  assign frame_start = !(session_i.committed && !session_i.full_duplex && !session_i.tx_turn);

  // In half duplex a PLCW waits for the next turn once the turn word is due,
  // because behind the turn word it would reach the peer in the peer's turn
  assign plcw_start = session_i.full_duplex || session_i.tx_turn;

  // Transmit side
  mg_cs_tx u_tx (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .code_rate_i        (session_i.tx_code_rate),
    .frame_start_i      (frame_start),
    .plcw_start_i       (plcw_start),
    .flush_i            (tx_flush_i),
    .peer_addr_i        (peer_addr_i),
    .frame_req_valid_i  (frame_req_valid_i),
    .frame_req_ready_o  (frame_req_ready_o),
    .frame_req_i        (frame_req_i),
    .frame_done_valid_o (frame_done_valid_o),
    .frame_done_o       (frame_done_o),
    .plcw_valid_i       (plcw_valid_i),
    .plcw_ready_o       (plcw_ready_o),
    .plcw_i             (plcw_i),
    .mac_cw_valid_i     (mac_cw_valid_i),
    .mac_cw_ready_o     (mac_cw_ready_o),
    .mac_cw_i           (mac_cw_i),
    .txb_valid_o        (txb_valid_o),
    .txb_ready_i        (txb_ready_i),
    .txb_o              (txb_o),
    .mem_req_valid_o    (txm_req_valid_o),
    .mem_req_ready_i    (txm_req_ready_i),
    .mem_req_o          (txm_req_o),
    .mem_rsp_valid_i    (txm_rsp_valid_i),
    .mem_rsp_i          (txm_rsp_i),
    .xfer_req_valid_o   (tx_xfer_valid),
    .xfer_req_ready_i   (tx_xfer_ready),
    .xfer_req_o         (tx_xfer_req),
    .xfer_rsp_valid_i   (xfer_rsp_valid_i && !rsp_to_rx_q),
    .xfer_rsp_i         (xfer_rsp_i),
    .frame_boundary_o   (frame_boundary_o),
    .frame_active_o     (tx_frame_active_o),
    .frame_busy_o       (tx_frame_busy_o),
    .evt_frame_done_o   (evt_o.tx_frame_done),
    .evt_frame_abort_o  (evt_o.tx_frame_abort),
    .evt_ctrl_blk_o     (evt_o.tx_ctrl_blk)
  );

  // Receive side
  mg_cs_rx u_rx (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .local_addr_i        (local_addr_i),
    .dec_valid_i         (dec_valid_i),
    .dec_ready_o         (dec_ready_o),
    .dec_i               (dec_i),
    .rx_frame_valid_o    (rx_frame_valid_o),
    .rx_frame_ready_i    (rx_frame_ready_i),
    .rx_frame_o          (rx_frame_o),
    .rx_cw_valid_o       (rx_cw_valid_o),
    .rx_cw_o             (rx_cw_o),
    .mem_req_valid_o     (rxm_req_valid_o),
    .mem_req_ready_i     (rxm_req_ready_i),
    .mem_req_o           (rxm_req_o),
    .xfer_req_valid_o    (rx_xfer_valid),
    .xfer_req_ready_i    (rx_xfer_ready),
    .xfer_req_o          (rx_xfer_req),
    .xfer_rsp_valid_i    (xfer_rsp_valid_i && rsp_to_rx_q),
    .xfer_rsp_i          (xfer_rsp_i),
    .evt_frame_ok_o      (evt_o.rx_frame_ok),
    .evt_crc_error_o     (evt_o.rx_crc_error),
    .evt_len_error_o     (evt_o.rx_len_error),
    .evt_partial_drop_o  (evt_o.rx_partial_drop),
    .evt_ctrl_ok_o       (evt_o.rx_ctrl_ok),
    .evt_ctrl_bad_o      (evt_o.rx_ctrl_bad),
    .evt_no_buffer_o     (evt_o.rx_no_buffer),
    .evt_addr_mismatch_o (evt_o.rx_addr_mismatch)
  );

  logic pick_rx;
  logic held_q;
  logic held_rx_q;

  // Share the ownership port, receive side first, and keep a waiting request
  // on the port until it is taken
  assign pick_rx = held_q ? held_rx_q : rx_xfer_valid;
  assign xfer_req_valid_o = pick_rx ? rx_xfer_valid : tx_xfer_valid;
  assign xfer_req_o = pick_rx ? rx_xfer_req : tx_xfer_req;
  assign rx_xfer_ready = pick_rx && xfer_req_ready_i;
  assign tx_xfer_ready = !pick_rx && xfer_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_rx_q   <= 1'b0;
      rsp_to_rx_q <= 1'b0;
    end else begin
      held_q    <= xfer_req_valid_o && !xfer_req_ready_i;
      held_rx_q <= pick_rx;
      // Route the answer to the side whose request was taken
      if (xfer_req_valid_o && xfer_req_ready_i) begin
        rsp_to_rx_q <= pick_rx;
      end
    end
  end

  `MG_ASSERT_NEVER(rx_write_answered, rxm_rsp_valid_i, clk_i, rst_ni)

  // Shared ownership port
  `MG_ASSERT(rx_xfer_held, rx_xfer_valid && !rx_xfer_ready |=> rx_xfer_valid && $stable(rx_xfer_req),
             clk_i, rst_ni)
  `MG_ASSERT(tx_xfer_held, tx_xfer_valid && !tx_xfer_ready |=> tx_xfer_valid && $stable(tx_xfer_req),
             clk_i, rst_ni)
  `MG_ASSERT(xfer_answer_taken, xfer_rsp_valid_i |-> $past(xfer_req_valid_o && xfer_req_ready_i),
             clk_i, rst_ni)

endmodule
