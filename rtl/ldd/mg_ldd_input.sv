// De-rate-matching into the codeword buffers

`include "mg_assert.svh"

module mg_ldd_input
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Only the modulation is used here
    // verilator lint_off UNUSEDSIGNAL
    input  mg_phy_cfg_t                 rx_phy_i,
    // verilator lint_on UNUSEDSIGNAL
    input  mg_ldd_cfg_t                 cfg_i,
    input  logic                        blk_valid_i,
    input  mg_rx_blk_t                  blk_i,
    input  logic                        llr_valid_i,
    input  mg_llr_t                     llr_i,
    input  logic                        llr_last_i,
    input  logic                        blk_abort_i,
    // complete blocks, oldest first
    output logic                        full_valid_o,
    output logic                        full_buf_o,
    output mg_rx_blk_t                  full_blk_o,
    output logic        [   ITER_W-1:0] full_max_iter_o,
    input  logic                        take_i,
    input  logic                        release_i,
    input  logic                        release_buf_i,
    // codeword buffer write
    output logic                        wr_en_o,
    output logic                        wr_buf_o,
    output logic        [    COL_W-1:0] wr_col_o,
    output logic        [CW_WORD_W-1:0] wr_code_o,
    output logic                        dropped_busy_o
);

  typedef enum logic [1:0] {
    BUF_FREE = 2'd0,
    BUF_FILL = 2'd1,
    BUF_FULL = 2'd2,
    BUF_DEC  = 2'd3
  } buf_state_e;

  typedef logic [ZC_MAX-1:0][LLR_W-1:0] column_t;

  buf_state_e [1:0] buf_state_q;
  buf_state_e [1:0] buf_state_d;
  mg_rx_blk_t blk_q[2];
  logic [ITER_W-1:0] max_iter_q[2];
  logic wr_ptr_q;
  logic rd_ptr_q;

  logic recv_q;
  logic cur_buf_q;
  blk_cfg_t cfg_q;
  logic coded_q;
  logic two_streams_q;
  logic share_q;
  logic odd_first_q;
  logic [E_W-1:0] count_q;
  logic [1:0][COL_W-1:0] col_q;
  logic [1:0][6:0] off_q;
  column_t staging_q[2];
  column_t boundary_q;

  logic wq_valid_q;
  logic wq_buf_q;
  logic wq_last_q;
  logic [COL_W-1:0] wq_col_q;
  column_t wq_data_q;

  logic header;
  logic size_ok;
  logic accept;
  logic abandon;
  logic take_llr;
  logic stream;
  logic [COL_W-1:0] col;
  logic [6:0] off;
  logic final_llr;
  logic stream_last;
  logic at_fill;
  logic col_end;
  logic close;
  logic to_boundary;
  logic merge;
  column_t data;
  blk_cfg_t new_cfg;
  logic new_two_streams;
  logic [COL_W-1:0] next_col;
  logic [6:0] next_off;
  logic unused_cfg;

  // The layer count, info columns and filler column are for the decoder
  assign unused_cfg = ^{cfg_q.bg1, cfg_q.odd_col, cfg_q.odd_off, cfg_q.layers, cfg_q.info_cols,
                        cfg_q.fill_col, cfg_q.fill_off};

  // Accept a header
  assign header = blk_valid_i;
  assign size_ok = blk_i.hdr.size != SIZE_RSVD;
  assign abandon = recv_q && (blk_abort_i || header || (llr_valid_i && llr_last_i && !final_llr));
  assign accept = header && size_ok && (buf_state_q[wr_ptr_q] == BUF_FREE || recv_q);
  assign dropped_busy_o = header && size_ok && !accept;
  assign new_cfg = BLK_CFG[{blk_i.hdr.rate, blk_i.hdr.size}];
  assign new_two_streams = blk_i.hdr.rate != RATE_UNCODED
      && (rx_phy_i.modulation == MOD_QPSK || rx_phy_i.modulation == MOD_DQPSK);

  // Place this LLR
  assign take_llr = recv_q && llr_valid_i && !blk_abort_i && !header;
  assign stream = two_streams_q && count_q[0];
  assign col = col_q[stream];
  assign off = off_q[stream];
  assign final_llr = count_q == cfg_q.e_len - 1'b1;
  assign stream_last = (two_streams_q && !stream) ? count_q == cfg_q.e_len - E_W'(2) : final_llr;
  assign at_fill = coded_q && col == cfg_q.fill_last_col && off == cfg_q.fill_last_off;
  assign col_end = off == cfg_q.zc - 1'b1;
  assign close = col_end || at_fill || stream_last;
  assign to_boundary = share_q && stream && odd_first_q;
  assign merge = share_q && !stream && stream_last;

  always_comb begin
    data = staging_q[stream];
    data[off] = llr_i;
    if (merge) begin
      data = data | boundary_q;
    end
  end

  always_comb begin
    if (at_fill) begin
      next_col = cfg_q.kb;
      next_off = '0;
    end else if (col_end) begin
      next_col = col + 1'b1;
      next_off = '0;
    end else begin
      next_col = col;
      next_off = off + 1'b1;
    end
  end

  // Track the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_q <= 1'b0;
      cur_buf_q <= 1'b0;
      cfg_q <= '0;
      coded_q <= 1'b0;
      two_streams_q <= 1'b0;
      share_q <= 1'b0;
      odd_first_q <= 1'b0;
      count_q <= '0;
      col_q <= '0;
      off_q <= '0;
      wr_ptr_q <= 1'b0;
    end else begin
      if (abandon) begin
        recv_q <= 1'b0;
      end
      if (accept) begin
        recv_q <= 1'b1;
        cur_buf_q <= wr_ptr_q;
        cfg_q <= new_cfg;
        coded_q <= blk_i.hdr.rate != RATE_UNCODED;
        two_streams_q <= new_two_streams;
        share_q <= new_two_streams && new_cfg.odd_off != '0;
        odd_first_q <= 1'b1;
        count_q <= '0;
        col_q[0] <= (blk_i.hdr.rate == RATE_UNCODED) ? '0 : COL_W'(2);
        off_q[0] <= '0;
        col_q[1] <= new_cfg.odd_col;
        off_q[1] <= new_cfg.odd_off;
      end else if (take_llr) begin
        count_q <= count_q + 1'b1;
        col_q[stream] <= next_col;
        off_q[stream] <= next_off;
        if (close && to_boundary) begin
          odd_first_q <= 1'b0;
        end
        if (final_llr) begin
          recv_q   <= 1'b0;
          wr_ptr_q <= !wr_ptr_q;
        end
      end
    end
  end

  // Fill the staging columns, cleared at every header
  always_ff @(posedge clk_i) begin
    if (header) begin
      staging_q[0] <= '0;
      staging_q[1] <= '0;
      boundary_q   <= '0;
    end else if (take_llr) begin
      if (close) begin
        staging_q[stream] <= '0;
      end else begin
        staging_q[stream][off] <= llr_i;
      end
      if (close && to_boundary) begin
        boundary_q <= data;
      end
    end
  end

  // Queue the column write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= 1'b0;
      wq_last_q  <= 1'b0;
    end else begin
      wq_valid_q <= take_llr && close && !to_boundary;
      wq_last_q  <= take_llr && close && final_llr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_llr && close) begin
      wq_buf_q  <= cur_buf_q;
      wq_col_q  <= col;
      wq_data_q <= data;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_enc
    mg_secded_enc #(
        .DATA_W(CW_DATA_W)
    ) u_enc (
        .data_i(wq_data_q[group*GROUP+:GROUP]),
        .code_o(wr_code_o[group*CW_CODE_W+:CW_CODE_W])
    );
  end

  assign wr_en_o  = wq_valid_q;
  assign wr_buf_o = wq_buf_q;
  assign wr_col_o = wq_col_q;

  // Hand buffers over
  always_comb begin
    buf_state_d = buf_state_q;
    if (wq_valid_q && wq_last_q) begin
      buf_state_d[wq_buf_q] = BUF_FULL;
    end
    if (release_i) begin
      buf_state_d[release_buf_i] = BUF_FREE;
    end
    if (take_i) begin
      buf_state_d[rd_ptr_q] = BUF_DEC;
    end
    if (abandon) begin
      buf_state_d[cur_buf_q] = BUF_FREE;
    end
    if (accept) begin
      buf_state_d[wr_ptr_q] = BUF_FILL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_state_q <= {BUF_FREE, BUF_FREE};
      rd_ptr_q <= 1'b0;
    end else begin
      buf_state_q <= buf_state_d;
      if (take_i) begin
        rd_ptr_q <= !rd_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      blk_q[wr_ptr_q] <= blk_i;
      max_iter_q[wr_ptr_q] <= cfg_i.max_iter;
    end
  end

  assign full_valid_o = buf_state_q[rd_ptr_q] == BUF_FULL;
  assign full_buf_o = rd_ptr_q;
  assign full_blk_o = blk_q[rd_ptr_q];
  assign full_max_iter_o = max_iter_q[rd_ptr_q];

  `MG_ASSERT_KNOWN(controls_known, {blk_valid_i, llr_valid_i, blk_abort_i}, clk_i, rst_ni)
  `MG_ASSERT_NEVER(llr_with_header, blk_valid_i && llr_valid_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(reserved_size, blk_valid_i && !size_ok, clk_i, rst_ni)
  `MG_ASSERT(last_on_final, !(take_llr && final_llr) || llr_last_i, clk_i, rst_ni)
  `MG_ASSERT(take_when_full, !take_i || full_valid_o, clk_i, rst_ni)
  `MG_ASSERT(release_when_decoding, !release_i || buf_state_q[release_buf_i] == BUF_DEC, clk_i,
             rst_ni)
  `MG_ASSERT(write_while_filling, !wq_valid_q || buf_state_q[wq_buf_q] != BUF_DEC, clk_i, rst_ni)
  `MG_ASSERT(boundary_before_merge, !(take_llr && merge) || !odd_first_q, clk_i, rst_ni)
  `MG_ASSERT(column_in_range, !take_llr || col < COL_W'(COLS), clk_i, rst_ni)

endmodule
