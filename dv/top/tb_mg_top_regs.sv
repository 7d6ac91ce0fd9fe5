// Register package against the C header

module tb_mg_top_regs;
  import mg_top_regs_pkg::*;

  int errors = 0;
  int checked = 0;
  int seen[string];

  // Every header name the package mirrors
  localparam int NUM_NAMES = 160;
  string names[NUM_NAMES] = '{
      "MG_ID", "MG_BUILD", "MG_CMD", "MG_STATUS", "MG_IRQ_STATUS", "MG_IRQ_ENABLE",
      "MG_END_CAUSE", "MG_ARQ_STATE", "MG_PHY_IN_USE", "MG_PHY_IN_USE_TX_RATE_DIV",
      "MG_PHY_IN_USE_TX_MOD", "MG_PHY_IN_USE_RX_RATE_DIV", "MG_PHY_IN_USE_RX_MOD",
      "MG_PHY_IN_USE_COMMITTED", "MG_ID_VALUE", "MG_CMD_CONNECT", "MG_CMD_TEARDOWN",
      "MG_CMD_CLEAR_COUNTERS", "MG_CMD_CAPTURE", "MG_CMD_RELEASE", "MG_STATUS_ACTIVE",
      "MG_STATUS_COMMITTED", "MG_STATUS_HAILING", "MG_STATUS_CALLER", "MG_STATUS_SESSION",
      "MG_STATUS_STATE", "MG_STATUS_ACQ", "MG_STATUS_TRK_LOCK", "MG_STATUS_MARKER_LOCK",
      "MG_STATUS_BUF_READY", "MG_STATUS_FULL_DUPLEX", "MG_STATUS_TX_TURN", "MG_STATUS_DETECT",
      "MG_STATUS_LEADIN",
      "MG_STATUS_CODE_RATE", "MG_STATUS_ESN0", "MG_IRQ_SEQ_DONE", "MG_IRQ_EXP_DONE",
      "MG_IRQ_RX_DONE", "MG_IRQ_SESSION_UP", "MG_IRQ_SESSION_END", "MG_IRQ_DMA_ERROR",
      "MG_IRQ_LIVE_PARITY", "MG_IRQ_SHADOW_PARITY", "MG_IRQ_DOUBLE_ERROR", "MG_IRQ_RX_WAITING",
      "MG_IRQ_TMR_UPSET",
      "MG_END_NONE", "MG_END_HOST", "MG_END_RETX_LIMIT", "MG_END_WATCHDOG",
      "MG_END_REFETCH_ERROR", "MG_END_PEER", "MG_END_NEW_SESSION", "MG_CFG_ADDR",
      "MG_CFG_MODE", "MG_CFG_FWD_FREQ", "MG_CFG_FWD_PHY", "MG_CFG_REV_FREQ", "MG_CFG_REV_PHY",
      "MG_CFG_HAIL_FREQ", "MG_CFG_HAIL_PHY", "MG_CFG_ARQ", "MG_CFG_SENDER_TIMEOUT",
      "MG_CFG_PLCW_TIMER", "MG_CFG_RECOVERY", "MG_CFG_WATCHDOG", "MG_CFG_SWITCH_DEADLINE",
      "MG_CFG_TURN", "MG_CFG_ADAPT", "MG_CFG_DFE", "MG_CFG_ACQ0", "MG_CFG_ACQ1", "MG_CFG_TRK0",
      "MG_CFG_TRK1", "MG_CFG_RX", "MG_CFG_TX0", "MG_CFG_TX1", "MG_LIVE", "MG_MODE_ENABLE",
      "MG_MODE_CALLER", "MG_MODE_AUTO_REHAIL", "MG_MODE_FULL_DUPLEX", "MG_MODE_PIN_PARAMS",
      "MG_MODE_PIN_CODE_RATE", "MG_MODE_PINNED_RATE", "MG_MODE_SCRUB", "MG_PHY", "MG_MOD_BPSK",
      "MG_MOD_QPSK", "MG_MOD_DBPSK", "MG_MOD_DQPSK", "MG_RATE_UNCODED", "MG_RATE_1_2",
      "MG_RATE_2_3", "MG_RATE_4_5", "MG_SEQ_RING", "MG_EXP_RING", "MG_RX_RING",
      "MG_RING_BASE_LO", "MG_RING_BASE_HI", "MG_RING_SIZE", "MG_RING_HEAD", "MG_RING_TAIL",
      "MG_RING_CTRL", "MG_RING_ENABLE", "MG_RING_STOPPED", "MG_RING_CAUSE", "MG_DESC_LEN",
      "MG_DESC_SEQ", "MG_DESC_SESSION", "MG_DESC_EXP", "MG_DESC_STATUS", "MG_DESC_OWN",
      "MG_TXS_ACKED", "MG_TXS_SENT", "MG_TXS_UNCONFIRMED", "MG_TXS_DROPPED", "MG_CNT_EXP_TX",
      "MG_CNT_SEQ_TX", "MG_CNT_SEQ_RETX", "MG_CNT_TOTAL_TX", "MG_CNT_EXP_RX_OK",
      "MG_CNT_SEQ_RX_OK", "MG_CNT_SEQ_RX_GAP", "MG_CNT_SEQ_RX_REP", "MG_CNT_TOTAL_RX",
      "MG_CNT_PLCW_TX", "MG_CNT_PLCW_RX", "MG_CNT_BLK_OK", "MG_CNT_BLK_UNCORRECTABLE",
      "MG_CNT_BLK_DROPPED_BUSY", "MG_CNT_HDR_BAD", "MG_CNT_CRC_ERROR", "MG_CNT_LEN_ERROR",
      "MG_CNT_PARTIAL_DROP", "MG_CNT_CTRL_BAD", "MG_CNT_NO_BUFFER", "MG_CNT_ADDR_MISMATCH",
      "MG_CNT_SEC", "MG_CNT_DED", "MG_CNT_TX_ABORT", "MG_CNT_GO_BACK", "MG_CNT_TIMEOUT",
      "MG_CNT_MARKER_LOST", "MG_CNT_PARITY", "MG_CNT_LOSS_OF_LOCK", "MG_CNT_CYCLE_SLIP", "MG_CNT_TMR_UPSET", "MG_SNAP_AGC", "MG_SNAP_NCO", "MG_SNAP_TIMING",
      "MG_SNAP_TIMING_FREQ", "MG_SNAP_CARRIER_FREQ", "MG_SNAP_TAP", "MG_SNAP_SYM",
      "sizeof(struct_mg_desc)", "offsetof(mg_desc.addr)", "offsetof(mg_desc.ctrl)",
      "offsetof(mg_desc.reserved)"
  };

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Value of one header name in the package, for up to three arguments
  function automatic bit mirror(string name, logic [31:0] a[3], output logic [63:0] value);
    value = 'x;
    case (name)
      "MG_ID": value = ID;
      "MG_BUILD": value = BUILD;
      "MG_CMD": value = CMD;
      "MG_STATUS": value = STATUS;
      "MG_IRQ_STATUS": value = IRQ_STATUS;
      "MG_IRQ_ENABLE": value = IRQ_ENABLE;
      "MG_END_CAUSE": value = END_CAUSE;
      "MG_ARQ_STATE": value = ARQ_STATE;
      "MG_PHY_IN_USE": value = PHY_IN_USE;
      "MG_PHY_IN_USE_TX_RATE_DIV": value = phy_in_use_tx_rate_div(a[0]);
      "MG_PHY_IN_USE_TX_MOD": value = phy_in_use_tx_mod(a[0]);
      "MG_PHY_IN_USE_RX_RATE_DIV": value = phy_in_use_rx_rate_div(a[0]);
      "MG_PHY_IN_USE_RX_MOD": value = phy_in_use_rx_mod(a[0]);
      "MG_PHY_IN_USE_COMMITTED": value = PHY_IN_USE_COMMITTED;
      "MG_ID_VALUE": value = ID_VALUE;
      "MG_CMD_CONNECT": value = CMD_CONNECT;
      "MG_CMD_TEARDOWN": value = CMD_TEARDOWN;
      "MG_CMD_CLEAR_COUNTERS": value = CMD_CLEAR_COUNTERS;
      "MG_CMD_CAPTURE": value = CMD_CAPTURE;
      "MG_CMD_RELEASE": value = CMD_RELEASE;
      "MG_STATUS_ACTIVE": value = STATUS_ACTIVE;
      "MG_STATUS_COMMITTED": value = STATUS_COMMITTED;
      "MG_STATUS_HAILING": value = STATUS_HAILING;
      "MG_STATUS_CALLER": value = STATUS_CALLER;
      "MG_STATUS_SESSION": value = status_session(a[0]);
      "MG_STATUS_STATE": value = status_state(a[0]);
      "MG_STATUS_ACQ": value = status_acq(a[0]);
      "MG_STATUS_TRK_LOCK": value = STATUS_TRK_LOCK;
      "MG_STATUS_MARKER_LOCK": value = STATUS_MARKER_LOCK;
      "MG_STATUS_BUF_READY": value = STATUS_BUF_READY;
      "MG_STATUS_FULL_DUPLEX": value = STATUS_FULL_DUPLEX;
      "MG_STATUS_TX_TURN": value = STATUS_TX_TURN;
      "MG_STATUS_DETECT": value = STATUS_DETECT;
      "MG_STATUS_LEADIN": value = STATUS_LEADIN;
      "MG_STATUS_CODE_RATE": value = status_code_rate(a[0]);
      "MG_STATUS_ESN0": value = status_esn0(a[0]);
      "MG_IRQ_SEQ_DONE": value = IRQ_SEQ_DONE;
      "MG_IRQ_EXP_DONE": value = IRQ_EXP_DONE;
      "MG_IRQ_RX_DONE": value = IRQ_RX_DONE;
      "MG_IRQ_SESSION_UP": value = IRQ_SESSION_UP;
      "MG_IRQ_SESSION_END": value = IRQ_SESSION_END;
      "MG_IRQ_DMA_ERROR": value = IRQ_DMA_ERROR;
      "MG_IRQ_LIVE_PARITY": value = IRQ_LIVE_PARITY;
      "MG_IRQ_SHADOW_PARITY": value = IRQ_SHADOW_PARITY;
      "MG_IRQ_DOUBLE_ERROR": value = IRQ_DOUBLE_ERROR;
      "MG_IRQ_RX_WAITING": value = IRQ_RX_WAITING;
      "MG_IRQ_TMR_UPSET": value = IRQ_TMR_UPSET;
      "MG_END_NONE": value = END_NONE;
      "MG_END_HOST": value = END_HOST;
      "MG_END_RETX_LIMIT": value = END_RETX_LIMIT;
      "MG_END_WATCHDOG": value = END_WATCHDOG;
      "MG_END_REFETCH_ERROR": value = END_REFETCH_ERROR;
      "MG_END_PEER": value = END_PEER;
      "MG_END_NEW_SESSION": value = END_NEW_SESSION;
      "MG_CFG_ADDR": value = CFG_ADDR;
      "MG_CFG_MODE": value = CFG_MODE;
      "MG_CFG_FWD_FREQ": value = CFG_FWD_FREQ;
      "MG_CFG_FWD_PHY": value = CFG_FWD_PHY;
      "MG_CFG_REV_FREQ": value = CFG_REV_FREQ;
      "MG_CFG_REV_PHY": value = CFG_REV_PHY;
      "MG_CFG_HAIL_FREQ": value = CFG_HAIL_FREQ;
      "MG_CFG_HAIL_PHY": value = CFG_HAIL_PHY;
      "MG_CFG_ARQ": value = CFG_ARQ;
      "MG_CFG_SENDER_TIMEOUT": value = CFG_SENDER_TIMEOUT;
      "MG_CFG_PLCW_TIMER": value = CFG_PLCW_TIMER;
      "MG_CFG_RECOVERY": value = CFG_RECOVERY;
      "MG_CFG_WATCHDOG": value = CFG_WATCHDOG;
      "MG_CFG_SWITCH_DEADLINE": value = CFG_SWITCH_DEADLINE;
      "MG_CFG_TURN": value = CFG_TURN;
      "MG_CFG_ADAPT": value = CFG_ADAPT;
      "MG_CFG_DFE": value = CFG_DFE;
      "MG_CFG_ACQ0": value = CFG_ACQ0;
      "MG_CFG_ACQ1": value = CFG_ACQ1;
      "MG_CFG_TRK0": value = CFG_TRK0;
      "MG_CFG_TRK1": value = CFG_TRK1;
      "MG_CFG_RX": value = CFG_RX;
      "MG_CFG_TX0": value = CFG_TX0;
      "MG_CFG_TX1": value = CFG_TX1;
      "MG_LIVE": value = live(a[0]);
      "MG_MODE_ENABLE": value = MODE_ENABLE;
      "MG_MODE_CALLER": value = MODE_CALLER;
      "MG_MODE_AUTO_REHAIL": value = MODE_AUTO_REHAIL;
      "MG_MODE_FULL_DUPLEX": value = MODE_FULL_DUPLEX;
      "MG_MODE_PIN_PARAMS": value = MODE_PIN_PARAMS;
      "MG_MODE_PIN_CODE_RATE": value = MODE_PIN_CODE_RATE;
      "MG_MODE_PINNED_RATE": value = mode_pinned_rate(a[0]);
      "MG_MODE_SCRUB": value = MODE_SCRUB;
      "MG_PHY": value = phy(a[0], a[1], a[2]);
      "MG_MOD_BPSK": value = MOD_BPSK;
      "MG_MOD_QPSK": value = MOD_QPSK;
      "MG_MOD_DBPSK": value = MOD_DBPSK;
      "MG_MOD_DQPSK": value = MOD_DQPSK;
      "MG_RATE_UNCODED": value = RATE_UNCODED;
      "MG_RATE_1_2": value = RATE_1_2;
      "MG_RATE_2_3": value = RATE_2_3;
      "MG_RATE_4_5": value = RATE_4_5;
      "MG_SEQ_RING": value = SEQ_RING;
      "MG_EXP_RING": value = EXP_RING;
      "MG_RX_RING": value = RX_RING;
      "MG_RING_BASE_LO": value = RING_BASE_LO;
      "MG_RING_BASE_HI": value = RING_BASE_HI;
      "MG_RING_SIZE": value = RING_SIZE;
      "MG_RING_HEAD": value = RING_HEAD;
      "MG_RING_TAIL": value = RING_TAIL;
      "MG_RING_CTRL": value = RING_CTRL;
      "MG_RING_ENABLE": value = RING_ENABLE;
      "MG_RING_STOPPED": value = RING_STOPPED;
      "MG_RING_CAUSE": value = ring_cause(a[0]);
      "MG_DESC_LEN": value = desc_len(a[0]);
      "MG_DESC_SEQ": value = desc_seq(a[0]);
      "MG_DESC_SESSION": value = desc_session(a[0]);
      "MG_DESC_EXP": value = DESC_EXP;
      "MG_DESC_STATUS": value = desc_status(a[0]);
      "MG_DESC_OWN": value = DESC_OWN;
      "MG_TXS_ACKED": value = TXS_ACKED;
      "MG_TXS_SENT": value = TXS_SENT;
      "MG_TXS_UNCONFIRMED": value = TXS_UNCONFIRMED;
      "MG_TXS_DROPPED": value = TXS_DROPPED;
      "MG_CNT_EXP_TX": value = CNT_EXP_TX;
      "MG_CNT_SEQ_TX": value = CNT_SEQ_TX;
      "MG_CNT_SEQ_RETX": value = CNT_SEQ_RETX;
      "MG_CNT_TOTAL_TX": value = CNT_TOTAL_TX;
      "MG_CNT_EXP_RX_OK": value = CNT_EXP_RX_OK;
      "MG_CNT_SEQ_RX_OK": value = CNT_SEQ_RX_OK;
      "MG_CNT_SEQ_RX_GAP": value = CNT_SEQ_RX_GAP;
      "MG_CNT_SEQ_RX_REP": value = CNT_SEQ_RX_REP;
      "MG_CNT_TOTAL_RX": value = CNT_TOTAL_RX;
      "MG_CNT_PLCW_TX": value = CNT_PLCW_TX;
      "MG_CNT_PLCW_RX": value = CNT_PLCW_RX;
      "MG_CNT_BLK_OK": value = CNT_BLK_OK;
      "MG_CNT_BLK_UNCORRECTABLE": value = CNT_BLK_UNCORRECTABLE;
      "MG_CNT_BLK_DROPPED_BUSY": value = CNT_BLK_DROPPED_BUSY;
      "MG_CNT_HDR_BAD": value = CNT_HDR_BAD;
      "MG_CNT_CRC_ERROR": value = CNT_CRC_ERROR;
      "MG_CNT_LEN_ERROR": value = CNT_LEN_ERROR;
      "MG_CNT_PARTIAL_DROP": value = CNT_PARTIAL_DROP;
      "MG_CNT_CTRL_BAD": value = CNT_CTRL_BAD;
      "MG_CNT_NO_BUFFER": value = CNT_NO_BUFFER;
      "MG_CNT_ADDR_MISMATCH": value = CNT_ADDR_MISMATCH;
      "MG_CNT_SEC": value = CNT_SEC;
      "MG_CNT_DED": value = CNT_DED;
      "MG_CNT_TX_ABORT": value = CNT_TX_ABORT;
      "MG_CNT_GO_BACK": value = CNT_GO_BACK;
      "MG_CNT_TIMEOUT": value = CNT_TIMEOUT;
      "MG_CNT_MARKER_LOST": value = CNT_MARKER_LOST;
      "MG_CNT_PARITY": value = CNT_PARITY;
      "MG_CNT_LOSS_OF_LOCK": value = CNT_LOSS_OF_LOCK;
      "MG_CNT_CYCLE_SLIP": value = CNT_CYCLE_SLIP;
      "MG_CNT_TMR_UPSET": value = CNT_TMR_UPSET;
      "MG_SNAP_AGC": value = SNAP_AGC;
      "MG_SNAP_NCO": value = SNAP_NCO;
      "MG_SNAP_TIMING": value = SNAP_TIMING;
      "MG_SNAP_TIMING_FREQ": value = SNAP_TIMING_FREQ;
      "MG_SNAP_CARRIER_FREQ": value = SNAP_CARRIER_FREQ;
      "MG_SNAP_TAP": value = snap_tap(a[0]);
      "MG_SNAP_SYM": value = snap_sym(a[0]);
      "sizeof(struct_mg_desc)": value = DESC_BYTES;
      "offsetof(mg_desc.addr)": value = 0;
      "offsetof(mg_desc.ctrl)": value = DESC_CTRL_OFFSET;
      "offsetof(mg_desc.reserved)": value = DESC_CTRL_OFFSET + 4;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Split "A,B,C" into up to three hexadecimal arguments
  function automatic void parse_args(string text, output logic [31:0] a[3]);
    int field = 0;
    int start = 0;
    a = '{default: '0};
    if (text == "-") return;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        a[field] = text.substr(start, i - 1).atohex();
        field++;
        start = i + 1;
      end
    end
  endfunction

  initial begin
    string path;
    int handle;
    string name;
    string args;
    longint unsigned header_value;
    logic [31:0] a[3];
    logic [63:0] value;

    if (!$value$plusargs("regs=%s", path)) $fatal(1, "no +regs=FILE given");
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    $display("reading %s", path);

    // Compare every value the compiler printed
    while ($fscanf(handle, "%s %s %d\n", name, args, header_value) == 3) begin
      checked++;
      seen[name] = 1;
      parse_args(args, a);
      if (!mirror(name, a, value)) begin
        fail($sformatf("%s is in the header but not in the package", name));
      end else if (value != 64'(header_value)) begin
        fail($sformatf("%s(%s): header 0x%0h, package 0x%0h", name, args, header_value, value));
      end
    end
    $fclose(handle);

    // Every package name must still be in the header
    foreach (names[i]) begin
      if (!seen.exists(names[i])) fail($sformatf("%s is in the package but not in the header", names[i]));
    end

    // Counter names follow the map, four bytes apart
    if (CNT_TMR_UPSET != counter_addr(NUM_COUNTERS - 1) || CNT_PLCW_RX != counter_addr(NUM_SCENARIO_ROWS - 1)) begin
      fail("counter table out of step with the map");
    end

    $display("%0d values compared, %0d names", checked, seen.size());
    if (checked < NUM_NAMES) fail($sformatf("only %0d values read", checked));
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
