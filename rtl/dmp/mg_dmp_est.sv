// Noise power and Es/N0 estimator

`include "mg_assert.svh"

module mg_dmp_est
  import mg_pkg::*;
  import mg_dmp_tables_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     bpsk_i,
    input  logic                     valid_i,
    input  logic                     pair_i,
    input  logic signed [      15:0] comp0_i,
    input  logic signed [      15:0] comp1_i,
    output logic                     done_o,
    output logic                     full_o,
    output logic        [ESN0_W-1:0] esn0_o,
    output logic        [      15:0] scale_o,
    output logic        [       5:0] shift_o
);

  localparam int unsigned MAG_W = 14;
  localparam int unsigned S1_W = 23;
  localparam int unsigned S2_W = 34;
  localparam int unsigned S2_LO_W = 17;
  localparam int unsigned S2_HI_W = S2_W - S2_LO_W;
  localparam int unsigned SQ_W = 2 * MAG_W - 4;
  localparam int unsigned FIRST = 32;
  localparam int unsigned FULL = 512;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  function automatic logic [MAG_W-1:0] magnitude(logic signed [15:0] value);
    logic [15:0] mag;
    mag = value[15] ? 16'(-value) : 16'(value);
    return (mag > 16'(MAG_MAX)) ? MAG_MAX : MAG_W'(mag);
  endfunction

  // Leading-one position
  function automatic logic [5:0] lead(logic [33:0] value);
    lead = '0;
    for (int i = 0; i < 34; i++) begin
      if (value[i]) lead = 6'(i);
    end
  endfunction

  // Seven bits below the leading one
  function automatic logic [6:0] fraction(logic [33:0] value, logic [5:0] position);
    return 7'({value, 7'd0} >> position);
  endfunction

  // Accumulate |x| and x^2 / 16
  logic [MAG_W-1:0] mag0_q;
  logic [MAG_W-1:0] mag1_q;
  logic pair_q;
  logic [2:0] acc_valid_q;
  logic [2*MAG_W-1:0] sq0;
  logic [2*MAG_W-1:0] sq1;
  logic [S1_W-1:0] sum1_q;
  logic [S2_LO_W-1:0] sum2_lo;
  logic [S2_HI_W-1:0] sum2_hi;
  logic [S2_W-1:0] sum2;
  logic accumulate;
  logic [9:0] count_q;
  logic [1:0] trigger_q;
  // Magnitudes stay below 2^14, so the top product bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*MAG_W+1:0] sq0_full;
  logic [2*MAG_W+1:0] sq1_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mag0_q <= magnitude(comp0_i);
      mag1_q <= pair_i ? magnitude(comp1_i) : '0;
      pair_q <= pair_i;
    end
  end

  mg_mult #(
      .A_W(MAG_W + 1),
      .B_W(MAG_W + 1)
  ) u_sq0 (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, mag0_q})),
      .b_i  ($signed({1'b0, mag0_q})),
      .p_o  (sq0_full)
  );

  mg_mult #(
      .A_W(MAG_W + 1),
      .B_W(MAG_W + 1)
  ) u_sq1 (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, mag1_q})),
      .b_i  ($signed({1'b0, mag1_q})),
      .p_o  (sq1_full)
  );

  assign sq0 = sq0_full[2*MAG_W-1:0];
  assign sq1 = sq1_full[2*MAG_W-1:0];

  logic [MAG_W-1:0] mag0_d_q[2];
  logic [MAG_W-1:0] mag1_d_q[2];
  logic pair_d_q[2];
  logic [10:0] next_count;

  always_ff @(posedge clk_i) begin
    mag0_d_q[0] <= mag0_q;
    mag1_d_q[0] <= mag1_q;
    pair_d_q[0] <= pair_q;
    mag0_d_q[1] <= mag0_d_q[0];
    mag1_d_q[1] <= mag1_d_q[0];
    pair_d_q[1] <= pair_d_q[0];
  end

  assign next_count = 11'(count_q) + (pair_d_q[1] ? 11'd2 : 11'd1);
  assign accumulate = acc_valid_q[2] && count_q < 10'(FULL) && !clear_i;
  assign sum2 = {sum2_hi, sum2_lo};

  // Accumulate the power sum, its high half one clock after the low half
  mg_split_acc #(
      .W    (S2_W),
      .LO_W (S2_LO_W),
      .ADD_W(SQ_W)
  ) u_sum2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(accumulate),
      .first_i(count_q == '0),
      .a_i    (SQ_W'(sq0 >> 4)),
      .b_i    (SQ_W'(sq1 >> 4)),
      .lo_o   (sum2_lo),
      .hi_o   (sum2_hi)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= '0;
      sum1_q <= '0;
      count_q <= '0;
      trigger_q <= '0;
    end else if (clear_i) begin
      acc_valid_q <= '0;
      sum1_q <= '0;
      count_q <= '0;
      trigger_q <= '0;
    end else begin
      acc_valid_q <= {acc_valid_q[1:0], valid_i};
      trigger_q   <= '0;
      if (accumulate) begin
        sum1_q  <= sum1_q + S1_W'(mag0_d_q[1]) + S1_W'(mag1_d_q[1]);
        count_q <= 10'(next_count);
        if (next_count == 11'(FIRST)) begin
          trigger_q <= 2'b01;
        end
        if (next_count == 11'(FULL)) begin
          trigger_q <= 2'b10;
        end
      end
    end
  end

  // Sequential evaluation of the ratio and the scale, one register stage per
  // step. Wide searches, shifts and subtractions are spread over several steps.
  localparam logic [4:0] LAST_STEP = 5'd17;

  logic [4:0] step_q;
  logic running_q;
  logic full_q;
  logic [5:0] lead1_q;
  logic silent_q;
  logic [15:0] norm_q;
  logic [47:0] power_q;
  logic [40:0] aligned_mid_q;
  logic [33:0] aligned_q;
  logic [33:0] norm_sq;
  logic [33:0] norm_sq_q;
  logic [16:0] diff_lo_q;
  logic diff_borrow_q;
  logic [17:0] diff_hi_q;
  logic [33:0] diff_raw;
  logic [33:0] diff_q;
  logic [5:0] lead_a_q;
  logic [5:0] lead_d_q;
  logic [6:0] index_a_q;
  logic [6:0] index_d_q;
  logic signed [15:0] log_ratio_q;
  logic signed [31:0] code_product;
  logic signed [17:0] code_half;
  logic signed [17:0] code_raw;
  logic [7:0] code_dim_q;
  // The scale product stays below 2^33
  /* verilator lint_off UNUSEDSIGNAL */
  logic [34:0] scale_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] llr_scale_q;
  logic [16:0] recip_q;
  logic [5:0] lead_s_q;
  logic signed [8:0] shift_total;
  logic [80:0] power_wide;

  mg_mult #(
      .A_W(17),
      .B_W(17)
  ) u_norm_sq (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, norm_q})),
      .b_i  ($signed({1'b0, norm_q})),
      .p_o  (norm_sq)
  );

  mg_mult #(
      .A_W(16),
      .B_W(16)
  ) u_code (
      .clk_i(clk_i),
      .a_i  (log_ratio_q),
      .b_i  (16'sd3083),
      .p_o  (code_product)
  );

  // Register both table reads so that the scale multiplier starts from flops.
  // Its inputs hold still from step 14 on, so the product is read in place
  // from step 16.
  always_ff @(posedge clk_i) begin
    llr_scale_q <= LLR_SCALE_TABLE[code_dim_q];
    recip_q <= RECIP_TABLE[norm_q[14:8]];
  end

  mg_mult #(
      .A_W(17),
      .B_W(18)
  ) u_scale (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, llr_scale_q})),
      .b_i  ($signed({1'b0, recip_q})),
      .p_o  (scale_full)
  );

  // The alignment by 2 (k - 15) is a right shift by 2k of the power moved up
  // by 30 bits, in steps of 8 bits and then of single bits
  assign power_wide = {3'd0, power_q, 30'd0};
  assign diff_raw = {diff_hi_q[16:0], diff_lo_q};
  assign code_half = (18'(code_product >>> 15) + 18'sd1) >>> 1;
  assign code_raw = code_half + 18'sd32;
  assign shift_total = 9'(lead1_q) + 9'sd23 - (full_q ? 9'sd9 : 9'sd5) - (9'(lead_s_q) - 9'sd15);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      running_q <= 1'b0;
      full_q <= 1'b0;
      done_o <= 1'b0;
      full_o <= 1'b0;
      esn0_o <= '0;
      scale_o <= '0;
      shift_o <= '0;
    end else if (clear_i) begin
      step_q <= '0;
      running_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (trigger_q != '0) begin
        running_q <= 1'b1;
        full_q <= trigger_q[1];
        step_q <= '0;
      end else if (running_q) begin
        step_q <= step_q + 5'd1;
        if (step_q == LAST_STEP) begin
          running_q <= 1'b0;
          done_o <= 1'b1;
          full_o <= full_q;
          if (silent_q) begin
            esn0_o  <= '0;
            scale_o <= '0;
            shift_o <= 6'd1;
          end else begin
            esn0_o  <= bpsk_i ? ((code_dim_q > 8'd12) ? code_dim_q - 8'd12 : '0) : code_dim_q;
            scale_o <= 16'({scale_full[33:0], 15'd0} >> lead_s_q);
            if (shift_total < 9'sd1) begin
              shift_o <= 6'd1;
            end else if (shift_total > 9'sd34) begin
              shift_o <= 6'd34;
            end else begin
              shift_o <= 6'(shift_total);
            end
          end
        end
      end
    end
  end

  // Evaluation steps
  always_ff @(posedge clk_i) begin
    if (trigger_q != '0) begin
      lead1_q  <= lead(34'(sum1_q));
      silent_q <= sum1_q == '0;
    end
    if (running_q) begin
      case (step_q)
        // Normalize the amplitude sum and scale the power sum
        5'd0: begin
          norm_q  <= 16'({sum1_q, 15'd0} >> lead1_q);
          power_q <= 48'(sum2) << (full_q ? 13 : 9);
        end
        // Align the power to the squared amplitude
        5'd1: aligned_mid_q <= 41'(power_wide >> {lead1_q[4:2], 3'd0});
        5'd2: aligned_q <= 34'(aligned_mid_q >> {lead1_q[1:0], 1'b0});
        5'd3: norm_sq_q <= norm_sq;
        // Subtract in two halves and find the leading one of the amplitude term
        5'd4: begin
          {diff_borrow_q, diff_lo_q} <= {1'b0, aligned_q[16:0]} - {1'b0, norm_sq_q[16:0]};
          lead_a_q <= lead(norm_sq_q);
        end
        5'd5: begin
          diff_hi_q <= {1'b0, aligned_q[33:17]} - {1'b0, norm_sq_q[33:17]} - 18'(diff_borrow_q);
          index_a_q <= fraction(norm_sq_q, lead_a_q);
        end
        5'd6: diff_q <= (!diff_hi_q[17] && diff_raw != '0) ? diff_raw : 34'd1;
        // Take the logarithm of the ratio
        5'd7: lead_d_q <= lead(diff_q);
        5'd8: index_d_q <= fraction(diff_q, lead_d_q);
        5'd9: begin
          log_ratio_q <= 16'((16'(lead_a_q) - 16'(lead_d_q)) * 16'sd256)
                       + 16'(LOG2_TABLE[index_a_q]) - 16'(LOG2_TABLE[index_d_q]);
        end
        // Look up the code, then form the scale
        5'd12: begin
          if (code_raw < 0) begin
            code_dim_q <= ESN0_CORR_TABLE[0];
          end else if (code_raw > 18'sd255) begin
            code_dim_q <= ESN0_CORR_TABLE[255];
          end else begin
            code_dim_q <= ESN0_CORR_TABLE[code_raw[7:0]];
          end
        end
        5'd16: lead_s_q <= lead(scale_full[33:0]);
        default: ;
      endcase
    end
  end

  `MG_ASSERT_NEVER(trigger_while_running, trigger_q != '0 && running_q, clk_i, rst_ni)

endmodule
