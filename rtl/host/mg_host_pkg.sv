// Host interface register map and internal types

package mg_host_pkg;

  import mg_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam int unsigned REG_ADDR_W = 16;
  typedef logic [REG_ADDR_W-1:0] mg_reg_addr_t;

  localparam mg_reg_addr_t REG_ID = 16'h000;
  localparam mg_reg_addr_t REG_BUILD = 16'h004;
  localparam mg_reg_addr_t REG_CMD = 16'h008;
  localparam mg_reg_addr_t REG_STATUS = 16'h00C;
  localparam mg_reg_addr_t REG_IRQ_STATUS = 16'h010;
  localparam mg_reg_addr_t REG_IRQ_ENABLE = 16'h014;
  localparam mg_reg_addr_t REG_END_CAUSE = 16'h018;
  localparam mg_reg_addr_t REG_ARQ_STATE = 16'h01C;
  localparam mg_reg_addr_t REG_PHY_IN_USE = 16'h020;

  localparam logic [31:0] ID_VALUE = 32'h4D47_0100;

  // BUILD fields
  localparam int unsigned BUILD_SMALL_BIT = 0;
  localparam int unsigned BUILD_WINDOW_LSB = 8;
  localparam int unsigned BUILD_BUFFERS_LSB = 16;
  localparam int unsigned BUILD_LANES_LSB = 24;

  // CMD bits
  localparam int unsigned CMD_CONNECT_BIT = 0;
  localparam int unsigned CMD_TEARDOWN_BIT = 1;
  localparam int unsigned CMD_CLEAR_COUNTERS_BIT = 2;
  localparam int unsigned CMD_CAPTURE_BIT = 3;
  localparam int unsigned CMD_RELEASE_BIT = 4;

  // STATUS fields
  localparam int unsigned STATUS_ACTIVE_BIT = 0;
  localparam int unsigned STATUS_COMMITTED_BIT = 1;
  localparam int unsigned STATUS_HAILING_BIT = 2;
  localparam int unsigned STATUS_CALLER_BIT = 3;
  localparam int unsigned STATUS_SESSION_LSB = 4;
  localparam int unsigned STATUS_SESSION_W = 4;
  localparam int unsigned STATUS_STATE_LSB = 8;
  localparam int unsigned STATUS_STATE_W = 4;
  localparam int unsigned STATUS_ACQ_LSB = 12;
  localparam int unsigned STATUS_ACQ_W = 3;
  localparam int unsigned STATUS_TRK_LOCK_BIT = 15;
  localparam int unsigned STATUS_MARKER_LOCK_BIT = 16;
  localparam int unsigned STATUS_BUF_READY_BIT = 17;
  localparam int unsigned STATUS_FULL_DUPLEX_BIT = 18;
  localparam int unsigned STATUS_TX_TURN_BIT = 19;
  localparam int unsigned STATUS_CODE_RATE_LSB = 20;
  localparam int unsigned STATUS_CODE_RATE_W = 2;
  localparam int unsigned STATUS_DETECT_BIT = 22;
  localparam int unsigned STATUS_LEADIN_BIT = 23;
  localparam int unsigned STATUS_ESN0_LSB = 24;
  localparam int unsigned STATUS_ESN0_W = 8;

  // Interrupt status bits
  localparam int unsigned IRQ_SEQ_DONE_BIT = 0;
  localparam int unsigned IRQ_EXP_DONE_BIT = 1;
  localparam int unsigned IRQ_RX_DONE_BIT = 2;
  localparam int unsigned IRQ_SESSION_UP_BIT = 3;
  localparam int unsigned IRQ_SESSION_END_BIT = 4;
  localparam int unsigned IRQ_DMA_ERROR_BIT = 5;
  localparam int unsigned IRQ_LIVE_PARITY_BIT = 6;
  localparam int unsigned IRQ_SHADOW_PARITY_BIT = 7;
  localparam int unsigned IRQ_DOUBLE_ERROR_BIT = 8;
  localparam int unsigned IRQ_RX_WAITING_BIT = 9;
  localparam int unsigned IRQ_TMR_UPSET_BIT = 10;
  localparam int unsigned IRQ_BITS = 11;

  // END_CAUSE and ARQ_STATE fields
  localparam int unsigned END_CAUSE_LSB = 0;
  localparam int unsigned END_CAUSE_W = 3;
  localparam int unsigned ARQ_STATE_VS_LSB = 0;
  localparam int unsigned ARQ_STATE_VA_LSB = 8;
  localparam int unsigned ARQ_STATE_VR_LSB = 16;
  localparam int unsigned ARQ_STATE_NR_LSB = 24;

  // PHY_IN_USE fields
  localparam int unsigned PHY_IN_USE_TX_RATE_DIV_LSB = 0;
  localparam int unsigned PHY_IN_USE_TX_RATE_DIV_W = 8;
  localparam int unsigned PHY_IN_USE_TX_MOD_LSB = 8;
  localparam int unsigned PHY_IN_USE_TX_MOD_W = 2;
  localparam int unsigned PHY_IN_USE_RX_RATE_DIV_LSB = 16;
  localparam int unsigned PHY_IN_USE_RX_RATE_DIV_W = 8;
  localparam int unsigned PHY_IN_USE_RX_MOD_LSB = 24;
  localparam int unsigned PHY_IN_USE_RX_MOD_W = 2;
  localparam int unsigned PHY_IN_USE_COMMITTED_BIT = 28;

  // Configuration registers, shadow copies
  localparam mg_reg_addr_t REG_CFG_ADDR = 16'h040;
  localparam mg_reg_addr_t REG_CFG_MODE = 16'h044;
  localparam mg_reg_addr_t REG_CFG_FWD_FREQ = 16'h048;
  localparam mg_reg_addr_t REG_CFG_FWD_PHY = 16'h04C;
  localparam mg_reg_addr_t REG_CFG_REV_FREQ = 16'h050;
  localparam mg_reg_addr_t REG_CFG_REV_PHY = 16'h054;
  localparam mg_reg_addr_t REG_CFG_HAIL_FREQ = 16'h058;
  localparam mg_reg_addr_t REG_CFG_HAIL_PHY = 16'h05C;
  localparam mg_reg_addr_t REG_CFG_ARQ = 16'h060;
  localparam mg_reg_addr_t REG_CFG_SENDER_TIMEOUT = 16'h064;
  localparam mg_reg_addr_t REG_CFG_PLCW_TIMER = 16'h068;
  localparam mg_reg_addr_t REG_CFG_RECOVERY = 16'h06C;
  localparam mg_reg_addr_t REG_CFG_WATCHDOG = 16'h070;
  localparam mg_reg_addr_t REG_CFG_SWITCH_DEADLINE = 16'h074;
  localparam mg_reg_addr_t REG_CFG_TURN = 16'h078;
  localparam mg_reg_addr_t REG_CFG_ADAPT = 16'h07C;
  localparam mg_reg_addr_t REG_CFG_DFE = 16'h080;
  localparam mg_reg_addr_t REG_CFG_ACQ0 = 16'h084;
  localparam mg_reg_addr_t REG_CFG_ACQ1 = 16'h088;
  localparam mg_reg_addr_t REG_CFG_TRK0 = 16'h08C;
  localparam mg_reg_addr_t REG_CFG_TRK1 = 16'h090;
  localparam mg_reg_addr_t REG_CFG_RX = 16'h094;
  localparam mg_reg_addr_t REG_CFG_TX0 = 16'h098;
  localparam mg_reg_addr_t REG_CFG_TX1 = 16'h09C;

  localparam int unsigned CFG_REGS = 24;
  localparam int unsigned CFG_IDX_W = 5;
  localparam mg_reg_addr_t LIVE_OFFSET = 16'h100;

  // CFG_MODE bits
  localparam int unsigned MODE_ENABLE_BIT = 0;
  localparam int unsigned MODE_CALLER_BIT = 1;
  localparam int unsigned MODE_AUTO_REHAIL_BIT = 2;
  localparam int unsigned MODE_FULL_DUPLEX_BIT = 3;
  localparam int unsigned MODE_PIN_PARAMS_BIT = 4;
  localparam int unsigned MODE_PIN_CODE_RATE_BIT = 5;
  localparam int unsigned MODE_PINNED_RATE_LSB = 6;
  localparam int unsigned MODE_PINNED_RATE_W = 2;
  localparam int unsigned MODE_SCRUB_BIT = 8;

  // CFG_*_PHY fields
  localparam int unsigned PHY_RATE_DIV_LSB = 0;
  localparam int unsigned PHY_RATE_DIV_W = 8;
  localparam int unsigned PHY_MODULATION_LSB = 8;
  localparam int unsigned PHY_MODULATION_W = 2;
  localparam int unsigned PHY_ROLLOFF_LSB = 10;
  localparam int unsigned PHY_ROLLOFF_W = 2;

  function automatic int unsigned cfg_index(mg_reg_addr_t addr);
    mg_reg_addr_t index;
    index = (addr - REG_CFG_ADDR) >> 2;
    return 32'(index);
  endfunction

  // Writable bits of each configuration register, by index
  localparam logic [CFG_REGS-1:0][31:0] CFG_MASK = {
    32'h0000_0FFF,  // TX1
    32'h00FF_FFFF,  // TX0
    32'h0000_1FFF,  // RX
    32'hFFFF_FFFF,  // TRK1
    32'h00FF_FFFF,  // TRK0
    32'hFFFF_FFFF,  // ACQ1
    32'hFFFF_FFFF,  // ACQ0
    32'h00FF_FFFF,  // DFE
    32'hFF0F_FFFF,  // ADAPT
    32'hFFFF_FFFF,  // TURN
    32'h00FF_FFFF,  // SWITCH_DEADLINE
    32'h00FF_FFFF,  // WATCHDOG
    32'h00FF_FFFF,  // RECOVERY
    32'h00FF_FFFF,  // PLCW_TIMER
    32'h00FF_FFFF,  // SENDER_TIMEOUT
    32'h0000_FF7F,  // ARQ
    32'h0000_0FFF,  // HAIL_PHY
    32'hFFFF_FFFF,  // HAIL_FREQ
    32'h0000_0FFF,  // REV_PHY
    32'hFFFF_FFFF,  // REV_FREQ
    32'h0000_0FFF,  // FWD_PHY
    32'hFFFF_FFFF,  // FWD_FREQ
    32'h0000_01FF,  // MODE
    32'hFFFF_FFFF  // ADDR
  };

  // Reset values, by index
  localparam logic [31:0] HAIL_PHY_RESET = 32'(HAIL_RATE_DIV);
  localparam logic [31:0] ARQ_RESET = {16'd0, 8'd8, 8'(WINDOW_MAX < 16 ? WINDOW_MAX : 16)};

  localparam logic [CFG_REGS-1:0][31:0] CFG_RESET = {
    32'h0000_0B50,  // TX1
    32'h0010_05DC,  // TX0
    32'h0000_1E28,  // RX
    32'h0400_0238,  // TRK1
    32'h00A8_A386,  // TRK0
    32'h05DC_0096,  // ACQ1
    32'h2666_1400,  // ACQ0
    32'h00C2_0B50,  // DFE
    32'hC804_3040,  // ADAPT
    32'h0010_2710,  // TURN
    32'd20000,  // SWITCH_DEADLINE
    32'd1000000,  // WATCHDOG
    32'd50000,  // RECOVERY
    32'd2000,  // PLCW_TIMER
    32'd20000,  // SENDER_TIMEOUT
    ARQ_RESET,  // ARQ
    HAIL_PHY_RESET,  // HAIL_PHY
    32'd0,  // HAIL_FREQ
    32'h0000_0019,  // REV_PHY
    32'd0,  // REV_FREQ
    32'h0000_0019,  // FWD_PHY
    32'd0,  // FWD_FREQ
    32'd0,  // MODE
    32'd0  // ADDR
  };

  // Descriptor rings, 32 bytes of registers each
  localparam mg_reg_addr_t REG_SEQ_RING = 16'h200;
  localparam mg_reg_addr_t REG_EXP_RING = 16'h220;
  localparam mg_reg_addr_t REG_RX_RING = 16'h240;

  localparam int unsigned RING_OFFSET_W = 5;
  typedef logic [RING_OFFSET_W-1:0] mg_ring_offset_t;

  localparam mg_ring_offset_t RING_BASE_LO = 5'h00;
  localparam mg_ring_offset_t RING_BASE_HI = 5'h04;
  localparam mg_ring_offset_t RING_SIZE = 5'h08;
  localparam mg_ring_offset_t RING_HEAD = 5'h0C;
  localparam mg_ring_offset_t RING_TAIL = 5'h10;
  localparam mg_ring_offset_t RING_CTRL = 5'h14;

  localparam int unsigned RING_ENABLE_BIT = 0;
  localparam int unsigned RING_STOPPED_BIT = 8;
  localparam int unsigned RING_CAUSE_LSB = 9;
  localparam int unsigned RING_CAUSE_W = 3;

  typedef enum logic [2:0] {
    RING_CAUSE_NONE        = 3'd0,
    RING_CAUSE_READ_ERROR  = 3'd1,
    RING_CAUSE_WRITE_ERROR = 3'd2,
    RING_CAUSE_NOT_OWNED   = 3'd3,
    RING_CAUSE_LENGTH      = 3'd4
  } mg_ring_cause_e;

  localparam int unsigned RING_SIZE_LOG_MAX = 10;
  localparam int unsigned RING_IDX_W = 10;
  typedef logic [RING_IDX_W-1:0] mg_ring_idx_t;

  typedef enum logic [1:0] {
    RING_SEQ = 2'd0,
    RING_EXP = 2'd1,
    RING_RX  = 2'd2
  } mg_ring_e;

  localparam int unsigned RINGS = 3;

  // Descriptor layout
  localparam int unsigned DESC_BYTES = 16;
  localparam int unsigned DESC_ADDR_OFFSET = 0;
  localparam int unsigned DESC_CTRL_OFFSET = 8;
  localparam int unsigned DESC_LEN_LSB = 0;
  localparam int unsigned DESC_LEN_W = 11;
  localparam int unsigned DESC_SEQ_LSB = 16;
  localparam int unsigned DESC_SEQ_W = 8;
  localparam int unsigned DESC_SESSION_LSB = 24;
  localparam int unsigned DESC_SESSION_W = 4;
  localparam int unsigned DESC_EXP_BIT = 28;
  localparam int unsigned DESC_STATUS_LSB = 29;
  localparam int unsigned DESC_STATUS_W = 2;
  localparam int unsigned DESC_OWN_BIT = 31;

  // Counters
  localparam mg_reg_addr_t REG_CNT_EXP_TX = 16'h400;
  localparam mg_reg_addr_t REG_CNT_SEQ_TX = 16'h404;
  localparam mg_reg_addr_t REG_CNT_SEQ_RETX = 16'h408;
  localparam mg_reg_addr_t REG_CNT_TOTAL_TX = 16'h40C;
  localparam mg_reg_addr_t REG_CNT_EXP_RX_OK = 16'h410;
  localparam mg_reg_addr_t REG_CNT_SEQ_RX_OK = 16'h414;
  localparam mg_reg_addr_t REG_CNT_SEQ_RX_GAP = 16'h418;
  localparam mg_reg_addr_t REG_CNT_SEQ_RX_REP = 16'h41C;
  localparam mg_reg_addr_t REG_CNT_TOTAL_RX = 16'h420;
  localparam mg_reg_addr_t REG_CNT_PLCW_TX = 16'h424;
  localparam mg_reg_addr_t REG_CNT_PLCW_RX = 16'h428;
  localparam mg_reg_addr_t REG_CNT_BLK_OK = 16'h42C;
  localparam mg_reg_addr_t REG_CNT_BLK_UNCORRECTABLE = 16'h430;
  localparam mg_reg_addr_t REG_CNT_BLK_DROPPED_BUSY = 16'h434;
  localparam mg_reg_addr_t REG_CNT_HDR_BAD = 16'h438;
  localparam mg_reg_addr_t REG_CNT_CRC_ERROR = 16'h43C;
  localparam mg_reg_addr_t REG_CNT_LEN_ERROR = 16'h440;
  localparam mg_reg_addr_t REG_CNT_PARTIAL_DROP = 16'h444;
  localparam mg_reg_addr_t REG_CNT_CTRL_BAD = 16'h448;
  localparam mg_reg_addr_t REG_CNT_NO_BUFFER = 16'h44C;
  localparam mg_reg_addr_t REG_CNT_ADDR_MISMATCH = 16'h450;
  localparam mg_reg_addr_t REG_CNT_SEC = 16'h454;
  localparam mg_reg_addr_t REG_CNT_DED = 16'h458;
  localparam mg_reg_addr_t REG_CNT_TX_ABORT = 16'h45C;
  localparam mg_reg_addr_t REG_CNT_GO_BACK = 16'h460;
  localparam mg_reg_addr_t REG_CNT_TIMEOUT = 16'h464;
  localparam mg_reg_addr_t REG_CNT_MARKER_LOST = 16'h468;
  localparam mg_reg_addr_t REG_CNT_PARITY = 16'h46C;
  localparam mg_reg_addr_t REG_CNT_LOSS_OF_LOCK = 16'h470;
  localparam mg_reg_addr_t REG_CNT_CYCLE_SLIP = 16'h474;
  localparam mg_reg_addr_t REG_CNT_TMR_UPSET = 16'h478;

  localparam mg_reg_addr_t REG_CNT_FIRST = REG_CNT_EXP_TX;
  localparam int unsigned COUNTERS = 31;
  localparam int unsigned CNT_IDX_W = 6;

  function automatic int unsigned cnt_index(mg_reg_addr_t addr);
    mg_reg_addr_t index;
    index = (addr - REG_CNT_FIRST) >> 2;
    return 32'(index);
  endfunction

  // Snapshot
  localparam mg_reg_addr_t REG_SNAP_AGC = 16'h800;
  localparam mg_reg_addr_t REG_SNAP_NCO = 16'h804;
  localparam mg_reg_addr_t REG_SNAP_TIMING = 16'h808;
  localparam mg_reg_addr_t REG_SNAP_TIMING_FREQ = 16'h80C;
  localparam mg_reg_addr_t REG_SNAP_CARRIER_FREQ = 16'h810;
  localparam mg_reg_addr_t REG_SNAP_TAP = 16'h814;
  localparam mg_reg_addr_t REG_SNAP_SYM = 16'h900;

  localparam int unsigned SNAP_TAPS = 5;
  localparam int unsigned SNAP_SYMS = 64;
  localparam int unsigned SNAP_SYM_IDX_W = 6;

  // ---------------------------------------------------------------------------
  // AXI4 manager
  // ---------------------------------------------------------------------------

  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam logic [2:0] AXI_SIZE_8B = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Addresses in units of 64-bit words
  localparam int unsigned WADDR_W = AXI_ADDR_W - 3;
  typedef logic [WADDR_W-1:0] mg_waddr_t;

  // Words in a 4 KiB page
  localparam int unsigned PAGE_WORDS = 512;
  localparam int unsigned PAGE_WORD_W = 9;

  typedef logic [AXI_ID_W-1:0] mg_axi_id_t;

  // Read streams
  localparam mg_axi_id_t RID_SEQ_DESC = 4'd0;
  localparam mg_axi_id_t RID_EXP_DESC = 4'd1;
  localparam mg_axi_id_t RID_RX_DESC = 4'd2;
  localparam mg_axi_id_t RID_TX_DATA = 4'd3;
  localparam int unsigned READ_STREAMS = 4;

  // Write streams
  localparam mg_axi_id_t WID_SEQ_DESC = 4'd0;
  localparam mg_axi_id_t WID_EXP_DESC = 4'd1;
  localparam mg_axi_id_t WID_RX_DESC = 4'd2;
  localparam mg_axi_id_t WID_RX_DATA = 4'd3;
  localparam int unsigned WRITE_STREAMS = 4;

  typedef logic [AXI_LEN_W-1:0] mg_axi_len_t;

  // Read request of one stream
  typedef struct packed {
    mg_waddr_t   addr;
    mg_axi_len_t len;
  } mg_rd_cmd_t;

  // Read beat handed to a stream
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  err;
  } mg_rd_beat_t;

  // Write request: one beat carried in the request, or len + 1 beats from the data stream
  typedef struct packed {
    mg_axi_id_t            id;
    mg_waddr_t             addr;
    mg_axi_len_t           len;
    logic                  stream;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } mg_wr_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } mg_wr_beat_t;

  // ---------------------------------------------------------------------------
  // DMA internals
  // ---------------------------------------------------------------------------

  // Descriptor as fetched, checked at the head of its ring queue
  typedef struct packed {
    mg_ring_idx_t idx;
    mg_waddr_t    addr;
    mg_len_t      len;
    logic         own;
    logic         err;
  } mg_desc_t;

  // Frame fetched from host memory into the frame store
  typedef struct packed {
    logic         refetch;
    logic         exp;
    mg_ring_idx_t idx;
    mg_waddr_t    addr;
    mg_len_t      len;
    mg_buf_id_t   buf_id;
    mg_owner_e    owner;
  } mg_fetch_job_t;

  // Entry of the transmit table
  typedef struct packed {
    mg_waddr_t addr;
    mg_len_t   len;
  } mg_tx_entry_t;

  // Payload words per frame, ceil(len / 8)
  function automatic logic [BUF_ADDR_W-1:0] frame_words(mg_len_t len);
    return BUF_ADDR_W'((12'(len) + 12'd7) >> 3);
  endfunction

  // Byte enables of the last payload word, from the length modulo 8
  function automatic logic [AXI_STRB_W-1:0] last_strb(logic [2:0] len_low);
    return (len_low == 3'd0) ? '1 : AXI_STRB_W'((9'd1 << len_low) - 9'd1);
  endfunction

  // Words left in a 4 KiB page, from the word offset in the page
  function automatic logic [PAGE_WORD_W:0] page_room(logic [PAGE_WORD_W-1:0] word);
    return (PAGE_WORD_W + 1)'(PAGE_WORDS) - (PAGE_WORD_W + 1)'(word);
  endfunction

  // Control word of a completed descriptor, bytes 8 to 11
  function automatic logic [31:0] desc_ctrl(mg_len_t len, mg_seq_t seq, mg_session_t session,
                                            logic exp, logic [1:0] status);
    logic [31:0] ctrl;
    ctrl = '0;
    ctrl[DESC_LEN_LSB+:DESC_LEN_W] = len;
    ctrl[DESC_SEQ_LSB+:DESC_SEQ_W] = seq;
    ctrl[DESC_SESSION_LSB+:DESC_SESSION_W] = session;
    ctrl[DESC_EXP_BIT] = exp;
    ctrl[DESC_STATUS_LSB+:DESC_STATUS_W] = status;
    ctrl[DESC_OWN_BIT] = 1'b0;
    return ctrl;
  endfunction

  // Word address of the control word of descriptor idx
  localparam int unsigned DESC_CTRL_WORD = DESC_CTRL_OFFSET / 8;

endpackage
