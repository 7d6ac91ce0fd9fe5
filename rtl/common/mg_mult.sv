// Pipelined signed multiplier

`include "mg_assert.svh"

module mg_mult #(
    parameter  int unsigned A_W    = 18,
    parameter  int unsigned B_W    = 18,
    parameter  int unsigned STAGES = 2,
    localparam int unsigned P_W    = A_W + B_W,
    localparam int unsigned LO_W   = B_W / 2
) (
    input  logic                  clk_i,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  `MG_ASSERT_INIT(widths_legal, A_W >= 2 && B_W >= 4)
  `MG_ASSERT_INIT(stages_legal, STAGES >= 2 && STAGES <= 4)

  logic        [    LO_W-1:0] b_low;
  logic signed [B_W-LO_W-1:0] b_high;
  logic signed [  A_W+LO_W:0] low_q;
  logic signed [P_W-LO_W-1:0] high_q;

  assign b_low  = b_i[LO_W-1:0];
  assign b_high = b_i[B_W-1:LO_W];

  if (STAGES == 2) begin : g_two
    // Form the partial products of the two halves of b, the low half unsigned
    always_ff @(posedge clk_i) begin
      low_q  <= a_i * $signed({1'b0, b_low});
      high_q <= a_i * b_high;
    end
  end else begin : g_three
    // Splitting a as well keeps each first-stage product near 9 by 9 bits, for
    // operands too wide to form a half product in one clock.
    localparam int unsigned AL_W = A_W / 2;
    localparam int unsigned AH_W = A_W - AL_W;
    localparam int unsigned HI_W = B_W - LO_W;

    logic        [     AL_W-1:0] a_low;
    logic signed [     AH_W-1:0] a_high;
    logic        [AL_W+LO_W-1:0] low_low_q;
    logic signed [  AH_W+LO_W:0] high_low_q;
    logic signed [  AL_W+HI_W:0] low_high_q;
    logic signed [AH_W+HI_W-1:0] high_high_q;

    assign a_low  = a_i[AL_W-1:0];
    assign a_high = a_i[A_W-1:AL_W];

    // Form the four partial products, the low halves unsigned
    always_ff @(posedge clk_i) begin
      low_low_q   <= a_low * b_low;
      high_low_q  <= a_high * $signed({1'b0, b_low});
      low_high_q  <= $signed({1'b0, a_low}) * b_high;
      high_high_q <= a_high * b_high;
    end

    // Join the halves of a
    always_ff @(posedge clk_i) begin
      low_q  <= ((A_W + LO_W + 1)'(high_low_q) <<< AL_W) + (A_W + LO_W + 1)'(low_low_q);
      high_q <= ((P_W - LO_W)'(high_high_q) <<< AL_W) + (P_W - LO_W)'(low_high_q);
    end
  end

  // Add the partial products
  if (STAGES == 4) begin : g_split_sum
    // Add the low halves first and the high halves with their carry a clock
    // later, for products whose full carry chain does not fit in one clock.
    localparam int unsigned SUM_LO_W = P_W / 2;
    localparam int unsigned SUM_HI_W = P_W - SUM_LO_W;

    logic        [     P_W-1:0] high_term;
    logic        [     P_W-1:0] low_term;
    logic        [  SUM_LO_W:0] sum_low_q;
    logic        [SUM_HI_W-1:0] upper_high_q;
    logic        [SUM_HI_W-1:0] upper_low_q;

    assign high_term = P_W'(high_q) <<< LO_W;
    assign low_term  = P_W'(low_q);

    always_ff @(posedge clk_i) begin
      sum_low_q <= (SUM_LO_W + 1)'(high_term[SUM_LO_W-1:0])
          + (SUM_LO_W + 1)'(low_term[SUM_LO_W-1:0]);
      upper_high_q <= high_term[P_W-1:SUM_LO_W];
      upper_low_q <= low_term[P_W-1:SUM_LO_W];
    end

    always_ff @(posedge clk_i) begin
      p_o <= {upper_high_q + upper_low_q + SUM_HI_W'(sum_low_q[SUM_LO_W]),
              sum_low_q[SUM_LO_W-1:0]};
    end
  end else begin : g_one_sum
    always_ff @(posedge clk_i) begin
      p_o <= (P_W'(high_q) <<< LO_W) + P_W'(low_q);
    end
  end

endmodule
