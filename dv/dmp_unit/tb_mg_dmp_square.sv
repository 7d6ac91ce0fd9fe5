// Marker metric squarer testbench

`timescale 1ns / 1ps

module tb_mg_dmp_square;
  localparam int unsigned IN_W = 24;
  localparam int unsigned LATENCY = 3;
  localparam int unsigned VECTORS = 200000;
  localparam int unsigned SPLIT = (IN_W / 2 + 1 + 2 * IN_W) / 2;

  logic clk = 1'b0;
  logic [IN_W-1:0] operand = '0;
  logic [2*IN_W-1:0] square;
  logic signed [2*IN_W+1:0] product;

  always #1 clk = !clk;

  mg_dmp_square #(
      .IN_W(IN_W)
  ) u_dut (
      .clk_i(clk),
      .a_i  (operand),
      .p_o  (square)
  );

  // The general multiplier that the search used before, for the same latency
  mg_mult #(
      .A_W   (IN_W + 1),
      .B_W   (IN_W + 1),
      .STAGES(LATENCY)
  ) u_mult (
      .clk_i(clk),
      .a_i  ($signed({1'b0, operand})),
      .b_i  ($signed({1'b0, operand})),
      .p_o  (product)
  );

  longint unsigned sent[$];
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned carries = 0;
  longint unsigned cycle = 0;

  // Compare each output with the square of the operand sent LATENCY clocks
  // before. Check on the falling edge, after the registers have settled.
  always @(negedge clk) begin
    cycle++;
    if (cycle > 2 * VECTORS) $fatal(1, "watchdog: %0d clocks", cycle);
    if (sent.size() > LATENCY) begin
      longint unsigned value;
      longint unsigned want;
      value = sent.pop_front();
      want  = value * value;
      if (square !== (2 * IN_W)'(want) || product !== (2 * IN_W + 2)'(want)) begin
        if (errors < 10) begin
          $error("operand %0d: square %0d, multiplier %0d, expected %0d", value, square, product,
                 want);
        end
        errors++;
      end
      checked++;
    end
    if (u_dut.sum_low_q[SPLIT] === 1'b1) carries++;
  end

  task automatic send(longint unsigned value);
    operand <= IN_W'(value);
    sent.push_back(value & ((64'd1 << IN_W) - 1));
    @(posedge clk);
  endtask

  int unsigned corners = 0;

  initial begin
    @(posedge clk);

    // Send zero, full scale, powers of two and their neighbours, and halves
    $display("square: corner operands");
    send(0);
    send((64'd1 << IN_W) - 1);
    corners += 2;
    for (int k = 0; k < IN_W; k++) begin
      send(64'd1 << k);
      send((64'd1 << k) - 1);
      send((64'd1 << k) + 1);
      corners += 3;
    end
    send(24'hfff000);
    send(24'h000fff);
    send(24'haaaaaa);
    send(24'h555555);
    send(24'hfff001);
    send(24'h800fff);
    corners += 6;

    // Send random operands of every length, one a clock
    $display("square: %0d random operands", VECTORS);
    for (int i = 0; i < VECTORS; i++) begin
      automatic int unsigned bits = $urandom_range(IN_W, 1);
      send(longint'($urandom) & ((64'd1 << bits) - 1));
    end
    repeat (LATENCY + 1) send(0);

    $display("square: %0d checked, %0d errors, %0d carries into the upper sum", checked, errors,
             carries);
    if (checked != corners + VECTORS + 1) begin
      $error("%0d outputs checked, expected %0d", checked, corners + VECTORS + 1);
      errors++;
    end
    if (carries == 0) begin
      $error("no operand carried into the upper sum");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
