// Voted register testbench

module tb_mg_tmr_reg;

  localparam int unsigned WIDTH = 16;
  localparam logic [WIDTH-1:0] RESET_VALUE = 16'hA5C3;
  localparam int unsigned MAX_CYCLES = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic en;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic mismatch;

  logic [WIDTH-1:0] model;
  logic [WIDTH-1:0] copies[3];
  int unsigned errors = 0;
  int unsigned upsets = 0;
  int unsigned repairs = 0;
  int unsigned upset_clocks = 0;
  int unsigned mismatch_clocks = 0;
  int unsigned cycle = 0;
  bit reset_seen = 1'b0;

  mg_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .en_i      (en),
      .d_i       (d),
      .q_o       (q),
      .mismatch_o(mismatch)
  );

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  assign copies[0] = dut.copy_value[0];
  assign copies[1] = dut.copy_value[1];
  assign copies[2] = dut.copy_value[2];

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // Flip bits of one copy for the clock after the next rising edge
  task automatic upset(int unsigned copy, logic [WIDTH-1:0] mask);
    case (copy)
      0: dut.g_copy[0].u_copy.u_upset.arm(mask);
      1: dut.g_copy[1].u_copy.u_upset.arm(mask);
      default: dut.g_copy[2].u_copy.u_upset.arm(mask);
    endcase
  endtask

  // Count the clocks in which the copies disagree
  always @(posedge clk) begin
    if (rst_n && mismatch) mismatch_clocks++;
  end

  // Model and checks on the rising edge
  always @(negedge rst_n) begin
    model = RESET_VALUE;
    reset_seen = 1'b1;
  end

  always @(posedge clk) begin
    if (reset_seen) begin
      if (q !== model) begin
        fail($sformatf("q %h, expected %h", q, model));
      end
      if (rst_n && en) begin
        model = d;
      end
    end
  end

  // Write with random enables, driven on the falling edge
  task automatic write_cycles(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      en = $urandom_range(1);
      d  = WIDTH'($urandom);
    end
  endtask

  // Upset one copy, then expect the vote to hide it and the write-back to repair it
  task automatic single_upset();
    int unsigned copy;
    logic [WIDTH-1:0] mask;
    copy = $urandom_range(2);
    mask = WIDTH'($urandom) | (WIDTH'(1) << $urandom_range(WIDTH - 1));
    @(negedge clk);
    en = $urandom_range(1);
    d  = WIDTH'($urandom);
    upset(copy, mask);
    upset_clocks++;
    @(negedge clk);
    en = 1'b0;
    upsets++;
    if (!mismatch || copies[copy] === copies[(copy+1)%3]) begin
      fail($sformatf("upset of copy %0d not seen", copy));
    end
    @(negedge clk);
    if (mismatch || copies[0] !== copies[1] || copies[1] !== copies[2]) begin
      fail($sformatf("copy %0d not repaired", copy));
    end else begin
      repairs++;
    end
  endtask

  // Upsets on different bits of all three copies at once are still outvoted
  task automatic spread_upset();
    logic [WIDTH-1:0] order;
    @(negedge clk);
    en = 1'b0;
    order = WIDTH'($urandom);
    upset(0, order & 16'h00FF);
    upset(1, ~order & 16'h0F0F);
    upset(2, order & 16'hF000);
    upset_clocks++;
    @(negedge clk);
    @(negedge clk);
    if (mismatch) begin
      fail("spread upset not repaired");
    end
  endtask

  // The same bit upset in two copies wins the vote, which shows that the vote is real
  task automatic double_upset();
    logic [WIDTH-1:0] mask;
    mask = WIDTH'(1) << $urandom_range(WIDTH - 1);
    @(negedge clk);
    en = 1'b0;
    upset(0, mask);
    upset(2, mask);
    upset_clocks++;
    @(posedge clk);
    #1ps;
    model = model ^ mask;
    @(negedge clk);
    @(negedge clk);
    if (mismatch || copies[1] !== model) begin
      fail("double upset did not take over all copies");
    end
  endtask

  // Assert reset at a random point inside a clock, release it after a falling
  // edge with a write already offered for the first clock after it
  task automatic reset_pulse();
    #($urandom_range(1999, 1) * 1ps);
    rst_n = 1'b0;
    if (q !== RESET_VALUE) begin
      #1ps;
    end
    if (q !== RESET_VALUE || mismatch) begin
      fail("reset did not load the reset value at once");
    end
    repeat ($urandom_range(4, 1)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    en = 1'b1;
    d = WIDTH'($urandom);
  endtask

  initial begin
    en = 1'b0;
    d = '0;
    model = RESET_VALUE;
    $display("voted register test, %0d bits", WIDTH);
    #($urandom_range(900, 100) * 1ps);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned round = 0; round < 20; round++) begin
      write_cycles($urandom_range(50, 5));
      repeat (20) single_upset();
      spread_upset();
      double_upset();
      if (round % 4 == 3) begin
        reset_pulse();
      end
      $display("[%0d] round %0d, %0d upsets repaired, mismatch in %0d of %0d upset clocks", cycle,
               round, repairs, mismatch_clocks, upset_clocks);
    end

    // The mismatch flag pulses for exactly the clocks that held an upset
    if (mismatch_clocks != upset_clocks) begin
      fail($sformatf(
           "mismatch in %0d clocks, %0d clocks held an upset", mismatch_clocks, upset_clocks));
    end

    if (errors != 0 || repairs != upsets || upsets == 0) begin
      $fatal(1, "%0d mismatches, %0d of %0d upsets repaired", errors, repairs, upsets);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
