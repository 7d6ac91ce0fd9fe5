// Mangaia-ISL shared package

package mg_pkg;

  // ---------------------------------------------------------------------------
  // Build selection
  // ---------------------------------------------------------------------------

  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } mg_build_e;

`ifdef MG_BUILD_SMALL
  localparam mg_build_e BUILD = BUILD_SMALL;
`else
  localparam mg_build_e BUILD = BUILD_LARGE;
`endif

  localparam bit IS_SMALL = (BUILD == BUILD_SMALL);

  // ---------------------------------------------------------------------------
  // Clock, converters and rate plan
  // ---------------------------------------------------------------------------

  localparam int unsigned CLK_HZ = 480_000_000;
  localparam int unsigned CLKS_PER_SAMPLE = IS_SMALL ? 15 : 4;
  localparam int unsigned SAMPLE_HZ = CLK_HZ / CLKS_PER_SAMPLE;
  localparam int unsigned CONV_W = 12;

  // symbol rate is SYM_RATE_MAX_HZ / R, R is the CIC ratio
  localparam int unsigned SYM_RATE_MAX_HZ = IS_SMALL ? 4_000_000 : 25_000_000;
  localparam int unsigned RATE_DIV_W = 8;
  localparam int unsigned RATE_DIV_MAX = IS_SMALL ? 32 : 200;
  localparam int unsigned HAIL_RATE_DIV = IS_SMALL ? 4 : 25;

  // matched filter runs at 2.4 (large) or 4 (small) samples per symbol
  localparam int unsigned MF_TAPS = IS_SMALL ? 33 : 21;
  localparam int unsigned MF_SPS_NUM = IS_SMALL ? 4 : 12;
  localparam int unsigned MF_SPS_DEN = IS_SMALL ? 1 : 5;

  // internal sample widths
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned AGC_GAIN_W = 16;
  // Es/N0 code: esn0 = round(4 * (Es/N0 in dB + 8)), saturated to 0..255
  localparam int unsigned ESN0_W = 8;

  // nominal equalized symbol: constant modulus of SYM_RADIUS
  localparam int unsigned SYM_RADIUS = 2896;

  // ---------------------------------------------------------------------------
  // On-air format
  // ---------------------------------------------------------------------------

  localparam logic [63:0] MARKER = 64'hFF8C_9CDA_3708_A7AD;
  localparam int unsigned MARKER_BITS = 64;
  localparam logic [31:0] HDR_MASK = 32'h9E37_79B9;
  localparam int unsigned HDR_BITS = 32;
  localparam logic [14:0] SCRAMBLER_SEED = 15'h7FFF;

  localparam int unsigned LLR_W = 6;
  localparam int signed LLR_MAX = 31;

  localparam int unsigned WORD_W = 64;
  localparam int unsigned K_MAX = 1024;
  localparam int unsigned BLK_WORDS_MAX = K_MAX / WORD_W;
  localparam int unsigned BLK_WORD_IDX_W = 4;
  localparam int unsigned E_MAX = 2048;
  localparam int unsigned E_W = 12;

  // 5G NR base graphs as used here
  localparam int unsigned ZC_BG2 = 104;
  localparam int unsigned ZC_BG1 = 48;
  localparam int unsigned K_BG2 = 10 * ZC_BG2;
  localparam int unsigned K_BG1 = 22 * ZC_BG1;
  localparam int unsigned N_BG2 = 50 * ZC_BG2;
  localparam int unsigned N_BG1 = 66 * ZC_BG1;
  localparam int unsigned LDD_LANES = IS_SMALL ? 16 : 104;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned ITER_MAX = 30;

  typedef enum logic [1:0] {
    MOD_BPSK  = 2'd0,
    MOD_QPSK  = 2'd1,
    MOD_DBPSK = 2'd2,
    MOD_DQPSK = 2'd3
  } mg_mod_e;

  typedef enum logic [1:0] {
    ROLLOFF_025 = 2'd0,
    ROLLOFF_035 = 2'd1,
    ROLLOFF_050 = 2'd2
  } mg_rolloff_e;

  typedef enum logic [1:0] {
    RATE_UNCODED = 2'd0,
    RATE_1_2     = 2'd1,
    RATE_2_3     = 2'd2,
    RATE_4_5     = 2'd3
  } mg_rate_e;

  typedef enum logic [1:0] {
    BLK_FRAME_START = 2'd0,
    BLK_FRAME_CONT  = 2'd1,
    BLK_CONTROL     = 2'd2,
    BLK_IDLE        = 2'd3
  } mg_blk_type_e;

  typedef enum logic [1:0] {
    SIZE_512  = 2'd0,
    SIZE_768  = 2'd1,
    SIZE_1024 = 2'd2,
    SIZE_RSVD = 2'd3
  } mg_blk_size_e;

  // six information bits of the block header, u[5:0]
  typedef struct packed {
    mg_blk_size_e size;
    mg_blk_type_e btype;
    mg_rate_e     rate;
  } mg_blk_hdr_t;

  typedef logic signed [LLR_W-1:0] mg_llr_t;

  typedef struct packed {
    logic signed [CONV_W-1:0] re;
    logic signed [CONV_W-1:0] im;
  } mg_conv_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } mg_cplx_t;

  // parameters of one direction of the link
  typedef struct packed {
    logic [NCO_W-1:0]      chan_freq;
    logic [RATE_DIV_W-1:0] rate_div;
    mg_mod_e               modulation;
    mg_rolloff_e           rolloff;
  } mg_phy_cfg_t;

  // ---------------------------------------------------------------------------
  // Receive chain interfaces
  // ---------------------------------------------------------------------------

  // block announced by mg_dmp before its LLRs
  typedef struct packed {
    mg_blk_hdr_t         hdr;
    logic [ESN0_W-1:0]   esn0;
  } mg_rx_blk_t;

  // decoded block info, valid with every beat of the block
  typedef struct packed {
    mg_blk_hdr_t         hdr;
    logic [ESN0_W-1:0]   esn0;
    logic                uncorrectable;
    logic                mem_error;
    logic [ITER_W-1:0]   iterations;
  } mg_dec_info_t;

  typedef struct packed {
    mg_dec_info_t        info;
    logic [WORD_W-1:0]   data;
    logic                last;
  } mg_dec_beat_t;

  // data-aided load of the carrier loop, mg_dmp to mg_trk
  localparam int unsigned LOAD_SYMBOL_W = 16;
  localparam int unsigned ANGLE_W = 16;

  typedef struct packed {
    logic [LOAD_SYMBOL_W-1:0] symbol;
    logic signed [31:0]       freq;
    logic [31:0]              phase;
    logic [1:0]               rotation;
    logic                     refine;
  } mg_carrier_load_t;

  // snapshot sources
  typedef struct packed {
    logic [AGC_GAIN_W-1:0] agc_gain;
    logic [NCO_W-1:0]      nco_freq;
  } mg_dfe_snap_t;

  typedef struct packed {
    logic [15:0]           timing_mu;
    logic signed [23:0]    timing_freq;
    mg_cplx_t [4:0]        eq_taps;
    logic signed [23:0]    carrier_freq;
  } mg_trk_snap_t;

  // ---------------------------------------------------------------------------
  // Transmit chain interfaces
  // ---------------------------------------------------------------------------

  typedef struct packed {
    mg_blk_hdr_t         hdr;
    logic [WORD_W-1:0]   data;
    logic                last;
  } mg_tx_beat_t;

  typedef struct packed {
    logic                blk_start;
    logic                blk_done;
    logic                idle_sent;
    logic                cw_abort;
    logic                cw_sec;
    logic                burst_start;
    logic                burst_end;
  } mg_tx_evt_t;

  // ---------------------------------------------------------------------------
  // Link layer
  // ---------------------------------------------------------------------------

  localparam int unsigned SEQ_W = 8;
  localparam int unsigned SESSION_W = 4;
  localparam int unsigned LINK_ADDR_W = 16;
  localparam int unsigned WINDOW_MAX = IS_SMALL ? 8 : 64;
  localparam int unsigned WINDOW_W = 7;
  localparam int unsigned FRAME_BYTES_MAX = 2048;
  localparam int unsigned PAYLOAD_BYTES_MAX = 2040;
  localparam int unsigned LEN_W = 11;
  localparam int unsigned CW_W = 32;
  localparam int unsigned CTRL_WORDS_PER_BLK = 15;

  // frame store
  localparam int unsigned NUM_BUFS = IS_SMALL ? 16 : 80;
  localparam int unsigned BUFS_SEQ = IS_SMALL ? 10 : 66;
  localparam int unsigned BUFS_EXP = IS_SMALL ? 2 : 4;
  localparam int unsigned BUFS_RX = IS_SMALL ? 4 : 10;
  localparam int unsigned BUF_ID_W = 7;
  localparam int unsigned BUF_WORDS = FRAME_BYTES_MAX / 8;
  localparam int unsigned BUF_ADDR_W = 8;
  localparam int unsigned BUFS_PER_PAIR = 8;
  localparam int unsigned BUF_PAIRS = NUM_BUFS / BUFS_PER_PAIR;

  typedef logic [BUF_ID_W-1:0] mg_buf_id_t;
  typedef logic [SEQ_W-1:0] mg_seq_t;
  typedef logic [SESSION_W-1:0] mg_session_t;
  typedef logic [LEN_W-1:0] mg_len_t;

  typedef enum logic {
    FRAME_SEQ = 1'b0,
    FRAME_EXP = 1'b1
  } mg_frame_type_e;

  // frame header word, word 0 of a stored frame
  typedef struct packed {
    logic [15:0]            reserved_hi;
    logic [LINK_ADDR_W-1:0] link_addr;
    logic [4:0]             reserved_len;
    mg_len_t                len;
    mg_seq_t                seq;
    logic [2:0]             reserved_lo;
    mg_frame_type_e         ftype;
    mg_session_t            session;
  } mg_frame_hdr_t;

  typedef enum logic [2:0] {
    OWN_FREE        = 3'd0,
    OWN_HOST_FILL   = 3'd1,
    OWN_SEQ_QUEUE   = 3'd2,
    OWN_EXP_QUEUE   = 3'd3,
    OWN_HELD        = 3'd4,
    OWN_RX_ASSEMBLY = 3'd5,
    OWN_RX_DELIVERY = 3'd6,
    OWN_REFETCH     = 3'd7
  } mg_owner_e;

  typedef enum logic [1:0] {
    CLASS_SEQ = 2'd0,
    CLASS_EXP = 2'd1,
    CLASS_RX  = 2'd2
  } mg_buf_class_e;

  typedef enum logic [1:0] {
    BUF_OP_ALLOC      = 2'd0,
    BUF_OP_TRANSFER   = 2'd1,
    BUF_OP_SEND_BEGIN = 2'd2,
    BUF_OP_SEND_END   = 2'd3
  } mg_buf_op_e;

  // ownership request: ALLOC takes a free buffer of class into owner to_owner,
  // TRANSFER moves buf_id from from_owner to to_owner (refused if the owner differs)
  typedef struct packed {
    mg_buf_op_e    op;
    mg_buf_class_e bclass;
    mg_buf_id_t    buf_id;
    mg_owner_e     from_owner;
    mg_owner_e     to_owner;
    logic          set_len;
    mg_len_t       len;
  } mg_buf_xfer_req_t;

  typedef struct packed {
    logic       ok;
    mg_buf_id_t buf_id;
    mg_len_t    len;
  } mg_buf_xfer_rsp_t;

  typedef struct packed {
    mg_buf_id_t            buf_id;
    logic [BUF_ADDR_W-1:0] addr;
    logic                  write;
    logic [WORD_W-1:0]     wdata;
  } mg_buf_mem_req_t;

  typedef struct packed {
    logic [WORD_W-1:0] rdata;
    logic              sec;
    logic              ded;
  } mg_buf_mem_rsp_t;

  // double error seen by the scrub or by a read
  typedef struct packed {
    mg_buf_id_t buf_id;
    mg_owner_e  owner;
  } mg_buf_ded_t;

  // frame handed from the host to the sender
  typedef struct packed {
    mg_buf_id_t     buf_id;
    mg_frame_type_e ftype;
    mg_len_t        len;
  } mg_txq_t;

  // frame to put on air
  typedef struct packed {
    mg_buf_id_t     buf_id;
    mg_frame_type_e ftype;
    mg_seq_t        seq;
    mg_session_t    session;
    mg_len_t        len;
  } mg_frame_req_t;

  // aborted: the frame left the air incomplete (double error) or never started
  typedef struct packed {
    mg_buf_id_t     buf_id;
    logic           aborted;
  } mg_frame_done_t;

  typedef enum logic [1:0] {
    TXD_ACKED       = 2'd0,
    TXD_SENT        = 2'd1,
    TXD_UNCONFIRMED = 2'd2,
    TXD_DROPPED     = 2'd3
  } mg_tx_status_e;

  // transmit completion for the host's descriptor
  typedef struct packed {
    mg_buf_id_t    buf_id;
    mg_tx_status_e status;
  } mg_tx_done_t;

  // frame reassembled by mg_cs with good CRC and length
  typedef struct packed {
    mg_buf_id_t             buf_id;
    mg_frame_type_e         ftype;
    mg_seq_t                seq;
    mg_session_t            session;
    mg_len_t                len;
    logic [LINK_ADDR_W-1:0] link_addr;
  } mg_rx_frame_t;

  // frame to write into host memory
  typedef struct packed {
    mg_buf_id_t     buf_id;
    mg_frame_type_e ftype;
    mg_seq_t        seq;
    mg_len_t        len;
  } mg_rx_deliver_t;

  typedef struct packed {
    mg_buf_id_t buf_id;
    logic       ok;
  } mg_rx_delivered_t;

  // control word types, bits [31:28]
  typedef enum logic [3:0] {
    CW_NULL      = 4'd0,
    CW_PLCW      = 4'd1,
    CW_HAIL      = 4'd2,
    CW_HAIL_REPLY = 4'd3,
    CW_PROPOSAL  = 4'd4,
    CW_ACCEPT    = 4'd5,
    CW_CONFIRM   = 4'd6,
    CW_TURN      = 4'd7,
    CW_TEARDOWN  = 4'd8
  } mg_cw_type_e;

  typedef struct packed {
    mg_cw_type_e       cw_type;
    mg_session_t       session;
    mg_seq_t           nr;
    mg_seq_t           vr;
    logic              retransmit;
    logic [6:0]        esn0;
  } mg_plcw_t;

  typedef enum logic [2:0] {
    END_NONE        = 3'd0,
    END_HOST        = 3'd1,
    END_RETX_LIMIT  = 3'd2,
    END_WATCHDOG    = 3'd3,
    END_REFETCH_ERR = 3'd4,
    END_PEER        = 3'd5,
    END_NEW_SESSION = 3'd6
  } mg_end_cause_e;

  // session state that mg_mac publishes
  typedef struct packed {
    logic          active;
    logic          committed;
    logic          hailing;
    logic          caller;
    mg_session_t   session;
    logic          full_duplex;
    logic          tx_turn;
    mg_rate_e      tx_code_rate;
  } mg_session_info_t;

  // ---------------------------------------------------------------------------
  // Configuration (live copies from mg_host)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [15:0] agc_target;
    logic [3:0]  agc_step;
    logic [3:0]  dc_shift;
  } mg_dfe_cfg_t;

  typedef struct packed {
    logic [15:0] detect_ratio;
    logic [15:0] fll_gain;
    logic [15:0] settle_symbols;
    logic [15:0] leadin_symbols;
  } mg_acq_cfg_t;

  typedef struct packed {
    logic [3:0]  timing_kp;
    logic [3:0]  timing_ki;
    logic [3:0]  carrier_kp;
    logic [3:0]  carrier_ki;
    logic [3:0]  cma_step;
    logic [3:0]  lms_step;
    logic [15:0] lock_threshold;
    logic [15:0] lock_symbols;
  } mg_trk_cfg_t;

  typedef struct packed {
    logic [5:0]  marker_threshold;
    logic [3:0]  flywheel_misses;
  } mg_dmp_cfg_t;

  typedef struct packed {
    logic [ITER_W-1:0] max_iter;
  } mg_ldd_cfg_t;

  typedef struct packed {
    logic [15:0] leadin_symbols;
    logic [7:0]  ramp_symbols;
    logic [11:0] tx_gain;
  } mg_tx_cfg_t;

  typedef struct packed {
    logic [WINDOW_W-1:0]    window;
    logic [23:0]            sender_timeout_us;
    logic [23:0]            plcw_timer_us;
    logic [7:0]             retx_limit;
  } mg_arq_cfg_t;

  typedef struct packed {
    logic                   enable;
    logic                   caller;
    logic                   auto_rehail;
    logic                   pin_params;
    logic                   pin_code_rate;
    mg_rate_e               pinned_code_rate;
    logic                   full_duplex;
    logic [LINK_ADDR_W-1:0] local_addr;
    logic [LINK_ADDR_W-1:0] peer_addr;
    mg_phy_cfg_t            proposal_fwd;
    mg_phy_cfg_t            proposal_rev;
    mg_phy_cfg_t            hail_phy;
    logic [23:0]            recovery_us;
    logic [23:0]            watchdog_us;
    logic [23:0]            switch_deadline_us;
    logic [15:0]            burst_blocks;
    logic [23:0]            turn_timeout_us;
    logic [ESN0_W-1:0]      adapt_up_esn0;
    logic [ESN0_W-1:0]      adapt_down_esn0;
    logic [3:0]             adapt_hold_blocks;
    logic [7:0]             reneg_hold_ms;
  } mg_mac_cfg_t;

  // ---------------------------------------------------------------------------
  // Events for the link counters
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic blk_ok;
    logic blk_uncorrectable;
    logic blk_dropped_busy;
    logic sec_corrected;
    logic ded_detected;
  } mg_ldd_evt_t;

  typedef struct packed {
    logic loss;
    logic slip;
  } mg_trk_evt_t;

  typedef struct packed {
    logic hdr_ok;
    logic hdr_bad;
    logic marker_lock;
    logic marker_lost;
    logic slip;
  } mg_dmp_evt_t;

  typedef struct packed {
    logic rx_frame_ok;
    logic rx_crc_error;
    logic rx_len_error;
    logic rx_partial_drop;
    logic rx_ctrl_ok;
    logic rx_ctrl_bad;
    logic rx_no_buffer;
    logic rx_addr_mismatch;
    logic tx_frame_done;
    logic tx_frame_abort;
    logic tx_ctrl_blk;
  } mg_cs_evt_t;

  typedef struct packed {
    logic exp_tx;
    logic seq_tx;
    logic seq_retx;
    logic exp_rx_ok;
    logic seq_rx_ok;
    logic seq_rx_gap;
    logic seq_rx_rep;
    logic plcw_tx;
    logic plcw_rx;
    logic go_back;
    logic timeout;
    logic tmr_upset;
  } mg_arq_evt_t;

  typedef struct packed {
    logic sec_corrected;
    logic ded_detected;
    logic alloc_refused;
    logic xfer_refused;
  } mg_buf_evt_t;

  // frame store clients
  localparam int unsigned MEM_CLIENTS = 3;
  localparam int unsigned MEM_HOST = 0;
  localparam int unsigned MEM_CS_TX = 1;
  localparam int unsigned MEM_CS_RX = 2;
  localparam int unsigned XFER_CLIENTS = 3;
  localparam int unsigned XFER_HOST = 0;
  localparam int unsigned XFER_ARQ = 1;
  localparam int unsigned XFER_CS = 2;

endpackage
