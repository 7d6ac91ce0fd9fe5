// Receive reassembly

`include "mg_assert.svh"

module mg_cs_rx
  import mg_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [LINK_ADDR_W-1:0] local_addr_i,

  // decoded blocks
  input  logic                   dec_valid_i,
  output logic                   dec_ready_o,
  // decoder statistics are counted elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input  mg_dec_beat_t           dec_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // frames and control words
  output logic                   rx_frame_valid_o,
  input  logic                   rx_frame_ready_i,
  output mg_rx_frame_t           rx_frame_o,
  output logic                   rx_cw_valid_o,
  output logic [CW_W-1:0]        rx_cw_o,

  // frame store
  output logic                   mem_req_valid_o,
  input  logic                   mem_req_ready_i,
  output mg_buf_mem_req_t        mem_req_o,
  output logic                   xfer_req_valid_o,
  input  logic                   xfer_req_ready_i,
  output mg_buf_xfer_req_t       xfer_req_o,
  input  logic                   xfer_rsp_valid_i,
  // the fill length is set later by the receiver of the frame
  /* verilator lint_off UNUSEDSIGNAL */
  input  mg_buf_xfer_rsp_t       xfer_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                   evt_frame_ok_o,
  output logic                   evt_crc_error_o,
  output logic                   evt_len_error_o,
  output logic                   evt_partial_drop_o,
  output logic                   evt_ctrl_ok_o,
  output logic                   evt_ctrl_bad_o,
  output logic                   evt_no_buffer_o,
  output logic                   evt_addr_mismatch_o
);

  localparam int unsigned AIR_W = 9;
  localparam int unsigned CTRL_BEATS = 8;

  typedef enum logic [3:0] {
    RX_IDLE      = 4'd0,
    RX_ALLOC     = 4'd1,
    RX_ALLOC_WAIT = 4'd2,
    RX_DATA      = 4'd3,
    RX_CHECK     = 4'd4,
    RX_DELIVER   = 4'd5,
    RX_FREE      = 4'd6,
    RX_FREE_WAIT = 4'd7,
    RX_DROP      = 4'd8,
    RX_CTRL      = 4'd9,
    RX_CTRL_CHECK = 4'd10,
    RX_CTRL_OUT  = 4'd11
  } rx_state_e;

  typedef enum logic [2:0] {
    WHY_NONE    = 3'd0,
    WHY_CRC     = 3'd1,
    WHY_LEN     = 3'd2,
    WHY_PARTIAL = 3'd3,
    WHY_ADDR    = 3'd4
  } drop_cause_e;

  rx_state_e   state_q;
  drop_cause_e why_q;

  // ---------------------------------------------------------------------------
  // Frame under assembly
  // ---------------------------------------------------------------------------

  logic             assembling_q;
  mg_buf_id_t       buf_q;
  mg_frame_hdr_t    hdr_q;
  logic [AIR_W-1:0] air_word_q;
  logic [31:0]      rx_crc_q;
  logic             complete_q;
  logic [LEN_W:0]   crc_pos;
  logic [AIR_W-1:0] crc_word;
  logic [2:0]       crc_offset;
  logic [LEN_W+1:0] air_bytes;
  logic [LEN_W+1:0] done_bytes;
  logic [LEN_W+1:0] left_bytes;
  mg_blk_size_e     expect_size;

  mg_frame_hdr_t    hdr_cur;
  logic             block_first;
  logic             first_word;
  logic             drain_q;
  logic [AIR_W-1:0] last_word;
  mg_blk_size_e     first_size;

  // The first word of a frame carries its own header
  assign first_word = block_first && air_word_q == '0;
  assign hdr_cur = first_word ? mg_frame_hdr_t'(dec_i.data) : hdr_q;
  assign crc_pos = (LEN_W + 1)'(8) + (LEN_W + 1)'(hdr_cur.len);
  assign crc_word = AIR_W'(crc_pos >> 3);
  assign crc_offset = crc_pos[2:0];
  assign air_bytes = (LEN_W + 2)'(crc_pos) + (LEN_W + 2)'(4);
  assign done_bytes = (LEN_W + 2)'({air_word_q, 3'b000});
  assign left_bytes = air_bytes - done_bytes;
  assign last_word = crc_word + AIR_W'(crc_offset > 3'd4);

  // Size class of the first block of a frame
  always_comb begin
    if (air_bytes > (LEN_W + 2)'(96)) begin
      first_size = SIZE_1024;
    end else if (air_bytes > (LEN_W + 2)'(64)) begin
      first_size = SIZE_768;
    end else begin
      first_size = SIZE_512;
    end
  end

  // Size class the next block must have
  always_comb begin
    if (left_bytes > (LEN_W + 2)'(96)) begin
      expect_size = SIZE_1024;
    end else if (left_bytes > (LEN_W + 2)'(64)) begin
      expect_size = SIZE_768;
    end else begin
      expect_size = SIZE_512;
    end
  end

  // ---------------------------------------------------------------------------
  // CRC engines
  // ---------------------------------------------------------------------------

  logic              crc_start;
  logic              crc_valid;
  logic              crc_ready;
  logic [WORD_W-1:0] crc_data;
  logic [3:0]        crc_bytes;
  logic              crc_busy;
  logic [31:0]       crc;

  mg_crc32 u_crc (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (crc_start),
    .valid_i (crc_valid),
    .ready_o (crc_ready),
    .data_i  (crc_data),
    .bytes_i (crc_bytes),
    .busy_o  (crc_busy),
    .crc_o   (crc)
  );

  logic              ctrl_crc_start;
  logic              ctrl_crc_valid;
  logic              ctrl_crc_ready;
  logic [WORD_W-1:0] ctrl_crc_data;
  logic [3:0]        ctrl_crc_bytes;
  logic              ctrl_crc_busy;
  logic [31:0]       ctrl_crc;

  // Control blocks fall between blocks of a frame, so they keep a CRC of their own
  mg_crc32 u_ctrl_crc (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (ctrl_crc_start),
    .valid_i (ctrl_crc_valid),
    .ready_o (ctrl_crc_ready),
    .data_i  (ctrl_crc_data),
    .bytes_i (ctrl_crc_bytes),
    .busy_o  (ctrl_crc_busy),
    .crc_o   (ctrl_crc)
  );

  // ---------------------------------------------------------------------------
  // Beat handling
  // ---------------------------------------------------------------------------

  logic              beat_fire;
  logic [WORD_W-1:0] beat;
  logic              wr_valid_q;
  mg_buf_mem_req_t   wr_q;
  logic              wr_free;
  logic [5:0]        crc_shift;
  logic [CW_W-1:0]   ctrl_q [16];
  logic [3:0]        ctrl_beat_q;
  logic [3:0]        ctrl_out_q;
  logic              hdr_ok;

  assign beat = dec_i.data;
  assign beat_fire = dec_valid_i && dec_ready_o;
  assign wr_free = !wr_valid_q || mem_req_ready_i;
  assign crc_shift = {crc_offset, 3'b000};
  assign hdr_ok = hdr_cur.len <= LEN_W'(PAYLOAD_BYTES_MAX) && dec_i.info.hdr.size == first_size;

  always_comb begin
    dec_ready_o = 1'b0;
    unique case (state_q)
      RX_DATA: dec_ready_o = wr_free && crc_ready;
      RX_DROP, RX_CTRL: dec_ready_o = 1'b1;
      default: dec_ready_o = 1'b0;
    endcase
  end

  // Feed header and payload bytes, never the CRC or padding
  always_comb begin
    crc_start = 1'b0;
    crc_valid = 1'b0;
    crc_data  = beat;
    crc_bytes = 4'd8;
    if (state_q == RX_ALLOC_WAIT && xfer_rsp_valid_i && xfer_rsp_i.ok) begin
      crc_start = 1'b1;
    end else if (state_q == RX_DATA && beat_fire && !complete_q && air_word_q < crc_word) begin
      crc_valid = 1'b1;
    end else if (state_q == RX_DATA && beat_fire && !complete_q && air_word_q == crc_word
                 && crc_offset != '0) begin
      crc_valid = 1'b1;
      crc_bytes = {1'b0, crc_offset};
    end
  end

  assign ctrl_crc_start = state_q == RX_IDLE && dec_valid_i && dec_i.info.hdr.btype == BLK_CONTROL;
  assign ctrl_crc_valid = state_q == RX_CTRL_CHECK && ctrl_out_q < 4'd8;
  assign ctrl_crc_bytes = (ctrl_out_q == 4'd7) ? 4'd4 : 4'd8;
  assign ctrl_crc_data = {(ctrl_out_q == 4'd7) ? 32'h0 : ctrl_q[{ctrl_out_q[2:0], 1'b1}],
                          ctrl_q[{ctrl_out_q[2:0], 1'b0}]};

  assign mem_req_valid_o = wr_valid_q;
  assign mem_req_o = wr_q;

  // ---------------------------------------------------------------------------
  // Ownership requests
  // ---------------------------------------------------------------------------

  always_comb begin
    // A free waits for the last write of the frame to leave
    xfer_req_valid_o = state_q == RX_ALLOC || (state_q == RX_FREE && !wr_valid_q);
    xfer_req_o       = '0;
    xfer_req_o.buf_id = buf_q;
    xfer_req_o.bclass = CLASS_RX;
    if (state_q == RX_ALLOC) begin
      xfer_req_o.op       = BUF_OP_ALLOC;
      xfer_req_o.to_owner = OWN_RX_ASSEMBLY;
    end else begin
      xfer_req_o.op         = BUF_OP_TRANSFER;
      xfer_req_o.from_owner = OWN_RX_ASSEMBLY;
      xfer_req_o.to_owner   = OWN_FREE;
    end
  end

  always_comb begin
    rx_frame_valid_o     = state_q == RX_DELIVER;
    rx_frame_o.buf_id    = buf_q;
    rx_frame_o.ftype     = hdr_q.ftype;
    rx_frame_o.seq       = hdr_q.seq;
    rx_frame_o.session   = hdr_q.session;
    rx_frame_o.len       = hdr_q.len;
    rx_frame_o.link_addr = hdr_q.link_addr;
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic block_end;

  assign block_end = beat_fire && dec_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= RX_IDLE;
      why_q          <= WHY_NONE;
      assembling_q   <= 1'b0;
      buf_q          <= '0;
      hdr_q          <= '0;
      air_word_q     <= '0;
      rx_crc_q       <= '0;
      complete_q     <= 1'b0;
      block_first    <= 1'b0;
      drain_q        <= 1'b0;
      wr_valid_q     <= 1'b0;
      wr_q           <= '0;
      ctrl_beat_q    <= '0;
      ctrl_out_q     <= '0;
      rx_cw_valid_o  <= 1'b0;
      rx_cw_o        <= '0;
      evt_frame_ok_o      <= 1'b0;
      evt_crc_error_o     <= 1'b0;
      evt_len_error_o     <= 1'b0;
      evt_partial_drop_o  <= 1'b0;
      evt_ctrl_ok_o       <= 1'b0;
      evt_ctrl_bad_o      <= 1'b0;
      evt_no_buffer_o     <= 1'b0;
      evt_addr_mismatch_o <= 1'b0;
      for (int word = 0; word < 16; word++) begin
        ctrl_q[word] <= '0;
      end
    end else begin
      rx_cw_valid_o       <= 1'b0;
      evt_frame_ok_o      <= 1'b0;
      evt_crc_error_o     <= 1'b0;
      evt_len_error_o     <= 1'b0;
      evt_partial_drop_o  <= 1'b0;
      evt_ctrl_ok_o       <= 1'b0;
      evt_ctrl_bad_o      <= 1'b0;
      evt_no_buffer_o     <= 1'b0;
      evt_addr_mismatch_o <= 1'b0;

      if (mem_req_valid_o && mem_req_ready_i) begin
        wr_valid_q <= 1'b0;
      end

      unique case (state_q)
        // Sort the next block by its header
        RX_IDLE: begin
          if (dec_valid_i) begin
            if (dec_i.info.uncorrectable || dec_i.info.mem_error || dec_i.info.hdr.btype == BLK_IDLE
                || dec_i.info.hdr.size == SIZE_RSVD) begin
              evt_ctrl_bad_o <= dec_i.info.hdr.btype == BLK_CONTROL;
              if (assembling_q && dec_i.info.hdr.btype inside {BLK_FRAME_START, BLK_FRAME_CONT}) begin
                why_q   <= WHY_PARTIAL;
                state_q <= RX_FREE;
              end else begin
                state_q <= RX_DROP;
              end
            end else if (dec_i.info.hdr.btype == BLK_CONTROL) begin
              ctrl_beat_q <= '0;
              state_q     <= (dec_i.info.hdr.size == SIZE_512) ? RX_CTRL : RX_DROP;
              evt_ctrl_bad_o <= dec_i.info.hdr.size != SIZE_512;
            end else if (dec_i.info.hdr.btype == BLK_FRAME_START) begin
              if (assembling_q) begin
                why_q   <= WHY_PARTIAL;
                state_q <= RX_FREE;
              end else begin
                state_q <= RX_ALLOC;
              end
            end else if (assembling_q && dec_i.info.hdr.size == expect_size) begin
              state_q <= RX_DATA;
            end else if (assembling_q) begin
              why_q   <= WHY_LEN;
              state_q <= RX_FREE;
            end else begin
              state_q <= RX_DROP;
            end
          end
        end

        RX_ALLOC: begin
          if (xfer_req_ready_i) begin
            state_q <= RX_ALLOC_WAIT;
          end
        end

        RX_ALLOC_WAIT: begin
          if (xfer_rsp_valid_i) begin
            if (xfer_rsp_i.ok) begin
              assembling_q <= 1'b1;
              buf_q        <= xfer_rsp_i.buf_id;
              air_word_q   <= '0;
              complete_q   <= 1'b0;
              block_first  <= 1'b1;
              state_q      <= RX_DATA;
            end else begin
              evt_no_buffer_o <= 1'b1;
              state_q         <= RX_DROP;
            end
          end
        end

        // Store the words of one block and pick out the CRC
        RX_DATA: begin
          if (beat_fire) begin
            if (!complete_q) begin
              air_word_q <= air_word_q + 1'b1;
            end
            if (first_word) begin
              hdr_q       <= hdr_cur;
              block_first <= 1'b0;
            end
            if (!complete_q && (air_word_q < crc_word
                                || (air_word_q == crc_word && crc_offset != '0))) begin
              wr_valid_q  <= 1'b1;
              wr_q.buf_id <= buf_q;
              wr_q.addr   <= BUF_ADDR_W'(air_word_q);
              wr_q.write  <= 1'b1;
              wr_q.wdata  <= (air_word_q == crc_word)
                  ? beat & ((WORD_W'(1) << crc_shift) - 1'b1) : beat;
            end
            if (!complete_q && air_word_q == crc_word) begin
              rx_crc_q <= 32'(beat >> crc_shift);
            end
            if (!complete_q && air_word_q == crc_word + 1'b1 && crc_offset > 3'd4) begin
              rx_crc_q <= rx_crc_q | 32'(beat << (7'd64 - 7'(crc_shift)));
            end
            if (first_word && (!hdr_ok || hdr_cur.link_addr != local_addr_i)) begin
              why_q   <= hdr_ok ? WHY_ADDR : WHY_LEN;
              drain_q <= !dec_i.last;
              state_q <= RX_FREE;
            end else begin
              if (!complete_q && air_word_q == last_word) begin
                complete_q <= 1'b1;
              end
              if (dec_i.last) begin
                state_q <= (complete_q || air_word_q == last_word) ? RX_CHECK : RX_IDLE;
              end
            end
          end
        end

        // Wait for the last bytes to pass the CRC, then compare
        RX_CHECK: begin
          if (!crc_busy && !wr_valid_q) begin
            complete_q <= 1'b0;
            drain_q    <= 1'b0;
            if (crc == rx_crc_q) begin
              state_q <= RX_DELIVER;
            end else begin
              why_q   <= WHY_CRC;
              state_q <= RX_FREE;
            end
          end
        end

        RX_DELIVER: begin
          if (rx_frame_ready_i) begin
            evt_frame_ok_o <= 1'b1;
            assembling_q   <= 1'b0;
            state_q        <= RX_IDLE;
          end
        end

        // Return the buffer of a frame that failed
        RX_FREE: begin
          if (xfer_req_valid_o && xfer_req_ready_i) begin
            state_q <= RX_FREE_WAIT;
          end
        end

        RX_FREE_WAIT: begin
          if (xfer_rsp_valid_i) begin
            assembling_q        <= 1'b0;
            complete_q          <= 1'b0;
            evt_crc_error_o     <= why_q == WHY_CRC;
            evt_len_error_o     <= why_q == WHY_LEN;
            evt_partial_drop_o  <= why_q == WHY_PARTIAL;
            evt_addr_mismatch_o <= why_q == WHY_ADDR;
            drain_q             <= 1'b0;
            state_q             <= drain_q ? RX_DROP : RX_IDLE;
          end
        end

        RX_DROP: begin
          if (block_end) begin
            state_q <= RX_IDLE;
          end
        end

        // Control block: 8 beats, CRC over the first 60 bytes
        RX_CTRL: begin
          if (beat_fire) begin
            ctrl_q[{ctrl_beat_q[2:0], 1'b0}] <= beat[CW_W-1:0];
            ctrl_q[{ctrl_beat_q[2:0], 1'b1}] <= beat[2*CW_W-1:CW_W];
            ctrl_beat_q <= ctrl_beat_q + 1'b1;
            if (dec_i.last) begin
              ctrl_out_q <= '0;
              state_q    <= (ctrl_beat_q == 4'(CTRL_BEATS - 1)) ? RX_CTRL_CHECK : RX_IDLE;
            end
          end
        end

        RX_CTRL_CHECK: begin
          if (ctrl_crc_valid && ctrl_crc_ready) begin
            ctrl_out_q <= ctrl_out_q + 1'b1;
          end
          if (ctrl_out_q == 4'd8 && !ctrl_crc_busy) begin
            ctrl_out_q <= '0;
            if (ctrl_crc == ctrl_q[15]) begin
              evt_ctrl_ok_o <= 1'b1;
              state_q       <= RX_CTRL_OUT;
            end else begin
              evt_ctrl_bad_o <= 1'b1;
              state_q        <= RX_IDLE;
            end
          end
        end

        // Pass the words on, one per clock, skipping null words
        RX_CTRL_OUT: begin
          ctrl_out_q <= ctrl_out_q + 1'b1;
          if (ctrl_q[ctrl_out_q] != '0) begin
            rx_cw_valid_o <= 1'b1;
            rx_cw_o       <= ctrl_q[ctrl_out_q];
          end
          if (ctrl_out_q == 4'(CTRL_WORDS_PER_BLK - 1)) begin
            state_q <= RX_IDLE;
          end
        end

        default: state_q <= RX_IDLE;
      endcase
    end
  end

  `MG_ASSERT(write_stable, mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o
                 && $stable(mem_req_o), clk_i, rst_ni)
  `MG_ASSERT(frame_stable, rx_frame_valid_o && !rx_frame_ready_i |=> rx_frame_valid_o
                 && $stable(rx_frame_o), clk_i, rst_ni)
  `MG_ASSERT(deliver_only_assembled, rx_frame_valid_o |-> assembling_q, clk_i, rst_ni)

endmodule
