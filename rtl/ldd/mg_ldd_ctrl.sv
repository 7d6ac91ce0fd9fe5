// Decoder sequencing: schedule, hazards and iterations

`include "mg_assert.svh"

module mg_ldd_ctrl
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // complete blocks
    input  logic                      full_valid_i,
    input  logic                      full_buf_i,
    input  mg_rx_blk_t                full_blk_i,
    input  logic         [ITER_W-1:0] full_max_iter_i,
    output logic                      take_o,
    output logic                      release_o,
    output logic                      release_buf_o,
    // codeword buffer read
    output logic                      cw_rd_en_o,
    output logic                      cw_rd_buf_o,
    output logic         [ COL_W-1:0] cw_rd_col_o,
    input  logic                      cw_write_i,
    // block constants
    output logic                      bg1_o,
    output logic         [       6:0] zc_o,
    output logic         [PASS_W-1:0] last_pass_o,
    output logic         [ COL_W-1:0] fill_col_o,
    output logic         [       6:0] fill_off_o,
    // items
    output logic                      issue_o,
    output desc_t                     issue_desc_o,
    output logic                      flush_o,
    // write-back progress
    input  logic                      pop_i,
    input  logic                      clear_valid_i,
    input  logic         [ COL_W-1:0] clear_col_i,
    input  logic                      iter_done_i,
    input  logic                      iter_pass_i,
    input  logic                      back_idle_i,
    input  logic                      ded_i,
    // output buffer
    input  logic                      out_busy_i,
    output logic                      commit_o,
    output mg_dec_info_t              commit_info_o
);

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_DECODE   = 3'd1,
    ST_DRAIN    = 3'd2,
    ST_WAIT_OUT = 3'd3,
    ST_COPY     = 3'd4,
    ST_FINISH   = 3'd5
  } state_e;

  localparam int unsigned CREDIT_W = QFIFO_W + 1;
  localparam int unsigned COPY_TAIL = 3;

  state_e state_q;
  mg_rx_blk_t blk_q;
  logic buf_q;
  logic coded_q;
  blk_cfg_t cfg_q;
  logic [ITER_W-1:0] max_iter_q;
  logic [POS_W-1:0] items_q;
  logic [POS_W-1:0] pos_q;
  logic [ITER_W-1:0] iss_iter_q;
  logic iss_done_q;
  logic [PASS_W-1:0] wait_q;
  logic [CREDIT_W-1:0] credit_q;
  logic [2**COL_W-1:0] pending_q;
  logic [ITER_W-1:0] done_iter_q;
  logic uncorrectable_q;
  logic ded_seen_q;
  logic released_q;
  logic [1:0] release_pipe_q;
  logic [COL_W-1:0] copy_col_q;
  logic [1:0] tail_q;

  blk_cfg_t new_cfg;
  logic [ITER_W-1:0] new_max_iter;
  logic [POS_W-1:0] new_items;
  logic [CREDIT_W-1:0] passes;
  item_t cand;
  logic iter1;
  logic iter_last;
  logic stop;
  logic cw_hold;
  logic issue_decode;
  logic issue_copy;
  logic take;
  logic unused_cfg;

  // The stream fields are for the input side
  assign unused_cfg = ^{cfg_q.e_len, cfg_q.kb, cfg_q.fill_last_col, cfg_q.fill_last_off,
                        cfg_q.odd_col, cfg_q.odd_off, cfg_q.layers};

  // Look up the block constants
  assign new_cfg = BLK_CFG[{full_blk_i.hdr.rate, full_blk_i.hdr.size}];
  assign new_max_iter = (full_max_iter_i == '0) ? ITER_W'(1) :
      (full_max_iter_i > ITER_W'(ITER_MAX)) ? ITER_W'(ITER_MAX) : full_max_iter_i;

  always_comb begin
    new_items = '0;
    case (full_blk_i.hdr.size)
      SIZE_512:
      new_items = new_cfg.bg1 ? ROWS_BG1[0][new_cfg.layers[LAYER_W-1:0]] : ROWS_BG2[0][new_cfg.layers[LAYER_W-1:0]];
      SIZE_768:
      new_items = new_cfg.bg1 ? ROWS_BG1[1][new_cfg.layers[LAYER_W-1:0]] : ROWS_BG2[1][new_cfg.layers[LAYER_W-1:0]];
      default:
      new_items = new_cfg.bg1 ? ROWS_BG1[2][new_cfg.layers[LAYER_W-1:0]] : ROWS_BG2[2][new_cfg.layers[LAYER_W-1:0]];
    endcase
  end

  assign bg1_o = coded_q && cfg_q.bg1;
  assign zc_o = cfg_q.zc;
  assign last_pass_o = bg1_o ? PASS_W'(PASSES_BG1 - 1) : PASS_W'(PASSES_BG2 - 1);
  assign passes = CREDIT_W'(last_pass_o) + 1'b1;
  assign fill_col_o = cfg_q.fill_col;
  assign fill_off_o = coded_q ? cfg_q.fill_off : '0;

  // Fetch the next circulant
  always_comb begin
    case (blk_q.hdr.size)
      SIZE_512: cand = cfg_q.bg1 ? SCHED_BG1[0][pos_q] : SCHED_BG2[0][pos_q];
      SIZE_768: cand = cfg_q.bg1 ? SCHED_BG1[1][pos_q] : SCHED_BG2[1][pos_q];
      default:  cand = cfg_q.bg1 ? SCHED_BG1[2][pos_q] : SCHED_BG2[2][pos_q];
    endcase
  end

  assign iter1 = iss_iter_q == ITER_W'(1);
  assign iter_last = pos_q == items_q - 1'b1;

  // Stop after a passing iteration or the last allowed one
  assign stop = state_q == ST_DECODE && iter_done_i
      && (iter_pass_i || done_iter_q + 1'b1 == max_iter_q);
  assign flush_o = stop;

  // Give the codeword buffer port to a column write of the input side
  assign cw_hold = cw_write_i && (state_q == ST_COPY ? !coded_q
      : iter1 && cand.first_occ && cand.col >= COL_W'(2));

  // Issue when the column is not waiting for a write-back and the Q FIFO
  // has room for every pass of the item
  assign issue_decode = state_q == ST_DECODE && !stop && !iss_done_q && wait_q == '0
      && !pending_q[cand.col] && credit_q + passes <= CREDIT_W'(QFIFO_DEPTH) && !cw_hold;
  assign issue_copy = state_q == ST_COPY && !cw_hold;
  assign issue_o = issue_decode || issue_copy;

  always_comb begin
    issue_desc_o = '0;
    if (issue_copy) begin
      issue_desc_o.copy = 1'b1;
      issue_desc_o.cw_read = !coded_q;
      issue_desc_o.item.col = copy_col_q;
    end else begin
      issue_desc_o.item = cand;
      issue_desc_o.iter1 = iter1;
      issue_desc_o.iter_last = iter_last;
      issue_desc_o.cw_read = iter1 && cand.first_occ && cand.col >= COL_W'(2);
      issue_desc_o.zero = iter1 && cand.first_occ && cand.col < COL_W'(2);
    end
  end

  assign cw_rd_en_o = issue_o && issue_desc_o.cw_read;
  assign cw_rd_buf_o = buf_q;
  assign cw_rd_col_o = issue_desc_o.item.col;

  assign take = state_q == ST_IDLE && full_valid_i;
  assign take_o = take;

  // Step through the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      blk_q <= '0;
      buf_q <= 1'b0;
      coded_q <= 1'b0;
      cfg_q <= '0;
      max_iter_q <= ITER_W'(1);
      items_q <= '0;
      pos_q <= '0;
      iss_iter_q <= ITER_W'(1);
      iss_done_q <= 1'b0;
      wait_q <= '0;
      done_iter_q <= '0;
      uncorrectable_q <= 1'b0;
      copy_col_q <= '0;
      tail_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (take) begin
            blk_q <= full_blk_i;
            buf_q <= full_buf_i;
            coded_q <= full_blk_i.hdr.rate != RATE_UNCODED;
            cfg_q <= new_cfg;
            max_iter_q <= new_max_iter;
            items_q <= new_items;
            pos_q <= '0;
            iss_iter_q <= ITER_W'(1);
            iss_done_q <= 1'b0;
            wait_q <= '0;
            done_iter_q <= '0;
            uncorrectable_q <= 1'b0;
            state_q <= (full_blk_i.hdr.rate != RATE_UNCODED) ? ST_DECODE : ST_WAIT_OUT;
          end
        end
        ST_DECODE: begin
          if (issue_decode) begin
            wait_q <= last_pass_o;
            if (iter_last) begin
              pos_q <= '0;
              iss_iter_q <= iss_iter_q + 1'b1;
              iss_done_q <= iss_iter_q == max_iter_q;
            end else begin
              pos_q <= pos_q + 1'b1;
            end
          end else if (wait_q != '0) begin
            wait_q <= wait_q - 1'b1;
          end
          if (iter_done_i) begin
            done_iter_q <= done_iter_q + 1'b1;
          end
          if (stop) begin
            uncorrectable_q <= !iter_pass_i;
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (back_idle_i) begin
            state_q <= ST_WAIT_OUT;
          end
        end
        ST_WAIT_OUT: begin
          if (!out_busy_i) begin
            copy_col_q <= '0;
            state_q <= ST_COPY;
          end
        end
        ST_COPY: begin
          if (issue_copy) begin
            copy_col_q <= copy_col_q + 1'b1;
            if (copy_col_q == cfg_q.info_cols - 1'b1) begin
              tail_q  <= 2'(COPY_TAIL);
              state_q <= ST_FINISH;
            end
          end
        end
        ST_FINISH: begin
          tail_q <= tail_q - 1'b1;
          if (tail_q == 2'd1) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Mark columns with a write-back in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (stop || take) begin
      pending_q <= '0;
    end else begin
      if (clear_valid_i) begin
        pending_q[clear_col_i] <= 1'b0;
      end
      if (issue_decode) begin
        pending_q[cand.col] <= 1'b1;
      end
    end
  end

  // Count passes issued and not yet read back from the Q FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (stop || take) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + (issue_decode ? passes : '0) - CREDIT_W'(pop_i);
    end
  end

  // The codeword buffer is free once the first iteration has read it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b1;
      release_pipe_q <= '0;
    end else begin
      release_pipe_q <= {release_pipe_q[0], issue_decode && iter1 && iter_last};
      if (take) begin
        released_q <= 1'b0;
      end else if (release_o) begin
        released_q <= 1'b1;
      end
    end
  end

  assign commit_o = state_q == ST_FINISH && tail_q == 2'd1;
  assign release_o = !released_q && (release_pipe_q[1] || commit_o);
  assign release_buf_o = buf_q;

  // Collect memory errors of this block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ded_seen_q <= 1'b0;
    end else if (take) begin
      ded_seen_q <= 1'b0;
    end else if (ded_i) begin
      ded_seen_q <= 1'b1;
    end
  end

  assign commit_info_o.hdr = blk_q.hdr;
  assign commit_info_o.esn0 = blk_q.esn0;
  assign commit_info_o.uncorrectable = coded_q && uncorrectable_q;
  assign commit_info_o.mem_error = ded_seen_q || ded_i;
  assign commit_info_o.iterations = coded_q ? done_iter_q : '0;

  `MG_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MG_ASSERT(credit_bounded, credit_q <= CREDIT_W'(QFIFO_DEPTH), clk_i, rst_ni)
  `MG_ASSERT_NEVER(credit_underflow, pop_i && credit_q == '0, clk_i, rst_ni)
  `MG_ASSERT_NEVER(clear_without_pending,
                   clear_valid_i && !pending_q[clear_col_i] && state_q == ST_DECODE, clk_i, rst_ni)
  `MG_ASSERT_NEVER(done_outside_decode, iter_done_i && state_q != ST_DECODE, clk_i, rst_ni)
  `MG_ASSERT_NEVER(read_meets_write, cw_rd_en_o && cw_write_i, clk_i, rst_ni)
  `MG_ASSERT(copy_waits_for_output, !issue_copy || !out_busy_i, clk_i, rst_ni)
  `MG_ASSERT(iterations_bounded, done_iter_q <= max_iter_q, clk_i, rst_ni)

endmodule
