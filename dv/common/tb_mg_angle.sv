// Angle unit testbench

module tb_mg_angle;
  localparam int unsigned IN_W = 24;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned LATENCY = ANGLE_W + 3;
  localparam int unsigned VECTORS = 20000;
  localparam int unsigned TOLERANCE = 1;
  localparam real PI = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  logic signed [IN_W-1:0] re = '0;
  logic signed [IN_W-1:0] im = '0;
  logic valid_out;
  logic signed [ANGLE_W-1:0] angle;

  always #1 clk = !clk;

  mg_angle #(
      .IN_W   (IN_W),
      .ANGLE_W(ANGLE_W)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .re_i   (re),
      .im_i   (im),
      .valid_o(valid_out),
      .angle_o(angle)
  );

  real expected[$];
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned worst = 0;
  longint unsigned cycle = 0;

  // Expected angle in 2^-ANGLE_W turn from the real arctangent
  function automatic real reference(real x, real y);
    return $atan2(y, x) / (2.0 * PI) * (2.0 ** ANGLE_W);
  endfunction

  // Compare each output with the oldest expected angle, modulo one turn
  always @(posedge clk) begin
    cycle++;
    if (cycle > 10 * VECTORS) $fatal(1, "watchdog: %0d clocks", cycle);
    if (rst_n && valid_out) begin
      real want;
      real diff;
      int unsigned off;
      if (expected.size() == 0) begin
        $error("output with no input pending");
        errors++;
      end else begin
        want = expected.pop_front();
        diff = real'(angle) - want;
        while (diff > 2.0 ** (ANGLE_W - 1)) diff -= 2.0 ** ANGLE_W;
        while (diff < -(2.0 ** (ANGLE_W - 1))) diff += 2.0 ** ANGLE_W;
        off = int'(diff < 0 ? -diff : diff);
        if (off > worst) worst = off;
        if (diff > TOLERANCE || diff < -real'(TOLERANCE)) begin
          if (errors < 10 || off > 20) $error("angle %0d, expected %0.2f", angle, want);
          errors++;
        end
        checked++;
      end
    end
  end

  // Drive valid once per clock at most. The coverage simulator commits two
  // nonblocking writes of one time step in source order, not in the order
  // they ran, so a low written at the end of one send would win over the high
  // of the next.
  task automatic send(longint x, longint y);
    valid <= 1'b1;
    re <= IN_W'(x);
    im <= IN_W'(y);
    expected.push_back(reference(real'(x), real'(y)));
    @(posedge clk);
  endtask

  task automatic pause(int unsigned clocks);
    valid <= 1'b0;
    repeat (clocks) @(posedge clk);
  endtask

  initial begin
    static longint limit = (64'sd1 <<< (IN_W - 1)) - 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Send the axes and the diagonals at full scale
    $display("angle: axes and diagonals");
    send(limit, 0);
    send(0, limit);
    send(-limit, 0);
    send(0, -limit);
    send(-limit, 1);
    send(-limit, -1);
    send(limit, limit);
    send(-limit, -limit);
    send(-limit - 1, -limit - 1);

    // Send random vectors of every size down to 2^10, back to back or with gaps.
    // Smaller vectors carry less angle resolution than the output.
    $display("angle: %0d random vectors", VECTORS);
    for (int i = 0; i < VECTORS; i++) begin
      automatic int unsigned bits = $urandom_range(IN_W, 11);
      automatic longint x = longint'($signed($urandom)) >>> (32 - bits);
      automatic longint y = longint'($signed($urandom)) >>> (32 - bits);
      if (x * x + y * y < (1 << 20)) x = (x < 0) ? -(1 << 10) : (1 << 10);
      send(x, y);
      if ($urandom_range(3) == 0) begin
        automatic int unsigned gap = $urandom_range(3);
        if (gap > 0) pause(gap);
      end
    end
    pause(LATENCY + 2);

    $display("angle: %0d checked, worst error %0d LSB, %0d pending", checked, worst, expected.size());
    if (expected.size() != 0) $error("%0d inputs gave no output", expected.size());
    if (checked != VECTORS + 9) $error("%0d outputs, expected %0d", checked, VECTORS + 9);
    if (errors == 0 && expected.size() == 0 && checked == VECTORS + 9) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
