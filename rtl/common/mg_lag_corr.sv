// Lag correlation and angle of a data-aided estimate

`include "mg_assert.svh"

module mg_lag_corr #(
    parameter  int unsigned P_W         = 18,
    parameter  int unsigned S_W         = 23,
    parameter  int unsigned DEPTH       = 32,
    parameter  int unsigned ACC_W       = 48,
    parameter  int unsigned ACC_LO_W    = 24,
    parameter  int unsigned ANGLE_IN_W  = 28,
    parameter  int unsigned ANGLE_W     = 16,
    parameter  bit          OPERAND_REG = 1'b1,
    localparam int unsigned B_W         = S_W + 1,
    localparam int unsigned MULT_W      = P_W + B_W,
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned TAP_W       = $clog2(DEPTH)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic        [   COUNT_W-1:0] lags_i,
    input  logic                         valid_i,
    input  logic                         first_i,
    input  logic signed [       P_W-1:0] p_re_i,
    input  logic signed [       P_W-1:0] p_im_i,
    input  logic                         pass_valid_i,
    input  logic                         pass_first_i,
    input  logic signed [       P_W-1:0] pass_a_i     [4],
    input  logic signed [       B_W-1:0] pass_b_i     [4],
    output logic signed [     ACC_W-1:0] sum_re_o,
    output logic signed [     ACC_W-1:0] sum_im_o,
    input  logic                         angle_valid_i,
    input  logic                         angle_other_i,
    input  logic signed [ANGLE_IN_W-1:0] other_re_i,
    input  logic signed [ANGLE_IN_W-1:0] other_im_i,
    output logic                         angle_valid_o,
    output logic signed [   ANGLE_W-1:0] angle_o
);

  localparam int unsigned MUL_STAGES = 3;
  localparam int unsigned LATENCY = MUL_STAGES + (OPERAND_REG ? 1 : 0);

  `MG_ASSERT_INIT(widths_legal, DEPTH >= 2 && ACC_W >= MULT_W && ANGLE_IN_W <= ACC_W)

  // Keep the products of the last DEPTH symbols and the running lag sum
  logic signed [P_W-1:0] delay_re_q[DEPTH];
  logic signed [P_W-1:0] delay_im_q[DEPTH];
  logic signed [S_W-1:0] lag_re_q;
  logic signed [S_W-1:0] lag_im_q;
  logic [COUNT_W-1:0] count_q;
  logic full;
  logic signed [S_W-1:0] leaving_re;
  logic signed [S_W-1:0] leaving_im;
  logic [TAP_W-1:0] tap;

  assign full = !first_i && count_q >= lags_i;
  assign tap = TAP_W'(lags_i - 1'b1);
  assign leaving_re = full ? S_W'(delay_re_q[tap]) : '0;
  assign leaving_im = full ? S_W'(delay_im_q[tap]) : '0;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      if (first_i) begin
        lag_re_q <= S_W'(p_re_i);
        lag_im_q <= S_W'(p_im_i);
        count_q  <= COUNT_W'(1);
      end else begin
        lag_re_q <= lag_re_q + S_W'(p_re_i) - leaving_re;
        lag_im_q <= lag_im_q + S_W'(p_im_i) - leaving_im;
        if (!full) count_q <= count_q + 1'b1;
      end
      delay_re_q[0] <= p_re_i;
      delay_im_q[0] <= p_im_i;
      for (int i = 1; i < DEPTH; i++) begin
        delay_re_q[i] <= delay_re_q[i-1];
        delay_im_q[i] <= delay_im_q[i-1];
      end
    end
  end

  // Choose p conj(S), with S the sum before this product, or the second pass
  logic signed [P_W-1:0] mul_a[4];
  logic signed [B_W-1:0] mul_b[4];
  logic signed [B_W-1:0] lag_b_re;
  logic signed [B_W-1:0] lag_b_im;
  logic signed [B_W-1:0] lag_b_neg_im;

  assign lag_b_re = first_i ? '0 : B_W'(lag_re_q);
  assign lag_b_im = first_i ? '0 : B_W'(lag_im_q);
  assign lag_b_neg_im = first_i ? '0 : -B_W'(lag_im_q);

  always_comb begin
    if (pass_valid_i) begin
      mul_a = pass_a_i;
      mul_b = pass_b_i;
    end else begin
      mul_a = '{p_re_i, p_im_i, p_im_i, p_re_i};
      mul_b = '{lag_b_re, lag_b_im, lag_b_re, lag_b_neg_im};
    end
  end

  logic signed [P_W-1:0] mul_a_in[4];
  logic signed [B_W-1:0] mul_b_in[4];

  if (OPERAND_REG) begin : g_operand_reg
    logic signed [P_W-1:0] mul_a_q[4];
    logic signed [B_W-1:0] mul_b_q[4];

    always_ff @(posedge clk_i) begin
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
    end
    assign mul_a_in = mul_a_q;
    assign mul_b_in = mul_b_q;
  end else begin : g_operand_direct
    assign mul_a_in = mul_a;
    assign mul_b_in = mul_b;
  end

  // Multiply, then add the pairs into the two sums
  logic signed [MULT_W-1:0] mul_p[4];

  for (genvar k = 0; k < 4; k++) begin : g_mul
    mg_mult #(
        .A_W   (P_W),
        .B_W   (B_W),
        .STAGES(MUL_STAGES)
    ) u_mult (
        .clk_i(clk_i),
        .a_i  (mul_a_in[k]),
        .b_i  (mul_b_in[k]),
        .p_o  (mul_p[k])
    );
  end

  logic [LATENCY-1:0] acc_valid_q;
  logic [LATENCY-1:0] acc_first_q;
  logic [ACC_LO_W-1:0] sum_re_lo;
  logic [ACC_W-ACC_LO_W-1:0] sum_re_hi;
  logic [ACC_LO_W-1:0] sum_im_lo;
  logic [ACC_W-ACC_LO_W-1:0] sum_im_hi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= '0;
      acc_first_q <= '0;
    end else begin
      acc_valid_q <= {acc_valid_q[LATENCY-2:0], (valid_i && !clear_i) || pass_valid_i};
      acc_first_q <= {acc_first_q[LATENCY-2:0], (valid_i && first_i) || pass_first_i};
    end
  end

  mg_split_acc #(
      .W     (ACC_W),
      .LO_W  (ACC_LO_W),
      .ADD_W (MULT_W),
      .SIGNED(1'b1)
  ) u_sum_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(acc_valid_q[LATENCY-1]),
      .first_i(acc_first_q[LATENCY-1]),
      .a_i    (mul_p[0]),
      .b_i    (mul_p[1]),
      .lo_o   (sum_re_lo),
      .hi_o   (sum_re_hi)
  );

  mg_split_acc #(
      .W     (ACC_W),
      .LO_W  (ACC_LO_W),
      .ADD_W (MULT_W),
      .SIGNED(1'b1)
  ) u_sum_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(acc_valid_q[LATENCY-1]),
      .first_i(acc_first_q[LATENCY-1]),
      .a_i    (mul_p[2]),
      .b_i    (mul_p[3]),
      .lo_o   (sum_im_lo),
      .hi_o   (sum_im_hi)
  );

  assign sum_re_o = $signed({sum_re_hi, sum_re_lo});
  assign sum_im_o = $signed({sum_im_hi, sum_im_lo});

  // Take the angle of the top bits of the sum, or of another vector
  logic signed [ANGLE_IN_W-1:0] angle_re;
  logic signed [ANGLE_IN_W-1:0] angle_im;

  assign angle_re = angle_other_i ? other_re_i : sum_re_o[ACC_W-1-:ANGLE_IN_W];
  assign angle_im = angle_other_i ? other_im_i : sum_im_o[ACC_W-1-:ANGLE_IN_W];

  mg_angle #(
      .IN_W   (ANGLE_IN_W),
      .ANGLE_W(ANGLE_W)
  ) u_angle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(angle_valid_i),
      .re_i   (angle_re),
      .im_i   (angle_im),
      .valid_o(angle_valid_o),
      .angle_o(angle_o)
  );

  `MG_ASSERT_NEVER(pass_with_product, pass_valid_i && valid_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(lags_beyond_depth, valid_i && (lags_i == '0 || lags_i > COUNT_W'(DEPTH)), clk_i,
                   rst_ni)

endmodule
