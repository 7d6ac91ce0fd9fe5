// Marker correlator over the phase rotations

`include "mg_assert.svh"

module mg_dmp_corr
  import mg_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       qpsk_i,
    input  logic       differential_i,
    input  logic       valid_i,
    input  logic [1:0] hard_i,
    output logic       done_o,
    output logic [6:0] mismatches_o,
    output logic [1:0] rotation_o
);

  logic [MARKER_BITS-1:0] history_q;
  logic [1:0] rotation_q;
  logic [3:0] issue_q;
  logic [MARKER_BITS-1:0] stream;
  logic [MARKER_BITS-1:0] diff_q;
  logic [1:0] rot_d1_q;
  logic [1:0] rot_d2_q;
  logic issue_d1_q;
  logic issue_d2_q;
  logic last_d1_q;
  logic last_d2_q;
  logic [3:0][4:0] partial_q;
  logic [6:0] count;
  logic [6:0] best_q;
  logic [1:0] best_rot_q;
  logic [1:0] last_rotation;

  assign last_rotation = differential_i ? 2'd0 : (qpsk_i ? 2'd3 : 2'd1);

  // Shift the newest hard bits in at the top
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
    end else if (valid_i) begin
      if (qpsk_i) begin
        history_q <= {hard_i[1], hard_i[0], history_q[MARKER_BITS-1:2]};
      end else begin
        history_q <= {hard_i[0], history_q[MARKER_BITS-1:1]};
      end
    end
  end

  // Rotate the hard bits
  always_comb begin
    for (int j = 0; j < MARKER_BITS; j += 2) begin
      if (qpsk_i) begin
        case (rotation_q)
          2'd0: stream[j+:2] = history_q[j+:2];
          2'd1: stream[j+:2] = {!history_q[j], history_q[j+1]};
          2'd2: stream[j+:2] = ~history_q[j+:2];
          default: stream[j+:2] = {history_q[j], !history_q[j+1]};
        endcase
      end else begin
        stream[j+:2] = (rotation_q[0]) ? ~history_q[j+:2] : history_q[j+:2];
      end
    end
  end

  // Step through the rotations, one a clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      rotation_q <= '0;
    end else if (clear_i) begin
      issue_q <= '0;
      rotation_q <= '0;
    end else if (valid_i) begin
      issue_q <= 4'b0001;
      rotation_q <= '0;
    end else if (issue_q != '0) begin
      if (rotation_q == last_rotation) begin
        issue_q <= '0;
      end else begin
        issue_q <= {issue_q[2:0], 1'b0};
        rotation_q <= rotation_q + 2'd1;
      end
    end
  end

  // Count mismatches in two stages
  always_ff @(posedge clk_i) begin
    diff_q   <= stream ^ MARKER;
    rot_d1_q <= rotation_q;
    for (int g = 0; g < 4; g++) begin
      partial_q[g] <= 5'($countones(diff_q[16*g+:16]));
    end
    rot_d2_q <= rot_d1_q;
  end

  assign count = 7'(partial_q[0]) + 7'(partial_q[1]) + 7'(partial_q[2]) + 7'(partial_q[3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_d1_q <= 1'b0;
      issue_d2_q <= 1'b0;
      last_d1_q <= 1'b0;
      last_d2_q <= 1'b0;
      best_q <= '0;
      best_rot_q <= '0;
      done_o <= 1'b0;
      mismatches_o <= '0;
      rotation_o <= '0;
    end else if (clear_i) begin
      issue_d1_q <= 1'b0;
      issue_d2_q <= 1'b0;
      last_d1_q <= 1'b0;
      last_d2_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      issue_d1_q <= issue_q != '0;
      last_d1_q <= issue_q != '0 && rotation_q == last_rotation;
      issue_d2_q <= issue_d1_q;
      last_d2_q <= last_d1_q;
      done_o <= 1'b0;
      if (issue_d2_q) begin
        if (rot_d2_q == '0 || count < best_q) begin
          best_q <= count;
          best_rot_q <= rot_d2_q;
        end
        if (last_d2_q) begin
          done_o <= 1'b1;
          if (rot_d2_q == '0 || count < best_q) begin
            mismatches_o <= count;
            rotation_o   <= rot_d2_q;
          end else begin
            mismatches_o <= best_q;
            rotation_o   <= best_rot_q;
          end
        end
      end
    end
  end

  `MG_ASSERT_NEVER(symbol_during_search, valid_i && issue_q != '0, clk_i, rst_ni)

endmodule
