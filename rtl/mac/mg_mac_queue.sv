// Voted session word queue

`include "mg_assert.svh"

module mg_mac_queue #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               kept_o,
    output logic               upset_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [DEPTH-1:0][WIDTH-1:0] words;
    logic [PTR_W-1:0]            head;
    logic [COUNT_W-1:0]          count;
    logic                        active;
  } state_t;

  state_t state_q;
  state_t state_d;
  logic push;
  logic pop;
  logic keep;
  logic [PTR_W-1:0] tail;

  // An upset copy is outvoted and written back by the register itself
  logic state_mismatch;

  `MG_ASSERT_INIT(depth_power_of_two, DEPTH == 2 ** PTR_W)

  // Refuse pushes in the first clock after reset, so that ready never comes
  // straight from the reset pin
  assign push_ready_o = state_q.active && state_q.count != COUNT_W'(DEPTH);
  assign pop_valid_o = state_q.count != '0;
  assign pop_data_o = state_q.words[state_q.head];
  assign count_o = state_q.count;
  assign push = push_valid_i && (push_ready_o || clear_i && state_q.active);
  assign pop = pop_valid_o && pop_ready_i;

  // Keep a word that is offered and not yet taken through a clear, because
  // an offer is never withdrawn
  assign keep = clear_i && pop_valid_o && !pop_ready_i;
  assign kept_o = keep;
  assign tail = clear_i ? state_q.head + PTR_W'(pop || keep) : state_q.head + PTR_W'(state_q.count);

  always_comb begin
    state_d = state_q;
    state_d.active = 1'b1;

    // Write at the tail, read at the head
    if (push) state_d.words[tail] = push_data_i;
    if (pop) state_d.head = state_q.head + 1'b1;

    // Count the entries, or drop them all but an offered word and a word
    // pushed in this clock
    if (clear_i) begin
      state_d.count = COUNT_W'(keep) + COUNT_W'(push);
    end else if (push && !pop) begin
      state_d.count = state_q.count + 1'b1;
    end else if (pop && !push) begin
      state_d.count = state_q.count - 1'b1;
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

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(1)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i(state_mismatch),
      .upset_o   (upset_o)
  );

  `MG_ASSERT(count_bound, state_q.count <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `MG_ASSERT_NEVER(push_full, push && !clear_i && state_q.count == COUNT_W'(DEPTH), clk_i, rst_ni)

endmodule
