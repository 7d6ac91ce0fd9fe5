// Two-stage signed multiplier

module mg_tx_mul #(
    parameter  int unsigned A_W = 18,
    parameter  int unsigned B_W = 14,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic                  clk_i,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  localparam int unsigned LO_W = B_W / 2;
  localparam int unsigned HI_W = B_W - LO_W;

  logic signed [A_W+LO_W:0] low_q;
  logic signed [A_W+HI_W-1:0] high_q;
  logic signed [P_W-1:0] product_q;

  // Split the second operand, low half unsigned
  always_ff @(posedge clk_i) begin
    low_q  <= a_i * $signed({1'b0, b_i[LO_W-1:0]});
    high_q <= a_i * $signed(b_i[B_W-1:LO_W]);
  end

  // Recombine
  always_ff @(posedge clk_i) begin
    product_q <= P_W'(low_q) + (P_W'(high_q) <<< LO_W);
  end

  assign p_o = product_q;

endmodule
