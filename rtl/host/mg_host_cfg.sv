// Configuration registers with shadow and live copies

`include "mg_assert.svh"

module mg_host_cfg
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // host writes and reads
    input  logic                        wr_valid_i,
    input  logic        [CFG_IDX_W-1:0] wr_index_i,
    input  logic        [         31:0] wr_data_i,
    input  logic        [         31:0] wr_mask_i,
    input  logic                        rd_valid_i,
    input  logic        [CFG_IDX_W-1:0] rd_index_i,
    input  logic                        rd_live_i,
    output logic        [         31:0] rd_data_o,
    // apply points
    input  logic                        frame_boundary_i,
    input  logic                        frame_active_i,
    input  logic                        session_start_i,
    input  logic                        session_active_i,
    // parity events
    output logic                        live_parity_o,
    output logic                        shadow_parity_o,
    output logic        [          5:0] parity_errors_o,
    // live configuration
    output mg_dfe_cfg_t                 dfe_cfg_o,
    output mg_acq_cfg_t                 acq_cfg_o,
    output mg_trk_cfg_t                 trk_cfg_o,
    output mg_dmp_cfg_t                 dmp_cfg_o,
    output mg_ldd_cfg_t                 ldd_cfg_o,
    output mg_tx_cfg_t                  tx_cfg_o,
    output mg_arq_cfg_t                 arq_cfg_o,
    output mg_mac_cfg_t                 mac_cfg_o,
    output logic                        scrub_enable_o
);

  logic                      apply;
  logic [CFG_REGS-1:0][31:0] shadow;
  logic [CFG_REGS-1:0][31:0] live;
  logic [CFG_REGS-1:0]       live_error_new;
  logic [CFG_REGS-1:0]       shadow_error_new;

  // Apply at a frame boundary, at session start, and in any clock without a
  // transmit frame in progress or without a session
  assign apply = frame_boundary_i || !frame_active_i || session_start_i || !session_active_i;

  for (genvar i = 0; i < CFG_REGS; i++) begin : g_reg
    logic [31:0] shadow_q;
    logic        shadow_par_q;
    logic [31:0] live_q;
    logic        live_par_q;
    logic        pending_q;
    logic        shadow_err_q;
    logic        live_err_q;
    logic        write;
    logic [31:0] write_value;
    logic        shadow_bad;
    logic        live_bad;
    logic        copy;

    assign write = wr_valid_i && wr_index_i == CFG_IDX_W'(i);
    assign write_value = ((shadow_q & ~wr_mask_i) | (wr_data_i & wr_mask_i)) & CFG_MASK[i];
    assign shadow_bad = ^{shadow_q, shadow_par_q};
    assign live_bad = ^{live_q, live_par_q};

    // Copy a good shadow when due, or at once to repair a live copy with nothing pending
    assign copy = !shadow_bad && ((apply && pending_q) || (live_bad && !pending_q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q     <= CFG_RESET[i];
        shadow_par_q <= ^CFG_RESET[i];
        live_q       <= CFG_RESET[i];
        live_par_q   <= ^CFG_RESET[i];
        pending_q    <= 1'b0;
        shadow_err_q <= 1'b0;
        live_err_q   <= 1'b0;
      end else begin
        if (write) begin
          shadow_q     <= write_value;
          shadow_par_q <= ^write_value;
        end

        if (copy) begin
          live_q     <= shadow_q;
          live_par_q <= shadow_par_q;
        end

        // A write in the clock of an apply stays pending for the next one
        if (write) begin
          pending_q <= 1'b1;
        end else if (copy) begin
          pending_q <= 1'b0;
        end

        shadow_err_q <= shadow_bad && !write;
        live_err_q   <= live_bad && !copy;
      end
    end

    assign shadow[i] = shadow_q;
    assign live[i] = live_q;
    assign shadow_error_new[i] = shadow_bad && !shadow_err_q;
    assign live_error_new[i] = live_bad && !live_err_q;
  end

  // Events and their count for the parity counter
  logic       live_parity_q;
  logic       shadow_parity_q;
  logic [5:0] parity_errors_q;

  function automatic logic [5:0] popcount(logic [2*CFG_REGS-1:0] bits);
    logic [5:0] count;
    count = '0;
    for (int unsigned k = 0; k < 2 * CFG_REGS; k++) begin
      count = count + 6'(bits[k]);
    end
    return count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_parity_q   <= 1'b0;
      shadow_parity_q <= 1'b0;
      parity_errors_q <= '0;
    end else begin
      live_parity_q   <= |live_error_new;
      shadow_parity_q <= |shadow_error_new;
      parity_errors_q <= popcount({live_error_new, shadow_error_new});
    end
  end

  assign live_parity_o   = live_parity_q;
  assign shadow_parity_o = shadow_parity_q;
  assign parity_errors_o = parity_errors_q;

  // Register read, sampled in the request clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_o <= '0;
    end else if (rd_valid_i) begin
      if (rd_index_i < CFG_IDX_W'(CFG_REGS)) begin
        rd_data_o <= rd_live_i ? live[rd_index_i] : shadow[rd_index_i];
      end else begin
        rd_data_o <= '0;
      end
    end
  end

  // Live copies as the configuration of each unit
  logic [31:0] cfg_addr;
  logic [31:0] cfg_mode;
  logic [15:0] turn_units;

  assign cfg_addr   = live[cfg_index(REG_CFG_ADDR)];
  assign cfg_mode   = live[cfg_index(REG_CFG_MODE)];
  assign turn_units = live[cfg_index(REG_CFG_TURN)][15:0];

  function automatic mg_phy_cfg_t phy_cfg(logic [31:0] freq, logic [11:0] phy);
    mg_phy_cfg_t cfg;
    cfg.chan_freq = freq;
    cfg.rate_div = phy[PHY_RATE_DIV_LSB+:PHY_RATE_DIV_W];
    cfg.modulation = mg_mod_e'(phy[PHY_MODULATION_LSB+:PHY_MODULATION_W]);
    cfg.rolloff = mg_rolloff_e'(phy[PHY_ROLLOFF_LSB+:PHY_ROLLOFF_W]);
    return cfg;
  endfunction

  always_comb begin
    dfe_cfg_o.agc_target = live[cfg_index(REG_CFG_DFE)][15:0];
    dfe_cfg_o.agc_step = live[cfg_index(REG_CFG_DFE)][19:16];
    dfe_cfg_o.dc_shift = live[cfg_index(REG_CFG_DFE)][23:20];

    acq_cfg_o.detect_ratio = live[cfg_index(REG_CFG_ACQ0)][15:0];
    acq_cfg_o.fll_gain = live[cfg_index(REG_CFG_ACQ0)][31:16];
    acq_cfg_o.settle_symbols = live[cfg_index(REG_CFG_ACQ1)][15:0];
    acq_cfg_o.leadin_symbols = live[cfg_index(REG_CFG_ACQ1)][31:16];

    trk_cfg_o.timing_kp = live[cfg_index(REG_CFG_TRK0)][3:0];
    trk_cfg_o.timing_ki = live[cfg_index(REG_CFG_TRK0)][7:4];
    trk_cfg_o.carrier_kp = live[cfg_index(REG_CFG_TRK0)][11:8];
    trk_cfg_o.carrier_ki = live[cfg_index(REG_CFG_TRK0)][15:12];
    trk_cfg_o.cma_step = live[cfg_index(REG_CFG_TRK0)][19:16];
    trk_cfg_o.lms_step = live[cfg_index(REG_CFG_TRK0)][23:20];
    trk_cfg_o.lock_threshold = live[cfg_index(REG_CFG_TRK1)][15:0];
    trk_cfg_o.lock_symbols = live[cfg_index(REG_CFG_TRK1)][31:16];

    // Take the marker threshold in steps of 4
    dmp_cfg_o.marker_threshold = {live[cfg_index(REG_CFG_RX)][3:0], 2'b00};
    dmp_cfg_o.flywheel_misses = live[cfg_index(REG_CFG_RX)][7:4];
    ldd_cfg_o.max_iter = live[cfg_index(REG_CFG_RX)][12:8];

    tx_cfg_o.leadin_symbols = live[cfg_index(REG_CFG_TX0)][15:0];
    tx_cfg_o.ramp_symbols = live[cfg_index(REG_CFG_TX0)][23:16];
    tx_cfg_o.tx_gain = live[cfg_index(REG_CFG_TX1)][11:0];

    arq_cfg_o.window = live[cfg_index(REG_CFG_ARQ)][WINDOW_W-1:0];
    arq_cfg_o.retx_limit = live[cfg_index(REG_CFG_ARQ)][15:8];
    arq_cfg_o.sender_timeout_us = live[cfg_index(REG_CFG_SENDER_TIMEOUT)][23:0];
    arq_cfg_o.plcw_timer_us = live[cfg_index(REG_CFG_PLCW_TIMER)][23:0];

    mac_cfg_o.enable = cfg_mode[MODE_ENABLE_BIT];
    mac_cfg_o.caller = cfg_mode[MODE_CALLER_BIT];
    mac_cfg_o.auto_rehail = cfg_mode[MODE_AUTO_REHAIL_BIT];
    mac_cfg_o.pin_params = cfg_mode[MODE_PIN_PARAMS_BIT];
    mac_cfg_o.pin_code_rate = cfg_mode[MODE_PIN_CODE_RATE_BIT];
    mac_cfg_o.pinned_code_rate = mg_rate_e'(cfg_mode[MODE_PINNED_RATE_LSB+:MODE_PINNED_RATE_W]);
    mac_cfg_o.full_duplex = cfg_mode[MODE_FULL_DUPLEX_BIT];
    mac_cfg_o.local_addr = cfg_addr[15:0];
    mac_cfg_o.peer_addr = cfg_addr[31:16];
    mac_cfg_o.proposal_fwd =
        phy_cfg(live[cfg_index(REG_CFG_FWD_FREQ)], live[cfg_index(REG_CFG_FWD_PHY)][11:0]);
    mac_cfg_o.proposal_rev =
        phy_cfg(live[cfg_index(REG_CFG_REV_FREQ)], live[cfg_index(REG_CFG_REV_PHY)][11:0]);
    mac_cfg_o.hail_phy =
        phy_cfg(live[cfg_index(REG_CFG_HAIL_FREQ)], live[cfg_index(REG_CFG_HAIL_PHY)][11:0]);
    mac_cfg_o.recovery_us = live[cfg_index(REG_CFG_RECOVERY)][23:0];
    mac_cfg_o.watchdog_us = live[cfg_index(REG_CFG_WATCHDOG)][23:0];
    mac_cfg_o.switch_deadline_us = live[cfg_index(REG_CFG_SWITCH_DEADLINE)][23:0];
    mac_cfg_o.burst_blocks = live[cfg_index(REG_CFG_TURN)][31:16];
    mac_cfg_o.turn_timeout_us = (24'(turn_units) << 3) + (24'(turn_units) << 1);
    mac_cfg_o.adapt_up_esn0 = live[cfg_index(REG_CFG_ADAPT)][7:0];
    mac_cfg_o.adapt_down_esn0 = live[cfg_index(REG_CFG_ADAPT)][15:8];
    mac_cfg_o.adapt_hold_blocks = live[cfg_index(REG_CFG_ADAPT)][19:16];
    mac_cfg_o.reneg_hold_ms = live[cfg_index(REG_CFG_ADAPT)][31:24];
  end

  assign scrub_enable_o = cfg_mode[MODE_SCRUB_BIT];

  logic unused_live;
  assign unused_live = ^{live[cfg_index(
      REG_CFG_ARQ
  )][31:16], live[cfg_index(
      REG_CFG_ARQ
  )][7], live[cfg_index(
      REG_CFG_SENDER_TIMEOUT
  )][31:24], live[cfg_index(
      REG_CFG_PLCW_TIMER
  )][31:24], live[cfg_index(
      REG_CFG_RECOVERY
  )][31:24], live[cfg_index(
      REG_CFG_WATCHDOG
  )][31:24], live[cfg_index(
      REG_CFG_SWITCH_DEADLINE
  )][31:24], live[cfg_index(
      REG_CFG_ADAPT
  )][23:20], live[cfg_index(
      REG_CFG_DFE
  )][31:24], live[cfg_index(
      REG_CFG_TRK0
  )][31:24], live[cfg_index(
      REG_CFG_RX
  )][31:13], live[cfg_index(
      REG_CFG_TX0
  )][31:24], live[cfg_index(
      REG_CFG_TX1
  )][31:12], live[cfg_index(
      REG_CFG_FWD_PHY
  )][31:12], live[cfg_index(
      REG_CFG_REV_PHY
  )][31:12], live[cfg_index(
      REG_CFG_HAIL_PHY
  )][31:12], cfg_mode[31:9]};

  // Index range
  `MG_ASSERT(index_legal, !wr_valid_i || wr_index_i < CFG_IDX_W'(CFG_REGS), clk_i, rst_ni)

endmodule
