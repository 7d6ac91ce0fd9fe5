// SECDED decoder

`include "mg_assert.svh"

module mg_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    parameter  int unsigned STAGES  = 1,
    localparam int unsigned CHECK_W = mg_secded_pkg::check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [CODE_W-1:0] code_i,
    output logic              valid_o,
    output logic [DATA_W-1:0] data_o,
    output logic              sec_o,
    output logic              ded_o
);

  `MG_ASSERT_INIT(stages_legal, STAGES <= 2)

  typedef logic [DATA_W-1:0][CHECK_W-1:0] columns_t;

  function automatic columns_t build_columns();
    columns_t columns;
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      logic [DATA_W-1:0] mask;
      mask = DATA_W'(mg_secded_pkg::row_mask(DATA_W, row));
      for (int unsigned index = 0; index < DATA_W; index++) begin
        columns[index][row] = mask[index];
      end
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = build_columns();

  logic [CHECK_W-1:0] syndrome;
  logic [CHECK_W-1:0] syndrome_s;
  logic [DATA_W-1:0] data_s;
  logic valid_s;
  logic [DATA_W-1:0] flip;
  logic check_flip;
  logic [DATA_W-1:0] corrected;
  logic sec;
  logic ded;

  // Syndrome
  for (genvar row = 0; row < CHECK_W; row++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = DATA_W'(mg_secded_pkg::row_mask(DATA_W, row));
    assign syndrome[row] = code_i[DATA_W+row] ^ (^(code_i[DATA_W-1:0] & MASK));
  end

  // Optional register after the syndrome
  if (STAGES >= 2) begin : g_syndrome_reg
    logic [CHECK_W-1:0] syndrome_q;
    logic [DATA_W-1:0] data_q;
    logic valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      syndrome_q <= syndrome;
      data_q <= code_i[DATA_W-1:0];
    end

    assign syndrome_s = syndrome_q;
    assign data_s = data_q;
    assign valid_s = valid_q;
  end else begin : g_syndrome_wire
    assign syndrome_s = syndrome;
    assign data_s = code_i[DATA_W-1:0];
    assign valid_s = valid_i;
  end

  // Correct a single error, flag the rest
  for (genvar index = 0; index < DATA_W; index++) begin : g_flip
    assign flip[index] = syndrome_s == COLUMNS[index];
  end

  assign check_flip = $onehot(syndrome_s);
  assign corrected = data_s ^ flip;
  assign sec = valid_s && (check_flip || |flip);
  assign ded = valid_s && syndrome_s != '0 && !check_flip && !(|flip);

  // Optional output register
  if (STAGES >= 1) begin : g_output_reg
    logic [DATA_W-1:0] data_q;
    logic valid_q;
    logic sec_q;
    logic ded_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        sec_q   <= 1'b0;
        ded_q   <= 1'b0;
      end else begin
        valid_q <= valid_s;
        sec_q   <= sec;
        ded_q   <= ded;
      end
    end

    always_ff @(posedge clk_i) begin
      data_q <= corrected;
    end

    assign valid_o = valid_q;
    assign data_o  = data_q;
    assign sec_o   = sec_q;
    assign ded_o   = ded_q;
  end else begin : g_output_wire
    assign valid_o = valid_s;
    assign data_o  = corrected;
    assign sec_o   = sec;
    assign ded_o   = ded;
  end

  `MG_ASSERT_KNOWN(valid_known, valid_i, clk_i, rst_ni)
  `MG_ASSERT(code_known, !valid_i || !$isunknown(code_i), clk_i, rst_ni)
  `MG_ASSERT_NEVER(flags_exclusive, sec_o && ded_o, clk_i, rst_ni)

endmodule
