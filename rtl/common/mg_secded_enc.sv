// SECDED encoder

`include "mg_assert.svh"

module mg_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = mg_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  `MG_ASSERT_INIT(width_legal, DATA_W >= 1 && DATA_W <= mg_secded_pkg::MAX_DATA_W)

  logic [CHECK_W-1:0] check;

  // Parity of each row
  for (genvar row = 0; row < CHECK_W; row++) begin : g_row
    localparam logic [DATA_W-1:0] MASK = DATA_W'(mg_secded_pkg::row_mask(DATA_W, row));
    assign check[row] = ^(data_i & MASK);
  end

  assign code_o = {check, data_i};

endmodule
