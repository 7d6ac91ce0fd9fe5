// Turn a complex value back by a phase

module mg_dmp_turn
  import mg_dmp_tables_pkg::*;
#(
    parameter  int unsigned IN_W        = 16,
    localparam int unsigned OUT_W       = IN_W + 17,
    localparam int unsigned MULT_STAGES = (IN_W > 18) ? 3 : 2,
    localparam int unsigned LATENCY     = MULT_STAGES + 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [ IN_W-1:0] re_i,
    input  logic signed [ IN_W-1:0] im_i,
    input  logic        [     31:0] phase_i,
    output logic                    valid_o,
    output logic signed [OUT_W-1:0] re_terms_o[2],
    output logic signed [OUT_W-1:0] im_terms_o[2]
);

  localparam int unsigned INDEX_W = 10;

  // Round the phase to the table step and fold it into the first quarter
  logic [INDEX_W-1:0] index;
  logic signed [16:0] cos_q;
  logic signed [16:0] sin_q;
  logic signed [16:0] neg_sin_q;
  logic signed [IN_W-1:0] re_q;
  logic signed [IN_W-1:0] im_q;
  logic [LATENCY-1:0] valid_q;

  assign index = INDEX_W'((phase_i + (32'd1 << (31 - INDEX_W))) >> (32 - INDEX_W));

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      logic signed [16:0] c;
      logic signed [16:0] s;
      c = 17'(TURN_COS_TABLE[index[INDEX_W-3:0]]);
      s = 17'(TURN_SIN_TABLE[index[INDEX_W-3:0]]);
      unique case (index[INDEX_W-1:INDEX_W-2])
        2'd0: begin
          cos_q <= c;
          sin_q <= s;
          neg_sin_q <= -s;
        end
        2'd1: begin
          cos_q <= -s;
          sin_q <= c;
          neg_sin_q <= -c;
        end
        2'd2: begin
          cos_q <= -c;
          sin_q <= -s;
          neg_sin_q <= s;
        end
        default: begin
          cos_q <= s;
          sin_q <= -c;
          neg_sin_q <= c;
        end
      endcase
      re_q <= re_i;
      im_q <= im_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  // Multiply by cos - j sin, leaving the two sums to the user
  mg_mult #(
      .A_W(IN_W),
      .B_W(17),
      .STAGES(MULT_STAGES)
  ) u_re_cos (
      .clk_i(clk_i),
      .a_i  (re_q),
      .b_i  (cos_q),
      .p_o  (re_terms_o[0])
  );

  mg_mult #(
      .A_W(IN_W),
      .B_W(17),
      .STAGES(MULT_STAGES)
  ) u_im_sin (
      .clk_i(clk_i),
      .a_i  (im_q),
      .b_i  (sin_q),
      .p_o  (re_terms_o[1])
  );

  mg_mult #(
      .A_W(IN_W),
      .B_W(17),
      .STAGES(MULT_STAGES)
  ) u_im_cos (
      .clk_i(clk_i),
      .a_i  (im_q),
      .b_i  (cos_q),
      .p_o  (im_terms_o[0])
  );

  mg_mult #(
      .A_W(IN_W),
      .B_W(17),
      .STAGES(MULT_STAGES)
  ) u_re_sin (
      .clk_i(clk_i),
      .a_i  (re_q),
      .b_i  (neg_sin_q),
      .p_o  (im_terms_o[1])
  );

  assign valid_o = valid_q[LATENCY-1];

endmodule
