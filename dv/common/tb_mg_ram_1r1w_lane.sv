// One-read one-write RAM test lane

module tb_mg_ram_1r1w_lane #(
    parameter  string       NAME   = "1r1w",
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        run_i,
    output int unsigned reads_o,
    output int unsigned fresh_reads_o,
    output int unsigned fresh_nonzero_o,
    output int unsigned errors_o
);

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [ADDR_W-1:0] written_addrs[$];
  bit check_pending;
  bit fresh_pending;
  logic [WIDTH-1:0] expected;

  mg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned offset = 0; offset < WIDTH; offset += 32) begin
      value = WIDTH'({value, $urandom});
    end
    return value;
  endfunction

  task automatic fail(string what);
    errors_o++;
    $error("%s: %s", NAME, what);
  endtask

  initial begin
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    reads_o = 0;
    fresh_reads_o = 0;
    fresh_nonzero_o = 0;
    errors_o = 0;
    check_pending = 1'b0;
    fresh_pending = 1'b0;
  end

  // Drive on the falling edge, and always in reset so the first clock after
  // it holds an access. Half of the reads go to words written before, and a
  // read never meets a write to the same word.
  always @(negedge clk_i) begin
    wr_en   = run_i && (!rst_ni || $urandom_range(99) < 60);
    wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
    wr_data = random_data();
    rd_en   = run_i && (!rst_ni || $urandom_range(99) < 60);
    if (written_addrs.size() != 0 && $urandom_range(1) == 1) begin
      rd_addr = written_addrs[$urandom_range(written_addrs.size()-1)];
    end else begin
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
    end
    if (wr_en && rd_en && wr_addr == rd_addr) begin
      rd_en = 1'b0;
    end
  end

  // A read that reset cut short is not checked
  always @(negedge rst_ni) begin
    check_pending = 1'b0;
    fresh_pending = 1'b0;
  end

  always @(posedge clk_i) begin
    if (check_pending) begin
      reads_o++;
      if (rd_data !== expected) begin
        fail($sformatf("read %h, expected %h", rd_data, expected));
      end
    end
    if (fresh_pending) begin
      fresh_reads_o++;
      if (rd_data != '0) begin
        fresh_nonzero_o++;
      end
    end
    check_pending = 1'b0;
    fresh_pending = 1'b0;

    if (rst_ni && rd_en) begin
      check_pending = written[rd_addr];
      fresh_pending = !written[rd_addr];
      expected = model[rd_addr];
    end
    // Writes land in reset too, because the array itself is never reset
    if (wr_en) begin
      model[wr_addr] = wr_data;
      if (!written[wr_addr]) begin
        written_addrs.push_back(wr_addr);
      end
      written[wr_addr] = 1'b1;
    end
  end

endmodule
