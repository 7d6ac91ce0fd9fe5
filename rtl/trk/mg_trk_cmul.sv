// Pipelined complex multiplier

`include "mg_assert.svh"

module mg_trk_cmul #(
    parameter  int unsigned A_W  = 18,
    parameter  int unsigned B_W  = 18,
    localparam int unsigned P_W  = A_W + B_W + 1,
    localparam int unsigned LO_W = B_W / 2,
    localparam int unsigned HI_W = B_W - LO_W
) (
    input  logic                  clk_i,
    input  logic signed [A_W-1:0] a_re_i,
    input  logic signed [A_W-1:0] a_im_i,
    input  logic signed [B_W-1:0] b_re_i,
    input  logic signed [B_W-1:0] b_im_i,
    input  logic                  conj_b_i,
    output logic signed [P_W-1:0] p_re_o,
    output logic signed [P_W-1:0] p_im_o
);

  // Partial products of a and the low (unsigned) or high (signed) half of b
  localparam int unsigned PL_W = A_W + LO_W + 1;
  localparam int unsigned PH_W = A_W + HI_W;

  `MG_ASSERT_INIT(widths_legal, A_W >= 2 && B_W >= 4)

  logic signed [ A_W-1:0] a_re_q;
  logic signed [ A_W-1:0] a_im_q;
  logic signed [ B_W-1:0] b_re_q;
  logic signed [ B_W-1:0] b_im_q;
  logic                   conj_q;
  logic                   conj_d_q;
  logic signed [PL_W-1:0] rr_lo_q;
  logic signed [PH_W-1:0] rr_hi_q;
  logic signed [PL_W-1:0] ii_lo_q;
  logic signed [PH_W-1:0] ii_hi_q;
  logic signed [PL_W-1:0] ri_lo_q;
  logic signed [PH_W-1:0] ri_hi_q;
  logic signed [PL_W-1:0] ir_lo_q;
  logic signed [PH_W-1:0] ir_hi_q;
  logic signed [  PL_W:0] re_lo_q;
  logic signed [  PH_W:0] re_hi_q;
  logic signed [  PL_W:0] im_lo_q;
  logic signed [  PH_W:0] im_hi_q;

  function automatic logic signed [PL_W-1:0] times_low(logic signed [A_W-1:0] a,
                                                       logic [LO_W-1:0] b_low);
    return a * $signed({1'b0, b_low});
  endfunction

  function automatic logic signed [PH_W-1:0] times_high(logic signed [A_W-1:0] a,
                                                        logic signed [HI_W-1:0] b_high);
    return a * b_high;
  endfunction

  // Register operands
  always_ff @(posedge clk_i) begin
    a_re_q   <= a_re_i;
    a_im_q   <= a_im_i;
    b_re_q   <= b_re_i;
    b_im_q   <= b_im_i;
    conj_q   <= conj_b_i;
    conj_d_q <= conj_q;
  end

  // Form the partial products of the four real products
  always_ff @(posedge clk_i) begin
    rr_lo_q <= times_low(a_re_q, b_re_q[LO_W-1:0]);
    rr_hi_q <= times_high(a_re_q, b_re_q[B_W-1:LO_W]);
    ii_lo_q <= times_low(a_im_q, b_im_q[LO_W-1:0]);
    ii_hi_q <= times_high(a_im_q, b_im_q[B_W-1:LO_W]);
    ri_lo_q <= times_low(a_re_q, b_im_q[LO_W-1:0]);
    ri_hi_q <= times_high(a_re_q, b_im_q[B_W-1:LO_W]);
    ir_lo_q <= times_low(a_im_q, b_re_q[LO_W-1:0]);
    ir_hi_q <= times_high(a_im_q, b_re_q[B_W-1:LO_W]);
  end

  // Combine the low and the high partial products apart, conjugating b where
  // asked, so that no adder spans the full product
  always_ff @(posedge clk_i) begin
    if (conj_d_q) begin
      re_lo_q <= (PL_W + 1)'(rr_lo_q) + (PL_W + 1)'(ii_lo_q);
      re_hi_q <= (PH_W + 1)'(rr_hi_q) + (PH_W + 1)'(ii_hi_q);
      im_lo_q <= (PL_W + 1)'(ir_lo_q) - (PL_W + 1)'(ri_lo_q);
      im_hi_q <= (PH_W + 1)'(ir_hi_q) - (PH_W + 1)'(ri_hi_q);
    end else begin
      re_lo_q <= (PL_W + 1)'(rr_lo_q) - (PL_W + 1)'(ii_lo_q);
      re_hi_q <= (PH_W + 1)'(rr_hi_q) - (PH_W + 1)'(ii_hi_q);
      im_lo_q <= (PL_W + 1)'(ir_lo_q) + (PL_W + 1)'(ri_lo_q);
      im_hi_q <= (PH_W + 1)'(ir_hi_q) + (PH_W + 1)'(ri_hi_q);
    end
  end

  // Add the two halves
  always_ff @(posedge clk_i) begin
    p_re_o <= (P_W'(re_hi_q) <<< LO_W) + P_W'(re_lo_q);
    p_im_o <= (P_W'(im_hi_q) <<< LO_W) + P_W'(im_lo_q);
  end

endmodule
