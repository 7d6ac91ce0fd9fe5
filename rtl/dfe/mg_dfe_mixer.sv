// NCO and channel mixer

`include "mg_assert.svh"

module mg_dfe_mixer
  import mg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic        [NCO_W-1:0] freq_i,
    input  logic                    valid_i,
    input  logic signed [ CONV_W:0] re_i,
    input  logic signed [ CONV_W:0] im_i,
    output logic                    valid_o,
    output mg_cplx_t                sample_o
);

  localparam int unsigned A_W = CONV_W + 1;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned P_W = A_W + TRIG_W;
  localparam int unsigned MIX_ANGLE_W = 12;
  localparam int unsigned STEPS = 8;
  localparam int unsigned SHIFT = 13;
  localparam int unsigned HALF_W = NCO_W / 2;

  logic        [     HALF_W-1:0] phase_low_q;
  logic        [     HALF_W-1:0] phase_high_q;
  logic                          carry_q;
  logic        [     HALF_W-1:0] freq_high_q;
  logic        [MIX_ANGLE_W-1:0] angle_q;
  logic        [      STEPS-1:0] step_q;
  logic signed [        A_W-1:0] a_re_q;
  logic signed [        A_W-1:0] a_im_q;
  logic signed [        A_W-1:0] mul_re_q;
  logic signed [        A_W-1:0] mul_im_q;
  logic signed [     TRIG_W-1:0] sin_q;
  logic signed [     TRIG_W-1:0] cos_q;
  logic signed [        P_W-1:0] hold_re_q;
  logic signed [        P_W-1:0] hold_im_q;
  logic signed [        P_W-1:0] product;
  logic signed [        A_W-1:0] mul_a;
  logic signed [     TRIG_W-1:0] mul_b;
  logic signed [          P_W:0] sum_re;
  logic signed [          P_W:0] sum_im;
  logic signed [   SAMPLE_W-1:0] out_re_q;
  logic signed [   SAMPLE_W-1:0] out_im_q;

  // Look up sin(2 pi (angle + 0.5) / 4096) in the quarter-wave table
  function automatic logic signed [TRIG_W-1:0] sine(input logic [MIX_ANGLE_W-1:0] angle);
    logic [MIX_ANGLE_W-3:0] index;
    logic [TRIG_W-1:0] magnitude;
    index = angle[MIX_ANGLE_W-2] ? ~angle[MIX_ANGLE_W-3:0] : angle[MIX_ANGLE_W-3:0];
    magnitude = mg_dfe_tables_pkg::SIN_QUARTER[index];
    return angle[MIX_ANGLE_W-1] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  // Advance the step flags and the phase. The high half of the phase is added
  // a clock after the low half, with the carry registered, because a 32-bit
  // sum takes the whole period. Samples come at least four clocks apart, so
  // the high half is complete before the next angle is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      phase_low_q  <= '0;
      phase_high_q <= '0;
      carry_q      <= 1'b0;
      angle_q      <= '0;
    end else if (flush_i) begin
      step_q       <= '0;
      phase_low_q  <= '0;
      phase_high_q <= '0;
      carry_q      <= 1'b0;
    end else begin
      step_q <= {step_q[STEPS-2:0], valid_i};
      if (valid_i) begin
        angle_q <= phase_high_q[HALF_W-1-:MIX_ANGLE_W];
        {carry_q, phase_low_q} <= {1'b0, phase_low_q} + {1'b0, freq_i[HALF_W-1:0]};
      end
      if (step_q[0]) begin
        phase_high_q <= phase_high_q + freq_high_q + HALF_W'(carry_q);
      end
    end
  end

  // Hold the operands while the multiplier works through them
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_re_q      <= re_i;
      a_im_q      <= im_i;
      freq_high_q <= freq_i[NCO_W-1-:HALF_W];
    end
    if (step_q[0]) begin
      mul_re_q <= a_re_q;
      mul_im_q <= a_im_q;
      sin_q    <= sine(angle_q);
    end
    if (step_q[1]) begin
      cos_q <= sine(angle_q + MIX_ANGLE_W'(1024));
    end
  end

  // Issue a_im.sin, a_re.sin, a_re.cos, a_im.cos on steps 2 to 5
  always_comb begin
    if (step_q[1]) begin
      mul_a = mul_im_q;
      mul_b = sin_q;
    end else if (step_q[2]) begin
      mul_a = mul_re_q;
      mul_b = sin_q;
    end else if (step_q[4]) begin
      mul_a = mul_im_q;
      mul_b = cos_q;
    end else begin
      mul_a = mul_re_q;
      mul_b = cos_q;
    end
  end

  mg_mult #(
      .A_W(A_W),
      .B_W(TRIG_W)
  ) u_mult (
      .clk_i(clk_i),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .p_o  (product)
  );

  // Combine the products and round to 16 bits
  assign sum_re = (P_W + 1)'(product) + (P_W + 1)'(hold_re_q) + (P_W + 1)'(1 << (SHIFT - 1));
  assign sum_im = (P_W + 1)'(product) - (P_W + 1)'(hold_im_q) + (P_W + 1)'(1 << (SHIFT - 1));

  always_ff @(posedge clk_i) begin
    if (step_q[3]) hold_re_q <= product;
    if (step_q[4]) hold_im_q <= product;
    if (step_q[5]) out_re_q <= SAMPLE_W'(sum_re >>> SHIFT);
    if (step_q[6]) out_im_q <= SAMPLE_W'(sum_im >>> SHIFT);
  end

  assign valid_o = step_q[7];
  assign sample_o.re = out_re_q;
  assign sample_o.im = out_im_q;

  `MG_ASSERT_NEVER(sample_spacing, valid_i && (|step_q[2:0]), clk_i, rst_ni)

endmodule
