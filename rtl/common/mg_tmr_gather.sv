// Upset gathering of voted registers

`include "mg_assert.svh"

module mg_tmr_gather #(
    parameter int unsigned REGISTERS = 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [REGISTERS-1:0] mismatch_i,
    output logic                 upset_o
);

  // Register each mismatch before the OR, so that the reduction of a wide
  // table and the OR across the unit fall in different clocks
  logic [REGISTERS-1:0] mismatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q <= '0;
    end else begin
      mismatch_q <= mismatch_i;
    end
  end

  assign upset_o = |mismatch_q;

  `MG_ASSERT_KNOWN(mismatch_known, mismatch_i, clk_i, rst_ni)

endmodule
