// Folded symmetric FIR filter

`include "mg_assert.svh"

module mg_dfe_fir
  import mg_pkg::*;
#(
    parameter  int unsigned TAPS   = 21,
    parameter  int unsigned DECIM  = 1,
    parameter  int unsigned SLOTS  = 2,
    localparam int unsigned COEF_W = 16,
    localparam int unsigned UNIQUE = (TAPS + 1) / 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic signed [COEF_W-1:0] coef_i  [UNIQUE],
    input  logic                     valid_i,
    input  mg_cplx_t                 sample_i,
    output logic                     valid_o,
    output mg_cplx_t                 sample_o
);

  // samples written while an output is computed must not reach the oldest tap
  localparam int unsigned DEPTH = TAPS + 3;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CYCLES = (UNIQUE + SLOTS - 1) / SLOTS;
  localparam int unsigned CYC_W = (CYCLES > 1) ? $clog2(CYCLES) : 1;
  localparam int unsigned U_W = SAMPLE_W + 1;
  localparam int unsigned P_W = U_W + COEF_W;
  localparam int unsigned ACC_W = 34;
  localparam int unsigned LO_W = 17;
  localparam int unsigned HI_W = ACC_W - LO_W;
  localparam int unsigned SHIFT = 15;
  // read, pre-add, two multiply stages, low half, high half
  localparam int unsigned LATENCY = 5;

  `MG_ASSERT_INIT(taps_odd, TAPS % 2 == 1)
  `MG_ASSERT_INIT(decim_legal, DECIM inside {1, 2})
  `MG_ASSERT_INIT(slots_legal, SLOTS inside {1, 2})

  logic signed [SAMPLE_W-1:0] line_q      [2] [DEPTH];
  logic        [   PTR_W-1:0] wr_ptr_q;
  logic        [   PTR_W-1:0] base_q;
  logic                       phase_q;
  logic                       start;
  logic                       run_q;
  logic        [   CYC_W-1:0] cycle_q;
  logic        [ LATENCY-1:0] active_q;
  logic        [ LATENCY-1:0] first_q;
  logic        [ LATENCY-1:0] last_q;
  logic                       done_q;
  logic                       out_valid_q;
  logic signed [SAMPLE_W-1:0] out_q       [2];

  assign start = valid_i && (DECIM == 1 || phase_q);

  // Write the delay line and start an output on every DECIM-th sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q   <= '{default: '{default: '0}};
      wr_ptr_q <= '0;
      phase_q  <= 1'b0;
      base_q   <= '0;
      run_q    <= 1'b0;
      cycle_q  <= '0;
    end else if (flush_i) begin
      line_q   <= '{default: '{default: '0}};
      wr_ptr_q <= '0;
      phase_q  <= 1'b0;
      run_q    <= 1'b0;
      cycle_q  <= '0;
    end else begin
      if (valid_i) begin
        line_q[0][wr_ptr_q] <= sample_i.re;
        line_q[1][wr_ptr_q] <= sample_i.im;
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
        phase_q <= !phase_q;
      end
      if (start) begin
        base_q  <= wr_ptr_q;
        run_q   <= 1'b1;
        cycle_q <= '0;
      end else if (run_q) begin
        if (cycle_q == CYC_W'(CYCLES - 1)) begin
          run_q <= 1'b0;
        end else begin
          cycle_q <= cycle_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      first_q     <= '0;
      last_q      <= '0;
      done_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      active_q    <= '0;
      first_q     <= '0;
      last_q      <= '0;
      done_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      active_q    <= {active_q[LATENCY-2:0], run_q};
      first_q     <= {first_q[LATENCY-2:0], run_q && cycle_q == '0};
      last_q      <= {last_q[LATENCY-2:0], run_q && cycle_q == CYC_W'(CYCLES - 1)};
      done_q      <= active_q[LATENCY-1] && last_q[LATENCY-1];
      out_valid_q <= done_q;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_rail
    logic signed [P_W-1:0] product[SLOTS];
    // The bits below the rounding point only feed the carry into the high half
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LO_W-1:0] acc_lo;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [HI_W-1:0] acc_hi;
    logic signed [ACC_W-SHIFT+1:0] coarse;
    logic signed [ACC_W-SHIFT+1:0] coarse_up;
    logic signed [ACC_W-SHIFT:0] rounded;

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic        [     PTR_W:0] tap;
      logic        [     PTR_W:0] mirror;
      logic        [     PTR_W:0] near_wrap;
      logic        [     PTR_W:0] far_wrap;
      logic        [   PTR_W-1:0] near_addr;
      logic        [   PTR_W-1:0] far_addr;
      logic                       used;
      logic                       centre;
      logic signed [SAMPLE_W-1:0] near_q;
      logic signed [SAMPLE_W-1:0] far_q;
      logic signed [  COEF_W-1:0] coef_q;
      logic signed [  COEF_W-1:0] coef_mul_q;
      logic signed [     U_W-1:0] sum_q;

      // Address the two taps that share coefficient k
      assign tap = (PTR_W + 1)'(cycle_q) * (PTR_W + 1)'(SLOTS) + (PTR_W + 1)'(s);
      assign mirror = (PTR_W + 1)'(TAPS - 1) - tap;
      assign used = tap < (PTR_W + 1)'(UNIQUE);
      assign centre = tap == (PTR_W + 1)'(UNIQUE - 1);
      assign near_wrap = (PTR_W + 1)'(base_q) + (PTR_W + 1)'(DEPTH) - tap;
      assign far_wrap = (PTR_W + 1)'(base_q) + (PTR_W + 1)'(DEPTH) - mirror;
      assign near_addr = PTR_W'(near_wrap >= (PTR_W + 1)'(DEPTH) ? near_wrap - (PTR_W + 1)'(DEPTH) : near_wrap);
      assign far_addr = PTR_W'(far_wrap >= (PTR_W + 1)'(DEPTH) ? far_wrap - (PTR_W + 1)'(DEPTH) : far_wrap);

      // Read both taps and the coefficient
      always_ff @(posedge clk_i) begin
        if (run_q) begin
          near_q <= used ? line_q[r][near_addr] : '0;
          far_q  <= (used && !centre) ? line_q[r][far_addr] : '0;
          coef_q <= used ? coef_i[tap[$clog2(UNIQUE+1)-1:0]] : '0;
        end
      end

      // Add the symmetric pair
      always_ff @(posedge clk_i) begin
        sum_q      <= U_W'(near_q) + U_W'(far_q);
        coef_mul_q <= coef_q;
      end

      mg_mult #(
          .A_W(U_W),
          .B_W(COEF_W)
      ) u_mult (
          .clk_i(clk_i),
          .a_i  (sum_q),
          .b_i  (coef_mul_q),
          .p_o  (product[s])
      );
    end

    // Accumulate the slots over the cycles of one output
    mg_split_acc #(
        .W     (ACC_W),
        .LO_W  (LO_W),
        .ADD_W (P_W),
        .SIGNED(1'b1)
    ) u_acc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(active_q[LATENCY-2]),
        .first_i(first_q[LATENCY-2]),
        .a_i    (product[0]),
        .b_i    ((SLOTS > 1) ? product[SLOTS-1] : '0),
        .lo_o   (acc_lo),
        .hi_o   (acc_hi)
    );

    // Round and saturate, on the bits from 2^(SHIFT-1) up
    assign coarse = (ACC_W - SHIFT + 2)'($signed({acc_hi, acc_lo[LO_W-1:SHIFT-1]}));
    assign coarse_up = coarse + (ACC_W - SHIFT + 2)'(1);
    assign rounded = (ACC_W - SHIFT + 1)'(coarse_up >>> 1);

    always_ff @(posedge clk_i) begin
      if (done_q) begin
        if (rounded > (ACC_W - SHIFT + 1)'(32767)) out_q[r] <= 16'sd32767;
        else if (rounded < -(ACC_W - SHIFT + 1)'(32768)) out_q[r] <= -16'sd32768;
        else out_q[r] <= SAMPLE_W'(rounded);
      end
    end
  end

  assign valid_o = out_valid_q;
  assign sample_o.re = out_q[0];
  assign sample_o.im = out_q[1];

  `MG_ASSERT_NEVER(start_while_busy, start && run_q && cycle_q != CYC_W'(CYCLES - 1), clk_i, rst_ni)

endmodule
