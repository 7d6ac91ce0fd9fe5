// LLR scaling, descrambling and block output

`include "mg_assert.svh"

module mg_dmp_llr
  import mg_pkg::*;
#(
    localparam int unsigned TAG_W   = 2,
    localparam int unsigned ENTRY_W = TAG_W + 2 + 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // soft values from the framer
    input  logic                    push_i,
    input  logic        [TAG_W-1:0] push_tag_i,
    input  logic                    push_first_i,
    input  logic                    push_pair_i,
    input  logic signed [     15:0] push_value0_i,
    input  logic signed [     15:0] push_value1_i,
    // block description once the header is decoded
    input  logic                    info_valid_i,
    input  logic        [TAG_W-1:0] info_tag_i,
    input  logic                    info_drop_i,
    input  mg_rx_blk_t              info_blk_i,
    input  logic        [  E_W-1:0] info_length_i,
    input  logic        [     15:0] info_scale_i,
    input  logic        [      5:0] info_shift_i,
    input  logic                    abort_i,
    input  logic        [TAG_W-1:0] abort_tag_i,
    // outputs
    output logic                    blk_valid_o,
    output mg_rx_blk_t              blk_o,
    output logic                    llr_valid_o,
    output mg_llr_t                 llr_o,
    output logic                    llr_last_o,
    output logic                    blk_abort_o
);

  localparam int unsigned DEPTH = 8;

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    RUN,
    DROP
  } state_e;

  state_e state_q;
  logic [TAG_W-1:0] tag_q;
  logic info_q;
  logic info_drop_q;
  logic [TAG_W-1:0] info_tag_q;
  mg_rx_blk_t info_blk_q;
  logic [E_W-1:0] info_length_q;
  logic [15:0] info_scale_q;
  logic [5:0] info_shift_q;
  logic abort_q;
  logic [TAG_W-1:0] abort_tag_q;
  logic [E_W-1:0] length_q;
  logic [E_W-1:0] bit_q;
  logic [15:0] scale_q;
  logic [5:0] shift_q;
  logic second_q;
  logic [14:0] lfsr_q;

  logic fifo_push_ready;
  logic head_valid;
  logic head_pop;
  logic [ENTRY_W-1:0] head;
  // The queue never fills, the overflow assertion below checks it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAG_W-1:0] head_tag;
  logic head_first;
  logic head_pair;
  logic signed [15:0] head_value0;
  logic signed [15:0] head_value1;

  mg_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_i),
      .push_ready_o(fifo_push_ready),
      .push_data_i ({push_tag_i, push_first_i, push_pair_i, push_value1_i, push_value0_i}),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (fifo_count)
  );

  assign {head_tag, head_first, head_pair, head_value1, head_value0} = head;

  // Walk the queue block by block
  logic emit;
  logic head_ours;
  logic aborted;
  logic abort_done;
  logic signed [15:0] emit_value;

  assign head_ours = head_valid && head_tag == tag_q && !head_first;
  assign aborted = abort_q && abort_tag_q == tag_q;
  assign emit = state_q == RUN && head_valid && head_tag == tag_q
      && (!head_first || bit_q == '0 || second_q);
  assign emit_value = second_q ? head_value1 : head_value0;

  // Retire an abort once its block is dropped or cut short. The framer aborts
  // only blocks with queued values, so the tag is always reached.
  assign abort_done = aborted && (state_q == DROP
      || (state_q == WAIT && !(info_q && info_tag_q == tag_q))
      || (state_q == RUN && !emit && !head_ours));

  // Block description from the framer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= 1'b0;
      info_drop_q <= 1'b0;
      info_tag_q <= '0;
      info_blk_q <= '0;
      info_length_q <= '0;
      info_scale_q <= '0;
      info_shift_q <= '0;
      abort_q <= 1'b0;
      abort_tag_q <= '0;
    end else begin
      if (info_valid_i) begin
        info_q <= 1'b1;
        info_drop_q <= info_drop_i;
        info_tag_q <= info_tag_i;
        info_blk_q <= info_blk_i;
        info_length_q <= info_length_i;
        info_scale_q <= info_scale_i;
        info_shift_q <= info_shift_i;
      end else if (state_q == WAIT && info_q && info_tag_q == tag_q) begin
        info_q <= 1'b0;
      end
      if (abort_i) begin
        abort_q <= 1'b1;
        abort_tag_q <= abort_tag_i;
      end else if (abort_done) begin
        abort_q <= 1'b0;
      end
    end
  end

  always_comb begin
    head_pop = 1'b0;
    unique case (state_q)
      IDLE: head_pop = head_valid && !head_first;
      RUN: head_pop = emit && (second_q || !head_pair);
      DROP: head_pop = head_valid && (head_tag == tag_q || !head_first);
      default: head_pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      tag_q <= '0;
      length_q <= '0;
      bit_q <= '0;
      scale_q <= '0;
      shift_q <= '0;
      second_q <= 1'b0;
      blk_valid_o <= 1'b0;
      blk_o <= '0;
      blk_abort_o <= 1'b0;
    end else begin
      blk_valid_o <= 1'b0;
      blk_abort_o <= 1'b0;
      unique case (state_q)
        IDLE: begin
          if (head_valid && head_first) begin
            state_q <= WAIT;
            tag_q   <= head_tag;
          end
        end
        WAIT: begin
          if (info_q && info_tag_q == tag_q) begin
            if (info_drop_q) begin
              state_q <= DROP;
            end else begin
              state_q <= RUN;
              blk_valid_o <= 1'b1;
              blk_o <= info_blk_q;
              length_q <= info_length_q;
              scale_q <= info_scale_q;
              shift_q <= info_shift_q;
              bit_q <= '0;
              second_q <= 1'b0;
            end
          end else if (aborted) begin
            state_q <= DROP;
          end
        end
        RUN: begin
          if (emit) begin
            second_q <= head_pair && !second_q;
            bit_q <= bit_q + E_W'(1);
            if (bit_q == length_q - E_W'(1)) begin
              state_q <= IDLE;
            end
          end else if (aborted && !head_ours) begin
            state_q <= IDLE;
            blk_abort_o <= 1'b1;
          end
        end
        DROP: begin
          if (head_valid && head_first && head_tag != tag_q) begin
            state_q <= WAIT;
            tag_q   <= head_tag;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  // Scale, round and saturate. The rounding is split around the shift to avoid
  // a wide adder: floor((p + 2^(T-1)) / 2^T) equals
  // floor((floor(p / 2^(T-1)) + 1) / 2), and the coarse value clamped to
  // 7 bits still saturates the same way.
  localparam int unsigned COARSE_W = 7;
  localparam int unsigned PIPE = 5;

  logic [PIPE-1:0] valid_pipe_q;
  logic [PIPE-1:0] last_pipe_q;
  logic [PIPE-1:0] first_pipe_q;
  logic [5:0] shift_pipe_q[3];
  logic signed [15:0] emit_value_q;
  logic signed [32:0] product;
  logic signed [32:0] shifted;
  logic signed [COARSE_W-1:0] coarse_q;
  logic signed [COARSE_W:0] rounded;
  mg_llr_t llr_q;

  // Register the value taken from the queue, so that the multiplier starts
  // from flops. The pipes below are a stage longer for it.
  always_ff @(posedge clk_i) begin
    emit_value_q <= emit_value;
  end

  mg_mult #(
      .A_W(16),
      .B_W(17)
  ) u_scale (
      .clk_i(clk_i),
      .a_i  (emit_value_q),
      .b_i  ($signed({1'b0, scale_q})),
      .p_o  (product)
  );

  assign shifted = product >>> (shift_pipe_q[2] - 6'd1);
  assign rounded = ((COARSE_W + 1)'(coarse_q) + 8'sd1) >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      last_pipe_q <= '0;
      first_pipe_q <= '0;
      shift_pipe_q[0] <= '0;
      shift_pipe_q[1] <= '0;
      shift_pipe_q[2] <= '0;
      coarse_q <= '0;
      llr_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[PIPE-2:0], emit};
      last_pipe_q <= {last_pipe_q[PIPE-2:0], emit && bit_q == length_q - E_W'(1)};
      first_pipe_q <= {first_pipe_q[PIPE-2:0], emit && bit_q == '0};
      shift_pipe_q[0] <= shift_q;
      shift_pipe_q[1] <= shift_pipe_q[0];
      shift_pipe_q[2] <= shift_pipe_q[1];

      // Shift and clamp
      if (shifted > 33'sd63) begin
        coarse_q <= 7'sd63;
      end else if (shifted < -33'sd64) begin
        coarse_q <= -7'sd64;
      end else begin
        coarse_q <= COARSE_W'(shifted);
      end

      // Round and saturate
      if (rounded > 8'sd31) begin
        llr_q <= mg_llr_t'(LLR_MAX);
      end else if (rounded < -8'sd31) begin
        llr_q <= mg_llr_t'(-LLR_MAX);
      end else begin
        llr_q <= mg_llr_t'(rounded);
      end
    end
  end

  // Descramble by sign
  logic [14:0] lfsr_now;
  logic flip;

  assign lfsr_now = first_pipe_q[PIPE-1] ? SCRAMBLER_SEED : lfsr_q;
  assign flip = lfsr_now[14] ^ lfsr_now[13];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= SCRAMBLER_SEED;
      llr_valid_o <= 1'b0;
      llr_o <= '0;
      llr_last_o <= 1'b0;
    end else begin
      llr_valid_o <= valid_pipe_q[PIPE-1];
      llr_last_o  <= last_pipe_q[PIPE-1];
      if (valid_pipe_q[PIPE-1]) begin
        lfsr_q <= {lfsr_now[13:0], flip};
        llr_o  <= flip ? -llr_q : llr_q;
      end
    end
  end

  `MG_ASSERT_NEVER(fifo_overflow, push_i && !fifo_push_ready, clk_i, rst_ni)
  `MG_ASSERT(llr_in_range, !llr_valid_o || llr_o != mg_llr_t'(-32), clk_i, rst_ni)
  `MG_ASSERT_NEVER(info_overrun, info_valid_i && info_q && state_q != WAIT, clk_i, rst_ni)

endmodule
