// FIFO testbench

module tb_mg_fifo;

  localparam int unsigned LANES = 6;
  localparam int unsigned PHASE_CYCLES = 3000;
  localparam int unsigned MAX_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned push_rate;
  int unsigned pop_rate;
  int unsigned pops[LANES];
  int unsigned fulls[LANES];
  int unsigned errors[LANES];
  int unsigned cycle = 0;
  int unsigned slow_lanes = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  tb_mg_fifo_lane #(
      .NAME ("flops 4x8"),
      .DEPTH(4),
      .WIDTH(8)
  ) u_lane0 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_rate_i(push_rate),
      .pop_rate_i (pop_rate),
      .pops_o     (pops[0]),
      .fulls_o    (fulls[0]),
      .errors_o   (errors[0])
  );

  tb_mg_fifo_lane #(
      .NAME ("flops 5x16"),
      .DEPTH(5),
      .WIDTH(16)
  ) u_lane1 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_rate_i(push_rate),
      .pop_rate_i (pop_rate),
      .pops_o     (pops[1]),
      .fulls_o    (fulls[1]),
      .errors_o   (errors[1])
  );

  tb_mg_fifo_lane #(
      .NAME ("flops 1x8"),
      .DEPTH(1),
      .WIDTH(8)
  ) u_lane2 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_rate_i(push_rate),
      .pop_rate_i (pop_rate),
      .pops_o     (pops[2]),
      .fulls_o    (fulls[2]),
      .errors_o   (errors[2])
  );

  tb_mg_fifo_lane #(
      .NAME         ("ram flops 7x12"),
      .DEPTH        (7),
      .WIDTH        (12),
      .FLOP_MAX_BITS(0),
      .POP_LATENCY  (2)
  ) u_lane3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_rate_i(push_rate),
      .pop_rate_i (pop_rate),
      .pops_o     (pops[3]),
      .fulls_o    (fulls[3]),
      .errors_o   (errors[3])
  );

  tb_mg_fifo_lane #(
      .NAME         ("ram flops 2x8"),
      .DEPTH        (2),
      .WIDTH        (8),
      .FLOP_MAX_BITS(0),
      .POP_LATENCY  (2)
  ) u_lane4 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_rate_i(push_rate),
      .pop_rate_i (pop_rate),
      .pops_o     (pops[4]),
      .fulls_o    (fulls[4]),
      .errors_o   (errors[4])
  );

  tb_mg_fifo_lane #(
      .NAME       ("macro 128x40"),
      .DEPTH      (128),
      .WIDTH      (40),
      .POP_LATENCY(2)
  ) u_lane5 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_rate_i(push_rate),
      .pop_rate_i (pop_rate),
      .pops_o     (pops[5]),
      .fulls_o    (fulls[5]),
      .errors_o   (errors[5])
  );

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

  task automatic run_phase(string name, int unsigned push, int unsigned pop);
    push_rate = push;
    pop_rate  = pop;
    repeat (PHASE_CYCLES) @(posedge clk);
    $display("[%0d] phase %s done, pops %0d %0d %0d %0d %0d %0d", cycle, name, pops[0], pops[1],
             pops[2], pops[3], pops[4], pops[5]);
  endtask

  // A full FIFO that is pushed and popped every clock must pop every clock,
  // except the single-entry one, which takes a push only when empty
  task automatic check_throughput();
    int unsigned start [LANES];
    int unsigned least;
    start = pops;
    run_phase("full stream", 100, 100);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      least = (lane == 2) ? PHASE_CYCLES * 45 / 100 : PHASE_CYCLES * 95 / 100;
      if (pops[lane] - start[lane] < least) begin
        $error("lane %0d popped %0d of %0d clocks while full", lane, pops[lane] - start[lane],
               PHASE_CYCLES);
        slow_lanes++;
      end
    end
  endtask

  initial begin
    int unsigned total_errors;

    push_rate = 50;
    pop_rate  = 50;
    $display("FIFO test, %0d lanes", LANES);

    // Enter reset before the first clock edge, then leave it with both sides offering
    #($urandom_range(900, 100) * 1ps);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase("balanced", 50, 50);
    run_phase("fill", 90, 20);
    run_phase("drain", 20, 90);
    run_phase("stream", 100, 100);
    run_phase("full stall", 100, 0);
    check_throughput();

    // Reset in mid-traffic, several times
    for (int unsigned round = 0; round < 8; round++) begin
      push_rate = $urandom_range(100);
      pop_rate  = $urandom_range(100);
      repeat ($urandom_range(300, 20)) @(posedge clk);
      reset_pulse();
      $display("[%0d] reset %0d done", cycle, round);
    end
    run_phase("after reset", 70, 60);

    total_errors = slow_lanes;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      if (pops[lane] < 1000 || fulls[lane] == 0) begin
        $error("lane %0d saw too little traffic: %0d pops, %0d full clocks", lane, pops[lane],
               fulls[lane]);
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
