// CRC-32 over 64-bit words

`include "mg_assert.svh"

module mg_crc32
  import mg_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              start_i,
  input  logic              valid_i,
  output logic              ready_o,
  input  logic [WORD_W-1:0] data_i,
  input  logic [3:0]        bytes_i,
  output logic              busy_o,
  output logic [31:0]       crc_o
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;

  // Advance the reflected register over the low bits of data, bit 0 first
  function automatic logic [31:0] advance(logic [31:0] crc, logic [WORD_W-1:0] data, int bits);
    logic [31:0] state;
    state = crc;
    for (int index = 0; index < bits; index++) begin
      state = (state >> 1) ^ (((state[0] ^ data[index]) == 1'b1) ? POLY : 32'h0);
    end
    return state;
  endfunction

  logic [31:0]       state_q;
  logic [WORD_W-1:0] tail_q;
  logic [3:0]        tail_bytes_q;
  logic              take;

  assign ready_o = tail_bytes_q == '0;
  assign busy_o = tail_bytes_q != '0;
  assign take = valid_i && ready_o;

  // Whole words in one clock, a short last word one byte per clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '1;
      tail_q       <= '0;
      tail_bytes_q <= '0;
    end else if (start_i) begin
      state_q      <= '1;
      tail_bytes_q <= '0;
    end else if (tail_bytes_q != '0) begin
      state_q      <= advance(state_q, tail_q, 8);
      tail_q       <= tail_q >> 8;
      tail_bytes_q <= tail_bytes_q - 1'b1;
    end else if (take && bytes_i == 4'd8) begin
      state_q <= advance(state_q, data_i, WORD_W);
    end else if (take) begin
      tail_q       <= data_i;
      tail_bytes_q <= bytes_i;
    end
  end

  assign crc_o = ~state_q;

  `MG_ASSERT(bytes_legal, valid_i |-> bytes_i inside {[4'd1 : 4'd8]}, clk_i, rst_ni)
  `MG_ASSERT_NEVER(start_while_busy, start_i && valid_i, clk_i, rst_ni)

endmodule
