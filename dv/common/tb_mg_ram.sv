// RAM wrapper testbench

module tb_mg_ram;

  localparam int unsigned LANES = 10;
  localparam int unsigned MAX_CYCLES = 100000;

  // Lanes that map to macros must read random contents from unwritten words
  localparam bit [LANES-1:0] MACRO_LANES = 10'b0111111000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic run = 1'b0;
  int unsigned reads[LANES];
  int unsigned fresh_reads[LANES];
  int unsigned fresh_nonzero[LANES];
  int unsigned errors[LANES];
  int unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Flip-flop arrays
  tb_mg_ram_sp_lane #(
      .NAME ("sp flops 16x8"),
      .DEPTH(16),
      .WIDTH(8)
  ) u_lane0 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[0]),
      .fresh_reads_o  (fresh_reads[0]),
      .fresh_nonzero_o(fresh_nonzero[0]),
      .errors_o       (errors[0])
  );

  tb_mg_ram_sp_lane #(
      .NAME ("sp flops 100x10"),
      .DEPTH(100),
      .WIDTH(10)
  ) u_lane1 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[1]),
      .fresh_reads_o  (fresh_reads[1]),
      .fresh_nonzero_o(fresh_nonzero[1]),
      .errors_o       (errors[1])
  );

  tb_mg_ram_1r1w_lane #(
      .NAME ("1r1w flops 64x64"),
      .DEPTH(64),
      .WIDTH(64)
  ) u_lane2 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[2]),
      .fresh_reads_o  (fresh_reads[2]),
      .fresh_nonzero_o(fresh_nonzero[2]),
      .errors_o       (errors[2])
  );

  // One macro, a column of macros, a row of macros, and both
  tb_mg_ram_sp_lane #(
      .NAME ("sp 2048x39"),
      .DEPTH(2048),
      .WIDTH(39)
  ) u_lane3 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[3]),
      .fresh_reads_o  (fresh_reads[3]),
      .fresh_nonzero_o(fresh_nonzero[3]),
      .errors_o       (errors[3])
  );

  tb_mg_ram_sp_lane #(
      .NAME ("sp 512x64"),
      .DEPTH(512),
      .WIDTH(64)
  ) u_lane4 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[4]),
      .fresh_reads_o  (fresh_reads[4]),
      .fresh_nonzero_o(fresh_nonzero[4]),
      .errors_o       (errors[4])
  );

  tb_mg_ram_sp_lane #(
      .NAME ("sp 64x100"),
      .DEPTH(64),
      .WIDTH(100)
  ) u_lane5 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[5]),
      .fresh_reads_o  (fresh_reads[5]),
      .fresh_nonzero_o(fresh_nonzero[5]),
      .errors_o       (errors[5])
  );

  tb_mg_ram_sp_lane #(
      .NAME ("sp 3000x80"),
      .DEPTH(3000),
      .WIDTH(80)
  ) u_lane6 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[6]),
      .fresh_reads_o  (fresh_reads[6]),
      .fresh_nonzero_o(fresh_nonzero[6]),
      .errors_o       (errors[6])
  );

  tb_mg_ram_1r1w_lane #(
      .NAME ("1r1w 200x100"),
      .DEPTH(200),
      .WIDTH(100)
  ) u_lane7 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[7]),
      .fresh_reads_o  (fresh_reads[7]),
      .fresh_nonzero_o(fresh_nonzero[7]),
      .errors_o       (errors[7])
  );

  tb_mg_ram_1r1w_lane #(
      .NAME ("1r1w 96x46"),
      .DEPTH(96),
      .WIDTH(46)
  ) u_lane8 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[8]),
      .fresh_reads_o  (fresh_reads[8]),
      .fresh_nonzero_o(fresh_nonzero[8]),
      .errors_o       (errors[8])
  );

  tb_mg_ram_1r1w_lane #(
      .NAME ("1r1w 1x4"),
      .DEPTH(1),
      .WIDTH(4)
  ) u_lane9 (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .reads_o        (reads[9]),
      .fresh_reads_o  (fresh_reads[9]),
      .fresh_nonzero_o(fresh_nonzero[9]),
      .errors_o       (errors[9])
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

  task automatic report(string what);
    $display("[%0d] %s, reads %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, what, reads[0],
             reads[1], reads[2], reads[3], reads[4], reads[5], reads[6], reads[7], reads[8],
             reads[9]);
  endtask

  // Name the last tile of each macro lane, so a change in macro choice fails to elaborate
  initial begin
    $display("tiles: %0d %0d %0d %0d %0d %0d",
             $bits(u_lane3.dut.g_macro.g_row[0].g_col[0].g_2048x39.u_macro.rd_out),
             $bits(u_lane4.dut.g_macro.g_row[3].g_col[0].g_128x64.u_macro.rd_out),
             $bits(u_lane5.dut.g_macro.g_row[0].g_col[3].g_64x25.u_macro.rd_out),
             $bits(u_lane6.dut.g_macro.g_row[11].g_col[2].g_256x32.u_macro.rd_out),
             $bits(u_lane7.dut.g_macro.g_row[1].g_col[1].g_128x64.u_macro.rdata_out),
             $bits(u_lane8.dut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.rdata_out));
  end

  initial begin
    int unsigned total_errors;

    $display("RAM wrapper test, %0d lanes", LANES);
    #($urandom_range(900, 100) * 1ps);
    rst_n = 1'b0;
    run   = 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    #100ps;
    rst_n = 1'b1;

    for (int unsigned round = 0; round < 10; round++) begin
      repeat (4000) @(posedge clk);
      report($sformatf("round %0d", round));
      reset_pulse();
    end
    repeat (2000) @(posedge clk);
    report("done");

    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      if (reads[lane] < 1000) begin
        $error("lane %0d checked only %0d reads", lane, reads[lane]);
        total_errors++;
      end
      if (MACRO_LANES[lane] && (fresh_reads[lane] == 0 || fresh_nonzero[lane] == 0)) begin
        $error("lane %0d read %0d unwritten words, %0d of them not zero", lane, fresh_reads[lane],
               fresh_nonzero[lane]);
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
