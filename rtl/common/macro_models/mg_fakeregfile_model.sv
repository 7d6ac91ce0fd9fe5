// Register file macro model

module mg_fakeregfile_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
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
    rdata_out = random_word();
  end
`endif

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Reading the word being written gives unknown data. Both clocks are the
  // same net in this design, so the write port is sampled on the read edge.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? 'x : mem[raddr_in];
    end
  end

endmodule
