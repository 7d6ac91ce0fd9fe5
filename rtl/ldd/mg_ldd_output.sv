// Decoded block output

`include "mg_assert.svh"

module mg_ldd_output
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      bg1_i,
    // hard decisions of one column
    input  logic                      copy_valid_i,
    input  logic         [ COL_W-1:0] copy_col_i,
    input  logic         [ZC_MAX-1:0] copy_bits_i,
    // the block is complete
    input  logic                      commit_i,
    input  mg_dec_info_t              commit_info_i,
    output logic                      busy_o,
    // beats
    output logic                      dec_valid_o,
    input  logic                      dec_ready_i,
    output mg_dec_beat_t              dec_o
);

  logic [OUT_BITS-1:0] bits_q;
  logic busy_q;
  mg_dec_info_t info_q;
  logic [BLK_WORD_IDX_W-1:0] beat_q;
  logic [BLK_WORD_IDX_W-1:0] last_beat;

  // Place a column at its bit positions
  always_ff @(posedge clk_i) begin
    if (copy_valid_i) begin
      for (int unsigned position = 0; position < OUT_BITS; position++) begin
        if (bg1_i) begin
          if (copy_col_i == COL_W'(position / ZC_BG1)) begin
            bits_q[position] <= copy_bits_i[position%ZC_BG1];
          end
        end else if (position < K_BG2) begin
          if (copy_col_i == COL_W'(position / ZC_BG2)) begin
            bits_q[position] <= copy_bits_i[position%ZC_BG2];
          end
        end
      end
    end
  end

  // Send K'/64 words, one per beat
  always_comb begin
    case (info_q.hdr.size)
      SIZE_512: last_beat = BLK_WORD_IDX_W'(512 / WORD_W - 1);
      SIZE_768: last_beat = BLK_WORD_IDX_W'(768 / WORD_W - 1);
      default:  last_beat = BLK_WORD_IDX_W'(1024 / WORD_W - 1);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      beat_q <= '0;
      info_q <= '0;
    end else begin
      if (commit_i) begin
        busy_q <= 1'b1;
        beat_q <= '0;
        info_q <= commit_info_i;
      end else if (busy_q && dec_ready_i) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == last_beat) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign dec_valid_o = busy_q;
  assign dec_o.info = info_q;
  assign dec_o.data = bits_q[{1'b0, beat_q, 6'b0}+:WORD_W];
  assign dec_o.last = beat_q == last_beat;

  `MG_ASSERT_KNOWN(ready_known, dec_ready_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(commit_while_busy, commit_i && busy_q, clk_i, rst_ni)
  `MG_ASSERT_NEVER(copy_while_busy, copy_valid_i && busy_q, clk_i, rst_ni)
  `MG_ASSERT(beat_held, dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(dec_o), clk_i,
             rst_ni)

endmodule
