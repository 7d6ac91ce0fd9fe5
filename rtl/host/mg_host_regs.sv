// Register decode, command, status and interrupt

`include "mg_assert.svh"

module mg_host_regs
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // from the register port
    input  logic                                        wr_valid_i,
    input  mg_reg_addr_t                                wr_addr_i,
    input  logic             [              31:0]       wr_data_i,
    input  logic             [              31:0]       wr_mask_i,
    input  logic                                        rd_valid_i,
    input  mg_reg_addr_t                                rd_addr_i,
    output logic                                        rd_data_valid_o,
    output logic             [              31:0]       rd_data_o,
    // configuration
    output logic                                        cfg_wr_o,
    output logic             [     CFG_IDX_W-1:0]       cfg_wr_index_o,
    output logic                                        cfg_rd_o,
    output logic             [     CFG_IDX_W-1:0]       cfg_rd_index_o,
    output logic                                        cfg_rd_live_o,
    input  logic             [              31:0]       cfg_rd_data_i,
    // rings
    output logic             [         RINGS-1:0]       ring_wr_o,
    output mg_ring_offset_t                             ring_wr_offset_o,
    output mg_ring_offset_t                             ring_rd_offset_o,
    input  logic             [         RINGS-1:0][31:0] ring_rd_data_i,
    // counters and snapshot
    output logic                                        cnt_rd_o,
    output logic             [     CNT_IDX_W-1:0]       cnt_rd_index_o,
    input  logic             [              31:0]       cnt_rd_data_i,
    output logic                                        snap_rd_o,
    output logic                                        snap_rd_sym_o,
    output logic             [SNAP_SYM_IDX_W-1:0]       snap_rd_index_o,
    input  logic             [              31:0]       snap_rd_data_i,
    // commands
    output logic                                        connect_o,
    output logic                                        teardown_o,
    output logic                                        clear_counters_o,
    output logic                                        capture_o,
    output logic                                        release_o,
    // status and interrupt sources
    input  mg_session_info_t                            session_i,
    input  logic                                        session_end_i,
    input  mg_end_cause_e                               end_cause_i,
    input  logic             [               3:0]       mac_state_i,
    input  logic             [               2:0]       acq_state_i,
    input  logic                                        trk_lock_i,
    input  logic                                        marker_lock_i,
    input  logic                                        acq_detect_i,
    input  logic                                        tx_leadin_i,
    input  logic                                        buf_ready_i,
    input  logic             [        ESN0_W-1:0]       esn0_i,
    input  mg_seq_t                                     vs_i,
    input  mg_seq_t                                     va_i,
    input  mg_seq_t                                     vr_i,
    input  mg_seq_t                                     nr_i,
    // channel and roll-off are not shown
    /* verilator lint_off UNUSEDSIGNAL */
    input  mg_phy_cfg_t                                 tx_phy_i,
    input  mg_phy_cfg_t                                 rx_phy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [      IRQ_BITS-1:0]       irq_event_i,
    output logic                                        irq_o
);

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_LOCAL,
    AREA_CFG,
    AREA_COUNTER,
    AREA_SNAP
  } mg_area_e;

  // Address areas
  function automatic logic in_range(mg_reg_addr_t addr, mg_reg_addr_t first, mg_reg_addr_t last);
    return addr >= first && addr <= last;
  endfunction

  logic wr_cfg;
  logic wr_ring_area;
  logic rd_cfg_shadow;
  logic rd_cfg_live;
  logic rd_ring_area;
  logic rd_cnt;
  logic rd_snap;
  logic rd_sym;

  assign wr_cfg = in_range(wr_addr_i, REG_CFG_ADDR, REG_CFG_TX1);
  assign wr_ring_area = in_range(wr_addr_i, REG_SEQ_RING, REG_RX_RING + 16'h1F);
  assign rd_cfg_shadow = in_range(rd_addr_i, REG_CFG_ADDR, REG_CFG_TX1);
  assign rd_cfg_live = in_range(rd_addr_i, REG_CFG_ADDR + LIVE_OFFSET, REG_CFG_TX1 + LIVE_OFFSET);
  assign rd_ring_area = in_range(rd_addr_i, REG_SEQ_RING, REG_RX_RING + 16'h1F);
  assign rd_cnt = in_range(rd_addr_i, REG_CNT_FIRST, REG_CNT_TMR_UPSET);
  assign rd_snap = in_range(rd_addr_i, REG_SNAP_AGC, REG_SNAP_TAP + 16'(4 * (SNAP_TAPS - 1)));
  assign rd_sym = in_range(rd_addr_i, REG_SNAP_SYM, REG_SNAP_SYM + 16'(4 * SNAP_SYMS - 4));

  // Configuration
  assign cfg_wr_o = wr_valid_i && wr_cfg;
  assign cfg_wr_index_o = CFG_IDX_W'((wr_addr_i - REG_CFG_ADDR) >> 2);
  assign cfg_rd_o = rd_valid_i && (rd_cfg_shadow || rd_cfg_live);
  assign cfg_rd_live_o = rd_cfg_live;
  assign cfg_rd_index_o = CFG_IDX_W'(((rd_addr_i & ~LIVE_OFFSET) - REG_CFG_ADDR) >> 2);

  // Rings, 32 bytes each
  function automatic logic [1:0] ring_of(mg_reg_addr_t addr);
    if (addr >= REG_RX_RING) begin
      return 2'(RING_RX);
    end else if (addr >= REG_EXP_RING) begin
      return 2'(RING_EXP);
    end
    return 2'(RING_SEQ);
  endfunction

  logic [1:0] wr_ring;
  logic [1:0] rd_ring;

  assign wr_ring = ring_of(wr_addr_i);
  assign rd_ring = ring_of(rd_addr_i);
  assign ring_wr_offset_o = wr_addr_i[RING_OFFSET_W-1:0];
  assign ring_rd_offset_o = rd_addr_i[RING_OFFSET_W-1:0];

  always_comb begin
    ring_wr_o = '0;
    if (wr_valid_i && wr_ring_area) begin
      ring_wr_o[wr_ring] = 1'b1;
    end
  end

  // Counters and snapshot
  assign cnt_rd_o = rd_valid_i && rd_cnt;
  assign cnt_rd_index_o = CNT_IDX_W'((rd_addr_i - REG_CNT_FIRST) >> 2);
  assign snap_rd_o = rd_valid_i && (rd_snap || rd_sym);
  assign snap_rd_sym_o = rd_sym;
  assign snap_rd_index_o = SNAP_SYM_IDX_W'(rd_addr_i >> 2);

  // Commands, one clock each
  logic cmd_write;

  assign cmd_write = wr_valid_i && wr_addr_i == REG_CMD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      connect_o        <= 1'b0;
      teardown_o       <= 1'b0;
      clear_counters_o <= 1'b0;
      capture_o        <= 1'b0;
      release_o        <= 1'b0;
    end else begin
      connect_o <= cmd_write && wr_data_i[CMD_CONNECT_BIT] && wr_mask_i[CMD_CONNECT_BIT];
      teardown_o <= cmd_write && wr_data_i[CMD_TEARDOWN_BIT] && wr_mask_i[CMD_TEARDOWN_BIT];
      clear_counters_o <= cmd_write && wr_data_i[CMD_CLEAR_COUNTERS_BIT]
          && wr_mask_i[CMD_CLEAR_COUNTERS_BIT];
      capture_o <= cmd_write && wr_data_i[CMD_CAPTURE_BIT] && wr_mask_i[CMD_CAPTURE_BIT];
      release_o <= cmd_write && wr_data_i[CMD_RELEASE_BIT] && wr_mask_i[CMD_RELEASE_BIT];
    end
  end

  // Interrupt: an event in the clock of a clearing write keeps its bit
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [IRQ_BITS-1:0] irq_clear;
  logic                irq_q;

  assign irq_clear = (wr_valid_i && wr_addr_i == REG_IRQ_STATUS) ?
      (wr_data_i[IRQ_BITS-1:0] & wr_mask_i[IRQ_BITS-1:0]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event_i;
      if (wr_valid_i && wr_addr_i == REG_IRQ_ENABLE) begin
        irq_enable_q <= (irq_enable_q & ~wr_mask_i[IRQ_BITS-1:0])
            | (wr_data_i[IRQ_BITS-1:0] & wr_mask_i[IRQ_BITS-1:0]);
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Cause of the last session end
  mg_end_cause_e end_cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_cause_q <= END_NONE;
    end else if (session_end_i) begin
      end_cause_q <= end_cause_i;
    end
  end

  // Local registers
  logic [31:0] build_value;
  logic [31:0] status_value;
  logic [31:0] local_value;

  always_comb begin
    build_value = '0;
    build_value[BUILD_SMALL_BIT] = IS_SMALL;
    build_value[BUILD_WINDOW_LSB+:8] = 8'(WINDOW_MAX);
    build_value[BUILD_BUFFERS_LSB+:8] = 8'(NUM_BUFS);
    build_value[BUILD_LANES_LSB+:8] = 8'(LDD_LANES);

    status_value = '0;
    status_value[STATUS_ACTIVE_BIT] = session_i.active;
    status_value[STATUS_COMMITTED_BIT] = session_i.committed;
    status_value[STATUS_HAILING_BIT] = session_i.hailing;
    status_value[STATUS_CALLER_BIT] = session_i.caller;
    status_value[STATUS_SESSION_LSB+:STATUS_SESSION_W] = session_i.session;
    status_value[STATUS_STATE_LSB+:STATUS_STATE_W] = mac_state_i;
    status_value[STATUS_ACQ_LSB+:STATUS_ACQ_W] = acq_state_i;
    status_value[STATUS_TRK_LOCK_BIT] = trk_lock_i;
    status_value[STATUS_MARKER_LOCK_BIT] = marker_lock_i;
    status_value[STATUS_DETECT_BIT] = acq_detect_i;
    status_value[STATUS_LEADIN_BIT] = tx_leadin_i;
    status_value[STATUS_BUF_READY_BIT] = buf_ready_i;
    status_value[STATUS_FULL_DUPLEX_BIT] = session_i.full_duplex;
    status_value[STATUS_TX_TURN_BIT] = session_i.tx_turn;
    status_value[STATUS_CODE_RATE_LSB+:STATUS_CODE_RATE_W] = session_i.tx_code_rate;
    status_value[STATUS_ESN0_LSB+:STATUS_ESN0_W] = esn0_i;

    local_value = '0;
    unique case (rd_addr_i)
      REG_ID:         local_value = ID_VALUE;
      REG_BUILD:      local_value = build_value;
      REG_STATUS:     local_value = status_value;
      REG_IRQ_STATUS: local_value = 32'(irq_status_q);
      REG_IRQ_ENABLE: local_value = 32'(irq_enable_q);
      REG_END_CAUSE:  local_value[END_CAUSE_LSB+:END_CAUSE_W] = end_cause_q;
      REG_ARQ_STATE: begin
        local_value[ARQ_STATE_VS_LSB+:SEQ_W] = vs_i;
        local_value[ARQ_STATE_VA_LSB+:SEQ_W] = va_i;
        local_value[ARQ_STATE_VR_LSB+:SEQ_W] = vr_i;
        local_value[ARQ_STATE_NR_LSB+:SEQ_W] = nr_i;
      end
      REG_PHY_IN_USE: begin
        local_value[PHY_IN_USE_TX_RATE_DIV_LSB+:PHY_IN_USE_TX_RATE_DIV_W] = tx_phy_i.rate_div;
        local_value[PHY_IN_USE_TX_MOD_LSB+:PHY_IN_USE_TX_MOD_W] = tx_phy_i.modulation;
        local_value[PHY_IN_USE_RX_RATE_DIV_LSB+:PHY_IN_USE_RX_RATE_DIV_W] = rx_phy_i.rate_div;
        local_value[PHY_IN_USE_RX_MOD_LSB+:PHY_IN_USE_RX_MOD_W] = rx_phy_i.modulation;
        local_value[PHY_IN_USE_COMMITTED_BIT] = session_i.committed;
      end
      default:        local_value = '0;
    endcase

    if (rd_ring_area) begin
      unique case (rd_ring)
        2'(RING_SEQ): local_value = ring_rd_data_i[RING_SEQ];
        2'(RING_EXP): local_value = ring_rd_data_i[RING_EXP];
        default:      local_value = ring_rd_data_i[RING_RX];
      endcase
    end
  end

  // Read pipeline: every area samples in the request clock, then one select
  logic            rd_stage_q;
  mg_area_e        rd_area_q;
  logic     [31:0] rd_local_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_stage_q      <= 1'b0;
      rd_area_q       <= AREA_NONE;
      rd_local_q      <= '0;
      rd_data_valid_o <= 1'b0;
      rd_data_o       <= '0;
    end else begin
      rd_stage_q <= rd_valid_i;
      if (rd_valid_i) begin
        rd_local_q <= local_value;
        if (rd_cfg_shadow || rd_cfg_live) begin
          rd_area_q <= AREA_CFG;
        end else if (rd_cnt) begin
          rd_area_q <= AREA_COUNTER;
        end else if (rd_snap || rd_sym) begin
          rd_area_q <= AREA_SNAP;
        end else begin
          rd_area_q <= AREA_LOCAL;
        end
      end

      rd_data_valid_o <= rd_stage_q;
      if (rd_stage_q) begin
        unique case (rd_area_q)
          AREA_CFG:     rd_data_o <= cfg_rd_data_i;
          AREA_COUNTER: rd_data_o <= cnt_rd_data_i;
          AREA_SNAP:    rd_data_o <= snap_rd_data_i;
          AREA_LOCAL:   rd_data_o <= rd_local_q;
          default:      rd_data_o <= '0;
        endcase
      end
    end
  end

  `MG_ASSERT_KNOWN(irq_known, irq_event_i, clk_i, rst_ni)

endmodule
