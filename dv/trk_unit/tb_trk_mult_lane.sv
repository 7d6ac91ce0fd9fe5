// Multiplier check lane

module tb_trk_mult_lane #(
    parameter int unsigned A_W    = 18,
    parameter int unsigned B_W    = 18,
    parameter int unsigned STAGES = 2
) (
    input  logic        clk_i,
    input  logic        run_i,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned P_W = A_W + B_W;

  logic signed [A_W-1:0] a_q;
  logic signed [B_W-1:0] b_q;
  logic signed [P_W-1:0] product;
  logic signed [P_W-1:0] expect_q[STAGES];
  int unsigned checks = 0;
  int unsigned errors = 0;

  assign checks_o = checks;
  assign errors_o = errors;

  mg_mult #(
      .A_W   (A_W),
      .B_W   (B_W),
      .STAGES(STAGES)
  ) u_dut (
      .clk_i(clk_i),
      .a_i  (a_q),
      .b_i  (b_q),
      .p_o  (product)
  );

  // Pick an operand: the extremes, zero and minus one now and then, else random
  function automatic logic [63:0] operand(int unsigned kind, int unsigned width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    case (kind % 16)
      0: value = 64'd1 << (width - 1);
      1: value = (64'd1 << (width - 1)) - 1;
      2: value = '0;
      3: value = '1;
      4: value = 64'd1;
      default: ;
    endcase
    return value;
  endfunction

  // Drive new operands every clock and keep the exact product beside them
  always_ff @(posedge clk_i) begin
    logic signed [A_W-1:0] a;
    logic signed [B_W-1:0] b;
    a = A_W'(operand($urandom, A_W));
    b = B_W'(operand($urandom, B_W));
    a_q <= a;
    b_q <= b;
    expect_q[0] <= P_W'(a_q) * P_W'(b_q);
    for (int i = 1; i < STAGES; i++) begin
      expect_q[i] <= expect_q[i-1];
    end
  end

  // Compare the product with the model. The pipeline is full before run_i rises.
  always @(negedge clk_i) begin
    if (run_i) begin
      checks++;
      if (product !== expect_q[STAGES-1]) begin
        errors++;
        if (errors <= 5) begin
          $error("ERROR: %0d x %0d, %0d stages: product %0d, expected %0d", A_W, B_W, STAGES,
                 product, expect_q[STAGES-1]);
        end
      end
    end
  end

endmodule
