// Timing loop filter

`include "mg_assert.svh"

module mg_trk_timing #(
    parameter  int unsigned TED_W   = 36,
    parameter  int unsigned STEP_W  = 28,
    parameter  int unsigned NOMINAL = 0,
    localparam int unsigned INT_W   = 24,
    localparam int unsigned PROP_W  = 22,
    localparam int unsigned INC_W   = 26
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
  localparam logic signed [PROP_W-1:0] ADJ_LIMIT = PROP_W'(1) <<< 20;
  // An increment beyond this limit saturates the integrator whatever its value
  localparam logic signed [INC_W-1:0] INC_LIMIT = INC_W'(1) <<< 24;

  // Saturate a shifted detector output
  function automatic logic signed [INC_W-1:0] clamp(logic signed [TED_W-1:0] value,
                                                    logic signed [INC_W-1:0] limit);
    if (value > TED_W'(limit)) begin
      return limit;
    end else if (value < -TED_W'(limit)) begin
      return -limit;
    end
    return INC_W'(value);
  endfunction

  logic signed [INC_W-1:0] inc_q;
  logic signed [PROP_W-1:0] prop_q;
  logic signed [PROP_W-1:0] prop_d_q;
  logic signed [INT_W-1:0] integ_q;
  logic signed [INC_W:0] integ_sum;
  logic signed [PROP_W:0] adj;
  logic signed [STEP_W:0] adj_q;
  logic [1:0] update_q;

  // Shift and clamp the detector output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q  <= '0;
      prop_q <= '0;
    end else if (start_i) begin
      inc_q  <= '0;
      prop_q <= '0;
    end else if (ted_valid_i) begin
      inc_q  <= clamp(ted_i >>> ki_i, INC_LIMIT);
      prop_q <= PROP_W'(clamp(ted_i >>> kp_i, INC_W'(ADJ_LIMIT)));
    end
  end

  // Update the integrator
  assign integ_sum = (INC_W + 1)'(integ_q) + (INC_W + 1)'(inc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q  <= '0;
      prop_d_q <= '0;
      update_q <= '0;
    end else if (start_i) begin
      integ_q  <= '0;
      prop_d_q <= '0;
      update_q <= '0;
    end else begin
      update_q <= {update_q[0], ted_valid_i};
      if (update_q[0]) begin
        prop_d_q <= prop_q;
        if (integ_sum > (INC_W + 1)'(INT_LIMIT)) begin
          integ_q <= INT_LIMIT;
        end else if (integ_sum < -(INC_W + 1)'(INT_LIMIT)) begin
          integ_q <= -INT_LIMIT;
        end else begin
          integ_q <= INT_W'(integ_sum);
        end
      end
    end
  end

  // Form the step
  assign adj = (PROP_W + 1)'(prop_d_q) + (PROP_W + 1)'(integ_q >>> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_q <= '0;
    end else if (start_i) begin
      adj_q <= '0;
    end else if (update_q[1]) begin
      if (adj > (PROP_W + 1)'(ADJ_LIMIT)) begin
        adj_q <= (STEP_W + 1)'(ADJ_LIMIT);
      end else if (adj < -(PROP_W + 1)'(ADJ_LIMIT)) begin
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
