// Two-stage signed multiplier

`include "mg_assert.svh"

module mg_mult #(
    parameter  int unsigned A_W  = 18,
    parameter  int unsigned B_W  = 18,
    localparam int unsigned P_W  = A_W + B_W,
    localparam int unsigned LO_W = B_W / 2
) (
    input  logic                  clk_i,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  `MG_ASSERT_INIT(widths_legal, A_W >= 2 && B_W >= 4)

  logic        [    LO_W-1:0] b_low;
  logic signed [B_W-LO_W-1:0] b_high;
  logic signed [  A_W+LO_W:0] low_q;
  logic signed [P_W-LO_W-1:0] high_q;

  assign b_low  = b_i[LO_W-1:0];
  assign b_high = b_i[B_W-1:LO_W];

  // Form the partial products of the two halves of b, the low half unsigned
  always_ff @(posedge clk_i) begin
    low_q  <= a_i * $signed({1'b0, b_low});
    high_q <= a_i * b_high;
  end

  // Add the partial products
  always_ff @(posedge clk_i) begin
    p_o <= (P_W'(high_q) <<< LO_W) + P_W'(low_q);
  end

endmodule
