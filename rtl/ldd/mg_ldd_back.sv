// Decoder write-back: posterior update, stop rule and shift back

`include "mg_assert.svh"

module mg_ldd_back
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          bg1_i,
    input  logic   [        6:0]          zc_i,
    // variable-to-check values, one pass per clock
    input  logic                          push_i,
    input  entry_t                        push_entry_i,
    input  logic   [  LANES-1:0][P_W-1:0] push_q_i,
    input  logic   [  LANES-1:0]          push_psign_i,
    // finished rows
    input  logic                          fin_valid_i,
    input  logic   [QFIFO_W-1:0]          fin_passes_i,
    input  logic                          fin_iter_last_i,
    input  rec_t   [ ZC_MAX-1:0]          fin_rec_i,
    // a pass left the FIFO
    output logic                          pop_o,
    // the column is written within a clock, so a read may go ahead
    output logic                          clear_valid_o,
    output logic   [  COL_W-1:0]          clear_col_o,
    // posterior write
    output logic                          wr_en_o,
    output logic   [  COL_W-1:0]          wr_col_o,
    output logic   [ ZC_MAX-1:0][P_W-1:0] wr_data_o,
    // end of an iteration
    output logic                          iter_done_o,
    output logic                          iter_pass_o,
    output logic                          idle_o
);

  localparam int unsigned ENTRY_W = $bits(entry_t) + LANES * (P_W + 1);
  localparam int unsigned PTR_W = $clog2(QFIFO_DEPTH);
  localparam int unsigned RQ_DEPTH = 2;

  typedef struct packed {
    entry_t                    entry;
    logic [LANES-1:0][P_W-1:0] q;
    logic [LANES-1:0]          psign;
  } fifo_word_t;

  typedef struct packed {
    rec_t [ZC_MAX-1:0]  rec;
    logic [QFIFO_W-1:0] passes;
    logic               iter_last;
  } row_t;

  // Q FIFO
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [QFIFO_W-1:0] count_q;
  logic push;
  logic pop;
  fifo_word_t push_word;
  fifo_word_t pop_word;

  // Finished rows waiting for the write-back
  row_t row_q[RQ_DEPTH];
  logic rq_head_q;
  logic [1:0] rq_count_q;
  row_t next_row;
  logic start_row;
  logic take_queued;
  logic rq_push;

  // Row being written back
  logic wb_active_q;
  logic [QFIFO_W-1:0] wb_left_q;
  logic wb_iter_last_q;
  rec_t [ZC_MAX-1:0] wb_record_q;
  logic hold_q;
  logic [QFIFO_W-1:0] left_now;
  logic iter_last_now;

  // Update stage
  logic w1_valid_q;
  entry_t w1;
  logic [LANES-1:0][P_W-1:0] p_new;
  logic [LANES-1:0] hard;
  logic [LANES-1:0] lane_valid;
  rec_t [LANES-1:0] pass_rec;
  logic [SLOTS-1:0] parity_q;
  logic [SLOTS-1:0] parity_next;
  logic [SLOTS-1:0] slot_valid;
  logic changed;
  logic unused_entry;
  logic row_bad;
  logic row_end;
  logic iter_ok_q;
  logic iter_ok_next;
  logic [ZC_MAX-1:0][P_W-1:0] gather_q;
  logic w2_valid_q;
  logic [COL_W-1:0] w2_col_q;
  logic [SHIFT_W-1:0] w2_ishift_q;
  logic w3_valid_q;
  logic [COL_W-1:0] w3_col_q;
  logic w4_valid_q;
  logic [COL_W-1:0] w4_col_q;
  logic rotated_valid;
  logic [ZC_MAX-1:0][P_W-1:0] rotated;

  // Push from the check-node side
  assign push = push_i && !flush_i;
  assign push_word.entry = push_entry_i;
  assign push_word.q = push_q_i;
  assign push_word.psign = push_psign_i;

  // Pop once the row's record is final, and stop at the end of an iteration
  // until its outcome is known
  assign left_now = wb_active_q ? wb_left_q : next_row.passes;
  assign iter_last_now = wb_active_q ? wb_iter_last_q : next_row.iter_last;
  assign next_row = (rq_count_q != 0) ? row_q[rq_head_q] : '{
          rec: fin_rec_i,
          passes: fin_passes_i,
          iter_last: fin_iter_last_i
      };
  assign pop = !flush_i && !hold_q && (wb_active_q || rq_count_q != 0 || fin_valid_i);
  assign start_row = pop && !wb_active_q;
  assign take_queued = start_row && rq_count_q != 0;
  assign rq_push = fin_valid_i && !flush_i && !(start_row && rq_count_q == 0);
  assign pop_o = pop;

  mg_ram_1r1w #(
      .DEPTH(QFIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (pop),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(pop_word),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(QFIFO_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(QFIFO_DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + QFIFO_W'(push) - QFIFO_W'(pop);
    end
  end

  // Queue finished rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_head_q  <= 1'b0;
      rq_count_q <= '0;
    end else if (flush_i) begin
      rq_head_q  <= 1'b0;
      rq_count_q <= '0;
    end else begin
      if (take_queued) begin
        rq_head_q <= !rq_head_q;
      end
      rq_count_q <= rq_count_q + 2'(rq_push) - 2'(take_queued);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_push) begin
      row_q[rq_head_q^rq_count_q[0]] <= '{
          rec: fin_rec_i,
          passes: fin_passes_i,
          iter_last: fin_iter_last_i
      };
    end
  end

  // Track the row being written back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_active_q <= 1'b0;
      wb_left_q <= '0;
      wb_iter_last_q <= 1'b0;
      hold_q <= 1'b0;
    end else if (flush_i) begin
      wb_active_q <= 1'b0;
      wb_left_q <= '0;
      wb_iter_last_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      if (pop) begin
        wb_active_q <= left_now != QFIFO_W'(1);
        wb_left_q <= left_now - 1'b1;
        wb_iter_last_q <= iter_last_now;
        if (left_now == QFIFO_W'(1) && iter_last_now) begin
          hold_q <= 1'b1;
        end
      end
      if (w1_valid_q && w1.iter_last && w1.last_pass) begin
        hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_row) begin
      wb_record_q <= next_row.rec;
    end
  end

  // Update the posteriors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= pop;
    end
  end

  assign w1 = pop_word.entry;
  assign unused_entry = ^w1.row;

  // Select the lanes of this pass
  always_comb begin
    pass_rec   = '0;
    lane_valid = '0;
    for (int unsigned pass = 0; pass < PASSES_MAX; pass++) begin
      if (w1.pass == PASS_W'(pass)) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (pass * LANES + lane < ZC_MAX) begin
            pass_rec[lane]   = wb_record_q[pass*LANES+lane];
            lane_valid[lane] = 7'(pass * LANES + lane) < zc_i;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic signed [R_W-1:0] r_new;
      logic q_sign;
      q_sign = pop_word.q[lane][P_W-1];
      r_new = message(pass_rec[lane], w1.k, q_sign);
      p_new[lane] = saturate((P_W + 1)'($signed(pop_word.q[lane])) + (P_W + 1)'(r_new));
      hard[lane] = p_new[lane][P_W-1];
    end
  end

  // Check row parity and sign changes
  always_comb begin
    parity_next = parity_q;
    for (int unsigned pass = 0; pass < PASSES_MAX; pass++) begin
      if (w1.pass == PASS_W'(pass)) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          parity_next[pass*LANES+lane] = w1.first_in_row ? hard[lane] :
              parity_q[pass*LANES+lane] ^ hard[lane];
        end
      end
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_valid[slot] = slot < int'(zc_i);
    end
  end

  assign changed = |((hard ^ pop_word.psign) & lane_valid);
  assign row_end = w1.last_in_row && w1.last_pass;
  assign row_bad = |(parity_next & slot_valid);
  assign iter_ok_next = iter_ok_q && !changed && !(row_end && row_bad);

  always_ff @(posedge clk_i) begin
    if (w1_valid_q) begin
      parity_q <= parity_next;
      for (int unsigned pass = 0; pass < PASSES_MAX; pass++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (pass * LANES + lane < ZC_MAX && w1.pass == PASS_W'(pass)) begin
            gather_q[pass*LANES+lane] <= p_new[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_ok_q   <= 1'b1;
      iter_done_o <= 1'b0;
      iter_pass_o <= 1'b0;
    end else begin
      iter_done_o <= 1'b0;
      if (flush_i) begin
        iter_ok_q <= 1'b1;
      end else if (w1_valid_q) begin
        if (w1.iter_last && w1.last_pass) begin
          iter_ok_q   <= 1'b1;
          iter_done_o <= 1'b1;
          iter_pass_o <= iter_ok_next;
        end else begin
          iter_ok_q <= iter_ok_next;
        end
      end
    end
  end

  // Shift back into column order once the column is complete
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w2_valid_q <= 1'b0;
      w3_valid_q <= 1'b0;
      w4_valid_q <= 1'b0;
    end else begin
      w2_valid_q <= w1_valid_q && w1.last_pass;
      w3_valid_q <= w2_valid_q;
      w4_valid_q <= w3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w1_valid_q && w1.last_pass) begin
      w2_col_q <= w1.col;
      w2_ishift_q <= w1.ishift;
    end
    if (w2_valid_q) begin
      w3_col_q <= w2_col_q;
    end
    if (w3_valid_q) begin
      w4_col_q <= w3_col_q;
    end
  end

  mg_ldd_rotate #(
      .WIDTH(P_W)
  ) u_rotate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (1'b0),
      .valid_i (w2_valid_q),
      .bg1_i   (bg1_i),
      .amount_i(w2_ishift_q),
      .data_i  (gather_q),
      .valid_o (rotated_valid),
      .data_o  (rotated)
  );

  assign clear_valid_o = w2_valid_q;
  assign clear_col_o = w2_col_q;
  assign wr_en_o = rotated_valid;
  assign wr_col_o = w4_col_q;
  assign wr_data_o = rotated;
  assign idle_o = !w1_valid_q && !w2_valid_q && !w3_valid_q && !w4_valid_q;

  `MG_ASSERT_NEVER(fifo_overflow, push && count_q == QFIFO_W'(QFIFO_DEPTH) && !pop, clk_i, rst_ni)
  `MG_ASSERT_NEVER(fifo_underflow, pop && count_q == '0, clk_i, rst_ni)
  `MG_ASSERT_NEVER(row_queue_overflow, rq_push && rq_count_q == 2'(RQ_DEPTH) && !take_queued,
                   clk_i, rst_ni)
  `MG_ASSERT_NEVER(flush_loses_update, flush_i && w1_valid_q, clk_i, rst_ni)
  `MG_ASSERT(rotate_aligned, rotated_valid == w4_valid_q, clk_i, rst_ni)

endmodule
