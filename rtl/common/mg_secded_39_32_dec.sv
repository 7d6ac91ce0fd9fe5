// SECDED (39,32) decoder

`include "mg_assert.svh"

module mg_secded_39_32_dec #(
    parameter int unsigned STAGES = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [38:0] code_i,
    output logic        valid_o,
    output logic [31:0] data_o,
    output logic        sec_o,
    output logic        ded_o
);

  `MG_ASSERT_INIT(code_width, mg_secded_pkg::check_width(32) == 7)

  mg_secded_dec #(
      .DATA_W(32),
      .STAGES(STAGES)
  ) u_dec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .code_i (code_i),
      .valid_o(valid_o),
      .data_o (data_o),
      .sec_o  (sec_o),
      .ded_o  (ded_o)
  );

endmodule
