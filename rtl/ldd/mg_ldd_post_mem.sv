// Posterior memory, banked by column

`include "mg_assert.svh"

module mg_ldd_post_mem
  import mg_pkg::*;
  import mg_ldd_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // read request, data two clocks later
    input  logic                       rd_en_i,
    input  logic                       rd_bg1_i,
    input  logic [ COL_W-1:0]          rd_col_i,
    output logic                       rd_valid_o,
    output logic [ZC_MAX-1:0][P_W-1:0] rd_data_o,
    output logic                       rd_sec_o,
    output logic                       rd_ded_o,
    // write, seen by a read of the same column in the same clock
    input  logic                       wr_en_i,
    input  logic [ COL_W-1:0]          wr_col_i,
    input  logic [ZC_MAX-1:0][P_W-1:0] wr_data_i
);

  typedef logic [POST_CODE_W-1:0] code_t;

  // Columns 0 to 21 hold 104 values, columns 22 to 29 (base graph 1 only)
  // hold 48. Each column is a register bank of its own.
  code_t [COLS-1:0][GROUPS-1:0] bank;

  code_t [GROUPS-1:0] wr_code;
  code_t [GROUPS-1:0] rd_code;
  code_t [GROUPS-1:0] rd_code_q;
  logic unused_valid;
  logic rd_valid_q;
  logic rd_bg1_q;
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_sec;
  logic [GROUPS-1:0] group_ded;
  logic [GROUPS-1:0] group_out_valid;

  // Encode the write
  for (genvar group = 0; group < GROUPS; group++) begin : g_enc
    mg_secded_enc #(
        .DATA_W(POST_DATA_W)
    ) u_enc (
        .data_i(wr_data_i[group*GROUP+:GROUP]),
        .code_o(wr_code[group])
    );
  end

  for (genvar col = 0; col < COLS; col++) begin : g_col
    localparam int unsigned WORDS = (col < COLS_BG2) ? GROUPS : GROUPS_BG1;

    code_t [WORDS-1:0] word_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i && wr_col_i == COL_W'(col)) begin
        word_q <= wr_code[WORDS-1:0];
      end
    end

    if (WORDS == GROUPS) begin : g_full
      assign bank[col] = word_q;
    end else begin : g_part
      assign bank[col] = (GROUPS * POST_CODE_W)'(word_q);
    end
  end

  // Select the column, or the word written in this clock
  always_comb begin
    rd_code = '0;
    if (wr_en_i && wr_col_i == rd_col_i) begin
      rd_code = wr_code;
    end else begin
      for (int unsigned col = 0; col < COLS; col++) begin
        if (rd_col_i == COL_W'(col)) begin
          rd_code = bank[col];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_code_q <= rd_code;
      rd_bg1_q  <= rd_bg1_i;
    end
  end

  // Decode the groups in use
  for (genvar group = 0; group < GROUPS; group++) begin : g_dec
    assign group_valid[group] = rd_valid_q && (!rd_bg1_q || group < GROUPS_BG1);

    mg_secded_dec #(
        .DATA_W(POST_DATA_W),
        .STAGES(1)
    ) u_dec (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(group_valid[group]),
        .code_i (rd_code_q[group]),
        .valid_o(group_out_valid[group]),
        .data_o (rd_data_o[group*GROUP+:GROUP]),
        .sec_o  (group_sec[group]),
        .ded_o  (group_ded[group])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o <= 1'b0;
    end else begin
      rd_valid_o <= rd_valid_q;
    end
  end

  assign unused_valid = ^group_out_valid[GROUPS-1:1];
  assign rd_sec_o = |group_sec;
  assign rd_ded_o = |group_ded;

  `MG_ASSERT_KNOWN(rd_en_known, rd_en_i, clk_i, rst_ni)
  `MG_ASSERT_KNOWN(wr_en_known, wr_en_i, clk_i, rst_ni)
  `MG_ASSERT(rd_col_in_range, !rd_en_i || rd_col_i < COL_W'(COLS), clk_i, rst_ni)
  `MG_ASSERT(wr_col_in_range, !wr_en_i || wr_col_i < COL_W'(COLS), clk_i, rst_ni)
  `MG_ASSERT(out_valid_aligned, group_out_valid[0] == rd_valid_o, clk_i, rst_ni)

endmodule
