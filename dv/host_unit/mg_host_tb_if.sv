// Signals around mg_host in its unit testbench

interface mg_host_tb_if
  import mg_pkg::*;
(
    input logic clk
);

  logic                    rst_n;

  // AXI4-Lite
  logic                    s_awvalid;
  logic                    s_awready;
  logic             [15:0] s_awaddr;
  logic                    s_wvalid;
  logic                    s_wready;
  logic             [31:0] s_wdata;
  logic             [ 3:0] s_wstrb;
  logic                    s_bvalid;
  logic                    s_bready;
  logic             [ 1:0] s_bresp;
  logic                    s_arvalid;
  logic                    s_arready;
  logic             [15:0] s_araddr;
  logic                    s_rvalid;
  logic                    s_rready;
  logic             [31:0] s_rdata;
  logic             [ 1:0] s_rresp;

  // AXI4 manager
  logic                    awvalid;
  logic                    awready;
  logic             [ 3:0] awid;
  logic             [47:0] awaddr;
  logic             [ 7:0] awlen;
  logic             [ 2:0] awsize;
  logic             [ 1:0] awburst;
  logic                    wvalid;
  logic                    wready;
  logic             [63:0] wdata;
  logic             [ 7:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic             [ 3:0] bid;
  logic             [ 1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic             [ 3:0] arid;
  logic             [47:0] araddr;
  logic             [ 7:0] arlen;
  logic             [ 2:0] arsize;
  logic             [ 1:0] arburst;
  logic                    rvalid;
  logic                    rready;
  logic             [ 3:0] rid;
  logic             [63:0] rdata;
  logic             [ 1:0] rresp;
  logic                    rlast;
  logic                    irq;

  // configuration
  mg_dfe_cfg_t             dfe_cfg;
  mg_acq_cfg_t             acq_cfg;
  mg_trk_cfg_t             trk_cfg;
  mg_dmp_cfg_t             dmp_cfg;
  mg_ldd_cfg_t             ldd_cfg;
  mg_tx_cfg_t              tx_cfg;
  mg_arq_cfg_t             arq_cfg;
  mg_mac_cfg_t             mac_cfg;
  logic                    scrub_enable;
  logic                    connect;
  logic                    teardown;
  logic                    frame_boundary;
  logic                    tx_frame_active;
  logic                    session_start;

  // frame store
  logic                    mem_req_valid;
  logic                    mem_req_ready;
  mg_buf_mem_req_t         mem_req;
  logic                    mem_rsp_valid;
  mg_buf_mem_rsp_t         mem_rsp;
  logic                    xfer_req_valid;
  logic                    xfer_req_ready;
  mg_buf_xfer_req_t        xfer_req;
  logic                    xfer_rsp_valid;
  mg_buf_xfer_rsp_t        xfer_rsp;
  logic                    buf_init_done;
  logic                    ded_valid;
  mg_buf_ded_t             ded;
  logic                    refetch_error;

  // sender and receiver
  logic                    txq_valid;
  logic                    txq_ready;
  mg_txq_t                 txq;
  logic                    tx_done_valid;
  logic                    tx_done_ready;
  mg_tx_done_t             tx_done;
  logic                    rxq_valid;
  logic                    rxq_ready;
  mg_rx_deliver_t          rxq;
  logic                    rx_delivered_valid;
  mg_rx_delivered_t        rx_delivered;

  // status, counters and snapshot
  mg_session_info_t        session;
  logic                    session_end;
  mg_end_cause_e           end_cause;
  logic             [ 3:0] mac_state;
  logic             [ 2:0] acq_state;
  logic                    trk_lock;
  logic                    marker_lock;
  logic                    acq_detect;
  logic                    tx_leadin;
  logic             [ 7:0] esn0;
  mg_seq_t                 vs;
  mg_seq_t                 va;
  mg_seq_t                 vr;
  mg_seq_t                 nr;
  mg_phy_cfg_t             tx_phy;
  mg_phy_cfg_t             rx_phy;
  mg_ldd_evt_t             ldd_evt;
  mg_dmp_evt_t             dmp_evt;
  mg_cs_evt_t              cs_evt;
  mg_arq_evt_t             arq_evt;
  logic                    mac_upset;
  mg_buf_evt_t             buf_evt;
  mg_tx_evt_t              tx_evt;
  mg_trk_evt_t             trk_evt;
  mg_dfe_snap_t            dfe_snap;
  mg_trk_snap_t            trk_snap;
  logic                    sym_valid;
  mg_cplx_t                sym;

endinterface
