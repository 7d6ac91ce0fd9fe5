// Register map for the top-level testbench

package mg_top_regs_pkg;

  // Control and status
  localparam logic [15:0] ID = 16'h000;
  localparam logic [15:0] BUILD = 16'h004;
  localparam logic [15:0] CMD = 16'h008;
  localparam logic [15:0] STATUS = 16'h00C;
  localparam logic [15:0] IRQ_STATUS = 16'h010;
  localparam logic [15:0] IRQ_ENABLE = 16'h014;
  localparam logic [15:0] END_CAUSE = 16'h018;
  localparam logic [15:0] ARQ_STATE = 16'h01C;
  localparam logic [15:0] PHY_IN_USE = 16'h020;

  localparam logic [31:0] ID_VALUE = 32'h4D47_0100;

  localparam logic [31:0] CMD_CONNECT = 32'h1 << 0;
  localparam logic [31:0] CMD_TEARDOWN = 32'h1 << 1;
  localparam logic [31:0] CMD_CLEAR_COUNTERS = 32'h1 << 2;
  localparam logic [31:0] CMD_CAPTURE = 32'h1 << 3;
  localparam logic [31:0] CMD_RELEASE = 32'h1 << 4;

  localparam logic [31:0] STATUS_ACTIVE = 32'h1 << 0;
  localparam logic [31:0] STATUS_COMMITTED = 32'h1 << 1;
  localparam logic [31:0] STATUS_HAILING = 32'h1 << 2;
  localparam logic [31:0] STATUS_CALLER = 32'h1 << 3;
  localparam logic [31:0] STATUS_TRK_LOCK = 32'h1 << 15;
  localparam logic [31:0] STATUS_MARKER_LOCK = 32'h1 << 16;
  localparam logic [31:0] STATUS_BUF_READY = 32'h1 << 17;
  localparam logic [31:0] STATUS_FULL_DUPLEX = 32'h1 << 18;
  localparam logic [31:0] STATUS_TX_TURN = 32'h1 << 19;
  localparam logic [31:0] STATUS_DETECT = 32'h1 << 22;
  localparam logic [31:0] STATUS_LEADIN = 32'h1 << 23;

  function automatic logic [31:0] status_session(logic [31:0] value);
    return (value >> 4) & 32'hF;
  endfunction

  function automatic logic [31:0] status_state(logic [31:0] value);
    return (value >> 8) & 32'hF;
  endfunction

  function automatic logic [31:0] status_acq(logic [31:0] value);
    return (value >> 12) & 32'h7;
  endfunction

  function automatic logic [31:0] status_code_rate(logic [31:0] value);
    return (value >> 20) & 32'h3;
  endfunction

  function automatic logic [31:0] status_esn0(logic [31:0] value);
    return (value >> 24) & 32'hFF;
  endfunction

  // Parameters in use
  localparam logic [31:0] PHY_IN_USE_COMMITTED = 32'h1 << 28;

  function automatic logic [31:0] phy_in_use_tx_rate_div(logic [31:0] value);
    return value & 32'hFF;
  endfunction

  function automatic logic [31:0] phy_in_use_tx_mod(logic [31:0] value);
    return (value >> 8) & 32'h3;
  endfunction

  function automatic logic [31:0] phy_in_use_rx_rate_div(logic [31:0] value);
    return (value >> 16) & 32'hFF;
  endfunction

  function automatic logic [31:0] phy_in_use_rx_mod(logic [31:0] value);
    return (value >> 24) & 32'h3;
  endfunction

  // Interrupt bits
  localparam logic [31:0] IRQ_SEQ_DONE = 32'h1 << 0;
  localparam logic [31:0] IRQ_EXP_DONE = 32'h1 << 1;
  localparam logic [31:0] IRQ_RX_DONE = 32'h1 << 2;
  localparam logic [31:0] IRQ_SESSION_UP = 32'h1 << 3;
  localparam logic [31:0] IRQ_SESSION_END = 32'h1 << 4;
  localparam logic [31:0] IRQ_DMA_ERROR = 32'h1 << 5;
  localparam logic [31:0] IRQ_LIVE_PARITY = 32'h1 << 6;
  localparam logic [31:0] IRQ_SHADOW_PARITY = 32'h1 << 7;
  localparam logic [31:0] IRQ_DOUBLE_ERROR = 32'h1 << 8;
  localparam logic [31:0] IRQ_RX_WAITING = 32'h1 << 9;
  localparam logic [31:0] IRQ_TMR_UPSET = 32'h1 << 10;
  localparam logic [31:0] IRQ_ALL = 32'h7FF;

  // Session end causes
  localparam int unsigned END_NONE = 0;
  localparam int unsigned END_HOST = 1;
  localparam int unsigned END_RETX_LIMIT = 2;
  localparam int unsigned END_WATCHDOG = 3;
  localparam int unsigned END_REFETCH_ERROR = 4;
  localparam int unsigned END_PEER = 5;
  localparam int unsigned END_NEW_SESSION = 6;

  // Configuration, shadow copies
  localparam logic [15:0] CFG_ADDR = 16'h040;
  localparam logic [15:0] CFG_MODE = 16'h044;
  localparam logic [15:0] CFG_FWD_FREQ = 16'h048;
  localparam logic [15:0] CFG_FWD_PHY = 16'h04C;
  localparam logic [15:0] CFG_REV_FREQ = 16'h050;
  localparam logic [15:0] CFG_REV_PHY = 16'h054;
  localparam logic [15:0] CFG_HAIL_FREQ = 16'h058;
  localparam logic [15:0] CFG_HAIL_PHY = 16'h05C;
  localparam logic [15:0] CFG_ARQ = 16'h060;
  localparam logic [15:0] CFG_SENDER_TIMEOUT = 16'h064;
  localparam logic [15:0] CFG_PLCW_TIMER = 16'h068;
  localparam logic [15:0] CFG_RECOVERY = 16'h06C;
  localparam logic [15:0] CFG_WATCHDOG = 16'h070;
  localparam logic [15:0] CFG_SWITCH_DEADLINE = 16'h074;
  localparam logic [15:0] CFG_TURN = 16'h078;
  localparam logic [15:0] CFG_ADAPT = 16'h07C;
  localparam logic [15:0] CFG_DFE = 16'h080;
  localparam logic [15:0] CFG_ACQ0 = 16'h084;
  localparam logic [15:0] CFG_ACQ1 = 16'h088;
  localparam logic [15:0] CFG_TRK0 = 16'h08C;
  localparam logic [15:0] CFG_TRK1 = 16'h090;
  localparam logic [15:0] CFG_RX = 16'h094;
  localparam logic [15:0] CFG_TX0 = 16'h098;
  localparam logic [15:0] CFG_TX1 = 16'h09C;
  localparam logic [15:0] CFG_FIRST = CFG_ADDR;
  localparam logic [15:0] CFG_LAST = CFG_TX1;
  localparam logic [15:0] LIVE_OFFSET = 16'h100;

  function automatic logic [31:0] live(logic [31:0] cfg);
    return cfg + 32'(LIVE_OFFSET);
  endfunction

  localparam logic [31:0] MODE_ENABLE = 32'h1 << 0;
  localparam logic [31:0] MODE_CALLER = 32'h1 << 1;
  localparam logic [31:0] MODE_AUTO_REHAIL = 32'h1 << 2;
  localparam logic [31:0] MODE_FULL_DUPLEX = 32'h1 << 3;
  localparam logic [31:0] MODE_PIN_PARAMS = 32'h1 << 4;
  localparam logic [31:0] MODE_PIN_CODE_RATE = 32'h1 << 5;
  localparam logic [31:0] MODE_SCRUB = 32'h1 << 8;

  function automatic logic [31:0] mode_pinned_rate(logic [31:0] rate);
    return (rate & 32'h3) << 6;
  endfunction

  function automatic logic [31:0] phy(logic [31:0] rate_div, logic [31:0] modulation,
                                      logic [31:0] rolloff);
    return (rate_div & 32'hFF) | ((modulation & 32'h3) << 8) | ((rolloff & 32'h3) << 10);
  endfunction

  localparam int unsigned MOD_BPSK = 0;
  localparam int unsigned MOD_QPSK = 1;
  localparam int unsigned MOD_DBPSK = 2;
  localparam int unsigned MOD_DQPSK = 3;

  localparam int unsigned RATE_UNCODED = 0;
  localparam int unsigned RATE_1_2 = 1;
  localparam int unsigned RATE_2_3 = 2;
  localparam int unsigned RATE_4_5 = 3;

  // Descriptor rings
  localparam logic [15:0] SEQ_RING = 16'h200;
  localparam logic [15:0] EXP_RING = 16'h220;
  localparam logic [15:0] RX_RING = 16'h240;

  localparam logic [15:0] RING_BASE_LO = 16'h00;
  localparam logic [15:0] RING_BASE_HI = 16'h04;
  localparam logic [15:0] RING_SIZE = 16'h08;
  localparam logic [15:0] RING_HEAD = 16'h0C;
  localparam logic [15:0] RING_TAIL = 16'h10;
  localparam logic [15:0] RING_CTRL = 16'h14;

  localparam logic [31:0] RING_ENABLE = 32'h1 << 0;
  localparam logic [31:0] RING_STOPPED = 32'h1 << 8;

  function automatic logic [31:0] ring_cause(logic [31:0] value);
    return (value >> 9) & 32'h7;
  endfunction

  localparam int unsigned RING_CAUSE_READ = 1;
  localparam int unsigned RING_CAUSE_WRITE = 2;
  localparam int unsigned RING_CAUSE_NOT_OWNED = 3;

  // Descriptor control word, bytes 8 to 11
  localparam int unsigned DESC_BYTES = 16;
  localparam int unsigned DESC_CTRL_OFFSET = 8;

  function automatic logic [31:0] desc_len(logic [31:0] value);
    return value & 32'h7FF;
  endfunction

  function automatic logic [31:0] desc_seq(logic [31:0] value);
    return (value >> 16) & 32'hFF;
  endfunction

  function automatic logic [31:0] desc_session(logic [31:0] value);
    return (value >> 24) & 32'hF;
  endfunction

  function automatic logic [31:0] desc_status(logic [31:0] value);
    return (value >> 29) & 32'h3;
  endfunction

  localparam logic [31:0] DESC_EXP = 32'h1 << 28;
  localparam logic [31:0] DESC_OWN = 32'h1 << 31;

  localparam int unsigned TXS_ACKED = 0;
  localparam int unsigned TXS_SENT = 1;
  localparam int unsigned TXS_UNCONFIRMED = 2;
  localparam int unsigned TXS_DROPPED = 3;

  // Counters
  localparam logic [15:0] CNT_EXP_TX = 16'h400;
  localparam logic [15:0] CNT_SEQ_TX = 16'h404;
  localparam logic [15:0] CNT_SEQ_RETX = 16'h408;
  localparam logic [15:0] CNT_TOTAL_TX = 16'h40C;
  localparam logic [15:0] CNT_EXP_RX_OK = 16'h410;
  localparam logic [15:0] CNT_SEQ_RX_OK = 16'h414;
  localparam logic [15:0] CNT_SEQ_RX_GAP = 16'h418;
  localparam logic [15:0] CNT_SEQ_RX_REP = 16'h41C;
  localparam logic [15:0] CNT_TOTAL_RX = 16'h420;
  localparam logic [15:0] CNT_PLCW_TX = 16'h424;
  localparam logic [15:0] CNT_PLCW_RX = 16'h428;
  localparam logic [15:0] CNT_BLK_OK = 16'h42C;
  localparam logic [15:0] CNT_BLK_UNCORRECTABLE = 16'h430;
  localparam logic [15:0] CNT_BLK_DROPPED_BUSY = 16'h434;
  localparam logic [15:0] CNT_HDR_BAD = 16'h438;
  localparam logic [15:0] CNT_CRC_ERROR = 16'h43C;
  localparam logic [15:0] CNT_LEN_ERROR = 16'h440;
  localparam logic [15:0] CNT_PARTIAL_DROP = 16'h444;
  localparam logic [15:0] CNT_CTRL_BAD = 16'h448;
  localparam logic [15:0] CNT_NO_BUFFER = 16'h44C;
  localparam logic [15:0] CNT_ADDR_MISMATCH = 16'h450;
  localparam logic [15:0] CNT_SEC = 16'h454;
  localparam logic [15:0] CNT_DED = 16'h458;
  localparam logic [15:0] CNT_TX_ABORT = 16'h45C;
  localparam logic [15:0] CNT_GO_BACK = 16'h460;
  localparam logic [15:0] CNT_TIMEOUT = 16'h464;
  localparam logic [15:0] CNT_MARKER_LOST = 16'h468;
  localparam logic [15:0] CNT_PARITY = 16'h46C;
  localparam logic [15:0] CNT_LOSS_OF_LOCK = 16'h470;
  localparam logic [15:0] CNT_CYCLE_SLIP = 16'h474;
  localparam logic [15:0] CNT_TMR_UPSET = 16'h478;

  localparam int unsigned NUM_COUNTERS = 31;
  localparam int unsigned NUM_SCENARIO_ROWS = 11;

  // Counter index k sits at CNT_EXP_TX + 4 k
  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
      "EXP Tx",
      "SEQ Tx",
      "SEQ Re-Tx",
      "Total Tx",
      "EXP Rx-ok",
      "SEQ Rx-ok",
      "SEQ Rx-Gap",
      "SEQ Rx-Rep",
      "Total Rx",
      "PLCW Tx",
      "PLCW Rx",
      "Blocks ok",
      "Blocks uncorrectable",
      "Blocks dropped busy",
      "Header bad",
      "CRC error",
      "Length error",
      "Partial drop",
      "Control bad",
      "No buffer",
      "Address mismatch",
      "SEC",
      "DED",
      "Tx abort",
      "Go-back",
      "Timeout",
      "Marker lost",
      "Parity",
      "Loss of lock",
      "Cycle slip",
      "TMR upset"
  };

  function automatic logic [15:0] counter_addr(int unsigned index);
    return CNT_EXP_TX + 16'(4 * index);
  endfunction

  // Snapshot
  localparam logic [15:0] SNAP_AGC = 16'h800;
  localparam logic [15:0] SNAP_NCO = 16'h804;
  localparam logic [15:0] SNAP_TIMING = 16'h808;
  localparam logic [15:0] SNAP_TIMING_FREQ = 16'h80C;
  localparam logic [15:0] SNAP_CARRIER_FREQ = 16'h810;

  function automatic logic [31:0] snap_tap(logic [31:0] k);
    return 32'h814 + 4 * k;
  endfunction

  function automatic logic [31:0] snap_sym(logic [31:0] k);
    return 32'h900 + 4 * k;
  endfunction

  // Reset values of the read-write registers
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
  } reg_reset_t;

  function automatic void cfg_resets(bit small_build, ref reg_reset_t entries[$]);
    entries = {};
    entries.push_back('{CFG_ADDR, 32'h0, 32'hFFFF_FFFF});
    entries.push_back('{CFG_MODE, 32'h0, 32'h0000_01FF});
    entries.push_back('{CFG_FWD_FREQ, 32'h0, 32'hFFFF_FFFF});
    entries.push_back('{CFG_FWD_PHY, 32'h19, 32'h0000_0FFF});
    entries.push_back('{CFG_REV_FREQ, 32'h0, 32'hFFFF_FFFF});
    entries.push_back('{CFG_REV_PHY, 32'h19, 32'h0000_0FFF});
    entries.push_back('{CFG_HAIL_FREQ, 32'h0, 32'hFFFF_FFFF});
    entries.push_back('{CFG_HAIL_PHY, small_build ? 32'h04 : 32'h19, 32'h0000_0FFF});
    entries.push_back('{CFG_ARQ, small_build ? 32'h0808 : 32'h0810, 32'h0000_FF7F});
    entries.push_back('{CFG_SENDER_TIMEOUT, 32'd20000, 32'h00FF_FFFF});
    entries.push_back('{CFG_PLCW_TIMER, 32'd2000, 32'h00FF_FFFF});
    entries.push_back('{CFG_RECOVERY, 32'd50000, 32'h00FF_FFFF});
    entries.push_back('{CFG_WATCHDOG, 32'd1000000, 32'h00FF_FFFF});
    entries.push_back('{CFG_SWITCH_DEADLINE, 32'd20000, 32'h00FF_FFFF});
    entries.push_back('{CFG_TURN, 32'h0010_2710, 32'hFFFF_FFFF});
    entries.push_back('{CFG_ADAPT, 32'hC804_3040, 32'hFF0F_FFFF});
    entries.push_back('{CFG_DFE, 32'h00C2_0B50, 32'h00FF_FFFF});
    entries.push_back('{CFG_ACQ0, 32'h2666_1400, 32'hFFFF_FFFF});
    entries.push_back('{CFG_ACQ1, 32'h05DC_0096, 32'hFFFF_FFFF});
    entries.push_back('{CFG_TRK0, 32'h00A8_A386, 32'h00FF_FFFF});
    entries.push_back('{CFG_TRK1, 32'h0400_0238, 32'hFFFF_FFFF});
    entries.push_back('{CFG_RX, 32'h1E28, 32'h0000_1FFF});
    entries.push_back('{CFG_TX0, 32'h0010_05DC, 32'h00FF_FFFF});
    entries.push_back('{CFG_TX1, 32'h0B50, 32'h0000_0FFF});
  endfunction

  function automatic logic [31:0] cfg_reset_value(bit small_build, logic [15:0] addr);
    reg_reset_t entries[$];
    cfg_resets(small_build, entries);
    foreach (entries[i]) if (entries[i].addr == addr) return entries[i].value;
    return '0;
  endfunction

endpackage
