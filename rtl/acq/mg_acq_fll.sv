// FLL discriminator and step

`include "mg_assert.svh"

module mg_acq_fll
  import mg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    block_i,
    input  logic        [     39:0] upper_i,
    input  logic        [     39:0] lower_i,
    input  logic        [     15:0] gain_i,
    input  logic        [      2:0] gear_i,
    input  logic        [     16:0] mant_i,
    input  logic        [      3:0] shift_i,
    output logic                    ready_o,
    output logic                    done_o,
    output logic signed [     16:0] ratio_o,
    output logic signed [NCO_W-1:0] delta_o,
    output logic        [     11:0] level_o
);

  localparam int unsigned SUM_W = 41;
  localparam int unsigned IN_LO_W = 20;
  localparam int unsigned IN_HI_W = 40 - IN_LO_W;
  localparam int unsigned STEPS = 17;

  logic        [  STEPS-1:0] step_q;
  logic        [IN_LO_W-1:0] total_lo_q;
  logic        [IN_LO_W-1:0] diff_lo_q;
  logic                      total_carry_q;
  logic                      diff_borrow_q;
  logic        [  SUM_W-1:0] total_q;
  logic signed [  SUM_W-1:0] diff_q;
  logic        [        5:0] lead_q;
  logic signed [       17:0] norm_q;
  logic        [        5:0] index_q;
  logic signed [       17:0] mul_a_q;
  logic signed [       17:0] mul_b_q;
  logic signed [       35:0] product;
  logic signed [       35:0] scaled;
  logic signed [       16:0] ratio_q;
  logic signed [       17:0] velocity_q;

  // Leading-one position
  function automatic logic [5:0] lead(input logic [SUM_W-1:0] value);
    lead = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) lead = 6'(i);
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (clear_i) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], block_i};
    end
  end

  // Form the sum and the difference in two halves, find the leading one of
  // the sum, then normalize the difference by it. Only the six bits below the
  // leading one and the low 18 bits of the shifted difference are kept.
  // verilator lint_off UNUSEDSIGNAL
  always_ff @(posedge clk_i) begin
    logic [SUM_W-1:0] normal;
    logic signed [SUM_W+14:0] shifted;
    if (block_i) begin
      {total_carry_q, total_lo_q} <= {1'b0, upper_i[IN_LO_W-1:0]} + {1'b0, lower_i[IN_LO_W-1:0]};
      {diff_borrow_q, diff_lo_q}  <= {1'b0, upper_i[IN_LO_W-1:0]} - {1'b0, lower_i[IN_LO_W-1:0]};
    end
    if (step_q[0]) begin
      total_q <= {
        (IN_HI_W + 1)'(upper_i[39:IN_LO_W]) + (IN_HI_W + 1)'(lower_i[39:IN_LO_W])
                  + (IN_HI_W + 1)'(total_carry_q),
        total_lo_q
      };
      diff_q <= {
        (IN_HI_W + 1)'(upper_i[39:IN_LO_W]) - (IN_HI_W + 1)'(lower_i[39:IN_LO_W])
                 - (IN_HI_W + 1)'(diff_borrow_q),
        diff_lo_q
      };
    end
    if (step_q[1]) begin
      lead_q <= lead(total_q);
    end
    if (step_q[2]) begin
      normal = total_q << (6'(SUM_W - 1) - lead_q);
      index_q <= normal[SUM_W-2-:6];
      shifted = (lead_q >= 6'd15) ? (SUM_W + 15)'(diff_q) >>> (lead_q - 6'd15)
                                  : (SUM_W + 15)'(diff_q) <<< (6'd15 - lead_q);
      norm_q <= 18'(shifted);
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // Discriminator, loop gain and rate scaling on one multiplier. The operands
  // are picked a clock ahead, so that the multiplier starts from flops.
  always_ff @(posedge clk_i) begin
    if (step_q[7]) begin
      mul_a_q <= 18'(ratio_q);
      mul_b_q <= $signed({2'b00, gain_i});
    end else if (step_q[11]) begin
      mul_a_q <= velocity_q;
      mul_b_q <= $signed({1'b0, mant_i});
    end else begin
      mul_a_q <= norm_q;
      mul_b_q <= $signed({1'b0, mg_acq_tables_pkg::RECIP[index_q]});
    end
  end

  mg_mult #(
      .A_W(18),
      .B_W(18)
  ) u_mult (
      .clk_i(clk_i),
      .a_i  (mul_a_q),
      .b_i  (mul_b_q),
      .p_o  (product)
  );

  assign scaled = product >>> 16;

  always_ff @(posedge clk_i) begin
    if (step_q[6]) begin
      if (total_q == '0) ratio_q <= '0;
      else if (scaled > 36'sd32767) ratio_q <= 17'sd32767;
      else if (scaled < -36'sd32767) ratio_q <= -17'sd32767;
      else ratio_q <= 17'(scaled);
    end
    if (step_q[10]) velocity_q <= 18'(product >>> (5'd16 + 5'(gear_i)));
    if (step_q[14]) delta_o <= NCO_W'(product >>> shift_i);
  end

  // The step is ready a clock before the block is done, so that the unit can
  // form the new frequency in a register of its own
  assign ready_o = step_q[15];
  assign done_o  = step_q[16];
  assign ratio_o = ratio_q;
  assign level_o = {lead_q, index_q};

  `MG_ASSERT_NEVER(block_overlap, block_i && (|step_q[STEPS-2:0]), clk_i, rst_ni)

endmodule
