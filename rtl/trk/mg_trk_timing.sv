// Timing loop filter

`include "mg_assert.svh"

module mg_trk_timing #(
    parameter  int unsigned TED_W   = 36,
    parameter  int unsigned STEP_W  = 28,
    parameter  int unsigned NOMINAL = 0,
    localparam int unsigned INT_W   = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic                     ted_valid_i,
    input  logic signed [ TED_W-1:0] ted_i,
    input  logic        [       3:0] kp_i,
    input  logic        [       3:0] ki_i,
    output logic        [STEP_W-1:0] step_o,
    output logic signed [      23:0] freq_o
);

  // Integrator in 2^-32 input samples, proportional term in 2^-24
  localparam logic signed [INT_W-1:0] INT_LIMIT = INT_W'(1) <<< 22;
  localparam logic signed [INT_W-1:0] ADJ_LIMIT = INT_W'(1) <<< 20;

  logic signed [INT_W-1:0] integ_q;
  logic signed [INT_W-1:0] prop_q;
  logic signed [TED_W-1:0] prop;
  logic signed [TED_W-1:0] inc;
  logic signed [TED_W:0] integ_sum;
  logic signed [INT_W:0] adj;
  logic signed [STEP_W:0] adj_q;
  logic update_q;

  assign prop = ted_i >>> kp_i;
  assign inc = ted_i >>> ki_i;
  assign integ_sum = (TED_W + 1)'(integ_q) + (TED_W + 1)'(inc);

  // Update the integrator and the proportional term
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q  <= '0;
      prop_q   <= '0;
      update_q <= 1'b0;
    end else if (start_i) begin
      integ_q  <= '0;
      prop_q   <= '0;
      update_q <= 1'b0;
    end else begin
      update_q <= ted_valid_i;
      if (ted_valid_i) begin
        if (integ_sum > (TED_W + 1)'(INT_LIMIT)) begin
          integ_q <= INT_LIMIT;
        end else if (integ_sum < -(TED_W + 1)'(INT_LIMIT)) begin
          integ_q <= -INT_LIMIT;
        end else begin
          integ_q <= INT_W'(integ_sum);
        end
        if (prop > TED_W'(ADJ_LIMIT)) begin
          prop_q <= ADJ_LIMIT;
        end else if (prop < -TED_W'(ADJ_LIMIT)) begin
          prop_q <= -ADJ_LIMIT;
        end else begin
          prop_q <= INT_W'(prop);
        end
      end
    end
  end

  // Form the step
  assign adj = (INT_W + 1)'(prop_q) + (INT_W + 1)'(integ_q >>> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_q <= '0;
    end else if (start_i) begin
      adj_q <= '0;
    end else if (update_q) begin
      if (adj > (INT_W + 1)'(ADJ_LIMIT)) begin
        adj_q <= (STEP_W + 1)'(ADJ_LIMIT);
      end else if (adj < -(INT_W + 1)'(ADJ_LIMIT)) begin
        adj_q <= -(STEP_W + 1)'(ADJ_LIMIT);
      end else begin
        adj_q <= (STEP_W + 1)'(adj);
      end
    end
  end

  assign step_o = STEP_W'($signed({1'b0, STEP_W'(NOMINAL)}) + adj_q);
  assign freq_o = 24'(integ_q >>> 8);

  `MG_ASSERT(integrator_bounded, integ_q <= INT_LIMIT && integ_q >= -INT_LIMIT, clk_i, rst_ni)

endmodule
