// Marker search over three frequency bins

`include "mg_assert.svh"

module mg_dmp_search
  import mg_pkg::*;
  import mg_dmp_tables_pkg::*;
#(
    parameter  int unsigned THRESHOLD_W = 4,
    localparam int unsigned BINS        = 3,
    localparam int unsigned DEPTH       = 64,
    localparam int unsigned SEG_W       = 21,
    localparam int unsigned METRIC_W    = 24,
    localparam int unsigned COHERENT_W  = 24
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  mg_mod_e                         modulation_i,
    input  mg_mod_e                         modulation_next_i,
    input  logic        [  THRESHOLD_W-1:0] threshold_i,
    input  logic                            sym_valid_i,
    input  mg_cplx_t                        sym_i,
    output logic                            done_o,
    output logic                            found_o,
    output logic        [              1:0] rotation_o,
    output logic        [              1:0] bin_o,
    output logic        [LOAD_SYMBOL_W-1:0] symbol_o,
    output logic        [LOAD_SYMBOL_W-1:0] count_o,
    input  logic        [              1:0] read_bin_i,
    input  logic        [              5:0] read_pos_i,
    output logic signed [             15:0] read_re_o,
    output logic signed [             15:0] read_im_o,
    input  logic        [              5:0] feed_pos_i,
    output mg_cplx_t                        feed_o
);

  localparam int unsigned LANES = 16;
  localparam int unsigned SEGMENTS = 2;
  localparam int unsigned PROD_W = 18;
  localparam int unsigned QUAD_W = 20;
  localparam int unsigned MAG_W = 21;
  localparam int unsigned SQUARE_W = 48;
  localparam int unsigned POWER_W = 39;
  localparam int unsigned POWER_LO_W = 20;
  localparam int unsigned ENERGY_W = 34;
  localparam int unsigned HALF_W = SQUARE_W / 2;
  localparam int unsigned STEPS = 14;

  logic pair;
  logic [6:0] depth;

  assign pair = modulation_i == MOD_QPSK || modulation_i == MOD_DQPSK;
  assign depth = pair ? 7'd32 : 7'd64;

  // Count symbols and the window fill since the last clear
  logic [LOAD_SYMBOL_W-1:0] count_q;
  logic [6:0] fill_q;
  logic [STEPS-1:0] step_q;
  logic filled_q;
  logic init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      fill_q   <= '0;
      step_q   <= '0;
      filled_q <= 1'b0;
      symbol_o <= '0;
      init_q   <= 1'b1;
    end else begin
      init_q <= 1'b0;
      if (clear_i) begin
        count_q  <= '0;
        fill_q   <= '0;
        step_q   <= '0;
        filled_q <= 1'b0;
      end else begin
        step_q <= {step_q[STEPS-2:0], sym_valid_i};
        if (sym_valid_i) begin
          count_q  <= count_q + 1'b1;
          symbol_o <= count_q;
          filled_q <= fill_q + 7'd1 >= depth;
          if (fill_q < 7'(DEPTH)) fill_q <= fill_q + 7'd1;
        end
      end
    end
  end

  // Turn the new symbol by the rotor of bins +1 and -1
  logic signed [15:0] rotor_cos;
  logic signed [15:0] rotor_sin;
  logic signed [31:0] re_cos;
  logic signed [31:0] im_sin;
  logic signed [31:0] im_cos;
  logic signed [31:0] re_sin;

  // Look the rotor up a symbol ahead, so that the multipliers start from flops
  logic [THRESHOLD_W-1:0] threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotor_cos   <= ROT_COS_TABLE[0];
      rotor_sin   <= ROT_SIN_TABLE[0];
      threshold_q <= '0;
    end else begin
      threshold_q <= threshold_i;
      if (clear_i) begin
        rotor_cos <= ROT_COS_TABLE[0];
        rotor_sin <= ROT_SIN_TABLE[0];
      end else begin
        rotor_cos <= ROT_COS_TABLE[count_q[4:0]+5'(sym_valid_i)];
        rotor_sin <= ROT_SIN_TABLE[count_q[4:0]+5'(sym_valid_i)];
      end
    end
  end

  mg_mult #(
      .A_W   (16),
      .B_W   (16),
      .STAGES(3)
  ) u_re_cos (
      .clk_i(clk_i),
      .a_i  (sym_i.re),
      .b_i  (rotor_cos),
      .p_o  (re_cos)
  );

  mg_mult #(
      .A_W   (16),
      .B_W   (16),
      .STAGES(3)
  ) u_im_sin (
      .clk_i(clk_i),
      .a_i  (sym_i.im),
      .b_i  (rotor_sin),
      .p_o  (im_sin)
  );

  mg_mult #(
      .A_W   (16),
      .B_W   (16),
      .STAGES(3)
  ) u_im_cos (
      .clk_i(clk_i),
      .a_i  (sym_i.im),
      .b_i  (rotor_cos),
      .p_o  (im_cos)
  );

  mg_mult #(
      .A_W   (16),
      .B_W   (16),
      .STAGES(3)
  ) u_re_sin (
      .clk_i(clk_i),
      .a_i  (sym_i.re),
      .b_i  (rotor_sin),
      .p_o  (re_sin)
  );

  function automatic logic signed [15:0] round_turned(logic signed [32:0] value);
    logic signed [32:0] shifted;
    shifted = (value + 33'sd8192) >>> 14;
    if (shifted > 33'sd32767) return 16'sd32767;
    if (shifted < -33'sd32768) return -16'sd32768;
    return 16'(shifted);
  endfunction

  // Keep the window of every bin, newest first
  logic signed [15:0] window_re_q[BINS][DEPTH];
  logic signed [15:0] window_im_q[BINS][DEPTH];

  always_ff @(posedge clk_i) begin
    if (sym_valid_i && !clear_i) begin
      for (int b = 0; b < BINS; b++) begin
        for (int k = 1; k < DEPTH; k++) begin
          window_re_q[b][k] <= window_re_q[b][k-1];
          window_im_q[b][k] <= window_im_q[b][k-1];
        end
      end
      window_re_q[0][0] <= sym_i.re;
      window_im_q[0][0] <= sym_i.im;
    end
    if (step_q[2]) begin
      window_re_q[1][0] <= round_turned(33'(re_cos) + 33'(im_sin));
      window_im_q[1][0] <= round_turned(33'(im_cos) - 33'(re_sin));
      window_re_q[2][0] <= round_turned(33'(re_cos) - 33'(im_sin));
      window_im_q[2][0] <= round_turned(33'(im_cos) + 33'(re_sin));
    end
  end

  // Read ports for the estimate and for the symbols on their way to the demapper
  assign count_o   = count_q;
  assign read_re_o = window_re_q[read_bin_i][read_pos_i];
  assign read_im_o = window_im_q[read_bin_i][read_pos_i];
  assign feed_o.re = window_re_q[0][feed_pos_i];
  assign feed_o.im = window_im_q[0][feed_pos_i];

  // Issue the groups of sixteen symbols, the newest group last, once its
  // turned symbols are in
  logic issue;
  logic issue_first;
  logic [1:0] next_group;

  assign issue = step_q[0] || step_q[1] || step_q[2] || step_q[3];
  assign issue_first = step_q[0];

  always_comb begin
    next_group = 2'd0;
    if (sym_valid_i) next_group = 2'd1;
    else if (step_q[0]) next_group = 2'd2;
    else if (step_q[1]) next_group = 2'd3;
  end

  // Look up the group and the reference signs of every lane a clock ahead, so
  // that the wide read of the window starts from flops. The lookup takes the
  // modulation that modulation_i will have in the next clock, which differs
  // from it in the clock after reset. Each lane keeps its own copy of the
  // modulation in its sign flags, to spare one flop the fanout of every
  // product.
  logic pair_next;
  logic [6:0] depth_next;
  logic [1:0] mod_index_next;
  logic [1:0] group_q;
  logic [LANES-1:0] neg_re_q;
  logic [LANES-1:0] pair_add_q;
  logic [LANES-1:0] pair_sub_q;
  logic [LANES-1:0] lane_on_q;

  assign pair_next = modulation_next_i == MOD_QPSK || modulation_next_i == MOD_DQPSK;
  assign depth_next = pair_next ? 7'd32 : 7'd64;
  assign mod_index_next = modulation_next_i;

  always_ff @(posedge clk_i) begin
    group_q <= next_group;
    for (int i = 0; i < LANES; i++) begin
      logic neg_im;
      neg_im = MARKER_REF_IM[mod_index_next][{next_group, 4'(i)}];
      neg_re_q[i]   <= MARKER_REF_RE[mod_index_next][{next_group, 4'(i)}];
      pair_add_q[i] <= pair_next && !neg_im;
      pair_sub_q[i] <= pair_next && neg_im;
      lane_on_q[i]  <= 7'({next_group, 4'(i)}) < depth_next;
    end
  end

  // Remove the marker reference. Each negation is an inversion with its
  // increment folded into the sum, and the cross term is zero for one bit
  // per symbol.
  logic signed [PROD_W-1:0] prod_re_q[BINS][LANES];
  logic signed [PROD_W-1:0] prod_im_q[BINS][LANES];

  always_ff @(posedge clk_i) begin
    if (issue) begin
      for (int b = 0; b < BINS; b++) begin
        for (int i = 0; i < LANES; i++) begin
          logic [PROD_W-1:0] u_re;
          logic [PROD_W-1:0] u_im;
          logic [PROD_W-1:0] flip_re;
          logic [PROD_W-1:0] cross_on;
          u_re = PROD_W'(window_re_q[b][{group_q, 4'(i)}]);
          u_im = PROD_W'(window_im_q[b][{group_q, 4'(i)}]);
          flip_re = {PROD_W{neg_re_q[i]}};
          cross_on = {PROD_W{pair_add_q[i] || pair_sub_q[i]}};
          if (!lane_on_q[i]) begin
            prod_re_q[b][i] <= '0;
            prod_im_q[b][i] <= '0;
          end else begin
            prod_re_q[b][i] <= (u_re ^ flip_re) + ((u_im & cross_on) ^ {PROD_W{pair_sub_q[i]}})
                + PROD_W'(neg_re_q[i]) + PROD_W'(pair_sub_q[i]);
            prod_im_q[b][i] <= (u_im ^ flip_re) + ((u_re & cross_on) ^ {PROD_W{pair_add_q[i]}})
                + PROD_W'(neg_re_q[i]) + PROD_W'(pair_add_q[i]);
          end
        end
      end
    end
  end

  // Add the products of each segment in two steps
  logic signed [QUAD_W-1:0] quad_re_q[BINS][SEGMENTS][2];
  logic signed [QUAD_W-1:0] quad_im_q[BINS][SEGMENTS][2];
  logic signed [SEG_W-1:0] seg_re_q[BINS][SEGMENTS];
  logic signed [SEG_W-1:0] seg_im_q[BINS][SEGMENTS];
  logic [SEG_W-1:0] abs_re_q[BINS][SEGMENTS];
  logic [SEG_W-1:0] abs_im_q[BINS][SEGMENTS];
  logic [SEG_W-1:0] larger_q[BINS][SEGMENTS];
  logic [SEG_W-1:0] smaller_q[BINS][SEGMENTS];
  logic [MAG_W-1:0] mag_q[BINS][SEGMENTS];
  logic [4:0] valid_q;
  logic [4:0] first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      first_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], issue};
      first_q <= {first_q[3:0], issue && issue_first};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BINS; b++) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        if (valid_q[0]) begin
          for (int h = 0; h < 2; h++) begin
            quad_re_q[b][s][h] <= QUAD_W'(prod_re_q[b][8*s+4*h])
                + QUAD_W'(prod_re_q[b][8*s+4*h+1]) + QUAD_W'(prod_re_q[b][8*s+4*h+2])
                + QUAD_W'(prod_re_q[b][8*s+4*h+3]);
            quad_im_q[b][s][h] <= QUAD_W'(prod_im_q[b][8*s+4*h])
                + QUAD_W'(prod_im_q[b][8*s+4*h+1]) + QUAD_W'(prod_im_q[b][8*s+4*h+2])
                + QUAD_W'(prod_im_q[b][8*s+4*h+3]);
          end
        end

        // Form each sum and its negation side by side
        if (valid_q[1]) begin
          logic signed [SEG_W-1:0] sum_re;
          logic signed [SEG_W-1:0] sum_im;
          sum_re = SEG_W'(quad_re_q[b][s][0]) + SEG_W'(quad_re_q[b][s][1]);
          sum_im = SEG_W'(quad_im_q[b][s][0]) + SEG_W'(quad_im_q[b][s][1]);
          seg_re_q[b][s] <= sum_re;
          seg_im_q[b][s] <= sum_im;
          abs_re_q[b][s] <= sum_re[SEG_W-1]
              ? -SEG_W'(quad_re_q[b][s][0]) - SEG_W'(quad_re_q[b][s][1]) : sum_re;
          abs_im_q[b][s] <= sum_im[SEG_W-1]
              ? -SEG_W'(quad_im_q[b][s][0]) - SEG_W'(quad_im_q[b][s][1]) : sum_im;
        end

        // Order the parts, then approximate the magnitude
        if (valid_q[2]) begin
          larger_q[b][s] <= (abs_re_q[b][s] >= abs_im_q[b][s]) ? abs_re_q[b][s] : abs_im_q[b][s];
          smaller_q[b][s] <= (abs_re_q[b][s] >= abs_im_q[b][s]) ? abs_im_q[b][s] : abs_re_q[b][s];
        end
        if (valid_q[3]) begin
          mag_q[b][s] <= MAG_W'(larger_q[b][s]) + MAG_W'(smaller_q[b][s] >> 2)
              + MAG_W'(smaller_q[b][s] >> 3);
        end
      end
    end
  end

  // Sum the segment magnitudes of each bin and the coherent sum of bin 0
  logic [METRIC_W-1:0] metric_q[BINS];
  logic signed [COHERENT_W-1:0] coherent_re_q;
  logic signed [COHERENT_W-1:0] coherent_im_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      coherent_re_q <= (first_q[2] ? '0 : coherent_re_q) + COHERENT_W'(seg_re_q[0][0])
          + COHERENT_W'(seg_re_q[0][1]);
      coherent_im_q <= (first_q[2] ? '0 : coherent_im_q) + COHERENT_W'(seg_im_q[0][0])
          + COHERENT_W'(seg_im_q[0][1]);
    end
    if (valid_q[4]) begin
      for (int b = 0; b < BINS; b++) begin
        metric_q[b] <= (first_q[4] ? '0 : metric_q[b]) + METRIC_W'(mag_q[b][0])
            + METRIC_W'(mag_q[b][1]);
      end
    end
  end

  // Window power, a running sum of the new symbol's energy less the leaving one's
  logic signed [31:0] new_re_sq;
  logic signed [31:0] new_im_sq;
  logic signed [31:0] old_re_sq;
  logic signed [31:0] old_im_sq;
  logic signed [15:0] old_re;
  logic signed [15:0] old_im;
  logic signed [ENERGY_W-1:0] energy_new_q;
  logic signed [ENERGY_W-1:0] energy_old_q;
  logic [2:0] leave_d_q;
  logic power_valid;
  logic [POWER_LO_W-1:0] power_lo;
  logic [POWER_W-POWER_LO_W-1:0] power_hi;
  logic signed [POWER_W-1:0] power;

  logic signed [15:0] new_re_q;
  logic signed [15:0] new_im_q;

  // Square from flops, a clock after the symbol
  always_ff @(posedge clk_i) begin
    if (sym_valid_i) begin
      new_re_q <= sym_i.re;
      new_im_q <= sym_i.im;
      old_re   <= pair ? window_re_q[0][31] : window_re_q[0][63];
      old_im   <= pair ? window_im_q[0][31] : window_im_q[0][63];
    end
  end

  mg_mult #(
      .A_W(16),
      .B_W(16)
  ) u_new_re_sq (
      .clk_i(clk_i),
      .a_i  (new_re_q),
      .b_i  (new_re_q),
      .p_o  (new_re_sq)
  );

  mg_mult #(
      .A_W(16),
      .B_W(16)
  ) u_new_im_sq (
      .clk_i(clk_i),
      .a_i  (new_im_q),
      .b_i  (new_im_q),
      .p_o  (new_im_sq)
  );

  mg_mult #(
      .A_W(16),
      .B_W(16)
  ) u_old_re_sq (
      .clk_i(clk_i),
      .a_i  (old_re),
      .b_i  (old_re),
      .p_o  (old_re_sq)
  );

  mg_mult #(
      .A_W(16),
      .B_W(16)
  ) u_old_im_sq (
      .clk_i(clk_i),
      .a_i  (old_im),
      .b_i  (old_im),
      .p_o  (old_im_sq)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_d_q <= '0;
    end else begin
      leave_d_q <= {leave_d_q[1:0], sym_valid_i && fill_q >= depth};
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q[2]) begin
      energy_new_q <= ENERGY_W'(new_re_sq) + ENERGY_W'(new_im_sq);
      energy_old_q <= leave_d_q[2] ? -(ENERGY_W'(old_re_sq) + ENERGY_W'(old_im_sq)) : '0;
    end
  end

  // The first add after reset or a clear starts the sum from zero
  assign power_valid = clear_i || init_q || step_q[3];

  mg_split_acc #(
      .W     (POWER_W),
      .LO_W  (POWER_LO_W),
      .ADD_W (ENERGY_W),
      .SIGNED(1'b1)
  ) u_power (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(power_valid),
      .first_i(clear_i || init_q),
      .a_i    ((clear_i || init_q) ? '0 : energy_new_q),
      .b_i    ((clear_i || init_q) ? '0 : energy_old_q),
      .lo_o   (power_lo),
      .hi_o   (power_hi)
  );

  assign power = {power_hi, power_lo};

  // Threshold times power, ready long before the metric
  //
  // The product takes four clocks because its 48-bit sum missed the clock in
  // one. The power is complete at step 5 and the bound at step 9, still
  // before the compare at step 12, so no other operand is delayed.
  logic signed [POWER_W+8:0] bound;

  mg_mult #(
      .A_W   (POWER_W + 1),
      .B_W   (8),
      .STAGES(4)
  ) u_bound (
      .clk_i(clk_i),
      .a_i  ((POWER_W + 1)'(power)),
      .b_i  ($signed(8'(threshold_q))),
      .p_o  (bound)
  );

  // Square the metric of every bin
  logic [2*METRIC_W-1:0] square[BINS];

  for (genvar b = 0; b < BINS; b++) begin : g_square
    mg_dmp_square #(
        .IN_W(METRIC_W)
    ) u_square (
        .clk_i(clk_i),
        .a_i  (metric_q[b]),
        .p_o  (square[b])
    );
  end

  // Compare each square with the bound in two halves, then decide
  logic [BINS-1:0] high_above_q;
  logic [BINS-1:0] high_equal_q;
  logic [BINS-1:0] low_reach_q;
  logic [BINS-1:0] nonzero_q;

  // A window of exact zeros meets any bound, so a metric of zero never counts
  always_ff @(posedge clk_i) begin
    if (step_q[12]) begin
      for (int b = 0; b < BINS; b++) begin
        high_above_q[b] <= square[b][SQUARE_W-1:HALF_W] > bound[SQUARE_W-1:HALF_W];
        high_equal_q[b] <= square[b][SQUARE_W-1:HALF_W] == bound[SQUARE_W-1:HALF_W];
        low_reach_q[b]  <= square[b][HALF_W-1:0] >= bound[HALF_W-1:0];
        nonzero_q[b]    <= square[b] != '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o  <= 1'b0;
      found_o <= 1'b0;
    end else if (clear_i) begin
      done_o  <= 1'b0;
      found_o <= 1'b0;
    end else begin
      done_o  <= step_q[13];
      found_o <= step_q[13] && filled_q
                 && |((high_above_q | (high_equal_q & low_reach_q)) & nonzero_q);
    end
  end

  // Pick the first bin of the largest metric, and the rotation of bin 0
  always_ff @(posedge clk_i) begin
    if (step_q[9]) begin
      if (metric_q[0] >= metric_q[1] && metric_q[0] >= metric_q[2]) bin_o <= 2'd0;
      else if (metric_q[1] >= metric_q[2]) bin_o <= 2'd1;
      else bin_o <= 2'd2;
    end
    if (step_q[9]) begin
      logic [COHERENT_W-1:0] abs_re;
      logic [COHERENT_W-1:0] abs_im;
      abs_re = coherent_re_q[COHERENT_W-1] ? -coherent_re_q : coherent_re_q;
      abs_im = coherent_im_q[COHERENT_W-1] ? -coherent_im_q : coherent_im_q;
      if (!pair) rotation_o <= {1'b0, coherent_re_q[COHERENT_W-1]};
      else if (abs_re >= abs_im) rotation_o <= coherent_re_q[COHERENT_W-1] ? 2'd2 : 2'd0;
      else rotation_o <= coherent_im_q[COHERENT_W-1] ? 2'd3 : 2'd1;
    end
  end

  `MG_ASSERT_NEVER(symbol_while_busy, sym_valid_i && |step_q, clk_i, rst_ni)
  `MG_ASSERT(modulation_ahead, !issue || modulation_i == $past(modulation_next_i), clk_i, rst_ni)
  `MG_ASSERT_NEVER(power_negative, step_q[6] && power < 0, clk_i, rst_ni)

endmodule
