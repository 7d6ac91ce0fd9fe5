// Transmitter

`include "mg_assert.svh"

module mg_tx
  import mg_pkg::*;
  import mg_tx_tables_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  mg_phy_cfg_t tx_phy_i,
    input  mg_tx_cfg_t  cfg_i,
    input  logic        tx_enable_i,
    input  logic        restart_i,
    input  logic        drop_i,
    input  logic        blk_valid_i,
    output logic        blk_ready_o,
    input  mg_tx_beat_t blk_i,
    output logic        dac_valid_o,
    output mg_conv_t    dac_o,
    output logic        tx_on_o,
    output logic        leadin_o,
    output mg_tx_evt_t  evt_o
);

  localparam int unsigned SUM_W = 18;
  localparam int unsigned FRAC_W = 10;
  localparam int unsigned SLOT_W = $clog2(CLKS_PER_SAMPLE);
  localparam int unsigned DIV_STEPS = NCO_W;

  typedef enum logic [2:0] {
    T_OFF,
    T_START,
    T_ARM,
    T_RUN,
    T_DOWN
  } state_e;

  // Sample slots
  logic [SLOT_W-1:0] slot_count_q;
  logic slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
    end else begin
      slot_count_q <= (slot_count_q == SLOT_W'(CLKS_PER_SAMPLE - 1)) ? '0 : slot_count_q + 1'b1;
    end
  end

  assign slot = slot_count_q == '0;

  // Symbol-phase increment of the requested rate divisor
  logic [RATE_DIV_W-1:0] rate_div;
  logic [NCO_W-1:0] step_lookup;

  always_comb begin
    rate_div = tx_phy_i.rate_div;
    if (rate_div == '0) begin
      rate_div = RATE_DIV_W'(1);
    end else if (rate_div > RATE_DIV_W'(RATE_DIV_MAX)) begin
      rate_div = RATE_DIV_W'(RATE_DIV_MAX);
    end
  end

  if (IS_SMALL) begin : g_step_small
    assign step_lookup = STEP_SMALL[rate_div[5:0]];
  end else begin : g_step_large
    assign step_lookup = STEP_LARGE[rate_div];
  end

  state_e state_q;
  mg_mod_e modulation_q;
  mg_rolloff_e rolloff_q;
  logic [NCO_W-1:0] freq_q;
  logic [NCO_W-1:0] step_q;
  logic [7:0] ramp_symbols_q;
  logic no_ramp_q;
  logic [NCO_W-1:0] delta_q;
  logic [NCO_W-1:0] dividend_q;
  logic [7:0] remainder_q;
  logic [NCO_W-1:0] quotient_q;
  logic [5:0] div_count_q;
  logic div_busy_q;
  logic latch;
  logic apply;
  logic arm_fire;
  logic ramp_done;
  logic ramp_down;
  logic sym_valid;
  logic take;
  logic [8:0] trial;

  assign arm_fire = state_q == T_ARM && slot && sym_valid && tx_enable_i && !restart_i;
  assign latch = (state_q == T_OFF && tx_enable_i) ||
      ((state_q == T_START || state_q == T_ARM) && restart_i && tx_enable_i) || apply;

  // Divide STEP by the ramp length, one quotient bit per clock
  assign trial = {remainder_q, dividend_q[NCO_W-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulation_q <= MOD_BPSK;
      rolloff_q <= ROLLOFF_025;
      freq_q <= '0;
      step_q <= '0;
      ramp_symbols_q <= '0;
      no_ramp_q <= 1'b0;
      delta_q <= '0;
      dividend_q <= '0;
      remainder_q <= '0;
      quotient_q <= '0;
      div_count_q <= '0;
      div_busy_q <= 1'b0;
    end else if (latch) begin
      modulation_q <= tx_phy_i.modulation;
      rolloff_q <= tx_phy_i.rolloff;
      freq_q <= tx_phy_i.chan_freq;
      step_q <= step_lookup;
      ramp_symbols_q <= cfg_i.ramp_symbols;
      div_busy_q <= 1'b1;
      div_count_q <= '0;
      remainder_q <= '0;
    end else if (div_busy_q) begin
      if (div_count_q == '0) begin
        dividend_q  <= step_q;
        no_ramp_q   <= ramp_symbols_q == '0;
        div_count_q <= 6'd1;
      end else begin
        dividend_q <= dividend_q << 1;
        if (trial >= {1'b0, ramp_symbols_q} && ramp_symbols_q != '0) begin
          remainder_q <= 8'(trial - {1'b0, ramp_symbols_q});
          quotient_q  <= {quotient_q[NCO_W-2:0], 1'b1};
        end else begin
          remainder_q <= 8'(trial);
          quotient_q  <= {quotient_q[NCO_W-2:0], 1'b0};
        end
        div_count_q <= div_count_q + 6'd1;
        if (div_count_q == 6'(DIV_STEPS)) begin
          div_busy_q <= 1'b0;
        end
      end
    end else begin
      delta_q <= quotient_q;
    end
  end

  // Burst control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= T_OFF;
    end else begin
      case (state_q)
        T_OFF:   if (tx_enable_i) state_q <= T_START;
        T_START: begin
          if (!tx_enable_i) begin
            state_q <= T_OFF;
          end else if (!div_busy_q && !latch) begin
            state_q <= T_ARM;
          end
        end
        T_ARM: begin
          if (!tx_enable_i) begin
            state_q <= T_OFF;
          end else if (restart_i) begin
            state_q <= T_START;
          end else if (arm_fire) begin
            state_q <= T_RUN;
          end
        end
        T_RUN:   if (ramp_down) state_q <= ramp_done ? T_OFF : T_DOWN;
        default: if (ramp_done) state_q <= T_OFF;
      endcase
    end
  end

  // Encoder
  logic cw_valid;
  mg_blk_hdr_t cw_hdr;
  logic [E_W-1:0] cw_bits;
  logic cw_rd_en;
  logic [4:0] cw_rd_addr;
  logic cw_rd_valid;
  logic [WORD_W-1:0] cw_rd_data;
  logic cw_rd_ded;
  logic cw_release;
  logic cw_sec;

  mg_ldpc_enc u_enc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .modulation_i (modulation_q),
      .blk_valid_i  (blk_valid_i),
      .blk_ready_o  (blk_ready_o),
      .blk_i        (blk_i),
      .cw_valid_o   (cw_valid),
      .cw_hdr_o     (cw_hdr),
      .cw_bits_o    (cw_bits),
      .cw_rd_en_i   (cw_rd_en),
      .cw_rd_addr_i (cw_rd_addr),
      .cw_rd_valid_o(cw_rd_valid),
      .cw_rd_data_o (cw_rd_data),
      .cw_rd_ded_o  (cw_rd_ded),
      .cw_release_i (cw_release),
      .sec_o        (cw_sec)
  );

  // Framer and mapper
  logic framer_start;
  logic sym_i_neg;
  logic sym_q_neg;
  logic sym_q_en;
  logic blk_start;
  logic blk_done;
  logic idle_sent;
  logic cw_abort;

  assign framer_start = state_q == T_START && !div_busy_q && !latch && tx_enable_i;

  mg_tx_framer u_framer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(framer_start),
      .halt_i          (ramp_done || (state_q != T_OFF && !tx_enable_i &&
                                      (state_q == T_START || state_q == T_ARM))),
      .enable_i(tx_enable_i),
      .restart_i(restart_i && (state_q == T_RUN)),
      .drop_i(drop_i && state_q == T_OFF),
      .modulation_i(modulation_q),
      .leadin_symbols_i(cfg_i.leadin_symbols),
      .take_i(take),
      .sym_valid_o(sym_valid),
      .sym_i_neg_o(sym_i_neg),
      .sym_q_neg_o(sym_q_neg),
      .sym_q_en_o(sym_q_en),
      .apply_o(apply),
      .ramp_down_o(ramp_down),
      .leadin_o(leadin_o),
      .blk_start_o(blk_start),
      .blk_done_o(blk_done),
      .idle_sent_o(idle_sent),
      .cw_abort_o(cw_abort),
      .cw_valid_i(cw_valid),
      .cw_hdr_i(cw_hdr),
      .cw_bits_i(cw_bits),
      .cw_rd_en_o(cw_rd_en),
      .cw_rd_addr_o(cw_rd_addr),
      .cw_rd_valid_i(cw_rd_valid),
      .cw_rd_data_i(cw_rd_data),
      .cw_rd_ded_i(cw_rd_ded),
      .cw_release_o(cw_release)
  );

  // Pulse shaper
  logic shaper_tick;
  logic signed [1:0][SUM_W-1:0] y0;
  logic signed [1:0][SUM_W-1:0] diff;
  logic [FRAC_W-1:0] frac;

  assign shaper_tick = slot && (state_q == T_RUN || state_q == T_DOWN || arm_fire);

  mg_tx_shaper #(
      .SUM_W (SUM_W),
      .FRAC_W(FRAC_W)
  ) u_shaper (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (state_q == T_ARM && !arm_fire),
      .tick_i     (shaper_tick),
      .step_i     (step_q),
      .rolloff_i  (rolloff_q),
      .sym_valid_i(sym_valid),
      .sym_i_neg_i(sym_i_neg),
      .sym_q_neg_i(sym_q_neg),
      .sym_q_en_i (sym_q_en),
      .take_o     (take),
      .y0_o       (y0),
      .diff_o     (diff),
      .frac_o     (frac)
  );

  // Gain, ramp, NCO and converter
  logic on;
  logic on_q;

  mg_tx_upconv #(
      .SUM_W (SUM_W),
      .FRAC_W(FRAC_W)
  ) u_upconv (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_i       (slot),
      .burst_start_i(arm_fire),
      .ramp_down_i  (ramp_down),
      .delta_i      (delta_q),
      .no_ramp_i    (no_ramp_q),
      .freq_i       (freq_q),
      .gain_i       (cfg_i.tx_gain),
      .half_power_i (modulation_q == MOD_QPSK || modulation_q == MOD_DQPSK),
      .y0_i         (y0),
      .diff_i       (diff),
      .frac_i       (frac),
      .ramp_done_o  (ramp_done),
      .dac_valid_o  (dac_valid_o),
      .dac_o        (dac_o),
      .on_o         (on)
  );

  assign tx_on_o = on;

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q <= 1'b0;
    end else begin
      on_q <= on;
    end
  end

  assign evt_o = '{
          blk_start: blk_start,
          blk_done: blk_done,
          idle_sent: idle_sent,
          cw_abort: cw_abort,
          cw_sec: cw_sec,
          burst_start: on && !on_q,
          burst_end: !on && on_q
      };

  `MG_ASSERT_NEVER(ramp_down_outside_run, ramp_down && state_q != T_RUN, clk_i, rst_ni)
  `MG_ASSERT_NEVER(take_outside_burst,
                   take && !(state_q == T_RUN || state_q == T_DOWN || state_q == T_ARM), clk_i,
                   rst_ni)
  `MG_ASSERT(off_is_silent, tx_on_o || dac_o == '0, clk_i, rst_ni)
  `MG_ASSERT_NEVER(ramp_before_divide, arm_fire && div_busy_q, clk_i, rst_ni)

endmodule
