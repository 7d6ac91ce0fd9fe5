// Transmit fetch: buffers, payload reads and hand-over to the sender

`include "mg_assert.svh"

module mg_host_fetch
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // transmit rings, index 0 SEQ and 1 EXP
    input  logic             [1:0] desc_valid_i,
    input  mg_desc_t         [1:0] desc_i,
    output logic             [1:0] desc_pop_o,
    output logic             [1:0] ring_hold_o,
    output logic             [1:0] ring_fail_o,
    output mg_ring_idx_t           fail_idx_o,
    // next held frame to fetch again
    input  logic                   cand_valid_i,
    input  mg_buf_id_t             cand_buf_i,
    input  logic                   cand_held_i,
    input  mg_tx_entry_t           cand_entry_i,
    output logic                   cand_busy_o,
    output logic                   cand_taken_o,
    output logic                   cand_refused_o,
    // ownership requests: 0 finish, 1 fetch again, 2 allocate
    output logic             [2:0] xreq_valid_o,
    output mg_buf_xfer_req_t [2:0] xreq_o,
    input  logic             [2:0] xreq_grant_i,
    input  logic             [2:0] xrsp_valid_i,
    input  mg_buf_xfer_rsp_t       xrsp_i,
    // payload reads
    output logic                   cmd_valid_o,
    input  logic                   cmd_ready_i,
    output mg_rd_cmd_t             cmd_o,
    input  logic                   beat_valid_i,
    output logic                   beat_ready_o,
    input  mg_rd_beat_t            beat_i,
    // frame store writes
    output logic                   mem_valid_o,
    input  logic                   mem_ready_i,
    output mg_buf_mem_req_t        mem_o,
    output logic                   mem_last_o,
    input  logic                   mem_written_i,
    // transmit table
    output logic                   tab_valid_o,
    output mg_buf_id_t             tab_buf_o,
    output logic                   tab_exp_o,
    output mg_ring_idx_t           tab_idx_o,
    output mg_tx_entry_t           tab_entry_o,
    // sender
    output logic                   txq_valid_o,
    input  logic                   txq_ready_i,
    output mg_txq_t                txq_o,
    output logic                   refetch_error_o
);

  localparam int unsigned FINISH = 0;
  localparam int unsigned REFETCH = 1;
  localparam int unsigned ALLOC = 2;
  localparam int unsigned SEQ = 0;
  localparam int unsigned EXP = 1;

  // Jobs in the pipeline at once, and new frames not yet handed over
  localparam int unsigned JOBS_MAX = 4;
  localparam int unsigned NEW_MAX = 3;
  localparam int unsigned HANDOVER_DEPTH = 4;
  localparam int unsigned JOBS_W = 3;
  localparam int unsigned BACKOFF = 16;
  localparam int unsigned BACKOFF_W = 5;
  localparam int unsigned WRITE_DEPTH = 8;

  typedef struct packed {
    mg_fetch_job_t job;
    logic [BUF_ADDR_W-1:0] words;
  } mg_read_job_t;

  typedef struct packed {
    mg_fetch_job_t job;
    logic          err;
  } mg_done_job_t;

  typedef struct packed {
    mg_buf_mem_req_t req;
    logic            last;
  } mg_write_t;

  logic     [JOBS_W-1:0]                jobs_q;
  logic                                 unused_job_ready;
  logic                                 unused_read_ready;
  logic                                 unused_handover_ready;
  logic     [       2:0]                unused_job_count;
  logic     [       2:0]                unused_read_count;
  logic     [       3:0]                unused_write_count;
  logic     [       2:0]                unused_finish_count;
  logic     [       2:0]                unused_handover_count;
  logic     [JOBS_W-1:0]                new_q;
  logic     [       1:0][   JOBS_W-1:0] ring_jobs_q;
  logic     [       1:0]                cancel_q;

  // ---------------------------------------------------------------------------
  // Allocation, one slot per ring so that a refused class does not block the other
  // ---------------------------------------------------------------------------

  logic     [       1:0]                slot_valid_q;
  mg_desc_t [       1:0]                slot_q;
  logic     [       1:0][BACKOFF_W-1:0] backoff_q;
  logic                                 alloc_wait_q;
  logic                                 alloc_exp_q;
  logic                                 alloc_exp;
  logic                                 alloc_any;
  logic     [       1:0]                slot_drop;
  logic                                 alloc_ok;
  logic                                 alloc_refused;

  // EXP goes first when both have work
  always_comb begin
    alloc_any = 1'b0;
    alloc_exp = 1'b0;
    if (slot_valid_q[EXP] && backoff_q[EXP] == '0 && !cancel_q[EXP]) begin
      alloc_any = 1'b1;
      alloc_exp = 1'b1;
    end else if (slot_valid_q[SEQ] && backoff_q[SEQ] == '0 && !cancel_q[SEQ]) begin
      alloc_any = 1'b1;
    end
  end

  assign xreq_valid_o[ALLOC] = !alloc_wait_q && alloc_any && jobs_q < JOBS_W'(JOBS_MAX)
      && new_q < JOBS_W'(NEW_MAX);

  always_comb begin
    xreq_o[ALLOC] = '0;
    xreq_o[ALLOC].op = BUF_OP_ALLOC;
    xreq_o[ALLOC].bclass = alloc_exp ? CLASS_EXP : CLASS_SEQ;
    xreq_o[ALLOC].from_owner = OWN_FREE;
    xreq_o[ALLOC].to_owner = OWN_HOST_FILL;
    xreq_o[ALLOC].set_len = 1'b1;
    xreq_o[ALLOC].len = slot_q[alloc_exp].len;
  end

  assign alloc_ok = xrsp_valid_i[ALLOC] && xrsp_i.ok;
  assign alloc_refused = xrsp_valid_i[ALLOC] && !xrsp_i.ok;

  for (genvar r = 0; r < 2; r++) begin : g_slot
    assign slot_drop[r] = cancel_q[r] && slot_valid_q[r] && !(alloc_wait_q && alloc_exp_q == 1'(r));
    assign desc_pop_o[r] = !slot_valid_q[r] && desc_valid_i[r] && !cancel_q[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[r] <= 1'b0;
        slot_q[r]       <= '0;
        backoff_q[r]    <= '0;
      end else begin
        if (desc_pop_o[r]) begin
          slot_valid_q[r] <= 1'b1;
          slot_q[r]       <= desc_i[r];
        end else if (slot_drop[r] || (alloc_ok && alloc_exp_q == 1'(r))) begin
          slot_valid_q[r] <= 1'b0;
        end

        // Wait a little after a refusal, the class is at its quota
        if (alloc_refused && alloc_exp_q == 1'(r)) begin
          backoff_q[r] <= BACKOFF_W'(BACKOFF - 1);
        end else if (backoff_q[r] != '0) begin
          backoff_q[r] <= backoff_q[r] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_wait_q <= 1'b0;
      alloc_exp_q  <= 1'b0;
    end else if (xreq_grant_i[ALLOC]) begin
      alloc_wait_q <= 1'b1;
      alloc_exp_q  <= alloc_exp;
    end else if (xrsp_valid_i[ALLOC]) begin
      alloc_wait_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch again: take the held frame out of the sender's hands
  // ---------------------------------------------------------------------------

  logic         refetch_wait_q;
  mg_buf_id_t   refetch_buf_q;
  mg_owner_e    refetch_owner_q;
  mg_tx_entry_t refetch_entry_q;
  logic         refetch_ok;

  assign xreq_valid_o[REFETCH] = !refetch_wait_q && cand_valid_i && jobs_q < JOBS_W'(JOBS_MAX);

  always_comb begin
    xreq_o[REFETCH] = '0;
    xreq_o[REFETCH].op = BUF_OP_TRANSFER;
    xreq_o[REFETCH].bclass = CLASS_SEQ;
    xreq_o[REFETCH].buf_id = cand_buf_i;
    xreq_o[REFETCH].from_owner = cand_held_i ? OWN_HELD : OWN_SEQ_QUEUE;
    xreq_o[REFETCH].to_owner = OWN_REFETCH;
  end

  assign refetch_ok = xrsp_valid_i[REFETCH] && xrsp_i.ok;
  assign cand_busy_o = refetch_wait_q;
  assign cand_taken_o = refetch_ok;
  assign cand_refused_o = xrsp_valid_i[REFETCH] && !xrsp_i.ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_wait_q  <= 1'b0;
      refetch_buf_q   <= '0;
      refetch_owner_q <= OWN_FREE;
      refetch_entry_q <= '0;
    end else if (xreq_grant_i[REFETCH]) begin
      refetch_wait_q  <= 1'b1;
      refetch_buf_q   <= cand_buf_i;
      refetch_owner_q <= cand_held_i ? OWN_HELD : OWN_SEQ_QUEUE;
      refetch_entry_q <= cand_entry_i;
    end else if (xrsp_valid_i[REFETCH]) begin
      refetch_wait_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs waiting for their reads
  // ---------------------------------------------------------------------------

  mg_fetch_job_t new_job;
  logic          job_push;
  logic          job_valid;
  logic          job_pop;
  mg_fetch_job_t job_head;

  always_comb begin
    new_job = '0;
    if (refetch_ok) begin
      new_job.refetch = 1'b1;
      new_job.addr = refetch_entry_q.addr;
      new_job.len = refetch_entry_q.len;
      new_job.buf_id = refetch_buf_q;
      new_job.owner = refetch_owner_q;
    end else begin
      new_job.exp = alloc_exp_q;
      new_job.idx = slot_q[alloc_exp_q].idx;
      new_job.addr = slot_q[alloc_exp_q].addr;
      new_job.len = slot_q[alloc_exp_q].len;
      new_job.buf_id = xrsp_i.buf_id;
      new_job.owner = OWN_HOST_FILL;
    end
  end

  assign job_push = refetch_ok || alloc_ok;

  mg_fifo #(
      .DEPTH(JOBS_MAX),
      .WIDTH($bits(mg_fetch_job_t))
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_push),
      .push_ready_o(unused_job_ready),
      .push_data_i (new_job),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job_head),
      .count_o     (unused_job_count)
  );

  // ---------------------------------------------------------------------------
  // Read requests, split at 4 KiB
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_SPLIT,
    GEN_FIRST,
    GEN_SECOND
  } mg_gen_state_e;

  mg_gen_state_e                  gen_state_q;
  mg_fetch_job_t                  gen_job_q;
  logic          [BUF_ADDR_W-1:0] gen_words_q;
  logic          [ PAGE_WORD_W:0] gen_room_q;
  logic          [BUF_ADDR_W-1:0] gen_first_q;
  logic          [BUF_ADDR_W-1:0] gen_second_q;
  mg_waddr_t                      gen_next_page_q;
  logic                           read_push;
  mg_read_job_t                   read_job;

  assign job_pop   = gen_state_q == GEN_IDLE && job_valid;
  assign read_push = gen_state_q == GEN_SPLIT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_state_q     <= GEN_IDLE;
      gen_job_q       <= '0;
      gen_words_q     <= '0;
      gen_room_q      <= '0;
      gen_first_q     <= '0;
      gen_second_q    <= '0;
      gen_next_page_q <= '0;
    end else begin
      unique case (gen_state_q)
        GEN_IDLE: begin
          if (job_pop) begin
            gen_job_q   <= job_head;
            gen_words_q <= frame_words(job_head.len);
            gen_room_q  <= page_room(job_head.addr[PAGE_WORD_W-1:0]);
            gen_state_q <= GEN_SPLIT;
          end
        end
        GEN_SPLIT: begin
          if ((PAGE_WORD_W + 1)'(gen_words_q) <= gen_room_q) begin
            gen_first_q  <= gen_words_q;
            gen_second_q <= '0;
          end else begin
            gen_first_q  <= BUF_ADDR_W'(gen_room_q);
            gen_second_q <= gen_words_q - BUF_ADDR_W'(gen_room_q);
          end
          gen_next_page_q <= {gen_job_q.addr[WADDR_W-1:PAGE_WORD_W] + 1'b1, PAGE_WORD_W'(0)};
          gen_state_q <= (gen_words_q == '0) ? GEN_IDLE : GEN_FIRST;
        end
        GEN_FIRST: begin
          if (cmd_ready_i) begin
            gen_state_q <= (gen_second_q == '0) ? GEN_IDLE : GEN_SECOND;
          end
        end
        GEN_SECOND: begin
          if (cmd_ready_i) begin
            gen_state_q <= GEN_IDLE;
          end
        end
        default: gen_state_q <= GEN_IDLE;
      endcase
    end
  end

  assign cmd_valid_o = gen_state_q == GEN_FIRST || gen_state_q == GEN_SECOND;
  assign cmd_o.addr = (gen_state_q == GEN_SECOND) ? gen_next_page_q : gen_job_q.addr;
  assign cmd_o.len = (gen_state_q == GEN_SECOND) ? gen_second_q - 1'b1 : gen_first_q - 1'b1;

  assign read_job.job = gen_job_q;
  assign read_job.words = gen_words_q;

  // ---------------------------------------------------------------------------
  // Read data into the frame store: word 0 cleared, then words 1 on
  // ---------------------------------------------------------------------------

  logic                          read_valid;
  logic                          read_pop;
  mg_read_job_t                  read_head;
  logic                          done_push_ready;
  logic                          done_push;
  mg_done_job_t                  done_job;
  logic                          write_push_ready;
  logic                          write_push;
  mg_write_t                     write_entry;
  logic         [BUF_ADDR_W-1:0] beat_count_q;
  logic                          beat_err_q;
  logic                          beat_take;
  logic                          beat_last;
  logic                          empty_job;
  logic                          zero_done_q;
  logic                          zero_push;
  logic         [AXI_STRB_W-1:0] keep_strb;
  logic         [AXI_DATA_W-1:0] byte_keep;

  mg_fifo #(
      .DEPTH(JOBS_MAX),
      .WIDTH($bits(mg_read_job_t))
  ) u_reads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_push),
      .push_ready_o(unused_read_ready),
      .push_data_i (read_job),
      .pop_valid_o (read_valid),
      .pop_ready_i (read_pop),
      .pop_data_o  (read_head),
      .count_o     (unused_read_count)
  );

  // Word 0 is written as zero first. The sender never reads it, but the scrub does,
  // and a double error left there would be fetched again without end.
  assign empty_job = read_valid && read_head.words == '0;
  assign zero_push = read_valid && !zero_done_q && write_push_ready && done_push_ready;
  assign beat_ready_o = read_valid && zero_done_q && write_push_ready && done_push_ready;
  assign beat_take = beat_valid_i && beat_ready_o;
  assign beat_last = beat_count_q == read_head.words - 1'b1;

  // Bytes past the frame length are stored as zero
  assign keep_strb = beat_last ? last_strb(read_head.job.len[2:0]) : '1;

  for (genvar b = 0; b < AXI_STRB_W; b++) begin : g_keep
    assign byte_keep[8*b+:8] = {8{keep_strb[b]}};
  end

  always_comb begin
    write_entry.req.buf_id = read_head.job.buf_id;
    write_entry.req.write  = 1'b1;
    if (zero_push) begin
      write_entry.req.addr = '0;
      write_entry.req.wdata = '0;
      write_entry.last = empty_job;
    end else begin
      write_entry.req.addr = beat_count_q + 1'b1;
      write_entry.req.wdata = beat_i.data & byte_keep;
      write_entry.last = beat_last;
    end
  end

  assign write_push = zero_push || beat_take;
  assign done_push = write_push && write_entry.last;
  assign read_pop = done_push;
  assign done_job.job = read_head.job;
  assign done_job.err = !zero_push && (beat_err_q || beat_i.err);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_done_q  <= 1'b0;
      beat_count_q <= '0;
      beat_err_q   <= 1'b0;
    end else begin
      if (zero_push && !empty_job) begin
        zero_done_q <= 1'b1;
      end else if (beat_take && beat_last) begin
        zero_done_q <= 1'b0;
      end
      if (beat_take) begin
        beat_count_q <= beat_last ? '0 : beat_count_q + 1'b1;
        beat_err_q   <= beat_last ? 1'b0 : beat_err_q || beat_i.err;
      end
    end
  end

  // Writes to the frame store, with the end of each job marked
  logic                   write_valid;
  logic                   write_pop;
  mg_write_t              write_head;
  logic      [JOBS_W-1:0] written_q;

  mg_fifo #(
      .DEPTH(WRITE_DEPTH),
      .WIDTH($bits(mg_write_t))
  ) u_writes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(write_push),
      .push_ready_o(write_push_ready),
      .push_data_i (write_entry),
      .pop_valid_o (write_valid),
      .pop_ready_i (write_pop),
      .pop_data_o  (write_head),
      .count_o     (unused_write_count)
  );

  // A job is written once the frame store has taken its last word
  assign mem_valid_o = write_valid;
  assign mem_o = write_head.req;
  assign mem_last_o = write_head.last;
  assign write_pop = write_valid && mem_ready_i;

  // ---------------------------------------------------------------------------
  // Finish: hand the buffer on once its words are written
  // ---------------------------------------------------------------------------

  logic         finish_valid;
  logic         finish_pop;
  mg_done_job_t finish_head;
  logic         finish_wait_q;
  logic         finish_free;
  logic         finish_fail;
  logic         finish_done;
  logic         handover_push;

  mg_fifo #(
      .DEPTH(JOBS_MAX),
      .WIDTH($bits(mg_done_job_t))
  ) u_finish (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_push),
      .push_ready_o(done_push_ready),
      .push_data_i (done_job),
      .pop_valid_o (finish_valid),
      .pop_ready_i (finish_pop),
      .pop_data_o  (finish_head),
      .count_o     (unused_finish_count)
  );

  assign finish_free = !finish_head.job.refetch && (finish_head.err || cancel_q[finish_head.job.exp]);
  assign xreq_valid_o[FINISH] = finish_valid && !finish_wait_q && written_q != '0;

  always_comb begin
    xreq_o[FINISH] = '0;
    xreq_o[FINISH].op = BUF_OP_TRANSFER;
    xreq_o[FINISH].bclass = finish_head.job.exp ? CLASS_EXP : CLASS_SEQ;
    xreq_o[FINISH].buf_id = finish_head.job.buf_id;
    if (finish_head.job.refetch) begin
      xreq_o[FINISH].from_owner = OWN_REFETCH;
      xreq_o[FINISH].to_owner   = finish_head.job.owner;
    end else begin
      xreq_o[FINISH].from_owner = OWN_HOST_FILL;
      if (finish_free) begin
        xreq_o[FINISH].to_owner = OWN_FREE;
      end else begin
        xreq_o[FINISH].to_owner = finish_head.job.exp ? OWN_EXP_QUEUE : OWN_SEQ_QUEUE;
      end
    end
  end

  // A refused transfer is asked again; the frame store should never refuse these
  assign finish_done = xrsp_valid_i[FINISH] && xrsp_i.ok;
  assign finish_pop = finish_done;
  assign finish_fail = finish_done && finish_free && finish_head.err
      && !cancel_q[finish_head.job.exp];
  assign handover_push = finish_done && !finish_head.job.refetch && !finish_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_wait_q <= 1'b0;
    end else if (xreq_grant_i[FINISH]) begin
      finish_wait_q <= 1'b1;
    end else if (xrsp_valid_i[FINISH]) begin
      finish_wait_q <= 1'b0;
    end
  end

  // A read error stops the ring there; later frames of that ring already fetched are freed
  always_comb begin
    ring_fail_o = '0;
    ring_fail_o[finish_head.job.exp] = finish_fail;
  end

  assign fail_idx_o = finish_head.job.idx;
  assign ring_hold_o = cancel_q;
  assign refetch_error_o = finish_done && finish_head.job.refetch && finish_head.err;

  // Table entry for completion and fetching again
  assign tab_valid_o = handover_push;
  assign tab_buf_o = finish_head.job.buf_id;
  assign tab_exp_o = finish_head.job.exp;
  assign tab_idx_o = finish_head.job.idx;
  assign tab_entry_o.addr = finish_head.job.addr;
  assign tab_entry_o.len = finish_head.job.len;

  // Hand-over to the sender
  mg_txq_t handover;
  logic    txq_take;

  assign handover.buf_id = finish_head.job.buf_id;
  assign handover.ftype = finish_head.job.exp ? FRAME_EXP : FRAME_SEQ;
  assign handover.len = finish_head.job.len;

  mg_fifo #(
      .DEPTH(HANDOVER_DEPTH),
      .WIDTH($bits(mg_txq_t))
  ) u_handover (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(handover_push),
      .push_ready_o(unused_handover_ready),
      .push_data_i (handover),
      .pop_valid_o (txq_valid_o),
      .pop_ready_i (txq_ready_i),
      .pop_data_o  (txq_o),
      .count_o     (unused_handover_count)
  );

  assign txq_take = txq_valid_o && txq_ready_i;

  // ---------------------------------------------------------------------------
  // Job accounting
  // ---------------------------------------------------------------------------

  logic job_grant;
  logic job_release;
  logic new_release;

  assign job_grant   = xreq_grant_i[ALLOC] || xreq_grant_i[REFETCH];
  assign job_release = alloc_refused || cand_refused_o || finish_done;
  assign new_release = alloc_refused || (finish_done && finish_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q      <= '0;
      new_q       <= '0;
      written_q   <= '0;
      ring_jobs_q <= '0;
      cancel_q    <= '0;
    end else begin
      jobs_q <= jobs_q + JOBS_W'(job_grant) - JOBS_W'(job_release);
      new_q <= new_q + JOBS_W'(xreq_grant_i[ALLOC]) - JOBS_W'(new_release) - JOBS_W'(txq_take);
      written_q <= written_q + JOBS_W'(mem_written_i) - JOBS_W'(finish_done);

      for (int unsigned r = 0; r < 2; r++) begin
        ring_jobs_q[r] <= ring_jobs_q[r]
            + JOBS_W'(xreq_grant_i[ALLOC] && alloc_exp == r[0])
            - JOBS_W'(alloc_refused && alloc_exp_q == r[0])
            - JOBS_W'(finish_done && !finish_head.job.refetch && finish_head.job.exp == r[0]);

        // Cancelling ends when no job of the ring is left
        if (finish_fail && finish_head.job.exp == r[0]) begin
          cancel_q[r] <= 1'b1;
        end else if (ring_jobs_q[r] == '0 && !slot_valid_q[r]) begin
          cancel_q[r] <= 1'b0;
        end
      end
    end
  end

  logic unused_fetch;
  assign unused_fetch = ^{xrsp_i.len, beat_i.last};

  // Checks
  `MG_ASSERT_NEVER(job_overflow, job_push && jobs_q > JOBS_W'(JOBS_MAX), clk_i, rst_ni)
  `MG_ASSERT_NEVER(finish_refused, xrsp_valid_i[FINISH] && !xrsp_i.ok, clk_i, rst_ni)
  `MG_ASSERT_NEVER(beat_without_job, beat_valid_i && !read_valid, clk_i, rst_ni)
  `MG_ASSERT_NEVER(handover_overflow, handover_push && !txq_take && new_q > JOBS_W'(NEW_MAX),
                   clk_i, rst_ni)
  `MG_ASSERT(words_in_buffer, !read_valid || read_head.job.len <= LEN_W'(PAYLOAD_BYTES_MAX), clk_i,
             rst_ni)
  `MG_ASSERT(cmd_stable, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o), clk_i,
             rst_ni)

endmodule
