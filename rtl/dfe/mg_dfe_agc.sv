// Digital AGC

`include "mg_assert.svh"

module mg_dfe_agc
  import mg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic     [          15:0] target_i,
    input  logic     [           3:0] step_i,
    input  logic                      valid_i,
    input  mg_cplx_t                  sample_i,
    output logic                      valid_o,
    output mg_cplx_t                  sample_o,
    output logic     [AGC_GAIN_W-1:0] gain_o,
    output logic                      settled_o
);

  localparam int unsigned GAIN_W = 12;
  localparam logic [GAIN_W-1:0] UNITY = GAIN_W'(1024);
  localparam int unsigned MANT_W = 16;
  localparam int unsigned P_W = SAMPLE_W + MANT_W;
  localparam int unsigned SUM_W = 37;
  localparam int unsigned LO_W = 19;
  localparam int unsigned HI_W = SUM_W - LO_W;
  localparam int unsigned COARSE_W = SAMPLE_W + 2;
  localparam int unsigned LOG_W = 9;
  localparam int unsigned STEPS = 13;
  // Power error of a settled block, in eighths of an octave
  localparam int signed SETTLED_EIGHTHS = 4;

  logic        [    GAIN_W-1:0] gain_q;
  logic                         settled_q;
  logic        [           4:0] index_q;
  logic                         parity_q;
  logic signed [    GAIN_W+1:0] pending_q     [2];
  logic        [     STEPS-1:0] step_q;
  logic        [     STEPS-1:0] last_q;
  logic        [           7:0] first_q;
  logic        [     STEPS-1:0] parity_pipe_q;
  logic signed [  SAMPLE_W-1:0] in_re_q;
  logic signed [  SAMPLE_W-1:0] in_im_q;
  logic        [    MANT_W-2:0] mant_q;
  logic        [           3:0] exp_q;
  logic signed [    MANT_W-1:0] gain_b;
  logic signed [  SAMPLE_W-1:0] gain_a;
  logic signed [       P_W-1:0] gain_p;
  logic signed [       P_W-1:0] shifted;
  logic signed [  COARSE_W-1:0] coarse_q;
  logic signed [    COARSE_W:0] rounded;
  logic signed [  SAMPLE_W-1:0] saturated;
  logic signed [  SAMPLE_W-1:0] out_re_q;
  logic signed [  SAMPLE_W-1:0] out_im_q;
  logic signed [  SAMPLE_W-1:0] power_a;
  logic signed [2*SAMPLE_W-1:0] power_p;
  logic        [2*SAMPLE_W-1:0] square_q;
  logic        [      LO_W-1:0] sum_lo;
  logic        [      HI_W-1:0] sum_hi;
  logic        [     SUM_W-1:0] sum_done_q;
  logic        [     SUM_W-1:0] target_sum_q;
  logic        [           5:0] lead_sum_q;
  logic        [           5:0] lead_target_q;
  logic        [     LOG_W-1:0] log_sum_q;
  logic        [     LOG_W-1:0] log_target_q;
  logic signed [       LOG_W:0] error;
  logic signed [    GAIN_W+1:0] step_value;
  logic signed [    GAIN_W+2:0] gain_next;

  // Leading-one position
  function automatic logic [5:0] lead(input logic [SUM_W-1:0] value);
    lead = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) lead = 6'(i);
    end
  endfunction

  // Base-2 logarithm in eighths: 8p plus the three bits below the leading one
  function automatic logic [LOG_W-1:0] log8(input logic [SUM_W-1:0] value, input logic [5:0] p);
    logic [2:0] frac;
    frac = 3'((value << (6'(SUM_W - 1) - p)) >> (SUM_W - 4));
    return (value == '0) ? '0 : {p, 3'b000} + LOG_W'(frac);
  endfunction

  // Latch the sample and the gain of its block
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_re_q <= sample_i.re;
      in_im_q <= sample_i.im;
      mant_q  <= (MANT_W - 1)'(mg_dfe_tables_pkg::AGC_MANTISSA[gain_q[7:3]]);
      exp_q   <= gain_q[11:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      last_q        <= '0;
      first_q       <= '0;
      parity_pipe_q <= '0;
      index_q       <= '0;
      parity_q      <= 1'b0;
    end else if (flush_i) begin
      step_q        <= '0;
      last_q        <= '0;
      first_q       <= '0;
      parity_pipe_q <= '0;
      index_q       <= '0;
      parity_q      <= 1'b0;
    end else begin
      step_q        <= {step_q[STEPS-2:0], valid_i};
      last_q        <= {last_q[STEPS-2:0], valid_i && index_q == 5'd31};
      first_q       <= {first_q[6:0], valid_i && index_q == 5'd0};
      parity_pipe_q <= {parity_pipe_q[STEPS-2:0], parity_q};
      if (valid_i) begin
        index_q <= index_q + 1'b1;
        if (index_q == 5'd31) parity_q <= !parity_q;
      end
    end
  end

  // Multiply by the mantissa, rail I then rail Q
  assign gain_a = step_q[0] ? in_re_q : in_im_q;
  assign gain_b = $signed({1'b0, mant_q});

  mg_mult #(
      .A_W(SAMPLE_W),
      .B_W(MANT_W)
  ) u_gain_mult (
      .clk_i(clk_i),
      .a_i  (gain_a),
      .b_i  (gain_b),
      .p_o  (gain_p)
  );

  // Round, shift by 18 - e and saturate. The shift by 17 - e comes first and
  // is clamped to 18 bits, so the rounding needs no wide adder.
  assign shifted = gain_p >>> (5'd17 - 5'(exp_q));
  assign rounded = ((COARSE_W + 1)'(coarse_q) + (COARSE_W + 1)'(1)) >>> 1;

  always_comb begin
    if (rounded > (COARSE_W + 1)'(32767)) saturated = 16'sd32767;
    else if (rounded < -(COARSE_W + 1)'(32768)) saturated = -16'sd32768;
    else saturated = SAMPLE_W'(rounded);
  end

  always_ff @(posedge clk_i) begin
    if (step_q[2] || step_q[3]) begin
      if (shifted > P_W'(2 ** (COARSE_W - 1) - 1)) coarse_q <= COARSE_W'(2 ** (COARSE_W - 1) - 1);
      else if (shifted < -P_W'(2 ** (COARSE_W - 1))) coarse_q <= COARSE_W'(-(2 ** (COARSE_W - 1)));
      else coarse_q <= COARSE_W'(shifted);
    end
    if (step_q[3]) out_re_q <= saturated;
    if (step_q[4]) out_im_q <= saturated;
  end

  assign valid_o = step_q[5];
  assign sample_o.re = out_re_q;
  assign sample_o.im = out_im_q;

  // Square the output, and the target once per block
  always_comb begin
    power_a = out_im_q;
    if (step_q[4]) power_a = out_re_q;
    else if (step_q[6]) power_a = $signed(target_i);
  end

  mg_mult #(
      .A_W(SAMPLE_W),
      .B_W(SAMPLE_W)
  ) u_power_mult (
      .clk_i(clk_i),
      .a_i  (power_a),
      .b_i  (power_a),
      .p_o  (power_p)
  );

  // Accumulate the block power
  mg_split_acc #(
      .W    (SUM_W),
      .LO_W (LO_W),
      .ADD_W(2 * SAMPLE_W)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(step_q[7]),
      .first_i(first_q[7]),
      .a_i    (square_q),
      .b_i    (power_p),
      .lo_o   (sum_lo),
      .hi_o   (sum_hi)
  );

  always_ff @(posedge clk_i) begin
    if (step_q[6]) square_q <= power_p;
    if (step_q[8] && last_q[8]) begin
      target_sum_q <= SUM_W'(power_p) << 5;
    end
    if (step_q[9] && last_q[9]) begin
      sum_done_q <= {sum_hi, sum_lo};
    end
    if (step_q[10] && last_q[10]) begin
      lead_sum_q    <= lead(sum_done_q);
      lead_target_q <= lead(target_sum_q);
    end
    if (step_q[11] && last_q[11]) begin
      log_sum_q    <= log8(sum_done_q, lead_sum_q);
      log_target_q <= log8(target_sum_q, lead_target_q);
    end
  end

  // Form the gain step of the block
  assign error = $signed({1'b0, log_target_q}) - $signed({1'b0, log_sum_q});
  assign step_value = ((GAIN_W + 2)'(error) <<< 4) >>> step_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '{default: '0};
      settled_q <= 1'b0;
    end else if (flush_i) begin
      pending_q <= '{default: '0};
      settled_q <= 1'b0;
    end else begin
      if (step_q[12] && last_q[12]) begin
        pending_q[parity_pipe_q[12]] <= step_value;
        settled_q <= error <= (LOG_W + 1)'(SETTLED_EIGHTHS)
                  && error >= -(LOG_W + 1)'(SETTLED_EIGHTHS);
      end
      if (step_q[0] && last_q[0]) begin
        pending_q[!parity_pipe_q[0]] <= '0;
      end
    end
  end

  // Apply the step of block b - 1 once the last sample of block b has its gain
  assign gain_next = $signed({3'b000, gain_q}) + (GAIN_W + 3)'(pending_q[!parity_pipe_q[0]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= UNITY;
    end else if (step_q[0] && last_q[0] && !flush_i) begin
      if (gain_next < 0) gain_q <= '0;
      else if (gain_next > (GAIN_W + 3)'(4095)) gain_q <= '1;
      else gain_q <= GAIN_W'(gain_next);
    end
  end

  assign gain_o = AGC_GAIN_W'(gain_q);
  assign settled_o = settled_q;

  `MG_ASSERT_NEVER(sample_spacing, valid_i && (|step_q[6:0]), clk_i, rst_ni)

endmodule
