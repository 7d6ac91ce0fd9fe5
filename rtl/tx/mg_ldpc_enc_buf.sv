// LDPC encoder codeword buffers

`include "mg_assert.svh"

module mg_ldpc_enc_buf
  import mg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  mg_mod_e                  modulation_i,
    output logic                     init_done_o,
    output logic                     free_o,
    input  logic                     wr_en_i,
    input  logic        [       4:0] wr_addr_i,
    input  logic        [WORD_W-1:0] wr_data_i,
    input  logic                     commit_i,
    input  mg_blk_hdr_t              commit_hdr_i,
    input  logic        [   E_W-1:0] commit_bits_i,
    output logic                     cw_valid_o,
    output mg_blk_hdr_t              cw_hdr_o,
    output logic        [   E_W-1:0] cw_bits_o,
    input  logic                     cw_rd_en_i,
    input  logic        [       4:0] cw_rd_addr_i,
    output logic                     cw_rd_valid_o,
    output logic        [WORD_W-1:0] cw_rd_data_o,
    output logic                     cw_rd_ded_o,
    input  logic                     cw_release_i,
    output logic                     sec_o
);

  localparam int unsigned DEPTH = 32;
  localparam int unsigned CODE_W = WORD_W + mg_secded_pkg::check_width(WORD_W);
  localparam int unsigned HALF_W = WORD_W / 2;

  // Buffer bookkeeping
  logic [5:0] init_count_q;
  logic init_done_q;
  logic tail_q;
  logic head_q;
  logic [1:0] count_q;
  mg_blk_hdr_t [1:0] meta_hdr_q;
  logic [1:0][E_W-1:0] meta_bits_q;

  assign init_done_o = init_done_q;
  assign free_o = init_done_q && count_q != 2'd2;
  assign cw_valid_o = count_q != 2'd0;
  assign cw_hdr_o = meta_hdr_q[head_q];
  assign cw_bits_o = meta_bits_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q <= '0;
      init_done_q <= 1'b0;
      tail_q <= 1'b0;
      head_q <= 1'b0;
      count_q <= '0;
      meta_hdr_q <= '0;
      meta_bits_q <= '0;
    end else begin
      if (!init_done_q) begin
        init_count_q <= init_count_q + 6'd1;
        init_done_q  <= init_count_q == 6'(DEPTH - 1);
      end
      if (commit_i) begin
        meta_hdr_q[tail_q] <= commit_hdr_i;
        meta_bits_q[tail_q] <= commit_bits_i;
        tail_q <= !tail_q;
      end
      if (cw_release_i) begin
        head_q <= !head_q;
      end
      count_q <= count_q + 2'(commit_i) - 2'(cw_release_i);
    end
  end

  // Write port, zero codewords while clearing after reset
  logic [CODE_W-1:0] wr_code;
  logic [1:0] ram_wr_en;
  logic [4:0] ram_wr_addr;

  mg_secded_enc #(
      .DATA_W(WORD_W)
  ) u_wr_enc (
      .data_i(init_done_q ? wr_data_i : '0),
      .code_o(wr_code)
  );

  assign ram_wr_addr  = init_done_q ? wr_addr_i : init_count_q[4:0];
  assign ram_wr_en[0] = init_done_q ? wr_en_i && !tail_q : 1'b1;
  assign ram_wr_en[1] = init_done_q ? wr_en_i && tail_q : 1'b1;

  // Sequence one or two RAM reads per word
  logic rd_second_q;
  logic [4:0] rd_second_addr_q;
  logic rd_buf_q;
  logic [1:0] ram_rd_en;
  logic [4:0] ram_rd_addr;
  logic [1:0][CODE_W-1:0] ram_rd_data;
  logic uncoded;
  logic interleave;
  logic [5:0] chunk_b;

  assign uncoded = cw_hdr_o.rate == RATE_UNCODED;
  assign interleave = !uncoded && (modulation_i == MOD_QPSK || modulation_i == MOD_DQPSK);
  assign chunk_b = 6'(cw_bits_o[E_W-1:6]) + 6'(cw_rd_addr_i);

  always_comb begin
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    if (cw_rd_en_i) begin
      ram_rd_en[head_q] = 1'b1;
      ram_rd_addr = interleave ? 5'(cw_rd_addr_i >> 1) : cw_rd_addr_i;
    end else if (rd_second_q) begin
      ram_rd_en[rd_buf_q] = 1'b1;
      ram_rd_addr = rd_second_addr_q;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_ram
    mg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (ram_rd_en[b]),
        .rd_addr_i(ram_rd_addr),
        .rd_data_o(ram_rd_data[b]),
        .wr_en_i  (ram_wr_en[b]),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(wr_code)
    );
  end

  // Track each read through RAM and decoder
  logic [2:0] stage_q;
  logic [2:0] interleave_q;
  logic [2:0] half_a_q;
  logic [2:0] half_b_q;
  logic ram_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_second_q <= 1'b0;
      rd_second_addr_q <= '0;
      rd_buf_q <= 1'b0;
      stage_q <= '0;
      interleave_q <= '0;
      half_a_q <= '0;
      half_b_q <= '0;
      ram_buf_q <= '0;
    end else begin
      rd_second_q <= cw_rd_en_i && interleave;
      if (cw_rd_en_i) begin
        rd_second_addr_q <= chunk_b[5:1];
        rd_buf_q <= head_q;
      end
      stage_q <= {stage_q[1:0], cw_rd_en_i};
      interleave_q <= {interleave_q[1:0], cw_rd_en_i && interleave};
      half_a_q <= {half_a_q[1:0], cw_rd_addr_i[0]};
      half_b_q <= {half_b_q[1:0], chunk_b[0]};
      ram_buf_q <= cw_rd_en_i ? head_q : rd_buf_q;
    end
  end

  // Decode whichever RAM was read
  logic dec_valid;
  logic [WORD_W-1:0] dec_data;
  logic dec_sec;
  logic dec_ded;
  logic ram_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_read_q <= 1'b0;
    end else begin
      ram_read_q <= |ram_rd_en;
    end
  end

  mg_secded_dec #(
      .DATA_W(WORD_W),
      .STAGES(1)
  ) u_rd_dec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ram_read_q),
      .code_i (ram_rd_data[ram_buf_q]),
      .valid_o(dec_valid),
      .data_o (dec_data),
      .sec_o  (dec_sec),
      .ded_o  (dec_ded)
  );

  // Hold the first word until the second arrives
  logic [WORD_W-1:0] first_data_q;
  logic first_sec_q;
  logic first_ded_q;
  logic [WORD_W-1:0] out_data;
  logic [HALF_W-1:0] half_a;
  logic [HALF_W-1:0] half_b;

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      first_data_q <= dec_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_sec_q <= 1'b0;
      first_ded_q <= 1'b0;
    end else if (stage_q[1]) begin
      first_sec_q <= dec_sec;
      first_ded_q <= dec_ded;
    end
  end

  // Interleave two half words for Qm = 2
  assign half_a = half_a_q[2] ? first_data_q[WORD_W-1:HALF_W] : first_data_q[HALF_W-1:0];
  assign half_b = half_b_q[2] ? dec_data[WORD_W-1:HALF_W] : dec_data[HALF_W-1:0];

  always_comb begin
    out_data = first_data_q;
    if (interleave_q[2]) begin
      for (int unsigned i = 0; i < HALF_W; i++) begin
        out_data[2*i]   = half_a[i];
        out_data[2*i+1] = half_b[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      cw_rd_data_o <= out_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_rd_valid_o <= 1'b0;
      cw_rd_ded_o <= 1'b0;
      sec_o <= 1'b0;
    end else begin
      cw_rd_valid_o <= stage_q[2];
      cw_rd_ded_o <= stage_q[2] && (first_ded_q || (interleave_q[2] && dec_ded));
      sec_o <= stage_q[2] && (first_sec_q || (interleave_q[2] && dec_sec));
    end
  end

  `MG_ASSERT_NEVER(commit_when_full, commit_i && count_q == 2'd2, clk_i, rst_ni)
  `MG_ASSERT_NEVER(release_when_empty, cw_release_i && count_q == 2'd0, clk_i, rst_ni)
  `MG_ASSERT_NEVER(write_when_full, wr_en_i && count_q == 2'd2, clk_i, rst_ni)
  `MG_ASSERT_NEVER(write_before_init, (wr_en_i || commit_i) && !init_done_q, clk_i, rst_ni)
  `MG_ASSERT_NEVER(read_when_empty, cw_rd_en_i && count_q == 2'd0, clk_i, rst_ni)
  `MG_ASSERT_NEVER(read_back_to_back, cw_rd_en_i && stage_q[0], clk_i, rst_ni)
  `MG_ASSERT(read_in_block, !cw_rd_en_i || 12'(cw_rd_addr_i) < (cw_bits_o >> 6), clk_i, rst_ni)
  `MG_ASSERT(decoder_in_step, dec_valid == (stage_q[1] || interleave_q[2]), clk_i, rst_ni)
  `MG_ASSERT_NEVER(release_during_read, cw_release_i && (|stage_q[2:0]), clk_i, rst_ni)

endmodule
