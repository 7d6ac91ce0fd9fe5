// Pipelined complex multiplier

`include "mg_assert.svh"

module mg_trk_cmul #(
    parameter  int unsigned A_W = 18,
    parameter  int unsigned B_W = 18,
    localparam int unsigned P_W = A_W + B_W + 1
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

  logic signed [A_W-1:0] a_re_q;
  logic signed [A_W-1:0] a_im_q;
  logic signed [B_W-1:0] b_re_q;
  logic signed [B_W-1:0] b_im_q;
  logic conj_q;
  logic conj_d1_q;
  logic conj_d2_q;
  logic signed [A_W+B_W-1:0] rr;
  logic signed [A_W+B_W-1:0] ii;
  logic signed [A_W+B_W-1:0] ri;
  logic signed [A_W+B_W-1:0] ir;

  // Register operands
  always_ff @(posedge clk_i) begin
    a_re_q <= a_re_i;
    a_im_q <= a_im_i;
    b_re_q <= b_re_i;
    b_im_q <= b_im_i;
    conj_q <= conj_b_i;
    conj_d1_q <= conj_q;
    conj_d2_q <= conj_d1_q;
  end

  mg_trk_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_rr (
      .clk_i(clk_i),
      .a_i  (a_re_q),
      .b_i  (b_re_q),
      .p_o  (rr)
  );

  mg_trk_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_ii (
      .clk_i(clk_i),
      .a_i  (a_im_q),
      .b_i  (b_im_q),
      .p_o  (ii)
  );

  mg_trk_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_ri (
      .clk_i(clk_i),
      .a_i  (a_re_q),
      .b_i  (b_im_q),
      .p_o  (ri)
  );

  mg_trk_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_ir (
      .clk_i(clk_i),
      .a_i  (a_im_q),
      .b_i  (b_re_q),
      .p_o  (ir)
  );

  // Combine, conjugating b where asked
  always_ff @(posedge clk_i) begin
    if (conj_d2_q) begin
      p_re_o <= P_W'(rr) + P_W'(ii);
      p_im_o <= P_W'(ir) - P_W'(ri);
    end else begin
      p_re_o <= P_W'(rr) - P_W'(ii);
      p_im_o <= P_W'(ir) + P_W'(ri);
    end
  end

endmodule
