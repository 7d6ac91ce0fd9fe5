// Accumulator split in two halves

`include "mg_assert.svh"

module mg_split_acc #(
    parameter  int unsigned W      = 37,
    parameter  int unsigned LO_W   = 19,
    parameter  int unsigned ADD_W  = 32,
    parameter  bit          SIGNED = 1'b0,
    localparam int unsigned HI_W   = W - LO_W
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic             first_i,
    input  logic [ADD_W-1:0] a_i,
    input  logic [ADD_W-1:0] b_i,
    output logic [ LO_W-1:0] lo_o,
    output logic [ HI_W-1:0] hi_o
);

  `MG_ASSERT_INIT(widths_legal, LO_W >= 2 && LO_W < ADD_W && ADD_W <= W)

  logic [LO_W+1:0] low_sum;
  logic [HI_W-1:0] a_high;
  logic [HI_W-1:0] b_high;
  logic [1:0] carry_q;
  logic [HI_W-1:0] high_addend_q;
  logic high_q;
  logic high_first_q;

  // Extend the high parts of the addends
  assign a_high = SIGNED ? HI_W'($signed(a_i[ADD_W-1:LO_W])) : HI_W'(a_i[ADD_W-1:LO_W]);
  assign b_high = SIGNED ? HI_W'($signed(b_i[ADD_W-1:LO_W])) : HI_W'(b_i[ADD_W-1:LO_W]);
  assign low_sum = (LO_W + 2)'(first_i ? '0 : lo_o) + (LO_W + 2)'(a_i[LO_W-1:0])
                 + (LO_W + 2)'(b_i[LO_W-1:0]);

  // Add the low halves and keep the carry and the sum of the high halves
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      lo_o <= low_sum[LO_W-1:0];
      carry_q <= low_sum[LO_W+:2];
      high_addend_q <= a_high + b_high;
      high_first_q <= first_i;
    end
  end

  // Add the high halves one clock later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= 1'b0;
    end else begin
      high_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (high_q) begin
      hi_o <= (high_first_q ? '0 : hi_o) + high_addend_q + HI_W'(carry_q);
    end
  end

endmodule
