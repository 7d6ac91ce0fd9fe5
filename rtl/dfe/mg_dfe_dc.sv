// DC removal

`include "mg_assert.svh"

module mg_dfe_dc
  import mg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic        [     3:0] shift_i,
    input  logic                   valid_i,
    input  mg_conv_t               sample_i,
    output logic                   valid_o,
    output logic signed [CONV_W:0] re_o,
    output logic signed [CONV_W:0] im_o
);

  localparam int unsigned FRAC_W = 16;
  localparam int unsigned ACC_W = CONV_W + FRAC_W;

  logic signed [ ACC_W-1:0] acc_q         [2];
  logic signed [   ACC_W:0] diff_q        [2];
  logic signed [ ACC_W-1:0] delta_q       [2];
  logic                     diff_valid_q;
  logic                     delta_valid_q;
  logic signed [CONV_W-1:0] rail          [2];
  logic signed [  CONV_W:0] out_q         [2];

  assign re_o = out_q[0];
  assign im_o = out_q[1];
  assign rail[0] = sample_i.re;
  assign rail[1] = sample_i.im;

  for (genvar r = 0; r < 2; r++) begin : g_rail
    logic signed [CONV_W:0] estimate;
    logic signed [CONV_W:0] out_d;

    // Round the estimate to whole LSBs
    assign estimate = (CONV_W + 1)'($signed(
        acc_q[r][ACC_W-1:FRAC_W]
    )) + (CONV_W + 1)'({1'b0, acc_q[r][FRAC_W-1]});
    assign out_d = (shift_i == '0) ? (CONV_W + 1)'(rail[r]) : (CONV_W + 1)'(rail[r]) - estimate;

    // Subtract the estimate and form the error
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        diff_q[r] <= '0;
      end else if (valid_i) begin
        diff_q[r] <= (ACC_W + 1)'($signed({rail[r], FRAC_W'(0)})) - (ACC_W + 1)'(acc_q[r]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        out_q[r] <= out_d;
      end
    end

    // Scale the error, then move the estimate
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delta_q[r] <= '0;
        acc_q[r]   <= '0;
      end else begin
        if (diff_valid_q) begin
          delta_q[r] <= ACC_W'(diff_q[r] >>> shift_i);
        end
        if (shift_i == '0) begin
          acc_q[r] <= '0;
        end else if (delta_valid_q) begin
          acc_q[r] <= acc_q[r] + delta_q[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o       <= 1'b0;
      diff_valid_q  <= 1'b0;
      delta_valid_q <= 1'b0;
    end else begin
      valid_o       <= valid_i;
      diff_valid_q  <= valid_i;
      delta_valid_q <= diff_valid_q;
    end
  end

  // The estimate must settle before the next sample reads it
  `MG_ASSERT_NEVER(sample_spacing, valid_i && (diff_valid_q || delta_valid_q), clk_i, rst_ni)

endmodule
