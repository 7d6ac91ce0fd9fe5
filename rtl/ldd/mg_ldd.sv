// LDPC decoder

`include "mg_assert.svh"

module mg_ldd
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic         clk_i,
    // The assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  mg_phy_cfg_t  rx_phy_i,
    input  mg_ldd_cfg_t  cfg_i,
    input  logic         blk_valid_i,
    input  mg_rx_blk_t   blk_i,
    input  logic         llr_valid_i,
    input  mg_llr_t      llr_i,
    input  logic         llr_last_i,
    input  logic         blk_abort_i,
    output logic         dec_valid_o,
    input  logic         dec_ready_i,
    output mg_dec_beat_t dec_o,
    output mg_ldd_evt_t  evt_o
);

  // Input side
  logic full_valid;
  logic full_buf;
  mg_rx_blk_t full_blk;
  logic [ITER_W-1:0] full_max_iter;
  logic take;
  logic release_buf;
  logic release_id;
  logic wr_en;
  logic wr_buf;
  logic [COL_W-1:0] wr_col;
  logic [CW_WORD_W-1:0] wr_code;
  logic dropped_busy;

  // Codeword buffers
  logic cw_rd_en;
  logic cw_rd_buf;
  logic [COL_W-1:0] cw_rd_col;
  logic cw_req;
  logic [CW_ADDR_W-1:0] cw_addr;
  logic [CW_WORD_W-1:0] cw_rd_data;

  // Decoder
  logic bg1;
  logic [6:0] zc;
  logic [PASS_W-1:0] last_pass;
  logic [COL_W-1:0] fill_col;
  logic [6:0] fill_off;
  logic issue;
  desc_t issue_desc;
  logic flush;
  logic post_rd_en;
  logic [COL_W-1:0] post_rd_col;
  logic post_rd_valid;
  logic [ZC_MAX-1:0][P_W-1:0] post_rd_data;
  logic post_rd_sec;
  logic post_rd_ded;
  logic [LAYER_W-1:0] rec_rd_row;
  rec_t [ZC_MAX-1:0] rec_rd_data;
  logic copy_valid;
  logic [COL_W-1:0] copy_col;
  logic [ZC_MAX-1:0] copy_bits;
  logic pass_valid;
  entry_t pass_entry;
  logic [LANES-1:0][P_W-1:0] pass_q;
  logic [LANES-1:0] pass_psign;
  logic [LANES-1:0][MAG_W-1:0] pass_mag;
  logic [LANES-1:0] pass_sign;
  logic [LANES-1:0] pass_lane_valid;
  logic sec;
  logic ded;
  logic fin_valid;
  logic [QFIFO_W-1:0] fin_passes;
  logic fin_iter_last;
  rec_t [ZC_MAX-1:0] fin_rec;
  logic pop;
  logic clear_valid;
  logic [COL_W-1:0] clear_col;
  logic post_wr_en;
  logic [COL_W-1:0] post_wr_col;
  logic [ZC_MAX-1:0][P_W-1:0] post_wr_data;
  logic iter_done;
  logic iter_pass;
  logic back_idle;
  logic out_busy;
  logic commit;
  mg_dec_info_t commit_info;

  mg_ldd_input u_input (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_phy_i       (rx_phy_i),
      .cfg_i          (cfg_i),
      .blk_valid_i    (blk_valid_i),
      .blk_i          (blk_i),
      .llr_valid_i    (llr_valid_i),
      .llr_i          (llr_i),
      .llr_last_i     (llr_last_i),
      .blk_abort_i    (blk_abort_i),
      .full_valid_o   (full_valid),
      .full_buf_o     (full_buf),
      .full_blk_o     (full_blk),
      .full_max_iter_o(full_max_iter),
      .take_i         (take),
      .release_i      (release_buf),
      .release_buf_i  (release_id),
      .wr_en_o        (wr_en),
      .wr_buf_o       (wr_buf),
      .wr_col_o       (wr_col),
      .wr_code_o      (wr_code),
      .dropped_busy_o (dropped_busy)
  );

  // Hold both buffers in one array, buffer number in the top address bit.
  // Columns are written whole from the staging registers, so the macros need
  // no write mask. A column write takes the port, and the decoder holds a
  // codeword read that meets it for one clock.
  assign cw_req  = wr_en || cw_rd_en;
  assign cw_addr = wr_en ? {wr_buf, wr_col} : {cw_rd_buf, cw_rd_col};

  mg_ram_sp #(
      .DEPTH(2 * CW_DEPTH),
      .WIDTH(CW_WORD_W),
      .MACRO(CW_MACRO)
  ) u_cw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cw_req),
      .we_i   (wr_en),
      .addr_i (cw_addr),
      .wdata_i(wr_code),
      .rdata_o(cw_rd_data)
  );

  mg_ldd_ctrl u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .full_valid_i   (full_valid),
      .full_buf_i     (full_buf),
      .full_blk_i     (full_blk),
      .full_max_iter_i(full_max_iter),
      .take_o         (take),
      .release_o      (release_buf),
      .release_buf_o  (release_id),
      .cw_rd_en_o     (cw_rd_en),
      .cw_rd_buf_o    (cw_rd_buf),
      .cw_rd_col_o    (cw_rd_col),
      .cw_write_i     (wr_en),
      .bg1_o          (bg1),
      .zc_o           (zc),
      .last_pass_o    (last_pass),
      .fill_col_o     (fill_col),
      .fill_off_o     (fill_off),
      .issue_o        (issue),
      .issue_desc_o   (issue_desc),
      .flush_o        (flush),
      .pop_i          (pop),
      .clear_valid_i  (clear_valid),
      .clear_col_i    (clear_col),
      .iter_done_i    (iter_done),
      .iter_pass_i    (iter_pass),
      .back_idle_i    (back_idle),
      .ded_i          (ded),
      .out_busy_i     (out_busy),
      .commit_o       (commit),
      .commit_info_o  (commit_info)
  );

  mg_ldd_post_mem u_post (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_en_i   (post_rd_en),
      .rd_bg1_i  (bg1),
      .rd_col_i  (post_rd_col),
      .rd_valid_o(post_rd_valid),
      .rd_data_o (post_rd_data),
      .rd_sec_o  (post_rd_sec),
      .rd_ded_o  (post_rd_ded),
      .wr_en_i   (post_wr_en),
      .wr_col_i  (post_wr_col),
      .wr_data_i (post_wr_data)
  );

  mg_ldd_front u_front (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .bg1_i            (bg1),
      .zc_i             (zc),
      .last_pass_i      (last_pass),
      .fill_col_i       (fill_col),
      .fill_off_i       (fill_off),
      .issue_i          (issue),
      .issue_desc_i     (issue_desc),
      .cw_rd_data_i     (cw_rd_data),
      .post_rd_en_o     (post_rd_en),
      .post_rd_col_o    (post_rd_col),
      .post_rd_valid_i  (post_rd_valid),
      .post_rd_data_i   (post_rd_data),
      .post_rd_sec_i    (post_rd_sec),
      .post_rd_ded_i    (post_rd_ded),
      .rec_rd_row_o     (rec_rd_row),
      .rec_rd_data_i    (rec_rd_data),
      .copy_valid_o     (copy_valid),
      .copy_col_o       (copy_col),
      .copy_bits_o      (copy_bits),
      .pass_valid_o     (pass_valid),
      .pass_entry_o     (pass_entry),
      .pass_q_o         (pass_q),
      .pass_psign_o     (pass_psign),
      .pass_mag_o       (pass_mag),
      .pass_sign_o      (pass_sign),
      .pass_lane_valid_o(pass_lane_valid),
      .sec_o            (sec),
      .ded_o            (ded)
  );

  mg_ldd_cnu u_cnu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .pass_valid_i     (pass_valid),
      .pass_entry_i     (pass_entry),
      .pass_mag_i       (pass_mag),
      .pass_sign_i      (pass_sign),
      .pass_lane_valid_i(pass_lane_valid),
      .fin_valid_o      (fin_valid),
      .fin_passes_o     (fin_passes),
      .fin_iter_last_o  (fin_iter_last),
      .fin_rec_o        (fin_rec),
      .rec_rd_row_i     (rec_rd_row),
      .rec_rd_data_o    (rec_rd_data)
  );

  mg_ldd_back u_back (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .bg1_i          (bg1),
      .zc_i           (zc),
      .push_i         (pass_valid),
      .push_entry_i   (pass_entry),
      .push_q_i       (pass_q),
      .push_psign_i   (pass_psign),
      .fin_valid_i    (fin_valid),
      .fin_passes_i   (fin_passes),
      .fin_iter_last_i(fin_iter_last),
      .fin_rec_i      (fin_rec),
      .pop_o          (pop),
      .clear_valid_o  (clear_valid),
      .clear_col_o    (clear_col),
      .wr_en_o        (post_wr_en),
      .wr_col_o       (post_wr_col),
      .wr_data_o      (post_wr_data),
      .iter_done_o    (iter_done),
      .iter_pass_o    (iter_pass),
      .idle_o         (back_idle)
  );

  mg_ldd_output u_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bg1_i        (bg1),
      .copy_valid_i (copy_valid),
      .copy_col_i   (copy_col),
      .copy_bits_i  (copy_bits),
      .commit_i     (commit),
      .commit_info_i(commit_info),
      .busy_o       (out_busy),
      .dec_valid_o  (dec_valid_o),
      .dec_ready_i  (dec_ready_i),
      .dec_o        (dec_o)
  );

  // Report events
  assign evt_o.blk_ok = commit && !commit_info.uncorrectable && !commit_info.mem_error;
  assign evt_o.blk_uncorrectable = commit && commit_info.uncorrectable;
  assign evt_o.blk_dropped_busy = dropped_busy;
  assign evt_o.sec_corrected = sec;
  assign evt_o.ded_detected = ded;

  `MG_ASSERT_NEVER(port_conflict, wr_en && cw_rd_en, clk_i, rst_ni)

  // The decode budget keeps a buffer free for every block in normal operation
  `MG_ASSERT_NEVER(no_busy_drop, dropped_busy, clk_i, rst_ni)

endmodule
