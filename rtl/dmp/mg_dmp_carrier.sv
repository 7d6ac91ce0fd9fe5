// Data-aided frequency and phase over a found marker

`include "mg_assert.svh"

module mg_dmp_carrier
  import mg_pkg::*;
  import mg_dmp_tables_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               start_i,
    input  mg_mod_e            modulation_i,
    input  logic        [ 1:0] bin_i,
    input  logic        [ 4:0] origin_i,
    input  logic               shift_i,
    output logic        [ 1:0] read_bin_o,
    output logic        [ 5:0] read_pos_o,
    input  logic signed [15:0] read_re_i,
    input  logic signed [15:0] read_im_i,
    output logic               done_o,
    output logic signed [31:0] freq_o,
    output logic signed [31:0] fine_o,
    output logic        [ 1:0] rotation_o
);

  localparam int unsigned PROD_W = 18;
  localparam int unsigned LAG_W = 23;
  localparam int unsigned SUM_W = 48;
  localparam int unsigned SUM_LO_W = 24;
  localparam int unsigned SEG_W = 21;
  localparam int unsigned TURNED_W = SEG_W + 17;
  localparam int unsigned TSUM_W = 44;
  localparam int unsigned TURN_LATENCY = (SEG_W > 18) ? 4 : 3;
  localparam int unsigned TSUM_LO_W = 22;
  localparam int unsigned ANGLE_IN_W = 28;
  localparam int unsigned ANGLE_LATENCY = ANGLE_W + 3;
  localparam logic signed [15:0] GAIN_SHORT = 16'sd8628;
  localparam logic signed [15:0] GAIN_LONG = 16'sd4457;

  typedef enum logic [3:0] {
    IDLE,
    PRODUCTS,
    LAG_DRAIN,
    LAG_ANGLE,
    GAIN,
    SEGMENTS,
    TURN_DRAIN,
    PHASE_ANGLE,
    PHASE,
    ROTATE,
    FINE
  } state_e;

  logic pair;
  logic [6:0] depth;
  logic [1:0] mod_index;

  assign pair = modulation_i == MOD_QPSK || modulation_i == MOD_DQPSK;
  assign depth = pair ? 7'd32 : 7'd64;
  assign mod_index = modulation_i;

  // Sequence the steps
  state_e state_q;
  logic [6:0] step_q;
  logic [5:0] shifts_q;
  logic [1:0] bin_q;
  logic [4:0] origin_q;
  logic read_valid_q;
  logic [6:0] read_step_q;
  logic lag_valid_q;
  logic lag_first_q;
  logic [5:0] lag_step_q;

  assign read_bin_o = bin_q;
  assign read_pos_o = 6'(depth - 7'd1 - step_q + 7'(shifts_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      step_q <= '0;
      shifts_q <= '0;
      bin_q <= '0;
      origin_q <= '0;
      read_valid_q <= 1'b0;
      read_step_q <= '0;
    end else if (clear_i) begin
      state_q <= IDLE;
      step_q <= '0;
      shifts_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= 1'b0;
      if (shift_i && state_q == PRODUCTS) shifts_q <= shifts_q + 6'd1;
      unique case (state_q)
        IDLE: begin
          if (start_i) begin
            state_q <= PRODUCTS;
            step_q <= '0;
            shifts_q <= '0;
            bin_q <= bin_i;
            origin_q <= origin_i;
          end
        end
        PRODUCTS: begin
          read_valid_q <= 1'b1;
          read_step_q <= step_q;
          step_q <= step_q + 7'd1;
          if (step_q == depth - 7'd1) begin
            state_q <= LAG_DRAIN;
            step_q  <= '0;
          end
        end
        LAG_DRAIN: begin
          step_q <= step_q + 7'd1;
          if (step_q == 7'd8) begin
            state_q <= LAG_ANGLE;
            step_q  <= '0;
          end
        end
        LAG_ANGLE: begin
          step_q <= step_q + 7'd1;
          if (step_q == 7'(ANGLE_LATENCY)) begin
            state_q <= GAIN;
            step_q  <= '0;
          end
        end
        GAIN: begin
          step_q <= step_q + 7'd1;
          if (step_q == 7'd2) begin
            state_q <= SEGMENTS;
            step_q  <= '0;
          end
        end
        SEGMENTS: begin
          step_q <= step_q + 7'd1;
          if (step_q == (depth >> 3) - 7'd1) begin
            state_q <= TURN_DRAIN;
            step_q  <= '0;
          end
        end
        TURN_DRAIN: begin
          step_q <= step_q + 7'd1;
          if (step_q == 7'd11) begin
            state_q <= PHASE_ANGLE;
            step_q  <= '0;
          end
        end
        PHASE_ANGLE: begin
          step_q <= step_q + 7'd1;
          if (step_q == 7'(ANGLE_LATENCY)) begin
            state_q <= PHASE;
            step_q  <= '0;
          end
        end
        PHASE:   state_q <= ROTATE;
        ROTATE:  state_q <= FINE;
        default: state_q <= IDLE;
      endcase
    end
  end

  // Remove the marker reference from each window symbol, oldest first
  logic signed [15:0] read_re_q;
  logic signed [15:0] read_im_q;
  logic signed [PROD_W-1:0] prod_re_q;
  logic signed [PROD_W-1:0] prod_im_q;

  always_ff @(posedge clk_i) begin
    if (state_q == PRODUCTS) begin
      read_re_q <= read_re_i;
      read_im_q <= read_im_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      logic [5:0] ref_pos;
      logic signed [PROD_W-1:0] u_re;
      logic signed [PROD_W-1:0] u_im;
      logic signed [PROD_W-1:0] s_re;
      logic signed [PROD_W-1:0] s_im;
      logic neg_re;
      logic neg_im;
      ref_pos = 6'(depth - 7'd1 - read_step_q);
      u_re = PROD_W'(read_re_q);
      u_im = PROD_W'(read_im_q);
      neg_re = MARKER_REF_RE[mod_index][ref_pos];
      neg_im = MARKER_REF_IM[mod_index][ref_pos];
      s_re = neg_re ? -u_re : u_re;
      s_im = neg_re ? -u_im : u_im;
      if (pair) begin
        prod_re_q <= s_re + (neg_im ? -u_im : u_im);
        prod_im_q <= s_im - (neg_im ? -u_re : u_re);
      end else begin
        prod_re_q <= s_re;
        prod_im_q <= s_im;
      end
    end
  end

  // Segment sums over eight products
  logic signed [SEG_W-1:0] seg_re_q[8];
  logic signed [SEG_W-1:0] seg_im_q[8];
  logic signed [SEG_W-1:0] seg_acc_re_q;
  logic signed [SEG_W-1:0] seg_acc_im_q;
  logic [5:0] lag_k;
  logic [5:0] lags_q;

  assign lag_k = lag_step_q;

  // Register the lag count, which selects a tap across the lag correlator
  always_ff @(posedge clk_i) begin
    lags_q <= pair ? 6'd16 : 6'd32;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_valid_q <= 1'b0;
      lag_first_q <= 1'b0;
      lag_step_q  <= '0;
    end else begin
      lag_valid_q <= read_valid_q && !clear_i;
      lag_first_q <= read_valid_q && read_step_q == '0;
      lag_step_q  <= read_step_q[5:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (lag_valid_q) begin
      if (lag_k[2:0] == 3'd0) begin
        seg_acc_re_q <= SEG_W'(prod_re_q);
        seg_acc_im_q <= SEG_W'(prod_im_q);
      end else begin
        seg_acc_re_q <= seg_acc_re_q + SEG_W'(prod_re_q);
        seg_acc_im_q <= seg_acc_im_q + SEG_W'(prod_im_q);
      end
      if (lag_k[2:0] == 3'd7) begin
        seg_re_q[lag_k[5:3]] <= seg_acc_re_q + SEG_W'(prod_re_q);
        seg_im_q[lag_k[5:3]] <= seg_acc_im_q + SEG_W'(prod_im_q);
      end
    end
  end

  // Correlate the lags, then take the angle of A and of the turned segment sums
  logic angle_valid;
  logic angle_done;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [ANGLE_W-1:0] lag_angle_q;
  logic signed [ANGLE_W-1:0] phase_angle_q;
  // Only the angle of the lag sum is used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] lag_sum_re;
  logic signed [SUM_W-1:0] lag_sum_im;
  logic signed [TSUM_W-1:0] turned_sum_re;
  logic signed [TSUM_W-1:0] turned_sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] no_pass_a[4];
  logic signed [LAG_W:0] no_pass_b[4];

  assign angle_valid = (state_q == LAG_ANGLE || state_q == PHASE_ANGLE) && step_q == '0;
  assign no_pass_a   = '{default: '0};
  assign no_pass_b   = '{default: '0};

  mg_lag_corr #(
      .P_W        (PROD_W),
      .S_W        (LAG_W),
      .DEPTH      (32),
      .ACC_W      (SUM_W),
      .ACC_LO_W   (SUM_LO_W),
      .ANGLE_IN_W (ANGLE_IN_W),
      .ANGLE_W    (ANGLE_W),
      .OPERAND_REG(1'b1)
  ) u_lag (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .lags_i       (lags_q),
      .valid_i      (lag_valid_q),
      .first_i      (lag_first_q),
      .p_re_i       (prod_re_q),
      .p_im_i       (prod_im_q),
      .pass_valid_i (1'b0),
      .pass_first_i (1'b0),
      .pass_a_i     (no_pass_a),
      .pass_b_i     (no_pass_b),
      .sum_re_o     (lag_sum_re),
      .sum_im_o     (lag_sum_im),
      .angle_valid_i(angle_valid),
      .angle_other_i(state_q != LAG_ANGLE),
      .other_re_i   (turned_sum_re[TSUM_W-1-:ANGLE_IN_W]),
      .other_im_i   (turned_sum_im[TSUM_W-1-:ANGLE_IN_W]),
      .angle_valid_o(angle_done),
      .angle_o      (angle)
  );

  always_ff @(posedge clk_i) begin
    if (angle_done && state_q == LAG_ANGLE) lag_angle_q <= angle;
    if (angle_done && state_q == PHASE_ANGLE) phase_angle_q <= angle;
  end

  // Turn each segment sum to the window centre by the residual frequency
  logic signed [31:0] residual_q;
  logic [TSUM_LO_W-1:0] turned_re_lo;
  logic [TSUM_W-TSUM_LO_W-1:0] turned_re_hi;
  logic [TSUM_LO_W-1:0] turned_im_lo;
  logic [TSUM_W-TSUM_LO_W-1:0] turned_im_hi;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [39:0] offset_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [7:0] offset_q;
  logic [1:0] offset_valid_q;
  logic [2:0] offset_seg_q[3];
  logic seg_turn_valid;
  logic signed [TURNED_W-1:0] seg_turned_re[2];
  logic signed [TURNED_W-1:0] seg_turned_im[2];
  logic [TURN_LATENCY+1:0] turn_first_q;

  assign turned_sum_re = $signed({turned_re_hi, turned_re_lo});
  assign turned_sum_im = $signed({turned_im_hi, turned_im_lo});

  // The offset of segment s from the window centre is 8 s + 4 - N / 2
  // symbols. Step it along with the segments, so that the multiplier starts
  // from a flop.
  always_ff @(posedge clk_i) begin
    if (state_q == SEGMENTS) offset_q <= offset_q + 8'sd8;
    else offset_q <= 8'sd4 - 8'(depth >> 1);
  end

  mg_mult #(
      .A_W(32),
      .B_W(8)
  ) u_offset (
      .clk_i(clk_i),
      .a_i  (residual_q),
      .b_i  (offset_q),
      .p_o  (offset_phase)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= '0;
      turn_first_q   <= '0;
    end else begin
      offset_valid_q <= {offset_valid_q[0], state_q == SEGMENTS && !clear_i};
      turn_first_q   <= {turn_first_q[TURN_LATENCY:0], state_q == SEGMENTS && step_q == '0};
    end
  end

  always_ff @(posedge clk_i) begin
    offset_seg_q[0] <= step_q[2:0];
    offset_seg_q[1] <= offset_seg_q[0];
    offset_seg_q[2] <= offset_seg_q[1];
  end

  mg_dmp_turn #(
      .IN_W(SEG_W)
  ) u_seg_turn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(offset_valid_q[1]),
      .re_i   (seg_re_q[offset_seg_q[1]]),
      .im_i   (seg_im_q[offset_seg_q[1]]),
      .phase_i(offset_phase[31:0]),
      .valid_o(seg_turn_valid),
      .re_terms_o(seg_turned_re),
      .im_terms_o(seg_turned_im)
  );

  mg_split_acc #(
      .W     (TSUM_W),
      .LO_W  (TSUM_LO_W),
      .ADD_W (TURNED_W),
      .SIGNED(1'b1)
  ) u_turned_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(seg_turn_valid),
      .first_i(turn_first_q[TURN_LATENCY+1]),
      .a_i    (seg_turned_re[0]),
      .b_i    (seg_turned_re[1]),
      .lo_o   (turned_re_lo),
      .hi_o   (turned_re_hi)
  );

  mg_split_acc #(
      .W     (TSUM_W),
      .LO_W  (TSUM_LO_W),
      .ADD_W (TURNED_W),
      .SIGNED(1'b1)
  ) u_turned_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(seg_turn_valid),
      .first_i(turn_first_q[TURN_LATENCY+1]),
      .a_i    (seg_turned_im[0]),
      .b_i    (seg_turned_im[1]),
      .lo_o   (turned_im_lo),
      .hi_o   (turned_im_hi)
  );

  // Residual frequency from the angle of the lag sum
  logic signed [31:0] residual_product;

  mg_mult #(
      .A_W(16),
      .B_W(16)
  ) u_gain (
      .clk_i(clk_i),
      .a_i  (lag_angle_q),
      .b_i  (pair ? GAIN_SHORT : GAIN_LONG),
      .p_o  (residual_product)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == GAIN && step_q == 7'd2) residual_q <= residual_product;
  end

  // Phase at the last marker symbol, its rotation and the fine phase
  logic [31:0] half_span_q;
  logic [31:0] theta_q;
  logic [31:0] bin_turn;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [33:0] span;
  logic [31:0] nearest;
  /* verilator lint_on UNUSEDSIGNAL */

  assign span = pair ? (34'(residual_q) <<< 5) - 34'(residual_q)
      : (34'(residual_q) <<< 6) - 34'(residual_q);

  assign nearest = theta_q + (pair ? 32'h2000_0000 : 32'h4000_0000);

  always_comb begin
    unique case (bin_q)
      2'd1: bin_turn = {origin_q, 27'd0};
      2'd2: bin_turn = -{origin_q, 27'd0};
      default: bin_turn = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PHASE_ANGLE) begin
      half_span_q <= span[32:1];
    end
    if (state_q == PHASE) begin
      theta_q <= {phase_angle_q, 16'd0} + bin_turn + half_span_q;
    end
    if (state_q == ROTATE) begin
      rotation_o <= pair ? nearest[31:30] : {1'b0, nearest[31]};
      freq_o <= residual_q + ((bin_q == 2'd1) ? 32'sh0800_0000
          : (bin_q == 2'd2) ? -32'sh0800_0000 : 32'sd0);
    end
    if (state_q == FINE) begin
      fine_o <= $signed(theta_q - (pair ? {rotation_o, 30'd0} : {rotation_o[0], 31'd0}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= state_q == FINE && !clear_i;
    end
  end

  `MG_ASSERT_NEVER(start_while_busy, start_i && state_q != IDLE, clk_i, rst_ni)
  `MG_ASSERT_NEVER(window_overrun,
                   state_q == PRODUCTS && 7'(shifts_q) + depth - 7'd1 - step_q > 7'd63, clk_i,
                   rst_ni)

endmodule
