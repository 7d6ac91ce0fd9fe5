// Band-edge filter pair

`include "mg_assert.svh"

module mg_acq_band_edge
  import mg_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               restart_i,
    input  logic               clear_i,
    input  mg_rolloff_e        rolloff_i,
    input  logic        [ 1:0] decim_log2_i,
    input  logic               valid_i,
    input  mg_cplx_t           sample_i,
    output logic               block_o,
    output logic        [39:0] upper_o,
    output logic        [39:0] lower_o
);

  localparam int unsigned TAPS = IS_SMALL ? 17 : 11;
  localparam int unsigned CENTRE = (TAPS - 1) / 2;
  localparam int unsigned DEPTH = TAPS + 3;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned IDX_W = $clog2(TAPS);
  localparam int unsigned OP_W = SAMPLE_W + 1;
  localparam int unsigned P_W = 2 * (OP_W + 1);
  localparam int unsigned ACC_W = 36;
  localparam int unsigned OUT_W = 17;
  localparam int unsigned POWER_W = 2 * OUT_W;
  localparam int unsigned SUM_W = 40;
  // operands, two multiply stages, accumulate
  localparam int unsigned MAC_STEPS = 4;
  // form outputs, two squares, two multiply stages, accumulate
  localparam int unsigned TAIL_STEPS = 5;

  logic signed [  SAMPLE_W-1:0] line_q        [2] [DEPTH];
  logic        [     PTR_W-1:0] wr_ptr_q;
  logic        [     PTR_W-1:0] base_q;
  logic        [           2:0] count_q;
  logic                         start;
  logic                         run_q;
  logic                         busy_q;
  logic        [     IDX_W-1:0] issue_q;
  logic        [ MAC_STEPS-1:0] mac_q;
  logic        [ MAC_STEPS-1:0] odd_q;
  logic        [ MAC_STEPS-1:0] first_q;
  logic        [ MAC_STEPS-1:0] final_q;
  logic        [TAIL_STEPS-1:0] tail_q;
  logic        [     IDX_W-1:0] pair_q;
  logic signed [  SAMPLE_W-1:0] near_q        [2];
  logic signed [  SAMPLE_W-1:0] far_q         [2];
  logic signed [      OP_W-1:0] op_q          [2];
  logic signed [          15:0] coef_q;
  logic signed [        OP_W:0] mul_a         [2];
  logic signed [        OP_W:0] mul_b         [2];
  logic signed [       P_W-1:0] product       [2];
  logic signed [     ACC_W-1:0] acc_a_q;
  logic signed [     ACC_W-1:0] acc_b_q;
  logic signed [     ACC_W-1:0] acc_c_q;
  logic signed [     ACC_W-1:0] acc_d_q;
  logic signed [     OUT_W-1:0] out_q         [4];
  logic        [     POWER_W:0] upper_power_q;
  logic        [     SUM_W-1:0] upper_sum_q;
  logic        [     SUM_W-1:0] lower_sum_q;
  logic        [           4:0] outputs_q;
  logic                         block_q;

  // Cosine and sine parts of tap i for the selected roll-off. The index is
  // wider than one of the two builds needs.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [15:0] tap_cos(input logic [IDX_W-1:0] i, input mg_rolloff_e a);
    if (IS_SMALL) begin
      unique case (a)
        ROLLOFF_025: return mg_acq_tables_pkg::BE_SMALL_COS_025[4'(i)];
        ROLLOFF_035: return mg_acq_tables_pkg::BE_SMALL_COS_035[4'(i)];
        default:     return mg_acq_tables_pkg::BE_SMALL_COS_050[4'(i)];
      endcase
    end else begin
      unique case (a)
        ROLLOFF_025: return mg_acq_tables_pkg::BE_LARGE_COS_025[3'(i)];
        ROLLOFF_035: return mg_acq_tables_pkg::BE_LARGE_COS_035[3'(i)];
        default:     return mg_acq_tables_pkg::BE_LARGE_COS_050[3'(i)];
      endcase
    end
  endfunction

  function automatic logic signed [15:0] tap_sin(input logic [IDX_W-1:0] i, input mg_rolloff_e a);
    if (IS_SMALL) begin
      unique case (a)
        ROLLOFF_025: return mg_acq_tables_pkg::BE_SMALL_SIN_025[4'(i)];
        ROLLOFF_035: return mg_acq_tables_pkg::BE_SMALL_SIN_035[4'(i)];
        default:     return mg_acq_tables_pkg::BE_SMALL_SIN_050[4'(i)];
      endcase
    end else begin
      unique case (a)
        ROLLOFF_025: return mg_acq_tables_pkg::BE_LARGE_SIN_025[3'(i)];
        ROLLOFF_035: return mg_acq_tables_pkg::BE_LARGE_SIN_035[3'(i)];
        default:     return mg_acq_tables_pkg::BE_LARGE_SIN_050[3'(i)];
      endcase
    end
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [PTR_W-1:0] back(input logic [PTR_W-1:0] base,
                                            input logic [IDX_W:0] offset);
    logic [PTR_W:0] wrapped;
    wrapped = (PTR_W + 1)'(base) + (PTR_W + 1)'(DEPTH) - (PTR_W + 1)'(offset);
    return PTR_W'(wrapped >= (PTR_W + 1)'(DEPTH) ? wrapped - (PTR_W + 1)'(DEPTH) : wrapped);
  endfunction

  function automatic logic signed [OUT_W-1:0] clamp_out(input logic signed [ACC_W:0] value);
    logic signed [ACC_W:0] shifted;
    shifted = (value + (ACC_W + 1)'(1 << 14)) >>> 15;
    if (shifted > (ACC_W + 1)'(65535)) return OUT_W'(65535);
    if (shifted < -(ACC_W + 1)'(65536)) return OUT_W'(-65536);
    return OUT_W'(shifted);
  endfunction

  assign start = valid_i && ((count_q & ((3'(1) << decim_log2_i) - 1'b1)) == ((3'(1) << decim_log2_i) - 1'b1));

  // Write the delay line and start on every D-th sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q   <= '{default: '{default: '0}};
      wr_ptr_q <= '0;
      count_q  <= '0;
      base_q   <= '0;
      run_q    <= 1'b0;
      issue_q  <= '0;
    end else if (restart_i) begin
      line_q   <= '{default: '{default: '0}};
      wr_ptr_q <= '0;
      count_q  <= '0;
      run_q    <= 1'b0;
      issue_q  <= '0;
    end else begin
      if (valid_i) begin
        line_q[0][wr_ptr_q] <= sample_i.re;
        line_q[1][wr_ptr_q] <= sample_i.im;
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
        count_q <= count_q + 1'b1;
      end
      if (start) begin
        base_q  <= wr_ptr_q;
        run_q   <= 1'b1;
        issue_q <= '0;
      end else if (run_q) begin
        if (issue_q == IDX_W'(TAPS - 1)) run_q <= 1'b0;
        else issue_q <= issue_q + 1'b1;
      end
    end
  end

  // Read the pair of taps for this issue, both rails
  always_ff @(posedge clk_i) begin
    logic [IDX_W-1:0] pair;
    pair = issue_q >> 1;
    if (run_q) begin
      pair_q <= pair;
      for (int r = 0; r < 2; r++) begin
        near_q[r] <= line_q[r][back(base_q, (IDX_W+1)'(pair))];
        far_q[r] <= (pair == IDX_W'(CENTRE)) ? '0 : line_q[r][back(
            base_q, (IDX_W+1)'(TAPS-1)-(IDX_W+1)'(pair)
        )];
      end
    end
  end

  // Add the pair for the cosine part, subtract it for the sine part
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < 2; r++) begin
      op_q[r] <= odd_q[0] ? OP_W'(near_q[r]) - OP_W'(far_q[r]) : OP_W'(near_q[r]) + OP_W'(far_q[r]);
    end
    coef_q <= odd_q[0] ? tap_sin(pair_q, rolloff_i) : tap_cos(pair_q, rolloff_i);
  end

  // Multiply taps, then square the outputs
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      mul_a[r] = (OP_W + 1)'(op_q[r]);
      mul_b[r] = (OP_W + 1)'(coef_q);
    end
    if (tail_q[1]) begin
      mul_a[0] = (OP_W + 1)'(out_q[0]);
      mul_b[0] = (OP_W + 1)'(out_q[0]);
      mul_a[1] = (OP_W + 1)'(out_q[1]);
      mul_b[1] = (OP_W + 1)'(out_q[1]);
    end else if (tail_q[2]) begin
      mul_a[0] = (OP_W + 1)'(out_q[2]);
      mul_b[0] = (OP_W + 1)'(out_q[2]);
      mul_a[1] = (OP_W + 1)'(out_q[3]);
      mul_b[1] = (OP_W + 1)'(out_q[3]);
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_mult
    mg_acq_mult #(
        .A_W(OP_W + 1),
        .B_W(OP_W + 1)
    ) u_mult (
        .clk_i(clk_i),
        .a_i  (mul_a[m]),
        .b_i  (mul_b[m]),
        .p_o  (product[m])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_q   <= '0;
      odd_q   <= '0;
      first_q <= '0;
      final_q <= '0;
      tail_q  <= '0;
      busy_q  <= 1'b0;
    end else if (restart_i) begin
      mac_q   <= '0;
      odd_q   <= '0;
      first_q <= '0;
      final_q <= '0;
      tail_q  <= '0;
      busy_q  <= 1'b0;
    end else begin
      mac_q   <= {mac_q[MAC_STEPS-2:0], run_q};
      odd_q   <= {odd_q[MAC_STEPS-2:0], run_q && issue_q[0]};
      first_q <= {first_q[MAC_STEPS-2:0], run_q && issue_q == '0};
      final_q <= {final_q[MAC_STEPS-2:0], run_q && issue_q == IDX_W'(TAPS - 1)};
      tail_q  <= {tail_q[TAIL_STEPS-2:0], mac_q[MAC_STEPS-1] && final_q[MAC_STEPS-1]};
      if (start) busy_q <= 1'b1;
      else if (tail_q[2]) busy_q <= 1'b0;
    end
  end

  // Accumulate A and D on cosine issues, C and B on sine issues
  always_ff @(posedge clk_i) begin
    if (mac_q[MAC_STEPS-1]) begin
      if (first_q[MAC_STEPS-1]) begin
        acc_a_q <= ACC_W'(product[0]);
        acc_d_q <= ACC_W'(product[1]);
        acc_c_q <= '0;
        acc_b_q <= '0;
      end else if (odd_q[MAC_STEPS-1]) begin
        acc_c_q <= acc_c_q + ACC_W'(product[0]);
        acc_b_q <= acc_b_q + ACC_W'(product[1]);
      end else begin
        acc_a_q <= acc_a_q + ACC_W'(product[0]);
        acc_d_q <= acc_d_q + ACC_W'(product[1]);
      end
    end
    if (tail_q[0]) begin
      out_q[0] <= clamp_out((ACC_W + 1)'(acc_a_q) - (ACC_W + 1)'(acc_b_q));
      out_q[1] <= clamp_out((ACC_W + 1)'(acc_c_q) + (ACC_W + 1)'(acc_d_q));
      out_q[2] <= clamp_out((ACC_W + 1)'(acc_a_q) + (ACC_W + 1)'(acc_b_q));
      out_q[3] <= clamp_out((ACC_W + 1)'(acc_d_q) - (ACC_W + 1)'(acc_c_q));
    end
    if (tail_q[3]) upper_power_q <= (POWER_W + 1)'(product[0]) + (POWER_W + 1)'(product[1]);
  end

  // Sum 32 outputs per block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outputs_q   <= '0;
      upper_sum_q <= '0;
      lower_sum_q <= '0;
      block_q     <= 1'b0;
      upper_o     <= '0;
      lower_o     <= '0;
    end else if (restart_i || clear_i) begin
      outputs_q <= '0;
      block_q   <= 1'b0;
    end else begin
      block_q <= 1'b0;
      if (tail_q[4]) begin
        logic [SUM_W-1:0] upper_next;
        logic [SUM_W-1:0] lower_next;
        upper_next = (outputs_q == '0 ? '0 : upper_sum_q) + SUM_W'(upper_power_q);
        lower_next = (outputs_q == '0 ? '0 : lower_sum_q) + SUM_W'(product[0]) + SUM_W'(product[1]);
        upper_sum_q <= upper_next;
        lower_sum_q <= lower_next;
        outputs_q   <= outputs_q + 1'b1;
        if (outputs_q == 5'd31) begin
          block_q <= 1'b1;
          upper_o <= upper_next;
          lower_o <= lower_next;
        end
      end
    end
  end

  assign block_o = block_q;

  `MG_ASSERT_NEVER(start_while_busy, start && busy_q, clk_i, rst_ni)

endmodule
