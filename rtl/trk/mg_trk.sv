// Timing, equalizer and carrier tracking

`include "mg_assert.svh"

module mg_trk
  import mg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Only the modulation and the rate divisor are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mg_phy_cfg_t              rx_phy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mg_trk_cfg_t              cfg_i,
    input  logic                     start_i,
    input  logic                     load_valid_i,
    input  mg_carrier_load_t         load_i,
    input  logic                     searching_i,
    output logic                     held_o,
    input  logic                     mf_valid_i,
    input  mg_cplx_t                 mf_sample_i,
    output logic                     sym_valid_o,
    output mg_cplx_t                 sym_o,
    output logic                     lock_o,
    output logic                     loss_o,
    output logic                     slip_o,
    output logic                     freq_valid_o,
    output logic signed  [NCO_W-1:0] freq_adj_o,
    output mg_trk_snap_t             snap_o
);

  localparam int unsigned STEP_W = 28;
  localparam int unsigned NOMINAL_STEP = IS_SMALL ? 32'h0200_0000 : 32'h0133_3333;
  localparam int unsigned TAPS = 5;
  localparam int unsigned TAP_W = 24;
  localparam int unsigned TED_W = 36;
  localparam int unsigned ERR_W = 18;
  localparam int unsigned ENTRY_W = 2 * SAMPLE_W + 2;
  localparam int unsigned FIFO_DEPTH = 4;

  logic active_q;
  logic epoch_q;
  logic bpsk;

  assign bpsk = rx_phy_i.modulation == MOD_BPSK || rx_phy_i.modulation == MOD_DBPSK;

  // Run from the first start onwards
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      epoch_q  <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      epoch_q  <= !epoch_q;
    end
  end

  // Interpolator
  logic [STEP_W-1:0] step;
  logic interp_valid;
  mg_cplx_t interp;
  logic interp_strobe;
  logic [15:0] mu;

  mg_trk_farrow #(
      .STEP_W(STEP_W)
  ) u_farrow (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .enable_i      (active_q),
      .sample_valid_i(mf_valid_i),
      .sample_i      (mf_sample_i),
      .step_i        (step),
      .out_valid_o   (interp_valid),
      .out_o         (interp),
      .out_strobe_o  (interp_strobe),
      .mu_o          (mu)
  );

  // Queue the T/2 samples for the symbol engine
  logic fifo_push_ready;
  logic fifo_valid;
  logic fifo_ready;
  logic [ENTRY_W-1:0] fifo_data;
  // The queue never fills, the overflow assertion below checks it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_current;
  logic engine_ready;

  mg_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(interp_valid && !start_i),
      .push_ready_o(fifo_push_ready),
      .push_data_i ({epoch_q, interp_strobe, interp}),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_ready),
      .pop_data_o  (fifo_data),
      .count_o     (fifo_count)
  );

  // Drop entries queued before the last start
  assign entry_current = fifo_data[ENTRY_W-1] == epoch_q;
  assign fifo_ready = fifo_valid && (!entry_current || (engine_ready && !start_i));

  // Symbol engine
  logic ted_valid;
  logic signed [TED_W-1:0] ted;
  logic pd_valid;
  logic signed [ERR_W-1:0] phase_error;
  logic good;
  logic signed [15:0] cos_theta;
  logic signed [15:0] sin_theta;
  logic signed [TAPS-1:0][TAP_W-1:0] taps_re;
  logic signed [TAPS-1:0][TAP_W-1:0] taps_im;

  mg_trk_engine #(
      .TAPS (TAPS),
      .TAP_W(TAP_W)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .sample_valid_i (fifo_valid && entry_current && !start_i),
      .sample_ready_o (engine_ready),
      .sample_i       (fifo_data[2*SAMPLE_W-1:0]),
      .sample_strobe_i(fifo_data[2*SAMPLE_W]),
      .bpsk_i         (bpsk),
      .lock_i         (lock_o),
      .cma_step_i     (cfg_i.cma_step),
      .lms_step_i     (cfg_i.lms_step),
      .cos_i          (cos_theta),
      .sin_i          (sin_theta),
      .ted_valid_o    (ted_valid),
      .ted_o          (ted),
      .sym_valid_o    (sym_valid_o),
      .sym_o          (sym_o),
      .pd_valid_o     (pd_valid),
      .phase_error_o  (phase_error),
      .good_o         (good),
      .taps_re_o      (taps_re),
      .taps_im_o      (taps_im)
  );

  // Timing loop
  logic signed [23:0] timing_freq;

  mg_trk_timing #(
      .TED_W  (TED_W),
      .STEP_W (STEP_W),
      .NOMINAL(NOMINAL_STEP)
  ) u_timing (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .ted_valid_i(ted_valid),
      .ted_i      (ted),
      .kp_i       (cfg_i.timing_kp),
      .ki_i       (cfg_i.timing_ki),
      .step_o     (step),
      .freq_o     (timing_freq)
  );

  // Second estimate over the known symbols of an idle block
  logic open_start;
  logic [1:0] rotation;
  logic refine_valid;
  logic signed [31:0] refine_phase;
  logic signed [31:0] refine_late_phase;
  logic signed [31:0] refine_freq;

  // Drop an estimate in progress when the loop returns to held
  logic refine_abort;

  assign refine_abort = start_i || (held_o && !open_start);

  mg_trk_refine u_refine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (refine_abort),
      .modulation_i       (rx_phy_i.modulation),
      .open_start_i       (open_start),
      .rotation_i         (rotation),
      .sym_valid_i        (sym_valid_o),
      .sym_i              (sym_o),
      .refine_valid_o     (refine_valid),
      .refine_phase_o     (refine_phase),
      .refine_late_phase_o(refine_late_phase),
      .refine_freq_o      (refine_freq)
  );

  // Carrier loop with lock and slip detectors
  logic signed [23:0] carrier_freq;

  mg_trk_carrier #(
      .ERR_W(ERR_W)
  ) u_carrier (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .rate_div_i      (rx_phy_i.rate_div),
      .bpsk_i          (bpsk),
      .pd_valid_i      (pd_valid),
      .phase_error_i   (phase_error),
      .good_i          (good),
      .kp_i            (cfg_i.carrier_kp),
      .ki_i            (cfg_i.carrier_ki),
      .lock_threshold_i(cfg_i.lock_threshold),
      .lock_symbols_i  (cfg_i.lock_symbols),
      .load_valid_i    (load_valid_i),
      .load_i          (load_i),
      .searching_i     (searching_i),
      .refine_valid_i  (refine_valid),
      .refine_phase_i  (refine_phase),
      .refine_late_phase_i(refine_late_phase),
      .refine_freq_i   (refine_freq),
      .held_o          (held_o),
      .open_start_o    (open_start),
      .rotation_o      (rotation),
      .cos_o           (cos_theta),
      .sin_o           (sin_theta),
      .lock_o          (lock_o),
      .loss_o          (loss_o),
      .slip_o          (slip_o),
      .freq_valid_o    (freq_valid_o),
      .freq_adj_o      (freq_adj_o),
      .freq_o          (carrier_freq)
  );

  // Snapshot sources
  always_comb begin
    snap_o.timing_mu = mu;
    snap_o.timing_freq = timing_freq;
    snap_o.carrier_freq = carrier_freq;
    for (int i = 0; i < TAPS; i++) begin
      snap_o.eq_taps[i].re = taps_re[i][TAP_W-1-:SAMPLE_W];
      snap_o.eq_taps[i].im = taps_im[i][TAP_W-1-:SAMPLE_W];
    end
  end

  `MG_ASSERT_NEVER(fifo_overflow, interp_valid && !start_i && !fifo_push_ready, clk_i, rst_ni)
  `MG_ASSERT_KNOWN(sym_valid_known, sym_valid_o, clk_i, rst_ni)
  `MG_ASSERT_NEVER(sym_before_start, sym_valid_o && !active_q, clk_i, rst_ni)
  `MG_ASSERT_NEVER(lock_before_start, lock_o && !active_q, clk_i, rst_ni)

endmodule
