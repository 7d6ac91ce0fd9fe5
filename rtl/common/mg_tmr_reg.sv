// Triplicated register with voting

`include "mg_assert.svh"

module mg_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             mismatch_o
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0][WIDTH-1:0] copy_value;

  // Keep the copies apart. Each copy sits in a module of its own with its own
  // voter, and dont_touch stops synthesis from merging them.
  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    (* dont_touch *)
    mg_tmr_copy #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (en_i),
        .d_i     (d_i),
        .peer_a_i(copy_value[(k+1)%COPIES]),
        .peer_b_i(copy_value[(k+2)%COPIES]),
        .value_o (copy_value[k])
    );
  end

  // Vote the output
  assign q_o = (copy_value[0] & copy_value[1])
             | (copy_value[0] & copy_value[2])
             | (copy_value[1] & copy_value[2]);

  assign mismatch_o = |((copy_value[0] ^ copy_value[1]) | (copy_value[0] ^ copy_value[2]));

  `MG_ASSERT_KNOWN(q_known, q_o, clk_i, rst_ni)

endmodule
