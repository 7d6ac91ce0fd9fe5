// Burst power detector

`include "mg_assert.svh"

module mg_acq_power
  import mg_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            restart_i,
    input  logic            search_i,
    input  logic     [15:0] ratio_i,
    input  logic            valid_i,
    input  mg_cplx_t        sample_i,
    output logic            block_o,
    output logic            detect_o
);

  localparam int unsigned SUM_W = 37;
  localparam int unsigned MANT_W = 17;
  localparam int unsigned STEPS = 4;
  localparam int unsigned SEQ_STEPS = 7;

  logic        [     STEPS-1:0] step_q;
  logic        [     STEPS-1:0] last_q;
  logic        [     STEPS-1:0] first_q;
  logic        [           4:0] index_q;
  logic signed [  SAMPLE_W-1:0] re_q;
  logic signed [  SAMPLE_W-1:0] im_q;
  logic signed [  SAMPLE_W-1:0] square_a;
  // A square of a 16-bit value and a 17 x 16-bit threshold leave the top
  // product bits unused
  // verilator lint_off UNUSEDSIGNAL
  logic signed [2*SAMPLE_W+1:0] square_p;
  logic        [2*SAMPLE_W-1:0] square_q;
  logic        [     SUM_W-1:0] sum_q;
  logic        [     SUM_W-1:0] block_sum_q;
  logic        [ SEQ_STEPS-1:0] seq_q;
  logic                         have_level_q;
  logic        [     SUM_W-1:0] level_q;
  logic        [     SUM_W-1:0] floor_q;
  logic        [           8:0] count_q;
  logic        [           8:0] count_next;
  logic        [           3:0] floor_shift;
  logic        [           5:0] lead;
  logic        [    MANT_W-1:0] level_mant_q;
  logic        [    MANT_W-1:0] floor_mant_q;
  logic signed [          35:0] threshold_p;
  // verilator lint_on UNUSEDSIGNAL
  logic        [       SUM_W:0] level_step;
  logic        [       SUM_W:0] floor_step;

  // Square and add the rails of each sample
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      re_q <= sample_i.re;
      im_q <= sample_i.im;
    end
  end

  assign square_a = step_q[0] ? re_q : im_q;

  mg_acq_mult #(
      .A_W(SAMPLE_W + 1),
      .B_W(SAMPLE_W + 1)
  ) u_square (
      .clk_i(clk_i),
      .a_i  ((SAMPLE_W + 1)'(square_a)),
      .b_i  ((SAMPLE_W + 1)'(square_a)),
      .p_o  (square_p)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= '0;
      last_q  <= '0;
      first_q <= '0;
      index_q <= '0;
    end else if (restart_i) begin
      step_q  <= '0;
      last_q  <= '0;
      first_q <= '0;
      index_q <= '0;
    end else begin
      step_q  <= {step_q[STEPS-2:0], valid_i};
      last_q  <= {last_q[STEPS-2:0], valid_i && index_q == 5'd31};
      first_q <= {first_q[STEPS-2:0], valid_i && index_q == 5'd0};
      if (valid_i) index_q <= index_q + 1'b1;
    end
  end

  // Sum the block
  always_ff @(posedge clk_i) begin
    if (step_q[2]) square_q <= (2 * SAMPLE_W)'(square_p);
    if (step_q[3]) begin
      sum_q <= (first_q[3] ? '0 : sum_q) + SUM_W'(square_q) + SUM_W'((2 * SAMPLE_W)'(square_p));
    end
  end

  // Update the level, then the floor, then the flag
  assign count_next = (count_q == 9'd256) ? count_q : count_q + 1'b1;

  always_comb begin
    floor_shift = 4'd8;
    for (int i = 7; i >= 0; i--) begin
      if (count_next < 9'(1 << (i + 1))) floor_shift = 4'(i);
    end
  end

  assign level_step = ({1'b0, block_sum_q} - {1'b0, level_q});
  assign floor_step = ({1'b0, block_sum_q} - {1'b0, floor_q});

  always_comb begin
    lead = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (level_q[i] || floor_q[i]) lead = 6'(i);
    end
  end

  mg_acq_mult #(
      .A_W(MANT_W + 1),
      .B_W(18)
  ) u_threshold (
      .clk_i(clk_i),
      .a_i  ({1'b0, floor_mant_q}),
      .b_i  ({2'b00, ratio_i}),
      .p_o  (threshold_p)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q        <= '0;
      have_level_q <= 1'b0;
      level_q      <= '0;
      floor_q      <= '0;
      count_q      <= '0;
      detect_o     <= 1'b0;
      block_sum_q  <= '0;
      level_mant_q <= '0;
      floor_mant_q <= '0;
    end else if (restart_i) begin
      seq_q        <= '0;
      have_level_q <= 1'b0;
      count_q      <= '0;
      detect_o     <= 1'b0;
    end else begin
      seq_q <= {seq_q[SEQ_STEPS-2:0], step_q[3] && last_q[3]};
      if (step_q[3] && last_q[3]) begin
        block_sum_q <= (first_q[3] ? '0 : sum_q) + SUM_W'(square_q) + SUM_W'((2 * SAMPLE_W)'(square_p));
      end
      if (seq_q[0]) begin
        have_level_q <= 1'b1;
        level_q <= have_level_q ? level_q + SUM_W'($signed(level_step) >>> 3) : block_sum_q;
      end
      if (seq_q[1] && search_i) begin
        if (count_q == '0) begin
          floor_q <= block_sum_q;
          count_q <= 9'd1;
        end else begin
          count_q <= count_next;
          if (level_q < floor_q) floor_q <= level_q;
          else floor_q <= floor_q + SUM_W'($signed(floor_step) >>> floor_shift);
        end
      end
      if (seq_q[2]) begin
        level_mant_q <= MANT_W'(level_q >> ((lead > 6'(MANT_W - 1)) ? lead - 6'(MANT_W - 1) : 6'd0));
        floor_mant_q <= MANT_W'(floor_q >> ((lead > 6'(MANT_W - 1)) ? lead - 6'(MANT_W - 1) : 6'd0));
      end
      if (seq_q[5]) begin
        detect_o <= (count_q >= 9'd8) && ({5'd0, level_mant_q, 12'd0} > 34'(threshold_p));
      end
    end
  end

  assign block_o = seq_q[SEQ_STEPS-1];

  `MG_ASSERT_NEVER(sample_spacing, valid_i && (|step_q[2:0]), clk_i, rst_ni)

endmodule
