// Cubic Farrow interpolator

`include "mg_assert.svh"

module mg_trk_farrow
  import mg_pkg::*;
#(
    parameter  int unsigned STEP_W    = 28,
    localparam int unsigned STEP_FRAC = 24
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic                  enable_i,
    input  logic                  sample_valid_i,
    input  mg_cplx_t              sample_i,
    input  logic     [STEP_W-1:0] step_i,
    output logic                  out_valid_o,
    output mg_cplx_t              out_o,
    output logic                  out_strobe_o,
    output logic     [      15:0] mu_o
);

  localparam int unsigned COEF_W = 20;
  localparam int unsigned MU_W = 17;
  localparam int unsigned S1_W = 22;
  localparam int unsigned S2_W = 24;
  localparam int unsigned V_W = 25;
  localparam int unsigned DEPTH = 18;
  localparam logic [STEP_W-1:0] ONE = STEP_W'(1) << STEP_FRAC;
  localparam logic [STEP_W-1:0] ACC_START = STEP_W'(4) << STEP_FRAC;
  localparam logic signed [15:0] SIXTH = 16'sd10923;

  logic [STEP_W-1:0] acc_q;
  logic [STEP_W-1:0] acc_less;
  logic fire;
  logic strobe_q;
  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] strobe_pipe_q;
  logic [15:0] mu_q;
  logic [15:0] mu_out_q;
  mg_cplx_t window_q[4];

  assign acc_less = acc_q - ONE;
  assign fire = enable_i && sample_valid_i && acc_less < ONE;

  // Accumulate the output position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= ACC_START;
      strobe_q <= 1'b1;
      valid_q <= '0;
      strobe_pipe_q <= '0;
      mu_q <= '0;
      mu_out_q <= '0;
    end else if (start_i) begin
      acc_q <= ACC_START;
      strobe_q <= 1'b1;
      valid_q <= '0;
      strobe_pipe_q <= '0;
    end else begin
      if (enable_i && sample_valid_i) begin
        acc_q <= fire ? acc_less + step_i : acc_less;
      end
      if (fire) begin
        strobe_q <= !strobe_q;
        mu_q <= acc_less[STEP_FRAC-1-:16];
        mu_out_q <= acc_less[STEP_FRAC-1-:16];
      end
      valid_q <= {valid_q[DEPTH-2:0], fire};
      strobe_pipe_q <= {strobe_pipe_q[DEPTH-2:0], strobe_q};
    end
  end

  // Shift the sample window
  always_ff @(posedge clk_i) begin
    if (enable_i && sample_valid_i) begin
      window_q[0] <= window_q[1];
      window_q[1] <= window_q[2];
      window_q[2] <= window_q[3];
      window_q[3] <= sample_i;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic signed [15:0] x0;
    logic signed [15:0] x1;
    logic signed [15:0] x2;
    logic signed [15:0] x3;
    logic signed [COEF_W-1:0] c1_q[8];
    logic signed [COEF_W-1:0] c2_q[4];
    logic signed [COEF_W-1:0] c3_q;
    logic signed [15:0] base_q[16];
    logic signed [MU_W-1:0] mu_pipe_q[9];
    logic signed [COEF_W+MU_W-1:0] m1;
    logic signed [S1_W-1:0] s1_q;
    logic signed [S1_W+MU_W-1:0] m2;
    logic signed [S2_W-1:0] s2_q;
    logic signed [S2_W+MU_W-1:0] m3;
    logic signed [V_W-1:0] v_q;
    logic signed [V_W+15:0] sixth;
    logic signed [V_W-1:0] delta;
    logic signed [V_W:0] sum;
    logic signed [15:0] y_q;

    assign x0 = (lane == 0) ? window_q[0].re : window_q[0].im;
    assign x1 = (lane == 0) ? window_q[1].re : window_q[1].im;
    assign x2 = (lane == 0) ? window_q[2].re : window_q[2].im;
    assign x3 = (lane == 0) ? window_q[3].re : window_q[3].im;

    // Form six times the Lagrange coefficients
    always_ff @(posedge clk_i) begin
      c1_q[0] <= -(COEF_W'(x0) <<< 1) - 3 * COEF_W'(x1) + 6 * COEF_W'(x2) - COEF_W'(x3);
      c2_q[0] <= 3 * COEF_W'(x0) - 6 * COEF_W'(x1) + 3 * COEF_W'(x2);
      c3_q <= -COEF_W'(x0) + 3 * COEF_W'(x1) - 3 * COEF_W'(x2) + COEF_W'(x3);
      base_q[0] <= x1;
      mu_pipe_q[0] <= $signed({1'b0, mu_q});
      for (int i = 1; i < 8; i++) begin
        c1_q[i] <= c1_q[i-1];
      end
      for (int i = 1; i < 4; i++) begin
        c2_q[i] <= c2_q[i-1];
      end
      for (int i = 1; i < 16; i++) begin
        base_q[i] <= base_q[i-1];
      end
      for (int i = 1; i < 9; i++) begin
        mu_pipe_q[i] <= mu_pipe_q[i-1];
      end
    end

    // Evaluate the cubic by Horner's rule
    mg_mult #(
        .A_W   (COEF_W),
        .B_W   (MU_W),
        .STAGES(3)
    ) u_m1 (
        .clk_i(clk_i),
        .a_i  (c3_q),
        .b_i  (mu_pipe_q[0]),
        .p_o  (m1)
    );

    always_ff @(posedge clk_i) begin
      s1_q <= S1_W'(m1 >>> 16) + S1_W'(c2_q[3]);
    end

    mg_mult #(
        .A_W   (S1_W),
        .B_W   (MU_W),
        .STAGES(3)
    ) u_m2 (
        .clk_i(clk_i),
        .a_i  (s1_q),
        .b_i  (mu_pipe_q[4]),
        .p_o  (m2)
    );

    always_ff @(posedge clk_i) begin
      s2_q <= S2_W'(m2 >>> 16) + S2_W'(c1_q[7]);
    end

    mg_mult #(
        .A_W   (S2_W),
        .B_W   (MU_W),
        .STAGES(3)
    ) u_m3 (
        .clk_i(clk_i),
        .a_i  (s2_q),
        .b_i  (mu_pipe_q[8]),
        .p_o  (m3)
    );

    always_ff @(posedge clk_i) begin
      v_q <= V_W'(m3 >>> 16);
    end

    // Divide by six and add the base sample
    mg_mult #(
        .A_W   (V_W),
        .B_W   (16),
        .STAGES(3)
    ) u_sixth (
        .clk_i(clk_i),
        .a_i  (v_q),
        .b_i  (SIXTH),
        .p_o  (sixth)
    );

    assign delta = V_W'((sixth + (V_W + 16)'(32768)) >>> 16);
    assign sum   = (V_W + 1)'(delta) + (V_W + 1)'(base_q[15]);

    always_ff @(posedge clk_i) begin
      if (sum > 32767) begin
        y_q <= 16'sd32767;
      end else if (sum < -32768) begin
        y_q <= -16'sd32768;
      end else begin
        y_q <= 16'(sum);
      end
    end

    if (lane == 0) begin : g_re
      assign out_o.re = y_q;
    end else begin : g_im
      assign out_o.im = y_q;
    end
  end

  assign out_valid_o  = valid_q[DEPTH-1];
  assign out_strobe_o = strobe_pipe_q[DEPTH-1];
  assign mu_o         = mu_out_q;

  `MG_ASSERT_NEVER(step_too_small, enable_i && step_i <= ONE, clk_i, rst_ni)
  `MG_ASSERT(acc_at_least_one, acc_q >= ONE, clk_i, rst_ni)

endmodule
