// Edge numbers reaching the sign read of the decoder

module mg_ldd_edges
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                full_valid_i,
    input logic                                full_buf_i,
    input mg_rx_blk_t                          full_blk_i,
    input logic       [   ITER_W-1:0]          full_max_iter_i,
    input logic                                cw_write_i,
    input logic                                pop_i,
    input logic                                clear_valid_i,
    input logic       [    COL_W-1:0]          clear_col_i,
    input logic                                iter_done_i,
    input logic                                iter_pass_i,
    input logic                                back_idle_i,
    input logic                                ded_i,
    input logic                                out_busy_i,
    input logic       [CW_WORD_W-1:0]          cw_rd_data_i,
    input logic                                post_rd_valid_i,
    input logic       [   ZC_MAX-1:0][P_W-1:0] post_rd_data_i,
    input logic                                post_rd_sec_i,
    input logic                                post_rd_ded_i,
    input rec_t       [   ZC_MAX-1:0]          rec_rd_data_i
);

  logic                      take;
  logic                      release_buffer;
  logic                      release_buf;
  logic                      cw_rd_en;
  logic                      cw_rd_buf;
  logic         [ COL_W-1:0] cw_rd_col;
  logic                      bg1;
  logic         [       6:0] zc;
  logic         [PASS_W-1:0] last_pass;
  logic         [ COL_W-1:0] fill_col;
  logic         [       6:0] fill_off;
  logic                      issue;
  desc_t                     issue_desc;
  logic                      flush;
  logic                      commit;
  mg_dec_info_t              commit_info;

  // Start in reset, and let reset return at any clock
  logic                      started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  function automatic logic known_edge(desc_t desc);
    return 32'(desc.item.edge_id) < EDGES;
  endfunction

  // A pass reads the signs of an edge of the base graph only
  pass_edge_known :
  assert property (@(posedge clk_i) !rst_ni || !u_front.pass_active || known_edge(
      u_front.s5_desc_q
  ));

  // Every stage that holds an item holds a known edge
  lemma_issue_edge :
  assert property (@(posedge clk_i) !rst_ni || known_edge(issue_desc));
  lemma_stage_edges :
  assert property (@(posedge clk_i) !rst_ni || (!u_front.s1_valid_q || known_edge(
      u_front.s1_desc_q
  )) && (!u_front.s2_valid_q || known_edge(
      u_front.s2_desc_q
  )) && (!u_front.s3_valid_q || known_edge(
      u_front.s3_desc_q
  )) && (!u_front.s4_valid_q || known_edge(
      u_front.s4_desc_q
  )) && (!(u_front.s5_valid_q || u_front.pass_busy_q) || known_edge(
      u_front.s5_desc_q
  )));

  mg_ldd_ctrl u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .full_valid_i   (full_valid_i),
      .full_buf_i     (full_buf_i),
      .full_blk_i     (full_blk_i),
      .full_max_iter_i(full_max_iter_i),
      .take_o         (take),
      .release_o      (release_buffer),
      .release_buf_o  (release_buf),
      .cw_rd_en_o     (cw_rd_en),
      .cw_rd_buf_o    (cw_rd_buf),
      .cw_rd_col_o    (cw_rd_col),
      .cw_write_i     (cw_write_i),
      .bg1_o          (bg1),
      .zc_o           (zc),
      .last_pass_o    (last_pass),
      .fill_col_o     (fill_col),
      .fill_off_o     (fill_off),
      .issue_o        (issue),
      .issue_desc_o   (issue_desc),
      .flush_o        (flush),
      .pop_i          (pop_i),
      .clear_valid_i  (clear_valid_i),
      .clear_col_i    (clear_col_i),
      .iter_done_i    (iter_done_i),
      .iter_pass_i    (iter_pass_i),
      .back_idle_i    (back_idle_i),
      .ded_i          (ded_i),
      .out_busy_i     (out_busy_i),
      .commit_o       (commit),
      .commit_info_o  (commit_info)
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
      .cw_rd_data_i     (cw_rd_data_i),
      .post_rd_en_o     (),
      .post_rd_col_o    (),
      .post_rd_valid_i  (post_rd_valid_i),
      .post_rd_data_i   (post_rd_data_i),
      .post_rd_sec_i    (post_rd_sec_i),
      .post_rd_ded_i    (post_rd_ded_i),
      .rec_rd_row_o     (),
      .rec_rd_data_i    (rec_rd_data_i),
      .copy_valid_o     (),
      .copy_col_o       (),
      .copy_bits_o      (),
      .pass_valid_o     (),
      .pass_entry_o     (),
      .pass_q_o         (),
      .pass_psign_o     (),
      .pass_mag_o       (),
      .pass_sign_o      (),
      .pass_lane_valid_o(),
      .sec_o            (),
      .ded_o            ()
  );

endmodule
