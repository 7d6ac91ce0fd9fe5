// Mangaia-ISL modem top level

`include "mg_assert.svh"

module mg_modem
  import mg_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,

  // converters
  input  logic        adc_valid_i,
  input  mg_conv_t    adc_i,
  output logic        dac_valid_o,
  output mg_conv_t    dac_o,
  output logic        tx_on_o,

  // AXI4-Lite subordinate
  input  logic        s_axil_awvalid_i,
  output logic        s_axil_awready_o,
  input  logic [15:0] s_axil_awaddr_i,
  input  logic        s_axil_wvalid_i,
  output logic        s_axil_wready_o,
  input  logic [31:0] s_axil_wdata_i,
  input  logic [ 3:0] s_axil_wstrb_i,
  output logic        s_axil_bvalid_o,
  input  logic        s_axil_bready_i,
  output logic [ 1:0] s_axil_bresp_o,
  input  logic        s_axil_arvalid_i,
  output logic        s_axil_arready_o,
  input  logic [15:0] s_axil_araddr_i,
  output logic        s_axil_rvalid_o,
  input  logic        s_axil_rready_i,
  output logic [31:0] s_axil_rdata_o,
  output logic [ 1:0] s_axil_rresp_o,

  // AXI4 manager
  output logic        m_axi_awvalid_o,
  input  logic        m_axi_awready_i,
  output logic [ 3:0] m_axi_awid_o,
  output logic [47:0] m_axi_awaddr_o,
  output logic [ 7:0] m_axi_awlen_o,
  output logic [ 2:0] m_axi_awsize_o,
  output logic [ 1:0] m_axi_awburst_o,
  output logic        m_axi_wvalid_o,
  input  logic        m_axi_wready_i,
  output logic [63:0] m_axi_wdata_o,
  output logic [ 7:0] m_axi_wstrb_o,
  output logic        m_axi_wlast_o,
  input  logic        m_axi_bvalid_i,
  output logic        m_axi_bready_o,
  input  logic [ 3:0] m_axi_bid_i,
  input  logic [ 1:0] m_axi_bresp_i,
  output logic        m_axi_arvalid_o,
  input  logic        m_axi_arready_i,
  output logic [ 3:0] m_axi_arid_o,
  output logic [47:0] m_axi_araddr_o,
  output logic [ 7:0] m_axi_arlen_o,
  output logic [ 2:0] m_axi_arsize_o,
  output logic [ 1:0] m_axi_arburst_o,
  input  logic        m_axi_rvalid_i,
  output logic        m_axi_rready_o,
  input  logic [ 3:0] m_axi_rid_i,
  input  logic [63:0] m_axi_rdata_i,
  input  logic [ 1:0] m_axi_rresp_i,
  input  logic        m_axi_rlast_i,

  output logic        irq_o
);

  localparam int unsigned TICK_CLKS = CLK_HZ / 1_000_000;
  localparam int unsigned TICK_W = $clog2(TICK_CLKS);

  logic rst_n;

  // configuration
  mg_dfe_cfg_t dfe_cfg;
  mg_acq_cfg_t acq_cfg;
  mg_trk_cfg_t trk_cfg;
  mg_dmp_cfg_t dmp_cfg;
  mg_ldd_cfg_t ldd_cfg;
  mg_tx_cfg_t  tx_cfg;
  mg_arq_cfg_t arq_cfg;
  mg_mac_cfg_t mac_cfg;
  logic        scrub_enable;
  logic        host_connect;
  logic        host_teardown;

  // session
  mg_phy_cfg_t      tx_phy;
  mg_phy_cfg_t      rx_phy;
  logic             tx_enable;
  logic             tx_restart;
  logic             rx_restart;
  mg_session_info_t session;
  logic             session_reset;
  logic             session_end;
  logic             session_start;
  mg_end_cause_e    end_cause;
  logic [23:0]      sender_timeout_us;
  logic [23:0]      plcw_floor_us;
  logic [3:0]       mac_state;
  logic             refetch_error;

  // receive chain
  logic                    cic_valid;
  mg_cplx_t                cic_sample;
  logic                    mf_valid;
  mg_cplx_t                mf_sample;
  mg_dfe_snap_t            dfe_snap;
  logic                    agc_settled;
  logic                    adc_blank;
  logic signed [NCO_W-1:0] freq_offset;
  logic                    trk_start;
  logic                    acq_detect;
  logic [2:0]              acq_state;
  logic                    sym_valid;
  mg_cplx_t                sym;
  logic                    trk_lock;
  logic                    trk_loss;
  logic                    trk_slip;
  logic                    trk_freq_valid;
  logic signed [NCO_W-1:0] trk_freq_adj;
  mg_trk_snap_t            trk_snap;
  mg_trk_evt_t             trk_evt;
  logic                    dmp_blk_valid;
  mg_rx_blk_t              dmp_blk;
  logic                    llr_valid;
  mg_llr_t                 llr;
  logic                    llr_last;
  logic                    dmp_blk_abort;
  logic                    hdr_valid;
  mg_rx_blk_t              hdr;
  logic                    marker_lock;
  logic [ESN0_W-1:0]       esn0;
  mg_dmp_evt_t             dmp_evt;
  logic                    dec_valid;
  logic                    dec_ready;
  mg_dec_beat_t            dec;
  mg_ldd_evt_t             ldd_evt;

  // transmit chain
  logic        txb_valid;
  logic        txb_ready;
  mg_tx_beat_t txb;
  logic        tx_leadin;
  logic        tx_taken;
  logic        tx_taken_ctrl;
  mg_tx_evt_t  tx_evt;

  // framing and link
  logic              frame_req_valid;
  logic              frame_req_ready;
  mg_frame_req_t     frame_req;
  logic              frame_done_valid;
  mg_frame_done_t    frame_done;
  logic              plcw_valid;
  logic              plcw_ready;
  logic [CW_W-1:0]   plcw;
  logic              mac_cw_valid;
  logic              mac_cw_ready;
  logic [CW_W-1:0]   mac_cw;
  logic              rx_frame_valid;
  logic              rx_frame_ready;
  mg_rx_frame_t      rx_frame;
  logic              rx_cw_valid;
  logic [CW_W-1:0]   rx_cw;
  logic              frame_boundary;
  logic              tx_frame_active;
  logic              tx_frame_busy;
  logic              tx_frames;
  logic              tx_drop;
  logic              tx_flush;
  mg_session_info_t  link_session;
  mg_cs_evt_t        cs_evt;
  logic              txq_valid;
  logic              txq_ready;
  mg_txq_t           txq;
  logic              tx_done_valid;
  logic              tx_done_ready;
  mg_tx_done_t       tx_done;
  logic              rxq_valid;
  logic              rxq_ready;
  mg_rx_deliver_t    rxq;
  logic              rx_delivered_valid;
  mg_rx_delivered_t  rx_delivered;
  logic              peer_esn0_valid;
  logic [ESN0_W-1:0] peer_esn0;
  logic              retx_limit;
  mg_seq_t           arq_vs;
  mg_seq_t           arq_va;
  mg_seq_t           arq_vr;
  mg_seq_t           arq_nr;
  mg_arq_evt_t       arq_evt;
  logic              mac_upset;

  // frame store
  logic                                  buf_init_done;
  logic             [MEM_CLIENTS-1:0]    mem_req_valid;
  logic             [MEM_CLIENTS-1:0]    mem_req_ready;
  mg_buf_mem_req_t  [MEM_CLIENTS-1:0]    mem_req;
  logic             [MEM_CLIENTS-1:0]    mem_rsp_valid;
  mg_buf_mem_rsp_t  [MEM_CLIENTS-1:0]    mem_rsp;
  logic             [XFER_CLIENTS-1:0]   xfer_req_valid;
  logic             [XFER_CLIENTS-1:0]   xfer_req_ready;
  mg_buf_xfer_req_t [XFER_CLIENTS-1:0]   xfer_req;
  logic             [XFER_CLIENTS-1:0]   xfer_rsp_valid;
  mg_buf_xfer_rsp_t [XFER_CLIENTS-1:0]   xfer_rsp;
  logic                                  ded_valid;
  mg_buf_ded_t                           ded;
  mg_buf_evt_t                           buf_evt;

  // microsecond tick
  logic [TICK_W-1:0] tick_count_q;
  logic              us_tick_q;

  // Synchronize reset release
  mg_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // Count microseconds for the link timers
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      us_tick_q    <= 1'b0;
    end else begin
      us_tick_q <= (tick_count_q == TICK_W'(TICK_CLKS - 1));
      if (tick_count_q == TICK_W'(TICK_CLKS - 1)) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= tick_count_q + 1'b1;
      end
    end
  end

  // Receive chain
  mg_dfe u_dfe (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .adc_valid_i   (adc_valid_i),
    .adc_i         (adc_i),
    .rx_phy_i      (rx_phy),
    .cfg_i         (dfe_cfg),
    .restart_i     (rx_restart),
    .freq_offset_i (freq_offset),
    .cic_valid_o   (cic_valid),
    .cic_sample_o  (cic_sample),
    .mf_valid_o    (mf_valid),
    .mf_sample_o   (mf_sample),
    .snap_o        (dfe_snap),
    .agc_settled_o (agc_settled),
    .blank_o       (adc_blank)
  );

  // Carrier load and search between mg_dmp, mg_trk and mg_acq
  logic             dmp_load_valid;
  mg_carrier_load_t dmp_load;
  logic             dmp_searching;
  logic             dmp_found;
  logic             trk_held;

  mg_acq u_acq (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .rx_phy_i         (rx_phy),
    .cfg_i            (acq_cfg),
    .restart_i        (rx_restart),
    .cic_valid_i      (cic_valid),
    .cic_sample_i     (cic_sample),
    .agc_settled_i    (agc_settled),
    .blank_i          (adc_blank),
    .trk_lock_i       (trk_lock),
    .trk_loss_i       (trk_loss),
    .marker_lock_i    (marker_lock),
    .dmp_found_i      (dmp_found),
    .trk_freq_valid_i (trk_freq_valid),
    .trk_freq_adj_i   (trk_freq_adj),
    .freq_offset_o    (freq_offset),
    .trk_start_o      (trk_start),
    .detect_o         (acq_detect),
    .state_o          (acq_state)
  );

  mg_trk u_trk (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .rx_phy_i     (rx_phy),
    .cfg_i        (trk_cfg),
    .start_i      (trk_start),
    .load_valid_i (dmp_load_valid),
    .load_i       (dmp_load),
    .searching_i  (dmp_searching),
    .held_o       (trk_held),
    .mf_valid_i   (mf_valid),
    .mf_sample_i  (mf_sample),
    .sym_valid_o  (sym_valid),
    .sym_o        (sym),
    .lock_o       (trk_lock),
    .loss_o       (trk_loss),
    .slip_o       (trk_slip),
    .freq_valid_o (trk_freq_valid),
    .freq_adj_o   (trk_freq_adj),
    .snap_o       (trk_snap)
  );

  mg_dmp u_dmp (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .rx_phy_i      (rx_phy),
    .cfg_i         (dmp_cfg),
    .restart_i     (rx_restart),
    .trk_lock_i    (trk_lock),
    .trk_slip_i    (trk_slip),
    .sym_valid_i   (sym_valid),
    .sym_i         (sym),
    .blk_valid_o   (dmp_blk_valid),
    .blk_o         (dmp_blk),
    .llr_valid_o   (llr_valid),
    .llr_o         (llr),
    .llr_last_o    (llr_last),
    .blk_abort_o   (dmp_blk_abort),
    .hdr_valid_o   (hdr_valid),
    .hdr_o         (hdr),
    .marker_lock_o (marker_lock),
    .esn0_o        (esn0),
    .evt_o         (dmp_evt),
    .trk_held_i    (trk_held),
    .trk_start_i   (trk_start),
    .found_o       (dmp_found),
    .searching_o   (dmp_searching),
    .load_valid_o  (dmp_load_valid),
    .load_o        (dmp_load)
  );

  mg_ldd u_ldd (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .rx_phy_i    (rx_phy),
    .cfg_i       (ldd_cfg),
    .blk_valid_i (dmp_blk_valid),
    .blk_i       (dmp_blk),
    .llr_valid_i (llr_valid),
    .llr_i       (llr),
    .llr_last_i  (llr_last),
    .blk_abort_i (dmp_blk_abort),
    .dec_valid_o (dec_valid),
    .dec_ready_i (dec_ready),
    .dec_o       (dec),
    .evt_o       (ldd_evt)
  );

  assign trk_evt.loss = trk_loss;
  assign trk_evt.slip = trk_slip;

  // Transmit chain
  mg_tx u_tx (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .tx_phy_i    (tx_phy),
    .cfg_i       (tx_cfg),
    .tx_enable_i (tx_enable),
    .restart_i   (tx_restart),
    .drop_i      (tx_drop),
    .blk_valid_i (txb_valid),
    .blk_ready_o (txb_ready),
    .blk_i       (txb),
    .dac_valid_o (dac_valid_o),
    .dac_o       (dac_o),
    .tx_on_o     (tx_on_o),
    .leadin_o    (tx_leadin),
    .evt_o       (tx_evt)
  );

  // Framing
  mg_cs u_cs (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .session_i          (link_session),
    .local_addr_i       (mac_cfg.local_addr),
    .peer_addr_i        (mac_cfg.peer_addr),
    .frame_req_valid_i  (frame_req_valid),
    .frame_req_ready_o  (frame_req_ready),
    .frame_req_i        (frame_req),
    .frame_done_valid_o (frame_done_valid),
    .frame_done_o       (frame_done),
    .plcw_valid_i       (plcw_valid),
    .plcw_ready_o       (plcw_ready),
    .plcw_i             (plcw),
    .mac_cw_valid_i     (mac_cw_valid),
    .mac_cw_ready_o     (mac_cw_ready),
    .mac_cw_i           (mac_cw),
    .tx_flush_i         (tx_flush),
    .txb_valid_o        (txb_valid),
    .txb_ready_i        (txb_ready),
    .txb_o              (txb),
    .dec_valid_i        (dec_valid),
    .dec_ready_o        (dec_ready),
    .dec_i              (dec),
    .rx_frame_valid_o   (rx_frame_valid),
    .rx_frame_ready_i   (rx_frame_ready),
    .rx_frame_o         (rx_frame),
    .rx_cw_valid_o      (rx_cw_valid),
    .rx_cw_o            (rx_cw),
    .txm_req_valid_o    (mem_req_valid[MEM_CS_TX]),
    .txm_req_ready_i    (mem_req_ready[MEM_CS_TX]),
    .txm_req_o          (mem_req[MEM_CS_TX]),
    .txm_rsp_valid_i    (mem_rsp_valid[MEM_CS_TX]),
    .txm_rsp_i          (mem_rsp[MEM_CS_TX]),
    .rxm_req_valid_o    (mem_req_valid[MEM_CS_RX]),
    .rxm_req_ready_i    (mem_req_ready[MEM_CS_RX]),
    .rxm_req_o          (mem_req[MEM_CS_RX]),
    .rxm_rsp_valid_i    (mem_rsp_valid[MEM_CS_RX]),
    .rxm_rsp_i          (mem_rsp[MEM_CS_RX]),
    .xfer_req_valid_o   (xfer_req_valid[XFER_CS]),
    .xfer_req_ready_i   (xfer_req_ready[XFER_CS]),
    .xfer_req_o         (xfer_req[XFER_CS]),
    .xfer_rsp_valid_i   (xfer_rsp_valid[XFER_CS]),
    .xfer_rsp_i         (xfer_rsp[XFER_CS]),
    .frame_boundary_o   (frame_boundary),
    .tx_frame_active_o  (tx_frame_active),
    .tx_frame_busy_o    (tx_frame_busy),
    .evt_o              (cs_evt)
  );

  // Link control
  mg_arq u_arq (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .us_tick_i            (us_tick_q),
    .cfg_i                (arq_cfg),
    .sender_timeout_us_i  (sender_timeout_us),
    .plcw_floor_us_i      (plcw_floor_us),
    .session_i            (link_session),
    .session_reset_i      (session_reset),
    .session_end_i        (session_end),
    .esn0_i               (esn0),
    .txq_valid_i          (txq_valid),
    .txq_ready_o          (txq_ready),
    .txq_i                (txq),
    .tx_done_valid_o      (tx_done_valid),
    .tx_done_ready_i      (tx_done_ready),
    .tx_done_o            (tx_done),
    .rxq_valid_o          (rxq_valid),
    .rxq_ready_i          (rxq_ready),
    .rxq_o                (rxq),
    .rx_delivered_valid_i (rx_delivered_valid),
    .rx_delivered_i       (rx_delivered),
    .frame_req_valid_o    (frame_req_valid),
    .frame_req_ready_i    (frame_req_ready),
    .frame_req_o          (frame_req),
    .frame_done_valid_i   (frame_done_valid),
    .frame_done_i         (frame_done),
    .plcw_valid_o         (plcw_valid),
    .plcw_ready_i         (plcw_ready),
    .plcw_o               (plcw),
    .rx_frame_valid_i     (rx_frame_valid),
    .rx_frame_ready_o     (rx_frame_ready),
    .rx_frame_i           (rx_frame),
    .rx_cw_valid_i        (rx_cw_valid),
    .rx_cw_i              (rx_cw),
    .xfer_req_valid_o     (xfer_req_valid[XFER_ARQ]),
    .xfer_req_ready_i     (xfer_req_ready[XFER_ARQ]),
    .xfer_req_o           (xfer_req[XFER_ARQ]),
    .xfer_rsp_valid_i     (xfer_rsp_valid[XFER_ARQ]),
    .xfer_rsp_i           (xfer_rsp[XFER_ARQ]),
    .ded_valid_i          (ded_valid),
    .ded_buf_i            (ded.buf_id),
    .peer_esn0_valid_o    (peer_esn0_valid),
    .peer_esn0_o          (peer_esn0),
    .retx_limit_o         (retx_limit),
    .vs_o                 (arq_vs),
    .va_o                 (arq_va),
    .vr_o                 (arq_vr),
    .nr_o                 (arq_nr),
    .evt_o                (arq_evt)
  );

  // Frames start only while the turn word is not yet due
  always_comb begin
    link_session = session;
    link_session.tx_turn = tx_frames;
  end

  // Blocks that the transmitter takes, for the session unit's word tracking
  assign tx_taken = txb_valid && txb_ready && txb.last;
  assign tx_taken_ctrl = tx_taken && txb.hdr.btype == BLK_CONTROL;

  mg_mac u_mac (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .us_tick_i           (us_tick_q),
    .cfg_i               (mac_cfg),
    .connect_i           (host_connect),
    .teardown_i          (host_teardown),
    .hdr_valid_i         (hdr_valid),
    .hdr_i               (hdr),
    .rx_cw_valid_i       (rx_cw_valid),
    .rx_cw_i             (rx_cw),
    .mac_cw_valid_o      (mac_cw_valid),
    .mac_cw_ready_i      (mac_cw_ready),
    .mac_cw_o            (mac_cw),
    .peer_esn0_valid_i   (peer_esn0_valid),
    .peer_esn0_i         (peer_esn0),
    .retx_limit_i        (retx_limit),
    .refetch_error_i     (refetch_error),
    .tx_blk_start_i      (tx_evt.blk_start),
    .tx_blk_done_i       (tx_evt.blk_done),
    .tx_taken_i          (tx_taken),
    .tx_taken_ctrl_i     (tx_taken_ctrl),
    .tx_frame_busy_i     (tx_frame_busy),
    .tx_on_i             (tx_on_o),
    .tx_phy_o            (tx_phy),
    .rx_phy_o            (rx_phy),
    .tx_enable_o         (tx_enable),
    .tx_restart_o        (tx_restart),
    .tx_frames_o         (tx_frames),
    .tx_drop_o           (tx_drop),
    .tx_flush_o          (tx_flush),
    .rx_restart_o        (rx_restart),
    .session_o           (session),
    .session_reset_o     (session_reset),
    .session_end_o       (session_end),
    .end_cause_o         (end_cause),
    .session_start_o     (session_start),
    .sender_timeout_us_o (sender_timeout_us),
    .plcw_floor_us_o     (plcw_floor_us),
    .state_o             (mac_state),
    .tmr_upset_o         (mac_upset)
  );

  // Frame store
  mg_buf u_buf (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .scrub_enable_i   (scrub_enable),
    .init_done_o      (buf_init_done),
    .mem_req_valid_i  (mem_req_valid),
    .mem_req_ready_o  (mem_req_ready),
    .mem_req_i        (mem_req),
    .mem_rsp_valid_o  (mem_rsp_valid),
    .mem_rsp_o        (mem_rsp),
    .xfer_req_valid_i (xfer_req_valid),
    .xfer_req_ready_o (xfer_req_ready),
    .xfer_req_i       (xfer_req),
    .xfer_rsp_valid_o (xfer_rsp_valid),
    .xfer_rsp_o       (xfer_rsp),
    .ded_valid_o      (ded_valid),
    .ded_o            (ded),
    .evt_o            (buf_evt)
  );

  // Host interface
  mg_host u_host (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .s_axil_awvalid_i     (s_axil_awvalid_i),
    .s_axil_awready_o     (s_axil_awready_o),
    .s_axil_awaddr_i      (s_axil_awaddr_i),
    .s_axil_wvalid_i      (s_axil_wvalid_i),
    .s_axil_wready_o      (s_axil_wready_o),
    .s_axil_wdata_i       (s_axil_wdata_i),
    .s_axil_wstrb_i       (s_axil_wstrb_i),
    .s_axil_bvalid_o      (s_axil_bvalid_o),
    .s_axil_bready_i      (s_axil_bready_i),
    .s_axil_bresp_o       (s_axil_bresp_o),
    .s_axil_arvalid_i     (s_axil_arvalid_i),
    .s_axil_arready_o     (s_axil_arready_o),
    .s_axil_araddr_i      (s_axil_araddr_i),
    .s_axil_rvalid_o      (s_axil_rvalid_o),
    .s_axil_rready_i      (s_axil_rready_i),
    .s_axil_rdata_o       (s_axil_rdata_o),
    .s_axil_rresp_o       (s_axil_rresp_o),
    .m_axi_awvalid_o      (m_axi_awvalid_o),
    .m_axi_awready_i      (m_axi_awready_i),
    .m_axi_awid_o         (m_axi_awid_o),
    .m_axi_awaddr_o       (m_axi_awaddr_o),
    .m_axi_awlen_o        (m_axi_awlen_o),
    .m_axi_awsize_o       (m_axi_awsize_o),
    .m_axi_awburst_o      (m_axi_awburst_o),
    .m_axi_wvalid_o       (m_axi_wvalid_o),
    .m_axi_wready_i       (m_axi_wready_i),
    .m_axi_wdata_o        (m_axi_wdata_o),
    .m_axi_wstrb_o        (m_axi_wstrb_o),
    .m_axi_wlast_o        (m_axi_wlast_o),
    .m_axi_bvalid_i       (m_axi_bvalid_i),
    .m_axi_bready_o       (m_axi_bready_o),
    .m_axi_bid_i          (m_axi_bid_i),
    .m_axi_bresp_i        (m_axi_bresp_i),
    .m_axi_arvalid_o      (m_axi_arvalid_o),
    .m_axi_arready_i      (m_axi_arready_i),
    .m_axi_arid_o         (m_axi_arid_o),
    .m_axi_araddr_o       (m_axi_araddr_o),
    .m_axi_arlen_o        (m_axi_arlen_o),
    .m_axi_arsize_o       (m_axi_arsize_o),
    .m_axi_arburst_o      (m_axi_arburst_o),
    .m_axi_rvalid_i       (m_axi_rvalid_i),
    .m_axi_rready_o       (m_axi_rready_o),
    .m_axi_rid_i          (m_axi_rid_i),
    .m_axi_rdata_i        (m_axi_rdata_i),
    .m_axi_rresp_i        (m_axi_rresp_i),
    .m_axi_rlast_i        (m_axi_rlast_i),
    .irq_o                (irq_o),
    .dfe_cfg_o            (dfe_cfg),
    .acq_cfg_o            (acq_cfg),
    .trk_cfg_o            (trk_cfg),
    .dmp_cfg_o            (dmp_cfg),
    .ldd_cfg_o            (ldd_cfg),
    .tx_cfg_o             (tx_cfg),
    .arq_cfg_o            (arq_cfg),
    .mac_cfg_o            (mac_cfg),
    .scrub_enable_o       (scrub_enable),
    .connect_o            (host_connect),
    .teardown_o           (host_teardown),
    .frame_boundary_i     (frame_boundary),
    .tx_frame_active_i    (tx_frame_active),
    .session_start_i      (session_start),
    .mem_req_valid_o      (mem_req_valid[MEM_HOST]),
    .mem_req_ready_i      (mem_req_ready[MEM_HOST]),
    .mem_req_o            (mem_req[MEM_HOST]),
    .mem_rsp_valid_i      (mem_rsp_valid[MEM_HOST]),
    .mem_rsp_i            (mem_rsp[MEM_HOST]),
    .xfer_req_valid_o     (xfer_req_valid[XFER_HOST]),
    .xfer_req_ready_i     (xfer_req_ready[XFER_HOST]),
    .xfer_req_o           (xfer_req[XFER_HOST]),
    .xfer_rsp_valid_i     (xfer_rsp_valid[XFER_HOST]),
    .xfer_rsp_i           (xfer_rsp[XFER_HOST]),
    .buf_init_done_i      (buf_init_done),
    .ded_valid_i          (ded_valid),
    .ded_i                (ded),
    .refetch_error_o      (refetch_error),
    .txq_valid_o          (txq_valid),
    .txq_ready_i          (txq_ready),
    .txq_o                (txq),
    .tx_done_valid_i      (tx_done_valid),
    .tx_done_ready_o      (tx_done_ready),
    .tx_done_i            (tx_done),
    .rxq_valid_i          (rxq_valid),
    .rxq_ready_o          (rxq_ready),
    .rxq_i                (rxq),
    .rx_delivered_valid_o (rx_delivered_valid),
    .rx_delivered_o       (rx_delivered),
    .session_i            (session),
    .session_end_i        (session_end),
    .end_cause_i          (end_cause),
    .mac_state_i          (mac_state),
    .acq_state_i          (acq_state),
    .trk_lock_i           (trk_lock),
    .marker_lock_i        (marker_lock),
    .acq_detect_i         (acq_detect),
    .tx_leadin_i          (tx_leadin),
    .esn0_i               (esn0),
    .vs_i                 (arq_vs),
    .va_i                 (arq_va),
    .vr_i                 (arq_vr),
    .nr_i                 (arq_nr),
    .tx_phy_i             (tx_phy),
    .rx_phy_i             (rx_phy),
    .ldd_evt_i            (ldd_evt),
    .dmp_evt_i            (dmp_evt),
    .cs_evt_i             (cs_evt),
    .arq_evt_i            (arq_evt),
    .mac_upset_i          (mac_upset),
    .buf_evt_i            (buf_evt),
    .tx_evt_i             (tx_evt),
    .trk_evt_i            (trk_evt),
    .dfe_snap_i           (dfe_snap),
    .trk_snap_i           (trk_snap),
    .sym_valid_i          (sym_valid),
    .sym_i                (sym)
  );

endmodule
