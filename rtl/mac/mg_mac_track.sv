// Session word departure tracking

`include "mg_assert.svh"

module mg_mac_track #(
    parameter int unsigned FIFO_DEPTH = 16,
    localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               track_i,
    input  logic               clear_i,
    input  logic               drop_i,
    input  logic               kept_i,
    input  logic [COUNT_W-1:0] fifo_count_i,
    input  logic               pop_i,
    input  logic               tx_taken_i,
    input  logic               tx_taken_ctrl_i,
    input  logic               blk_start_i,
    input  logic               blk_done_i,
    output logic               sent_o,
    output logic               on_air_o,
    output logic [        1:0] blocks_after_o,
    output logic               upset_o
);

  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned QUEUE_MAX = 3;

  typedef enum logic [2:0] {
    TRACK_NONE = 3'd0,
    TRACK_FIFO = 3'd1,
    TRACK_FRAMER = 3'd2,
    TRACK_TX = 3'd3,
    TRACK_AIR = 3'd4
  } track_e;

  typedef struct packed {
    track_e             track;
    logic [COUNT_W-1:0] count;
    logic [QUEUE_W-1:0] queued;
    logic [1:0]         after;
  } state_t;

  state_t state_q;
  state_t state_d;

  // An upset copy is outvoted and written back by the register itself
  logic   state_mismatch;

  always_comb begin
    state_d = state_q;

    // Count blocks taken by the transmitter and not yet on air
    if (tx_taken_i && !blk_start_i) begin
      state_d.queued = state_q.queued + 1'b1;
    end else if (blk_start_i && !tx_taken_i && state_q.queued != '0) begin
      state_d.queued = state_q.queued - 1'b1;
    end

    // Count boundaries since the word left
    if (state_q.track == TRACK_NONE && blk_done_i && state_q.after != 2'd3) begin
      state_d.after = state_q.after + 1'b1;
    end

    // Follow the word through the word queue, the control block and the air
    unique case (state_q.track)
      TRACK_FIFO: begin
        if (pop_i) begin
          state_d.count = state_q.count - 1'b1;
          if (state_q.count == COUNT_W'(1)) state_d.track = TRACK_FRAMER;
        end
      end
      TRACK_FRAMER: begin
        if (tx_taken_i && tx_taken_ctrl_i) begin
          state_d.track = TRACK_TX;
          state_d.count = COUNT_W'(state_d.queued);
        end
      end
      TRACK_TX: begin
        if (blk_start_i) begin
          state_d.count = state_q.count - 1'b1;
          if (state_q.count == COUNT_W'(1)) state_d.track = TRACK_AIR;
        end
      end
      TRACK_AIR: begin
        if (blk_done_i) begin
          state_d.track = TRACK_NONE;
          state_d.after = '0;
        end
      end
      default: begin
      end
    endcase

    // Forget a word that the word queue or the transmitter drops
    if (clear_i) state_d.track = TRACK_NONE;
    if (drop_i) begin
      state_d.queued = '0;
      if (state_q.track != TRACK_AIR) state_d.track = TRACK_NONE;
    end

    // A newer word replaces the one followed, because words leave in order
    if (track_i) begin
      state_d.track = TRACK_FIFO;
      state_d.count = clear_i ? COUNT_W'(1) + COUNT_W'(kept_i) : fifo_count_i + 1'b1 - COUNT_W'(pop_i);
    end
  end

  mg_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  assign sent_o = state_q.track == TRACK_NONE;
  assign on_air_o = state_q.track == TRACK_AIR;
  assign blocks_after_o = state_q.after;

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(1)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i(state_mismatch),
      .upset_o   (upset_o)
  );

  `MG_ASSERT_NEVER(queue_overflow, state_q.queued > QUEUE_W'(QUEUE_MAX), clk_i, rst_ni)
  `MG_ASSERT_NEVER(start_unqueued, blk_start_i && !tx_taken_i && state_q.queued == '0 && !drop_i,
                   clk_i, rst_ni)
  `MG_ASSERT_NEVER(track_lost, state_q.track inside {TRACK_FIFO, TRACK_TX} && state_q.count == '0,
                   clk_i, rst_ni)

endmodule
