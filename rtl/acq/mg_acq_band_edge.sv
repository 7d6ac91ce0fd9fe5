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
  // The accumulators split at the rounding point of the outputs
  localparam int unsigned ACC_LO_W = 14;
  localparam int unsigned ACC_HI_W = ACC_W - ACC_LO_W;
  localparam int unsigned OUT_W = 17;
  localparam int unsigned SUM_W = 40;
  localparam int unsigned SUM_LO_W = 20;
  localparam int unsigned SUM_HI_W = SUM_W - SUM_LO_W;
  // operands, two multiply stages, low half, high half
  localparam int unsigned MAC_STEPS = 5;
  // form outputs, two squares, two multiply stages, three half sums, output
  localparam int unsigned TAIL_STEPS = 7;

  logic signed [  SAMPLE_W-1:0] line_q         [2] [DEPTH];
  logic        [     PTR_W-1:0] wr_ptr_q;
  logic        [     PTR_W-1:0] base_q;
  logic        [           2:0] count_q;
  logic                         start;
  logic                         run_q;
  logic                         busy_q;
  logic        [     IDX_W-1:0] issue_q;
  logic        [ MAC_STEPS-1:0] mac_q;
  logic        [ MAC_STEPS-2:0] odd_q;
  logic        [ MAC_STEPS-2:0] first_q;
  logic        [ MAC_STEPS-1:0] final_q;
  logic        [TAIL_STEPS-1:0] tail_q;
  logic        [     IDX_W-1:0] pair_q;
  logic signed [  SAMPLE_W-1:0] near_q         [2];
  logic signed [  SAMPLE_W-1:0] far_q          [2];
  logic signed [        OP_W:0] mul_a_q        [2];
  logic signed [        OP_W:0] mul_b_q        [2];
  logic signed [       P_W-1:0] product        [2];
  // Accumulators A, B, C, D in low and high halves
  logic        [  ACC_LO_W-1:0] acc_lo         [4];
  logic        [  ACC_HI_W-1:0] acc_hi         [4];
  logic signed [     OUT_W-1:0] out_next       [4];
  logic signed [     OUT_W-1:0] out_q          [4];
  // Sums of the upper (0) and lower (1) filter
  logic        [  SUM_LO_W-1:0] sum_lo         [2];
  logic        [  SUM_HI_W-1:0] sum_hi         [2];
  logic                         first_output_q;
  logic                         live_q;
  logic        [           4:0] outputs_q;
  logic                         block_q;

  // Cosine or sine part of tap i for the selected roll-off. The index is
  // wider than one of the two builds needs.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [15:0] tap(input logic [IDX_W-1:0] i, input mg_rolloff_e a,
                                             input logic sine);
    if (IS_SMALL) begin
      unique case (a)
        ROLLOFF_025:
        return sine ? mg_acq_tables_pkg::BE_SMALL_SIN_025[4'(i)] : mg_acq_tables_pkg::BE_SMALL_COS_025[4'(i)];
        ROLLOFF_035:
        return sine ? mg_acq_tables_pkg::BE_SMALL_SIN_035[4'(i)] : mg_acq_tables_pkg::BE_SMALL_COS_035[4'(i)];
        default:
        return sine ? mg_acq_tables_pkg::BE_SMALL_SIN_050[4'(i)] : mg_acq_tables_pkg::BE_SMALL_COS_050[4'(i)];
      endcase
    end else begin
      unique case (a)
        ROLLOFF_025:
        return sine ? mg_acq_tables_pkg::BE_LARGE_SIN_025[3'(i)] : mg_acq_tables_pkg::BE_LARGE_COS_025[3'(i)];
        ROLLOFF_035:
        return sine ? mg_acq_tables_pkg::BE_LARGE_SIN_035[3'(i)] : mg_acq_tables_pkg::BE_LARGE_COS_035[3'(i)];
        default:
        return sine ? mg_acq_tables_pkg::BE_LARGE_SIN_050[3'(i)] : mg_acq_tables_pkg::BE_LARGE_COS_050[3'(i)];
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

  // Round (x + y) / 2^15 to nearest and clamp, from the high halves of x and
  // y and the carry in of their low halves
  function automatic logic signed [OUT_W-1:0] clamp_out(
      input logic [ACC_HI_W-1:0] x, input logic [ACC_HI_W-1:0] y, input logic subtract,
      input logic [1:0] carry);
    logic signed [ACC_HI_W+1:0] sum;
    logic signed [  ACC_HI_W:0] rounded;
    sum = subtract ? (ACC_HI_W + 2)'($signed(x)) -
        (ACC_HI_W + 2)'($signed(y)) : (ACC_HI_W + 2)'($signed(x)) + (ACC_HI_W + 2)'($signed(y));
    rounded = (ACC_HI_W + 1)'((sum + (ACC_HI_W + 2)'(carry)) >>> 1);
    if (rounded > (ACC_HI_W + 1)'(65535)) return OUT_W'(65535);
    if (rounded < -(ACC_HI_W + 1)'(65536)) return OUT_W'(-65536);
    return OUT_W'(rounded);
  endfunction

  // Carry into bit 14 of x - y + 2^14, and of x + y + 2^14
  function automatic logic [1:0] carry_sub(input logic [ACC_LO_W-1:0] x,
                                           input logic [ACC_LO_W-1:0] y);
    return {1'b0, x >= y};
  endfunction

  function automatic logic [1:0] carry_add(input logic [ACC_LO_W-1:0] x,
                                           input logic [ACC_LO_W-1:0] y);
    logic [ACC_LO_W:0] sum;
    sum = {1'b0, x} + {1'b0, y};
    return 2'd1 + 2'(sum[ACC_LO_W]);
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

  // Multiply taps, then square the outputs. The operands are picked a clock
  // ahead, so that the multipliers start from flops. The pair is added for
  // the cosine part and subtracted for the sine part.
  always_ff @(posedge clk_i) begin
    logic signed [OP_W-1:0] op;
    for (int r = 0; r < 2; r++) begin
      op = odd_q[0] ? OP_W'(near_q[r]) - OP_W'(far_q[r]) : OP_W'(near_q[r]) + OP_W'(far_q[r]);
      if (!restart_i && tail_q[0]) begin
        mul_a_q[r] <= (OP_W + 1)'(out_next[r]);
        mul_b_q[r] <= (OP_W + 1)'(out_next[r]);
      end else if (!restart_i && tail_q[1]) begin
        mul_a_q[r] <= (OP_W + 1)'(out_q[r+2]);
        mul_b_q[r] <= (OP_W + 1)'(out_q[r+2]);
      end else begin
        mul_a_q[r] <= (OP_W + 1)'(op);
        mul_b_q[r] <= (OP_W + 1)'(tap(pair_q, rolloff_i, odd_q[0]));
      end
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_mult
    mg_mult #(
        .A_W(OP_W + 1),
        .B_W(OP_W + 1)
    ) u_mult (
        .clk_i(clk_i),
        .a_i  (mul_a_q[m]),
        .b_i  (mul_b_q[m]),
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
      odd_q   <= {odd_q[MAC_STEPS-3:0], run_q && issue_q[0]};
      first_q <= {first_q[MAC_STEPS-3:0], run_q && issue_q == '0};
      final_q <= {final_q[MAC_STEPS-2:0], run_q && issue_q == IDX_W'(TAPS - 1)};
      tail_q  <= {tail_q[TAIL_STEPS-2:0], mac_q[MAC_STEPS-1] && final_q[MAC_STEPS-1]};
      if (start) busy_q <= 1'b1;
      else if (tail_q[2]) busy_q <= 1'b0;
    end
  end

  // Accumulate A and D on cosine issues, C and B on sine issues. The first
  // issue clears C and B.
  localparam logic [1:0] A = 2'd0;
  localparam logic [1:0] B = 2'd1;
  localparam logic [1:0] C = 2'd2;
  localparam logic [1:0] D = 2'd3;

  for (genvar k = 0; k < 4; k++) begin : g_acc
    localparam bit SINE = k == B || k == C;
    localparam int unsigned LANE = (k == A || k == C) ? 0 : 1;

    mg_split_acc #(
        .W     (ACC_W),
        .LO_W  (ACC_LO_W),
        .ADD_W (P_W),
        .SIGNED(1'b1)
    ) u_acc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(mac_q[3] && (odd_q[3] == SINE || first_q[3])),
        .first_i(first_q[3]),
        .a_i    ((SINE && first_q[3]) ? '0 : product[LANE]),
        .b_i    ('0),
        .lo_o   (acc_lo[k]),
        .hi_o   (acc_hi[k])
    );
  end

  // Form the outputs of both filters
  // Take the carries of the low halves a clock ahead. The low halves are
  // complete a clock before the high ones (assertion carries_current).
  logic [1:0] carry_q[4];

  always_ff @(posedge clk_i) begin
    carry_q[0] <= carry_sub(acc_lo[A], acc_lo[B]);
    carry_q[1] <= carry_add(acc_lo[C], acc_lo[D]);
    carry_q[2] <= carry_add(acc_lo[A], acc_lo[B]);
    carry_q[3] <= carry_sub(acc_lo[D], acc_lo[C]);
  end

  assign out_next[0] = clamp_out(acc_hi[A], acc_hi[B], 1'b1, carry_q[0]);
  assign out_next[1] = clamp_out(acc_hi[C], acc_hi[D], 1'b0, carry_q[1]);
  assign out_next[2] = clamp_out(acc_hi[A], acc_hi[B], 1'b0, carry_q[2]);
  assign out_next[3] = clamp_out(acc_hi[D], acc_hi[C], 1'b1, carry_q[3]);

  always_ff @(posedge clk_i) begin
    if (tail_q[0]) begin
      out_q <= out_next;
    end
  end

  // Sum 32 outputs per block, Pu after the first squares and Pl after the
  // second. A clear drops the output in flight.
  logic sum_first;

  assign sum_first = tail_q[3] ? outputs_q == '0 : first_output_q;

  for (genvar k = 0; k < 2; k++) begin : g_sum
    mg_split_acc #(
        .W    (SUM_W),
        .LO_W (SUM_LO_W),
        .ADD_W(P_W)
    ) u_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(!restart_i && !clear_i && (k == 0 ? tail_q[3] : tail_q[4] && live_q)),
        .first_i(sum_first),
        .a_i    (product[0]),
        .b_i    (product[1]),
        .lo_o   (sum_lo[k]),
        .hi_o   (sum_hi[k])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outputs_q      <= '0;
      first_output_q <= 1'b0;
      live_q         <= 1'b0;
      block_q        <= 1'b0;
      upper_o        <= '0;
      lower_o        <= '0;
    end else if (restart_i || clear_i) begin
      outputs_q <= '0;
      live_q    <= 1'b0;
      block_q   <= 1'b0;
    end else begin
      block_q <= 1'b0;
      if (tail_q[3]) begin
        live_q         <= 1'b1;
        first_output_q <= outputs_q == '0;
      end
      if (tail_q[6] && live_q) begin
        live_q    <= 1'b0;
        outputs_q <= outputs_q + 1'b1;
        if (outputs_q == 5'd31) begin
          block_q <= 1'b1;
          upper_o <= {sum_hi[0], sum_lo[0]};
          lower_o <= {sum_hi[1], sum_lo[1]};
        end
      end
    end
  end

  assign block_o = block_q;

  `MG_ASSERT_NEVER(start_while_busy, start && busy_q, clk_i, rst_ni)
  // The second squares read out_q, which must not be formed again meanwhile
  `MG_ASSERT_NEVER(tail_overlap, tail_q[0] && tail_q[1], clk_i, rst_ni)
  `MG_ASSERT(carries_current, tail_q[0] |-> carry_q[0] == carry_sub(acc_lo[A], acc_lo[B]
                              ) && carry_q[1] == carry_add(acc_lo[C], acc_lo[D]
                              ) && carry_q[2] == carry_add(acc_lo[A], acc_lo[B]
                              ) && carry_q[3] == carry_sub(acc_lo[D], acc_lo[C]), clk_i, rst_ni)

endmodule
