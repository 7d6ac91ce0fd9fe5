// Symbol front end and differential decoder

`include "mg_assert.svh"

module mg_dmp_front
  import mg_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               qpsk_i,
    input  logic               sym_valid_i,
    input  mg_cplx_t           sym_i,
    output logic               valid_o,
    output logic signed [15:0] comp_re_o,
    output logic signed [15:0] comp_im_o,
    output logic signed [15:0] diff0_o,
    output logic signed [15:0] diff1_o
);

  localparam int unsigned W = 19;

  // Form each sum or difference and its negation side by side, so that no
  // negation waits for the sign
  function automatic logic signed [W-1:0] abs_sum(logic signed [W-1:0] a, logic signed [W-1:0] b);
    logic signed [W-1:0] sum;
    sum = a + b;
    return sum[W-1] ? -a - b : sum;
  endfunction

  function automatic logic signed [W-1:0] abs_diff(logic signed [W-1:0] a, logic signed [W-1:0] b);
    logic signed [W-1:0] diff;
    diff = a - b;
    return diff[W-1] ? b - a : diff;
  endfunction

  function automatic logic signed [W-1:0] max_w(logic signed [W-1:0] a, logic signed [W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic signed [15:0] sat16(logic signed [W-1:0] value);
    if (value > W'(32767)) begin
      return 16'sd32767;
    end else if (value < -W'(32768)) begin
      return -16'sd32768;
    end
    return 16'(value);
  endfunction

  logic valid_q;
  logic metric_valid_q;
  mg_cplx_t cur_q;
  logic signed [15:0] prev_re_q;
  logic signed [W-1:0] cur_sum_q;
  logic signed [W-1:0] cur_diff_q;
  logic signed [W-1:0] prev_sum_q;
  logic signed [W-1:0] prev_diff_q;
  logic signed [W-1:0] m0_q;
  logic signed [W-1:0] m1_q;
  logic signed [W-1:0] m2_q;
  logic signed [W-1:0] m3_q;
  logic signed [W-1:0] p;
  logic signed [W-1:0] q;
  logic signed [W-1:0] p_prev;
  logic signed [W-1:0] q_prev;
  logic signed [15:0] comp_re_q;
  logic signed [15:0] comp_im_q;

  // Keep the current and the previous symbol, with the QPSK pair sums of each
  // formed as the symbol arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      metric_valid_q <= 1'b0;
      valid_o <= 1'b0;
      cur_q <= '0;
      prev_re_q <= '0;
      cur_sum_q <= '0;
      cur_diff_q <= '0;
      prev_sum_q <= '0;
      prev_diff_q <= '0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      metric_valid_q <= 1'b0;
      valid_o <= 1'b0;
      cur_q <= '0;
      prev_re_q <= '0;
      cur_sum_q <= '0;
      cur_diff_q <= '0;
      prev_sum_q <= '0;
      prev_diff_q <= '0;
    end else begin
      valid_q <= sym_valid_i;
      metric_valid_q <= valid_q;
      valid_o <= metric_valid_q;
      if (sym_valid_i) begin
        cur_q <= sym_i;
        prev_re_q <= cur_q.re;
        cur_sum_q <= W'(sym_i.re) + W'(sym_i.im);
        cur_diff_q <= W'(sym_i.im) - W'(sym_i.re);
        prev_sum_q <= cur_sum_q;
        prev_diff_q <= cur_diff_q;
      end
    end
  end

  // Pair metrics of the four phase steps
  always_comb begin
    if (qpsk_i) begin
      p      = cur_sum_q;
      q      = cur_diff_q;
      p_prev = prev_sum_q;
      q_prev = prev_diff_q;
    end else begin
      p      = W'(cur_q.re);
      q      = '0;
      p_prev = W'(prev_re_q);
      q_prev = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      m0_q <= max_w(abs_sum(p_prev, p), abs_sum(q_prev, q));
      m1_q <= max_w(abs_sum(p_prev, q), abs_diff(q_prev, p));
      m2_q <= max_w(abs_diff(p_prev, p), abs_diff(q_prev, q));
      m3_q <= max_w(abs_diff(p_prev, q), abs_sum(q_prev, p));
      comp_re_q <= cur_q.re;
      comp_im_q <= qpsk_i ? cur_q.im : '0;
    end
  end

  // Half the max-log differences, one per bit. Every difference that a
  // maximum can pick is formed and saturated beside the comparisons, so that
  // neither a subtraction nor a saturation waits for a comparison.
  logic signed [15:0] half01;
  logic signed [15:0] half02;
  logic signed [15:0] half03;
  logic signed [15:0] half12;
  logic signed [15:0] half13;
  logic signed [15:0] half31;
  logic signed [15:0] half32;
  logic signed [15:0] diff0;
  logic signed [15:0] diff1;
  logic               m0_over_m1;
  logic               m2_over_m3;
  logic               m0_over_m3;
  logic               m1_over_m2;

  assign half01 = sat16((m0_q - m1_q) >>> 1);
  assign half02 = sat16((m0_q - m2_q) >>> 1);
  assign half03 = sat16((m0_q - m3_q) >>> 1);
  assign half12 = sat16((m1_q - m2_q) >>> 1);
  assign half13 = sat16((m1_q - m3_q) >>> 1);
  assign half31 = sat16((m3_q - m1_q) >>> 1);
  assign half32 = sat16((m3_q - m2_q) >>> 1);
  assign m0_over_m1 = m0_q > m1_q;
  assign m2_over_m3 = m2_q > m3_q;
  assign m0_over_m3 = m0_q > m3_q;
  assign m1_over_m2 = m1_q > m2_q;

  always_comb begin
    if (qpsk_i) begin
      if (m0_over_m1) begin
        diff0 = m2_over_m3 ? half02 : half03;
      end else begin
        diff0 = m2_over_m3 ? half12 : half13;
      end
      if (m0_over_m3) begin
        diff1 = m1_over_m2 ? half01 : half02;
      end else begin
        diff1 = m1_over_m2 ? half31 : half32;
      end
    end else begin
      diff0 = half02;
      diff1 = '0;
    end
  end

  // Register the outputs, so that the header and the LLR paths start from flops
  always_ff @(posedge clk_i) begin
    if (metric_valid_q) begin
      diff0_o   <= diff0;
      diff1_o   <= diff1;
      comp_re_o <= comp_re_q;
      comp_im_o <= comp_im_q;
    end
  end

  `MG_ASSERT_NEVER(symbols_too_close, sym_valid_i && (valid_q || metric_valid_q || valid_o), clk_i,
                   rst_ni)

endmodule
