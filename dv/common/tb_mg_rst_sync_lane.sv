// Reset synchronizer test lane

module tb_mg_rst_sync_lane #(
    parameter int unsigned STAGES = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned releases_o,
    output int unsigned errors_o
);

  logic rst_n;
  int unsigned edges;
  bit reset_seen;

  mg_rst_sync #(
      .STAGES(STAGES)
  ) dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  task automatic fail(string what);
    errors_o++;
    $error("%0d stages: %s", STAGES, what);
  endtask

  initial begin
    edges = 0;
    reset_seen = 1'b0;
    releases_o = 0;
    errors_o = 0;
  end

  // Assertion must pass through without a clock
  always @(negedge rst_ni) begin
    reset_seen = 1'b1;
    edges = 0;
    #1ps;
    if (rst_n !== 1'b0) begin
      fail("output not asserted at once");
    end
  end

  // Count rising edges out of reset, and check between edges
  always @(posedge clk_i) begin
    if (rst_ni) begin
      edges++;
    end
  end

  always @(negedge clk_i) begin
    if (reset_seen) begin
      if (rst_n !== (edges >= STAGES)) begin
        fail($sformatf("output %b after %0d edges", rst_n, edges));
      end
      if (edges == STAGES) begin
        releases_o++;
      end
    end
  end

endmodule
