// Receive delivery into host memory

`include "mg_assert.svh"

module mg_host_rx
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    // frames from the receiver
    input  logic             rxq_valid_i,
    output logic             rxq_ready_o,
    input  mg_rx_deliver_t   rxq_i,
    output logic             rx_delivered_valid_o,
    output mg_rx_delivered_t rx_delivered_o,
    output logic             waiting_o,
    // receive ring
    input  logic             desc_valid_i,
    input  mg_desc_t         desc_i,
    output logic             desc_pop_o,
    input  mg_waddr_t        base_i,
    output logic             rewind_o,
    output mg_ring_idx_t     rewind_idx_o,
    output logic             write_error_o,
    output logic             done_o,
    output mg_ring_idx_t     done_idx_o,
    // frame store reads
    output logic             mem_valid_o,
    input  logic             mem_ready_i,
    output mg_buf_mem_req_t  mem_o,
    input  logic             mem_rsp_valid_i,
    input  mg_buf_mem_rsp_t  mem_rsp_i,
    // writes: payload bursts with their data, then the descriptor
    output logic             data_cmd_valid_o,
    input  logic             data_cmd_ready_i,
    output mg_wr_cmd_t       data_cmd_o,
    output logic             stream_valid_o,
    input  logic             stream_ready_i,
    output mg_wr_beat_t      stream_o,
    input  logic             data_b_valid_i,
    output logic             desc_cmd_valid_o,
    input  logic             desc_cmd_ready_i,
    output mg_wr_cmd_t       desc_cmd_o,
    input  logic             desc_b_valid_i,
    input  logic             b_err_i
);

  localparam int unsigned DATA_DEPTH = 8;
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned JOBS_AHEAD = 2;
  localparam int unsigned B_DEPTH = 8;

  typedef struct packed {
    mg_buf_id_t     buf_id;
    mg_frame_type_e ftype;
    mg_seq_t        seq;
    mg_session_t    session;
    mg_len_t        len;
    mg_ring_idx_t   idx;
    logic [1:0]     bursts;
    logic           bad;
  } mg_rx_job_t;

  // ---------------------------------------------------------------------------
  // Reader: one frame at a time from the frame store, its bursts requested ahead
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_SPLIT,
    READ_FIRST,
    READ_SECOND,
    READ_DRAIN
  } mg_read_state_e;

  mg_read_state_e                    read_state_q;
  mg_rx_deliver_t                    frame_q;
  mg_ring_idx_t                      frame_idx_q;
  mg_waddr_t                         frame_addr_q;
  logic           [  BUF_ADDR_W-1:0] words_q;
  logic           [   PAGE_WORD_W:0] room_q;
  logic           [  BUF_ADDR_W-1:0] first_q;
  logic           [  BUF_ADDR_W-1:0] second_q;
  mg_waddr_t                         next_page_q;
  logic           [    BUF_ADDR_W:0] issue_q;
  logic           [    BUF_ADDR_W:0] answer_q;
  logic           [DATA_COUNT_W-1:0] flight_q;
  mg_session_t                       session_q;
  logic                              bad_q;
  logic                              start;
  logic                              comp_push_ready;
  logic           [             1:0] comp_count;
  logic                              reads_done;
  logic                              reader_end;
  logic                              data_push;
  logic                              data_push_ready;
  logic           [DATA_COUNT_W-1:0] data_count;
  logic                              issue;
  logic                              ring_fail;
  mg_frame_hdr_t                     rsp_header;
  mg_rx_job_t                        job;

  assign start = read_state_q == READ_IDLE && rxq_valid_i && desc_valid_i
      && comp_count < 2'(JOBS_AHEAD) && !ring_fail;
  assign rxq_ready_o = start;
  assign desc_pop_o = start;
  assign waiting_o = read_state_q == READ_IDLE && rxq_valid_i && !desc_valid_i;

  // Word 0 is the stored header, words 1 on go to host memory
  assign issue = read_state_q != READ_IDLE && issue_q <= (BUF_ADDR_W + 1)'(words_q)
      && DATA_COUNT_W'(flight_q + data_count) < DATA_COUNT_W'(DATA_DEPTH);
  assign mem_valid_o = issue;
  assign mem_o.buf_id = frame_q.buf_id;
  assign mem_o.addr = BUF_ADDR_W'(issue_q);
  assign mem_o.write = 1'b0;
  assign mem_o.wdata = '0;

  assign reads_done = answer_q > (BUF_ADDR_W + 1)'(words_q);
  assign reader_end = read_state_q == READ_DRAIN && reads_done;
  assign data_push = mem_rsp_valid_i && answer_q != '0;
  assign rsp_header = mem_rsp_i.rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= READ_IDLE;
      frame_q      <= '0;
      frame_idx_q  <= '0;
      frame_addr_q <= '0;
      words_q      <= '0;
      room_q       <= '0;
      first_q      <= '0;
      second_q     <= '0;
      next_page_q  <= '0;
      issue_q      <= '0;
      answer_q     <= '0;
      flight_q     <= '0;
      session_q    <= '0;
      bad_q        <= 1'b0;
    end else begin
      unique case (read_state_q)
        READ_IDLE: begin
          if (start) begin
            read_state_q <= READ_SPLIT;
            frame_q      <= rxq_i;
            frame_idx_q  <= desc_i.idx;
            frame_addr_q <= desc_i.addr;
            words_q      <= frame_words(rxq_i.len);
            room_q       <= page_room(desc_i.addr[PAGE_WORD_W-1:0]);
            issue_q      <= '0;
            answer_q     <= '0;
            bad_q        <= 1'b0;
          end
        end
        READ_SPLIT: begin
          if ((PAGE_WORD_W + 1)'(words_q) <= room_q) begin
            first_q  <= words_q;
            second_q <= '0;
          end else begin
            first_q  <= BUF_ADDR_W'(room_q);
            second_q <= words_q - BUF_ADDR_W'(room_q);
          end
          next_page_q  <= {frame_addr_q[WADDR_W-1:PAGE_WORD_W] + 1'b1, PAGE_WORD_W'(0)};
          read_state_q <= (words_q == '0) ? READ_DRAIN : READ_FIRST;
        end
        READ_FIRST: begin
          if (data_cmd_ready_i) begin
            read_state_q <= (second_q == '0) ? READ_DRAIN : READ_SECOND;
          end
        end
        READ_SECOND: begin
          if (data_cmd_ready_i) begin
            read_state_q <= READ_DRAIN;
          end
        end
        READ_DRAIN: begin
          if (reads_done) begin
            read_state_q <= READ_IDLE;
          end
        end
        default: read_state_q <= READ_IDLE;
      endcase

      if (issue && mem_ready_i) begin
        issue_q <= issue_q + 1'b1;
      end

      flight_q <= flight_q + DATA_COUNT_W'(issue && mem_ready_i) - DATA_COUNT_W'(mem_rsp_valid_i);

      // Responses come in order, four clocks after each read
      if (mem_rsp_valid_i) begin
        answer_q <= answer_q + 1'b1;
        if (answer_q == '0) begin
          session_q <= rsp_header.session;
        end
        if (mem_rsp_i.ded) begin
          bad_q <= 1'b1;
        end
      end
    end
  end

  assign data_cmd_valid_o = read_state_q == READ_FIRST || read_state_q == READ_SECOND;
  assign data_cmd_o.id = WID_RX_DATA;
  assign data_cmd_o.addr = (read_state_q == READ_SECOND) ? next_page_q : frame_addr_q;
  assign data_cmd_o.len = (read_state_q == READ_SECOND) ? second_q - 1'b1 : first_q - 1'b1;
  assign data_cmd_o.stream = 1'b1;
  assign data_cmd_o.data = '0;
  assign data_cmd_o.strb = '0;

  // Payload words on their way to the write engine
  mg_wr_beat_t data_entry;

  assign data_entry.data = mem_rsp_i.rdata;
  assign data_entry.strb = (BUF_ADDR_W'(answer_q) == words_q) ? last_strb(frame_q.len[2:0]) : '1;

  mg_fifo #(
      .DEPTH(DATA_DEPTH),
      .WIDTH($bits(mg_wr_beat_t))
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(data_push),
      .push_ready_o(data_push_ready),
      .push_data_i (data_entry),
      .pop_valid_o (stream_valid_o),
      .pop_ready_i (stream_ready_i),
      .pop_data_o  (stream_o),
      .count_o     (data_count)
  );

  // Frame read: it completes in order once its writes are answered
  always_comb begin
    job.buf_id = frame_q.buf_id;
    job.ftype = frame_q.ftype;
    job.seq = frame_q.seq;
    job.session = session_q;
    job.len = frame_q.len;
    job.idx = frame_idx_q;
    job.bursts = (words_q == '0) ? 2'd0 : ((second_q == '0) ? 2'd1 : 2'd2);
    job.bad = bad_q;
  end

  logic       comp_valid;
  logic       comp_pop;
  mg_rx_job_t comp_head;

  mg_fifo #(
      .DEPTH(JOBS_AHEAD),
      .WIDTH($bits(mg_rx_job_t))
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(reader_end),
      .push_ready_o(comp_push_ready),
      .push_data_i (job),
      .pop_valid_o (comp_valid),
      .pop_ready_i (comp_pop),
      .pop_data_o  (comp_head),
      .count_o     (comp_count)
  );

  // ---------------------------------------------------------------------------
  // Completion: data answered, then descriptor, then tail and the receiver
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    COMP_IDLE,
    COMP_DATA,
    COMP_SUM,
    COMP_CMD,
    COMP_DESC
  } mg_comp_state_e;

  mg_comp_state_e        comp_state_q;
  logic           [ 1:0] b_seen_q;
  logic                  b_err_q;
  logic                  failed_q;
  logic           [28:0] sum_low_q;
  logic                  b_valid;
  logic                  b_pop;
  logic                  b_head_err;
  logic                  unused_b_ready;
  logic           [ 3:0] unused_b_count;
  logic                  data_answered;
  logic                  comp_fail;
  logic                  comp_skip;
  logic                  comp_ok;
  logic                  desc_fail;

  mg_fifo #(
      .DEPTH(B_DEPTH),
      .WIDTH(1)
  ) u_data_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(data_b_valid_i),
      .push_ready_o(unused_b_ready),
      .push_data_i (b_err_i),
      .pop_valid_o (b_valid),
      .pop_ready_i (b_pop),
      .pop_data_o  (b_head_err),
      .count_o     (unused_b_count)
  );

  assign b_pop = comp_state_q == COMP_DATA && b_seen_q != comp_head.bursts && b_valid;
  assign data_answered = comp_state_q == COMP_DATA && b_seen_q == comp_head.bursts;

  // A failed write stops the ring there; frames behind it are not completed
  assign comp_fail = data_answered && b_err_q && !failed_q;
  assign comp_skip = data_answered && (comp_head.bad || b_err_q || failed_q);
  assign desc_fail = comp_state_q == COMP_DESC && desc_b_valid_i && b_err_i && !failed_q;
  assign comp_ok = comp_state_q == COMP_DESC && desc_b_valid_i && !b_err_i && !failed_q;
  assign comp_pop = comp_skip || (comp_state_q == COMP_DESC && desc_b_valid_i);
  assign ring_fail = comp_fail || desc_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_state_q <= COMP_IDLE;
      b_seen_q     <= '0;
      b_err_q      <= 1'b0;
      failed_q     <= 1'b0;
      sum_low_q    <= '0;
      desc_cmd_o   <= '0;
    end else begin
      unique case (comp_state_q)
        COMP_IDLE: begin
          if (comp_valid) begin
            comp_state_q <= COMP_DATA;
            b_seen_q     <= '0;
            b_err_q      <= 1'b0;
          end
        end
        COMP_DATA: begin
          if (b_pop) begin
            b_seen_q <= b_seen_q + 1'b1;
            b_err_q  <= b_err_q || b_head_err;
          end
          if (data_answered) begin
            comp_state_q <= comp_skip ? COMP_IDLE : COMP_SUM;
            sum_low_q    <= {1'b0, base_i[28:1]} + 29'(comp_head.idx);
          end
        end
        COMP_SUM: begin
          desc_cmd_o.id <= WID_RX_DESC;
          desc_cmd_o.addr <= {
            base_i[WADDR_W-1:29] + 16'(sum_low_q[28]), sum_low_q[27:0], 1'(DESC_CTRL_WORD)
          };
          desc_cmd_o.len <= '0;
          desc_cmd_o.stream <= 1'b0;
          desc_cmd_o.data <= {
            32'd0,
            desc_ctrl(
                comp_head.len, comp_head.seq, comp_head.session, comp_head.ftype == FRAME_EXP, 2'b00
            )
          };
          desc_cmd_o.strb <= 8'h0F;
          comp_state_q <= COMP_CMD;
        end
        COMP_CMD: begin
          if (desc_cmd_ready_i) begin
            comp_state_q <= COMP_DESC;
          end
        end
        COMP_DESC: begin
          if (desc_b_valid_i) begin
            comp_state_q <= COMP_IDLE;
          end
        end
        default: comp_state_q <= COMP_IDLE;
      endcase

      // Frames already on their way behind a failure are refused as well
      if (comp_fail || desc_fail) begin
        failed_q <= 1'b1;
      end else if (!comp_valid && read_state_q == READ_IDLE && comp_state_q == COMP_IDLE) begin
        failed_q <= 1'b0;
      end
    end
  end

  assign desc_cmd_valid_o = comp_state_q == COMP_CMD;

  // Ring updates: a bad frame gives its descriptor back, a failed write stops the ring
  assign write_error_o = comp_fail || desc_fail;
  assign rewind_o = comp_fail || desc_fail || (reader_end && bad_q);
  assign rewind_idx_o = (comp_fail || desc_fail) ? comp_head.idx : frame_idx_q;
  assign done_o = comp_ok;
  assign done_idx_o = comp_head.idx;

  // Every frame taken is answered once, in order, in the clock its tail has moved
  logic             reply_q;
  mg_rx_delivered_t reply_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_q              <= 1'b0;
      reply_data_q         <= '0;
      rx_delivered_valid_o <= 1'b0;
      rx_delivered_o       <= '0;
    end else begin
      reply_q              <= comp_pop;
      reply_data_q.buf_id  <= comp_head.buf_id;
      reply_data_q.ok      <= comp_ok;
      rx_delivered_valid_o <= reply_q;
      rx_delivered_o       <= reply_data_q;
    end
  end

  logic unused_rx;
  assign unused_rx = ^{mem_rsp_i.sec, desc_i.len, desc_i.own, desc_i.err, base_i[0],
                       rsp_header.reserved_hi, rsp_header.link_addr, rsp_header.reserved_len,
                       rsp_header.len, rsp_header.seq, rsp_header.reserved_lo, rsp_header.ftype};

  // Checks
  `MG_ASSERT_NEVER(data_overflow, data_push && !data_push_ready, clk_i, rst_ni)
  `MG_ASSERT_NEVER(job_overflow, reader_end && !comp_push_ready, clk_i, rst_ni)
  `MG_ASSERT_NEVER(answer_without_read, mem_rsp_valid_i && flight_q == '0, clk_i, rst_ni)
  `MG_ASSERT(length_legal, !rxq_valid_i || rxq_i.len <= LEN_W'(PAYLOAD_BYTES_MAX), clk_i, rst_ni)
  `MG_ASSERT(rxq_stable, rxq_valid_i && !rxq_ready_o |=> rxq_valid_i, clk_i, rst_ni)

endmodule
