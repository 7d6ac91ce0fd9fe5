// Descriptor ring: registers, pointers and prefetch

`include "mg_assert.svh"

module mg_host_ring
  import mg_pkg::*;
  import mg_host_pkg::*;
#(
    parameter bit          TRANSMIT = 1'b1,
    parameter int unsigned SLOTS    = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   active_i,
    input  logic                   init_done_i,
    // registers
    input  logic                   wr_valid_i,
    input  mg_ring_offset_t        wr_offset_i,
    input  logic            [31:0] wr_data_i,
    input  logic            [31:0] wr_mask_i,
    input  mg_ring_offset_t        rd_offset_i,
    output logic            [31:0] rd_data_o,
    output mg_waddr_t              base_o,
    // descriptor reads
    output logic                   cmd_valid_o,
    input  logic                   cmd_ready_i,
    output mg_rd_cmd_t             cmd_o,
    input  logic                   beat_valid_i,
    output logic                   beat_ready_o,
    input  mg_rd_beat_t            beat_i,
    // next descriptor for the user
    output logic                   desc_valid_o,
    output mg_desc_t               desc_o,
    input  logic                   desc_pop_i,
    input  logic                   hold_i,
    // stop, with or without moving the hand-over pointer back
    input  logic                   stop_i,
    input  mg_ring_cause_e         stop_cause_i,
    input  logic                   rewind_i,
    input  mg_ring_idx_t           rewind_idx_i,
    // completions, any order within the slots in flight
    input  logic                   done_i,
    input  mg_ring_idx_t           done_idx_i,
    output logic                   tail_event_o,
    output logic                   stop_event_o
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_LOW,
    FETCH_HIGH,
    FETCH_REQ
  } mg_fetch_state_e;

  // Registers
  logic           [31:0] base_lo_q;
  logic           [15:0] base_hi_q;
  logic           [ 3:0] size_q;
  mg_ring_idx_t          head_q;
  mg_ring_idx_t          tail_q;
  logic                  enable_q;
  logic                  stopped_q;
  mg_ring_cause_e        cause_q;

  // Pointers: hand_q is the next descriptor to hand over, fetch_q the next to read
  mg_ring_idx_t          hand_q;
  mg_ring_idx_t          fetch_q;
  mg_ring_idx_t          mask;

  // Sizes outside 1 to 10 act as the nearest legal one
  assign mask = size_mask(size_q);

  function automatic mg_ring_idx_t size_mask(logic [3:0] size);
    logic [3:0] size_log;
    if (size == 4'd0) begin
      size_log = 4'd1;
    end else if (size > 4'(RING_SIZE_LOG_MAX)) begin
      size_log = 4'(RING_SIZE_LOG_MAX);
    end else begin
      size_log = size;
    end
    return RING_IDX_W'((11'd1 << size_log) - 11'd1);
  endfunction

  function automatic mg_ring_idx_t next_idx(mg_ring_idx_t idx, mg_ring_idx_t idx_mask);
    return (idx + 1'b1) & idx_mask;
  endfunction

  // Register writes
  logic                write_base_lo;
  logic                write_base_hi;
  logic                write_size;
  logic         [ 3:0] new_size;
  mg_ring_idx_t        new_mask;
  logic                write_head;
  logic                write_ctrl;
  logic         [31:0] ctrl_value;
  logic                enable_rise;
  logic                enable_fall;

  assign write_base_lo = wr_valid_i && wr_offset_i == RING_BASE_LO && !enable_q;
  assign write_base_hi = wr_valid_i && wr_offset_i == RING_BASE_HI && !enable_q;
  assign write_size = wr_valid_i && wr_offset_i == RING_SIZE && !enable_q;
  assign new_size = (size_q & ~wr_mask_i[3:0]) | (wr_data_i[3:0] & wr_mask_i[3:0]);
  assign new_mask = size_mask(new_size);
  assign write_head = wr_valid_i && wr_offset_i == RING_HEAD;
  assign write_ctrl = wr_valid_i && wr_offset_i == RING_CTRL && wr_mask_i[RING_ENABLE_BIT];
  assign ctrl_value = wr_data_i;
  assign enable_rise = write_ctrl && ctrl_value[RING_ENABLE_BIT] && !enable_q;
  assign enable_fall = write_ctrl && !ctrl_value[RING_ENABLE_BIT] && enable_q;

  // Descriptor queue
  mg_desc_t       [  DEPTH-1:0] queue_q;
  logic           [  PTR_W-1:0] queue_rd_q;
  logic           [  PTR_W-1:0] queue_wr_q;
  logic           [COUNT_W-1:0] queue_count_q;
  mg_desc_t                     head_desc;
  logic                         head_bad;
  mg_ring_cause_e               head_cause;
  logic                         queue_push;
  mg_desc_t                     push_desc;

  assign head_desc = queue_q[queue_rd_q];

  always_comb begin
    head_bad   = 1'b0;
    head_cause = RING_CAUSE_NONE;
    if (queue_count_q != '0) begin
      if (head_desc.err) begin
        head_bad   = 1'b1;
        head_cause = RING_CAUSE_READ_ERROR;
      end else if (!head_desc.own) begin
        head_bad   = 1'b1;
        head_cause = RING_CAUSE_NOT_OWNED;
      end else if (TRANSMIT && head_desc.len > LEN_W'(PAYLOAD_BYTES_MAX)) begin
        head_bad   = 1'b1;
        head_cause = RING_CAUSE_LENGTH;
      end
    end
  end

  assign desc_valid_o = queue_count_q != '0 && !head_bad && enable_q && !stopped_q;
  assign desc_o = head_desc;

  // Stop and flush
  logic           stop_now;
  mg_ring_cause_e stop_cause;
  logic           flush;
  mg_ring_idx_t   hand_d;

  assign stop_now = stop_i || (head_bad && enable_q && !stopped_q);
  assign stop_cause = stop_i ? stop_cause_i : head_cause;
  assign flush = stop_now || rewind_i || enable_fall;

  always_comb begin
    hand_d = hand_q;
    if (rewind_i) begin
      hand_d = rewind_idx_i & mask;
    end else if (desc_pop_i && desc_valid_o) begin
      hand_d = next_idx(hand_q, mask);
    end
  end

  // Prefetch: one read of two beats per descriptor
  mg_fetch_state_e               state_q;
  mg_ring_idx_t                  req_idx_q;
  logic                          req_epoch_q;
  logic                          epoch_q;
  logic            [       28:0] req_low_q;
  logic            [       15:0] req_high_q;
  logic            [COUNT_W-1:0] reads_q;
  logic                          start_read;
  logic                          read_done;
  logic                          read_abort;
  mg_ring_idx_t                  ahead;

  assign ahead = (fetch_q - tail_q) & mask;
  assign start_read = state_q == FETCH_IDLE && active_i && init_done_i && enable_q && !stopped_q
      && !hold_i && !flush && fetch_q != (head_q & mask)
      && COUNT_W'(reads_q + queue_count_q) < COUNT_W'(DEPTH)
      && 32'(ahead) < SLOTS - 1;
  assign read_abort = flush && (state_q == FETCH_LOW || state_q == FETCH_HIGH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FETCH_IDLE;
      req_idx_q   <= '0;
      req_epoch_q <= 1'b0;
      req_low_q   <= '0;
      req_high_q  <= '0;
    end else begin
      unique case (state_q)
        FETCH_IDLE: begin
          if (start_read) begin
            state_q     <= FETCH_LOW;
            req_idx_q   <= fetch_q;
            req_epoch_q <= epoch_q;
          end
        end
        FETCH_LOW: begin
          req_low_q <= {1'b0, base_lo_q[31:4]} + 29'(req_idx_q);
          state_q   <= flush ? FETCH_IDLE : FETCH_HIGH;
        end
        FETCH_HIGH: begin
          req_high_q <= base_hi_q + 16'(req_low_q[28]);
          state_q    <= flush ? FETCH_IDLE : FETCH_REQ;
        end
        FETCH_REQ: begin
          if (cmd_ready_i) begin
            state_q <= FETCH_IDLE;
          end
        end
        default: state_q <= FETCH_IDLE;
      endcase
    end
  end

  assign cmd_valid_o = state_q == FETCH_REQ;
  assign cmd_o.addr  = {req_high_q, req_low_q[27:0], 1'b0};
  assign cmd_o.len   = AXI_LEN_W'(DESC_BYTES / 8 - 1);

  // Reads in flight, oldest first, each with the epoch it was started in
  logic         [DEPTH-1:0] flight_epoch_q;
  mg_ring_idx_t [DEPTH-1:0] flight_idx_q;
  logic         [PTR_W-1:0] flight_rd_q;
  logic         [PTR_W-1:0] flight_wr_q;
  logic                     flight_push;
  logic                     asm_err_q;
  mg_waddr_t                asm_addr_q;
  logic                     beat_last;
  logic                     beat_current;

  assign flight_push = cmd_valid_o && cmd_ready_i;
  assign beat_ready_o = 1'b1;
  assign beat_last = beat_valid_i && beat_i.last;
  assign read_done = beat_last;
  assign beat_current = flight_epoch_q[flight_rd_q] == epoch_q;
  assign queue_push = beat_last && beat_current && !flush;

  always_comb begin
    push_desc.idx  = flight_idx_q[flight_rd_q];
    push_desc.addr = asm_addr_q;
    push_desc.len  = beat_i.data[DESC_LEN_LSB+:DESC_LEN_W];
    push_desc.own  = beat_i.data[DESC_OWN_BIT];
    push_desc.err  = asm_err_q || beat_i.err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_epoch_q <= '0;
      flight_idx_q   <= '0;
      flight_rd_q    <= '0;
      flight_wr_q    <= '0;
      asm_err_q      <= 1'b0;
      asm_addr_q     <= '0;
      reads_q        <= '0;
    end else begin
      if (flight_push) begin
        flight_epoch_q[flight_wr_q] <= req_epoch_q;
        flight_idx_q[flight_wr_q]   <= req_idx_q;
        flight_wr_q                 <= flight_wr_q + 1'b1;
      end
      if (read_done) begin
        flight_rd_q <= flight_rd_q + 1'b1;
      end

      // First beat holds the buffer address, the last the control word
      if (beat_valid_i) begin
        if (beat_i.last) begin
          asm_err_q <= 1'b0;
        end else begin
          asm_err_q  <= beat_i.err;
          asm_addr_q <= beat_i.data[AXI_ADDR_W-1:3];
        end
      end

      reads_q <= reads_q + COUNT_W'(start_read) - COUNT_W'(read_done) - COUNT_W'(read_abort);
    end
  end

  // Queue storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else if (flush) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_q[queue_wr_q] <= push_desc;
        queue_wr_q          <= queue_wr_q + 1'b1;
      end
      if (desc_pop_i && desc_valid_o) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + COUNT_W'(queue_push) - COUNT_W'(desc_pop_i && desc_valid_o);
    end
  end

  // Completions: a slot per descriptor in flight, the tail follows the oldest
  logic [SLOTS-1:0] done_q;
  logic             tail_move;

  assign tail_move = done_q[SLOT_W'(tail_q)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      if (done_i) begin
        done_q[SLOT_W'(done_idx_i)] <= 1'b1;
      end
      if (tail_move) begin
        done_q[SLOT_W'(tail_q)] <= 1'b0;
      end
    end
  end

  // Registers and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_q <= '0;
      base_hi_q <= '0;
      size_q    <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      enable_q  <= 1'b0;
      stopped_q <= 1'b0;
      cause_q   <= RING_CAUSE_NONE;
      hand_q    <= '0;
      fetch_q   <= '0;
      epoch_q   <= 1'b0;
    end else begin
      if (write_base_lo) begin
        base_lo_q <= (base_lo_q & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
      if (write_base_hi) begin
        base_hi_q <= (base_hi_q & ~wr_mask_i[15:0]) | (wr_data_i[15:0] & wr_mask_i[15:0]);
      end
      if (write_head) begin
        head_q <= (head_q & ~wr_mask_i[RING_IDX_W-1:0]) | (wr_data_i[RING_IDX_W-1:0]
            & wr_mask_i[RING_IDX_W-1:0]);
      end

      if (write_ctrl) begin
        enable_q <= ctrl_value[RING_ENABLE_BIT];
      end

      // Stop cause is the first one since the ring was enabled
      if (enable_rise) begin
        stopped_q <= 1'b0;
        cause_q   <= RING_CAUSE_NONE;
      end else if (stop_now && !stopped_q) begin
        stopped_q <= 1'b1;
        cause_q   <= stop_cause;
      end

      if (tail_move) begin
        tail_q <= next_idx(tail_q, mask);
      end

      hand_q <= hand_d;
      if (flush || enable_rise) begin
        fetch_q <= hand_d;
        epoch_q <= epoch_q ^ flush;
      end else if (start_read) begin
        fetch_q <= next_idx(fetch_q, mask);
      end

      // A new size takes the pointers into its range
      if (write_size) begin
        size_q  <= new_size;
        head_q  <= head_q & new_mask;
        tail_q  <= tail_q & new_mask;
        hand_q  <= hand_q & new_mask;
        fetch_q <= fetch_q & new_mask;
      end
    end
  end

  assign base_o = {base_hi_q, base_lo_q[31:4], 1'b0};

  logic stopped_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_seen_q <= 1'b0;
    end else begin
      stopped_seen_q <= stopped_q;
    end
  end

  assign stop_event_o = stopped_q && !stopped_seen_q;
  assign tail_event_o = tail_move;

  // Register read
  always_comb begin
    unique case (rd_offset_i)
      RING_BASE_LO: rd_data_o = base_lo_q;
      RING_BASE_HI: rd_data_o = 32'(base_hi_q);
      RING_SIZE:    rd_data_o = 32'(size_q);
      RING_HEAD:    rd_data_o = 32'(head_q);
      RING_TAIL:    rd_data_o = 32'(tail_q);
      RING_CTRL: begin
        rd_data_o = '0;
        rd_data_o[RING_ENABLE_BIT] = enable_q;
        rd_data_o[RING_STOPPED_BIT] = stopped_q;
        rd_data_o[RING_CAUSE_LSB+:RING_CAUSE_W] = cause_q;
      end
      default:      rd_data_o = '0;
    endcase
  end

  logic unused_ring;
  assign unused_ring = ^{beat_i.data[63:32], beat_i.data[30:DESC_LEN_W], done_idx_i};

  // Checks
  `MG_ASSERT_INIT(slots_legal, SLOTS >= 4 && 2 ** SLOT_W == SLOTS)
  `MG_ASSERT_INIT(desc_layout, DESC_ADDR_OFFSET == 0 && DESC_CTRL_OFFSET == 8 && DESC_BYTES == 16)
  `MG_ASSERT_NEVER(pop_empty, desc_pop_i && !desc_valid_o, clk_i, rst_ni)
  `MG_ASSERT(pop_in_order, !desc_valid_o || head_desc.idx == hand_q, clk_i, rst_ni)
  `MG_ASSERT_NEVER(pop_and_rewind, desc_pop_i && rewind_i, clk_i, rst_ni)
  `MG_ASSERT_NEVER(queue_overflow, queue_push && queue_count_q == COUNT_W'(DEPTH) && !desc_pop_i,
                   clk_i, rst_ni)
  `MG_ASSERT_NEVER(beat_without_read, beat_valid_i && reads_q == '0, clk_i, rst_ni)
  `MG_ASSERT_NEVER(done_twice, done_i && done_q[SLOT_W'(done_idx_i)], clk_i, rst_ni)
  `MG_ASSERT(cmd_stable, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o), clk_i,
             rst_ni)

endmodule
