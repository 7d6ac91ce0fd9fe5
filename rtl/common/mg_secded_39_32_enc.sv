// SECDED (39,32) encoder

`include "mg_assert.svh"

module mg_secded_39_32_enc (
    input  logic [31:0] data_i,
    output logic [38:0] code_o
);

  `MG_ASSERT_INIT(code_width, mg_secded_pkg::check_width(32) == 7)

  mg_secded_enc #(
      .DATA_W(32)
  ) u_enc (
      .data_i(data_i),
      .code_o(code_o)
  );

endmodule
