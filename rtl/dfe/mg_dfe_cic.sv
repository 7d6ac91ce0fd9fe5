// CIC decimator

`include "mg_assert.svh"

module mg_dfe_cic
  import mg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic     [RATE_DIV_W-1:0] rate_div_i,
    input  logic     [           4:0] shift_i,
    input  logic                      valid_i,
    input  mg_cplx_t                  sample_i,
    output logic                      valid_o,
    output mg_cplx_t                  sample_o
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned GROWTH = IS_SMALL ? 20 : 31;
  localparam int unsigned W = SAMPLE_W + GROWTH;
  localparam int unsigned LO_W = 24;
  localparam int unsigned HI_W = W - LO_W;
  // comb stages take two clocks each, then round, shift and saturate
  localparam int unsigned COMB_STEPS = 2 * STAGES + 4;

  typedef struct packed {
    logic [HI_W-1:0] hi;
    logic [LO_W-1:0] lo;
  } split_t;

  logic                         bypass;
  logic        [    STAGES-1:0] int_step_q;
  logic        [    STAGES-1:0] int_last_q;
  logic        [RATE_DIV_W-1:0] count_q;
  logic                         last;
  logic                         capture_q;
  logic        [COMB_STEPS-1:0] step_q;
  logic                         out_valid_q;
  logic        [         W-1:0] round_const;
  logic signed [  SAMPLE_W-1:0] out_q       [2];

  assign bypass = (rate_div_i <= RATE_DIV_W'(1));
  assign round_const = (W'(1) << shift_i) >> 1;

  // Count inputs and take every R-th value of the last integrator
  assign last = (count_q == rate_div_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_step_q  <= '0;
      int_last_q  <= '0;
      count_q     <= '0;
      capture_q   <= 1'b0;
      step_q      <= '0;
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      int_step_q  <= '0;
      int_last_q  <= '0;
      count_q     <= '0;
      capture_q   <= 1'b0;
      step_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      int_step_q <= {int_step_q[STAGES-2:0], valid_i && !bypass};
      int_last_q <= {int_last_q[STAGES-2:0], valid_i && !bypass && last};
      if (valid_i && !bypass) begin
        count_q <= last ? '0 : count_q + 1'b1;
      end
      capture_q   <= int_step_q[STAGES-1] && int_last_q[STAGES-1];
      step_q      <= {step_q[COMB_STEPS-2:0], capture_q};
      out_valid_q <= bypass ? valid_i : step_q[COMB_STEPS-1];
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_rail
    logic signed [SAMPLE_W-1:0] in;
    split_t                     in_wide;
    logic        [    HI_W-1:0] in_hi_q;
    split_t                     integ_q       [STAGES];
    logic        [  STAGES-1:0] carry_q;
    split_t                     comb_in_q;
    split_t                     delay_q       [STAGES];
    split_t                     comb_q        [STAGES];
    logic        [  STAGES-1:0] borrow_q;
    split_t                     round_q;
    logic                       round_carry_q;
    logic signed [       W-1:0] shifted_q;
    logic signed [SAMPLE_W-1:0] saturated;

    assign in = (r == 0) ? sample_i.re : sample_i.im;
    assign in_wide = split_t'(W'(in));

    // Integrate in a skewed schedule: stage s adds its low half s clocks
    // after the input and its high half one clock later, each from the
    // halves the stage before has just written.
    for (genvar s = 0; s < STAGES; s++) begin : g_int
      logic lo_step;
      logic hi_step;
      logic [LO_W-1:0] source_lo;
      logic [HI_W-1:0] source_hi;
      logic [LO_W:0] low_sum;

      if (s == 0) begin : g_first
        assign source_lo = in_wide.lo;
        assign source_hi = in_hi_q;
        assign lo_step   = valid_i && !bypass;
      end else begin : g_next
        assign source_lo = integ_q[s-1].lo;
        assign source_hi = integ_q[s-1].hi;
        assign lo_step   = int_step_q[s-1];
      end
      assign hi_step = int_step_q[s];
      assign low_sum = {1'b0, integ_q[s].lo} + {1'b0, source_lo};

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          integ_q[s] <= '0;
          carry_q[s] <= 1'b0;
        end else if (flush_i) begin
          integ_q[s] <= '0;
          carry_q[s] <= 1'b0;
        end else begin
          if (lo_step) begin
            integ_q[s].lo <= low_sum[LO_W-1:0];
            carry_q[s]    <= low_sum[LO_W];
          end
          if (hi_step) begin
            integ_q[s].hi <= integ_q[s].hi + source_hi + HI_W'(carry_q[s]);
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_i) in_hi_q <= in_wide.hi;
    end

    // Difference the captured values, one stage per two clocks
    for (genvar s = 0; s < STAGES; s++) begin : g_comb
      split_t          source;
      logic   [LO_W:0] low_diff;

      if (s == 0) begin : g_first
        assign source = comb_in_q;
      end else begin : g_next
        assign source = comb_q[s-1];
      end
      assign low_diff = {1'b0, source.lo} - {1'b0, delay_q[s].lo};

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          delay_q[s]  <= '0;
          borrow_q[s] <= 1'b0;
          comb_q[s]   <= '0;
        end else if (flush_i) begin
          delay_q[s]  <= '0;
          borrow_q[s] <= 1'b0;
        end else begin
          if (step_q[2*s]) begin
            comb_q[s].lo  <= low_diff[LO_W-1:0];
            borrow_q[s]   <= low_diff[LO_W];
            delay_q[s].lo <= source.lo;
          end
          if (step_q[2*s+1]) begin
            comb_q[s].hi  <= source.hi - delay_q[s].hi - HI_W'(borrow_q[s]);
            delay_q[s].hi <= source.hi;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (capture_q) comb_in_q <= integ_q[STAGES-1];
    end

    // Round, shift by s and saturate
    always_ff @(posedge clk_i) begin
      logic [LO_W:0] low_sum;
      low_sum = {1'b0, comb_q[STAGES-1].lo} + {1'b0, round_const[LO_W-1:0]};
      if (step_q[2*STAGES]) begin
        round_q.lo    <= low_sum[LO_W-1:0];
        round_carry_q <= low_sum[LO_W];
      end
      if (step_q[2*STAGES+1]) begin
        round_q.hi <= comb_q[STAGES-1].hi + round_const[W-1:LO_W] + HI_W'(round_carry_q);
      end
      if (step_q[2*STAGES+2]) begin
        shifted_q <= $signed(round_q) >>> shift_i;
      end
    end

    always_comb begin
      if (shifted_q > W'(32767)) begin
        saturated = 16'sd32767;
      end else if (shifted_q < -W'(32768)) begin
        saturated = -16'sd32768;
      end else begin
        saturated = SAMPLE_W'(shifted_q);
      end
    end

    always_ff @(posedge clk_i) begin
      if (bypass && valid_i) begin
        out_q[r] <= in;
      end else if (step_q[2*STAGES+3]) begin
        out_q[r] <= saturated;
      end
    end
  end

  assign valid_o = out_valid_q;
  assign sample_o.re = out_q[0];
  assign sample_o.im = out_q[1];

  `MG_ASSERT_NEVER(sample_spacing, valid_i && int_step_q[0], clk_i, rst_ni)
  `MG_ASSERT_NEVER(comb_overlap, capture_q && (|step_q[2*STAGES-2:0]), clk_i, rst_ni)

endmodule
