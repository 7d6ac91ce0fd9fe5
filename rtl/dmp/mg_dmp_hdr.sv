// Block header decoder

`include "mg_assert.svh"

module mg_dmp_hdr
  import mg_pkg::*;
#(
    localparam int unsigned IN_W  = 14,
    localparam int unsigned OUT_W = IN_W + 5
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic                   valid_i,
    input  logic                   pair_i,
    input  logic signed [IN_W-1:0] value0_i,
    input  logic signed [IN_W-1:0] value1_i,
    output logic                   done_o,
    output logic                   readable_o,
    output mg_blk_hdr_t            hdr_o
);

  typedef enum logic [1:0] {
    COLLECT,
    TRANSFORM,
    SCAN
  } phase_e;

  phase_e phase_q;
  logic [5:0] count_q;
  logic [4:0] step_q;
  logic signed [OUT_W-1:0] value_q[HDR_BITS];
  logic [OUT_W-1:0] energy_q;
  logic energy_add_q;
  logic [IN_W-1:0] mag0_q;
  logic [IN_W-1:0] mag1_q;
  logic [OUT_W-1:0] best_mag_q;
  logic [4:0] best_index_q;
  logic best_negative_q;
  logic signed [IN_W-1:0] value0;
  logic signed [IN_W-1:0] value1;
  logic signed [OUT_W-1:0] scan_value;
  logic [OUT_W-1:0] scan_mag;

  function automatic logic [IN_W-1:0] magnitude(logic signed [IN_W-1:0] value);
    return value[IN_W-1] ? IN_W'(-value) : IN_W'(value);
  endfunction

  // Remove the header mask
  assign value0 = HDR_MASK[count_q[4:0]] ? -value0_i : value0_i;
  assign value1 = HDR_MASK[count_q[4:0]+5'd1] ? -value1_i : value1_i;

  assign scan_value = value_q[0];
  assign scan_mag = scan_value[OUT_W-1] ? OUT_W'(-scan_value) : OUT_W'(scan_value);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= COLLECT;
      count_q <= '0;
      step_q <= '0;
      energy_q <= '0;
      energy_add_q <= 1'b0;
      best_mag_q <= '0;
      best_index_q <= '0;
      best_negative_q <= 1'b0;
      done_o <= 1'b0;
      readable_o <= 1'b0;
      hdr_o <= '0;
    end else if (clear_i) begin
      phase_q <= COLLECT;
      count_q <= '0;
      energy_q <= '0;
      energy_add_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;

      // Add the magnitudes a clock after they arrive, ahead of the scan
      energy_add_q <= phase_q == COLLECT && valid_i;
      if (energy_add_q) begin
        energy_q <= energy_q + OUT_W'(mag0_q) + OUT_W'(mag1_q);
      end

      unique case (phase_q)
        // Collect the 32 soft values in air order
        COLLECT: begin
          if (valid_i) begin
            count_q <= count_q + (pair_i ? 6'd2 : 6'd1);
            if (count_q + (pair_i ? 6'd2 : 6'd1) == 6'(HDR_BITS)) begin
              phase_q <= TRANSFORM;
              step_q  <= '0;
            end
          end
        end
        // Five constant-geometry Hadamard stages
        TRANSFORM: begin
          step_q <= step_q + 5'd1;
          if (step_q == 5'd4) begin
            phase_q <= SCAN;
            step_q <= '0;
            best_mag_q <= '0;
            best_index_q <= '0;
            best_negative_q <= 1'b0;
          end
        end
        // Find the largest magnitude, the first one on a tie
        SCAN: begin
          step_q <= step_q + 5'd1;
          if (step_q == 5'd0 || scan_mag > best_mag_q) begin
            best_mag_q <= scan_mag;
            best_index_q <= step_q;
            best_negative_q <= scan_value[OUT_W-1];
          end
          if (step_q == 5'd31) begin
            phase_q  <= COLLECT;
            count_q  <= '0;
            energy_q <= '0;
            done_o   <= 1'b1;
            if (scan_mag > best_mag_q) begin
              readable_o <= (scan_mag << 1) >= energy_q && energy_q != '0
                            && step_q[4:3] != 2'(SIZE_RSVD);
              hdr_o <= {step_q, scan_value[OUT_W-1]};
            end else begin
              readable_o <= (best_mag_q << 1) >= energy_q && energy_q != '0
                            && best_index_q[4:3] != 2'(SIZE_RSVD);
              hdr_o <= {best_index_q, best_negative_q};
            end
          end
        end
        default: phase_q <= COLLECT;
      endcase
    end
  end

  // Register the magnitudes for the energy
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mag0_q <= magnitude(value0);
      mag1_q <= pair_i ? magnitude(value1) : '0;
    end
  end

  // Value store: shift in, transform in place, then shift out for the scan
  always_ff @(posedge clk_i) begin
    if (phase_q == COLLECT && valid_i && !clear_i) begin
      if (pair_i) begin
        value_q[count_q[4:0]] <= OUT_W'(value0);
        value_q[count_q[4:0]+5'd1] <= OUT_W'(value1);
      end else begin
        value_q[count_q[4:0]] <= OUT_W'(value0);
      end
    end else if (phase_q == TRANSFORM) begin
      for (int i = 0; i < HDR_BITS / 2; i++) begin
        value_q[i] <= value_q[2*i] + value_q[2*i+1];
        value_q[i+HDR_BITS/2] <= value_q[2*i] - value_q[2*i+1];
      end
    end else if (phase_q == SCAN) begin
      for (int i = 0; i < HDR_BITS - 1; i++) begin
        value_q[i] <= value_q[i+1];
      end
    end
  end

  `MG_ASSERT_NEVER(input_while_busy, valid_i && phase_q != COLLECT, clk_i, rst_ni)
  `MG_ASSERT_NEVER(odd_pair, valid_i && pair_i && count_q[0], clk_i, rst_ni)

endmodule
