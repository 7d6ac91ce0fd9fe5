// Transmit table, completions and frames to fetch again

`include "mg_assert.svh"

module mg_host_track
  import mg_pkg::*;
  import mg_host_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    // frames handed over
    input  logic               tab_valid_i,
    input  mg_buf_id_t         tab_buf_i,
    input  logic               tab_exp_i,
    input  mg_ring_idx_t       tab_idx_i,
    input  mg_tx_entry_t       tab_entry_i,
    // completions from the sender
    input  logic               tx_done_valid_i,
    output logic               tx_done_ready_o,
    input  mg_tx_done_t        tx_done_i,
    // descriptor write-back
    input  mg_waddr_t    [1:0] base_i,
    output logic               cmd_valid_o,
    input  logic               cmd_ready_i,
    output mg_wr_cmd_t         cmd_o,
    input  logic         [1:0] b_valid_i,
    input  logic               b_err_i,
    output logic         [1:0] done_o,
    output mg_ring_idx_t [1:0] done_idx_o,
    output logic         [1:0] write_error_o,
    // double errors and the frame to fetch again
    input  logic               ded_valid_i,
    input  mg_buf_ded_t        ded_i,
    output logic               cand_valid_o,
    output mg_buf_id_t         cand_buf_o,
    output logic               cand_held_o,
    output mg_tx_entry_t       cand_entry_o,
    input  logic               cand_busy_i,
    input  logic               cand_taken_i,
    input  logic               cand_refused_i
);

  localparam int unsigned ENTRY_W = $bits(mg_tx_entry_t);
  localparam int unsigned TAB_W = $clog2(NUM_BUFS);
  localparam int unsigned WAIT_DEPTH = 8;
  localparam int unsigned RETRY = 16;
  localparam int unsigned RETRY_W = 5;

  // ---------------------------------------------------------------------------
  // Table: ring and index in flops, address and length in a RAM
  // ---------------------------------------------------------------------------

  logic         [NUM_BUFS-1:0] valid_q;
  logic         [NUM_BUFS-1:0] exp_q;
  mg_ring_idx_t [NUM_BUFS-1:0] idx_q;
  logic         [NUM_BUFS-1:0] pending_q;
  logic         [NUM_BUFS-1:0] held_q;
  logic                        ram_rd_en;

  // Buffer numbers past the last buffer read as clear
  function automatic logic flag(logic [NUM_BUFS-1:0] bits, mg_buf_id_t buf_id);
    logic found;
    found = 1'b0;
    for (int unsigned b = 0; b < NUM_BUFS; b++) begin
      if (buf_id == BUF_ID_W'(b)) begin
        found = bits[b];
      end
    end
    return found;
  endfunction

  function automatic mg_ring_idx_t index_of(mg_ring_idx_t [NUM_BUFS-1:0] indexes,
                                            mg_buf_id_t buf_id);
    mg_ring_idx_t found;
    found = '0;
    for (int unsigned b = 0; b < NUM_BUFS; b++) begin
      if (buf_id == BUF_ID_W'(b)) begin
        found = indexes[b];
      end
    end
    return found;
  endfunction
  mg_buf_id_t                 ram_rd_addr;
  logic         [ENTRY_W-1:0] ram_rd_data;
  mg_tx_entry_t               ram_entry;

  mg_ram_1r1w #(
      .DEPTH(NUM_BUFS),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr[TAB_W-1:0]),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (tab_valid_i),
      .wr_addr_i(tab_buf_i[TAB_W-1:0]),
      .wr_data_i(tab_entry_i)
  );

  // ---------------------------------------------------------------------------
  // Completions: look up, compute the descriptor address, write back
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic          exp;
    mg_ring_idx_t  idx;
    mg_tx_status_e status;
    mg_len_t       len;
  } mg_wb_t;

  logic                done_hold_q;
  mg_tx_done_t         done_q;
  logic                look_q;
  logic                look_exp_q;
  mg_ring_idx_t        look_idx_q;
  mg_tx_status_e       look_status_q;
  logic                look_start;
  logic                wb_valid;
  logic                wb_pop;
  mg_wb_t              wb_head;
  mg_wb_t              wb_entry;
  logic          [1:0] wb_count;
  logic                unused_wb_ready;

  assign tx_done_ready_o = !done_hold_q;

  // The queue behind the RAM has room for every lookup in flight
  assign look_start = done_hold_q && !(tab_valid_i && tab_buf_i == done_q.buf_id)
      && 2'(wb_count + 2'(look_q)) < 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_hold_q   <= 1'b0;
      done_q        <= '0;
      look_q        <= 1'b0;
      look_exp_q    <= 1'b0;
      look_idx_q    <= '0;
      look_status_q <= TXD_ACKED;
    end else begin
      if (tx_done_valid_i && tx_done_ready_o) begin
        done_hold_q <= 1'b1;
        done_q      <= tx_done_i;
      end else if (look_start) begin
        done_hold_q <= 1'b0;
      end

      look_q <= look_start;
      if (look_start) begin
        look_exp_q    <= flag(exp_q, done_q.buf_id);
        look_idx_q    <= index_of(idx_q, done_q.buf_id);
        look_status_q <= done_q.status;
      end
    end
  end

  assign wb_entry.exp = look_exp_q;
  assign wb_entry.idx = look_idx_q;
  assign wb_entry.status = look_status_q;
  assign ram_entry = ram_rd_data;
  assign wb_entry.len = ram_entry.len;

  mg_fifo #(
      .DEPTH(2),
      .WIDTH($bits(mg_wb_t))
  ) u_wb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(look_q),
      .push_ready_o(unused_wb_ready),
      .push_data_i (wb_entry),
      .pop_valid_o (wb_valid),
      .pop_ready_i (wb_pop),
      .pop_data_o  (wb_head),
      .count_o     (wb_count)
  );

  // Descriptor address in two steps, base + 16 idx + 8
  logic                sum_q;
  mg_wb_t              sum_wb_q;
  logic         [28:0] sum_low_q;
  logic                cmd_q;
  logic                cmd_exp_q;
  mg_ring_idx_t        cmd_idx_q;
  logic         [ 1:0] wait_room;
  logic                sum_load;
  logic                cmd_load;
  logic                cmd_take;

  assign cmd_take = cmd_valid_o && cmd_ready_i;
  assign cmd_load = sum_q && (!cmd_q || cmd_take);
  assign sum_load = wb_valid && (!sum_q || cmd_load);
  assign wb_pop   = sum_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q     <= 1'b0;
      sum_wb_q  <= '0;
      sum_low_q <= '0;
      cmd_q     <= 1'b0;
      cmd_exp_q <= 1'b0;
      cmd_idx_q <= '0;
      cmd_o     <= '0;
    end else begin
      if (sum_load) begin
        sum_q     <= 1'b1;
        sum_wb_q  <= wb_head;
        sum_low_q <= {1'b0, base_i[wb_head.exp][28:1]} + 29'(wb_head.idx);
      end else if (cmd_load) begin
        sum_q <= 1'b0;
      end

      if (cmd_load) begin
        cmd_q <= 1'b1;
        cmd_exp_q <= sum_wb_q.exp;
        cmd_idx_q <= sum_wb_q.idx;
        cmd_o.id <= sum_wb_q.exp ? WID_EXP_DESC : WID_SEQ_DESC;
        cmd_o.addr <= {
          base_i[sum_wb_q.exp][WADDR_W-1:29] + 16'(sum_low_q[28]),
          sum_low_q[27:0],
          1'(DESC_CTRL_WORD)
        };
        cmd_o.len <= '0;
        cmd_o.stream <= 1'b0;
        cmd_o.data <= {32'd0, desc_ctrl(sum_wb_q.len, '0, '0, 1'b0, sum_wb_q.status)};
        cmd_o.strb <= 8'h0F;
      end else if (cmd_take) begin
        cmd_q <= 1'b0;
      end
    end
  end

  // Descriptor indexes waiting for their write response, one queue per ring
  logic [1:0] wait_push_ready;

  for (genvar r = 0; r < 2; r++) begin : g_wait
    logic       wait_valid;
    logic [3:0] unused_wait_count;

    mg_fifo #(
        .DEPTH(WAIT_DEPTH),
        .WIDTH(RING_IDX_W)
    ) u_wait (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(cmd_take && cmd_exp_q == 1'(r)),
        .push_ready_o(wait_push_ready[r]),
        .push_data_i (cmd_idx_q),
        .pop_valid_o (wait_valid),
        .pop_ready_i (b_valid_i[r]),
        .pop_data_o  (done_idx_o[r]),
        .count_o     (unused_wait_count)
    );

    assign done_o[r] = b_valid_i[r];
    assign write_error_o[r] = b_valid_i[r] && b_err_i;

    `MG_ASSERT_NEVER(response_without_write, b_valid_i[r] && !wait_valid, clk_i, rst_ni)
  end

  assign wait_room   = wait_push_ready;
  assign cmd_valid_o = cmd_q && wait_room[cmd_exp_q];

  // ---------------------------------------------------------------------------
  // Double errors in SEQ frames the sender holds
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CAND_IDLE,
    CAND_LOOK,
    CAND_DATA,
    CAND_READY,
    CAND_WAIT
  } mg_cand_state_e;

  mg_cand_state_e               cand_state_q;
  mg_buf_id_t                   cand_buf_q;
  logic                         cand_held_q;
  mg_tx_entry_t                 cand_entry_q;
  logic           [RETRY_W-1:0] retry_q;
  mg_buf_id_t                   first_pending;
  logic                         any_pending;
  logic                         cand_read;
  logic                         cand_clear;

  always_comb begin
    any_pending   = 1'b0;
    first_pending = '0;
    for (int unsigned b = NUM_BUFS; b > 0; b--) begin
      if (pending_q[b-1]) begin
        any_pending   = 1'b1;
        first_pending = BUF_ID_W'(b - 1);
      end
    end
  end

  // The RAM serves completions first
  assign cand_read = cand_state_q == CAND_LOOK && !look_start
      && !(tab_valid_i && tab_buf_i == cand_buf_q);
  assign ram_rd_en = look_start || cand_read;
  assign ram_rd_addr = look_start ? done_q.buf_id : cand_buf_q;

  assign cand_clear = (cand_state_q == CAND_DATA && !flag(
      valid_q, cand_buf_q
  )) || (cand_state_q == CAND_READY && (cand_taken_i || (!flag(
      valid_q, cand_buf_q
  ) && !cand_busy_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_state_q <= CAND_IDLE;
      cand_buf_q   <= '0;
      cand_held_q  <= 1'b0;
      cand_entry_q <= '0;
      retry_q      <= '0;
    end else begin
      unique case (cand_state_q)
        CAND_IDLE: begin
          if (any_pending) begin
            cand_state_q <= CAND_LOOK;
            cand_buf_q   <= first_pending;
            cand_held_q  <= flag(held_q, first_pending);
          end
        end
        CAND_LOOK: begin
          if (cand_read) begin
            cand_state_q <= CAND_DATA;
          end
        end
        CAND_DATA: begin
          cand_entry_q <= ram_entry;
          cand_state_q <= flag(valid_q, cand_buf_q) ? CAND_READY : CAND_IDLE;
        end
        CAND_READY: begin
          if (cand_clear) begin
            cand_state_q <= CAND_IDLE;
          end else if (cand_refused_i) begin
            // The sender may have moved it between queue and held, or be sending it
            cand_held_q  <= !cand_held_q;
            retry_q      <= RETRY_W'(RETRY - 1);
            cand_state_q <= CAND_WAIT;
          end
        end
        CAND_WAIT: begin
          if (retry_q == '0) begin
            cand_state_q <= CAND_READY;
          end else begin
            retry_q <= retry_q - 1'b1;
          end
        end
        default: cand_state_q <= CAND_IDLE;
      endcase
    end
  end

  assign cand_valid_o = cand_state_q == CAND_READY && flag(valid_q, cand_buf_q);
  assign cand_buf_o   = cand_buf_q;
  assign cand_held_o  = cand_held_q;
  assign cand_entry_o = cand_entry_q;

  // Table flags and the frames waiting to be fetched again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      exp_q     <= '0;
      idx_q     <= '0;
      pending_q <= '0;
      held_q    <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BUFS; b++) begin
        if (look_start && done_q.buf_id == BUF_ID_W'(b)) begin
          valid_q[b]   <= 1'b0;
          pending_q[b] <= 1'b0;
        end
        if (cand_clear && cand_buf_q == BUF_ID_W'(b)) begin
          pending_q[b] <= 1'b0;
        end
        if (tab_valid_i && tab_buf_i == BUF_ID_W'(b)) begin
          valid_q[b]   <= 1'b1;
          exp_q[b]     <= tab_exp_i;
          idx_q[b]     <= tab_idx_i;
          pending_q[b] <= 1'b0;
        end
        if (ded_valid_i && ded_i.buf_id == BUF_ID_W'(b)
            && ded_i.owner inside {OWN_SEQ_QUEUE, OWN_HELD}) begin
          pending_q[b] <= 1'b1;
          held_q[b]    <= ded_i.owner == OWN_HELD;
        end
      end
    end
  end

  logic unused_base;
  assign unused_base = ^{base_i[0][0], base_i[1][0]};

  // Small builds address the table with fewer bits than a buffer number has
  if (TAB_W < BUF_ID_W) begin : g_narrow
    logic unused_high;
    assign unused_high = ^ram_rd_addr[BUF_ID_W-1:TAB_W];
  end

  // Checks
  `MG_ASSERT_NEVER(done_unknown_frame, look_start && !flag(valid_q, done_q.buf_id), clk_i, rst_ni)
  `MG_ASSERT_NEVER(handover_twice, tab_valid_i && flag(valid_q, tab_buf_i), clk_i, rst_ni)
  `MG_ASSERT(
      buffer_in_range,
      (!tab_valid_i || tab_buf_i < BUF_ID_W'(NUM_BUFS)) && (!ded_valid_i || ded_i.buf_id < BUF_ID_W'(NUM_BUFS)) && (!tx_done_valid_i || tx_done_i.buf_id < BUF_ID_W'(NUM_BUFS)),
      clk_i, rst_ni)
  `MG_ASSERT_NEVER(look_overflow, look_q && wb_count == 2'd2, clk_i, rst_ni)
  `MG_ASSERT(cmd_stable, cmd_valid_o && !cmd_ready_i |=> cmd_q && $stable(cmd_o), clk_i, rst_ni)

endmodule
