// Pipelined unsigned square

`include "mg_assert.svh"

module mg_dmp_square #(
    parameter  int unsigned IN_W = 24,
    localparam int unsigned P_W  = 2 * IN_W
) (
    input  logic            clk_i,
    input  logic [IN_W-1:0] a_i,
    output logic [ P_W-1:0] p_o
);

  localparam int unsigned LO_W = IN_W / 2;
  localparam int unsigned HI_W = IN_W - LO_W;
  localparam int unsigned CROSS_SHIFT = LO_W + 1;
  localparam int unsigned CROSS_W = CROSS_SHIFT + IN_W;
  localparam int unsigned SPLIT = (CROSS_SHIFT + P_W) / 2;

  `MG_ASSERT_INIT(width_legal, IN_W >= 4)

  logic [LO_W-1:0] a_low;
  logic [HI_W-1:0] a_high;

  assign a_low  = a_i[LO_W-1:0];
  assign a_high = a_i[IN_W-1:LO_W];

  // Form the squares of both halves and their cross product
  logic [2*LO_W-1:0] low_square_q;
  logic [2*HI_W-1:0] high_square_q;
  logic [  IN_W-1:0] cross_q;

  always_ff @(posedge clk_i) begin
    low_square_q  <= a_low * a_low;
    high_square_q <= a_high * a_high;
    cross_q       <= a_high * a_low;
  end

  // The squares of the halves do not overlap, so the square is their
  // concatenation plus twice the cross product. Add the lower part of that
  // sum first and the upper part with its carry a clock later, because the
  // whole carry chain does not fit in one clock.
  logic [          P_W-1:0] joined;
  logic [      CROSS_W-1:0] cross_term;
  logic [          SPLIT:0] sum_low_q;
  logic [    P_W-SPLIT-1:0] upper_joined_q;
  logic [CROSS_W-SPLIT-1:0] upper_cross_q;

  assign joined     = {high_square_q, low_square_q};
  assign cross_term = CROSS_W'(cross_q) << CROSS_SHIFT;

  always_ff @(posedge clk_i) begin
    sum_low_q      <= (SPLIT + 1)'(joined[SPLIT-1:0]) + (SPLIT + 1)'(cross_term[SPLIT-1:0]);
    upper_joined_q <= joined[P_W-1:SPLIT];
    upper_cross_q  <= cross_term[CROSS_W-1:SPLIT];
  end

  // Add the upper part with the carry
  always_ff @(posedge clk_i) begin
    p_o <= {
      upper_joined_q + (P_W - SPLIT)'(upper_cross_q) + (P_W - SPLIT)'(sum_low_q[SPLIT]),
      sum_low_q[SPLIT-1:0]
    };
  end

endmodule
