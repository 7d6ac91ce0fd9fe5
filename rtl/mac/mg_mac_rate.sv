// Transmit code rate

module mg_mac_rate
  import mg_pkg::*;
  import mg_mac_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  rate_cfg_t              cfg_i,
    input  mg_mod_e                modulation_i,
    // commit, committed, and the session unit switched off
    input  logic                   start_i,
    input  logic                   run_i,
    input  logic                   hold_i,
    input  logic                   report_valid_i,
    input  logic      [ESN0_W-1:0] report_i,
    output mg_rate_e               rate_o,
    output logic                   upset_o
);

  typedef struct packed {
    mg_rate_e   rate;
    logic [3:0] rate_count;
  } state_t;

  state_t              state_q;
  state_t              state_d;

  // An upset copy is outvoted and written back by the register itself
  logic                state_mismatch;

  logic   [ESN0_W-1:0] adapt_up;
  logic   [ESN0_W-1:0] adapt_down;

  // Thresholds of the transmit modulation
  assign adapt_up   = threshold(cfg_i.up_esn0, modulation_i);
  assign adapt_down = threshold(cfg_i.down_esn0, modulation_i);

  always_comb begin
    state_d = state_q;

    // Start at rate 1/2, or the pinned rate, at every commit
    if (start_i) begin
      state_d.rate = cfg_i.pin ? cfg_i.pinned : RATE_1_2;
      state_d.rate_count = '0;
    end

    // Step from the peer's Es/N0 report
    if (run_i && report_valid_i) begin
      if (cfg_i.pin) begin
        state_d.rate = cfg_i.pinned;
      end else if (report_i < adapt_down) begin
        state_d.rate_count = '0;
        unique case (state_q.rate)
          RATE_UNCODED: state_d.rate = RATE_4_5;
          RATE_4_5: state_d.rate = RATE_2_3;
          default: state_d.rate = RATE_1_2;
        endcase
      end else if (report_i >= adapt_up) begin
        if (state_q.rate_count + 1'b1 >= cfg_i.hold_reports) begin
          state_d.rate_count = '0;
          unique case (state_q.rate)
            RATE_1_2: state_d.rate = RATE_2_3;
            RATE_2_3: state_d.rate = RATE_4_5;
            default:  state_d.rate = RATE_UNCODED;
          endcase
        end else begin
          state_d.rate_count = state_q.rate_count + 1'b1;
        end
      end else begin
        state_d.rate_count = '0;
      end
    end

    // Keep the rate while the session unit is switched off
    if (hold_i) state_d = state_q;
  end

  mg_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  assign rate_o = state_q.rate;

  // Gather the upsets of the voted registers
  mg_tmr_gather #(
      .REGISTERS(1)
  ) u_tmr_gather (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mismatch_i(state_mismatch),
      .upset_o   (upset_o)
  );

endmodule
