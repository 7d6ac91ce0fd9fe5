// Single-port RAM test lane

module tb_mg_ram_sp_lane #(
    parameter  string       NAME   = "sp",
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

  logic req;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [ADDR_W-1:0] written_addrs[$];
  bit check_pending;
  bit fresh_pending;
  logic [WIDTH-1:0] expected;

  mg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned offset = 0; offset < WIDTH; offset += 32) begin
      value = WIDTH'({value, $urandom});
    end
    return value;
  endfunction

  // Half of the reads go to words written before
  function automatic logic [ADDR_W-1:0] pick_addr(bit is_write);
    if (!is_write && written_addrs.size() != 0 && $urandom_range(1) == 1) begin
      return written_addrs[$urandom_range(written_addrs.size()-1)];
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic fail(string what);
    errors_o++;
    $error("%s: %s", NAME, what);
  endtask

  initial begin
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    reads_o = 0;
    fresh_reads_o = 0;
    fresh_nonzero_o = 0;
    errors_o = 0;
    check_pending = 1'b0;
    fresh_pending = 1'b0;
  end

  // Drive on the falling edge, and always in reset so the first clock after
  // it holds an access
  always @(negedge clk_i) begin
    req = run_i && (!rst_ni || $urandom_range(99) < 70);
    we = $urandom_range(1);
    addr = pick_addr(we);
    wdata = random_data();
  end

  // A read that reset cut short is not checked
  always @(negedge rst_ni) begin
    check_pending = 1'b0;
    fresh_pending = 1'b0;
  end

  always @(posedge clk_i) begin
    if (check_pending) begin
      reads_o++;
      if (rdata !== expected) begin
        fail($sformatf("read %h, expected %h", rdata, expected));
      end
    end
    if (fresh_pending) begin
      fresh_reads_o++;
      if (rdata != '0) begin
        fresh_nonzero_o++;
      end
    end
    check_pending = 1'b0;
    fresh_pending = 1'b0;

    // Writes land in reset too, because the array itself is never reset
    if (req && we) begin
      model[addr] = wdata;
      if (!written[addr]) begin
        written_addrs.push_back(addr);
      end
      written[addr] = 1'b1;
    end else if (rst_ni && req) begin
      check_pending = written[addr];
      fresh_pending = !written[addr];
      expected = model[addr];
    end
  end

endmodule
