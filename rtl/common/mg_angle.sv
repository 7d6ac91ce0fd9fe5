// Angle of a complex value

`include "mg_assert.svh"

module mg_angle #(
    parameter  int unsigned IN_W    = 24,
    parameter  int unsigned ANGLE_W = 16,
    localparam int unsigned STAGES  = ANGLE_W + 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic signed [   IN_W-1:0] re_i,
    input  logic signed [   IN_W-1:0] im_i,
    output logic                      valid_o,
    output logic signed [ANGLE_W-1:0] angle_o
);

  // Vectoring CORDIC on a normalized vector, with ANGLE_W + 3 clocks of
  // latency and one input a clock. The angle is in 2^-ANGLE_W turn
  // and wraps, so a half turn either way is the same code. The vector grows
  // by 1.65 over the iterations, hence two bits above the input, and two
  // guard bits below keep the truncation of the late iterations small.
  // Iterate on the top CORE_W bits of the normalized vector only. Bits below
  // them move the angle by far less than an output step, and the shorter
  // adders keep each iteration within one clock.
  localparam int unsigned CORE_W = (IN_W > ANGLE_W + 6) ? ANGLE_W + 6 : IN_W;
  localparam int unsigned GUARD_W = 2;
  localparam int unsigned XY_W = CORE_W + 2 + GUARD_W;
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned Z_W = ANGLE_W + FRAC_W;
  localparam int unsigned SHIFT_W = $clog2(IN_W);

  // Arctangent of 2^-i in 2^-32 turn
  localparam int unsigned TABLE_N = 24;
  localparam logic [31:0] ATAN[TABLE_N] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304,
      32'd652,
      32'd326,
      32'd163,
      32'd81
  };

  `MG_ASSERT_INIT(widths_legal, IN_W >= 4 && IN_W <= 30 && ANGLE_W >= 8 && STAGES <= TABLE_N)

  logic        [   IN_W-2:0] span;
  logic        [SHIFT_W-1:0] shift;
  logic                      norm_valid_q;
  logic signed [   IN_W-1:0] norm_re_q;
  logic signed [   IN_W-1:0] norm_im_q;
  logic        [SHIFT_W-1:0] norm_shift_q;
  logic signed [   IN_W-1:0] scaled_re;
  logic signed [   IN_W-1:0] scaled_im;
  logic signed [ CORE_W-1:0] core_re;
  logic signed [ CORE_W-1:0] core_im;
  logic                      valid_q      [STAGES+1];
  logic signed [   XY_W-1:0] x_q          [STAGES+1];
  logic signed [   XY_W-1:0] y_q          [STAGES+1];
  logic signed [    Z_W-1:0] z_q          [STAGES+1];

  // Count the free sign bits of the larger part. The ones' complement stands
  // in for the magnitude, so no adder is needed and the shift never overflows.
  assign span = (re_i[IN_W-2:0] ^ {(IN_W - 1) {re_i[IN_W-1]}})
              | (im_i[IN_W-2:0] ^ {(IN_W - 1) {im_i[IN_W-1]}});

  always_comb begin
    shift = SHIFT_W'(IN_W - 1);
    for (int bit_index = 0; bit_index < IN_W - 1; bit_index++) begin
      if (span[bit_index]) shift = SHIFT_W'(IN_W - 2 - bit_index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
      norm_re_q    <= '0;
      norm_im_q    <= '0;
      norm_shift_q <= '0;
    end else begin
      norm_valid_q <= valid_i;
      if (valid_i) begin
        norm_re_q    <= re_i;
        norm_im_q    <= im_i;
        norm_shift_q <= shift;
      end
    end
  end

  // Scale to full range, then turn the left half plane by a half turn
  assign scaled_re = norm_re_q <<< norm_shift_q;
  assign scaled_im = norm_im_q <<< norm_shift_q;
  assign core_re = scaled_re[IN_W-1-:CORE_W];
  assign core_im = scaled_im[IN_W-1-:CORE_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
      x_q[0]     <= '0;
      y_q[0]     <= '0;
      z_q[0]     <= '0;
    end else begin
      valid_q[0] <= norm_valid_q;
      if (norm_valid_q) begin
        if (core_re < 0) begin
          x_q[0] <= -(XY_W'(core_re) <<< GUARD_W);
          y_q[0] <= -(XY_W'(core_im) <<< GUARD_W);
          z_q[0] <= {1'b1, {(Z_W - 1) {1'b0}}};
        end else begin
          x_q[0] <= XY_W'(core_re) <<< GUARD_W;
          y_q[0] <= XY_W'(core_im) <<< GUARD_W;
          z_q[0] <= '0;
        end
      end
    end
  end

  // Rotate towards the real axis, one iteration a stage. The last stage also
  // adds half an output step, so the angle is rounded there and leaves from a
  // register with no adder behind it.
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    localparam logic signed [Z_W-1:0] STEP = Z_W'((ATAN[i] + (32'd1 << (31 - Z_W))) >> (32 - Z_W));
    localparam logic signed [Z_W-1:0] HALF = (i == STAGES - 1) ? Z_W'(1) << (FRAC_W - 1) : '0;
    localparam logic signed [Z_W-1:0] TURN_UP = STEP + HALF;
    localparam logic signed [Z_W-1:0] TURN_DOWN = HALF - STEP;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
        x_q[i+1]     <= '0;
        y_q[i+1]     <= '0;
        z_q[i+1]     <= '0;
      end else begin
        valid_q[i+1] <= valid_q[i];
        if (valid_q[i]) begin
          if (y_q[i] >= 0) begin
            x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
            y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
            z_q[i+1] <= z_q[i] + TURN_UP;
          end else begin
            x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
            y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
            z_q[i+1] <= z_q[i] + TURN_DOWN;
          end
        end
      end
    end
  end

  assign valid_o = valid_q[STAGES];
  assign angle_o = z_q[STAGES][Z_W-1:FRAC_W];

  `MG_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)
  `MG_ASSERT(scale_exact, norm_valid_q |-> (scaled_re >>> norm_shift_q) == norm_re_q
             && (scaled_im >>> norm_shift_q) == norm_im_q, clk_i, rst_ni)

endmodule
