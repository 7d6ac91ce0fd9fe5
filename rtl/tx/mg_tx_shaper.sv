// Transmit pulse shaper

`include "mg_assert.svh"

module mg_tx_shaper
  import mg_pkg::*;
  import mg_tx_tables_pkg::*;
#(
    parameter  int unsigned SUM_W   = 18,
    parameter  int unsigned FRAC_W  = 10,
    localparam int unsigned PHASE_W = 6
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_i,
    input  logic                                tick_i,
    input  logic        [ NCO_W-1:0]            step_i,
    input  mg_rolloff_e                         rolloff_i,
    input  logic                                sym_valid_i,
    input  logic                                sym_i_neg_i,
    input  logic                                sym_q_neg_i,
    input  logic                                sym_q_en_i,
    output logic                                take_o,
    output logic signed [       1:0][SUM_W-1:0] y0_o,
    output logic signed [       1:0][SUM_W-1:0] diff_o,
    output logic        [FRAC_W-1:0]            frac_o
);

  localparam int unsigned TAPS = RRC_SPAN;
  localparam int unsigned RAILS = 2;

  typedef struct packed {
    logic i_en;
    logic i_neg;
    logic q_en;
    logic q_neg;
  } tap_t;

  function automatic logic signed [15:0] coef(mg_rolloff_e rolloff, logic [9:0] index);
    case (rolloff)
      ROLLOFF_025: return RRC_0[index];
      ROLLOFF_035: return RRC_1[index];
      default: return RRC_2[index];
    endcase
  endfunction

  function automatic logic signed [SUM_W-1:0] term(logic signed [15:0] c, logic en, logic neg);
    if (!en) return '0;
    return neg ? -SUM_W'(c) : SUM_W'(c);
  endfunction

  logic [2:0] tok_q;
  logic [NCO_W-1:0] phase_q;
  tap_t [TAPS-1:0] line_q;
  logic [NCO_W:0] phase_sum;

  // Advance the symbol phase, taking a symbol at every wrap
  assign phase_sum = {1'b0, phase_q} + {1'b0, step_i};
  assign take_o = tick_i && phase_sum[NCO_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_q   <= '0;
      phase_q <= '0;
      line_q  <= '0;
    end else begin
      tok_q <= {tok_q[1:0], tick_i};
      if (init_i) begin
        phase_q <= -step_i;
        line_q  <= '0;
      end else if (tick_i) begin
        phase_q <= phase_sum[NCO_W-1:0];
        if (take_o) begin
          line_q <= {line_q[TAPS-2:0], tap_t'{1'b1, sym_i_neg_i, sym_q_en_i, sym_q_neg_i}};
        end
      end
    end
  end

  // Read both neighbouring phases of every tap
  logic signed [TAPS-1:0][15:0] coef_lo_q;
  logic signed [TAPS-1:0][15:0] coef_hi_q;
  tap_t [TAPS-1:0] taps_q;
  logic [PHASE_W-1:0] phase_idx;

  assign phase_idx = phase_q[NCO_W-1-:PHASE_W];

  always_ff @(posedge clk_i) begin
    if (tok_q[0]) begin
      for (int unsigned m = 0; m < TAPS; m++) begin
        coef_lo_q[m] <= coef(rolloff_i, 10'(m * RRC_PHASES) + 10'(phase_idx));
        coef_hi_q[m] <= coef(rolloff_i, 10'(m * RRC_PHASES) + 10'(phase_idx) + 10'd1);
      end
      taps_q <= line_q;
      frac_o <= phase_q[NCO_W-1-PHASE_W-:FRAC_W];
    end
  end

  // Sum the two halves of the span
  logic signed [1:0][RAILS-1:0][1:0][SUM_W-1:0] half_q;

  always_ff @(posedge clk_i) begin
    if (tok_q[1]) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned r = 0; r < RAILS; r++) begin
          for (int unsigned s = 0; s < 2; s++) begin
            logic signed [SUM_W-1:0] sum;
            sum = '0;
            for (int unsigned m = 4 * h; m < 4 * h + 4; m++) begin
              sum += term(
                  s == 0 ? coef_lo_q[m] : coef_hi_q[m],
                  r == 0 ? taps_q[m].i_en : taps_q[m].q_en,
                  r == 0 ? taps_q[m].i_neg : taps_q[m].q_neg
              );
            end
            half_q[s][r][h] <= sum;
          end
        end
      end
    end
  end

  // Value at the lower phase and the step to the upper one
  always_ff @(posedge clk_i) begin
    if (tok_q[2]) begin
      for (int unsigned r = 0; r < RAILS; r++) begin
        y0_o[r]   <= half_q[0][r][0] + half_q[0][r][1];
        diff_o[r] <= (half_q[1][r][0] + half_q[1][r][1]) - (half_q[0][r][0] + half_q[0][r][1]);
      end
    end
  end

  `MG_ASSERT_NEVER(take_without_symbol, take_o && !sym_valid_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(init_and_tick, init_i && tick_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(ticks_too_close, tick_i && (|tok_q), clk_i, rst_ni)

endmodule
