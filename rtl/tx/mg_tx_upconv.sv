// Transmit gain, ramp, NCO and converter output

`include "mg_assert.svh"

module mg_tx_upconv
  import mg_pkg::*;
  import mg_tx_tables_pkg::*;
#(
    parameter int unsigned SUM_W  = 18,
    parameter int unsigned FRAC_W = 10
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                slot_i,
    input  logic                                burst_start_i,
    input  logic                                ramp_down_i,
    input  logic        [ NCO_W-1:0]            delta_i,
    input  logic                                no_ramp_i,
    input  logic        [ NCO_W-1:0]            freq_i,
    input  logic        [      11:0]            gain_i,
    input  logic                                half_power_i,
    input  logic signed [       1:0][SUM_W-1:0] y0_i,
    input  logic signed [       1:0][SUM_W-1:0] diff_i,
    input  logic        [FRAC_W-1:0]            frac_i,
    output logic                                ramp_done_o,
    output logic                                dac_valid_o,
    output mg_conv_t                            dac_o,
    output logic                                on_o
);

  localparam int unsigned STAGES = 20;
  localparam int unsigned ENV_W = 13;
  localparam int unsigned TRIG_W = 14;
  localparam int unsigned Z_W = 17;
  localparam int unsigned MIX_W = 32;

  typedef enum logic [1:0] {
    ENV_OFF,
    ENV_UP,
    ENV_FULL,
    ENV_DOWN
  } env_state_e;

  // Slot tokens, one per clock of the sample pipeline. Every register below is
  // written at one token and read within the next four clocks, so samples in
  // slots four clocks apart never overwrite each other's operands.
  logic [STAGES-1:1] tok_q;
  logic [STAGES-1:1] on_q;
  env_state_e env_state_q;
  env_state_e env_state_d;
  logic [NCO_W-1:0] ramp_q;
  logic [NCO_W-1:0] ramp_d;
  localparam int unsigned THETA_LO_W = NCO_W / 2;
  logic [NCO_W-1:0] theta_q;
  logic theta_carry_q;
  logic theta_clear_q;
  logic [NCO_W-THETA_LO_W-1:0] freq_high_q;
  logic [NCO_W:0] ramp_sum;

  assign ramp_sum = {1'b0, ramp_q} + {1'b0, delta_i};

  // Envelope state per sample
  always_comb begin
    env_state_d = env_state_q;
    ramp_d = ramp_q;
    ramp_done_o = 1'b0;
    if (slot_i) begin
      if (burst_start_i) begin
        ramp_d = '0;
        env_state_d = no_ramp_i ? ENV_FULL : ENV_UP;
      end else if (ramp_down_i) begin
        ramp_d = '0;
        env_state_d = no_ramp_i ? ENV_OFF : ENV_DOWN;
        ramp_done_o = no_ramp_i;
      end else if (env_state_q == ENV_UP || env_state_q == ENV_DOWN) begin
        ramp_d = ramp_sum[NCO_W-1:0];
        if (ramp_sum[NCO_W]) begin
          env_state_d = (env_state_q == ENV_UP) ? ENV_FULL : ENV_OFF;
          ramp_done_o = env_state_q == ENV_DOWN;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_q <= '0;
      on_q <= '0;
      env_state_q <= ENV_OFF;
      ramp_q <= '0;
      theta_q <= '0;
      theta_carry_q <= 1'b0;
      theta_clear_q <= 1'b0;
      freq_high_q <= '0;
    end else begin
      tok_q <= {tok_q[STAGES-2:1], slot_i};
      on_q <= {on_q[STAGES-2:1], env_state_d != ENV_OFF};
      env_state_q <= env_state_d;
      ramp_q <= ramp_d;

      // Advance the phase in two halves, the high half in the next clock
      if (slot_i) begin
        {theta_carry_q, theta_q[THETA_LO_W-1:0]} <= burst_start_i ? '0
            : {1'b0, theta_q[THETA_LO_W-1:0]} + {1'b0, freq_i[THETA_LO_W-1:0]};
        theta_clear_q <= burst_start_i;
        freq_high_q <= freq_i[NCO_W-1:THETA_LO_W];
      end
      if (tok_q[1]) begin
        theta_q[NCO_W-1:THETA_LO_W] <= theta_clear_q ? '0
            : theta_q[NCO_W-1:THETA_LO_W] + freq_high_q
            + (NCO_W - THETA_LO_W)'(theta_carry_q);
      end
    end
  end

  // NCO table index, rounded to 12 bits
  logic [11:0] trig_idx;
  logic [1:0] quadrant_q;
  logic [10:0] sin_idx_q;
  logic [10:0] cos_idx_q;
  logic [ENV_W-1:0] env_q;
  logic [11:0] gain_q;

  assign trig_idx = 12'((theta_q[NCO_W-1:19] + 13'd1) >> 1);

  always_ff @(posedge clk_i) begin
    if (tok_q[2]) begin
      quadrant_q <= trig_idx[11:10];
      sin_idx_q  <= 11'(trig_idx[9:0]);
      cos_idx_q  <= 11'd1024 - 11'(trig_idx[9:0]);
    end
  end

  // Envelope and gain of this sample
  always_ff @(posedge clk_i) begin
    if (tok_q[2]) begin
      case (env_state_q)
        ENV_UP:   env_q <= RAMP[ramp_q[NCO_W-1-:8]];
        ENV_DOWN: env_q <= ENV_W'(RAMP_ONE) - RAMP[ramp_q[NCO_W-1-:8]];
        ENV_FULL: env_q <= ENV_W'(RAMP_ONE);
        default:  env_q <= '0;
      endcase
      gain_q <= half_power_i ? 12'((20'(gain_i) * 20'd181) >> 8) : gain_i;
    end
  end

  // Sine and cosine with the quadrant applied
  logic [12:0] sin_raw_q;
  logic [12:0] cos_raw_q;
  logic signed [TRIG_W-1:0] cos1_q;
  logic signed [TRIG_W-1:0] sin1_q;
  logic signed [TRIG_W-1:0] cos2_q;
  logic signed [TRIG_W-1:0] sin2_q;
  logic signed [TRIG_W-1:0] cos3_q;
  logic signed [TRIG_W-1:0] sin3_q;
  logic signed [TRIG_W-1:0] sin_pos;
  logic signed [TRIG_W-1:0] cos_pos;

  always_ff @(posedge clk_i) begin
    if (tok_q[3]) begin
      sin_raw_q <= SINE[sin_idx_q];
      cos_raw_q <= SINE[cos_idx_q];
    end
  end

  assign sin_pos = TRIG_W'(sin_raw_q);
  assign cos_pos = TRIG_W'(cos_raw_q);

  always_ff @(posedge clk_i) begin
    if (tok_q[5]) begin
      case (quadrant_q)
        2'd0: begin
          cos1_q <= cos_pos;
          sin1_q <= sin_pos;
        end
        2'd1: begin
          cos1_q <= -sin_pos;
          sin1_q <= cos_pos;
        end
        2'd2: begin
          cos1_q <= -cos_pos;
          sin1_q <= -sin_pos;
        end
        default: begin
          cos1_q <= sin_pos;
          sin1_q <= -cos_pos;
        end
      endcase
    end
    if (tok_q[8]) begin
      cos2_q <= cos1_q;
      sin2_q <= sin1_q;
    end
    if (tok_q[11]) begin
      cos3_q <= cos2_q;
      sin3_q <= sin2_q;
    end
  end

  // Interpolation and envelope gain share one multiplier
  localparam int unsigned MA_A_W = SUM_W + 1;
  localparam int unsigned MA_B_W = 14;
  logic signed [MA_A_W-1:0] ma_a;
  logic signed [MA_A_W-1:0] ma_a_q;
  logic signed [MA_B_W-1:0] ma_b_q;
  logic signed [MA_A_W+MA_B_W-1:0] ma_p;

  // Pick the operands a clock ahead where they are ready, so that only the
  // first rail, which arrives in the clock of its product, goes through a
  // multiplexer
  always_ff @(posedge clk_i) begin
    ma_a_q <= tok_q[5] ? MA_A_W'(gain_q) : MA_A_W'($signed(diff_i[1]));
    ma_b_q <= tok_q[5] ? MA_B_W'(env_q) : MA_B_W'(frac_i);
  end

  assign ma_a = tok_q[4] ? MA_A_W'($signed(diff_i[0])) : ma_a_q;

  mg_mult #(
      .A_W(MA_A_W),
      .B_W(MA_B_W)
  ) u_mul_interp (
      .clk_i(clk_i),
      .a_i  (ma_a),
      .b_i  (ma_b_q),
      .p_o  (ma_p)
  );

  logic signed [SUM_W-1:0] y_i_q;
  logic signed [SUM_W-1:0] y_q_q;
  logic [12:0] g_q;

  always_ff @(posedge clk_i) begin
    if (tok_q[6]) begin
      y_i_q <= y0_i[0] + SUM_W'(ma_p >>> FRAC_W);
    end
    if (tok_q[7]) begin
      y_q_q <= y0_i[1] + SUM_W'(ma_p >>> FRAC_W);
    end
    if (tok_q[8]) begin
      g_q <= 13'(ma_p >>> 12);
    end
  end

  // Rail gain
  localparam int unsigned MB_B_W = 14;
  logic signed [SUM_W-1:0] mb_a_q;
  logic signed [SUM_W+MB_B_W-1:0] mb_p;

  // Pick the rail a clock ahead, so that the multiplier starts from flops
  always_ff @(posedge clk_i) begin
    mb_a_q <= tok_q[8] ? y_i_q : y_q_q;
  end

  mg_mult #(
      .A_W(SUM_W),
      .B_W(MB_B_W)
  ) u_mul_gain (
      .clk_i(clk_i),
      .a_i  (mb_a_q),
      .b_i  ($signed({1'b0, g_q})),
      .p_o  (mb_p)
  );

  logic signed [Z_W-1:0] z_i_q;
  logic signed [Z_W-1:0] z_q_q;

  always_ff @(posedge clk_i) begin
    if (tok_q[11]) begin
      z_i_q <= Z_W'(mb_p >>> 12);
    end
    if (tok_q[12]) begin
      z_q_q <= Z_W'(mb_p >>> 12);
    end
  end

  // Complex mixing, one product per clock
  logic signed [Z_W-1:0] mc_a_q;
  logic signed [TRIG_W-1:0] mc_b_q;
  logic signed [Z_W+TRIG_W-1:0] mc_p;
  logic signed [MIX_W-1:0] mix_first_q;
  logic signed [MIX_W-1:0] mix_re_q;
  logic signed [MIX_W-1:0] mix_im_q;

  // Load the operands of zI cos, zQ sin, zI sin and zQ cos (tokens 12 to 15) a
  // clock ahead. The first two take the values that z_i_q, z_q_q and cos3_q
  // are loaded with in that clock, so the latency stays the same.
  always_ff @(posedge clk_i) begin
    if (tok_q[13]) begin
      mc_a_q <= z_i_q;
    end else if (tok_q[14]) begin
      mc_a_q <= z_q_q;
    end else begin
      mc_a_q <= Z_W'(mb_p >>> 12);
    end
    if (tok_q[11]) begin
      mc_b_q <= cos2_q;
    end else if (tok_q[12] || tok_q[13]) begin
      mc_b_q <= sin3_q;
    end else begin
      mc_b_q <= cos3_q;
    end
  end

  mg_mult #(
      .A_W(Z_W),
      .B_W(TRIG_W)
  ) u_mul_mix (
      .clk_i(clk_i),
      .a_i  (mc_a_q),
      .b_i  (mc_b_q),
      .p_o  (mc_p)
  );

  always_ff @(posedge clk_i) begin
    if (tok_q[14] || tok_q[16]) begin
      mix_first_q <= MIX_W'(mc_p);
    end
    if (tok_q[15]) begin
      mix_re_q <= mix_first_q - MIX_W'(mc_p);
    end
    if (tok_q[17]) begin
      mix_im_q <= mix_first_q + MIX_W'(mc_p);
    end
  end

  // Round, clip and send
  function automatic logic signed [CONV_W-1:0] to_dac(logic signed [MIX_W-1:0] x);
    logic signed [MIX_W-1:0] rounded;
    rounded = (x + (MIX_W'(1) <<< 15)) >>> 16;
    if (rounded > MIX_W'(2 ** (CONV_W - 1) - 1)) return CONV_W'(2 ** (CONV_W - 1) - 1);
    if (rounded < -MIX_W'(2 ** (CONV_W - 1))) return CONV_W'(-(2 ** (CONV_W - 1)));
    return CONV_W'(rounded);
  endfunction

  mg_conv_t out_q;

  always_ff @(posedge clk_i) begin
    if (tok_q[18]) begin
      out_q.re <= to_dac(mix_re_q);
      out_q.im <= to_dac(mix_im_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dac_valid_o <= 1'b0;
      dac_o <= '0;
      on_o <= 1'b0;
    end else begin
      dac_valid_o <= tok_q[19];
      if (tok_q[19]) begin
        dac_o <= on_q[19] ? out_q : '0;
        on_o  <= on_q[19];
      end
    end
  end

  `MG_ASSERT_NEVER(slots_too_close, slot_i && (|tok_q[3:1]), clk_i, rst_ni)
  `MG_ASSERT_NEVER(start_and_stop, burst_start_i && ramp_down_i, clk_i, rst_ni)
  `MG_ASSERT(zero_when_off, on_o || dac_o == '0, clk_i, rst_ni)

endmodule
