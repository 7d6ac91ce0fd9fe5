// Interpolator multiplier testbench

module tb_trk_mult;

  localparam int unsigned LANES = 10;
  localparam int unsigned CLOCKS = 100000;
  localparam int unsigned MAX_CYCLES = CLOCKS + 1000;

  logic clk = 1'b0;
  logic run = 1'b0;
  int unsigned checks[LANES];
  int unsigned errors[LANES];
  int unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Widths of the interpolator, the two-stage default and the narrowest splits
  tb_trk_mult_lane #(
      .A_W(20),
      .B_W(17),
      .STAGES(3)
  ) u_m1 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );
  tb_trk_mult_lane #(
      .A_W(22),
      .B_W(17),
      .STAGES(3)
  ) u_m2 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );
  tb_trk_mult_lane #(
      .A_W(24),
      .B_W(17),
      .STAGES(3)
  ) u_m3 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );
  tb_trk_mult_lane #(
      .A_W(25),
      .B_W(16),
      .STAGES(3)
  ) u_sixth (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[3]),
      .errors_o(errors[3])
  );
  tb_trk_mult_lane #(
      .A_W(18),
      .B_W(18),
      .STAGES(2)
  ) u_two (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[4]),
      .errors_o(errors[4])
  );
  tb_trk_mult_lane #(
      .A_W(17),
      .B_W(16),
      .STAGES(2)
  ) u_two_odd (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[5]),
      .errors_o(errors[5])
  );
  tb_trk_mult_lane #(
      .A_W(2),
      .B_W(4),
      .STAGES(3)
  ) u_small (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[6]),
      .errors_o(errors[6])
  );
  tb_trk_mult_lane #(
      .A_W(7),
      .B_W(5),
      .STAGES(3)
  ) u_odd (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[7]),
      .errors_o(errors[7])
  );

  // Widths of the marker-search bound, and an odd product, with the sum split
  tb_trk_mult_lane #(
      .A_W(40),
      .B_W(8),
      .STAGES(4)
  ) u_split (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[8]),
      .errors_o(errors[8])
  );
  tb_trk_mult_lane #(
      .A_W(23),
      .B_W(8),
      .STAGES(4)
  ) u_split_odd (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[9]),
      .errors_o(errors[9])
  );

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;

    repeat (4) @(posedge clk);
    run <= 1'b1;
    for (int i = 1; i <= 4; i++) begin
      repeat (CLOCKS / 4) @(posedge clk);
      $display("[%0t] %0d of %0d clocks", $time, i * CLOCKS / 4, CLOCKS);
    end
    run <= 1'b0;
    repeat (8) @(posedge clk);

    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < LANES; i++) begin
      $display("lane %0d: %0d products, %0d wrong", i, checks[i], errors[i]);
      if (checks[i] < CLOCKS) $error("ERROR: lane %0d checked only %0d products", i, checks[i]);
      total_checks += checks[i];
      total_errors += errors[i];
    end
    if (total_errors != 0) $fatal(1, "%0d wrong products", total_errors);
    $display("%0d products checked", total_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
