// Equalizer and symbol engine

`include "mg_assert.svh"

module mg_trk_engine
  import mg_pkg::*;
#(
    parameter  int unsigned TAPS   = 5,
    parameter  int unsigned TAP_W  = 24,
    localparam int unsigned OP_W   = 18,
    localparam int unsigned PROD_W = 2 * OP_W + 1,
    localparam int unsigned TED_W  = 36
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic                               sample_valid_i,
    output logic                               sample_ready_o,
    input  mg_cplx_t                           sample_i,
    input  logic                               sample_strobe_i,
    input  logic                               bpsk_i,
    input  logic                               lock_i,
    input  logic        [      3:0]            cma_step_i,
    input  logic        [      3:0]            lms_step_i,
    input  logic signed [     15:0]            cos_i,
    input  logic signed [     15:0]            sin_i,
    output logic                               ted_valid_o,
    output logic signed [TED_W-1:0]            ted_o,
    output logic                               sym_valid_o,
    output mg_cplx_t                           sym_o,
    output logic                               pd_valid_o,
    output logic signed [ OP_W-1:0]            phase_error_o,
    output logic                               good_o,
    output logic signed [ TAPS-1:0][TAP_W-1:0] taps_re_o,
    output logic signed [ TAPS-1:0][TAP_W-1:0] taps_im_o
);

  localparam int unsigned STAGES = 31;
  localparam int unsigned TAP_FRAC = 20;
  localparam int unsigned FILT_SHIFT = TAP_FRAC - (TAP_W - OP_W);
  localparam int unsigned Y_W = 24;
  localparam logic signed [TAP_W-1:0] TAP_MAX = {1'b0, {(TAP_W - 1) {1'b1}}};
  localparam logic signed [TAP_W-1:0] TAP_MIN = {1'b1, {(TAP_W - 1) {1'b0}}};
  localparam logic signed [TAP_W-1:0] TAP_ONE = TAP_W'(1) <<< TAP_FRAC;
  localparam logic signed [PROD_W-1:0] RADIUS_SQ = PROD_W'(SYM_RADIUS * SYM_RADIUS);
  localparam logic signed [15:0] QPSK_LEVEL = 16'sd2048;
  localparam logic signed [15:0] BPSK_LEVEL = 16'(SYM_RADIUS);

  // Saturate a wide value to OP_W bits
  function automatic logic signed [OP_W-1:0] sat_op(logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(2 ** (OP_W - 1) - 1)) begin
      return OP_W'(2 ** (OP_W - 1) - 1);
    end else if (value < -PROD_W'(2 ** (OP_W - 1))) begin
      return OP_W'(-(2 ** (OP_W - 1)));
    end
    return OP_W'(value);
  endfunction

  function automatic logic signed [15:0] sat16(logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(32767)) begin
      return 16'sd32767;
    end else if (value < -PROD_W'(32768)) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  // Clamp a scaled product to +-2^(TAP_W+1). This saturates the tap the same
  // way as the full product would, so the tap adder is only TAP_W + 3 bits wide.
  function automatic logic signed [TAP_W+2:0] clamp_step(logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(2 ** (TAP_W + 1))) begin
      return (TAP_W + 3)'(2 ** (TAP_W + 1));
    end else if (value < -PROD_W'(2 ** (TAP_W + 1))) begin
      return -(TAP_W + 3)'(2 ** (TAP_W + 1));
    end
    return (TAP_W + 3)'(value);
  endfunction

  // Add a clamped step to a tap and saturate
  function automatic logic signed [TAP_W-1:0] add_tap(logic signed [TAP_W-1:0] tap,
                                                      logic signed [TAP_W+2:0] step);
    logic signed [TAP_W+2:0] sum;
    sum = (TAP_W + 3)'(tap) + step;
    if (sum > (TAP_W + 3)'(TAP_MAX)) begin
      return TAP_MAX;
    end else if (sum < (TAP_W + 3)'(TAP_MIN)) begin
      return TAP_MIN;
    end
    return TAP_W'(sum);
  endfunction

  logic [STAGES-1:0] stage_q;
  logic [2:0] filled_q;
  logic pop;
  logic frame_start;
  mg_cplx_t window_q[TAPS-1];
  mg_cplx_t frame_q[TAPS];
  mg_cplx_t update_q[TAPS];
  logic signed [TAP_W-1:0] tap_re_q[TAPS];
  logic signed [TAP_W-1:0] tap_im_q[TAPS];
  logic signed [Y_W-1:0] y_re_q;
  logic signed [Y_W-1:0] y_im_q;
  logic signed [OP_W-1:0] y_re;
  logic signed [OP_W-1:0] y_im;
  logic signed [15:0] z_re_q;
  logic signed [15:0] z_im_q;
  logic signed [OP_W-1:0] err_re_q;
  logic signed [OP_W-1:0] err_im_q;
  logic signed [OP_W-1:0] phase_err_q;
  logic good_q;
  logic signed [OP_W-1:0] modulus_err_q;
  logic signed [OP_W-1:0] rot_err_re_q;
  logic signed [OP_W-1:0] rot_err_im_q;
  logic signed [OP_W-1:0] eq_err_re_q;
  logic signed [OP_W-1:0] eq_err_im_q;
  logic cma_q;
  logic [3:0] step_shift_q;
  logic signed [TAP_W+2:0] tap_step_re_q;
  logic signed [TAP_W+2:0] tap_step_im_q;

  // Take a strobe sample only when the schedule has room for a frame
  assign sample_ready_o = !(sample_strobe_i && (|stage_q[14:0]));
  assign pop = sample_valid_i && sample_ready_o;
  assign frame_start = pop && sample_strobe_i && filled_q == 3'd4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q  <= '0;
      filled_q <= '0;
    end else if (start_i) begin
      stage_q  <= '0;
      filled_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], frame_start};
      if (pop && filled_q != 3'd4) begin
        filled_q <= filled_q + 3'd1;
      end
    end
  end

  // Shift the T/2 window and latch it for the frame
  always_ff @(posedge clk_i) begin
    if (pop) begin
      window_q[0] <= sample_i;
      for (int i = 1; i < TAPS - 1; i++) begin
        window_q[i] <= window_q[i-1];
      end
    end
    if (frame_start) begin
      frame_q[0] <= sample_i;
      for (int i = 1; i < TAPS; i++) begin
        frame_q[i] <= window_q[i-1];
      end
    end
    if (stage_q[15]) begin
      update_q <= frame_q;
    end
  end

  // Multiplier A: filter, timing detector, derotation and modulus
  logic signed [OP_W-1:0] a_re;
  logic signed [OP_W-1:0] a_im;
  logic signed [OP_W-1:0] b_re;
  logic signed [OP_W-1:0] b_im;
  logic a_conj;
  logic signed [PROD_W-1:0] pa_re;
  logic signed [PROD_W-1:0] pa_im;

  always_comb begin
    a_re   = '0;
    a_im   = '0;
    b_re   = '0;
    b_im   = '0;
    a_conj = 1'b0;
    for (int i = 0; i < TAPS; i++) begin
      if (stage_q[i]) begin
        a_re = tap_re_q[i][TAP_W-1-:OP_W];
        a_im = tap_im_q[i][TAP_W-1-:OP_W];
        b_re = OP_W'(frame_q[i].re);
        b_im = OP_W'(frame_q[i].im);
      end
    end
    if (stage_q[5]) begin
      a_re   = OP_W'(frame_q[4].re) - OP_W'(frame_q[2].re);
      a_im   = OP_W'(frame_q[4].im) - OP_W'(frame_q[2].im);
      b_re   = OP_W'(frame_q[3].re);
      b_im   = OP_W'(frame_q[3].im);
      a_conj = 1'b1;
    end
    if (stage_q[9]) begin
      a_re   = y_re;
      a_im   = y_im;
      b_re   = OP_W'(cos_i);
      b_im   = OP_W'(sin_i);
      a_conj = 1'b1;
    end
    if (stage_q[10]) begin
      a_re   = y_re;
      a_im   = y_im;
      b_re   = y_re;
      b_im   = y_im;
      a_conj = 1'b1;
    end
  end

  mg_trk_cmul #(
      .A_W(OP_W),
      .B_W(OP_W)
  ) u_mul_a (
      .clk_i   (clk_i),
      .a_re_i  (a_re),
      .a_im_i  (a_im),
      .b_re_i  (b_re),
      .b_im_i  (b_im),
      .conj_b_i(a_conj),
      .p_re_o  (pa_re),
      .p_im_o  (pa_im)
  );

  // Accumulate the equalizer output
  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      y_re_q <= Y_W'(pa_re >>> FILT_SHIFT);
      y_im_q <= Y_W'(pa_im >>> FILT_SHIFT);
    end else if (|stage_q[8:5]) begin
      y_re_q <= y_re_q + Y_W'(pa_re >>> FILT_SHIFT);
      y_im_q <= y_im_q + Y_W'(pa_im >>> FILT_SHIFT);
    end
  end

  assign y_re = sat_op(PROD_W'(y_re_q));
  assign y_im = sat_op(PROD_W'(y_im_q));

  // Hand the timing error to the timing loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ted_valid_o <= 1'b0;
      ted_o <= '0;
    end else begin
      ted_valid_o <= stage_q[9] && !start_i;
      if (stage_q[9]) begin
        ted_o <= TED_W'(pa_re);
      end
    end
  end

  // Derotate and decide
  logic signed [15:0] dec_re;
  logic signed [15:0] dec_im;
  logic signed [16:0] z_re_fold;
  logic signed [16:0] z_im_fold;
  logic signed [OP_W-1:0] qpsk_err;
  // The product is below 2^24, so the top bits only carry the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [OP_W+7:0] bpsk_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [OP_W-1:0] phase_err;
  logic [OP_W-1:0] qpsk_err_mag;
  logic [OP_W+6:0] sector;
  logic [OP_W-1:0] err_mag_q;
  logic [OP_W-1:0] sector_q;
  logic bpsk_good_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[13]) begin
      z_re_q <= sat16(pa_re >>> 14);
      z_im_q <= sat16(pa_im >>> 14);
    end
  end

  assign z_re_fold = z_re_q[15] ? -17'(z_re_q) : 17'(z_re_q);
  assign z_im_fold = z_im_q[15] ? -17'(z_im_q) : 17'(z_im_q);

  always_comb begin
    if (bpsk_i) begin
      dec_re = z_re_q[15] ? -BPSK_LEVEL : BPSK_LEVEL;
      dec_im = '0;
    end else begin
      dec_re = z_re_q[15] ? -QPSK_LEVEL : QPSK_LEVEL;
      dec_im = z_im_q[15] ? -QPSK_LEVEL : QPSK_LEVEL;
    end
    qpsk_err = (z_re_q[15] ? -OP_W'(z_im_q) : OP_W'(z_im_q))
             - (z_im_q[15] ? -OP_W'(z_re_q) : OP_W'(z_re_q));
    bpsk_err = ((z_re_q[15] ? -(OP_W + 8)'(z_im_q) : (OP_W + 8)'(z_im_q)) * 181) >>> 7;
    phase_err = bpsk_i ? bpsk_err[OP_W-1:0] : qpsk_err;
    qpsk_err_mag = qpsk_err[OP_W-1] ? OP_W'(-qpsk_err) : OP_W'(qpsk_err);
    sector = ((OP_W + 7)'(z_re_fold) + (OP_W + 7)'(z_im_fold)) * (OP_W + 7)'(53);
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[14]) begin
      err_re_q <= OP_W'(dec_re) - OP_W'(z_re_q);
      err_im_q <= OP_W'(dec_im) - OP_W'(z_im_q);
      phase_err_q <= phase_err;
      err_mag_q <= qpsk_err_mag;
      sector_q <= OP_W'(sector >> 7);
      bpsk_good_q <= z_im_fold <= z_re_fold;
    end

    // Judge the symbol a clock later, for the lock detector
    if (stage_q[15]) begin
      good_q <= bpsk_i ? bpsk_good_q : (err_mag_q <= sector_q);
    end

    // The low 8 bits of the squared radius are zero, so the subtraction can
    // follow the shift and needs no wide adder
    if (stage_q[14]) begin
      modulus_err_q <= sat_op(PROD_W'((PROD_W - 7)'(pa_re >>> 8) - (PROD_W - 7)'(RADIUS_SQ >>> 8)));
    end
  end

  // Multiplier B: error rotation, modulus error and tap update
  logic signed [OP_W-1:0] c_re;
  logic signed [OP_W-1:0] c_im;
  logic signed [OP_W-1:0] d_re;
  logic signed [OP_W-1:0] d_im;
  logic c_conj;
  logic signed [PROD_W-1:0] pb_re;
  logic signed [PROD_W-1:0] pb_im;

  always_comb begin
    c_re   = '0;
    c_im   = '0;
    d_re   = '0;
    d_im   = '0;
    c_conj = 1'b0;
    if (stage_q[15]) begin
      c_re = err_re_q;
      c_im = err_im_q;
      d_re = OP_W'(cos_i);
      d_im = OP_W'(sin_i);
    end
    if (stage_q[16]) begin
      c_re = y_re;
      c_im = y_im;
      d_re = modulus_err_q;
    end
    for (int i = 0; i < TAPS; i++) begin
      if (stage_q[21+i]) begin
        c_re   = eq_err_re_q;
        c_im   = eq_err_im_q;
        d_re   = OP_W'(update_q[i].re);
        d_im   = OP_W'(update_q[i].im);
        c_conj = 1'b1;
      end
    end
  end

  mg_trk_cmul #(
      .A_W(OP_W),
      .B_W(OP_W)
  ) u_mul_b (
      .clk_i   (clk_i),
      .a_re_i  (c_re),
      .a_im_i  (c_im),
      .b_re_i  (d_re),
      .b_im_i  (d_im),
      .conj_b_i(c_conj),
      .p_re_o  (pb_re),
      .p_im_o  (pb_im)
  );

  // Pick the equalizer error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cma_q <= 1'b1;
      step_shift_q <= '0;
    end else if (stage_q[19]) begin
      cma_q <= !lock_i;
      step_shift_q <= lock_i ? lms_step_i : cma_step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[19]) begin
      rot_err_re_q <= sat_op(pb_re >>> 14);
      rot_err_im_q <= sat_op(pb_im >>> 14);
    end
    if (stage_q[20]) begin
      if (cma_q) begin
        eq_err_re_q <= sat_op(-(pb_re >>> 15));
        eq_err_im_q <= sat_op(-(pb_im >>> 15));
      end else begin
        eq_err_re_q <= rot_err_re_q;
        eq_err_im_q <= rot_err_im_q;
      end
    end
  end

  // Scale and clamp each tap step a clock ahead of its add
  always_ff @(posedge clk_i) begin
    tap_step_re_q <= clamp_step(pb_re >>> (3 + step_shift_q));
    tap_step_im_q <= clamp_step(pb_im >>> (3 + step_shift_q));
  end

  // Update the taps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TAPS; i++) begin
        tap_re_q[i] <= (i == TAPS / 2) ? TAP_ONE : '0;
        tap_im_q[i] <= '0;
      end
    end else if (start_i) begin
      for (int i = 0; i < TAPS; i++) begin
        tap_re_q[i] <= (i == TAPS / 2) ? TAP_ONE : '0;
        tap_im_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < TAPS; i++) begin
        if (stage_q[26+i]) begin
          tap_re_q[i] <= add_tap(tap_re_q[i], tap_step_re_q);
          tap_im_q[i] <= add_tap(tap_im_q[i], tap_step_im_q);
        end
      end
    end
  end

  for (genvar i = 0; i < TAPS; i++) begin : g_taps_out
    assign taps_re_o[i] = tap_re_q[i];
    assign taps_im_o[i] = tap_im_q[i];
  end

  // Symbol and phase detector outputs
  assign sym_valid_o   = stage_q[14];
  assign sym_o.re      = z_re_q;
  assign sym_o.im      = z_im_q;
  assign pd_valid_o    = stage_q[15];
  assign phase_error_o = phase_err_q;
  assign good_o        = good_q;

  `MG_ASSERT_INIT(radius_aligned, RADIUS_SQ[7:0] == '0)
  `MG_ASSERT(one_frame_head, $onehot0(stage_q[15:0]), clk_i, rst_ni)
  `MG_ASSERT(multiplier_b_free, $onehot0({stage_q[25:21], stage_q[16:15]}), clk_i, rst_ni)

endmodule
