// SECDED testbench

module tb_mg_secded;

  localparam int unsigned LANES = 6;
  localparam int unsigned MAX_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic traffic = 1'b0;
  logic sweep = 1'b0;
  logic [LANES-1:0] idle;
  int unsigned singles[LANES];
  int unsigned doubles[LANES];
  int unsigned errors[LANES];
  int unsigned singles_before[LANES];
  int unsigned doubles_before[LANES];
  int unsigned code_bits[LANES];
  int unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  tb_mg_secded_lane #(
      .NAME  ("39_32 comb"),
      .DATA_W(32),
      .STAGES(0),
      .FIXED (1'b1)
  ) u_lane0 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .traffic_i(traffic),
      .sweep_i  (sweep),
      .idle_o   (idle[0]),
      .singles_o(singles[0]),
      .doubles_o(doubles[0]),
      .errors_o (errors[0])
  );

  tb_mg_secded_lane #(
      .NAME  ("39_32 one stage"),
      .DATA_W(32),
      .STAGES(1),
      .FIXED (1'b1)
  ) u_lane1 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .traffic_i(traffic),
      .sweep_i  (sweep),
      .idle_o   (idle[1]),
      .singles_o(singles[1]),
      .doubles_o(doubles[1]),
      .errors_o (errors[1])
  );

  tb_mg_secded_lane #(
      .NAME  ("11 bits two stages"),
      .DATA_W(11),
      .STAGES(2)
  ) u_lane2 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .traffic_i(traffic),
      .sweep_i  (sweep),
      .idle_o   (idle[2]),
      .singles_o(singles[2]),
      .doubles_o(doubles[2]),
      .errors_o (errors[2])
  );

  tb_mg_secded_lane #(
      .NAME  ("64 bits two stages"),
      .DATA_W(64),
      .STAGES(2)
  ) u_lane3 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .traffic_i(traffic),
      .sweep_i  (sweep),
      .idle_o   (idle[3]),
      .singles_o(singles[3]),
      .doubles_o(doubles[3]),
      .errors_o (errors[3])
  );

  tb_mg_secded_lane #(
      .NAME  ("128 bits one stage"),
      .DATA_W(128),
      .STAGES(1)
  ) u_lane4 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .traffic_i(traffic),
      .sweep_i  (sweep),
      .idle_o   (idle[4]),
      .singles_o(singles[4]),
      .doubles_o(doubles[4]),
      .errors_o (errors[4])
  );

  tb_mg_secded_lane #(
      .NAME  ("256 bits two stages"),
      .DATA_W(256),
      .STAGES(2)
  ) u_lane5 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .traffic_i(traffic),
      .sweep_i  (sweep),
      .idle_o   (idle[5]),
      .singles_o(singles[5]),
      .doubles_o(doubles[5]),
      .errors_o (errors[5])
  );

  // Code lengths, 39 for the fixed code and Hsiao widths for the rest
  assign code_bits = '{39, 39, 16, 72, 137, 266};

  // Assert reset at a random point inside a clock. Release it just after a
  // falling edge, once the lanes have driven their first access.
  task automatic reset_pulse();
    #($urandom_range(1999, 1) * 1ps);
    rst_n = 1'b0;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    @(negedge clk);
    #100ps;
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned total_errors;

    $display("SECDED test, %0d lanes", LANES);
    #($urandom_range(900, 100) * 1ps);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    #100ps;
    rst_n   = 1'b1;

    // Random words with resets in between
    traffic = 1'b1;
    for (int unsigned round = 0; round < 6; round++) begin
      repeat ($urandom_range(600, 200)) @(posedge clk);
      reset_pulse();
      $display("[%0d] reset %0d done", cycle, round);
    end
    traffic = 1'b0;
    repeat (10) @(posedge clk);
    wait (&idle);

    // Every single and double flip, with no reset in between
    @(negedge clk);
    singles_before = singles;
    doubles_before = doubles;
    sweep = 1'b1;
    @(posedge clk);
    @(posedge clk);
    sweep = 1'b0;
    while (!(&idle)) begin
      repeat (5000) @(posedge clk);
      $display("[%0d] sweep, doubles %0d %0d %0d %0d %0d %0d", cycle,
               doubles[0] - doubles_before[0], doubles[1] - doubles_before[1],
               doubles[2] - doubles_before[2], doubles[3] - doubles_before[3],
               doubles[4] - doubles_before[4], doubles[5] - doubles_before[5]);
    end

    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      if (singles[lane] - singles_before[lane] != code_bits[lane]
          || doubles[lane] - doubles_before[lane] != code_bits[lane] * (code_bits[lane] - 1) / 2)
          begin
        $error("lane %0d swept %0d singles and %0d doubles", lane,
               singles[lane] - singles_before[lane], doubles[lane] - doubles_before[lane]);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d mismatches", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
