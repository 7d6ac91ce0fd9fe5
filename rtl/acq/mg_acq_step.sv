// Stepped search and locate below the hailing rate

`include "mg_assert.svh"

module mg_acq_step
  import mg_pkg::*;
#(
    parameter logic [NCO_W-1:0] SPAN = IS_SMALL ? 32'd134217728 : 32'd35791394
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    dwell_clear_i,
    input  logic                    dwell_i,
    input  logic                    locate_i,
    input  logic signed [NCO_W-1:0] entry_i,
    input  logic        [NCO_W-1:0] step_size_i,
    input  logic                    fll_done_i,
    input  logic        [     11:0] level_i,
    output logic                    freq_valid_o,
    output logic signed [NCO_W-1:0] freq_o,
    output logic signed [NCO_W-1:0] step_freq_o,
    output logic                    done_o
);

  localparam int unsigned DWELL_BLOCKS = 12;
  // Candidate steps on either side of a detection, as many as the CIC band
  // holds, FLL blocks skipped after each move and blocks measured
  localparam int unsigned LOCATE_REACH = IS_SMALL ? 4 : 3;
  localparam int unsigned LOCATE_STEPS = 2 * LOCATE_REACH + 1;
  localparam int unsigned LOCATE_SKIP = 2;
  localparam int unsigned LOCATE_BLOCKS = 2;

  // Each move of the candidate is followed by a wait state, so that the sums
  // of the next state are formed from it
  typedef enum logic [3:0] {
    STEP_DWELL         = 4'd0,
    STEP_WAIT          = 4'd1,
    STEP_APPLY         = 4'd2,
    LOCATE_REWIND_WAIT = 4'd3,
    LOCATE_REWIND      = 4'd4,
    LOCATE_MOVE_WAIT   = 4'd5,
    LOCATE_MOVE        = 4'd6,
    LOCATE_MEASURE     = 4'd7,
    LOCATE_END_WAIT    = 4'd8,
    LOCATE_END         = 4'd9,
    LOCATE_DONE        = 4'd10
  } step_state_e;

  step_state_e             state_q;
  logic        [NCO_W-1:0] magnitude_q;
  logic                    negative_q;
  logic        [      4:0] dwell_q;
  logic signed [NCO_W-1:0] step_freq_q;
  logic        [NCO_W-1:0] next_magnitude_q;
  logic                    next_in_span_q;
  logic        [  NCO_W:0] span_room_q;
  logic signed [NCO_W-1:0] step_offset;
  logic signed [NCO_W-1:0] offset_q;
  logic signed [NCO_W-1:0] best_offset_q;
  logic        [      3:0] index_q;
  logic        [      2:0] rewind_q;
  logic        [      1:0] count_q;
  logic        [     12:0] score_q;
  logic        [     12:0] best_score_q;
  logic        [     12:0] score_next;
  logic signed [NCO_W-1:0] candidate_freq_q;
  logic signed [NCO_W-1:0] best_freq_q;
  logic signed [NCO_W-1:0] offset_up_q;
  logic signed [NCO_W-1:0] offset_down_q;
  logic                    in_span;
  logic                    in_span_q;
  logic                    last_candidate;

  assign step_offset = negative_q ? -$signed(magnitude_q) : $signed(magnitude_q);
  assign in_span = offset_q <= $signed(SPAN) && offset_q >= -$signed(SPAN);
  assign last_candidate = index_q == 4'(LOCATE_STEPS - 1);
  assign score_next = score_q + 13'(level_i);

  // Register the step and candidate frequencies a clock ahead of their use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_freq_q      <= '0;
      candidate_freq_q <= '0;
      best_freq_q      <= '0;
      offset_up_q      <= '0;
      offset_down_q    <= '0;
      in_span_q        <= 1'b0;
      next_magnitude_q <= '0;
      next_in_span_q   <= 1'b0;
      span_room_q      <= '0;
    end else begin
      step_freq_q <= negative_q ? entry_i - $signed(magnitude_q) : entry_i + $signed(magnitude_q);
      candidate_freq_q <= entry_i + offset_q;
      best_freq_q <= entry_i + best_offset_q;
      offset_up_q <= offset_q + $signed(step_size_i);
      offset_down_q <= offset_q - $signed(step_size_i);
      in_span_q <= in_span;
      next_magnitude_q <= magnitude_q + step_size_i;
      span_room_q <= {1'b0, SPAN} - {1'b0, step_size_i};
      next_in_span_q <= !span_room_q[NCO_W] && magnitude_q <= span_room_q[NCO_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= STEP_DWELL;
      magnitude_q   <= '0;
      negative_q    <= 1'b0;
      dwell_q       <= '0;
      offset_q      <= '0;
      best_offset_q <= '0;
      index_q       <= '0;
      rewind_q      <= '0;
      count_q       <= '0;
      score_q       <= '0;
      best_score_q  <= '0;
    end else if (clear_i) begin
      // Search again from step 0
      state_q     <= STEP_DWELL;
      magnitude_q <= '0;
      negative_q  <= 1'b0;
      dwell_q     <= '0;
    end else begin
      if (dwell_clear_i) begin
        dwell_q <= '0;
      end

      unique case (state_q)
        STEP_DWELL: begin
          if (locate_i) begin
            // Measure the steps around this one, from the lowest
            state_q       <= LOCATE_REWIND_WAIT;
            offset_q      <= step_offset;
            best_offset_q <= step_offset;
            index_q       <= '0;
            rewind_q      <= 3'(LOCATE_REACH);
            best_score_q  <= '0;
          end else if (dwell_i) begin
            // Step the NCO after a dwell without detection
            if (dwell_q == 5'(DWELL_BLOCKS - 1)) begin
              state_q <= STEP_WAIT;
              dwell_q <= '0;
              if (magnitude_q == '0) begin
                magnitude_q <= step_size_i;
                negative_q  <= 1'b0;
              end else if (!negative_q) begin
                negative_q <= 1'b1;
              end else if (next_in_span_q) begin
                magnitude_q <= next_magnitude_q;
                negative_q  <= 1'b0;
              end else begin
                magnitude_q <= '0;
                negative_q  <= 1'b0;
              end
            end else begin
              dwell_q <= dwell_q + 1'b1;
            end
          end
        end

        STEP_WAIT: state_q <= STEP_APPLY;

        STEP_APPLY: state_q <= STEP_DWELL;

        LOCATE_REWIND_WAIT: begin
          state_q <= (rewind_q != '0) ? LOCATE_REWIND : LOCATE_MOVE;
        end

        LOCATE_REWIND: begin
          state_q  <= LOCATE_REWIND_WAIT;
          offset_q <= offset_down_q;
          rewind_q <= rewind_q - 1'b1;
        end

        LOCATE_MOVE_WAIT: state_q <= LOCATE_MOVE;

        LOCATE_MOVE: begin
          // Go to the candidate if it lies within the span, or pass it over
          if (in_span_q) begin
            state_q <= LOCATE_MEASURE;
            count_q <= '0;
            score_q <= '0;
          end else if (last_candidate) begin
            state_q <= LOCATE_END;
          end else begin
            state_q  <= LOCATE_MOVE_WAIT;
            offset_q <= offset_up_q;
            index_q  <= index_q + 1'b1;
          end
        end

        LOCATE_MEASURE: begin
          // Skip the blocks that saw the move, then sum the log power
          if (fll_done_i) begin
            count_q <= count_q + 1'b1;
            if (count_q >= 2'(LOCATE_SKIP)) begin
              score_q <= score_next;
            end
            if (count_q == 2'(LOCATE_SKIP + LOCATE_BLOCKS - 1)) begin
              if (score_next > best_score_q) begin
                best_score_q  <= score_next;
                best_offset_q <= offset_q;
              end
              if (last_candidate) begin
                state_q <= LOCATE_END_WAIT;
              end else begin
                state_q  <= LOCATE_MOVE_WAIT;
                offset_q <= offset_up_q;
                index_q  <= index_q + 1'b1;
              end
            end
          end
        end

        LOCATE_END_WAIT: state_q <= LOCATE_END;

        LOCATE_END: state_q <= LOCATE_DONE;

        LOCATE_DONE: state_q <= STEP_DWELL;

        default: state_q <= STEP_DWELL;
      endcase
    end
  end

  // Write the frequency register on a step, a candidate and the best candidate
  always_comb begin
    freq_valid_o = 1'b0;
    freq_o       = step_freq_q;
    if (!clear_i) begin
      unique case (state_q)
        STEP_APPLY: freq_valid_o = 1'b1;
        LOCATE_MOVE: begin
          freq_valid_o = in_span_q;
          freq_o       = candidate_freq_q;
        end
        LOCATE_END: begin
          freq_valid_o = 1'b1;
          freq_o       = best_freq_q;
        end
        default:    freq_valid_o = 1'b0;
      endcase
    end
  end

  assign step_freq_o = step_freq_q;
  assign done_o = state_q == LOCATE_DONE && !clear_i;

  `MG_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MG_ASSERT(step_freq_current, state_q == STEP_APPLY |-> $stable(magnitude_q) && $stable
                                (negative_q) && $stable(entry_i), clk_i, rst_ni)
  `MG_ASSERT(next_magnitude_current,
             state_q == STEP_DWELL && dwell_i && dwell_q == 5'(DWELL_BLOCKS - 1) |-> $stable
             (magnitude_q) && $stable(step_size_i) && $past($stable(step_size_i)), clk_i, rst_ni)
  `MG_ASSERT(
      locate_sums_current,
      (state_q == LOCATE_REWIND || state_q == LOCATE_MOVE || state_q == LOCATE_MEASURE || state_q == LOCATE_END) && !clear_i |-> $stable
      (offset_q) && $stable(best_offset_q) && $stable(entry_i) && $stable(step_size_i), clk_i,
      rst_ni)
  `MG_ASSERT_NEVER(locate_while_stepping, locate_i && state_q != STEP_DWELL, clk_i, rst_ni)

endmodule
