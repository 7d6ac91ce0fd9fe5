// Receive front end

`include "mg_assert.svh"

module mg_dfe
  import mg_pkg::*;
(
    input  logic                     clk_i,
    // The assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     adc_valid_i,
    input  mg_conv_t                 adc_i,
    // The modulation field is for the tracking unit
    // verilator lint_off UNUSEDSIGNAL
    input  mg_phy_cfg_t              rx_phy_i,
    // verilator lint_on UNUSEDSIGNAL
    input  mg_dfe_cfg_t              cfg_i,
    input  logic                     restart_i,
    input  logic signed  [NCO_W-1:0] freq_offset_i,
    output logic                     cic_valid_o,
    output mg_cplx_t                 cic_sample_o,
    output logic                     mf_valid_o,
    output mg_cplx_t                 mf_sample_o,
    output mg_dfe_snap_t             snap_o,
    output logic                     agc_settled_o,
    output logic                     blank_o
);

  localparam int unsigned HB_TAPS = 19;
  localparam int unsigned HB_UNIQUE = (HB_TAPS + 1) / 2;
  localparam int unsigned MF_UNIQUE = (MF_TAPS + 1) / 2;
  localparam int unsigned SLOTS = IS_SMALL ? 1 : 2;
  // Converter samples of exact zero on both rails that mark the input as
  // blanked. Noise of even one LSB never gives so many in a row.
  localparam int unsigned BLANK_SAMPLES = 32;

  logic                         flush_q;
  logic                         drop_q;
  logic                         primed_q;
  logic        [RATE_DIV_W-1:0] rate_q;
  mg_rolloff_e                  rolloff_q;
  logic        [RATE_DIV_W-1:0] rate_eff;
  logic        [           4:0] cic_shift_q;
  logic        [     NCO_W-1:0] freq_q;
  logic                         in_valid_q;
  mg_conv_t                     in_q;
  logic                         dc_valid;
  logic signed [      CONV_W:0] dc_re;
  logic signed [      CONV_W:0] dc_im;
  logic                         mix_valid;
  mg_cplx_t                     mix_sample;
  logic                         cic_valid;
  mg_cplx_t                     cic_sample;
  logic                         hb_valid;
  mg_cplx_t                     hb_sample;
  logic                         agc_valid;
  mg_cplx_t                     agc_sample;
  logic        [AGC_GAIN_W-1:0] agc_gain;
  logic signed [          15:0] hb_coef     [HB_UNIQUE];
  logic signed [          15:0] mf_coef     [MF_UNIQUE];
  logic        [           5:0] zeros_q;

  // Flush on restart and whenever the rate or roll-off changes. A sample
  // accepted in the clock of the request leaves the DC stage one clock after
  // the flush, so it is dropped there as well. The first clock after reset
  // takes the parameters without a flush, since every stage is empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q   <= 1'b0;
      drop_q    <= 1'b0;
      primed_q  <= 1'b0;
      rate_q    <= '0;
      rolloff_q <= ROLLOFF_025;
    end else begin
      flush_q   <= restart_i || (primed_q && (rx_phy_i.rate_div != rate_q || rx_phy_i.rolloff != rolloff_q));
      drop_q <= flush_q;
      primed_q <= 1'b1;
      rate_q <= rx_phy_i.rate_div;
      rolloff_q <= rx_phy_i.rolloff;
    end
  end

  // Clamp the rate divisor to the build range
  always_comb begin
    if (rate_q == '0) rate_eff = RATE_DIV_W'(1);
    else if (rate_q > RATE_DIV_W'(RATE_DIV_MAX)) rate_eff = RATE_DIV_W'(RATE_DIV_MAX);
    else rate_eff = rate_q;
  end

  // Register the CIC shift, which changes only with the rate and so only in a
  // flush, so that the table read stays out of the rounding adder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cic_shift_q <= '0;
    end else begin
      cic_shift_q <= mg_dfe_tables_pkg::CIC_SHIFT[rate_eff];
    end
  end

  // Register the converter sample and the NCO word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_q       <= '0;
      freq_q     <= '0;
    end else begin
      in_valid_q <= adc_valid_i;
      if (adc_valid_i) in_q <= adc_i;
      freq_q <= rx_phy_i.chan_freq + freq_offset_i;
    end
  end

  // Count the zero samples in a row, up to the blank mark. A restart keeps
  // the count, because blanking belongs to the radio.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeros_q <= '0;
    end else if (in_valid_q) begin
      if (in_q != '0) zeros_q <= '0;
      else if (zeros_q != 6'(BLANK_SAMPLES)) zeros_q <= zeros_q + 1'b1;
    end
  end

  assign blank_o = zeros_q == 6'(BLANK_SAMPLES);

  mg_dfe_dc u_dc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .shift_i (cfg_i.dc_shift),
      .valid_i (in_valid_q),
      .sample_i(in_q),
      .valid_o (dc_valid),
      .re_o    (dc_re),
      .im_o    (dc_im)
  );

  mg_dfe_mixer u_mixer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_q),
      .freq_i  (freq_q),
      .valid_i (dc_valid && !flush_q && !drop_q),
      .re_i    (dc_re),
      .im_i    (dc_im),
      .valid_o (mix_valid),
      .sample_o(mix_sample)
  );

  mg_dfe_cic u_cic (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_q),
      .rate_div_i(rate_eff),
      .shift_i   (cic_shift_q),
      .valid_i   (mix_valid),
      .sample_i  (mix_sample),
      .valid_o   (cic_valid),
      .sample_o  (cic_sample)
  );

  // Select the coefficient sets
  always_comb begin
    for (int i = 0; i < HB_UNIQUE; i++) begin
      hb_coef[i] = (rate_eff == RATE_DIV_W'(1)) ? mg_dfe_tables_pkg::HB_FLAT[i]
                                                 : mg_dfe_tables_pkg::HB_DROOP[i];
    end
    for (int i = 0; i < MF_UNIQUE; i++) begin
      if (IS_SMALL) begin
        unique case (rolloff_q)
          ROLLOFF_025: mf_coef[i] = mg_dfe_tables_pkg::MF_SMALL_025[i];
          ROLLOFF_035: mf_coef[i] = mg_dfe_tables_pkg::MF_SMALL_035[i];
          default:     mf_coef[i] = mg_dfe_tables_pkg::MF_SMALL_050[i];
        endcase
      end else begin
        unique case (rolloff_q)
          ROLLOFF_025: mf_coef[i] = mg_dfe_tables_pkg::MF_LARGE_025[i];
          ROLLOFF_035: mf_coef[i] = mg_dfe_tables_pkg::MF_LARGE_035[i];
          default:     mf_coef[i] = mg_dfe_tables_pkg::MF_LARGE_050[i];
        endcase
      end
    end
  end

  mg_dfe_fir #(
      .TAPS (HB_TAPS),
      .DECIM(2),
      .SLOTS(SLOTS)
  ) u_halfband (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_q),
      .coef_i  (hb_coef),
      .valid_i (cic_valid),
      .sample_i(cic_sample),
      .valid_o (hb_valid),
      .sample_o(hb_sample)
  );

  mg_dfe_agc u_agc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_q),
      .target_i(cfg_i.agc_target),
      .step_i  (cfg_i.agc_step),
      .valid_i (hb_valid),
      .sample_i(hb_sample),
      .valid_o (agc_valid),
      .sample_o(agc_sample),
      .gain_o   (agc_gain),
      .settled_o(agc_settled_o)
  );

  mg_dfe_fir #(
      .TAPS (MF_TAPS),
      .DECIM(1),
      .SLOTS(SLOTS)
  ) u_matched (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_q),
      .coef_i  (mf_coef),
      .valid_i (agc_valid),
      .sample_i(agc_sample),
      .valid_o (mf_valid_o),
      .sample_o(mf_sample_o)
  );

  assign cic_valid_o = cic_valid;
  assign cic_sample_o = cic_sample;
  assign snap_o.agc_gain = agc_gain;
  assign snap_o.nco_freq = freq_q;

  `MG_ASSERT_NEVER(adc_spacing, adc_valid_i && in_valid_q && CLKS_PER_SAMPLE > 1, clk_i, rst_ni)
  `MG_ASSERT_KNOWN(outputs_known, {cic_valid_o, mf_valid_o}, clk_i, rst_ni)

endmodule
