// Burst power detector

`include "mg_assert.svh"

module mg_acq_power
  import mg_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            restart_i,
    input  logic            search_i,
    input  logic            blank_i,
    input  logic     [15:0] ratio_i,
    input  logic            valid_i,
    input  mg_cplx_t        sample_i,
    output logic            block_o,
    output logic            detect_o
);

  localparam int unsigned SUM_W = 37;
  localparam int unsigned LO_W = 19;
  localparam int unsigned HI_W = SUM_W - LO_W;
  localparam int unsigned MANT_W = 17;
  localparam int unsigned STEPS = 6;
  localparam int unsigned SEQ_STEPS = 14;

  logic        [     STEPS-1:0] step_q;
  logic        [     STEPS-1:0] last_q;
  logic        [           3:0] first_q;
  logic        [           4:0] index_q;
  logic signed [  SAMPLE_W-1:0] re_q;
  logic signed [  SAMPLE_W-1:0] im_q;
  logic signed [  SAMPLE_W-1:0] square_a;
  // A square of a 16-bit value and a 17 x 16-bit threshold leave the top
  // product bits unused
  // verilator lint_off UNUSEDSIGNAL
  logic signed [2*SAMPLE_W+1:0] square_p;
  logic        [2*SAMPLE_W-1:0] square_q;
  logic        [      LO_W-1:0] sum_lo;
  logic        [      HI_W-1:0] sum_hi;
  logic        [     SUM_W-1:0] block_sum_q;
  logic        [ SEQ_STEPS-1:0] seq_q;
  logic                         have_level_q;
  logic        [     SUM_W-1:0] level_q;
  logic        [     SUM_W-1:0] floor_q;
  logic        [           8:0] count_q;
  logic        [           8:0] count_next;
  logic        [           3:0] floor_shift_q;
  logic        [           5:0] lead_q;
  logic        [    MANT_W-1:0] level_mant_q;
  logic        [    MANT_W-1:0] floor_mant_q;
  logic signed [          35:0] threshold_p;
  // verilator lint_on UNUSEDSIGNAL
  logic        [      LO_W-1:0] diff_lo_q;
  logic                         borrow_q;
  logic                         below_borrow_q;
  logic signed [        HI_W:0] diff_hi_q;
  logic signed [       SUM_W:0] diff;
  logic        [     SUM_W-1:0] step;
  logic        [        LO_W:0] add_low;
  logic                         add_carry_q;
  logic                         below_q;
  logic                         floor_update_q;
  logic                         floor_skip_q;
  logic                         floor_first_q;

  // Leading-one position
  function automatic logic [5:0] lead(input logic [SUM_W-1:0] value);
    lead = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) lead = 6'(i);
    end
  endfunction

  // Square and add the rails of each sample
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      re_q <= sample_i.re;
      im_q <= sample_i.im;
    end
  end

  assign square_a = step_q[0] ? re_q : im_q;

  mg_mult #(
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
      first_q <= {first_q[2:0], valid_i && index_q == 5'd0};
      if (valid_i) index_q <= index_q + 1'b1;
    end
  end

  // Sum the block
  always_ff @(posedge clk_i) begin
    if (step_q[2]) square_q <= (2 * SAMPLE_W)'(square_p);
  end

  mg_split_acc #(
      .W    (SUM_W),
      .LO_W (LO_W),
      .ADD_W(2 * SAMPLE_W)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(step_q[3]),
      .first_i(first_q[3]),
      .a_i    (square_q),
      .b_i    ((2 * SAMPLE_W)'(square_p)),
      .lo_o   (sum_lo),
      .hi_o   (sum_hi)
  );

  // Update the level, then the floor, then the flag. Each 37-bit sum takes
  // two steps, the low 19 bits and then the high bits with the carry.
  assign count_next = (count_q == 9'd256) ? count_q : count_q + 1'b1;

  // Register the floor shift. The count changes only in the last floor step
  // of a block, so the shift is current when the next block reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_shift_q <= 4'd0;
    end else begin
      floor_shift_q <= 4'd8;
      for (int i = 7; i >= 0; i--) begin
        if (count_next < 9'(1 << (i + 1))) floor_shift_q <= 4'(i);
      end
    end
  end

  assign diff = {diff_hi_q, diff_lo_q};
  assign step = SUM_W'(seq_q[2] || seq_q[3] ? diff >>> 3 : diff >>> floor_shift_q);
  assign add_low = seq_q[2] ? {1'b0, level_q[LO_W-1:0]} + {1'b0, step[LO_W-1:0]}
                            : {1'b0, floor_q[LO_W-1:0]} + {1'b0, step[LO_W-1:0]};

  mg_mult #(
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
      seq_q          <= '0;
      have_level_q   <= 1'b0;
      level_q        <= '0;
      floor_q        <= '0;
      count_q        <= '0;
      detect_o       <= 1'b0;
      block_sum_q    <= '0;
      lead_q         <= '0;
      level_mant_q   <= '0;
      floor_mant_q   <= '0;
      diff_lo_q      <= '0;
      borrow_q       <= 1'b0;
      below_borrow_q <= 1'b0;
      diff_hi_q      <= '0;
      add_carry_q    <= 1'b0;
      below_q        <= 1'b0;
      floor_update_q <= 1'b0;
      floor_skip_q   <= 1'b0;
      floor_first_q  <= 1'b0;
    end else if (restart_i) begin
      seq_q        <= '0;
      have_level_q <= 1'b0;
      count_q      <= '0;
      detect_o     <= 1'b0;
    end else begin
      seq_q <= {seq_q[SEQ_STEPS-2:0], step_q[5] && last_q[5]};
      if (step_q[5] && last_q[5]) begin
        block_sum_q <= {sum_hi, sum_lo};
      end

      // Level: Ps + ((P - Ps) >> 3), or P for the first block
      if (seq_q[0]) begin
        {borrow_q, diff_lo_q} <= {1'b0, block_sum_q[LO_W-1:0]} - {1'b0, level_q[LO_W-1:0]};
      end
      if (seq_q[1]) begin
        diff_hi_q <= (HI_W + 1)'(block_sum_q[SUM_W-1:LO_W]) - (HI_W + 1)'(level_q[SUM_W-1:LO_W])
                   - (HI_W + 1)'(borrow_q);
      end
      if (seq_q[2]) begin
        if (have_level_q) begin
          level_q[LO_W-1:0] <= add_low[LO_W-1:0];
          add_carry_q <= add_low[LO_W];
        end else begin
          level_q[LO_W-1:0] <= block_sum_q[LO_W-1:0];
          add_carry_q <= 1'b0;
        end
      end
      if (seq_q[3]) begin
        have_level_q <= 1'b1;
        level_q[SUM_W-1:LO_W] <= have_level_q
            ? level_q[SUM_W-1:LO_W] + step[SUM_W-1:LO_W] + HI_W'(add_carry_q)
            : block_sum_q[SUM_W-1:LO_W];
      end

      // Floor, in the search state only: P for the first block, the level
      // when it is lower, else Nf + ((P - Nf) >> min(8, log2 n)). A block of
      // a blanked input counts but leaves the floor, which would otherwise
      // fall to the converter's own residue and flag plain noise later.
      if (seq_q[4]) begin
        floor_update_q <= search_i && !blank_i;
        floor_skip_q <= search_i && blank_i;
        floor_first_q <= count_q == '0;
        {borrow_q, diff_lo_q} <= {1'b0, block_sum_q[LO_W-1:0]} - {1'b0, floor_q[LO_W-1:0]};
        below_borrow_q <= level_q[LO_W-1:0] < floor_q[LO_W-1:0];
      end
      if (seq_q[5]) begin
        diff_hi_q <= (HI_W + 1)'(block_sum_q[SUM_W-1:LO_W]) - (HI_W + 1)'(floor_q[SUM_W-1:LO_W])
                   - (HI_W + 1)'(borrow_q);
        below_q <= level_q[SUM_W-1:LO_W] < floor_q[SUM_W-1:LO_W]
                || (level_q[SUM_W-1:LO_W] == floor_q[SUM_W-1:LO_W] && below_borrow_q);
      end
      if (seq_q[6] && floor_update_q) begin
        if (floor_first_q) begin
          floor_q[LO_W-1:0] <= block_sum_q[LO_W-1:0];
        end else if (below_q) begin
          floor_q[LO_W-1:0] <= level_q[LO_W-1:0];
        end else begin
          floor_q[LO_W-1:0] <= add_low[LO_W-1:0];
          add_carry_q <= add_low[LO_W];
        end
      end
      if (seq_q[7] && floor_skip_q) begin
        count_q <= count_next;
      end
      if (seq_q[7] && floor_update_q) begin
        count_q <= floor_first_q ? 9'd1 : count_next;
        if (floor_first_q) begin
          floor_q[SUM_W-1:LO_W] <= block_sum_q[SUM_W-1:LO_W];
        end else if (below_q) begin
          floor_q[SUM_W-1:LO_W] <= level_q[SUM_W-1:LO_W];
        end else begin
          floor_q[SUM_W-1:LO_W] <= floor_q[SUM_W-1:LO_W] + step[SUM_W-1:LO_W] + HI_W'(add_carry_q);
        end
      end

      // Flag: compare the 17 leading bits of level and floor
      if (seq_q[8]) begin
        lead_q <= lead(level_q | floor_q);
      end
      if (seq_q[9]) begin
        level_mant_q <= MANT_W'(level_q >> ((lead_q > 6'(MANT_W - 1)) ? lead_q - 6'(MANT_W - 1) : 6'd0));
        floor_mant_q <= MANT_W'(floor_q >> ((lead_q > 6'(MANT_W - 1)) ? lead_q - 6'(MANT_W - 1) : 6'd0));
      end
      if (seq_q[12]) begin
        detect_o <= (count_q >= 9'd8) && ({5'd0, level_mant_q, 12'd0} > 34'(threshold_p));
      end
    end
  end

  assign block_o = seq_q[SEQ_STEPS-1];

  `MG_ASSERT(floor_shift_current, seq_q[6] || seq_q[7] |-> $stable(count_q), clk_i, rst_ni)

  `MG_ASSERT_NEVER(sample_spacing, valid_i && (|step_q[2:0]), clk_i, rst_ni)

endmodule
