// Transmit block framer and mapper

`include "mg_assert.svh"

module mg_tx_framer
  import mg_pkg::*;
  import mg_tx_tables_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic                     halt_i,
    input  logic                     enable_i,
    input  logic                     restart_i,
    input  logic                     drop_i,
    input  mg_mod_e                  modulation_i,
    input  logic        [      15:0] leadin_symbols_i,
    input  logic                     take_i,
    output logic                     sym_valid_o,
    output logic                     sym_i_neg_o,
    output logic                     sym_q_neg_o,
    output logic                     sym_q_en_o,
    output logic                     apply_o,
    output logic                     ramp_down_o,
    output logic                     leadin_o,
    output logic                     blk_start_o,
    output logic                     blk_done_o,
    output logic                     idle_sent_o,
    output logic                     cw_abort_o,
    input  logic                     cw_valid_i,
    input  mg_blk_hdr_t              cw_hdr_i,
    input  logic        [   E_W-1:0] cw_bits_i,
    output logic                     cw_rd_en_o,
    output logic        [       4:0] cw_rd_addr_o,
    input  logic                     cw_rd_valid_i,
    input  logic        [WORD_W-1:0] cw_rd_data_i,
    input  logic                     cw_rd_ded_i,
    output logic                     cw_release_o
);

  localparam mg_blk_hdr_t IDLE_HDR = '{size: SIZE_512, btype: BLK_IDLE, rate: RATE_UNCODED};
  localparam logic [E_W-1:0] IDLE_BITS = E_W'(512);
  localparam logic [16:0] IDLE_SYMBOLS_BPSK = 17'd608;
  localparam logic [16:0] IDLE_SYMBOLS_QPSK = 17'd304;
  localparam logic [3:0] PAD_BEFORE_RAMP = 4'd8;

  typedef enum logic [1:0] {
    F_IDLE,
    F_PREP,
    F_WAIT,
    F_SETTLE
  } mode_e;

  typedef enum logic [1:0] {
    FIELD_MARKER,
    FIELD_HEADER,
    FIELD_CODE,
    FIELD_PAD
  } field_e;

  // Header bit j, Reed-Muller coded and masked
  function automatic logic header_bit(mg_blk_hdr_t hdr, logic [4:0] j);
    logic [5:0] u;
    u = hdr;
    return u[0] ^ (u[1] & j[0]) ^ (u[2] & j[1]) ^ (u[3] & j[2]) ^ (u[4] & j[3]) ^ (u[5] & j[4])
        ^ HDR_MASK[j];
  endfunction

  function automatic logic [14:0] lfsr_step(logic [14:0] s);
    return {s[13:0], s[14] ^ s[13]};
  endfunction

  mode_e mode_q;
  field_e field_q;
  logic [E_W-1:0] pos_q;
  logic new_block_q;
  logic from_buf_q;
  logic idle_q;
  mg_blk_hdr_t hdr_q;
  logic [E_W-1:0] bits_q;
  logic [14:0] lfsr_q;
  logic diff_bit_q;
  logic [1:0] diff_point_q;
  logic [WORD_W-1:0] word_q;
  logic broken_q;
  logic abort_pending_q;
  logic restart_pending_q;
  logic leadin_q;
  logic [16:0] leadin_count_q;
  logic [15:0] leadin_target_q;
  logic [3:0] pad_count_q;

  // Flags carried with the prepared symbol
  logic sym_valid_q;
  logic sym_first_q;
  logic sym_last_q;
  logic sym_idle_q;
  logic sym_abort_q;
  logic sym_pad_q;

  // Buffer read state
  logic scan_active_q;
  logic [5:0] scan_issued_q;
  logic [5:0] scan_returned_q;
  logic scan_ded_q;
  logic fetch_wait_q;
  logic [5:0] block_words;

  logic qm2;
  logic fetch_ded;
  logic taken;
  logic at_boundary;

  assign qm2 = modulation_i == MOD_QPSK || modulation_i == MOD_DQPSK;
  assign taken = mode_q == F_WAIT && take_i;
  assign at_boundary = taken && sym_last_q;
  assign block_words = bits_q[E_W-1:6];
  assign fetch_ded = fetch_wait_q && cw_rd_valid_i && cw_rd_ded_i;

  // Prepare one symbol
  logic replace;
  mg_blk_hdr_t hdr_eff;
  logic [E_W-1:0] bits_eff;
  logic from_buf_eff;
  logic src_buf;
  logic b0;
  logic b1;
  logic [14:0] lfsr_mid;
  logic [14:0] lfsr_next;
  logic data0;
  logic data1;
  logic [E_W-1:0] pos_next;
  logic need_fetch;
  logic diff_bit_next;
  logic [1:0] diff_point_next;
  logic [1:0] delta;
  logic i_neg;
  logic q_neg;

  assign src_buf = !leadin_q && cw_valid_i;
  assign replace = field_q == FIELD_HEADER && pos_q == '0 && from_buf_q && scan_ded_q;

  always_comb begin
    hdr_eff = hdr_q;
    bits_eff = bits_q;
    from_buf_eff = from_buf_q;
    if (new_block_q) begin
      hdr_eff = src_buf ? cw_hdr_i : IDLE_HDR;
      bits_eff = src_buf ? cw_bits_i : IDLE_BITS;
      from_buf_eff = src_buf;
    end else if (replace) begin
      hdr_eff = IDLE_HDR;
      bits_eff = IDLE_BITS;
      from_buf_eff = 1'b0;
    end
  end

  // Pick buffer or idle payload bits, then scramble
  logic [WORD_W-1:0] idle_word;
  logic [WORD_W-1:0] code_word;

  assign idle_word = IDLE_PAYLOAD[pos_q[8:6]];
  assign code_word = from_buf_eff ? (broken_q ? '0 : word_q) : idle_word;
  assign data0 = field_q == FIELD_CODE && code_word[pos_q[5:0]];
  assign data1 = field_q == FIELD_CODE && code_word[pos_q[5:0]+6'd1];
  assign lfsr_mid = lfsr_step(lfsr_q);
  assign lfsr_next = qm2 ? lfsr_step(lfsr_mid) : lfsr_mid;

  always_comb begin
    case (field_q)
      FIELD_MARKER: begin
        b0 = MARKER[pos_q[5:0]];
        b1 = MARKER[pos_q[5:0]+6'd1];
      end
      FIELD_HEADER: begin
        b0 = header_bit(hdr_eff, pos_q[4:0]);
        b1 = header_bit(hdr_eff, pos_q[4:0] + 5'd1);
      end
      default: begin
        b0 = data0 ^ lfsr_q[14] ^ lfsr_q[13];
        b1 = data1 ^ lfsr_mid[14] ^ lfsr_mid[13];
      end
    endcase
  end

  // Map onto the rails
  assign delta = {b0, b0 ^ b1};
  assign diff_bit_next = diff_bit_q ^ b0;
  assign diff_point_next = diff_point_q + delta;

  always_comb begin
    case (modulation_i)
      MOD_BPSK: begin
        i_neg = b0;
        q_neg = 1'b0;
      end
      MOD_QPSK: begin
        i_neg = b0;
        q_neg = b1;
      end
      MOD_DBPSK: begin
        i_neg = diff_bit_next;
        q_neg = 1'b0;
      end
      default: begin
        i_neg = diff_point_next[1] ^ diff_point_next[0];
        q_neg = diff_point_next[1];
      end
    endcase
  end

  assign pos_next = pos_q + (qm2 ? E_W'(2) : E_W'(1));
  assign need_fetch = from_buf_eff && !replace &&
      ((field_q == FIELD_HEADER && pos_next == E_W'(HDR_BITS)) ||
       (field_q == FIELD_CODE && pos_next != bits_eff && pos_next[5:0] == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= F_IDLE;
      field_q <= FIELD_MARKER;
      pos_q <= '0;
      new_block_q <= 1'b0;
      from_buf_q <= 1'b0;
      idle_q <= 1'b0;
      hdr_q <= '0;
      bits_q <= '0;
      lfsr_q <= SCRAMBLER_SEED;
      diff_bit_q <= 1'b0;
      diff_point_q <= '0;
      broken_q <= 1'b0;
      abort_pending_q <= 1'b0;
      restart_pending_q <= 1'b0;
      leadin_q <= 1'b0;
      leadin_count_q <= '0;
      leadin_target_q <= '0;
      pad_count_q <= '0;
      sym_valid_q <= 1'b0;
      sym_first_q <= 1'b0;
      sym_last_q <= 1'b0;
      sym_idle_q <= 1'b0;
      sym_abort_q <= 1'b0;
      sym_pad_q <= 1'b0;
      sym_i_neg_o <= 1'b0;
      sym_q_neg_o <= 1'b0;
      sym_q_en_o <= 1'b0;
    end else if (start_i || halt_i) begin
      mode_q <= start_i ? F_PREP : F_IDLE;
      field_q <= FIELD_MARKER;
      pos_q <= '0;
      new_block_q <= 1'b1;
      from_buf_q <= 1'b0;
      diff_bit_q <= 1'b0;
      diff_point_q <= '0;
      broken_q <= 1'b0;
      abort_pending_q <= 1'b0;
      restart_pending_q <= 1'b0;
      leadin_q <= start_i;
      leadin_count_q <= '0;
      leadin_target_q <= leadin_symbols_i;
      pad_count_q <= '0;
      sym_valid_q <= 1'b0;
    end else begin
      if (restart_i && mode_q != F_IDLE && field_q != FIELD_PAD) begin
        restart_pending_q <= 1'b1;
      end
      case (mode_q)
        F_PREP: begin
          if (!fetch_wait_q) begin
            mode_q <= F_WAIT;
            sym_valid_q <= 1'b1;
            sym_i_neg_o <= i_neg;
            sym_q_neg_o <= qm2 ? q_neg : 1'b0;
            sym_q_en_o <= qm2;
            sym_first_q <= new_block_q && src_buf;
            sym_abort_q <= replace || abort_pending_q;
            sym_pad_q <= field_q == FIELD_PAD;
            sym_last_q <= field_q == FIELD_CODE && pos_next == bits_eff;
            sym_idle_q <= !from_buf_eff;
            abort_pending_q <= 1'b0;
            diff_bit_q <= diff_bit_next;
            diff_point_q <= diff_point_next;
            new_block_q <= 1'b0;
            from_buf_q <= from_buf_eff;
            hdr_q <= hdr_eff;
            bits_q <= bits_eff;
            if (field_q == FIELD_CODE || field_q == FIELD_PAD) begin
              lfsr_q <= lfsr_next;
            end
            pos_q <= pos_next;
            if (field_q == FIELD_MARKER && pos_next == E_W'(MARKER_BITS)) begin
              field_q <= FIELD_HEADER;
              pos_q   <= '0;
            end else if (field_q == FIELD_HEADER && pos_next == E_W'(HDR_BITS)) begin
              field_q <= FIELD_CODE;
              pos_q <= '0;
              lfsr_q <= SCRAMBLER_SEED;
              broken_q <= 1'b0;
            end else if (field_q == FIELD_CODE && pos_next == bits_eff) begin
              field_q <= FIELD_MARKER;
              pos_q <= '0;
              new_block_q <= 1'b1;
            end
          end
        end
        F_WAIT: begin
          if (take_i) begin
            sym_valid_q <= 1'b0;
            mode_q <= F_SETTLE;
            if (sym_pad_q && pad_count_q != PAD_BEFORE_RAMP) begin
              pad_count_q <= pad_count_q + 4'd1;
            end
            if (sym_last_q) begin
              idle_q <= sym_idle_q;
              if (leadin_q) begin
                if (leadin_count_q + (qm2 ? IDLE_SYMBOLS_QPSK : IDLE_SYMBOLS_BPSK) >=
                    17'(leadin_target_q)) begin
                  leadin_q <= 1'b0;
                end
                leadin_count_q <= leadin_count_q + (qm2 ? IDLE_SYMBOLS_QPSK : IDLE_SYMBOLS_BPSK);
              end
              if (!enable_i) begin
                field_q <= FIELD_PAD;
                new_block_q <= 1'b0;
                lfsr_q <= SCRAMBLER_SEED;
                leadin_q <= 1'b0;
                restart_pending_q <= 1'b0;
              end else if (restart_pending_q || restart_i) begin
                restart_pending_q <= 1'b0;
                leadin_q <= 1'b1;
                leadin_count_q <= '0;
                leadin_target_q <= leadin_symbols_i;
                diff_bit_q <= 1'b0;
                diff_point_q <= '0;
              end
            end
          end
        end
        // Wait one clock, so a buffer released at the boundary has left
        // cw_valid_i before the next block is chosen.
        F_SETTLE: mode_q <= F_PREP;
        default:  ;
      endcase

      // A double error in a fetched word breaks the rest of the block
      if (fetch_ded) begin
        broken_q <= 1'b1;
        abort_pending_q <= 1'b1;
      end
    end
  end

  // Events, release and parameter switch, one clock after the symbol is taken
  logic blk_done_q;
  logic release_q;
  logic apply_q;
  logic blk_start_q;
  logic cw_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_start_q <= 1'b0;
      blk_done_q <= 1'b0;
      cw_abort_q <= 1'b0;
      release_q <= 1'b0;
      apply_q <= 1'b0;
    end else begin
      blk_start_q <= taken && sym_first_q;
      blk_done_q <= at_boundary;
      cw_abort_q <= taken && sym_abort_q;
      // While off, free a held block without sending it when told to drop
      release_q <= (at_boundary && from_buf_q) || (mode_q == F_PREP && !fetch_wait_q && replace)
          || (drop_i && mode_q == F_IDLE && cw_valid_i && !release_q);
      apply_q <= at_boundary && enable_i && (restart_pending_q || restart_i);
    end
  end

  assign blk_start_o = blk_start_q;
  assign blk_done_o = blk_done_q;
  assign idle_sent_o = blk_done_q && idle_q;
  assign cw_abort_o = cw_abort_q;
  assign cw_release_o = release_q;
  assign apply_o = apply_q;
  assign ramp_down_o = taken && sym_pad_q && pad_count_q == PAD_BEFORE_RAMP - 4'd1;
  assign leadin_o = leadin_q;
  assign sym_valid_o = sym_valid_q;

  // Scan every word during the marker, then fetch each word as it is sent
  logic scan_start;
  logic scan_issue;
  logic fetch_issue;
  logic [4:0] fetch_addr;

  assign scan_start  = mode_q == F_PREP && !fetch_wait_q && new_block_q && src_buf;
  assign scan_issue  = scan_active_q && !cw_rd_en_o && scan_issued_q != block_words;
  assign fetch_issue = mode_q == F_PREP && !fetch_wait_q && need_fetch;
  assign fetch_addr  = (field_q == FIELD_CODE) ? 5'(pos_next >> 6) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_issued_q <= '0;
      scan_returned_q <= '0;
      scan_ded_q <= 1'b0;
      fetch_wait_q <= 1'b0;
      cw_rd_en_o <= 1'b0;
      cw_rd_addr_o <= '0;
      word_q <= '0;
    end else if (start_i || halt_i) begin
      scan_active_q <= 1'b0;
      fetch_wait_q <= 1'b0;
      cw_rd_en_o <= 1'b0;
    end else begin
      cw_rd_en_o <= 1'b0;
      if (scan_start) begin
        scan_active_q <= 1'b1;
        scan_issued_q <= '0;
        scan_returned_q <= '0;
        scan_ded_q <= 1'b0;
      end else if (scan_issue) begin
        cw_rd_en_o <= 1'b1;
        cw_rd_addr_o <= 5'(scan_issued_q);
        scan_issued_q <= scan_issued_q + 6'd1;
      end
      if (scan_active_q && cw_rd_valid_i) begin
        scan_returned_q <= scan_returned_q + 6'd1;
        scan_ded_q <= scan_ded_q || cw_rd_ded_i;
        if (scan_returned_q + 6'd1 == block_words) begin
          scan_active_q <= 1'b0;
        end
      end
      if (fetch_issue) begin
        cw_rd_en_o   <= 1'b1;
        cw_rd_addr_o <= fetch_addr;
        fetch_wait_q <= 1'b1;
      end
      if (fetch_wait_q && cw_rd_valid_i) begin
        fetch_wait_q <= 1'b0;
        word_q <= cw_rd_data_i;
      end
    end
  end

  `MG_ASSERT_NEVER(
      scan_late,
      mode_q == F_PREP && field_q == FIELD_HEADER && pos_q == '0 && from_buf_q && scan_active_q,
      clk_i, rst_ni)
  `MG_ASSERT_NEVER(read_overlap, scan_active_q && fetch_issue, clk_i, rst_ni)
  `MG_ASSERT_NEVER(take_unprepared, take_i && !sym_valid_q && mode_q != F_IDLE, clk_i, rst_ni)

endmodule
