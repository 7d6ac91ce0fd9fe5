// Single-port macro model

module mg_fakeram_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

`ifndef SYNTHESIS
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned offset = 0; offset < WIDTH; offset += 32) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  // Start from random contents, because the macro is not cleared at power-up
  initial begin
    for (int unsigned word = 0; word < DEPTH; word++) begin
      mem[word] = random_word();
    end
    rd_out = random_word();
  end
`endif

  // Read data is undefined in the clock after a write
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
