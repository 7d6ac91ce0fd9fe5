// Second carrier estimate over an idle block

`include "mg_assert.svh"

module mg_trk_refine
  import mg_pkg::*;
  import mg_trk_tables_pkg::*;
  import mg_trk_known_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  mg_mod_e            modulation_i,
    input  logic               open_start_i,
    input  logic        [ 1:0] rotation_i,
    input  logic               sym_valid_i,
    input  mg_cplx_t           sym_i,
    output logic               refine_valid_o,
    output logic signed [31:0] refine_phase_o,
    output logic signed [31:0] refine_late_phase_o,
    output logic signed [31:0] refine_freq_o
);

  localparam int unsigned P_W = 16;
  localparam int unsigned S_W = 23;
  localparam int unsigned OP_W = 24;
  localparam int unsigned ACC_W = 50;
  localparam int unsigned ACC_LO_W = 25;
  localparam int unsigned Q_W = 24;
  // The angle unit keeps its adders within 32 bits at this width
  localparam int unsigned IN_W = 28;
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned LAGS = 64;

  // First known symbol N + H + 4 and window W for two and one bits per symbol
  localparam logic [INDEX_W-1:0] FIRST_QPSK = INDEX_W'(32 + 16 + 4);
  localparam logic [INDEX_W-1:0] FIRST_BPSK = INDEX_W'(64 + 32 + 4);
  localparam logic [INDEX_W-1:0] WINDOW_QPSK = INDEX_W'(252);
  localparam logic [INDEX_W-1:0] WINDOW_BPSK = INDEX_W'(508);

  // REFINE_GAIN and its products with W / 8 and 3 W / 8
  localparam logic signed [12:0] GAIN_QPSK = 13'sd2118;
  localparam logic signed [12:0] GAIN_BPSK = 13'sd2062;
  localparam logic signed [19:0] EIGHTH_QPSK = 20'sd66717;
  localparam logic signed [19:0] EIGHTH_BPSK = 20'sd130937;
  localparam logic signed [19:0] THREE_EIGHTHS_QPSK = 20'sd200151;
  localparam logic signed [19:0] THREE_EIGHTHS_BPSK = 20'sd392811;

  typedef enum logic [2:0] {
    IDLE,
    COLLECT,
    FREQ_ANGLE,
    ROTATE,
    PHASE_ANGLE
  } step_e;

  // Register the modulation, which changes only between bursts
  mg_mod_e modulation_q;
  logic bpsk;
  logic [INDEX_W-1:0] window;
  logic [INDEX_W-2:0] quarter_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulation_q <= MOD_BPSK;
    end else begin
      modulation_q <= modulation_i;
    end
  end

  assign bpsk = modulation_q == MOD_BPSK || modulation_q == MOD_DBPSK;
  assign window = bpsk ? WINDOW_BPSK : WINDOW_QPSK;
  assign quarter_last = bpsk ? (INDEX_W - 1)'(126) : (INDEX_W - 1)'(62);

  step_e step_q;
  logic [INDEX_W-1:0] count_q;
  logic [INDEX_W-1:0] known_index_q;
  logic [INDEX_W-2:0] quarter_count_q;
  logic [1:0] quarter_q;
  logic [1:0] rotation_q;
  logic last_q;

  // Look up the known symbol and turn it by the rotation
  logic [1:0] known_signs;
  logic signed [1:0] known_re;
  logic signed [1:0] known_im;
  logic signed [1:0] ref_re_q;
  logic signed [1:0] ref_im_q;

  always_comb begin
    unique case (modulation_q)
      MOD_BPSK: known_signs = KNOWN_BPSK[2*known_index_q+:2];
      MOD_QPSK: known_signs = KNOWN_QPSK[2*known_index_q+:2];
      MOD_DBPSK: known_signs = KNOWN_DBPSK[2*known_index_q+:2];
      default: known_signs = KNOWN_DQPSK[2*known_index_q+:2];
    endcase
    known_re = known_signs[1] ? -2'sd1 : 2'sd1;
    known_im = bpsk ? 2'sd0 : (known_signs[0] ? -2'sd1 : 2'sd1);
  end

  always_ff @(posedge clk_i) begin
    if (bpsk) begin
      ref_re_q <= rotation_q[0] ? -known_re : known_re;
      ref_im_q <= '0;
    end else begin
      unique case (rotation_q)
        2'd0: begin
          ref_re_q <= known_re;
          ref_im_q <= known_im;
        end
        2'd1: begin
          ref_re_q <= -known_im;
          ref_im_q <= known_re;
        end
        2'd2: begin
          ref_re_q <= -known_re;
          ref_im_q <= -known_im;
        end
        default: begin
          ref_re_q <= known_im;
          ref_im_q <= -known_re;
        end
      endcase
    end
  end

  // Form the product with the conjugate reference, halved and saturated
  logic take;
  logic signed [P_W+1:0] prod_re;
  logic signed [P_W+1:0] prod_im;
  logic signed [P_W-1:0] p_re_q;
  logic signed [P_W-1:0] p_im_q;
  logic p_valid_q;
  logic p_first_q;

  function automatic logic signed [P_W+1:0] signed_term(logic signed [15:0] x,
                                                        logic signed [1:0] sign);
    if (sign == 2'sd1) return (P_W + 2)'(x);
    if (sign == -2'sd1) return -(P_W + 2)'(x);
    return '0;
  endfunction

  function automatic logic signed [P_W-1:0] halve(logic signed [P_W+1:0] x);
    logic signed [P_W+1:0] half;
    half = x >>> 1;
    if (half > (P_W + 2)'(32767)) return P_W'(32767);
    if (half < -(P_W + 2)'(32767)) return -P_W'(32767);
    return P_W'(half);
  endfunction

  assign take = step_q == COLLECT && sym_valid_i;
  assign prod_re = signed_term(sym_i.re, ref_re_q) + signed_term(sym_i.im, ref_im_q);
  assign prod_im = signed_term(sym_i.im, ref_re_q) - signed_term(sym_i.re, ref_im_q);

  always_ff @(posedge clk_i) begin
    if (take) begin
      p_re_q <= halve(prod_re);
      p_im_q <= halve(prod_im);
      p_first_q <= count_q == '0;
    end
  end

  // Quarter sums
  logic signed [Q_W-1:0] quarter_sum_q;
  logic signed [Q_W-1:0] quarters_q[4];

  always_ff @(posedge clk_i) begin
    if (p_valid_q) begin
      if (quarter_count_q == quarter_last) begin
        quarters_q[quarter_q] <= quarter_sum_q + Q_W'(p_re_q);
        quarter_sum_q <= '0;
      end else begin
        quarter_sum_q <= (quarter_count_q == '0 ? '0 : quarter_sum_q) + Q_W'(p_re_q);
      end
    end
  end

  logic signed [Q_W-1:0] quarter_im_q;
  logic signed [Q_W-1:0] quarters_im_q[4];

  always_ff @(posedge clk_i) begin
    if (p_valid_q) begin
      if (quarter_count_q == quarter_last) begin
        quarters_im_q[quarter_q] <= quarter_im_q + Q_W'(p_im_q);
        quarter_im_q <= '0;
      end else begin
        quarter_im_q <= (quarter_count_q == '0 ? '0 : quarter_im_q) + Q_W'(p_im_q);
      end
    end
  end

  // Sums and differences of the quarter pairs about the centre
  logic signed [Q_W-1:0] inner_sum_re_q;
  logic signed [Q_W-1:0] inner_sum_im_q;
  logic signed [Q_W-1:0] inner_diff_re_q;
  logic signed [Q_W-1:0] inner_diff_im_q;
  logic signed [Q_W-1:0] outer_sum_re_q;
  logic signed [Q_W-1:0] outer_sum_im_q;
  logic signed [Q_W-1:0] outer_diff_re_q;
  logic signed [Q_W-1:0] outer_diff_im_q;

  always_ff @(posedge clk_i) begin
    inner_sum_re_q  <= quarters_q[1] + quarters_q[2];
    inner_sum_im_q  <= quarters_im_q[1] + quarters_im_q[2];
    inner_diff_re_q <= quarters_q[1] - quarters_q[2];
    inner_diff_im_q <= quarters_im_q[1] - quarters_im_q[2];
    outer_sum_re_q  <= quarters_q[0] + quarters_q[3];
    outer_sum_im_q  <= quarters_im_q[0] + quarters_im_q[3];
    outer_diff_re_q <= quarters_q[0] - quarters_q[3];
    outer_diff_im_q <= quarters_im_q[0] - quarters_im_q[3];
  end

  // Correlate the lags while collecting, then turn the quarter sums
  localparam int unsigned MUL_LATENCY = 3;

  logic [1:0] pass_q;
  logic signed [P_W-1:0] pass_a[4];
  logic signed [OP_W-1:0] pass_b[4];
  logic signed [P_W-1:0] cos1_q;
  logic signed [P_W-1:0] sin1_q;
  logic signed [P_W-1:0] cos3_q;
  logic signed [P_W-1:0] sin3_q;
  logic signed [P_W-1:0] sin1_neg_q;
  logic signed [P_W-1:0] sin3_neg_q;

  always_comb begin
    if (pass_q == 2'd1) begin
      pass_a = '{cos1_q, sin1_neg_q, cos1_q, sin1_q};
      pass_b = '{inner_sum_re_q, inner_diff_im_q, inner_sum_im_q, inner_diff_re_q};
    end else begin
      pass_a = '{cos3_q, sin3_neg_q, cos3_q, sin3_q};
      pass_b = '{outer_sum_re_q, outer_diff_im_q, outer_sum_im_q, outer_diff_re_q};
    end
  end

  // Take the angle of A from the top of the sum, then of X from the bits below
  logic [MUL_LATENCY+2:0] done_q;
  logic angle_out_valid;
  logic signed [ANGLE_W-1:0] angle;
  // The angle unit takes 28 bits of each sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  /* verilator lint_on UNUSEDSIGNAL */

  mg_lag_corr #(
      .P_W        (P_W),
      .S_W        (S_W),
      .DEPTH      (LAGS),
      .ACC_W      (ACC_W),
      .ACC_LO_W   (ACC_LO_W),
      .ANGLE_IN_W (IN_W),
      .ANGLE_W    (ANGLE_W),
      .OPERAND_REG(1'b0)
  ) u_lag (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (1'b0),
      .lags_i       (7'(LAGS)),
      .valid_i      (p_valid_q),
      .first_i      (p_first_q),
      .p_re_i       (p_re_q),
      .p_im_i       (p_im_q),
      .pass_valid_i (pass_q != '0),
      .pass_first_i (pass_q == 2'd1),
      .pass_a_i     (pass_a),
      .pass_b_i     (pass_b),
      .sum_re_o     (acc_re),
      .sum_im_o     (acc_im),
      .angle_valid_i(done_q[MUL_LATENCY+2]),
      .angle_other_i(step_q == PHASE_ANGLE),
      .other_re_i   (acc_re[IN_W+12:13]),
      .other_im_i   (acc_im[IN_W+12:13]),
      .angle_valid_o(angle_out_valid),
      .angle_o      (angle)
  );

  // F_r and the turns of the quarter sums, W F_r / 8 and 3 W F_r / 8
  logic signed [28:0] freq_product;
  // Only the top ten bits of a turn address the sine table
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [35:0] eighth_product;
  logic signed [35:0] three_eighths_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] freq_valid_q;

  mg_mult #(
      .A_W(ANGLE_W),
      .B_W(13)
  ) u_freq_mult (
      .clk_i(clk_i),
      .a_i  (angle),
      .b_i  (bpsk ? GAIN_BPSK : GAIN_QPSK),
      .p_o  (freq_product)
  );

  mg_mult #(
      .A_W(ANGLE_W),
      .B_W(20)
  ) u_eighth_mult (
      .clk_i(clk_i),
      .a_i  (angle),
      .b_i  (bpsk ? EIGHTH_BPSK : EIGHTH_QPSK),
      .p_o  (eighth_product)
  );

  mg_mult #(
      .A_W(ANGLE_W),
      .B_W(20)
  ) u_three_eighths_mult (
      .clk_i(clk_i),
      .a_i  (angle),
      .b_i  (bpsk ? THREE_EIGHTHS_BPSK : THREE_EIGHTHS_QPSK),
      .p_o  (three_eighths_product)
  );

  // Look up cosine and sine of both turns, as the carrier loop does
  function automatic logic signed [P_W-1:0] sine_of(logic [9:0] index, logic cosine);
    logic [7:0] addr;
    logic negative;
    if (cosine) begin
      addr = index[8] ? index[7:0] : ~index[7:0];
      negative = index[9] ^ index[8];
    end else begin
      addr = index[8] ? ~index[7:0] : index[7:0];
      negative = index[9];
    end
    return negative ? -P_W'(SINE_TABLE[addr]) : P_W'(SINE_TABLE[addr]);
  endfunction

  logic signed [31:0] freq_q;
  logic signed [31:0] half_span_q;
  logic signed [31:0] late_span_q;

  always_ff @(posedge clk_i) begin
    if (freq_valid_q[1]) begin
      freq_q <= 32'(freq_product);
      cos1_q <= sine_of(eighth_product[31:22], 1'b1);
      sin1_q <= sine_of(eighth_product[31:22], 1'b0);
      sin1_neg_q <= -sine_of(eighth_product[31:22], 1'b0);
      cos3_q <= sine_of(three_eighths_product[31:22], 1'b1);
      sin3_q <= sine_of(three_eighths_product[31:22], 1'b0);
      sin3_neg_q <= -sine_of(three_eighths_product[31:22], 1'b0);
    end

    // F_r (W + 5) / 2 for the phase, and one symbol more if the loop has
    // moved on before the estimate is done
    if (freq_valid_q[2]) begin
      half_span_q <= (freq_q <<< (bpsk ? 8 : 7)) + (freq_q >>> 1);
    end
    if (step_q == PHASE_ANGLE && !freq_valid_q[2]) begin
      late_span_q <= half_span_q + freq_q;
    end
  end

  // Step through the window and the two angles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= IDLE;
      count_q <= '0;
      known_index_q <= '0;
      quarter_count_q <= '0;
      quarter_q <= '0;
      rotation_q <= '0;
      last_q <= 1'b0;
      p_valid_q <= 1'b0;
      pass_q <= '0;
      done_q <= '0;
      freq_valid_q <= '0;
      refine_valid_o <= 1'b0;
      refine_phase_o <= '0;
      refine_late_phase_o <= '0;
      refine_freq_o <= '0;
    end else if (start_i) begin
      step_q <= IDLE;
      p_valid_q <= 1'b0;
      pass_q <= '0;
      done_q <= '0;
      freq_valid_q <= '0;
      refine_valid_o <= 1'b0;
    end else begin
      p_valid_q <= take;
      done_q <= {done_q[MUL_LATENCY+1:0], 1'b0};
      freq_valid_q <= {freq_valid_q[1:0], 1'b0};
      refine_valid_o <= 1'b0;
      pass_q <= (pass_q == 2'd1) ? 2'd2 : 2'd0;

      if (open_start_i) begin
        step_q <= COLLECT;
        count_q <= '0;
        known_index_q <= bpsk ? FIRST_BPSK : FIRST_QPSK;
        quarter_count_q <= '0;
        quarter_q <= '0;
        rotation_q <= rotation_i;
        last_q <= 1'b0;
      end

      // Count the products and the quarters
      if (take) begin
        count_q <= count_q + 1'b1;
        known_index_q <= known_index_q + 1'b1;
        last_q <= count_q == window - 1'b1;
      end
      if (p_valid_q) begin
        if (quarter_count_q == quarter_last) begin
          quarter_count_q <= '0;
          quarter_q <= quarter_q + 1'b1;
        end else begin
          quarter_count_q <= quarter_count_q + 1'b1;
        end
        if (last_q) begin
          step_q <= FREQ_ANGLE;
          done_q[0] <= 1'b1;
        end
      end

      // F_r two clocks after the angle of A, then the turned quarter sums
      if (step_q == FREQ_ANGLE && angle_out_valid) begin
        freq_valid_q[0] <= 1'b1;
      end
      if (step_q == FREQ_ANGLE && freq_valid_q[2]) begin
        step_q <= ROTATE;
        pass_q <= 2'd1;
      end
      if (step_q == ROTATE && pass_q == 2'd2) begin
        step_q <= PHASE_ANGLE;
        done_q[0] <= 1'b1;
      end
      if (step_q == PHASE_ANGLE && angle_out_valid) begin
        step_q <= IDLE;
        refine_valid_o <= 1'b1;
        refine_phase_o <= (32'(angle) <<< 16) + half_span_q;
        refine_late_phase_o <= (32'(angle) <<< 16) + late_span_q;
        refine_freq_o <= freq_q;
      end
    end
  end

  `MG_ASSERT_NEVER(symbol_during_sum, p_valid_q && sym_valid_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(open_while_busy, open_start_i && step_q != IDLE && step_q != COLLECT, clk_i,
                   rst_ni)

endmodule
