// One copy of a voted register

`include "mg_assert.svh"

module mg_tmr_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    input  logic [WIDTH-1:0] peer_a_i,
    input  logic [WIDTH-1:0] peer_b_i,
    output logic [WIDTH-1:0] value_o
);

  (* keep *)logic [WIDTH-1:0] value_q;
  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] value_d;

  // Vote over all three copies
  assign voted   = (value_q & peer_a_i) | (value_q & peer_b_i) | (peer_a_i & peer_b_i);

  assign value_d = en_i ? d_i : voted;

  // Write back every clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= value_d;
    end
  end

  assign value_o = value_q;

  `MG_ASSERT_KNOWN(en_known, en_i, clk_i, rst_ni)

endmodule
