// Transmit framing

`include "mg_assert.svh"

module mg_cs_tx
  import mg_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input mg_rate_e                   code_rate_i,
    input logic                       frame_start_i,
    input logic                       plcw_start_i,
    input logic                       flush_i,
    input logic     [LINK_ADDR_W-1:0] peer_addr_i,

    // requests
    input  logic                      frame_req_valid_i,
    output logic                      frame_req_ready_o,
    input  mg_frame_req_t             frame_req_i,
    output logic                      frame_done_valid_o,
    output mg_frame_done_t            frame_done_o,
    input  logic                      plcw_valid_i,
    output logic                      plcw_ready_o,
    input  logic           [CW_W-1:0] plcw_i,
    input  logic                      mac_cw_valid_i,
    output logic                      mac_cw_ready_o,
    input  logic           [CW_W-1:0] mac_cw_i,

    // blocks
    output logic        txb_valid_o,
    input  logic        txb_ready_i,
    output mg_tx_beat_t txb_o,

    // frame store
    output logic             mem_req_valid_o,
    input  logic             mem_req_ready_i,
    output mg_buf_mem_req_t  mem_req_o,
    input  logic             mem_rsp_valid_i,
    // single errors are counted by the frame store
    /* verilator lint_off UNUSEDSIGNAL */
    input  mg_buf_mem_rsp_t  mem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             xfer_req_valid_o,
    input  logic             xfer_req_ready_i,
    output mg_buf_xfer_req_t xfer_req_o,
    input  logic             xfer_rsp_valid_i,
    // only the verdict matters to the sender
    /* verilator lint_off UNUSEDSIGNAL */
    input  mg_buf_xfer_rsp_t xfer_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic frame_boundary_o,
    output logic frame_active_o,
    output logic frame_busy_o,
    output logic evt_frame_done_o,
    output logic evt_frame_abort_o,
    output logic evt_ctrl_blk_o
);

  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PF_W = $clog2(PREFETCH + 1);
  localparam int unsigned CTRL_W = $clog2(CTRL_WORDS_PER_BLK + 1);
  localparam int unsigned AIR_W = 9;
  localparam int unsigned BLK_BEATS_W = 5;

  typedef enum logic [3:0] {
    TX_IDLE       = 4'd0,
    TX_BEGIN      = 4'd1,
    TX_BEGIN_WAIT = 4'd2,
    TX_CTRL_TAKE  = 4'd3,
    TX_CTRL_CRC   = 4'd4,
    TX_CTRL_SEND  = 4'd5,
    TX_DATA       = 4'd6,
    TX_END        = 4'd7,
    TX_END_WAIT   = 4'd8,
    TX_FLUSH      = 4'd9
  } tx_state_e;

  tx_state_e                       state_q;

  // ---------------------------------------------------------------------------
  // Frame geometry
  // ---------------------------------------------------------------------------

  mg_frame_req_t                   frame_q;
  logic                            cut_q;
  logic                            refuse_q;
  logic                            cut;
  logic                            refuse;
  logic                            frame_new_q;
  logic                            active_q;
  logic                            aborted_q;
  logic          [     WORD_W-1:0] hdr_word;
  logic          [        LEN_W:0] crc_pos;
  logic          [      AIR_W-1:0] crc_word_q;
  logic          [            2:0] crc_offset_q;
  logic                            crc_spill_q;
  logic          [      AIR_W-1:0] payload_words_q;
  logic          [      LEN_W+1:0] air_bytes;
  logic          [            4:0] blocks;
  logic          [      LEN_W+1:0] last_bytes;
  logic          [            4:0] last_index_q;
  mg_blk_size_e                    last_size_q;
  logic          [BLK_BEATS_W-1:0] last_beats_q;
  logic          [            4:0] block_q;
  mg_rate_e                        rate_q;
  logic                            offered_q;
  mg_rate_e                        block_rate;
  logic          [      AIR_W-1:0] air_word_q;
  logic                            hdr_beat_q;
  logic          [BLK_BEATS_W-1:0] beat_q;
  logic          [BLK_BEATS_W-1:0] block_beats;
  mg_blk_size_e                    block_size;
  logic                            last_block;

  assign crc_pos = (LEN_W + 1)'(8) + (LEN_W + 1)'(frame_q.len);
  assign air_bytes = (LEN_W + 2)'(crc_pos) + (LEN_W + 2)'(4);
  assign blocks = 5'((32'(air_bytes) + 32'd127) >> 7);
  assign last_bytes = air_bytes - (LEN_W + 2)'({blocks - 5'd1, 7'd0});

  // Register the frame layout a clock after the frame is taken, so that the
  // length stays out of the beat selection and the CRC. The first payload
  // read waits for that clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_word_q      <= '0;
      crc_offset_q    <= '0;
      crc_spill_q     <= 1'b0;
      payload_words_q <= '0;
      last_index_q    <= '0;
      last_size_q     <= SIZE_1024;
      last_beats_q    <= BLK_BEATS_W'(16);
    end else begin
      crc_word_q      <= AIR_W'(crc_pos >> 3);
      crc_offset_q    <= crc_pos[2:0];
      crc_spill_q     <= crc_pos[2:0] > 3'd4;
      payload_words_q <= AIR_W'((32'(frame_q.len) + 32'd7) >> 3);
      last_index_q    <= blocks - 5'd1;
      if (last_bytes > (LEN_W + 2)'(96)) begin
        last_size_q  <= SIZE_1024;
        last_beats_q <= BLK_BEATS_W'(16);
      end else if (last_bytes > (LEN_W + 2)'(64)) begin
        last_size_q  <= SIZE_768;
        last_beats_q <= BLK_BEATS_W'(12);
      end else begin
        last_size_q  <= SIZE_512;
        last_beats_q <= BLK_BEATS_W'(8);
      end
    end
  end

  assign last_block = block_q == last_index_q;

  always_comb begin
    if (last_block) begin
      block_size  = last_size_q;
      block_beats = last_beats_q;
    end else begin
      block_size  = SIZE_1024;
      block_beats = BLK_BEATS_W'(16);
    end
  end

  always_comb begin
    mg_frame_hdr_t hdr;
    hdr           = '0;
    hdr.session   = frame_q.session;
    hdr.ftype     = frame_q.ftype;
    hdr.seq       = frame_q.seq;
    hdr.len       = frame_q.len;
    hdr.link_addr = peer_addr_i;
    hdr_word      = hdr;
  end

  // ---------------------------------------------------------------------------
  // Payload prefetch
  // ---------------------------------------------------------------------------

  logic [WORD_W-1:0] pf_data_q    [PREFETCH];
  logic              pf_ded_q     [PREFETCH];
  logic [       1:0] pf_head_q;
  logic [       1:0] pf_tail_q;
  logic [  PF_W-1:0] pf_count_q;
  logic [  PF_W-1:0] pf_pending_q;
  logic [ AIR_W-1:0] pf_next_q;
  logic              pf_issue;
  logic              pf_pop;
  logic              pf_flush;
  logic              pf_valid;
  logic [WORD_W-1:0] pf_data;
  logic              pf_ded;

  assign pf_valid = pf_count_q != '0;
  assign pf_data = pf_data_q[pf_head_q];
  assign pf_ded = pf_ded_q[pf_head_q];

  // A request once raised stays up until taken, so an aborted frame finishes
  // its reads in the flush state
  assign mem_req_valid_o = (active_q || state_q == TX_FLUSH) && !frame_new_q
      && pf_next_q <= payload_words_q && pf_next_q != '0 && (pf_count_q + pf_pending_q) < PF_W'(PREFETCH);
  assign mem_req_o = '{
          buf_id: frame_q.buf_id,
          addr: BUF_ADDR_W'(pf_next_q),
          write: 1'b0,
          wdata: '0
      };
  assign pf_issue = mem_req_valid_o && mem_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_head_q    <= '0;
      pf_tail_q    <= '0;
      pf_count_q   <= '0;
      pf_pending_q <= '0;
      for (int slot = 0; slot < PREFETCH; slot++) begin
        pf_data_q[slot] <= '0;
        pf_ded_q[slot]  <= 1'b0;
      end
    end else begin
      if (pf_issue && !mem_rsp_valid_i) begin
        pf_pending_q <= pf_pending_q + 1'b1;
      end else if (!pf_issue && mem_rsp_valid_i) begin
        pf_pending_q <= pf_pending_q - 1'b1;
      end
      if (pf_flush) begin
        pf_head_q  <= '0;
        pf_tail_q  <= '0;
        pf_count_q <= '0;
      end else begin
        if (mem_rsp_valid_i) begin
          pf_data_q[pf_tail_q] <= mem_rsp_i.rdata;
          pf_ded_q[pf_tail_q]  <= mem_rsp_i.ded;
          pf_tail_q            <= pf_tail_q + 1'b1;
        end
        if (pf_pop) begin
          pf_head_q <= pf_head_q + 1'b1;
        end
        if (mem_rsp_valid_i && !pf_pop) begin
          pf_count_q <= pf_count_q + 1'b1;
        end else if (!mem_rsp_valid_i && pf_pop) begin
          pf_count_q <= pf_count_q - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CRC and control words
  // ---------------------------------------------------------------------------

  logic              crc_start;
  logic              crc_valid;
  logic              crc_ready;
  logic [WORD_W-1:0] crc_data;
  logic [       3:0] crc_bytes;
  logic              crc_busy;
  logic [      31:0] crc;

  mg_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(crc_start),
      .valid_i(crc_valid),
      .ready_o(crc_ready),
      .data_i (crc_data),
      .bytes_i(crc_bytes),
      .busy_o (crc_busy),
      .crc_o  (crc)
  );

  logic              ctrl_crc_start;
  logic              ctrl_crc_valid;
  logic              ctrl_crc_ready;
  logic [WORD_W-1:0] ctrl_crc_data;
  logic [       3:0] ctrl_crc_bytes;
  logic              ctrl_crc_busy;
  logic [      31:0] ctrl_crc;

  // Control blocks fall between blocks of a frame, so they keep a CRC of their own
  mg_crc32 u_ctrl_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(ctrl_crc_start),
      .valid_i(ctrl_crc_valid),
      .ready_o(ctrl_crc_ready),
      .data_i (ctrl_crc_data),
      .bytes_i(ctrl_crc_bytes),
      .busy_o (ctrl_crc_busy),
      .crc_o  (ctrl_crc)
  );

  logic [  CW_W-1:0] ctrl_q       [CTRL_WORDS_PER_BLK];
  logic [CTRL_W-1:0] ctrl_count_q;
  logic [       3:0] ctrl_fed_q;
  logic              ctrl_pending;
  logic              ctrl_last_q;
  logic              ctrl_first;
  logic [WORD_W-1:0] ctrl_beat;

  logic              plcw_open_q;

  // A PLCW goes only into a control block chosen while plcw_start_i is high.
  // The block takes its words from the next clock on, so the PLCW is
  // qualified by the register, which holds plcw_start_i of the clock in
  // which the block was chosen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plcw_open_q <= 1'b1;
    end else begin
      plcw_open_q <= plcw_start_i;
    end
  end

  assign ctrl_pending = plcw_valid_i && plcw_start_i && !flush_i || mac_cw_valid_i;

  // A flush ends the frame in progress at the next block boundary and refuses
  // the request that waits, because both belong to an ended session
  assign cut = cut_q || flush_i;
  assign refuse = (refuse_q || flush_i) && frame_req_valid_i;

  // Let a waiting frame block follow every control block. A PLCW timer that
  // expires within one block on air would otherwise fill every block with
  // control words and hold frames back for good.
  assign ctrl_first = ctrl_pending
      && !(ctrl_last_q && (active_q || frame_req_valid_i && frame_start_i));

  // Words 2b and 2b + 1 form beat b, the CRC fills word 15
  logic [CW_W-1:0] ctrl_words[16];

  always_comb begin
    for (int word = 0; word < CTRL_WORDS_PER_BLK; word++) begin
      ctrl_words[word] = ctrl_q[word];
    end
    ctrl_words[15] = ctrl_crc;
    ctrl_beat = {ctrl_words[{beat_q[2:0], 1'b1}], ctrl_words[{beat_q[2:0], 1'b0}]};
    ctrl_crc_data = {
      (ctrl_fed_q == 4'd7) ? 32'h0 : ctrl_words[{ctrl_fed_q[2:0], 1'b1}],
      ctrl_words[{ctrl_fed_q[2:0], 1'b0}]
    };
  end

  // ---------------------------------------------------------------------------
  // Data beats
  // ---------------------------------------------------------------------------

  logic              tail_fed_q;
  logic [WORD_W-1:0] tail_q;
  logic [WORD_W-1:0] data_beat;
  logic              data_beat_ready;
  logic              data_feed_word;
  logic              beat_fire;
  logic [       5:0] tail_shift;

  assign tail_shift = {crc_offset_q, 3'b000};

  // Build the beat for the current air word. The header beat has a flag of
  // its own, so that the CRC input does not wait for a compare of air_word_q.
  always_comb begin
    data_beat       = '0;
    data_beat_ready = 1'b1;
    data_feed_word  = 1'b0;
    if (aborted_q) begin
      data_beat = '0;
    end else if (hdr_beat_q) begin
      data_beat       = hdr_word;
      data_beat_ready = crc_ready;
      data_feed_word  = 1'b1;
    end else if (air_word_q < crc_word_q) begin
      data_beat       = pf_data;
      data_beat_ready = pf_valid && crc_ready && !pf_ded;
      data_feed_word  = 1'b1;
    end else if (air_word_q == crc_word_q) begin
      data_beat_ready = (crc_offset_q == '0 || tail_fed_q) && !crc_busy;
      data_beat = (crc_offset_q == '0) ? WORD_W'(crc)
          : (tail_q & ((WORD_W'(1) << tail_shift) - 1'b1)) | (WORD_W'(crc) << tail_shift);
    end else if (air_word_q == crc_word_q + 1'b1 && crc_spill_q) begin
      data_beat = WORD_W'(crc >> (7'd64 - 7'(tail_shift)));
    end
  end

  assign beat_fire  = txb_valid_o && txb_ready_i;

  // Take the code rate in the clock the first beat is offered, then hold it
  assign block_rate = offered_q ? rate_q : code_rate_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q    <= RATE_UNCODED;
      offered_q <= 1'b0;
    end else if (beat_fire && txb_o.last) begin
      offered_q <= 1'b0;
    end else if (txb_valid_o && !offered_q) begin
      rate_q    <= code_rate_i;
      offered_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic ctrl_take;
  logic plcw_first;

  assign ctrl_take = state_q == TX_CTRL_TAKE && ctrl_count_q != CTRL_W'(CTRL_WORDS_PER_BLK)
      && (plcw_first || mac_cw_valid_i) && !flush_i;
  assign plcw_first = plcw_valid_i && plcw_open_q && ctrl_count_q == '0;

  // A PLCW offered at a flush is taken and dropped
  assign plcw_ready_o = ctrl_take && plcw_first || plcw_valid_i && flush_i;
  assign mac_cw_ready_o = ctrl_take && !plcw_first && mac_cw_valid_i;

  always_comb begin
    crc_start = 1'b0;
    crc_valid = 1'b0;
    crc_data  = hdr_beat_q ? hdr_word : pf_data;
    crc_bytes = 4'd8;
    if (state_q == TX_DATA && !aborted_q) begin
      if (air_word_q == crc_word_q && crc_offset_q != '0 && !tail_fed_q) begin
        crc_valid = pf_valid && !pf_ded;
        crc_bytes = {1'b0, crc_offset_q};
      end else begin
        crc_valid = beat_fire && data_feed_word;
      end
    end
    if (state_q == TX_BEGIN_WAIT && xfer_rsp_valid_i && xfer_rsp_i.ok) begin
      crc_start = 1'b1;
    end
  end

  assign ctrl_crc_start = state_q == TX_CTRL_TAKE && ctrl_count_q == '0;
  assign ctrl_crc_valid = state_q == TX_CTRL_CRC && ctrl_fed_q < 4'd8;
  assign ctrl_crc_bytes = (ctrl_fed_q == 4'd7) ? 4'd4 : 4'd8;

  assign pf_pop = state_q == TX_DATA && !aborted_q
      && ((air_word_q < crc_word_q && !hdr_beat_q && beat_fire)
          || (air_word_q == crc_word_q && crc_offset_q != '0 && !tail_fed_q && pf_valid && !pf_ded
              && crc_ready));
  assign pf_flush = state_q == TX_FLUSH;

  always_comb begin
    txb_valid_o = 1'b0;
    txb_o       = '0;
    txb_o.last  = beat_q == block_beats - 1'b1;
    if (state_q == TX_CTRL_SEND) begin
      txb_valid_o = 1'b1;
      txb_o.hdr   = '{size: SIZE_512, btype: BLK_CONTROL, rate: block_rate};
      txb_o.data  = ctrl_beat;
      txb_o.last  = beat_q == BLK_BEATS_W'(7);
    end else if (state_q == TX_DATA) begin
      txb_valid_o     = data_beat_ready;
      txb_o.hdr.size  = block_size;
      txb_o.hdr.btype = (block_q == '0) ? BLK_FRAME_START : BLK_FRAME_CONT;
      txb_o.hdr.rate  = block_rate;
      txb_o.data      = data_beat;
    end
  end

  always_comb begin
    xfer_req_valid_o  = 1'b0;
    xfer_req_o        = '0;
    xfer_req_o.buf_id = frame_req_i.buf_id;
    xfer_req_o.op     = BUF_OP_SEND_BEGIN;
    if (state_q == TX_BEGIN) begin
      xfer_req_valid_o = 1'b1;
    end else if (state_q == TX_END) begin
      xfer_req_valid_o  = 1'b1;
      xfer_req_o.op     = BUF_OP_SEND_END;
      xfer_req_o.buf_id = frame_q.buf_id;
    end
  end

  assign frame_req_ready_o = state_q == TX_BEGIN_WAIT && xfer_rsp_valid_i
      || state_q == TX_IDLE && refuse && !(active_q && cut);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= TX_IDLE;
      frame_q            <= '0;
      cut_q              <= 1'b0;
      refuse_q           <= 1'b0;
      frame_new_q        <= 1'b0;
      active_q           <= 1'b0;
      aborted_q          <= 1'b0;
      ctrl_last_q        <= 1'b0;
      block_q            <= '0;
      air_word_q         <= '0;
      hdr_beat_q         <= 1'b1;
      beat_q             <= '0;
      pf_next_q          <= '0;
      tail_fed_q         <= 1'b0;
      tail_q             <= '0;
      ctrl_count_q       <= '0;
      ctrl_fed_q         <= '0;
      frame_done_valid_o <= 1'b0;
      frame_done_o       <= '0;
      frame_boundary_o   <= 1'b0;
      evt_frame_done_o   <= 1'b0;
      evt_frame_abort_o  <= 1'b0;
      evt_ctrl_blk_o     <= 1'b0;
      for (int word = 0; word < CTRL_WORDS_PER_BLK; word++) begin
        ctrl_q[word] <= '0;
      end
    end else begin
      frame_done_valid_o <= 1'b0;
      frame_boundary_o   <= 1'b0;
      evt_frame_done_o   <= 1'b0;
      evt_frame_abort_o  <= 1'b0;
      evt_ctrl_blk_o     <= 1'b0;
      frame_new_q        <= state_q == TX_BEGIN_WAIT && xfer_rsp_valid_i;

      if (pf_issue) begin
        pf_next_q <= pf_next_q + 1'b1;
      end

      // Note a flush until the frame it ends and the request it refuses are done
      if (flush_i && (active_q || state_q == TX_BEGIN || state_q == TX_BEGIN_WAIT)) begin
        cut_q <= 1'b1;
      end
      if (flush_i && frame_req_valid_i && !frame_req_ready_o) begin
        refuse_q <= 1'b1;
      end
      if (frame_req_ready_o) begin
        refuse_q <= 1'b0;
      end

      unique case (state_q)
        // End a flushed frame, refuse a flushed request, then pick control
        // words, the frame in progress and a new frame in that order
        TX_IDLE: begin
          beat_q <= '0;
          if (active_q && cut) begin
            state_q <= TX_END;
          end else if (refuse) begin
            frame_done_valid_o   <= 1'b1;
            frame_done_o.buf_id  <= frame_req_i.buf_id;
            frame_done_o.aborted <= 1'b1;
            evt_frame_abort_o    <= 1'b1;
            frame_boundary_o     <= 1'b1;
          end else if (ctrl_first) begin
            state_q      <= TX_CTRL_TAKE;
            ctrl_count_q <= '0;
          end else if (active_q) begin
            state_q <= TX_DATA;
          end else if (frame_req_valid_i && frame_start_i) begin
            state_q <= TX_BEGIN;
          end
        end

        TX_BEGIN: begin
          if (xfer_req_ready_i) begin
            state_q <= TX_BEGIN_WAIT;
          end
        end

        TX_BEGIN_WAIT: begin
          if (xfer_rsp_valid_i) begin
            frame_q    <= frame_req_i;
            block_q    <= '0;
            air_word_q <= '0;
            hdr_beat_q <= 1'b1;
            pf_next_q  <= AIR_W'(1);
            tail_fed_q <= 1'b0;
            aborted_q  <= 1'b0;
            if (xfer_rsp_i.ok) begin
              active_q <= 1'b1;
              cut_q    <= cut || refuse_q;
              state_q  <= TX_IDLE;
            end else begin
              frame_done_valid_o   <= 1'b1;
              frame_done_o.buf_id  <= frame_req_i.buf_id;
              frame_done_o.aborted <= 1'b1;
              evt_frame_abort_o    <= 1'b1;
              frame_boundary_o     <= 1'b1;
              cut_q                <= 1'b0;
              state_q              <= TX_IDLE;
            end
          end
        end

        // Collect up to 15 words, the PLCW at most once. A flush drops the
        // words collected, so none of an ended session goes out.
        TX_CTRL_TAKE: begin
          if (flush_i) begin
            ctrl_count_q <= '0;
            state_q      <= TX_IDLE;
          end else if (ctrl_take) begin
            ctrl_q[ctrl_count_q] <= plcw_first ? plcw_i : mac_cw_i;
            ctrl_count_q         <= ctrl_count_q + 1'b1;
          end else begin
            for (int word = 0; word < CTRL_WORDS_PER_BLK; word++) begin
              if (CTRL_W'(word) >= ctrl_count_q) begin
                ctrl_q[word] <= '0;
              end
            end
            ctrl_fed_q <= '0;
            state_q    <= TX_CTRL_CRC;
          end
        end

        TX_CTRL_CRC: begin
          if (flush_i) begin
            ctrl_count_q <= '0;
            state_q      <= TX_IDLE;
          end else begin
            if (ctrl_crc_valid && ctrl_crc_ready) begin
              ctrl_fed_q <= ctrl_fed_q + 1'b1;
            end
            if (ctrl_fed_q == 4'd8 && !ctrl_crc_busy) begin
              state_q <= TX_CTRL_SEND;
            end
          end
        end

        TX_CTRL_SEND: begin
          if (beat_fire) begin
            beat_q <= beat_q + 1'b1;
            if (txb_o.last) begin
              evt_ctrl_blk_o <= 1'b1;
              ctrl_last_q    <= 1'b1;
              state_q        <= TX_IDLE;
            end
          end
        end

        // One block of the frame
        TX_DATA: begin
          if (!aborted_q && pf_valid && pf_ded && !hdr_beat_q && air_word_q <= crc_word_q) begin
            aborted_q <= 1'b1;
          end
          if (air_word_q == crc_word_q && crc_offset_q != '0 && !tail_fed_q && pf_valid && !pf_ded
              && crc_ready && !aborted_q) begin
            tail_fed_q <= 1'b1;
            tail_q     <= pf_data;
          end
          if (beat_fire) begin
            beat_q     <= beat_q + 1'b1;
            air_word_q <= air_word_q + 1'b1;
            hdr_beat_q <= 1'b0;
            if (txb_o.last) begin
              block_q     <= block_q + 1'b1;
              ctrl_last_q <= 1'b0;
              state_q     <= (last_block || aborted_q || cut) ? TX_END : TX_IDLE;
            end
          end
        end

        // Close the frame and release the sending flag
        TX_END: begin
          if (xfer_req_ready_i) begin
            state_q <= TX_END_WAIT;
          end
        end

        TX_END_WAIT: begin
          if (xfer_rsp_valid_i) begin
            frame_done_valid_o   <= 1'b1;
            frame_done_o.buf_id  <= frame_q.buf_id;
            frame_done_o.aborted <= aborted_q || cut_q;
            evt_frame_done_o     <= !aborted_q && !cut_q;
            evt_frame_abort_o    <= aborted_q || cut_q;
            frame_boundary_o     <= 1'b1;
            active_q             <= 1'b0;
            cut_q                <= 1'b0;
            state_q              <= TX_FLUSH;
          end
        end

        // Drop prefetched words of an aborted frame
        TX_FLUSH: begin
          if (!mem_req_valid_o && pf_pending_q == '0 && !mem_rsp_valid_i) begin
            state_q <= TX_IDLE;
          end
        end

        default: state_q <= TX_IDLE;
      endcase
    end
  end

  assign frame_active_o = active_q;
  assign frame_busy_o = active_q || state_q == TX_BEGIN || state_q == TX_BEGIN_WAIT;

  `MG_ASSERT(frame_after_control,
             state_q == TX_IDLE && ctrl_last_q && active_q && !cut |=> state_q == TX_DATA, clk_i,
             rst_ni)
  `MG_ASSERT(txb_stable, txb_valid_o && !txb_ready_i |=> txb_valid_o && $stable(txb_o), clk_i,
             rst_ni)
  `MG_ASSERT(hdr_beat_known, hdr_beat_q == (air_word_q == '0), clk_i, rst_ni)
  `MG_ASSERT(layout_current, state_q == TX_DATA || mem_req_valid_o |-> $stable(frame_q), clk_i,
             rst_ni)
  `MG_ASSERT(prefetch_bound, pf_count_q + pf_pending_q <= PF_W'(PREFETCH), clk_i, rst_ni)
  `MG_ASSERT(frame_len_legal, active_q |-> frame_q.len <= LEN_W'(PAYLOAD_BYTES_MAX), clk_i, rst_ni)
  `MG_ASSERT(frame_req_stable,
             frame_req_valid_i && !frame_req_ready_o |=> frame_req_valid_i && $stable(frame_req_i),
             clk_i, rst_ni)

endmodule
