// Decoder read side: posterior read, shift and variable-to-check values

`include "mg_assert.svh"

module mg_ldd_front
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    // block constants, stable while items are in flight
    input  logic                              bg1_i,
    input  logic   [          6:0]            zc_i,
    input  logic   [   PASS_W-1:0]            last_pass_i,
    input  logic   [    COL_W-1:0]            fill_col_i,
    input  logic   [          6:0]            fill_off_i,
    // issued item
    input  logic                              issue_i,
    input  desc_t                             issue_desc_i,
    // codeword buffer read data, in the clock after the issue
    input  logic   [CW_WORD_W-1:0]            cw_rd_data_i,
    // posterior memory read port
    output logic                              post_rd_en_o,
    output logic   [    COL_W-1:0]            post_rd_col_o,
    input  logic                              post_rd_valid_i,
    input  logic   [   ZC_MAX-1:0][  P_W-1:0] post_rd_data_i,
    input  logic                              post_rd_sec_i,
    input  logic                              post_rd_ded_i,
    // check-row records of the previous iteration
    output logic   [  LAYER_W-1:0]            rec_rd_row_o,
    input  rec_t   [   ZC_MAX-1:0]            rec_rd_data_i,
    // hard decisions of read-out items
    output logic                              copy_valid_o,
    output logic   [    COL_W-1:0]            copy_col_o,
    output logic   [   ZC_MAX-1:0]            copy_bits_o,
    // one pass of variable-to-check values
    output logic                              pass_valid_o,
    output entry_t                            pass_entry_o,
    output logic   [    LANES-1:0][  P_W-1:0] pass_q_o,
    output logic   [    LANES-1:0]            pass_psign_o,
    output logic   [    LANES-1:0][MAG_W-1:0] pass_mag_o,
    output logic   [    LANES-1:0]            pass_sign_o,
    output logic   [    LANES-1:0]            pass_lane_valid_o,
    // memory errors seen by a read
    output logic                              sec_o,
    output logic                              ded_o
);

  typedef logic [ZC_MAX-1:0][P_W-1:0] column_t;

  logic s1_valid_q;
  desc_t s1_desc_q;
  logic s2_valid_q;
  desc_t s2_desc_q;
  logic [CW_WORD_W-1:0] s2_cw_q;
  logic s3_valid_q;
  desc_t s3_desc_q;
  logic s4_valid_q;
  desc_t s4_desc_q;
  desc_t s5_desc_q;

  logic [GROUPS-1:0] cw_group_valid;
  logic [GROUPS-1:0] cw_group_sec;
  logic [GROUPS-1:0] cw_group_ded;
  logic [GROUPS-1:0] cw_group_out_valid;
  logic [ZC_MAX-1:0][LLR_W-1:0] cw_llr;
  column_t values;
  logic rotate_valid;
  logic rotated_valid;
  column_t rotated;

  rec_t [ZC_MAX-1:0] rd_record_q;
  logic pass_busy_q;
  logic [PASS_W-1:0] pass_q;
  logic pass_active;
  logic [PASS_W-1:0] pass_now;

  logic [EDGES-1:0][ZC_MAX-1:0] sign;
  logic [SLOTS-1:0] sign_old;
  logic [LANES-1:0] sign_new;
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][P_W-1:0] pass_p;
  rec_t [LANES-1:0] pass_rec;
  logic [LANES-1:0] pass_sign_old;
  logic [LANES-1:0][P_W-1:0] q_value;
  logic [LANES-1:0] p_sign;
  logic [LANES-1:0][MAG_W-1:0] magnitude;
  logic unused_flags;

  // Source flags are spent by the time an item reaches the passes
  assign unused_flags = ^{s5_desc_q.copy, s5_desc_q.cw_read, s5_desc_q.zero,
                          cw_group_out_valid[GROUPS-1:1]};

  // Carry items through read and decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q && !s3_desc_q.copy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      s1_desc_q <= issue_desc_i;
    end
    if (s1_valid_q) begin
      s2_desc_q <= s1_desc_q;
    end
    if (s1_valid_q && s1_desc_q.cw_read) begin
      s2_cw_q <= cw_rd_data_i;
    end
    if (s2_valid_q) begin
      s3_desc_q <= s2_desc_q;
    end
    if (s3_valid_q) begin
      s4_desc_q <= s3_desc_q;
    end
    if (s4_valid_q) begin
      s5_desc_q <= s4_desc_q;
    end
  end

  // Read the posterior
  assign post_rd_en_o  = s1_valid_q && !s1_desc_q.cw_read && !s1_desc_q.zero;
  assign post_rd_col_o = s1_desc_q.item.col;

  // Decode the codeword buffer word
  for (genvar group = 0; group < GROUPS; group++) begin : g_cw_dec
    assign cw_group_valid[group] = s2_valid_q && s2_desc_q.cw_read
        && (!bg1_i || group < GROUPS_BG1);

    mg_secded_dec #(
        .DATA_W(CW_DATA_W),
        .STAGES(1)
    ) u_dec (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cw_group_valid[group]),
        .code_i (s2_cw_q[group*CW_CODE_W+:CW_CODE_W]),
        .valid_o(cw_group_out_valid[group]),
        .data_o (cw_llr[group*GROUP+:GROUP]),
        .sec_o  (cw_group_sec[group]),
        .ded_o  (cw_group_ded[group])
    );
  end

  assign sec_o = post_rd_sec_i || |cw_group_sec;
  assign ded_o = post_rd_ded_i || |cw_group_ded;

  // Select the source, then clear unused lanes and pin filler positions
  always_comb begin
    for (int unsigned lane = 0; lane < ZC_MAX; lane++) begin
      if (s3_desc_q.cw_read) begin
        values[lane] = P_W'($signed(cw_llr[lane]));
      end else if (s3_desc_q.zero) begin
        values[lane] = '0;
      end else begin
        values[lane] = post_rd_data_i[lane];
      end
      if (7'(lane) >= zc_i) begin
        values[lane] = '0;
      end else if (!s3_desc_q.copy && fill_off_i != '0 && s3_desc_q.item.col == fill_col_i
                   && 7'(lane) >= fill_off_i) begin
        values[lane] = P_W'(P_MAX);
      end
    end
  end

  // Take hard decisions for the read-out
  always_comb begin
    for (int unsigned lane = 0; lane < ZC_MAX; lane++) begin
      copy_bits_o[lane] = values[lane][P_W-1];
    end
  end

  assign copy_valid_o = s3_valid_q && s3_desc_q.copy;
  assign copy_col_o   = s3_desc_q.item.col;

  // Shift into check-row order
  assign rotate_valid = s3_valid_q && !s3_desc_q.copy;

  mg_ldd_rotate #(
      .WIDTH(P_W)
  ) u_rotate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (flush_i),
      .valid_i (rotate_valid),
      .bg1_i   (bg1_i),
      .amount_i(s3_desc_q.item.shift),
      .data_i  (values),
      .valid_o (rotated_valid),
      .data_o  (rotated)
  );

  // Load the row record as the first item of a row leaves the shifter
  assign rec_rd_row_o = s4_desc_q.item.row;

  always_ff @(posedge clk_i) begin
    if (s4_valid_q && s4_desc_q.item.first_in_row) begin
      rd_record_q <= rec_rd_data_i;
    end
  end

  // Step through the passes of the shifted column
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_busy_q <= 1'b0;
      pass_q <= '0;
    end else if (flush_i) begin
      pass_busy_q <= 1'b0;
      pass_q <= '0;
    end else if (pass_active && pass_now != last_pass_i) begin
      pass_busy_q <= 1'b1;
      pass_q <= pass_now + 1'b1;
    end else begin
      pass_busy_q <= 1'b0;
      pass_q <= '0;
    end
  end

  logic s5_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q && !flush_i;
    end
  end

  assign pass_active = (s5_valid_q || pass_busy_q) && !flush_i;
  assign pass_now = s5_valid_q ? '0 : pass_q;

  // Read the signs of the previous iteration. Each circulant has a register
  // bank, and edges 77 and up exist only in base graph 1 with 48 lanes.
  always_comb begin
    sign_old = '0;
    for (int unsigned index = 0; index < EDGES; index++) begin
      if (s5_desc_q.item.edge_id == EDGE_W'(index)) begin
        sign_old[ZC_MAX-1:0] = sign[index];
      end
    end
  end

  // Select the lanes of this pass
  always_comb begin
    pass_p = '0;
    pass_rec = '0;
    pass_sign_old = '0;
    lane_valid = '0;
    for (int unsigned pass = 0; pass < PASSES_MAX; pass++) begin
      if (pass_now == PASS_W'(pass)) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (pass * LANES + lane < ZC_MAX) begin
            pass_p[lane] = rotated[pass*LANES+lane];
            pass_rec[lane] = rd_record_q[pass*LANES+lane];
            pass_sign_old[lane] = sign_old[pass*LANES+lane];
            lane_valid[lane] = 7'(pass * LANES + lane) < zc_i;
          end
        end
      end
    end
  end

  // Compute the variable-to-check values
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic signed [P_W-1:0] p_value;
      logic signed [R_W-1:0] r_old;
      logic [P_W-1:0] abs_value;
      p_value = pass_p[lane];
      r_old = s5_desc_q.iter1 ? '0 : message(pass_rec[lane], s5_desc_q.item.k, pass_sign_old[lane]);
      q_value[lane] = saturate((P_W + 1)'(p_value) - (P_W + 1)'(r_old));
      p_sign[lane] = p_value[P_W-1];
      sign_new[lane] = q_value[lane][P_W-1];
      abs_value = sign_new[lane] ? -q_value[lane] : q_value[lane];
      magnitude[lane] = (abs_value > P_W'(MAG_MAX)) ? mag_t'(MAG_MAX) : mag_t'(abs_value);
    end
  end

  // Keep this iteration's signs for the next one
  for (genvar index = 0; index < EDGES; index++) begin : g_sign
    localparam int unsigned WIDTH = (index < EDGES_WIDE) ? ZC_MAX : ZC_BG1;

    logic [WIDTH-1:0] sign_q;

    always_ff @(posedge clk_i) begin
      if (pass_active && s5_desc_q.item.edge_id == EDGE_W'(index)) begin
        for (int unsigned pass = 0; pass < PASSES_MAX; pass++) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (pass * LANES + lane < WIDTH && pass_now == PASS_W'(pass) && lane_valid[lane]) begin
              sign_q[pass*LANES+lane] <= sign_new[lane];
            end
          end
        end
      end
    end

    assign sign[index] = ZC_MAX'(sign_q);
  end

  // Register the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_o <= 1'b0;
    end else begin
      pass_valid_o <= pass_active;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_active) begin
      pass_entry_o.pass <= pass_now;
      pass_entry_o.last_pass <= pass_now == last_pass_i;
      pass_entry_o.row <= s5_desc_q.item.row;
      pass_entry_o.col <= s5_desc_q.item.col;
      pass_entry_o.ishift <= s5_desc_q.item.ishift;
      pass_entry_o.k <= s5_desc_q.item.k;
      pass_entry_o.first_in_row <= s5_desc_q.item.first_in_row;
      pass_entry_o.last_in_row <= s5_desc_q.item.last_in_row;
      pass_entry_o.iter_last <= s5_desc_q.iter_last;
      pass_q_o <= q_value;
      pass_psign_o <= p_sign;
      pass_mag_o <= magnitude;
      pass_sign_o <= sign_new;
      pass_lane_valid_o <= lane_valid;
    end
  end

  `MG_ASSERT_KNOWN(issue_known, issue_i, clk_i, rst_ni)
  `MG_ASSERT(post_data_on_time,
             !(s3_valid_q && !s3_desc_q.cw_read && !s3_desc_q.zero) || post_rd_valid_i, clk_i,
             rst_ni)
  `MG_ASSERT(cw_data_on_time, !(s3_valid_q && s3_desc_q.cw_read) || cw_group_out_valid[0], clk_i,
             rst_ni)
  `MG_ASSERT_NEVER(pass_overlap, s5_valid_q && pass_busy_q, clk_i, rst_ni)
  `MG_ASSERT(shift_aligned, rotated_valid == s5_valid_q, clk_i, rst_ni)

endmodule
