// Reset synchronizer testbench

module tb_mg_rst_sync;

  localparam int unsigned MAX_CYCLES = 50000;
  localparam int unsigned ROUNDS = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned releases[2];
  int unsigned errors[2];
  int unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  tb_mg_rst_sync_lane #(
      .STAGES(2)
  ) u_lane0 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .releases_o(releases[0]),
      .errors_o  (errors[0])
  );

  tb_mg_rst_sync_lane #(
      .STAGES(3)
  ) u_lane1 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .releases_o(releases[1]),
      .errors_o  (errors[1])
  );

  initial begin
    $display("reset synchronizer test");
    #($urandom_range(900, 100) * 1ps);

    // Pulses of random length at random points, some shorter than a clock
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      rst_n = 1'b0;
      if ($urandom_range(3) == 0) begin
        #($urandom_range(1900, 50) * 1ps);
      end else begin
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #($urandom_range(1900, 50) * 1ps);
      end
      rst_n = 1'b1;
      repeat ($urandom_range(8, 1)) @(posedge clk);
      #($urandom_range(1900, 50) * 1ps);
      if (round % 50 == 49) begin
        $display("[%0d] %0d pulses, releases %0d %0d", cycle, round + 1, releases[0], releases[1]);
      end
    end

    // Stay out of reset for a while
    repeat (100) @(posedge clk);

    if (errors[0] + errors[1] != 0 || releases[0] < ROUNDS / 2 || releases[1] < ROUNDS / 4) begin
      $fatal(1, "%0d mismatches, releases %0d %0d", errors[0] + errors[1], releases[0],
             releases[1]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
