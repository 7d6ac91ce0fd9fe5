// Cyclic shifter over one circulant

`include "mg_assert.svh"

module mg_ldd_rotate
  import mg_pkg::*;
  import mg_ldd_pkg::*;
#(
    parameter int unsigned WIDTH = P_W
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          valid_i,
    input  logic                          bg1_i,
    input  logic [SHIFT_W-1:0]            amount_i,
    input  logic [ ZC_MAX-1:0][WIDTH-1:0] data_i,
    output logic                          valid_o,
    output logic [ ZC_MAX-1:0][WIDTH-1:0] data_o
);

  // Bits 0 to 3 of the amount in the first stage, 4 to 6 in the second
  localparam int unsigned SPLIT = 4;

  typedef logic [ZC_MAX-1:0][WIDTH-1:0] column_t;

  // Output lane l takes input lane (l + 2^bit) mod Zc when the bit is set
  function automatic column_t rotate_bit(column_t data, int unsigned bit_index, logic enable,
                                         logic bg1);
    column_t result;
    int unsigned amount;
    amount = 1 << bit_index;
    for (int unsigned lane = 0; lane < ZC_MAX; lane++) begin
      if (!enable) begin
        result[lane] = data[lane];
      end else if (bg1 && lane < ZC_BG1) begin
        result[lane] = data[(lane+amount)%ZC_BG1];
      end else begin
        result[lane] = data[(lane+amount)%ZC_MAX];
      end
    end
    return result;
  endfunction

  column_t first;
  column_t second;
  column_t first_q;
  column_t second_q;
  logic [SHIFT_W-1:0] amount_q;
  logic bg1_q;
  logic first_valid_q;
  logic second_valid_q;

  // Rotate by the low bits
  always_comb begin
    first = data_i;
    for (int unsigned bit_index = 0; bit_index < SPLIT; bit_index++) begin
      first = rotate_bit(first, bit_index, amount_i[bit_index], bg1_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      first_valid_q  <= valid_i && !clear_i;
      second_valid_q <= first_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first_q  <= first;
      amount_q <= amount_i;
      bg1_q    <= bg1_i;
    end
  end

  // Rotate by the high bits
  always_comb begin
    second = first_q;
    for (int unsigned bit_index = SPLIT; bit_index < SHIFT_W; bit_index++) begin
      second = rotate_bit(second, bit_index, amount_q[bit_index], bg1_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_valid_q) begin
      second_q <= second;
    end
  end

  assign valid_o = second_valid_q;
  assign data_o  = second_q;

  `MG_ASSERT(amount_in_range, !valid_i || amount_i < (bg1_i ? SHIFT_W'(ZC_BG1) : SHIFT_W'(ZC_MAX)),
             clk_i, rst_ni)

endmodule
