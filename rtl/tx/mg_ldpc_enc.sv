// LDPC encoder and rate matcher

`include "mg_assert.svh"

module mg_ldpc_enc
  import mg_pkg::*;
  import mg_ldpc_tables_pkg::*;
(
    input  logic                     clk_i,
    // The input hold check samples the reset in a clocked assertion
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  mg_mod_e                  modulation_i,
    input  logic                     blk_valid_i,
    output logic                     blk_ready_o,
    input  mg_tx_beat_t              blk_i,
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

  localparam int unsigned ZMAX = BG2_ZC;
  localparam int unsigned KB_BG2 = 10;
  localparam int unsigned KB_BG1 = 22;
  localparam int unsigned INFO_WORDS = BLK_WORDS_MAX;
  localparam int unsigned INFO_W = KB_BG1 * BG1_ZC;
  localparam int unsigned PAR_COLS = 12;
  localparam int unsigned CORE_ROWS = 4;
  localparam int unsigned IDX_W = 7;
  localparam int unsigned BG2_WORDS = 13;
  localparam int unsigned BG1_WORDS = 15;
  localparam int unsigned BG2_PAR_WORDS = 20;
  localparam int unsigned BG1_PAR_WORDS = 6;
  localparam int unsigned BG2_PAR_W = 48 + PAR_COLS * ZMAX;
  localparam int unsigned BG1_PAR_W = 32 + 8 * BG1_ZC;

  typedef enum logic [2:0] {
    S_LOAD,
    S_CORE,
    S_CORE_DRAIN,
    S_SOLVE,
    S_EXT,
    S_EXT_DRAIN,
    S_WAIT,
    S_WRITE
  } state_e;

  typedef enum logic [1:0] {
    INFO_PLAIN,
    INFO_BG2,
    INFO_BG1
  } info_kind_e;

  typedef struct packed {
    logic             bg1;
    info_kind_e       kind;
    logic [E_W-1:0]   e_bits;
    logic [5:0]       words;
    logic [4:0]       straddle;
    logic [IDX_W-1:0] core_end;
    logic [IDX_W-1:0] ext_end;
  } blk_param_t;

  // Core circulants the solver below assumes
  function automatic int core_shift(bit bg1, logic [1:0] row, logic [1:0] col);
    case ({
      row, col
    })
      {2'd0, 2'd0} : return bg1 ? 1 : 0;
      {2'd0, 2'd1}, {2'd1, 2'd1}, {2'd1, 2'd2}, {2'd2, 2'd2}, {2'd2, 2'd3}, {2'd3, 2'd3} : return 0;
      {2'd1, 2'd0} : return bg1 ? 0 : -1;
      {2'd2, 2'd0} : return bg1 ? -1 : 1;
      {2'd3, 2'd0} : return bg1 ? 1 : 0;
      default: return -1;
    endcase
  endfunction

  function automatic bit table_fits(bit bg1);
    int unsigned kb;
    int unsigned core;
    int unsigned entries;
    int unsigned row;
    int unsigned col;
    int unsigned shift;
    kb = bg1 ? KB_BG1 : KB_BG2;
    entries = bg1 ? BG1_CIRCULANTS : BG2_CIRCULANTS;
    core = 0;
    for (int unsigned i = 0; i < entries; i++) begin
      if (bg1) begin
        row   = int'(BG1_TABLE[i].row);
        col   = int'(BG1_TABLE[i].col);
        shift = int'(BG1_TABLE[i].shift);
      end else begin
        row   = int'(BG2_TABLE[i].row);
        col   = int'(BG2_TABLE[i].col);
        shift = int'(BG2_TABLE[i].shift);
      end
      if (col >= kb && row < CORE_ROWS) begin
        if (col >= kb + CORE_ROWS || core_shift(bg1, 2'(row), 2'(col - kb)) != int'(shift)) begin
          return 1'b0;
        end
        core++;
      end
      if (col >= kb + CORE_ROWS && (col != kb + row || shift != 0)) begin
        return 1'b0;
      end
    end
    return core == 9;
  endfunction

  `MG_ASSERT_INIT(bg2_table_fits, table_fits(1'b0))
  `MG_ASSERT_INIT(bg1_table_fits, table_fits(1'b1))

  function automatic logic [4:0] block_beats(mg_blk_size_e size);
    return (size == SIZE_512) ? 5'd8 : (size == SIZE_768) ? 5'd12 : 5'd16;
  endfunction

  function automatic blk_param_t block_params(mg_rate_e rate, mg_blk_size_e size);
    blk_param_t p;
    logic [E_W-1:0] kprime;
    logic [4:0] beats;
    logic [3:0] rows;
    beats  = block_beats(size);
    kprime = E_W'(beats) << 6;
    p.bg1  = rate == RATE_4_5;
    p.kind = (rate == RATE_UNCODED) ? INFO_PLAIN : p.bg1 ? INFO_BG1 : INFO_BG2;
    case (rate)
      RATE_1_2: p.e_bits = kprime << 1;
      RATE_2_3: p.e_bits = kprime + (kprime >> 1);
      RATE_4_5: p.e_bits = kprime + (kprime >> 2);
      default:  p.e_bits = kprime;
    endcase
    p.words = p.e_bits[E_W-1:6];

    // Parity columns the rate-matched block reaches
    case ({
      rate, size
    })
      {RATE_1_2, SIZE_512} : rows = 4'd7;
      {RATE_1_2, SIZE_768} : rows = 4'd10;
      {RATE_2_3, SIZE_512}, {RATE_4_5, SIZE_512} : rows = 4'd5;
      {RATE_2_3, SIZE_768}, {RATE_4_5, SIZE_768} : rows = 4'd6;
      {RATE_2_3, SIZE_1024}, {RATE_2_3, SIZE_RSVD} : rows = 4'd7;
      {RATE_4_5, SIZE_1024}, {RATE_4_5, SIZE_RSVD} : rows = 4'd8;
      default: rows = 4'd12;
    endcase

    // First output word that holds parity bits
    case (p.kind)
      INFO_BG2: p.straddle = (beats == 5'd8) ? 5'd4 : (beats == 5'd12) ? 5'd8 : 5'd12;
      INFO_BG1: p.straddle = (beats == 5'd8) ? 5'd6 : (beats == 5'd12) ? 5'd10 : 5'd14;
      default:  p.straddle = 5'd16;
    endcase

    if (p.bg1) begin
      p.core_end = IDX_W'(BG1_ROW_START[CORE_ROWS]);
      p.ext_end  = IDX_W'(BG1_ROW_START[(rows<=4'(BG1_ROWS))?rows : 4'(BG1_ROWS)]);
    end else begin
      p.core_end = IDX_W'(BG2_ROW_START[CORE_ROWS]);
      p.ext_end  = IDX_W'(BG2_ROW_START[rows]);
    end
    return p;
  endfunction

  // Rotate a circulant column so bit k takes bit (k + shift) mod Zc
  function automatic logic [ZMAX-1:0] rotate(logic [ZMAX-1:0] x, logic [6:0] shift, logic bg1);
    logic [BG1_ZC-1:0] narrow;
    narrow = x[BG1_ZC-1:0];
    if (bg1) begin
      return ZMAX'(BG1_ZC'({narrow, narrow} >> shift));
    end
    return ZMAX'({x, x} >> shift);
  endfunction

  state_e state_q;
  blk_param_t param_q;
  mg_blk_hdr_t hdr_q;
  logic [4:0] beat_q;
  logic [IDX_W-1:0] idx_q;
  logic drain_q;
  logic [4:0] word_q;
  logic [INFO_WORDS-1:0][WORD_W-1:0] info_q;
  logic [PAR_COLS-1:0][ZMAX-1:0] par_q;
  logic [ZMAX-1:0] acc_q;
  logic init_done;
  logic buf_free;
  logic beat_accept;
  blk_param_t beat_param;
  mg_rate_e beat_rate;
  mg_blk_size_e beat_size;
  logic beat_last;

  assign blk_ready_o = init_done && state_q == S_LOAD;
  assign beat_accept = blk_valid_i && blk_ready_o;
  assign beat_rate   = (beat_q == '0) ? blk_i.hdr.rate : hdr_q.rate;
  assign beat_size   = (beat_q == '0) ? blk_i.hdr.size : hdr_q.size;
  assign beat_param  = block_params(beat_rate, beat_size);
  assign beat_last   = beat_q == block_beats(beat_size) - 5'd1;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_LOAD;
      param_q <= '0;
      hdr_q   <= '0;
      beat_q  <= '0;
      idx_q   <= '0;
      drain_q <= 1'b0;
      word_q  <= '0;
    end else begin
      case (state_q)
        S_LOAD: begin
          if (beat_accept) begin
            beat_q <= beat_q + 5'd1;
            if (beat_q == '0) begin
              hdr_q   <= blk_i.hdr;
              param_q <= beat_param;
            end
            if (beat_last) begin
              beat_q  <= '0;
              idx_q   <= '0;
              state_q <= (beat_rate != RATE_UNCODED) ? S_CORE : S_WAIT;
            end
          end
        end
        S_CORE: begin
          idx_q <= idx_q + 1'b1;
          if (idx_q == param_q.core_end - 1'b1) begin
            state_q <= S_CORE_DRAIN;
          end
        end
        S_CORE_DRAIN: begin
          drain_q <= !drain_q;
          if (drain_q) begin
            state_q <= S_SOLVE;
          end
        end
        S_SOLVE: state_q <= S_EXT;
        S_EXT: begin
          idx_q <= idx_q + 1'b1;
          if (idx_q == param_q.ext_end - 1'b1) begin
            state_q <= S_EXT_DRAIN;
          end
        end
        S_EXT_DRAIN: begin
          drain_q <= !drain_q;
          if (drain_q) begin
            state_q <= S_WAIT;
          end
        end
        S_WAIT: begin
          word_q <= '0;
          if (buf_free) begin
            state_q <= S_WRITE;
          end
        end
        default: begin
          word_q <= word_q + 5'd1;
          if (word_q == 5'(param_q.words - 6'd1)) begin
            state_q <= S_LOAD;
          end
        end
      endcase
    end
  end

  // Capture information words, filler above K' reads as zero
  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      if (beat_q == '0) begin
        info_q <= '0;
      end
      info_q[beat_q] <= blk_i.data;
    end
  end

  // Walk the circulant table, one circulant per clock
  mg_circulant_t entry;
  logic walk;
  logic [IDX_W-1:0] row_end;
  logic s1_valid_q;
  logic s1_last_q;
  mg_circulant_t s1_q;

  assign walk = state_q == S_CORE || state_q == S_EXT;

  always_comb begin
    if (param_q.bg1) begin
      entry   = BG1_TABLE[(idx_q<IDX_W'(BG1_CIRCULANTS))?idx_q : '0];
      row_end = IDX_W'(BG1_ROW_START[(entry.row<5'(BG1_ROWS))?4'(entry.row+5'd1) : 4'(BG1_ROWS)]);
    end else begin
      entry   = BG2_TABLE[(idx_q<IDX_W'(BG2_CIRCULANTS))?idx_q : '0];
      row_end = IDX_W'(BG2_ROW_START[(entry.row<5'(BG2_ROWS))?4'(entry.row+5'd1) : 4'(BG2_ROWS)]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_q <= '0;
    end else begin
      s1_valid_q <= walk;
      s1_last_q <= idx_q + 1'b1 == row_end;
      s1_q <= entry;
    end
  end

  // Fetch the column the circulant multiplies
  logic [INFO_W-1:0] info_flat;
  logic [KB_BG2-1:0][ZMAX-1:0] col_bg2;
  logic [KB_BG1-1:0][BG1_ZC-1:0] col_bg1;
  logic [ZMAX-1:0] column;
  logic [6:0] kb;
  logic s2_valid_q;
  logic s2_last_q;
  logic [3:0] s2_row_q;
  logic [6:0] s2_shift_q;
  logic [ZMAX-1:0] s2_column_q;

  assign info_flat = INFO_W'(info_q);
  for (genvar c = 0; c < KB_BG2; c++) begin : g_col_bg2
    assign col_bg2[c] = info_flat[c*ZMAX+:ZMAX];
  end
  for (genvar c = 0; c < KB_BG1; c++) begin : g_col_bg1
    assign col_bg1[c] = info_flat[c*BG1_ZC+:BG1_ZC];
  end

  assign kb = param_q.bg1 ? 7'(KB_BG1) : 7'(KB_BG2);

  always_comb begin
    column = '0;
    if (s1_q.col < kb) begin
      column = param_q.bg1 ? ZMAX'(col_bg1[5'(s1_q.col)]) : col_bg2[4'(s1_q.col)];
    end else if (s1_q.row >= 5'(CORE_ROWS) && s1_q.col < kb + 7'(CORE_ROWS)) begin
      column = par_q[2'(s1_q.col-kb)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_row_q   <= '0;
      s2_shift_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
      s2_row_q   <= 4'(s1_q.row);
      s2_shift_q <= s1_q.shift;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_column_q <= column;
  end

  // Accumulate each row, then solve the core from its four sums
  logic [ZMAX-1:0] acc_next;
  logic [ZMAX-1:0] core_sum;
  logic [CORE_ROWS-1:0][ZMAX-1:0] core;

  assign acc_next = acc_q ^ rotate(s2_column_q, s2_shift_q, param_q.bg1);
  assign core_sum = par_q[0] ^ par_q[1] ^ par_q[2] ^ par_q[3];

  always_comb begin
    core = '0;
    if (param_q.bg1) begin
      core[0][BG1_ZC-1:0] = core_sum[BG1_ZC-1:0];
      core[1][BG1_ZC-1:0] = par_q[0][BG1_ZC-1:0] ^ {core_sum[0], core_sum[BG1_ZC-1:1]};
      core[2][BG1_ZC-1:0] = par_q[1][BG1_ZC-1:0] ^ core[0][BG1_ZC-1:0] ^ core[1][BG1_ZC-1:0];
      core[3][BG1_ZC-1:0] = par_q[2][BG1_ZC-1:0] ^ core[2][BG1_ZC-1:0];
    end else begin
      core[0] = {core_sum[ZMAX-2:0], core_sum[ZMAX-1]};
      core[1] = par_q[0] ^ core[0];
      core[2] = par_q[1] ^ core[1];
      core[3] = par_q[3] ^ core[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (s2_valid_q) begin
      acc_q <= s2_last_q ? '0 : acc_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_last_q) begin
      par_q[s2_row_q] <= acc_next;
    end
    if (state_q == S_SOLVE) begin
      par_q[CORE_ROWS-1:0] <= core;
    end
  end

  // Assemble the rate-matched words from information bit 2 Zc on, then parity
  logic [BLK_WORDS_MAX-1:0][WORD_W-1:0] plain_word;
  logic [BG2_WORDS-1:0][WORD_W-1:0] bg2_word;
  logic [BG1_WORDS-1:0][WORD_W-1:0] bg1_word;
  logic [BG2_PAR_W-1:0] bg2_parity;
  logic [BG1_PAR_W-1:0] bg1_parity;
  logic [WORD_W-1:0] info_word;
  logic [WORD_W-1:0] parity_word;
  logic [WORD_W-1:0] out_word;
  logic [4:0] parity_idx;

  for (genvar w = 0; w < BLK_WORDS_MAX; w++) begin : g_plain_word
    assign plain_word[w] = info_flat[w*WORD_W+:WORD_W];
  end
  for (genvar w = 0; w < BG2_WORDS; w++) begin : g_bg2_word
    assign bg2_word[w] = info_flat[2*ZMAX+w*WORD_W+:WORD_W];
  end
  for (genvar w = 0; w < BG1_WORDS; w++) begin : g_bg1_word
    assign bg1_word[w] = info_flat[2*BG1_ZC+w*WORD_W+:WORD_W];
  end

  // Parity columns back to back, shifted up so word 0 straddles the information
  for (genvar c = 0; c < PAR_COLS; c++) begin : g_bg2_parity
    assign bg2_parity[48+c*ZMAX+:ZMAX] = par_q[c];
  end
  assign bg2_parity[47:0] = '0;
  for (genvar c = 0; c < 8; c++) begin : g_bg1_parity
    assign bg1_parity[32+c*BG1_ZC+:BG1_ZC] = par_q[c][BG1_ZC-1:0];
  end
  assign bg1_parity[31:0] = '0;

  assign parity_idx = word_q - param_q.straddle;

  always_comb begin
    case (param_q.kind)
      INFO_BG2: begin
        info_word = bg2_word[(word_q<5'(BG2_WORDS))?word_q : '0];
        parity_word = bg2_parity[32'((parity_idx < 5'(BG2_PAR_WORDS)) ? parity_idx : '0)*WORD_W+:WORD_W];
      end
      INFO_BG1: begin
        info_word = bg1_word[(word_q<5'(BG1_WORDS))?word_q : '0];
        parity_word = bg1_parity[32'((parity_idx < 5'(BG1_PAR_WORDS)) ? parity_idx : '0)*WORD_W+:WORD_W];
      end
      default: begin
        info_word   = plain_word[4'(word_q)];
        parity_word = '0;
      end
    endcase
    out_word = '0;
    if (word_q <= param_q.straddle) begin
      out_word = out_word | info_word;
    end
    if (word_q >= param_q.straddle) begin
      out_word = out_word | parity_word;
    end
  end

  // Write one word per clock into the free buffer
  logic wr_en_q;
  logic wr_last_q;
  logic [4:0] wr_addr_q;
  logic [WORD_W-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      wr_last_q <= 1'b0;
      wr_addr_q <= '0;
    end else begin
      wr_en_q   <= state_q == S_WRITE;
      wr_last_q <= state_q == S_WRITE && word_q == 5'(param_q.words - 6'd1);
      wr_addr_q <= word_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_data_q <= out_word;
  end

  mg_ldpc_enc_buf u_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .modulation_i (modulation_i),
      .init_done_o  (init_done),
      .free_o       (buf_free),
      .wr_en_i      (wr_en_q),
      .wr_addr_i    (wr_addr_q),
      .wr_data_i    (wr_data_q),
      .commit_i     (wr_last_q),
      .commit_hdr_i (hdr_q),
      .commit_bits_i(param_q.e_bits),
      .cw_valid_o   (cw_valid_o),
      .cw_hdr_o     (cw_hdr_o),
      .cw_bits_o    (cw_bits_o),
      .cw_rd_en_i   (cw_rd_en_i),
      .cw_rd_addr_i (cw_rd_addr_i),
      .cw_rd_valid_o(cw_rd_valid_o),
      .cw_rd_data_o (cw_rd_data_o),
      .cw_rd_ded_o  (cw_rd_ded_o),
      .cw_release_i (cw_release_i),
      .sec_o        (sec_o)
  );

`ifndef SYNTHESIS
  // Last clock of the input handshake, for the hold check
  logic blk_stalled_q;
  mg_tx_beat_t blk_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_stalled_q <= 1'b0;
      blk_prev_q <= '0;
    end else begin
      blk_stalled_q <= blk_valid_i && !blk_ready_o;
      blk_prev_q <= blk_i;
    end
  end

  `MG_ASSERT(blk_held, !blk_stalled_q || (blk_valid_i && blk_i == blk_prev_q), clk_i, rst_ni)
`endif
  `MG_ASSERT(hdr_constant, !beat_accept || beat_q == '0 || blk_i.hdr == hdr_q, clk_i, rst_ni)
  `MG_ASSERT(last_on_final_beat, !beat_accept || blk_i.last == beat_last, clk_i, rst_ni)
  `MG_ASSERT_NEVER(reserved_size, beat_accept && blk_i.hdr.size == SIZE_RSVD, clk_i, rst_ni)
  `MG_ASSERT_KNOWN(beat_known, !beat_accept || !$isunknown(blk_i), clk_i, rst_ni)
  `MG_ASSERT(walk_in_table,
             !walk || idx_q < (param_q.bg1 ? IDX_W'(BG1_CIRCULANTS) : IDX_W'(BG2_CIRCULANTS)),
             clk_i, rst_ni)
  `MG_ASSERT(write_needs_room, state_q != S_WRITE || buf_free, clk_i, rst_ni)

endmodule
