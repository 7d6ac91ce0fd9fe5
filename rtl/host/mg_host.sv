// Host interface

`include "mg_assert.svh"

module mg_host
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AXI4-Lite subordinate, 32-bit data, 16-bit address
    input  logic                          s_axil_awvalid_i,
    output logic                          s_axil_awready_o,
    input  logic             [      15:0] s_axil_awaddr_i,
    input  logic                          s_axil_wvalid_i,
    output logic                          s_axil_wready_o,
    input  logic             [      31:0] s_axil_wdata_i,
    input  logic             [       3:0] s_axil_wstrb_i,
    output logic                          s_axil_bvalid_o,
    input  logic                          s_axil_bready_i,
    output logic             [       1:0] s_axil_bresp_o,
    input  logic                          s_axil_arvalid_i,
    output logic                          s_axil_arready_o,
    input  logic             [      15:0] s_axil_araddr_i,
    output logic                          s_axil_rvalid_o,
    input  logic                          s_axil_rready_i,
    output logic             [      31:0] s_axil_rdata_o,
    output logic             [       1:0] s_axil_rresp_o,
    // AXI4 manager, 64-bit data, 48-bit address, 4-bit ID
    output logic                          m_axi_awvalid_o,
    input  logic                          m_axi_awready_i,
    output logic             [       3:0] m_axi_awid_o,
    output logic             [      47:0] m_axi_awaddr_o,
    output logic             [       7:0] m_axi_awlen_o,
    output logic             [       2:0] m_axi_awsize_o,
    output logic             [       1:0] m_axi_awburst_o,
    output logic                          m_axi_wvalid_o,
    input  logic                          m_axi_wready_i,
    output logic             [      63:0] m_axi_wdata_o,
    output logic             [       7:0] m_axi_wstrb_o,
    output logic                          m_axi_wlast_o,
    input  logic                          m_axi_bvalid_i,
    output logic                          m_axi_bready_o,
    input  logic             [       3:0] m_axi_bid_i,
    input  logic             [       1:0] m_axi_bresp_i,
    output logic                          m_axi_arvalid_o,
    input  logic                          m_axi_arready_i,
    output logic             [       3:0] m_axi_arid_o,
    output logic             [      47:0] m_axi_araddr_o,
    output logic             [       7:0] m_axi_arlen_o,
    output logic             [       2:0] m_axi_arsize_o,
    output logic             [       1:0] m_axi_arburst_o,
    input  logic                          m_axi_rvalid_i,
    output logic                          m_axi_rready_o,
    input  logic             [       3:0] m_axi_rid_i,
    input  logic             [      63:0] m_axi_rdata_i,
    input  logic             [       1:0] m_axi_rresp_i,
    input  logic                          m_axi_rlast_i,
    output logic                          irq_o,
    // live configuration
    output mg_dfe_cfg_t                   dfe_cfg_o,
    output mg_acq_cfg_t                   acq_cfg_o,
    output mg_trk_cfg_t                   trk_cfg_o,
    output mg_dmp_cfg_t                   dmp_cfg_o,
    output mg_ldd_cfg_t                   ldd_cfg_o,
    output mg_tx_cfg_t                    tx_cfg_o,
    output mg_arq_cfg_t                   arq_cfg_o,
    output mg_mac_cfg_t                   mac_cfg_o,
    output logic                          scrub_enable_o,
    output logic                          connect_o,
    output logic                          teardown_o,
    input  logic                          frame_boundary_i,
    input  logic                          tx_frame_active_i,
    input  logic                          session_start_i,
    // frame store (host client)
    output logic                          mem_req_valid_o,
    input  logic                          mem_req_ready_i,
    output mg_buf_mem_req_t               mem_req_o,
    input  logic                          mem_rsp_valid_i,
    input  mg_buf_mem_rsp_t               mem_rsp_i,
    output logic                          xfer_req_valid_o,
    input  logic                          xfer_req_ready_i,
    output mg_buf_xfer_req_t              xfer_req_o,
    input  logic                          xfer_rsp_valid_i,
    input  mg_buf_xfer_rsp_t              xfer_rsp_i,
    input  logic                          buf_init_done_i,
    input  logic                          ded_valid_i,
    input  mg_buf_ded_t                   ded_i,
    output logic                          refetch_error_o,
    // mg_arq
    output logic                          txq_valid_o,
    input  logic                          txq_ready_i,
    output mg_txq_t                       txq_o,
    input  logic                          tx_done_valid_i,
    output logic                          tx_done_ready_o,
    input  mg_tx_done_t                   tx_done_i,
    input  logic                          rxq_valid_i,
    output logic                          rxq_ready_o,
    input  mg_rx_deliver_t                rxq_i,
    output logic                          rx_delivered_valid_o,
    output mg_rx_delivered_t              rx_delivered_o,
    // status, counters and snapshot sources
    input  mg_session_info_t              session_i,
    input  logic                          session_end_i,
    input  mg_end_cause_e                 end_cause_i,
    input  logic             [       3:0] mac_state_i,
    input  logic             [       2:0] acq_state_i,
    input  logic                          trk_lock_i,
    input  logic                          marker_lock_i,
    input  logic                          acq_detect_i,
    input  logic                          tx_leadin_i,
    input  logic             [ESN0_W-1:0] esn0_i,
    input  mg_seq_t                       vs_i,
    input  mg_seq_t                       va_i,
    input  mg_seq_t                       vr_i,
    input  mg_seq_t                       nr_i,
    input  mg_phy_cfg_t                   tx_phy_i,
    input  mg_phy_cfg_t                   rx_phy_i,
    input  mg_ldd_evt_t                   ldd_evt_i,
    input  mg_dmp_evt_t                   dmp_evt_i,
    input  mg_cs_evt_t                    cs_evt_i,
    input  mg_arq_evt_t                   arq_evt_i,
    input  logic                          mac_upset_i,
    input  mg_buf_evt_t                   buf_evt_i,
    input  mg_tx_evt_t                    tx_evt_i,
    input  mg_trk_evt_t                   trk_evt_i,
    input  mg_dfe_snap_t                  dfe_snap_i,
    input  mg_trk_snap_t                  trk_snap_i,
    input  logic                          sym_valid_i,
    input  mg_cplx_t                      sym_i
);

  localparam int unsigned SEQ_SLOTS = 2 ** $clog2(BUFS_SEQ + 8);
  localparam int unsigned EXP_SLOTS = 2 ** $clog2(BUFS_EXP + 8);
  localparam int unsigned RX_SLOTS = 16;

  // Read streams of the rings and the payload, write streams of the receive side
  localparam int unsigned RING_STREAM[RINGS] = '{
      32'(RID_SEQ_DESC),
      32'(RID_EXP_DESC),
      32'(RID_RX_DESC)
  };
  localparam int unsigned STREAM_TX_DATA = 32'(RID_TX_DATA);
  localparam int unsigned STREAM_RX_DESC = 32'(WID_RX_DESC);
  localparam int unsigned STREAM_RX_DATA = 32'(WID_RX_DATA);

  // Hold the DMA side for one clock after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic                                       wr_valid;
  mg_reg_addr_t                               wr_addr;
  logic            [              31:0]       wr_data;
  logic            [              31:0]       wr_mask;
  logic                                       rd_valid;
  mg_reg_addr_t                               rd_addr;
  logic                                       rd_data_valid;
  logic            [              31:0]       rd_data;
  logic                                       cfg_wr;
  logic            [     CFG_IDX_W-1:0]       cfg_wr_index;
  logic                                       cfg_rd;
  logic            [     CFG_IDX_W-1:0]       cfg_rd_index;
  logic                                       cfg_rd_live;
  logic            [              31:0]       cfg_rd_data;
  logic            [         RINGS-1:0]       ring_wr;
  mg_ring_offset_t                            ring_wr_offset;
  mg_ring_offset_t                            ring_rd_offset;
  logic            [         RINGS-1:0][31:0] ring_rd_data;
  logic                                       cnt_rd;
  logic            [     CNT_IDX_W-1:0]       cnt_rd_index;
  logic            [              31:0]       cnt_rd_data;
  logic                                       snap_rd;
  logic                                       snap_rd_sym;
  logic            [SNAP_SYM_IDX_W-1:0]       snap_rd_index;
  logic            [              31:0]       snap_rd_data;
  logic                                       clear_counters;
  logic                                       capture;
  logic                                       snap_release;
  logic                                       live_parity;
  logic                                       shadow_parity;
  logic            [               5:0]       parity_errors;
  logic            [      IRQ_BITS-1:0]       irq_event;

  mg_host_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_mask_o       (wr_mask),
      .rd_valid_o      (rd_valid),
      .rd_addr_o       (rd_addr),
      .rd_data_valid_i (rd_data_valid),
      .rd_data_i       (rd_data)
  );

  mg_host_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (wr_valid),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .wr_mask_i       (wr_mask),
      .rd_valid_i      (rd_valid),
      .rd_addr_i       (rd_addr),
      .rd_data_valid_o (rd_data_valid),
      .rd_data_o       (rd_data),
      .cfg_wr_o        (cfg_wr),
      .cfg_wr_index_o  (cfg_wr_index),
      .cfg_rd_o        (cfg_rd),
      .cfg_rd_index_o  (cfg_rd_index),
      .cfg_rd_live_o   (cfg_rd_live),
      .cfg_rd_data_i   (cfg_rd_data),
      .ring_wr_o       (ring_wr),
      .ring_wr_offset_o(ring_wr_offset),
      .ring_rd_offset_o(ring_rd_offset),
      .ring_rd_data_i  (ring_rd_data),
      .cnt_rd_o        (cnt_rd),
      .cnt_rd_index_o  (cnt_rd_index),
      .cnt_rd_data_i   (cnt_rd_data),
      .snap_rd_o       (snap_rd),
      .snap_rd_sym_o   (snap_rd_sym),
      .snap_rd_index_o (snap_rd_index),
      .snap_rd_data_i  (snap_rd_data),
      .connect_o       (connect_o),
      .teardown_o      (teardown_o),
      .clear_counters_o(clear_counters),
      .capture_o       (capture),
      .release_o       (snap_release),
      .session_i       (session_i),
      .session_end_i   (session_end_i),
      .end_cause_i     (end_cause_i),
      .mac_state_i     (mac_state_i),
      .acq_state_i     (acq_state_i),
      .trk_lock_i      (trk_lock_i),
      .marker_lock_i   (marker_lock_i),
      .acq_detect_i    (acq_detect_i),
      .tx_leadin_i     (tx_leadin_i),
      .buf_ready_i     (buf_init_done_i),
      .esn0_i          (esn0_i),
      .vs_i            (vs_i),
      .va_i            (va_i),
      .vr_i            (vr_i),
      .nr_i            (nr_i),
      .tx_phy_i        (tx_phy_i),
      .rx_phy_i        (rx_phy_i),
      .irq_event_i     (irq_event),
      .irq_o           (irq_o)
  );

  mg_host_cfg u_cfg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (cfg_wr),
      .wr_index_i      (cfg_wr_index),
      .wr_data_i       (wr_data),
      .wr_mask_i       (wr_mask),
      .rd_valid_i      (cfg_rd),
      .rd_index_i      (cfg_rd_index),
      .rd_live_i       (cfg_rd_live),
      .rd_data_o       (cfg_rd_data),
      .frame_boundary_i(frame_boundary_i),
      .frame_active_i  (tx_frame_active_i),
      .session_start_i (session_start_i),
      .session_active_i(session_i.active),
      .live_parity_o   (live_parity),
      .shadow_parity_o (shadow_parity),
      .parity_errors_o (parity_errors),
      .dfe_cfg_o       (dfe_cfg_o),
      .acq_cfg_o       (acq_cfg_o),
      .trk_cfg_o       (trk_cfg_o),
      .dmp_cfg_o       (dmp_cfg_o),
      .ldd_cfg_o       (ldd_cfg_o),
      .tx_cfg_o        (tx_cfg_o),
      .arq_cfg_o       (arq_cfg_o),
      .mac_cfg_o       (mac_cfg_o),
      .scrub_enable_o  (scrub_enable_o)
  );

  mg_host_counters u_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_counters),
      .ldd_evt_i      (ldd_evt_i),
      .dmp_evt_i      (dmp_evt_i),
      .cs_evt_i       (cs_evt_i),
      .arq_evt_i      (arq_evt_i),
      .mac_upset_i    (mac_upset_i),
      .buf_evt_i      (buf_evt_i),
      .tx_evt_i       (tx_evt_i),
      .trk_evt_i      (trk_evt_i),
      .parity_errors_i(parity_errors),
      .rd_valid_i     (cnt_rd),
      .rd_index_i     (cnt_rd_index),
      .rd_data_o      (cnt_rd_data)
  );

  mg_host_snap u_snap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .capture_i  (capture),
      .release_i  (snap_release),
      .dfe_snap_i (dfe_snap_i),
      .trk_snap_i (trk_snap_i),
      .sym_valid_i(sym_valid_i),
      .sym_i      (sym_i),
      .rd_valid_i (snap_rd),
      .rd_sym_i   (snap_rd_sym),
      .rd_index_i (snap_rd_index),
      .rd_data_o  (snap_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Rings
  // ---------------------------------------------------------------------------

  logic           [       RINGS-1:0] ring_cmd_valid;
  logic           [       RINGS-1:0] ring_cmd_ready;
  mg_rd_cmd_t     [       RINGS-1:0] ring_cmd;
  logic           [       RINGS-1:0] ring_desc_valid;
  mg_desc_t       [       RINGS-1:0] ring_desc;
  logic           [       RINGS-1:0] ring_desc_pop;
  logic           [       RINGS-1:0] ring_hold;
  logic           [       RINGS-1:0] ring_stop;
  mg_ring_cause_e [       RINGS-1:0] ring_stop_cause;
  logic           [       RINGS-1:0] ring_rewind;
  mg_ring_idx_t   [       RINGS-1:0] ring_rewind_idx;
  logic           [       RINGS-1:0] ring_done;
  mg_ring_idx_t   [       RINGS-1:0] ring_done_idx;
  logic           [       RINGS-1:0] ring_tail_event;
  logic           [       RINGS-1:0] ring_stop_event;
  mg_waddr_t      [       RINGS-1:0] ring_base;

  logic           [READ_STREAMS-1:0] rd_cmd_valid;
  logic           [READ_STREAMS-1:0] rd_cmd_ready;
  mg_rd_cmd_t     [READ_STREAMS-1:0] rd_cmd;
  logic           [READ_STREAMS-1:0] rd_beat_valid;
  logic           [READ_STREAMS-1:0] rd_beat_ready;
  mg_rd_beat_t                       rd_beat;

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    localparam bit TRANSMIT = r != RING_RX;
    localparam int unsigned SLOTS = (r == RING_SEQ) ? SEQ_SLOTS
        : ((r == RING_EXP) ? EXP_SLOTS : RX_SLOTS);

    mg_host_ring #(
        .TRANSMIT(TRANSMIT),
        .SLOTS   (SLOTS)
    ) u_ring (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .active_i    (active_q),
        .init_done_i (buf_init_done_i),
        .wr_valid_i  (ring_wr[r]),
        .wr_offset_i (ring_wr_offset),
        .wr_data_i   (wr_data),
        .wr_mask_i   (wr_mask),
        .rd_offset_i (ring_rd_offset),
        .rd_data_o   (ring_rd_data[r]),
        .base_o      (ring_base[r]),
        .cmd_valid_o (ring_cmd_valid[r]),
        .cmd_ready_i (ring_cmd_ready[r]),
        .cmd_o       (ring_cmd[r]),
        .beat_valid_i(rd_beat_valid[RING_STREAM[r]]),
        .beat_ready_o(rd_beat_ready[RING_STREAM[r]]),
        .beat_i      (rd_beat),
        .desc_valid_o(ring_desc_valid[r]),
        .desc_o      (ring_desc[r]),
        .desc_pop_i  (ring_desc_pop[r]),
        .hold_i      (ring_hold[r]),
        .stop_i      (ring_stop[r]),
        .stop_cause_i(ring_stop_cause[r]),
        .rewind_i    (ring_rewind[r]),
        .rewind_idx_i(ring_rewind_idx[r]),
        .done_i      (ring_done[r]),
        .done_idx_i  (ring_done_idx[r]),
        .tail_event_o(ring_tail_event[r]),
        .stop_event_o(ring_stop_event[r])
    );

    assign rd_cmd_valid[RING_STREAM[r]] = ring_cmd_valid[r];
    assign ring_cmd_ready[r] = rd_cmd_ready[RING_STREAM[r]];
    assign rd_cmd[RING_STREAM[r]] = ring_cmd[r];
  end

  // ---------------------------------------------------------------------------
  // AXI4 manager
  // ---------------------------------------------------------------------------

  localparam int unsigned WR_TRACK = 0;
  localparam int unsigned WR_RX_DESC = 1;
  localparam int unsigned WR_RX_DATA = 2;

  logic        [              2:0] wr_cmd_valid;
  logic        [              2:0] wr_cmd_ready;
  mg_wr_cmd_t  [              2:0] wr_cmd;
  logic                            stream_valid;
  logic                            stream_ready;
  mg_wr_beat_t                     stream;
  logic        [WRITE_STREAMS-1:0] b_valid;
  logic                            b_err;

  mg_host_dma_rd u_dma_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .cmd_valid_i    (rd_cmd_valid),
      .cmd_ready_o    (rd_cmd_ready),
      .cmd_i          (rd_cmd),
      .beat_valid_o   (rd_beat_valid),
      .beat_ready_i   (rd_beat_ready),
      .beat_o         (rd_beat),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i)
  );

  mg_host_dma_wr #(
      .SOURCES(3)
  ) u_dma_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .cmd_valid_i    (wr_cmd_valid),
      .cmd_ready_o    (wr_cmd_ready),
      .cmd_i          (wr_cmd),
      .stream_valid_i (stream_valid),
      .stream_ready_o (stream_ready),
      .stream_i       (stream),
      .b_valid_o      (b_valid),
      .b_err_o        (b_err),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  logic             [2:0] xreq_valid;
  mg_buf_xfer_req_t [2:0] xreq;
  logic             [2:0] xreq_grant;
  logic             [2:0] xrsp_valid;
  mg_buf_xfer_rsp_t       xrsp;
  logic             [1:0] fetch_fail;
  mg_ring_idx_t           fetch_fail_idx;
  logic             [1:0] track_write_error;
  logic             [1:0] track_done;
  mg_ring_idx_t     [1:0] track_done_idx;
  logic                   cand_valid;
  mg_buf_id_t             cand_buf;
  logic                   cand_held;
  mg_tx_entry_t           cand_entry;
  logic                   cand_busy;
  logic                   cand_taken;
  logic                   cand_refused;
  logic                   tab_valid;
  mg_buf_id_t             tab_buf;
  logic                   tab_exp;
  mg_ring_idx_t           tab_idx;
  mg_tx_entry_t           tab_entry;
  logic                   fetch_mem_valid;
  logic                   fetch_mem_ready;
  mg_buf_mem_req_t        fetch_mem;
  logic                   fetch_mem_last;
  logic                   fetch_mem_written;

  mg_host_xfer #(
      .CLIENTS(3)
  ) u_xfer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .req_valid_i     (xreq_valid),
      .req_i           (xreq),
      .req_grant_o     (xreq_grant),
      .rsp_valid_o     (xrsp_valid),
      .rsp_o           (xrsp),
      .xfer_req_valid_o(xfer_req_valid_o),
      .xfer_req_ready_i(xfer_req_ready_i),
      .xfer_req_o      (xfer_req_o),
      .xfer_rsp_valid_i(xfer_rsp_valid_i),
      .xfer_rsp_i      (xfer_rsp_i)
  );

  mg_host_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_valid_i   (ring_desc_valid[1:0]),
      .desc_i         (ring_desc[1:0]),
      .desc_pop_o     (ring_desc_pop[1:0]),
      .ring_hold_o    (ring_hold[1:0]),
      .ring_fail_o    (fetch_fail),
      .fail_idx_o     (fetch_fail_idx),
      .cand_valid_i   (cand_valid),
      .cand_buf_i     (cand_buf),
      .cand_held_i    (cand_held),
      .cand_entry_i   (cand_entry),
      .cand_busy_o    (cand_busy),
      .cand_taken_o   (cand_taken),
      .cand_refused_o (cand_refused),
      .xreq_valid_o   (xreq_valid),
      .xreq_o         (xreq),
      .xreq_grant_i   (xreq_grant),
      .xrsp_valid_i   (xrsp_valid),
      .xrsp_i         (xrsp),
      .cmd_valid_o    (rd_cmd_valid[STREAM_TX_DATA]),
      .cmd_ready_i    (rd_cmd_ready[STREAM_TX_DATA]),
      .cmd_o          (rd_cmd[STREAM_TX_DATA]),
      .beat_valid_i   (rd_beat_valid[STREAM_TX_DATA]),
      .beat_ready_o   (rd_beat_ready[STREAM_TX_DATA]),
      .beat_i         (rd_beat),
      .mem_valid_o    (fetch_mem_valid),
      .mem_ready_i    (fetch_mem_ready),
      .mem_o          (fetch_mem),
      .mem_last_o     (fetch_mem_last),
      .mem_written_i  (fetch_mem_written),
      .tab_valid_o    (tab_valid),
      .tab_buf_o      (tab_buf),
      .tab_exp_o      (tab_exp),
      .tab_idx_o      (tab_idx),
      .tab_entry_o    (tab_entry),
      .txq_valid_o    (txq_valid_o),
      .txq_ready_i    (txq_ready_i),
      .txq_o          (txq_o),
      .refetch_error_o(refetch_error_o)
  );

  mg_host_track u_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tab_valid_i    (tab_valid),
      .tab_buf_i      (tab_buf),
      .tab_exp_i      (tab_exp),
      .tab_idx_i      (tab_idx),
      .tab_entry_i    (tab_entry),
      .tx_done_valid_i(tx_done_valid_i),
      .tx_done_ready_o(tx_done_ready_o),
      .tx_done_i      (tx_done_i),
      .base_i         (ring_base[1:0]),
      .cmd_valid_o    (wr_cmd_valid[WR_TRACK]),
      .cmd_ready_i    (wr_cmd_ready[WR_TRACK]),
      .cmd_o          (wr_cmd[WR_TRACK]),
      .b_valid_i      (b_valid[1:0]),
      .b_err_i        (b_err),
      .done_o         (track_done),
      .done_idx_o     (track_done_idx),
      .write_error_o  (track_write_error),
      .ded_valid_i    (ded_valid_i),
      .ded_i          (ded_i),
      .cand_valid_o   (cand_valid),
      .cand_buf_o     (cand_buf),
      .cand_held_o    (cand_held),
      .cand_entry_o   (cand_entry),
      .cand_busy_i    (cand_busy),
      .cand_taken_i   (cand_taken),
      .cand_refused_i (cand_refused)
  );

  for (genvar r = 0; r < 2; r++) begin : g_tx_ring
    assign ring_stop[r] = fetch_fail[r] || track_write_error[r];
    assign ring_stop_cause[r] = fetch_fail[r] ? RING_CAUSE_READ_ERROR : RING_CAUSE_WRITE_ERROR;
    assign ring_rewind[r] = fetch_fail[r];
    assign ring_rewind_idx[r] = fetch_fail_idx;
    assign ring_done[r] = track_done[r];
    assign ring_done_idx[r] = track_done_idx[r];
  end

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------

  logic            rx_mem_valid;
  logic            rx_mem_ready;
  mg_buf_mem_req_t rx_mem;
  logic            rx_waiting;
  logic            rx_waiting_q;

  mg_host_rx u_rx (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rxq_valid_i         (rxq_valid_i),
      .rxq_ready_o         (rxq_ready_o),
      .rxq_i               (rxq_i),
      .rx_delivered_valid_o(rx_delivered_valid_o),
      .rx_delivered_o      (rx_delivered_o),
      .waiting_o           (rx_waiting),
      .desc_valid_i        (ring_desc_valid[RING_RX]),
      .desc_i              (ring_desc[RING_RX]),
      .desc_pop_o          (ring_desc_pop[RING_RX]),
      .base_i              (ring_base[RING_RX]),
      .rewind_o            (ring_rewind[RING_RX]),
      .rewind_idx_o        (ring_rewind_idx[RING_RX]),
      .write_error_o       (ring_stop[RING_RX]),
      .done_o              (ring_done[RING_RX]),
      .done_idx_o          (ring_done_idx[RING_RX]),
      .mem_valid_o         (rx_mem_valid),
      .mem_ready_i         (rx_mem_ready),
      .mem_o               (rx_mem),
      .mem_rsp_valid_i     (mem_rsp_valid_i),
      .mem_rsp_i           (mem_rsp_i),
      .data_cmd_valid_o    (wr_cmd_valid[WR_RX_DATA]),
      .data_cmd_ready_i    (wr_cmd_ready[WR_RX_DATA]),
      .data_cmd_o          (wr_cmd[WR_RX_DATA]),
      .stream_valid_o      (stream_valid),
      .stream_ready_i      (stream_ready),
      .stream_o            (stream),
      .data_b_valid_i      (b_valid[STREAM_RX_DATA]),
      .desc_cmd_valid_o    (wr_cmd_valid[WR_RX_DESC]),
      .desc_cmd_ready_i    (wr_cmd_ready[WR_RX_DESC]),
      .desc_cmd_o          (wr_cmd[WR_RX_DESC]),
      .desc_b_valid_i      (b_valid[STREAM_RX_DESC]),
      .b_err_i             (b_err)
  );

  assign ring_hold[RING_RX] = 1'b0;
  assign ring_stop_cause[RING_RX] = RING_CAUSE_WRITE_ERROR;

  // ---------------------------------------------------------------------------
  // Frame store port: payload writes and delivery reads in turn
  // ---------------------------------------------------------------------------

  logic            mem_q;
  mg_buf_mem_req_t mem_req_q;
  logic            mem_last_rx_q;
  logic            mem_fetch_end_q;
  logic            mem_load;
  logic            pick_rx;

  assign mem_load = active_q && (!mem_q || mem_req_ready_i);
  assign pick_rx = rx_mem_valid && (!fetch_mem_valid || !mem_last_rx_q);
  assign rx_mem_ready = mem_load && pick_rx;
  assign fetch_mem_ready = mem_load && !pick_rx && fetch_mem_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q           <= 1'b0;
      mem_req_q       <= '0;
      mem_last_rx_q   <= 1'b0;
      mem_fetch_end_q <= 1'b0;
    end else if (mem_load) begin
      mem_q <= rx_mem_valid || fetch_mem_valid;
      if (pick_rx) begin
        mem_req_q       <= rx_mem;
        mem_last_rx_q   <= 1'b1;
        mem_fetch_end_q <= 1'b0;
      end else if (fetch_mem_valid) begin
        mem_req_q       <= fetch_mem;
        mem_last_rx_q   <= 1'b0;
        mem_fetch_end_q <= fetch_mem_last;
      end
    end
  end

  // The last word of a fetched frame counts once the frame store has taken it
  assign fetch_mem_written = mem_q && mem_req_ready_i && mem_fetch_end_q;

  assign mem_req_valid_o = mem_q;
  assign mem_req_o = mem_req_q;

  // ---------------------------------------------------------------------------
  // Interrupt events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_waiting_q <= 1'b0;
    end else begin
      rx_waiting_q <= rx_waiting;
    end
  end

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_SEQ_DONE_BIT] = ring_tail_event[RING_SEQ];
    irq_event[IRQ_EXP_DONE_BIT] = ring_tail_event[RING_EXP];
    irq_event[IRQ_RX_DONE_BIT] = ring_tail_event[RING_RX];
    irq_event[IRQ_SESSION_UP_BIT] = session_start_i;
    irq_event[IRQ_SESSION_END_BIT] = session_end_i;
    irq_event[IRQ_DMA_ERROR_BIT] = |ring_stop_event;
    irq_event[IRQ_LIVE_PARITY_BIT] = live_parity;
    irq_event[IRQ_SHADOW_PARITY_BIT] = shadow_parity;
    irq_event[IRQ_DOUBLE_ERROR_BIT] = ded_valid_i;
    irq_event[IRQ_RX_WAITING_BIT] = rx_waiting && !rx_waiting_q;
    irq_event[IRQ_TMR_UPSET_BIT] = arq_evt_i.tmr_upset || mac_upset_i;
  end

  // Checks
  `MG_ASSERT(mem_req_stable, mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable
                             (mem_req_o), clk_i, rst_ni)
  `MG_ASSERT_NEVER(mem_inactive, !active_q && (mem_req_valid_o || xfer_req_valid_o), clk_i, rst_ni)
  `MG_ASSERT_NEVER(txq_before_init, txq_valid_o && !buf_init_done_i, clk_i, rst_ni)

endmodule
